# Bank smoke test: one miss, hit, upgrade, write-back and eviction per build

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT := $(abspath ../../..)
BUILD := $(ROOT)/build/unit/bank_smoke
CONFIGS := large small formal

define_large :=
define_small := +define+FL2_CFG_SMALL
define_formal := +define+FL2_CFG_FORMAL

SOURCES := $(ROOT)/rtl/fl2_pkg.sv $(sort $(wildcard $(ROOT)/rtl/if/*.sv)) \
  -F $(ROOT)/dv/models/sram/sram.f -F $(ROOT)/rtl/mem/mem.f -F $(ROOT)/rtl/array/array.f \
  -F $(ROOT)/rtl/bank/bank.f -F $(ROOT)/rtl/bank/sva.f \
  $(abspath fl2_bank_smoke_tb.sv)

# The C++ is compiled without optimisation, in two files, and is a sub-make on the caller's job
# server
CXX_OPT ?= -O0
DEPENDS := $(shell find $(ROOT)/rtl $(ROOT)/dv/models -name '*.sv' -o -name '*.f' -o -name '*.vlt') \
  $(wildcard *.sv)

.PHONY: test build clean $(addprefix test-,$(CONFIGS)) $(addprefix build-,$(CONFIGS))

test: $(addprefix test-,$(CONFIGS))

build: $(addprefix build-,$(CONFIGS))

$(addprefix test-,$(CONFIGS)): test-%: build-%
	$(BUILD)/$*/fl2_bank_smoke_tb +verilator+seed+1 +verilator+rand+reset+2

$(addprefix build-,$(CONFIGS)): build-%: $(BUILD)/%/fl2_bank_smoke_tb

$(BUILD)/%/fl2_bank_smoke_tb: $(DEPENDS)
	@mkdir -p $(BUILD)/$*
	verilator --main --exe --output-groups 2 --timing -Wall -Wno-fatal --assert \
	  --x-initial unique --x-assign unique $(define_$*) +define+FL2_SRAM_BACKDOOR \
	  $(ROOT)/rtl/lint/verilator.vlt $(SOURCES) \
	  --top-module fl2_bank_smoke_tb -Mdir $(BUILD)/$* -o fl2_bank_smoke_tb > $(BUILD)/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/$*/build.log; exit 1; }
	$(MAKE) --no-print-directory -C $(BUILD)/$* -f Vfl2_bank_smoke_tb.mk \
	  OPT_FAST=$(CXX_OPT) OPT_SLOW=$(CXX_OPT) OPT_GLOBAL=$(CXX_OPT) >> $(BUILD)/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/$*/build.log; exit 1; }

clean:
	rm -rf $(BUILD)
