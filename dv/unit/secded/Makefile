# SECDED encoder and decoder unit test

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT := $(abspath ../../..)
BUILD := $(ROOT)/build/unit/secded
SEED ?= 1

SOURCES := $(ROOT)/rtl/fl2_pkg.sv $(ROOT)/rtl/array/fl2_secded_pkg.sv \
  $(ROOT)/rtl/array/fl2_secded_enc.sv $(ROOT)/rtl/array/fl2_secded_dec.sv \
  $(abspath fl2_secded_check.sv fl2_secded_tb.sv)

.PHONY: test build clean

test: build
	$(BUILD)/fl2_secded_tb +verilator+seed+$(SEED)

build:
	@mkdir -p $(BUILD)
	verilator --binary --timing -Wall -Wno-fatal --assert $(ROOT)/rtl/lint/verilator.vlt \
	  $(SOURCES) --top-module fl2_secded_tb -Mdir $(BUILD) -o fl2_secded_tb -j 4

clean:
	rm -rf $(BUILD)
