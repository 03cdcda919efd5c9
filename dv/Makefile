# Top-level testbench: both builds, every listed test, one summary

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT := $(abspath $(CURDIR)/..)
BUILD_DIR ?= $(ROOT)/build/tb
BUILDS := large small large_nobackdoor
JOBS ?= 2
# Wall-clock limit of one test run. It only catches a hung simulator, because each test
# has its own cycle watchdog, so it leaves room for a loaded machine.
TIMEOUT ?= 900
ONLY ?=

# The C++ is compiled without optimisation: the tests simulate for about a minute in all,
# while an optimised compile of the flattened design takes several. It goes into
# OUTPUT_GROUPS files and is compiled after Verilator has exited, because with one file per
# job and Verilator waiting on the compile a large build took about 11 GB and was killed for
# want of memory.
VERILATOR ?= verilator
CXX_OPT ?= -O0
OUTPUT_GROUPS ?= 12
VERILATOR_FLAGS := --main --exe --timing --assert --x-initial unique --x-assign unique \
  --timescale 1ns/1ps --top-module fl2_tb -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
  --output-groups $(OUTPUT_GROUPS) $(EXTRA_VERILATOR_FLAGS)

# The large_nobackdoor build compiles the RAM wrappers as they are synthesized
BACKDOOR_large := +define+FL2_SRAM_BACKDOOR
BACKDOOR_small := +define+FL2_SRAM_BACKDOOR
BACKDOOR_large_nobackdoor :=
FILE_LIST_large := large
FILE_LIST_small := small
FILE_LIST_large_nobackdoor := large

SOURCES := $(shell find $(ROOT)/rtl tb models tests -name '*.sv' -o -name '*.svh' -o -name '*.f')

TB_FILES := -F $(ROOT)/rtl/fl2_sva.f -F models/sram/sram.f -F models/axi_mem/axi_mem.f \
  -F models/apb/apb.f tb/fl2_tb_pkg.sv tb/fl2_tb.sv \
  +incdir+tb +incdir+tests/random +incdir+tests/directed +incdir+tests/ecc \
  +incdir+tests/reconfig

SOAK_SEEDS ?= 20
SOAK_BUILDS := large small
SOAK_RESUME ?=
# Long runs of three use case 1 tests. They simulate more than ten times the cycles of the other
# runs, so they get their own wall-clock limit.
SOAK_LONG_TESTS ?= uc1_stress uc1_conflict uc1_all_types
SOAK_LONG_SEEDS ?= 5
SOAK_LONG_REQUESTS ?= 5000
SOAK_LONG_TIMEOUT ?= 2700

# Coverage: the shipped builds with line, branch and cover point counters, every listed test
# and the bank unit tests
COVERAGE_DIR ?= $(ROOT)/build/coverage
COVERAGE_BUILDS := large small
COVERAGE_FLAGS := --coverage-line --coverage-user
# Counters slow the longest tests to about 400 s on a loaded machine
COVERAGE_TIMEOUT ?= 900

.PHONY: test soak coverage $(addprefix build-,$(BUILDS))

# A build that fails marks all of its tests failed
test:
	@mkdir -p $(BUILD_DIR)
	@failed=(); \
	for build in $(BUILDS); do \
	  echo "building $$build"; \
	  if ! $(MAKE) --no-print-directory build-$$build > $(BUILD_DIR)/build-$$build.log 2>&1; then \
	    echo "build $$build failed:"; grep -m 20 '%Error' $(BUILD_DIR)/build-$$build.log || \
	      tail -20 $(BUILD_DIR)/build-$$build.log; \
	    failed+=(--failed-build $$build); \
	  fi; \
	done; \
	python3 tb/run_tests.py --build-dir $(BUILD_DIR) --jobs $(JOBS) --timeout $(TIMEOUT) \
	  --builds $(BUILDS) --only "$(ONLY)" "$${failed[@]}"

