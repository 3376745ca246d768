ROOT      ?= $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/locdcmp
JOBS      ?= 2
COV_DATA  ?= $(ROOT)/build/cov
RAM_1R1W  ?= $(ROOT)/rtl/pdl_ram_1r1w.sv

RTL = $(ROOT)/rtl/pdl_pkg.sv \
      $(ROOT)/rtl/pdl_fifo.sv \
      $(RAM_1R1W) \
      $(ROOT)/rtl/pdl_loc_awc.sv \
      $(ROOT)/rtl/pdl_loc_map.sv \
      $(ROOT)/rtl/pdl_loc_lane.sv \
      $(ROOT)/rtl/pdl_loc.sv \
      $(ROOT)/rtl/pdl_dcmp_lane.sv \
      $(ROOT)/rtl/pdl_dcmp.sv

TB = $(CURDIR)/pdl_loc_tb_pkg.sv $(CURDIR)/tb_pdl_loc.sv

# The testbench is built with the default warnings; the units are linted with -Wall under
# lint. Width warnings are off because the testbench mixes int counters with sized fields.
VFLAGS = --main --exe --timing --assert --timescale 1ns/1ps \
         -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
         --x-initial unique --x-assign unique \
         -CFLAGS -O1 --top-module tb_pdl_loc $(CURDIR)/lint.vlt

# Verilator writes the C++, and a make of the model folder compiles it, joining the caller's
# job server or running JOBS at a time without one.
COMPILE = $(MAKE) -C $(1) -f $(2).mk $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

# The plain models, which the mutant runs build in copies of the tree, are verilated from
# paths relative to the tree, so that every copy gives the same C++ and hits the compiler cache.
rel = $(patsubst -I$(ROOT)/%,-I%,$(patsubst $(ROOT)/%,%,$(1)))

# The tests run on models built with line coverage of the RTL (the testbench is left out by
# the configuration file). The plain models stay for the mutant runs.
COV_FLAGS = --coverage-line $(ROOT)/dv/scripts/coverage.vlt
COV_BUILD = $(BUILD_DIR)/cov

.PHONY: all lint test rate known cov-build clean

all: lint test

# The assertions' disable iff reads rst_ni synchronously (SYNCASYNCNET). The package
# functions read a few fields of the configuration struct (UNUSEDSIGNAL in pdl_pkg), and the
# RAM wrapper's address range assertion is constant for power-of-two depths (UNSIGNED).
lint:
	verilator --lint-only -Wall -Wno-SYNCASYNCNET $(ROOT)/rtl/lint/waivers.vlt \
	  $(CURDIR)/lint.vlt $(RTL) --top-module pdl_loc
	verilator --lint-only -Wall -Wno-SYNCASYNCNET $(ROOT)/rtl/lint/waivers.vlt \
	  $(CURDIR)/lint.vlt $(RTL) --top-module pdl_dcmp
	slang -q --top pdl_loc --top pdl_dcmp $(RTL)

$(BUILD_DIR)/small/Vtb_pdl_loc: $(RTL) $(TB)
	mkdir -p $(BUILD_DIR)/small
	cd $(ROOT) && verilator $(call rel,$(VFLAGS)) -GLargeBuild=0 --Mdir $(BUILD_DIR)/small \
	  $(call rel,$(RTL) $(TB))
	$(call COMPILE,$(BUILD_DIR)/small,Vtb_pdl_loc)

$(BUILD_DIR)/rate-%/Vtb_pdl_dcmp_rate: $(RTL) $(CURDIR)/pdl_loc_tb_pkg.sv $(CURDIR)/tb_pdl_dcmp_rate.sv
	mkdir -p $(BUILD_DIR)/rate-$*
	cd $(ROOT) && verilator $(call rel,$(subst tb_pdl_loc,tb_pdl_dcmp_rate,$(VFLAGS))) \
	  -GLargeBuild=$(if $(filter large,$*),1,0) --Mdir $(BUILD_DIR)/rate-$* \
	  $(call rel,$(RTL) $(CURDIR)/pdl_loc_tb_pkg.sv $(CURDIR)/tb_pdl_dcmp_rate.sv)
	$(call COMPILE,$(BUILD_DIR)/rate-$*,Vtb_pdl_dcmp_rate)

