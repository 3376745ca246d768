ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
VERILATOR ?= verilator
JOBS      ?= 2
VTOP      ?= $(ROOT)/build/vtop
TOP_BUILDS ?= small large
TEST_LISTS ?= top_tests.list rd_tests.list pwr_tests.list life_tests.list cov_tests.list edge_tests.list
COV_DATA  ?= $(ROOT)/build/cov

# The build's file list when there is one, else every unit in rtl/
RTL_PKG   := $(ROOT)/rtl/pdl_pkg.sv
RTL_UNITS := $(filter-out $(RTL_PKG),$(wildcard $(ROOT)/rtl/pdl_*.sv))
RTL_FILES  = $(if $(wildcard $(ROOT)/rtl/pdl_rfc_$(1).f),-f rtl/pdl_rfc_$(1).f,$(RTL_PKG) $(RTL_UNITS))

TB_SOURCES := \
	$(ROOT)/dv/env/pdl_tb_build_pkg.sv \
	$(ROOT)/dv/env/pdl_ref_pkg.sv \
	$(ROOT)/dv/env/pdl_tb_if.sv \
	$(ROOT)/dv/env/pdl_env_pkg.sv \
	$(ROOT)/dv/tests/pdl_top_tests.sv \
	$(ROOT)/dv/tb/pdl_tb.sv

TB_DEPS := $(wildcard $(ROOT)/dv/env/*.sv $(ROOT)/dv/env/*.svh $(ROOT)/dv/tests/*.sv $(ROOT)/dv/tests/*.svh $(ROOT)/dv/tb/*.sv)

VFLAGS := --binary -j $(JOBS) --top-module pdl_tb --timescale 1ns/1ps \
	--x-assign unique --x-initial unique --assert \
	-Wno-fatal -Wno-lint -Wno-style \
	-I$(ROOT)/rtl -I$(ROOT)/dv/env -I$(ROOT)/dv/tests \
	-CFLAGS -O2

# Options added to the plain model only, such as those of the gate-level run
EXTRA_VFLAGS ?=

# The tests run on coverage models: line coverage of the RTL (the configuration file leaves
# the testbench out) and the test plan's covergroups. The plain models are for top-run and
# the mutant runs.
COV_VFLAGS := --coverage-line --coverage-user +define+PDL_COVERAGE $(ROOT)/dv/scripts/coverage.vlt

define_small :=
define_large := +define+PDL_BUILD_LARGE
define_layout := +define+PDL_BUILD_LAYOUT

size_small := 1920 1088
size_large := 3840 2176
size_layout := 640 368

.PHONY: top-build top-content top-test top-run

top-build: $(foreach build,$(TOP_BUILDS),$(VTOP)/$(build)/cov/Vpdl_tb)

$(VTOP)/%/Vpdl_tb: $(RTL_PKG) $(RTL_UNITS) $(TB_DEPS)
	mkdir -p $(VTOP)/$*
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) $(EXTRA_VFLAGS) $(define_$*) -Mdir $(VTOP)/$*/obj -o ../Vpdl_tb \
		$(call RTL_FILES,$*) $(TB_SOURCES) > $(VTOP)/$*/build.log 2>&1 || \
		{ tail -40 $(VTOP)/$*/build.log; exit 1; }

$(VTOP)/%/cov/Vpdl_tb: $(RTL_PKG) $(RTL_UNITS) $(TB_DEPS) $(ROOT)/dv/scripts/coverage.vlt
	mkdir -p $(VTOP)/$*/cov
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) $(COV_VFLAGS) $(define_$*) -Mdir $(VTOP)/$*/cov/obj \
		-o ../Vpdl_tb $(call RTL_FILES,$*) $(TB_SOURCES) > $(VTOP)/$*/cov/build.log 2>&1 || \
		{ tail -40 $(VTOP)/$*/cov/build.log; exit 1; }

top-content: $(foreach build,$(TOP_BUILDS),$(VTOP)/content/$(build)/mandelbrot_10.yuv)

$(VTOP)/content/%/mandelbrot_10.yuv: $(ROOT)/dv/scripts/gen_content.sh
	$(ROOT)/dv/scripts/gen_content.sh $(VTOP)/content/$* $(size_$*)

# Every test of the lists on the chosen builds, JOBS at a time, each writing its coverage data
top-test: top-build top-content
	cat $(addprefix $(ROOT)/dv/tests/,$(TEST_LISTS)) > $(VTOP)/all_tests.list
	$(ROOT)/dv/scripts/run_top_tests.sh $(VTOP)/all_tests.list $(VTOP) "$(TOP_BUILDS)" $(JOBS) \
		$(COV_DATA)/top

# One test: make -f dv/tb.mk top-run BUILD=small TEST=wr_errors SEED=1 BUDGET=100000
top-run: $(VTOP)/$(BUILD)/Vpdl_tb $(VTOP)/content/$(BUILD)/mandelbrot_10.yuv
	$(VTOP)/$(BUILD)/Vpdl_tb +test=$(TEST) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
		+budget=$(BUDGET) +content=$(VTOP)/content/$(BUILD)