# Every random and use case 1 test on seeds 1 to SOAK_SEEDS, and the long runs on seeds 1 to
# SOAK_LONG_SEEDS, outside CI
soak:
	@mkdir -p $(BUILD_DIR)
	@for build in $(SOAK_BUILDS); do \
	  echo "building $$build"; \
	  $(MAKE) --no-print-directory build-$$build > $(BUILD_DIR)/build-$$build.log 2>&1 || \
	    { echo "build $$build failed, see $(BUILD_DIR)/build-$$build.log"; exit 1; }; \
	done
	python3 tb/run_tests.py --build-dir $(BUILD_DIR) --jobs $(JOBS) --timeout $(TIMEOUT) \
	  --builds $(SOAK_BUILDS) --soak $(SOAK_SEEDS) --only "$(ONLY)" $(if $(SOAK_RESUME),--resume) \
	  --soak-long-tests $(SOAK_LONG_TESTS) --soak-long-seeds $(SOAK_LONG_SEEDS) \
	  --soak-long-requests $(SOAK_LONG_REQUESTS) --soak-long-timeout $(SOAK_LONG_TIMEOUT)

$(addprefix build-,$(BUILDS)): build-%: $(BUILD_DIR)/%/Vfl2_tb

$(BUILD_DIR)/%/Vfl2_tb: $(SOURCES)
	@mkdir -p $(BUILD_DIR)
	$(VERILATOR) $(VERILATOR_FLAGS) $(BACKDOOR_$*) -Mdir $(BUILD_DIR)/$* -o Vfl2_tb \
	  -F $(ROOT)/rtl/fl2_$(FILE_LIST_$*).f $(TB_FILES)
	$(MAKE) --no-print-directory -C $(BUILD_DIR)/$* -f Vfl2_tb.mk -j $(JOBS) \
	  OPT_FAST=$(CXX_OPT) OPT_SLOW=$(CXX_OPT) OPT_GLOBAL=$(CXX_OPT)

# A build that fails, or a run that leaves no data, fails the report. Test verdicts are
# make test's business, so a failing test still adds its coverage here.
coverage:
	@mkdir -p $(COVERAGE_DIR)/data
	@rm -f $(COVERAGE_DIR)/data/*.dat $(COVERAGE_DIR)/data/runs*.txt $(COVERAGE_DIR)/merged.dat
	@for build in $(COVERAGE_BUILDS); do \
	  echo "building $$build with coverage"; \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory build-$$build BUILD_DIR=$(COVERAGE_DIR)/tb \
	    EXTRA_VERILATOR_FLAGS="$(COVERAGE_FLAGS)" > $(COVERAGE_DIR)/build-$$build.log 2>&1 || \
	    { echo "build $$build failed, see $(COVERAGE_DIR)/build-$$build.log"; exit 1; }; \
	  echo "built $$build in $$(( $$(date +%s) - start )) s"; \
	done
	@start=$$(date +%s); \
	python3 tb/run_tests.py --build-dir $(COVERAGE_DIR)/tb --jobs $(JOBS) \
	  --timeout $(COVERAGE_TIMEOUT) --builds $(COVERAGE_BUILDS) --only "$(ONLY)" \
	  --coverage-dir $(COVERAGE_DIR)/data \
	  > $(COVERAGE_DIR)/tests.log 2>&1 || true; \
	tail -1 $(COVERAGE_DIR)/tests.log; \
	echo "ran the tests in $$(( $$(date +%s) - start )) s, verdicts in $(COVERAGE_DIR)/tests.log"
	@start=$$(date +%s); \
	COVERAGE_DIR=$(COVERAGE_DIR)/data $(MAKE) --no-print-directory -C unit/bank test \
	  BUILD_DIR=$(COVERAGE_DIR)/unit/bank JOBS=$(JOBS) EXTRA_VERILATOR_FLAGS="$(COVERAGE_FLAGS)" \
	  > $(COVERAGE_DIR)/bank-unit.log 2>&1 || true; \
	echo "built and ran the bank unit tests in $$(( $$(date +%s) - start )) s, verdicts in $(COVERAGE_DIR)/bank-unit.log"
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/data/*.dat \
	  > $(COVERAGE_DIR)/merge.log 2>&1 || { cat $(COVERAGE_DIR)/merge.log; exit 1; }
	python3 coverage/report.py --root $(ROOT) --data $(COVERAGE_DIR)/merged.dat \
	  --runs $(COVERAGE_DIR)/data/runs.txt $(COVERAGE_DIR)/data/runs-bank.txt \
	  --exclusions coverage/exclusions.tsv \
	  --plan $(ROOT)/doc/test_plan.rst --details $(COVERAGE_DIR)/files.txt
