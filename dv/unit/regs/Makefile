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

.PHONY: test clean

test: $(addprefix run-,$(BUILDS))

$(addprefix run-,$(BUILDS)): run-%: build-%
	$(BUILD)/$*/fl2_regs_tb +verilator+seed+$(SEED) +verilator+rand+reset+2

$(addprefix build-,$(BUILDS)): build-%:
	@mkdir -p $(BUILD)/$*
	verilator --binary --timing --assert -Wall -Wno-fatal \
	  --x-initial unique --x-assign unique $(define_$*) \
	  $(ROOT)/rtl/lint/verilator.vlt $(SOURCES) \
	  --top-module fl2_regs_tb -Mdir $(BUILD)/$* -o fl2_regs_tb -j 4

clean:
	rm -rf $(BUILD)
