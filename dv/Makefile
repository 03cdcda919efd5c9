# Top-level testbench: both builds, every listed test, one summary

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT := $(abspath $(CURDIR)/..)
BUILD_DIR ?= $(ROOT)/build/tb
BUILDS := large small
JOBS ?= 2
TIMEOUT ?= 300
ONLY ?=

# The C++ is compiled without optimisation: the tests simulate for about a minute in all,
# while an optimised compile of the flattened design takes several.
VERILATOR ?= verilator
CXX_OPT ?= -O0
VERILATOR_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
  --timescale 1ns/1ps --top-module fl2_tb -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
  +define+FL2_SRAM_BACKDOOR \
  -MAKEFLAGS "OPT_FAST=$(CXX_OPT) OPT_SLOW=$(CXX_OPT) OPT_GLOBAL=$(CXX_OPT)"

SOURCES := $(shell find $(ROOT)/rtl tb models tests -name '*.sv' -o -name '*.svh' -o -name '*.f')

TB_FILES := -F $(ROOT)/rtl/fl2_sva.f -F models/sram/sram.f -F models/axi_mem/axi_mem.f \
  -F models/apb/apb.f tb/fl2_tb_pkg.sv tb/fl2_tb.sv \
  +incdir+tb +incdir+tests/random +incdir+tests/directed +incdir+tests/ecc

.PHONY: test $(addprefix build-,$(BUILDS))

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
	  --only "$(ONLY)" "$${failed[@]}"

$(addprefix build-,$(BUILDS)): build-%: $(BUILD_DIR)/%/Vfl2_tb

$(BUILD_DIR)/%/Vfl2_tb: $(SOURCES)
	$(VERILATOR) $(VERILATOR_FLAGS) -Mdir $(BUILD_DIR)/$* -o Vfl2_tb \
	  -F $(ROOT)/rtl/fl2_$*.f $(TB_FILES)
