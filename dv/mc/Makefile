# Engine testbench: one model per wrapper, the test lists in tests/.
# One test:  make -C dv/mc run BUILD=small TEST=mc_smoke SEED=1 BUDGET=100000
# One list:  make -C dv/mc list LIST=tests/mc_smoke.list
# Every list on every build:  make -C dv/mc test

ROOT      := $(abspath ../..)
VERILATOR ?= verilator
JOBS      ?= 2
MC_BUILD  ?= $(ROOT)/build/mc
MC_BUILDS ?= small large dual
LIST      ?=
MC_LISTS  ?= $(if $(LIST),$(abspath $(LIST)),$(sort $(wildcard $(ROOT)/dv/mc/tests/*.list)))
RUNNER    := $(ROOT)/dv/scripts/run_top_tests.sh
OBJCACHE  ?= $(if $(shell command -v ccache 2>/dev/null),ccache)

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

.PHONY: build content run list test

build: $(foreach build,$(MC_BUILDS),$(MC_BUILD)/$(build)/Vpdl_tb)

# The runner looks for a model named Vpdl_tb in each build folder
$(MC_BUILD)/%/Vpdl_tb: $(TB_DEPS) $(RTL_DEPS)
	mkdir -p $(MC_BUILD)/$*
	{ cd $(ROOT) && $(VERILATOR) $(VFLAGS) -Irtl -Idv/mc/env -Idv/mc/tests -Idv/mc/tb $(define_$*) \
		-CFLAGS -I$(ROOT)/sw -Mdir $(MC_BUILD)/$*/obj -o ../Vpdl_tb -f rtl/pdl_mc_$*.f $(TB_FILES) \
		$(TB_C) && \
		$(call MODEL_MAKE,$(MC_BUILD)/$*/obj); } > $(MC_BUILD)/$*/build.log 2>&1 || \
		{ tail -40 $(MC_BUILD)/$*/build.log; exit 1; }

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
# other than a line marked known.
RUNS        := $(shell $(RUNNER) order "$(MC_BUILDS)" $(MC_BUILD)/no_times $(MC_LISTS))
RUN_TARGETS := $(addprefix list-run/,$(RUNS))
run_build    = $(firstword $(subst /, ,$(1)))

.PHONY: $(RUN_TARGETS)
.SECONDEXPANSION:
$(RUN_TARGETS): list-run/%: $$(MC_BUILD)/$$(call run_build,$$*)/Vpdl_tb \
		$$(MC_BUILD)/content/$$(call run_build,$$*)/mandelbrot_10.yuv
	$(RUNNER) run $(MC_BUILD) $(subst /, ,$*)

list test: $(RUN_TARGETS)
	cat $(MC_LISTS) > $(MC_BUILD)/all_tests.list
	$(RUNNER) report $(MC_BUILD)/all_tests.list $(MC_BUILD) "$(MC_BUILDS)" $(words $(RUNS))
