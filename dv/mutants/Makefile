# Mutation testing: every active row of mutants.tsv, or one row by its id (make m07)

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

PYTHON ?= python3
JOBS ?= 4
TIMEOUT ?= 1800

IDS := $(shell awk -F'\t' '/^m[0-9]/ {print $$1}' mutants.tsv)
# The result files of the proofs and of the active rows, one make target each, so that the
# rows share the caller's job server
RESULTS := $(shell $(PYTHON) run.py --list)

.PHONY: mutants rows mutants-all equiv $(IDS)

# Each row's builds are sub-makes of its recipe (the + line), so they take their jobs from
# the same job server
mutants:
	@rm -f $(RESULTS)
	@$(MAKE) --no-print-directory -k rows || true
	@$(PYTHON) run.py --report

rows: $(RESULTS)

$(RESULTS):
	+@$(PYTHON) run.py --timeout $(TIMEOUT) --one $@

mutants-all:
	$(PYTHON) run.py --all --tests-only --jobs $(JOBS) --timeout $(TIMEOUT)

equiv:
	$(PYTHON) run.py --prove --jobs $(JOBS) --timeout $(TIMEOUT)

$(IDS):
	$(PYTHON) run.py --timeout $(TIMEOUT) $@
