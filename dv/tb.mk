ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
VERILATOR ?= verilator
JOBS      ?= 2
VTOP      ?= $(ROOT)/build/vtop
TOP_BUILDS ?= small large
TEST_LISTS ?= top_tests.list rd_tests.list pwr_tests.list life_tests.list cov_tests.list edge_tests.list
COV_DATA  ?= $(ROOT)/build/cov
RUN_TIMES ?= $(ROOT)/dv/scripts/run_times.tsv
RUN_SET   ?= all
OBJCACHE  ?= $(if $(shell command -v ccache 2>/dev/null),ccache)

# The build's file list when there is one, else every unit in rtl/
RTL_PKG   := $(ROOT)/rtl/pdl_pkg.sv
RTL_UNITS := $(filter-out $(RTL_PKG),$(wildcard $(ROOT)/rtl/pdl_*.sv))
RTL_FILES  = $(if $(wildcard $(ROOT)/rtl/pdl_rfc_$(1).f),-f rtl/pdl_rfc_$(1).f,$(RTL_PKG) $(RTL_UNITS))

TB_FILES := \
	dv/env/pdl_tb_build_pkg.sv \
	dv/env/pdl_ref_pkg.sv \
	dv/env/pdl_tb_if.sv \
	dv/env/pdl_env_pkg.sv \
	dv/tests/pdl_top_tests.sv \
	dv/tb/pdl_tb.sv
TB_SOURCES := $(addprefix $(ROOT)/,$(TB_FILES))

TB_DEPS := $(wildcard $(ROOT)/dv/env/*.sv $(ROOT)/dv/env/*.svh $(ROOT)/dv/tests/*.sv $(ROOT)/dv/tests/*.svh $(ROOT)/dv/tb/*.sv)

# Verilator writes the C++ only, and MODEL_MAKE below compiles it
VFLAGS := --main --exe --timing --top-module pdl_tb --timescale 1ns/1ps \
	--x-assign unique --x-initial unique --assert \
	-Wno-fatal -Wno-lint -Wno-style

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

# MODEL COMPILE
# The compile joins the caller's job server, or runs JOBS at a time without one, through
# ccache when it is installed. The run-time code and the Verilator library are built with
# -O2, and the code that runs once at start (the Slow files) is left unoptimized, as
# Verilator does by default, because at -O2 it takes a large share of the compile time.
MODEL_OPT ?= OPT_FAST=-O2 OPT_GLOBAL=-O2
MODEL_MAKE = $(MAKE) -C $(1) -f Vpdl_tb.mk $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS)) \
	OBJCACHE=$(OBJCACHE) $(MODEL_OPT)

.PHONY: top-build top-content top-test top-run top-times

top-build: $(foreach build,$(TOP_BUILDS),$(VTOP)/$(build)/cov/Vpdl_tb)

# The plain model is built from paths relative to the tree, so that its C++ is the same in
# every copy of the tree and the mutant builds hit the compiler cache.
$(VTOP)/%/Vpdl_tb: $(RTL_PKG) $(RTL_UNITS) $(TB_DEPS)
	mkdir -p $(VTOP)/$*
	{ cd $(ROOT) && $(VERILATOR) $(VFLAGS) $(EXTRA_VFLAGS) -Irtl -Idv/env -Idv/tests $(define_$*) \
		-Mdir $(VTOP)/$*/obj -o ../Vpdl_tb $(call RTL_FILES,$*) $(TB_FILES) && \
		$(call MODEL_MAKE,$(VTOP)/$*/obj); } > $(VTOP)/$*/build.log 2>&1 || \
		{ tail -40 $(VTOP)/$*/build.log; exit 1; }

$(VTOP)/%/cov/Vpdl_tb: $(RTL_PKG) $(RTL_UNITS) $(TB_DEPS) $(ROOT)/dv/scripts/coverage.vlt
	mkdir -p $(VTOP)/$*/cov
	{ cd $(ROOT) && $(VERILATOR) $(VFLAGS) $(COV_VFLAGS) \
		-I$(ROOT)/rtl -I$(ROOT)/dv/env -I$(ROOT)/dv/tests $(define_$*) -Mdir $(VTOP)/$*/cov/obj \
		-o ../Vpdl_tb $(call RTL_FILES,$*) $(TB_SOURCES) && \
		$(call MODEL_MAKE,$(VTOP)/$*/cov/obj); } > $(VTOP)/$*/cov/build.log 2>&1 || \
		{ tail -40 $(VTOP)/$*/cov/build.log; exit 1; }

top-content: $(foreach build,$(TOP_BUILDS),$(VTOP)/content/$(build)/mandelbrot_10.yuv)

$(VTOP)/content/%/mandelbrot_10.yuv: $(ROOT)/dv/scripts/gen_content.sh
	$(ROOT)/dv/scripts/gen_content.sh $(VTOP)/content/$* $(size_$*)

# TEST LISTS
# One make target per run of the lists, given longest first, so that the long runs start as
# soon as their model is built. Each run writes its coverage data, and the report afterwards
# gives the verdict. RUN_SET=ci leaves out the lines marked long, and RUN_SET=long runs only
# those.
TOP_RUNS := $(shell RUN_SET=$(RUN_SET) $(ROOT)/dv/scripts/run_top_tests.sh order "$(TOP_BUILDS)" \
	$(RUN_TIMES) $(addprefix $(ROOT)/dv/tests/,$(TEST_LISTS)))
TOP_RUN_TARGETS := $(addprefix top-list-run/,$(TOP_RUNS))
run_build = $(firstword $(subst /, ,$(1)))

.PHONY: $(TOP_RUN_TARGETS)
.SECONDEXPANSION:
$(TOP_RUN_TARGETS): top-list-run/%: $$(VTOP)/$$(call run_build,$$*)/cov/Vpdl_tb \
		$$(VTOP)/content/$$(call run_build,$$*)/mandelbrot_10.yuv
	$(ROOT)/dv/scripts/run_top_tests.sh run $(VTOP) $(subst /, ,$*) $(COV_DATA)/top

# Every test of the lists on the chosen builds. The report also checks that every run of the
# lists was made here, because it reads the logs.
top-test: $(TOP_RUN_TARGETS)
	cat $(addprefix $(ROOT)/dv/tests/,$(TEST_LISTS)) > $(VTOP)/all_tests.list
	RUN_SET=$(RUN_SET) $(ROOT)/dv/scripts/run_top_tests.sh report $(VTOP)/all_tests.list $(VTOP) \
		"$(TOP_BUILDS)" $(words $(TOP_RUNS)) $(VTOP)/run_times.tsv

# Writes the CPU times of the last top-test, which order the runs of the next one. Runs that
# it did not make keep their earlier times.
top-times: $(VTOP)/run_times.tsv
	{ echo "# build test seed cpu_seconds wall_seconds, written by make -f dv/tb.mk top-times"; \
		awk '!/^#/ && NF >= 5 { line[$$1 " " $$2] = $$0 } END { for (key in line) print line[key] }' \
		$(RUN_TIMES) $< | sort; } > $(RUN_TIMES).new
	mv $(RUN_TIMES).new $(RUN_TIMES)

# One test: make -f dv/tb.mk top-run BUILD=small TEST=wr_errors SEED=1 BUDGET=100000
top-run: $(VTOP)/$(BUILD)/Vpdl_tb $(VTOP)/content/$(BUILD)/mandelbrot_10.yuv
	$(VTOP)/$(BUILD)/Vpdl_tb +test=$(TEST) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
		+budget=$(BUDGET) +content=$(VTOP)/content/$(BUILD)
