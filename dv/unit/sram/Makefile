# RAM wrapper and SRAM back-door unit test

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT := $(abspath ../../..)
BUILD := $(ROOT)/build/unit/sram
SEED ?= 1

SOURCES := -F $(ROOT)/dv/models/sram/sram.f -F $(ROOT)/rtl/mem/mem.f \
  $(abspath fl2_sram_check_1p.sv fl2_sram_check_2p.sv fl2_sram_tb.sv)

.PHONY: test build clean

test: build
	$(BUILD)/fl2_sram_tb +verilator+seed+$(SEED) +verilator+rand+reset+2

build:
	@mkdir -p $(BUILD)
	verilator --binary --timing -Wall -Wno-fatal --assert \
	  --x-initial unique --x-assign unique +define+FL2_SRAM_BACKDOOR \
	  $(ROOT)/rtl/lint/verilator.vlt $(SOURCES) \
	  --top-module fl2_sram_tb -Mdir $(BUILD) -o fl2_sram_tb -j 4

clean:
	rm -rf $(BUILD)
