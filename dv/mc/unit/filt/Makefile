ROOT      ?= $(abspath ../../../..)
BUILD_DIR ?= $(ROOT)/build/mc_filt
JOBS      ?= 2

RTL = $(ROOT)/rtl/pdl_pkg.sv \
      $(ROOT)/rtl/pdl_mc_pkg.sv \
      $(ROOT)/rtl/pdl_ram_1r1w.sv \
      $(ROOT)/rtl/pdl_mc_filt.sv \
      $(ROOT)/rtl/pdl_mc_wp.sv

TB = $(CURDIR)/tb_pdl_mc_filt.sv

VFLAGS = --main --exe --timing --assert --timescale 1ns/1ps \
         -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC \
         --x-initial unique --x-assign unique \
         -Wno-SYMRSVDWORD -CFLAGS -O1 --top-module tb_pdl_mc_filt

define_large :=
define_small := +define+TB_CFG_SMALL

.PHONY: all build test lint
all: test

build: $(BUILD_DIR)/large/Vtb_pdl_mc_filt $(BUILD_DIR)/small/Vtb_pdl_mc_filt

$(BUILD_DIR)/%/Vtb_pdl_mc_filt: $(RTL) $(TB)
	mkdir -p $(BUILD_DIR)/$*
	verilator $(VFLAGS) $(define_$*) -Mdir $(BUILD_DIR)/$* $(RTL) $(TB)
	$(MAKE) -C $(BUILD_DIR)/$* -f Vtb_pdl_mc_filt.mk -j$(JOBS)

# Each line of tests.list is a build, a test name and its arguments, with a fixed seed.
test: build
	@fail=0; while read -r build name args; do \
	  case "$$build" in ''|\#*) continue;; esac; \
	  log=$(BUILD_DIR)/$$build/$$name.$$(echo $$args | tr ' +=' '_..').log; \
	  $(BUILD_DIR)/$$build/Vtb_pdl_mc_filt +verilator+rand+reset+2 +test=$$name $$args > $$log 2>&1; \
	  if grep -q '^PASS' $$log; then echo "PASS $$build $$name $$args"; \
	  else echo "FAIL $$build $$name $$args ($$log)"; fail=1; fi; \
	done < tests.list; exit $$fail
