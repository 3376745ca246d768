ROOT      ?= $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/regs
JOBS      ?= 2
SEED_SMALL ?= 1101
SEED_LARGE ?= 2202
COV_DATA  ?= $(ROOT)/build/cov

RTL = $(ROOT)/rtl/pdl_pkg.sv \
      $(ROOT)/rtl/pdl_fifo.sv \
      $(ROOT)/rtl/pdl_regs_geom.sv \
      $(ROOT)/rtl/pdl_regs_table.sv \
      $(ROOT)/rtl/pdl_regs_cnt.sv \
      $(ROOT)/rtl/pdl_regs.sv

# The power manager closes the loop of the wake threshold and the configuration error
PWR_RTL = $(ROOT)/rtl/pdl_pwr_bank.sv \
          $(ROOT)/rtl/pdl_pwr_thresh.sv \
          $(ROOT)/rtl/pdl_pwr.sv

TB = $(CURDIR)/tb_pdl_regs.sv $(CURDIR)/pdl_regs_hdr.c

# Names of every header macro that has a value, so that the test can tell a macro without a
# check. The include guard has no value and is left out.
NAMES = $(BUILD_DIR)/names/pdl_regs_names.h

# The testbench is built with the default warnings, and the unit itself is linted with -Wall
# and the project waivers under lint. Width warnings are off here because the testbench
# compares sized RTL values with 32-bit header values.
VFLAGS = --main --exe --timing --assert --timescale 1ns/1ps \
         -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
         --x-initial unique --x-assign unique \
         -CFLAGS -I$(ROOT)/sw -CFLAGS -I$(BUILD_DIR)/names -CFLAGS -O1 --top-module tb_pdl_regs

# Verilator writes the C++, and a make of the model folder compiles it, joining the caller's
# job server or running JOBS at a time without one.
COMPILE = $(MAKE) -C $(1) -f $(2).mk $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

# The plain models, which the mutant runs build in copies of the tree, are verilated from
# paths relative to the tree, so that every copy gives the same C++ and hits the compiler cache.
rel = $(patsubst -I$(ROOT)/%,-I%,$(patsubst $(ROOT)/%,%,$(1)))

# The tests run on models built with line coverage of the RTL (the testbench is left out by
# the configuration file). The plain models stay for the mutant runs.
COV_FLAGS = --coverage-line $(ROOT)/dv/scripts/coverage.vlt $(CURDIR)/coverage.vlt

.PHONY: all lint test test-small test-large clean

all: lint test

lint:
	verilator --lint-only -Wall $(ROOT)/rtl/lint/waivers.vlt $(RTL) --top-module pdl_regs
	slang --top pdl_regs $(RTL)

test: test-small test-large

$(NAMES): $(ROOT)/sw/pdl_regs.h
	mkdir -p $(@D)
	sed -n 's/^#define[[:space:]]\{1,\}\(PDL_[A-Za-z0-9_]*\)[[:space:](].*/"\1",/p' $< > $@.tmp
	test -s $@.tmp
	mv $@.tmp $@

$(BUILD_DIR)/small/Vtb_pdl_regs: $(RTL) $(PWR_RTL) $(TB) $(ROOT)/sw/pdl_regs.h $(NAMES)
	mkdir -p $(BUILD_DIR)/small
	cd $(ROOT) && verilator $(VFLAGS) -GLargeBuild=0 --Mdir $(BUILD_DIR)/small \
	  $(call rel,$(RTL) $(PWR_RTL) $(filter %.sv,$(TB))) $(filter-out %.sv,$(TB))
	$(call COMPILE,$(BUILD_DIR)/small,Vtb_pdl_regs)

$(BUILD_DIR)/large/Vtb_pdl_regs: $(RTL) $(PWR_RTL) $(TB) $(ROOT)/sw/pdl_regs.h $(NAMES)
	mkdir -p $(BUILD_DIR)/large
	cd $(ROOT) && verilator $(VFLAGS) -GLargeBuild=1 --Mdir $(BUILD_DIR)/large \
	  $(call rel,$(RTL) $(PWR_RTL) $(filter %.sv,$(TB))) $(filter-out %.sv,$(TB))
	$(call COMPILE,$(BUILD_DIR)/large,Vtb_pdl_regs)

$(BUILD_DIR)/cov/%/Vtb_pdl_regs: $(RTL) $(PWR_RTL) $(TB) $(ROOT)/sw/pdl_regs.h $(NAMES) \
                                 $(ROOT)/dv/scripts/coverage.vlt $(CURDIR)/coverage.vlt
	mkdir -p $(BUILD_DIR)/cov/$*
	verilator $(VFLAGS) $(COV_FLAGS) -GLargeBuild=$(if $(filter large,$*),1,0) \
	  --Mdir $(BUILD_DIR)/cov/$* $(RTL) $(PWR_RTL) $(TB)
	$(call COMPILE,$(BUILD_DIR)/cov/$*,Vtb_pdl_regs)

test-small test-large: test-%: $(BUILD_DIR)/cov/%/Vtb_pdl_regs
	mkdir -p $(COV_DATA)/regs
	rm -f $(COV_DATA)/regs/$*.dat
	$< +verilator+seed+$(SEED_$(shell echo $* | tr a-z A-Z)) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(COV_DATA)/regs/$*.dat | tee $(BUILD_DIR)/$*.log
	grep -q "^PASS tb_pdl_regs" $(BUILD_DIR)/$*.log

clean:
	rm -rf $(BUILD_DIR)/small $(BUILD_DIR)/large $(BUILD_DIR)/cov $(BUILD_DIR)/names $(BUILD_DIR)/*.log
