# Engine and frame store together: one model per build, the test lists in tests/.
# One test:  make -C dv/int run BUILD=small TEST=int_trace_smooth SEED=5101 BUDGET=900000
# CI lists:  make -C dv/int test
# Target 2:  make -C dv/int target

ROOT       := $(abspath ../..)
VERILATOR  ?= verilator
JOBS       ?= 2
INT_BUILD  ?= $(ROOT)/build/int
INT_BUILDS ?= small large dual
RUNNER     := $(ROOT)/dv/scripts/run_top_tests.sh
OBJCACHE   ?= $(if $(shell command -v ccache 2>/dev/null),ccache)

TEST_LISTS   := $(ROOT)/dv/int/tests/int_tests.list
TARGET_LISTS := $(ROOT)/dv/int/tests/int_target.list

# Frame store build, engine build and defines of each testbench build
store_small := small
store_large := large
store_dual  := small
engine_small := small
engine_large := large
engine_dual  := dual
define_small :=
define_large := +define+PDL_BUILD_LARGE +define+PDL_MC_BUILD_LARGE
define_dual  := +define+PDL_MC_BUILD_DUAL

size_small := 1920 1088
size_large := 3840 2176
size_dual  := 1920 1088

# The two file lists share the package and the RAM and FIFO units, so each file is taken once
rtl_files = $(shell cd $(ROOT) && cat rtl/pdl_rfc_$(store_$(1)).f rtl/pdl_mc_$(engine_$(1)).f | awk 'NF && !seen[$$0]++')

TB_FILES := \
	dv/env/pdl_tb_build_pkg.sv \
	dv/env/pdl_ref_pkg.sv \
	dv/env/pdl_tb_if.sv \
	dv/env/pdl_env_pkg.sv \
	dv/tests/pdl_top_tests.sv \
	dv/mc/env/pdl_mc_tb_build_pkg.sv \
	dv/mc/env/pdl_mc_ref_pkg.sv \
	dv/mc/env/pdl_mc_port_if.sv \
	dv/mc/tb/pdl_mc_tb_if.sv \
	dv/mc/env/pdl_mc_env_pkg.sv \
	dv/int/tb/pdl_int_tap_if.sv \
	dv/int/env/pdl_int_env_pkg.sv \
	dv/int/tests/pdl_int_tests_pkg.sv \
	dv/int/tb/pdl_int_tb.sv

INCLUDES := -Irtl -Idv/env -Idv/tests -Idv/mc/env -Idv/mc/tb -Idv/int/env -Idv/int/tests

TB_DEPS  := $(wildcard $(ROOT)/dv/env/*.sv $(ROOT)/dv/env/*.svh $(ROOT)/dv/tests/*.sv \
	$(ROOT)/dv/tests/*.svh $(ROOT)/dv/mc/env/*.sv $(ROOT)/dv/mc/env/*.svh $(ROOT)/dv/mc/tb/*.sv \
	$(ROOT)/dv/int/env/*.sv $(ROOT)/dv/int/env/*.svh $(ROOT)/dv/int/tests/*.sv \
	$(ROOT)/dv/int/tests/*.svh $(ROOT)/dv/int/tb/*.sv)
RTL_DEPS := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.f)

VFLAGS := --main --exe --timing --top-module pdl_int_tb --timescale 1ns/1ps \
	--x-assign unique --x-initial unique --assert \
	-Wno-fatal -Wno-lint -Wno-style

MODEL_OPT ?= OPT_FAST=-O2 OPT_GLOBAL=-O2
MODEL_MAKE = $(MAKE) -C $(1) -f Vpdl_int_tb.mk $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS)) \
	OBJCACHE=$(OBJCACHE) $(MODEL_OPT)

.PHONY: build content run test target

build: $(foreach build,$(INT_BUILDS),$(INT_BUILD)/$(build)/Vpdl_tb)

# The runner looks for a model named Vpdl_tb in each build folder
$(INT_BUILD)/%/Vpdl_tb: $(TB_DEPS) $(RTL_DEPS)
	mkdir -p $(INT_BUILD)/$*
	{ cd $(ROOT) && $(VERILATOR) $(VFLAGS) $(INCLUDES) $(define_$*) \
		-Mdir $(INT_BUILD)/$*/obj -o ../Vpdl_tb $(call rtl_files,$*) $(TB_FILES) && \
		$(call MODEL_MAKE,$(INT_BUILD)/$*/obj); } > $(INT_BUILD)/$*/build.log 2>&1 || \
		{ tail -40 $(INT_BUILD)/$*/build.log; exit 1; }

# CONTENT
# ffmpeg pictures at the frame store's largest size, made at test time
content: $(foreach build,$(INT_BUILDS),$(INT_BUILD)/content/$(build)/mandelbrot_10.yuv)

$(INT_BUILD)/content/%/mandelbrot_10.yuv: $(ROOT)/dv/scripts/gen_content.sh
	$(ROOT)/dv/scripts/gen_content.sh $(INT_BUILD)/content/$* $(size_$*)

# ONE TEST
run: $(INT_BUILD)/$(BUILD)/Vpdl_tb $(INT_BUILD)/content/$(BUILD)/mandelbrot_10.yuv
	$(INT_BUILD)/$(BUILD)/Vpdl_tb +test=$(TEST) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
		+budget=$(BUDGET) +content=$(INT_BUILD)/content/$(BUILD)

# TEST LISTS
# One target per run, the largest clock budget first, and a report that fails on any failure
# other than a line marked known. The lists of test and target are kept apart, because the
# target runs are long and stay outside CI.
runs_of = $(shell $(RUNNER) order "$(INT_BUILDS)" $(INT_BUILD)/no_times $(1))
TEST_RUNS   := $(call runs_of,$(TEST_LISTS))
TARGET_RUNS := $(call runs_of,$(TARGET_LISTS))
RUN_TARGETS := $(addprefix list-run/,$(sort $(TEST_RUNS) $(TARGET_RUNS)))
run_build    = $(firstword $(subst /, ,$(1)))

.PHONY: $(RUN_TARGETS)
.SECONDEXPANSION:
$(RUN_TARGETS): list-run/%: $$(INT_BUILD)/$$(call run_build,$$*)/Vpdl_tb \
		$$(INT_BUILD)/content/$$(call run_build,$$*)/mandelbrot_10.yuv
	$(RUNNER) run $(INT_BUILD) $(subst /, ,$*)

test: $(addprefix list-run/,$(TEST_RUNS))
	cat $(TEST_LISTS) > $(INT_BUILD)/test_runs.list
	$(RUNNER) report $(INT_BUILD)/test_runs.list $(INT_BUILD) "$(INT_BUILDS)" $(words $(TEST_RUNS))

target: $(addprefix list-run/,$(TARGET_RUNS))
	cat $(TARGET_LISTS) > $(INT_BUILD)/target_runs.list
	$(RUNNER) report $(INT_BUILD)/target_runs.list $(INT_BUILD) "$(INT_BUILDS)" $(words $(TARGET_RUNS))
	grep -h '^TARGET2' $(INT_BUILD)/*/logs/int_trace_full.log