$(BUILD_DIR)/large/Vtb_pdl_loc: $(RTL) $(TB)
	mkdir -p $(BUILD_DIR)/large
	cd $(ROOT) && verilator $(call rel,$(VFLAGS)) -GLargeBuild=1 --Mdir $(BUILD_DIR)/large \
	  $(call rel,$(RTL) $(TB))
	$(call COMPILE,$(BUILD_DIR)/large,Vtb_pdl_loc)

$(COV_BUILD)/%/Vtb_pdl_loc: $(RTL) $(TB) $(ROOT)/dv/scripts/coverage.vlt
	mkdir -p $(COV_BUILD)/$*
	verilator $(VFLAGS) $(COV_FLAGS) -GLargeBuild=$(if $(filter large,$*),1,0) \
	  --Mdir $(COV_BUILD)/$* $(RTL) $(TB)
	$(call COMPILE,$(COV_BUILD)/$*,Vtb_pdl_loc)

$(COV_BUILD)/rate-%/Vtb_pdl_dcmp_rate: $(RTL) $(CURDIR)/pdl_loc_tb_pkg.sv $(CURDIR)/tb_pdl_dcmp_rate.sv \
  $(ROOT)/dv/scripts/coverage.vlt
	mkdir -p $(COV_BUILD)/rate-$*
	verilator $(subst tb_pdl_loc,tb_pdl_dcmp_rate,$(VFLAGS)) $(COV_FLAGS) \
	  -GLargeBuild=$(if $(filter large,$*),1,0) --Mdir $(COV_BUILD)/rate-$* $(RTL) \
	  $(CURDIR)/pdl_loc_tb_pkg.sv $(CURDIR)/tb_pdl_dcmp_rate.sv
	$(call COMPILE,$(COV_BUILD)/rate-$*,Vtb_pdl_dcmp_rate)

cov-build: $(COV_BUILD)/small/Vtb_pdl_loc $(COV_BUILD)/large/Vtb_pdl_loc \
  $(COV_BUILD)/rate-small/Vtb_pdl_dcmp_rate $(COV_BUILD)/rate-large/Vtb_pdl_dcmp_rate

# Each line of tests.list: name, build, seed, plusargs. Known issues are run by "known".
test: cov-build rate
	BUILD_DIR=$(COV_BUILD) COV_DIR=$(COV_DATA)/loc ./run_tests.sh tests.list

# Decompressor rate, one block per clock per lane
rate: $(COV_BUILD)/rate-small/Vtb_pdl_dcmp_rate $(COV_BUILD)/rate-large/Vtb_pdl_dcmp_rate
	mkdir -p $(COV_DATA)/loc
	set -e; for b in small large; do \
	  rm -f $(COV_DATA)/loc/rate.$$b.dat; \
	  $(COV_BUILD)/rate-$$b/Vtb_pdl_dcmp_rate +verilator+seed+5101 +verilator+rand+reset+2 \
	    +verilator+coverage+file+$(COV_DATA)/loc/rate.$$b.dat >$(COV_BUILD)/rate-$$b.log 2>&1; \
	  grep -q "^PASS tb_pdl_dcmp_rate" $(COV_BUILD)/rate-$$b.log && echo "PASS rate-$$b" || \
	    { echo "FAIL rate-$$b"; exit 1; }; \
	done

known: $(BUILD_DIR)/small/Vtb_pdl_loc $(BUILD_DIR)/large/Vtb_pdl_loc
	BUILD_DIR=$(BUILD_DIR) ./run_tests.sh known.list

clean:
	rm -rf $(BUILD_DIR)/small $(BUILD_DIR)/large $(BUILD_DIR)/rate-small $(BUILD_DIR)/rate-large \
	  $(COV_BUILD) $(BUILD_DIR)/*.log
