ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/vpack/model
VERILATOR ?= verilator
SIM   := $(BUILD)/Vpdl_ref_selftest
JOBS  ?= 2

SOURCES := $(ROOT)/rtl/pdl_pkg.sv $(ROOT)/dv/env/pdl_ref_pkg.sv pdl_ref_selftest.sv

.PHONY: build run run8 run10 clean

build: $(SIM)

$(SIM): $(SOURCES) $(ROOT)/dv/env/pdl_ref_model.sv
	mkdir -p $(BUILD)
	$(VERILATOR) --main --exe --timing --top-module pdl_ref_selftest -Wno-fatal -Wno-WIDTHTRUNC \
	  -Wno-WIDTHEXPAND -I$(ROOT)/dv/env --Mdir $(BUILD) -o Vpdl_ref_selftest $(SOURCES)
	$(MAKE) -C $(BUILD) -f Vpdl_ref_selftest.mk $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

# Full pictures at both depths, about two minutes of one core each
run: run8 run10

run8: build
	$(SIM) +seed=11 +depths=8

run10: build
	$(SIM) +seed=12 +depths=10

clean:
	rm -rf $(BUILD)
