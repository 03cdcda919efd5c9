# Write-back buffer unit test on the large and small builds. The formal build has two
# write-back entries, too few for four request AWs to pass a walker one.

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT := $(abspath ../../..)
BUILD := $(ROOT)/build/unit/victim
BUILDS := large small
SEED ?= 1

define_large :=
define_small := +define+FL2_CFG_SMALL

SOURCES := $(ROOT)/rtl/fl2_pkg.sv -F $(ROOT)/rtl/mem/mem.f $(ROOT)/rtl/bank/fl2_bank_pkg.sv \
  $(ROOT)/rtl/bank/fl2_victim.sv $(ROOT)/rtl/bank/fl2_victim_sva.sv $(abspath fl2_victim_tb.sv)

# The C++ is compiled without optimisation, in two files, and is a sub-make on the caller's job
# server
CXX_OPT ?= -O0
DEPENDS := $(shell find $(ROOT)/rtl $(ROOT)/dv/models -name '*.sv' -o -name '*.f' -o -name '*.vlt') \
  $(wildcard *.sv)

.PHONY: test clean

test: $(addprefix run-,$(BUILDS))

$(addprefix run-,$(BUILDS)): run-%: build-%
	$(BUILD)/$*/fl2_victim_tb +verilator+seed+$(SEED) +verilator+rand+reset+2

$(addprefix build-,$(BUILDS)): build-%: $(BUILD)/%/fl2_victim_tb

$(BUILD)/%/fl2_victim_tb: $(DEPENDS)
	@mkdir -p $(BUILD)/$*
	verilator --main --exe --output-groups 2 --timing --assert -Wall -Wno-fatal \
	  --x-initial unique --x-assign unique $(define_$*) \
	  $(ROOT)/rtl/lint/verilator.vlt $(SOURCES) \
	  --top-module fl2_victim_tb -Mdir $(BUILD)/$* -o fl2_victim_tb
	$(MAKE) --no-print-directory -C $(BUILD)/$* -f Vfl2_victim_tb.mk \
	  OPT_FAST=$(CXX_OPT) OPT_SLOW=$(CXX_OPT) OPT_GLOBAL=$(CXX_OPT)

clean:
	rm -rf $(BUILD)
