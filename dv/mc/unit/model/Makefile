ROOT  := $(abspath ../../../..)
BUILD ?= $(ROOT)/build/mc/model
VERILATOR ?= verilator
JOBS  ?= 2
SIM   := $(BUILD)/Vpdl_mc_ref_selftest

SOURCES := $(ROOT)/rtl/pdl_pkg.sv $(ROOT)/rtl/pdl_mc_pkg.sv $(ROOT)/dv/mc/env/pdl_mc_ref_pkg.sv \
           pdl_mc_ref_selftest.sv

.PHONY: build test clean

build: $(SIM)

$(SIM): $(SOURCES)
	mkdir -p $(BUILD)
	$(VERILATOR) --binary --top-module pdl_mc_ref_selftest -Wno-fatal -Wno-WIDTHEXPAND \
	  -Wno-WIDTHTRUNC -Wno-DECLFILENAME --Mdir $(BUILD) -o Vpdl_mc_ref_selftest $(SOURCES) \
	  $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(JOBS))

test: build
	$(SIM)

clean:
	rm -rf $(BUILD)
