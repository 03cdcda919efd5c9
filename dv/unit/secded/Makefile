# SECDED encoder and decoder unit test

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT := $(abspath ../../..)
BUILD := $(ROOT)/build/unit/secded
SEED ?= 1

SOURCES := $(ROOT)/rtl/fl2_pkg.sv $(ROOT)/rtl/array/fl2_secded_pkg.sv \
  $(ROOT)/rtl/array/fl2_secded_enc.sv $(ROOT)/rtl/array/fl2_secded_dec.sv \
  $(abspath fl2_secded_check.sv fl2_secded_tb.sv)

# The C++ is compiled without optimisation, in two files, and is a sub-make on the caller's job
# server
CXX_OPT ?= -O0
DEPENDS := $(shell find $(ROOT)/rtl $(ROOT)/dv/models -name '*.sv' -o -name '*.f' -o -name '*.vlt') \
  $(wildcard *.sv)

.PHONY: test build clean

test: build
	$(BUILD)/fl2_secded_tb +verilator+seed+$(SEED)

build: $(BUILD)/fl2_secded_tb

$(BUILD)/fl2_secded_tb: $(DEPENDS)
	@mkdir -p $(BUILD)
	verilator --main --exe --output-groups 2 --timing -Wall -Wno-fatal --assert $(ROOT)/rtl/lint/verilator.vlt \
	  $(SOURCES) --top-module fl2_secded_tb -Mdir $(BUILD) -o fl2_secded_tb
	$(MAKE) --no-print-directory -C $(BUILD) -f Vfl2_secded_tb.mk \
	  OPT_FAST=$(CXX_OPT) OPT_SLOW=$(CXX_OPT) OPT_GLOBAL=$(CXX_OPT)

clean:
	rm -rf $(BUILD)
