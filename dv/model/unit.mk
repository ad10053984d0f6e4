# Reference model, scenes and case generator

GSN_MODEL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
GSN_MODEL_BUILD ?= build/model

TESTS += model-selftest

.PHONY: model-selftest model-cases model-envelope

# Bytecode stays out of the source tree.
model-selftest: export PYTHONDONTWRITEBYTECODE = 1
model-selftest:
	@mkdir -p $(GSN_MODEL_BUILD)
	@if python3 -c 'import pytest' 2>/dev/null; then \
	  cd $(GSN_MODEL_DIR)/.. && python3 -m pytest -q -p no:cacheprovider model; \
	else \
	  cd $(GSN_MODEL_DIR)/.. && python3 -m unittest discover -s model -t .; \
	fi

model-cases: export PYTHONDONTWRITEBYTECODE = 1
model-cases:
	python3 $(GSN_MODEL_DIR)/../tests/cases/cases.py $(GSN_MODEL_BUILD)/cases

model-envelope: export PYTHONDONTWRITEBYTECODE = 1
model-envelope:
	@mkdir -p $(GSN_MODEL_BUILD)
	python3 $(GSN_MODEL_DIR)/pace_envelope.py | tee $(GSN_MODEL_BUILD)/envelope.txt
