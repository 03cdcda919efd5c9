# Mutation testing: every active row of mutants.tsv, or one row by its id (make m07)

PYTHON ?= python3
JOBS ?= 4
TIMEOUT ?= 1800

IDS := $(shell awk -F'\t' '/^m[0-9]/ {print $$1}' mutants.tsv)

.PHONY: mutants mutants-all equiv $(IDS)

# Proofs first, because a row marked equivalent is not run
mutants:
	$(PYTHON) run.py --prove --jobs $(JOBS) --timeout $(TIMEOUT)
	$(PYTHON) run.py --jobs $(JOBS) --timeout $(TIMEOUT)

mutants-all:
	$(PYTHON) run.py --all --jobs $(JOBS) --timeout $(TIMEOUT)

equiv:
	$(PYTHON) run.py --prove --jobs $(JOBS) --timeout $(TIMEOUT)

$(IDS):
	$(PYTHON) run.py --timeout $(TIMEOUT) $@
