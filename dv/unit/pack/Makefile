ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/vpack
VERILATOR ?= verilator

SOURCES := $(ROOT)/rtl/pdl_pkg.sv $(ROOT)/rtl/pdl_fifo.sv $(wildcard $(ROOT)/rtl/pdl_pack*.sv) \
           $(ROOT)/dv/env/pdl_ref_pkg.sv pdl_pack_tb_pkg.sv pdl_pack_tb.sv
VFLAGS  := --binary --timing --assert -j 2 --top-module pdl_pack_tb \
           --x-initial unique --x-assign unique -Wno-fatal -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND \
           -I$(ROOT)/dv/env -I$(ROOT)/rtl

.PHONY: build run clean

build: $(BUILD)/small/Vpdl_pack_tb $(BUILD)/large/Vpdl_pack_tb

$(BUILD)/small/Vpdl_pack_tb: $(SOURCES) $(ROOT)/dv/env/pdl_ref_model.sv
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) -GLarge=0 --Mdir $(BUILD)/small -o Vpdl_pack_tb $(SOURCES) > $(BUILD)/small.log 2>&1 || (tail -40 $(BUILD)/small.log; false)

$(BUILD)/large/Vpdl_pack_tb: $(SOURCES) $(ROOT)/dv/env/pdl_ref_model.sv
	mkdir -p $(BUILD)
	$(VERILATOR) $(VFLAGS) -GLarge=1 --Mdir $(BUILD)/large -o Vpdl_pack_tb $(SOURCES) > $(BUILD)/large.log 2>&1 || (tail -40 $(BUILD)/large.log; false)

# Every line of tests.list; known issues run but do not fail the target
run: build
	./run_tests.sh $(BUILD) tests.list

clean:
	rm -rf $(BUILD)/small $(BUILD)/large
