# Register block unit test on the large, small and formal builds

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT := $(abspath ../../..)
BUILD := $(ROOT)/build/unit/regs
BUILDS := large small formal
SEED ?= 1

define_large :=
define_small := +define+FL2_CFG_SMALL
define_formal := +define+FL2_CFG_FORMAL

SOURCES := $(ROOT)/rtl/fl2_pkg.sv $(ROOT)/rtl/if/fl2_apb_if.sv $(ROOT)/rtl/if/fl2_cfg_bus_if.sv \
  -F $(ROOT)/rtl/regs/regs.f -F $(ROOT)/rtl/regs/sva.f $(abspath fl2_regs_tb.sv)

# The C++ is compiled without optimisation, in two files, and is a sub-make on the caller's job
# server
CXX_OPT ?= -O0
DEPENDS := $(shell find $(ROOT)/rtl $(ROOT)/dv/models -name '*.sv' -o -name '*.f' -o -name '*.vlt') \
  $(wildcard *.sv)

.PHONY: test clean

test: $(addprefix run-,$(BUILDS))

$(addprefix run-,$(BUILDS)): run-%: build-%
	$(BUILD)/$*/fl2_regs_tb +verilator+seed+$(SEED) +verilator+rand+reset+2

$(addprefix build-,$(BUILDS)): build-%: $(BUILD)/%/fl2_regs_tb

$(BUILD)/%/fl2_regs_tb: $(DEPENDS)
	@mkdir -p $(BUILD)/$*
	verilator --main --exe --output-groups 2 --timing --assert -Wall -Wno-fatal \
	  --x-initial unique --x-assign unique $(define_$*) \
	  $(ROOT)/rtl/lint/verilator.vlt $(SOURCES) \
	  --top-module fl2_regs_tb -Mdir $(BUILD)/$* -o fl2_regs_tb
	$(MAKE) --no-print-directory -C $(BUILD)/$* -f Vfl2_regs_tb.mk \
	  OPT_FAST=$(CXX_OPT) OPT_SLOW=$(CXX_OPT) OPT_GLOBAL=$(CXX_OPT)

clean:
	rm -rf $(BUILD)
