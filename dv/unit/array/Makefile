# Array controller unit test on the large, small and formal builds

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT := $(abspath ../../..)
BUILD := $(ROOT)/build/unit/array
BUILDS := large small formal
SEED ?= 1

define_large :=
define_small := +define+FL2_CFG_SMALL
define_formal := +define+FL2_CFG_FORMAL

SOURCES := $(ROOT)/rtl/fl2_pkg.sv $(ROOT)/rtl/if/fl2_array_if.sv \
  -F $(ROOT)/dv/models/sram/sram.f -F $(ROOT)/rtl/mem/mem.f -F $(ROOT)/rtl/array/array.f \
  -F $(ROOT)/rtl/array/sva.f $(abspath fl2_array_tb.sv)

# The C++ is compiled without optimisation, in two files, and is a sub-make on the caller's job
# server
CXX_OPT ?= -O0
DEPENDS := $(shell find $(ROOT)/rtl $(ROOT)/dv/models -name '*.sv' -o -name '*.f' -o -name '*.vlt') \
  $(wildcard *.sv)

.PHONY: test clean $(addprefix build-,$(BUILDS)) $(addprefix run-,$(BUILDS))

test: $(addprefix run-,$(BUILDS))

$(addprefix run-,$(BUILDS)): run-%: build-%
	$(BUILD)/$*/fl2_array_tb +verilator+seed+$(SEED) +verilator+rand+reset+2

$(addprefix build-,$(BUILDS)): build-%: $(BUILD)/%/fl2_array_tb

$(BUILD)/%/fl2_array_tb: $(DEPENDS)
	@mkdir -p $(BUILD)/$*
	verilator --main --exe --output-groups 2 --timing --assert -Wall -Wno-fatal \
	  --x-initial unique --x-assign unique +define+FL2_SRAM_BACKDOOR $(define_$*) \
	  $(ROOT)/rtl/lint/verilator.vlt $(SOURCES) \
	  --top-module fl2_array_tb -Mdir $(BUILD)/$* -o fl2_array_tb
	$(MAKE) --no-print-directory -C $(BUILD)/$* -f Vfl2_array_tb.mk \
	  OPT_FAST=$(CXX_OPT) OPT_SLOW=$(CXX_OPT) OPT_GLOBAL=$(CXX_OPT)

clean:
	rm -rf $(BUILD)
