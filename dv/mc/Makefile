# Engine testbench: one model per wrapper, the test lists in tests/.
# One test:  make -C dv/mc run BUILD=small TEST=mc_smoke SEED=1 BUDGET=100000
# One list:  make -C dv/mc list LIST=tests/mc_smoke.list
# Every list on every build, then the unit benches, all on coverage models:  make -C dv/mc test

ROOT      := $(abspath ../..)
VERILATOR ?= verilator
JOBS      ?= 2
MC_BUILD  ?= $(ROOT)/build/mc
MC_BUILDS ?= small large dual
LIST      ?=
MC_LISTS  ?= $(if $(LIST),$(abspath $(LIST)),$(sort $(wildcard $(ROOT)/dv/mc/tests/*.list)))
RUNNER    := $(ROOT)/dv/scripts/run_top_tests.sh
OBJCACHE  ?= $(if $(shell command -v ccache 2>/dev/null),ccache)
COV_DATA  ?= $(ROOT)/build/cov

define_small :=
define_large := +define+PDL_MC_BUILD_LARGE
define_dual  := +define+PDL_MC_BUILD_DUAL

size_small := 1920 1088
size_large := 3840 2176
size_dual  := 1920 1088

TB_FILES := \
	dv/mc/env/pdl_mc_tb_build_pkg.sv \
	dv/mc/env/pdl_mc_ref_pkg.sv \
	dv/mc/env/pdl_mc_port_if.sv \
	dv/mc/tb/pdl_mc_tb_if.sv \
	dv/mc/env/pdl_mc_env_pkg.sv \
	dv/mc/tests/pdl_mc_tests_pkg.sv \
	dv/mc/tb/pdl_mc_tb.sv

# The register header is checked against the engine through DPI-C
TB_C     := dv/mc/env/pdl_mc_regs_hdr.c

TB_DEPS  := $(wildcard $(ROOT)/dv/mc/env/*.sv $(ROOT)/dv/mc/env/*.svh $(ROOT)/dv/mc/env/*.c \
	$(ROOT)/dv/mc/tests/*.sv $(ROOT)/dv/mc/tests/*.svh $(ROOT)/dv/mc/tb/*.sv $(ROOT)/sw/pdl_mc_regs.h)
RTL_DEPS := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/pdl_mc_*.f)

VFLAGS := --main --exe --timing --top-module pdl_mc_tb --timescale 1ns/1ps \
	--x-assign unique --x-initial unique --assert \
	-Wno-fatal -Wno-lint -Wno-style

MODEL_OPT ?= OPT_FAST=-O2 OPT_GLOBAL=-O2
MODEL_MAKE = $(MAKE) -C $(1) -f Vpdl_mc_tb.mk $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS)) \
	OBJCACHE=$(OBJCACHE) $(MODEL_OPT)

.PHONY: build cov-build content run list test unit-cov

build: $(foreach build,$(MC_BUILDS),$(MC_BUILD)/$(build)/Vpdl_tb)

# The runner looks for a model named Vpdl_tb in each build folder
$(MC_BUILD)/%/Vpdl_tb: $(TB_DEPS) $(RTL_DEPS)
	mkdir -p $(MC_BUILD)/$*
	{ cd $(ROOT) && $(VERILATOR) $(VFLAGS) -Irtl -Idv/mc/env -Idv/mc/tests -Idv/mc/tb $(define_$*) \
		-CFLAGS -I$(ROOT)/sw -Mdir $(MC_BUILD)/$*/obj -o ../Vpdl_tb -f rtl/pdl_mc_$*.f $(TB_FILES) \
		$(TB_C) && \
		$(call MODEL_MAKE,$(MC_BUILD)/$*/obj); } > $(MC_BUILD)/$*/build.log 2>&1 || \
		{ tail -40 $(MC_BUILD)/$*/build.log; exit 1; }

# COVERAGE MODELS
# The lists run on models with line coverage of the RTL and the test plan's covergroups. The
# testbench is given by absolute paths, because coverage.vlt leaves out every file under dv/.
# The plain models above serve run and the mutant runs.
COV_VFLAGS := --coverage-line --coverage-user +define+PDL_MC_COVERAGE $(ROOT)/dv/scripts/coverage.vlt

cov-build: $(foreach build,$(MC_BUILDS),$(MC_BUILD)/$(build)/cov/Vpdl_tb)

$(MC_BUILD)/%/cov/Vpdl_tb: $(TB_DEPS) $(RTL_DEPS) $(ROOT)/dv/scripts/coverage.vlt
	mkdir -p $(MC_BUILD)/$*/cov
	{ cd $(ROOT) && $(VERILATOR) $(VFLAGS) $(COV_VFLAGS) -I$(ROOT)/rtl -I$(ROOT)/dv/mc/env \
		-I$(ROOT)/dv/mc/tests -I$(ROOT)/dv/mc/tb $(define_$*) -CFLAGS -I$(ROOT)/sw \
		-Mdir $(MC_BUILD)/$*/cov/obj -o ../Vpdl_tb -f rtl/pdl_mc_$*.f \
		$(addprefix $(ROOT)/,$(TB_FILES) $(TB_C)) && \
		$(call MODEL_MAKE,$(MC_BUILD)/$*/cov/obj); } > $(MC_BUILD)/$*/cov/build.log 2>&1 || \
		{ tail -40 $(MC_BUILD)/$*/cov/build.log; exit 1; }

# CONTENT
# ffmpeg pictures at the build's largest size, made at test time
content: $(foreach build,$(MC_BUILDS),$(MC_BUILD)/content/$(build)/mandelbrot_10.yuv)

$(MC_BUILD)/content/%/mandelbrot_10.yuv: $(ROOT)/dv/scripts/gen_content.sh
	$(ROOT)/dv/scripts/gen_content.sh $(MC_BUILD)/content/$* $(size_$*)

# ONE TEST
run: $(MC_BUILD)/$(BUILD)/Vpdl_tb $(MC_BUILD)/content/$(BUILD)/mandelbrot_10.yuv
	$(MC_BUILD)/$(BUILD)/Vpdl_tb +test=$(TEST) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
		+budget=$(BUDGET) +content=$(MC_BUILD)/content/$(BUILD)

# TEST LISTS
# One target per run, the largest clock budget first, and a report that fails on any failure
# other than a line marked known. Each run writes its coverage data file.
RUNS        := $(shell $(RUNNER) order "$(MC_BUILDS)" $(MC_BUILD)/no_times $(MC_LISTS))
RUN_TARGETS := $(addprefix list-run/,$(RUNS))
run_build    = $(firstword $(subst /, ,$(1)))

.PHONY: $(RUN_TARGETS)
.SECONDEXPANSION:
$(RUN_TARGETS): list-run/%: $$(MC_BUILD)/$$(call run_build,$$*)/cov/Vpdl_tb \
		$$(MC_BUILD)/content/$$(call run_build,$$*)/mandelbrot_10.yuv
	$(RUNNER) run $(MC_BUILD) $(subst /, ,$*) $(COV_DATA)/mc/top

list: $(RUN_TARGETS)
	cat $(MC_LISTS) > $(MC_BUILD)/all_tests.list
	$(RUNNER) report $(MC_BUILD)/all_tests.list $(MC_BUILD) "$(MC_BUILDS)" $(words $(RUNS))

# A run of the long lines alone leaves the unit benches out
test: list $(if $(filter long,$(RUN_SET)),,unit-cov)

# UNIT BENCHES ON COVERAGE MODELS
# The fetch and filter benches are built again by their own makefiles, with the coverage
# options added to their Verilator options, and every line of their lists is run here so that
# each run writes its own data file. The model self-test holds no RTL and is not run again.
UNIT       := $(ROOT)/dv/mc/unit
UNIT_COV   := $(MC_BUILD)/unit-cov
UNIT_FLAGS := --coverage-line $(ROOT)/dv/scripts/coverage.vlt
unit_vflags = $$($(MAKE) -s --no-print-directory -C $(UNIT)/$(1) --eval 'vflags: ; @echo $$(VFLAGS)' vflags)
list_lines  = grep -v '^[[:space:]]*\(\#\|$$\)' $(UNIT)/$(1)/tests.list

.PHONY: unit-cov-fetch unit-cov-filt

unit-cov: unit-cov-fetch unit-cov-filt

unit-cov-fetch:
	flags="$(call unit_vflags,fetch)" && [ -n "$$flags" ] && \
		$(MAKE) -C $(UNIT)/fetch build BUILD_DIR=$(UNIT_COV)/fetch JOBS=$(JOBS) \
		VFLAGS="$$flags $(UNIT_FLAGS)"
	mkdir -p $(COV_DATA)/mc/fetch
	@$(call list_lines,fetch) | { fail=0; while read -r build mode seed jobs; do \
	  run=b$$build.$$mode.$$seed; data=$(COV_DATA)/mc/fetch/$$run.dat; rm -f $$data; \
	  $(UNIT_COV)/fetch/b$$build/Vtb_pdl_mc_front +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed +mode=$$mode +jobs=$$jobs +verilator+coverage+file+$$data \
	    > $(UNIT_COV)/fetch/$$run.log 2>&1; \
	  if grep -q '^PASS' $(UNIT_COV)/fetch/$$run.log; then echo "PASS fetch $$run"; \
	  else echo "FAIL fetch $$run ($(UNIT_COV)/fetch/$$run.log)"; fail=1; fi; \
	done; exit $$fail; }

unit-cov-filt:
	flags="$(call unit_vflags,filt)" && [ -n "$$flags" ] && \
		$(MAKE) -C $(UNIT)/filt build BUILD_DIR=$(UNIT_COV)/filt JOBS=$(JOBS) \
		VFLAGS="$$flags $(UNIT_FLAGS)"
	mkdir -p $(COV_DATA)/mc/filt
	@$(call list_lines,filt) | { fail=0; while read -r build name args; do \
	  run=$$build.$$name.$$(echo $$args | tr ' +=' '_..'); data=$(COV_DATA)/mc/filt/$$run.dat; \
	  rm -f $$data; \
	  $(UNIT_COV)/filt/$$build/Vtb_pdl_mc_filt +verilator+rand+reset+2 +test=$$name $$args \
	    +verilator+coverage+file+$$data > $(UNIT_COV)/filt/$$run.log 2>&1; \
	  if grep -q '^PASS' $(UNIT_COV)/filt/$$run.log; then echo "PASS filt $$run"; \
	  else echo "FAIL filt $$run ($(UNIT_COV)/filt/$$run.log)"; fail=1; fi; \
	done; exit $$fail; }
