ROOT      ?= $(abspath ../../../..)
BUILD_DIR ?= $(ROOT)/build/mc_front
JOBS      ?= 2

RTL = $(ROOT)/rtl/pdl_pkg.sv \
      $(ROOT)/rtl/pdl_mc_pkg.sv \
      $(ROOT)/rtl/pdl_fifo.sv \
      $(ROOT)/rtl/pdl_ram_1r1w.sv \
      $(ROOT)/rtl/pdl_mc_fetch_port.sv \
      $(ROOT)/rtl/pdl_mc_fetch.sv \
      $(ROOT)/rtl/pdl_mc_band.sv \
      $(CURDIR)/pdl_mc_pipe_front.sv

TB = $(CURDIR)/tb_pdl_mc_front.sv

# Width warnings are off for the testbench, which mixes int arithmetic with sized fields.
VFLAGS = --binary --timing --assert --timescale 1ns/1ps -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
         --x-initial unique --x-assign unique -CFLAGS -O1 --top-module tb_pdl_mc_front

BUILDS = 0 1 2 3

.PHONY: all lint build test clean

all: lint test

lint:
	for b in $(BUILDS); do \
	  verilator --lint-only -Wall $(ROOT)/rtl/lint/waivers.vlt $(CURDIR)/lint.vlt $(RTL) \
	    --top-module pdl_mc_pipe_front -GBuild=$$b || exit 1; \
	  slang -q $(RTL) --top pdl_mc_pipe_front -GBuild=$$b || exit 1; \
	done

build: $(addprefix $(BUILD_DIR)/b,$(addsuffix /Vtb_pdl_mc_front,$(BUILDS))) \
       $(BUILD_DIR)/bm0/Vtb_pdl_mc_front

$(BUILD_DIR)/b%/Vtb_pdl_mc_front: $(RTL) $(TB)
	mkdir -p $(BUILD_DIR)/b$*
	verilator $(VFLAGS) -GBuild=$* -j $(JOBS) --Mdir $(BUILD_DIR)/b$* $(ROOT)/rtl/lint/waivers.vlt $(RTL) $(TB) \
	  > $(BUILD_DIR)/b$*.build.log 2>&1 || { tail -40 $(BUILD_DIR)/b$*.build.log; exit 1; }

# The large build again with the answer queues mapped to the register-file macro models
MACROS = $(sort $(wildcard $(ROOT)/syn/macros/fakeregfile_*.sv))

$(BUILD_DIR)/bm0/Vtb_pdl_mc_front: $(RTL) $(TB) $(MACROS)
	mkdir -p $(BUILD_DIR)/bm0
	verilator $(VFLAGS) -GBuild=0 +define+PDL_ASAP7_MACROS -j $(JOBS) --Mdir $(BUILD_DIR)/bm0 \
	  $(ROOT)/rtl/lint/waivers.vlt $(MACROS) $(RTL) $(TB) \
	  > $(BUILD_DIR)/bm0.build.log 2>&1 || { tail -40 $(BUILD_DIR)/bm0.build.log; exit 1; }

test: build
	./run_tests.sh $(BUILD_DIR) tests.list

clean:
	rm -rf $(BUILD_DIR)
