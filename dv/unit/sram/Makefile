# RAM wrapper and SRAM back-door unit test

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT := $(abspath ../../..)
BUILD := $(ROOT)/build/unit/sram
SEED ?= 1

SOURCES := -F $(ROOT)/dv/models/sram/sram.f -F $(ROOT)/rtl/mem/mem.f \
  $(abspath fl2_sram_check_1p.sv fl2_sram_check_2p.sv fl2_sram_tb.sv)

# The C++ is compiled without optimisation, in two files, and is a sub-make on the caller's job
# server
CXX_OPT ?= -O0
DEPENDS := $(shell find $(ROOT)/rtl $(ROOT)/dv/models -name '*.sv' -o -name '*.f' -o -name '*.vlt') \
  $(wildcard *.sv)

.PHONY: test build clean

test: build
	$(BUILD)/fl2_sram_tb +verilator+seed+$(SEED) +verilator+rand+reset+2

build: $(BUILD)/fl2_sram_tb

$(BUILD)/fl2_sram_tb: $(DEPENDS)
	@mkdir -p $(BUILD)
	verilator --main --exe --output-groups 2 --timing -Wall -Wno-fatal --assert \
	  --x-initial unique --x-assign unique +define+FL2_SRAM_BACKDOOR \
	  $(ROOT)/rtl/lint/verilator.vlt $(SOURCES) \
	  --top-module fl2_sram_tb -Mdir $(BUILD) -o fl2_sram_tb
	$(MAKE) --no-print-directory -C $(BUILD) -f Vfl2_sram_tb.mk \
	  OPT_FAST=$(CXX_OPT) OPT_SLOW=$(CXX_OPT) OPT_GLOBAL=$(CXX_OPT)

clean:
	rm -rf $(BUILD)
