# Equivalence proofs of surviving mutants
# Each run rebuilds its mutated copy from the mutant table and passes only when
# eqy reports PASS within MUTANT_PROOF_TIMEOUT seconds. A failed, undecided,
# stopped or crashed proof fails the target.
MUTANT_PROOF_DIR := $(BUILD)/mutant_proofs
MUTANT_PROOF_TIMEOUT ?= 3600
MUTANT_PROOF_JOBS ?= 2
MUTANT_PROOF_TOOLS := eqy sby yosys yosys-abc
MUTANT_PROOFS ?= M16 M19 M30 M42

.PHONY: mutant-proofs

mutant-proofs:
	@for tool in $(MUTANT_PROOF_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "mutant-proofs: $$tool is not on PATH" >&2; exit 1; }; \
	done
	@mkdir -p $(MUTANT_PROOF_DIR)
	@failed=0; \
	for id in $(MUTANT_PROOFS); do \
	  dir=$(MUTANT_PROOF_DIR)/$$id; log=$$dir/eqy.log; rc=0; \
	  rm -rf $$dir; \
	  if ! python3 formal/mutants/apply.py $$id $$dir > /dev/null; then \
	    failed=$$((failed + 1)); echo "FAIL $$id: no mutated copy"; continue; \
	  fi; \
	  start=$$(date +%s); \
	  timeout $(MUTANT_PROOF_TIMEOUT) eqy -j $(MUTANT_PROOF_JOBS) -d $$dir/eqy formal/mutants/$$id.eqy \
	    > $$log 2>&1 || rc=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 0 ] && grep -q "DONE (PASS" $$log; then \
	    echo "PASS $$id ($$seconds s)"; \
	  else \
	    failed=$$((failed + 1)); \
	    if [ $$rc -eq 124 ]; then echo "FAIL $$id: timed out after $(MUTANT_PROOF_TIMEOUT) s, log in $$log"; \
	    else echo "FAIL $$id: eqy exit $$rc, log in $$log"; fi; \
	    { grep -E "Failed to prove|ERROR" $$log || tail -n 3 $$log; } | head -n 5 | sed 's/^/     /'; \
	  fi; \
	done; \
	[ $$failed -eq 0 ]
