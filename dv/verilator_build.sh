#!/usr/bin/env bash
# Verilator build of one testbench, keeping only the binary
#
#   verilator_build.sh DIR TOP RUNTIME -- VERILATOR_ARGUMENTS...
#   verilator_build.sh --runtime RUNTIME -- VERILATOR_ARGUMENTS...
#
# The C++ is compiled by $MAKE. Under a make with a job server it takes its jobs
# from there, and otherwise it runs one job per core.
set -euo pipefail

verilator="${VERILATOR:-verilator}"
make_command="${MAKE:-make}"
jobs=()
# VERILATOR_OPT, when set, is the C++ optimization of the code that runs every
# cycle and of the run-time library.
optimization=()
if [ -n "${VERILATOR_OPT:-}" ]; then
  optimization=(OPT_FAST="$VERILATOR_OPT" OPT_GLOBAL="$VERILATOR_OPT")
fi
case "${MAKEFLAGS:-}" in
  *jobserver*) ;;
  *) jobs=(-j "$(nproc)") ;;
esac

# Versions, switches and C++ flags that the library objects are compiled with.
# The optimization level is left out, because objects of different levels link
# together.
flags_of() {
  "$verilator" --version
  "${CXX:-c++}" --version | head -n 1
  grep -E '^(VERILATOR_ROOT|VM_[A-Z_0-9]+) = ' "$1/V$2.mk" "$1/V$2_classes.mk" | sed 's/^[^:]*://' \
    | grep -v -e '^VM_PARALLEL_BUILDS' -e '^VM_PREFIX' -e '^VM_MODPREFIX'
  sed -n '/^VM_USER_CFLAGS/,/^$/p' "$1/V$2.mk" | grep -v -E '^ *-O[0-9s]? *\\$'
}

# Library objects that every executable links once
globals_of() {
  sed -n '/^VM_GLOBAL_[A-Z]* += /,/^$/p' "$1/V$2_classes.mk" | sed -n 's/^ *\([a-z_]*\) *\\$/\1.o/p'
}

# Run-time library
# It is compiled from a module with a delay, so that timing is on, and a call
# of randomize(), which needs one more library file. flags.txt is written last,
# so that a build only ever copies a complete set.
if [ "$1" = --runtime ]; then
  runtime=$2
  shift 3
  rm -rf "$runtime"
  mkdir -p "$runtime"
  printf '%s\n' 'module gsn_runtime;' '  int value;' \
    '  initial begin' '    void'"'"'(std::randomize(value));' '    #1 $finish;' '  end' 'endmodule' \
    > "$runtime/gsn_runtime.sv"
  "$verilator" "$@" -Mdir "$runtime" --top-module gsn_runtime "$runtime/gsn_runtime.sv"
  # shellcheck disable=SC2046
  $make_command --no-print-directory -C "$runtime" -f Vgsn_runtime.mk "${jobs[@]}" "${optimization[@]}" \
    $(globals_of "$runtime" gsn_runtime)
  flags_of "$runtime" gsn_runtime > "$runtime/flags.tmp"
  mv "$runtime/flags.tmp" "$runtime/flags.txt"
  exit 0
fi

dir=$1
top=$2
runtime=$3
shift 4

# The mutant runner tells a build that failed from a test that failed by this line.
trap 'status=$?; if [ $status -ne 0 ]; then echo "verilator_build.sh: the build in $dir failed" >&2; fi' EXIT

# Builds of GSN_O0_BUILDS, make patterns of their folders below
# GSN_BUILD_ROOT, compile their own code at -O0.
name=${dir#"${GSN_BUILD_ROOT:-build}"/}
for pattern in ${GSN_O0_BUILDS:-}; do
  # shellcheck disable=SC2053
  if [[ $name == ${pattern/\%/*} ]]; then
    optimization=(OPT_FAST=-O0 OPT_GLOBAL=-O0)
    break
  fi
done

# Coverage builds
# With GSN_COVERAGE_DATA set, a build whose folder below GSN_BUILD_ROOT matches
# one of the make patterns of GSN_COVERAGE_BUILDS is verilated with
# GSN_COVERAGE_FLAGS and links the coverage twin of the run-time library.
coverage=()
if [ -n "${GSN_COVERAGE_DATA:-}" ]; then
  for pattern in ${GSN_COVERAGE_BUILDS:-}; do
    # shellcheck disable=SC2053
    if [[ $name == ${pattern/\%/*} ]]; then
      read -r -a coverage <<< "${GSN_COVERAGE_FLAGS:-}"
      runtime=${runtime}_coverage
      break
    fi
  done
fi

mkdir -p "$dir"
"$verilator" "$@" "${coverage[@]}" -Mdir "$dir" -o sim --top-module "$top"

# A build verilated with other switches or C++ flags compiles its own library.
# The copies are touched, so that they are newer than the makefile Verilator
# has just written and are not compiled again.
# A library file that the module above does not need is compiled in the build.
if [ -f "$runtime/flags.txt" ] && flags_of "$dir" "$top" | cmp -s - "$runtime/flags.txt"; then
  for object in $(globals_of "$dir" "$top"); do
    if [ -f "$runtime/$object" ]; then
      cp "$runtime/$object" "$dir/$object"
      touch "$dir/$object"
    fi
  done
fi

$make_command --no-print-directory -C "$dir" -f "V$top.mk" "${jobs[@]}" "${optimization[@]}" sim

# The objects of all builds of a test run take several gigabytes.
rm -f "$dir/V$top"* "$dir"/*.o "$dir"/*.d

# Coverage
# In a coverage build, sim becomes a script that gives every run its own data
# file in GSN_COVERAGE_DATA, because tests run side by side from the same
# folder and several runs share one binary.
if [ "${#coverage[@]}" -gt 0 ]; then
  mv "$dir/sim" "$dir/sim.bin"
  cat > "$dir/sim" << EOF
#!/usr/bin/env bash
mkdir -p "$GSN_COVERAGE_DATA"
data=\$(mktemp --suffix=.dat "$GSN_COVERAGE_DATA/\${GSN_TEST_NAME:-run}.${dir//\//.}.XXXXXX")
exec "\$(dirname "\$0")/sim.bin" "\$@" "+verilator+coverage+file+\$data"
EOF
  chmod +x "$dir/sim"
fi
