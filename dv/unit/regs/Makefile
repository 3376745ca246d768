ROOT      ?= $(abspath ../../..)
BUILD_DIR ?= $(ROOT)/build/regs
JOBS      ?= 2
SEED_SMALL ?= 1101
SEED_LARGE ?= 2202

RTL = $(ROOT)/rtl/pdl_pkg.sv \
      $(ROOT)/rtl/pdl_fifo.sv \
      $(ROOT)/rtl/pdl_regs_geom.sv \
      $(ROOT)/rtl/pdl_regs_table.sv \
      $(ROOT)/rtl/pdl_regs_cnt.sv \
      $(ROOT)/rtl/pdl_regs.sv

TB = $(CURDIR)/tb_pdl_regs.sv $(CURDIR)/pdl_regs_hdr.c

# The testbench is built with the default warnings, and the unit itself is linted with -Wall
# and the project waivers under lint. Width warnings are off here because the testbench
# compares sized RTL values with 32-bit header values.
VFLAGS = --binary --timing --assert -j $(JOBS) --timescale 1ns/1ps \
         -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
         --x-initial unique --x-assign unique \
         -CFLAGS -I$(ROOT)/sw -CFLAGS -O1 --top-module tb_pdl_regs

.PHONY: all lint test test-small test-large clean

all: lint test

lint:
	verilator --lint-only -Wall $(ROOT)/rtl/lint/waivers.vlt $(RTL) --top-module pdl_regs
	slang --top pdl_regs $(RTL)

test: test-small test-large

$(BUILD_DIR)/small/Vtb_pdl_regs: $(RTL) $(TB) $(ROOT)/sw/pdl_regs.h
	mkdir -p $(BUILD_DIR)/small
	verilator $(VFLAGS) -GLargeBuild=0 --Mdir $(BUILD_DIR)/small $(RTL) $(TB)

$(BUILD_DIR)/large/Vtb_pdl_regs: $(RTL) $(TB) $(ROOT)/sw/pdl_regs.h
	mkdir -p $(BUILD_DIR)/large
	verilator $(VFLAGS) -GLargeBuild=1 --Mdir $(BUILD_DIR)/large $(RTL) $(TB)

test-small: $(BUILD_DIR)/small/Vtb_pdl_regs
	$< +verilator+seed+$(SEED_SMALL) +verilator+rand+reset+2 | tee $(BUILD_DIR)/small.log
	grep -q "^PASS tb_pdl_regs" $(BUILD_DIR)/small.log

test-large: $(BUILD_DIR)/large/Vtb_pdl_regs
	$< +verilator+seed+$(SEED_LARGE) +verilator+rand+reset+2 | tee $(BUILD_DIR)/large.log
	grep -q "^PASS tb_pdl_regs" $(BUILD_DIR)/large.log

clean:
	rm -rf $(BUILD_DIR)/small $(BUILD_DIR)/large $(BUILD_DIR)/*.log
