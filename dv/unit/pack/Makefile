ROOT  := $(abspath ../../..)
BUILD := $(ROOT)/build/vpack
VERILATOR ?= verilator
COV_DATA ?= $(ROOT)/build/cov
JOBS  ?= 2

SOURCES := $(ROOT)/rtl/pdl_pkg.sv $(ROOT)/rtl/pdl_fifo.sv $(wildcard $(ROOT)/rtl/pdl_pack*.sv) \
           $(ROOT)/dv/env/pdl_ref_pkg.sv pdl_pack_tb_pkg.sv pdl_pack_tb.sv
VFLAGS  := --main --exe --timing --assert --top-module pdl_pack_tb \
           --x-initial unique --x-assign unique -Wno-fatal -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND \
           -I$(ROOT)/dv/env -I$(ROOT)/rtl

# Verilator writes the C++, and a make of the model folder compiles it, joining the caller's
# job server or running JOBS at a time without one.
COMPILE = $(MAKE) -C $(1) -f $(2).mk $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

# The plain models, which the mutant runs build in copies of the tree, are verilated from
# paths relative to the tree, so that every copy gives the same C++ and hits the compiler cache.
rel = $(patsubst -I$(ROOT)/%,-I%,$(patsubst $(ROOT)/%,%,$(1)))

# The tests run on models built with line coverage of the RTL (the testbench is left out by
# the configuration file). The plain models stay for the mutant runs.
COV_FLAGS := --coverage-line $(ROOT)/dv/scripts/coverage.vlt

.PHONY: build cov-build run clean

build: $(BUILD)/small/Vpdl_pack_tb $(BUILD)/large/Vpdl_pack_tb

$(BUILD)/small/Vpdl_pack_tb: $(SOURCES) $(ROOT)/dv/env/pdl_ref_model.sv
	mkdir -p $(BUILD)
	{ cd $(ROOT) && $(VERILATOR) $(call rel,$(VFLAGS)) -GLarge=0 --Mdir $(BUILD)/small -o Vpdl_pack_tb \
	  $(call rel,$(abspath $(SOURCES))) && \
	  $(call COMPILE,$(BUILD)/small,Vpdl_pack_tb); } > $(BUILD)/small.log 2>&1 || (tail -40 $(BUILD)/small.log; false)

$(BUILD)/large/Vpdl_pack_tb: $(SOURCES) $(ROOT)/dv/env/pdl_ref_model.sv
	mkdir -p $(BUILD)
	{ cd $(ROOT) && $(VERILATOR) $(call rel,$(VFLAGS)) -GLarge=1 --Mdir $(BUILD)/large -o Vpdl_pack_tb \
	  $(call rel,$(abspath $(SOURCES))) && \
	  $(call COMPILE,$(BUILD)/large,Vpdl_pack_tb); } > $(BUILD)/large.log 2>&1 || (tail -40 $(BUILD)/large.log; false)

cov-build: $(BUILD)/cov/small/Vpdl_pack_tb $(BUILD)/cov/large/Vpdl_pack_tb

$(BUILD)/cov/%/Vpdl_pack_tb: $(SOURCES) $(ROOT)/dv/env/pdl_ref_model.sv $(ROOT)/dv/scripts/coverage.vlt
	mkdir -p $(BUILD)/cov
	{ $(VERILATOR) $(VFLAGS) $(COV_FLAGS) -GLarge=$(if $(filter large,$*),1,0) --Mdir $(BUILD)/cov/$* \
	  -o Vpdl_pack_tb $(SOURCES) && $(call COMPILE,$(BUILD)/cov/$*,Vpdl_pack_tb); } \
	  > $(BUILD)/cov/$*.log 2>&1 || (tail -40 $(BUILD)/cov/$*.log; false)

# Every line of tests.list; known issues run but do not fail the target
run: cov-build
	./run_tests.sh $(BUILD)/cov tests.list $(COV_DATA)/pack

clean:
	rm -rf $(BUILD)/small $(BUILD)/large $(BUILD)/cov
