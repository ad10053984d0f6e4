# gatesyn script for one synthesis run at the slow corner, called from synth.mk

# Settings
array set setting {
  top {} list {} sdc {} out {} threads 1 libs {} macro_libs {} dont_use {}
  defines {} reset {} stages {} keep {} sdc_dir {}
}
foreach word $argv {
  set at [string first = $word]
  if {$at < 1} {
    error "synth.tcl: '$word' is not name=value"
  }
  set name [string range $word 0 [expr {$at - 1}]]
  if {![info exists setting($name)]} {
    error "synth.tcl: no setting '$name'"
  }
  set setting($name) [string range $word [expr {$at + 1}] end]
}
foreach name {top list sdc out libs} {
  if {$setting($name) eq {}} {
    error "synth.tcl: '$name' is not set"
  }
}

# File list
# The lists use the words that the simulators share. A word that this reader
# does not know stops the run, so that no define or file is silently lost.
set sources {}
set includes {}
set defines $setting(defines)

proc read_list {path} {
  global sources includes defines
  set folder [file dirname $path]
  set handle [open $path]
  set text [read $handle]
  close $handle
  foreach line [split $text \n] {
    regsub {//.*$} $line {} line
    set words [regexp -all -inline {\S+} $line]
    for {set index 0} {$index < [llength $words]} {incr index} {
      set word [lindex $words $index]
      switch -glob -- $word {
        -F {
          incr index
          read_list [file join $folder [lindex $words $index]]
        }
        -f {
          incr index
          read_list [lindex $words $index]
        }
        +define+* {
          foreach item [lrange [split $word +] 2 end] {
            if {$item ne {}} {
              lappend defines $item
            }
          }
        }
        +incdir+* {
          foreach item [lrange [split $word +] 2 end] {
            if {$item ne {}} {
              lappend includes [file join $folder $item]
            }
          }
        }
        -* - +* {
          error "synth.tcl: $path: unknown word '$word'"
        }
        default {
          lappend sources [file join $folder $word]
        }
      }
    }
  }
}

read_list $setting(list)

# Libraries
# The standard cells come first, since the first library sets the units
# (ps). The macros' Liberty is in ns and is read last.
foreach library [concat $setting(libs) $setting(macro_libs)] {
  read_liberty $library
}
if {$setting(dont_use) ne {}} {
  set_dont_use $setting(dont_use)
}
set_thread_count $setting(threads)

# Design
set options [list -top $setting(top)]
foreach item $includes {
  lappend options -include $item
}
foreach item $defines {
  lappend options -define $item
}
read_rtl {*}$options $sources

# Instances of the top named by keep are built in place, with the times of
# the whole design and the ports of their text, so that the netlist has a pin
# for every port bit. They are named by instance, because a module kept by
# name would also stay whole inside the other units that hold it.
if {$setting(keep) ne {}} {
  set named {}
  foreach instance $setting(keep) {
    lappend named $instance/*
  }
  set_keep_hierarchy -in_place -as_named $named
}
if {$setting(reset) ne {}} {
  set_reset_inputs $setting(reset)
}

# Registers store the value of the source, never its complement, so that an
# equivalence check can pair them with the RTL by name.
set_design_rules -same_polarity

# A table that the constraints read from another folder must be let in
if {$setting(sdc_dir) ne {}} {
  read_sdc -read_dir $setting(sdc_dir) $setting(sdc)
} else {
  read_sdc $setting(sdc)
}

# Inner stages guide the equivalence checker and leave the netlist as it is
set stage_options {}
if {$setting(stages) ne {}} {
  lappend stage_options -stages $setting(stages)
}
synthesize -removed $setting(out)/removed.txt {*}$stage_options

# Reports
set out $setting(out)
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 20 > $out/paths.txt
report_checks -path_count 1000 -format end > $out/endpoints.txt
report_cell_usage > $out/cells.txt
if {$setting(keep) ne {}} {
  report_borders > $out/borders.txt
}

write_netlist $out/netlist.v
