ROOT      ?= $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/vrc
JOBS      ?= 2
COV_DATA  ?= $(ROOT)/build/cov

RTL = $(ROOT)/rtl/pdl_pkg.sv \
      $(ROOT)/rtl/pdl_fifo.sv \
      $(ROOT)/rtl/pdl_ram_1r1w.sv \
      $(ROOT)/rtl/pdl_ram_1rw.sv \
      $(sort $(wildcard $(ROOT)/rtl/pdl_rc_*.sv)) \
      $(ROOT)/rtl/pdl_rc.sv

TB = $(CURDIR)/pdl_rc_tb_pkg.sv $(CURDIR)/tb_pdl_rc.sv
TB_DEPS = $(TB) $(CURDIR)/pdl_rc_tests.svh

# Width warnings are off for the testbench, which mixes int counters with sized fields. The
# unit itself is linted with -Wall under lint.
VFLAGS = --main --exe --timing --assert --timescale 1ns/1ps \
         -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
         --x-initial unique --x-assign unique \
         -CFLAGS -O1 --top-module tb_pdl_rc -I$(CURDIR)

# Verilator writes the C++, and a make of the model folder compiles it, joining the caller's
# job server or running JOBS at a time without one.
COMPILE = $(MAKE) -C $(1) -f $(2).mk $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

# The plain models, which the mutant runs build in copies of the tree, are verilated from
# paths relative to the tree, so that every copy gives the same C++ and hits the compiler cache.
rel = $(patsubst -I$(ROOT)/%,-I%,$(patsubst $(ROOT)/%,%,$(1)))

# The tests run on models built with line coverage of the RTL (the testbench is left out by
# the configuration file). The plain models stay for the mutant runs.
COV_FLAGS = --coverage-line $(ROOT)/dv/scripts/coverage.vlt

.PHONY: all lint test known build cov-build clean

all: lint test

# The large build is linted through a wrapper, because a struct parameter cannot be set
# from the command line.
lint:
	verilator --lint-only -Wall $(ROOT)/rtl/lint/waivers.vlt $(RTL) --top-module pdl_rc
	verilator --lint-only -Wall $(ROOT)/rtl/lint/waivers.vlt $(RTL) \
	  $(CURDIR)/pdl_rc_large.sv --top-module pdl_rc_large
	slang -q --top pdl_rc $(RTL)
	slang -q --top pdl_rc_large $(RTL) $(CURDIR)/pdl_rc_large.sv

build: $(BUILD_DIR)/small/Vtb_pdl_rc $(BUILD_DIR)/large/Vtb_pdl_rc

cov-build: $(BUILD_DIR)/cov/small/Vtb_pdl_rc $(BUILD_DIR)/cov/large/Vtb_pdl_rc

$(BUILD_DIR)/%/Vtb_pdl_rc: $(RTL) $(TB_DEPS)
	mkdir -p $(BUILD_DIR)/$*
	{ cd $(ROOT) && verilator $(call rel,$(VFLAGS)) -GLargeBuild=$(if $(filter large,$*),1,0) \
	  --Mdir $(BUILD_DIR)/$* $(call rel,$(RTL) $(TB)) && $(call COMPILE,$(BUILD_DIR)/$*,Vtb_pdl_rc); } \
	  > $(BUILD_DIR)/$*.build.log 2>&1 || { tail -40 $(BUILD_DIR)/$*.build.log; exit 1; }

$(BUILD_DIR)/cov/%/Vtb_pdl_rc: $(RTL) $(TB_DEPS) $(ROOT)/dv/scripts/coverage.vlt
	mkdir -p $(BUILD_DIR)/cov/$*
	{ verilator $(VFLAGS) $(COV_FLAGS) -GLargeBuild=$(if $(filter large,$*),1,0) \
	  --Mdir $(BUILD_DIR)/cov/$* $(RTL) $(TB) && $(call COMPILE,$(BUILD_DIR)/cov/$*,Vtb_pdl_rc); } \
	  > $(BUILD_DIR)/cov/$*.build.log 2>&1 || { tail -40 $(BUILD_DIR)/cov/$*.build.log; exit 1; }

# Each line of a list: name, build, seed, clock budget, plusargs
test: cov-build
	BUILD_DIR=$(BUILD_DIR)/cov COV_DIR=$(COV_DATA)/rc ./run_tests.sh tests.list

# Known failures, kept out of test
known: build
	BUILD_DIR=$(BUILD_DIR) ./run_tests.sh known.list

clean:
	rm -rf $(BUILD_DIR)/small $(BUILD_DIR)/large $(BUILD_DIR)/cov $(BUILD_DIR)/*.log
