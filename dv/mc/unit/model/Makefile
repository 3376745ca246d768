ROOT  := $(abspath ../../../..)
BUILD ?= $(ROOT)/build/mc/model
VERILATOR ?= verilator
JOBS  ?= 2

PACKAGES := $(ROOT)/rtl/pdl_pkg.sv $(ROOT)/rtl/pdl_mc_pkg.sv $(ROOT)/dv/mc/env/pdl_mc_ref_pkg.sv
VFLAGS   := --binary --timing -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-SYMRSVDWORD \
            -I$(ROOT)/dv/mc/env $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(JOBS))

MODEL_SIM := $(BUILD)/model/Vpdl_mc_ref_selftest
PORT_SIM  := $(BUILD)/port/Vpdl_mc_port_selftest

.PHONY: build test test-model test-port clean

build: $(MODEL_SIM) $(PORT_SIM)

$(MODEL_SIM): $(PACKAGES) pdl_mc_ref_selftest.sv
	mkdir -p $(BUILD)/model
	$(VERILATOR) $(VFLAGS) --top-module pdl_mc_ref_selftest --Mdir $(BUILD)/model \
	  -o Vpdl_mc_ref_selftest $(PACKAGES) pdl_mc_ref_selftest.sv

$(PORT_SIM): $(PACKAGES) $(ROOT)/dv/mc/env/pdl_mc_port_if.sv $(ROOT)/dv/mc/env/pdl_mc_port_model.svh \
             pdl_mc_port_selftest.sv
	mkdir -p $(BUILD)/port
	$(VERILATOR) $(VFLAGS) --top-module pdl_mc_port_selftest --Mdir $(BUILD)/port \
	  -o Vpdl_mc_port_selftest $(PACKAGES) $(ROOT)/dv/mc/env/pdl_mc_port_if.sv pdl_mc_port_selftest.sv

test: test-model test-port

test-model: $(MODEL_SIM)
	cd $(BUILD)/model && $(MODEL_SIM)

test-port: $(PORT_SIM)
	cd $(BUILD)/port && $(PORT_SIM)

clean:
	rm -rf $(BUILD)
