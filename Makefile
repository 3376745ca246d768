# Pardalote-RFC build and check targets.

BUILDS      := small large
MC_BUILDS   := small large dual
BUILD_DIR   ?= build
JOBS        ?= 2
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys

# The Verilator models compile through ccache when it is installed. Every copy of the tree
# made by the mutant runs lies under the base folder, so they share cache entries.
export CCACHE_DIR     ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)

# README test command. One make runs every stage under one job server, so the mutants and
# the proofs run beside the tests, and the coverage report waits for the data of every test.
# The test targets run the lines of the lists not marked long. test-long runs the others and
# the engine's target 2 on the frame store, outside CI.
ci: ci-coverage mutants formal lint elab test-mc test-int

ci-coverage: test test-mc
	$(MAKE) -f dv/cov.mk coverage

.PHONY: all ci ci-coverage content lint lint-mc elab elab-mc test test-long coverage model formal mutants synth synth-mc pnr clean

all: lint elab test

# LINT
lint: $(addprefix lint-,$(BUILDS)) lint-mc

lint-%:
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f rtl/pdl_rfc_$*.f --top-module pdl_rfc_$*
	$(SLANG) -q -f rtl/pdl_rfc_$*.f --top pdl_rfc_$*

# The engine's targets rely on make taking the pattern with the shorter stem
lint-mc: $(addprefix lint-mc-,$(MC_BUILDS))

lint-mc-%:
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f rtl/pdl_mc_$*.f --top-module pdl_mc_$*
	$(SLANG) -q -f rtl/pdl_mc_$*.f --top pdl_mc_$*

# ELABORATION CHECKS
elab: $(addprefix elab-,$(BUILDS)) elab-mc

elab-%:
	mkdir -p $(BUILD_DIR)/elab
	$(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -p "read_slang -f rtl/pdl_rfc_$*.f --top pdl_rfc_$*; script syn/elab.ys"

elab-mc: $(addprefix elab-mc-,$(MC_BUILDS))

elab-mc-%:
	mkdir -p $(BUILD_DIR)/elab
	$(YOSYS) -q -l $(BUILD_DIR)/elab/mc_$*.log -p "read_slang -f rtl/pdl_mc_$*.f --top pdl_mc_$*; script syn/elab.ys"

# TESTS
# The test content is made once here, because the tests and the mutants both read it.
content:
	$(MAKE) -f dv/tb.mk top-content

test: content
	RUN_SET=ci $(MAKE) -C dv test JOBS=$(JOBS)

# Motion-compensation engine tests: the model self-test, then its lists on every build and its
# fetch and filter unit benches, on coverage models (dv/mc test)
.PHONY: test-mc

test-mc:
	$(MAKE) -C dv/mc/unit/model test JOBS=$(JOBS) BUILD=$(abspath $(BUILD_DIR))/mc/model
	$(MAKE) -C dv/mc/unit/fetch lint JOBS=$(JOBS) BUILD_DIR=$(abspath $(BUILD_DIR))/mc_front
	RUN_SET=ci $(MAKE) -C dv/mc test JOBS=$(JOBS) MC_BUILD=$(abspath $(BUILD_DIR))/mc

# The engine on the frame store, and the engine's target 2 there (long, outside CI)
.PHONY: test-int test-int-target

test-int:
	RUN_SET=ci $(MAKE) -C dv/int test JOBS=$(JOBS) INT_BUILD=$(abspath $(BUILD_DIR))/int

test-int-target:
	$(MAKE) -C dv/int target JOBS=$(JOBS) INT_BUILD=$(abspath $(BUILD_DIR))/int

# LONG RUNS (outside CI)
.PHONY: test-long-top test-long-mc test-long-int

test-long: test-long-top test-long-mc test-long-int test-int-target

test-long-top: content
	RUN_SET=long $(MAKE) -C dv top JOBS=$(JOBS)

# The engine's lists have no line marked long at present, and then only the report runs
test-long-mc:
	mkdir -p $(BUILD_DIR)/mc
	RUN_SET=long $(MAKE) -C dv/mc test JOBS=$(JOBS) MC_BUILD=$(abspath $(BUILD_DIR))/mc

test-long-int:
	mkdir -p $(BUILD_DIR)/int
	RUN_SET=long $(MAKE) -C dv/int test JOBS=$(JOBS) INT_BUILD=$(abspath $(BUILD_DIR))/int

# COVERAGE OF THE LAST TEST RUN
coverage:
	$(MAKE) -f dv/cov.mk coverage

# MUTANTS (the units listed in mutants/ci_units)
mutants: content
	+JOBS=$(JOBS) mutants/run.sh

# FORMAL PROOFS AT SMALL SIZES
# A sub-make given -j leaves the caller's job server, so -j is passed only without one.
formal:
	$(MAKE) -C formal $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(JOBS)) all

# PROTOCOL MODELS (outside CI)
model:
	$(MAKE) -C model model

# SYNTHESIS AND TIMING, BOTH BUILDS (outside CI)
synth: $(addprefix synth-,$(BUILDS))

synth-%:
	syn/synth.sh $*

# The engine's two builds (outside CI)
synth-mc: synth-mc_small synth-mc_large

# LAYOUT AND GATE-LEVEL CHECKS (outside CI)
# A failed unit layout does not stop the reduced-build steps, but the target
# fails. The gate-level checks run only on a netlist that has just passed
# synthesis, to avoid checking a stale one.
PNR_UNITS    := cmp pwr loc_lane
PNR_MC_UNITS := mc_cmd mc_fetch mc_band mc_filt mc_wp mc_out mc_regs

pnr:
	status=0; \
	for unit in $(PNR_UNITS); do syn/pnr.sh $$unit || status=1; done; \
	{ syn/synth.sh layout && dv/gate/run.sh; } || status=1; \
	for unit in $(PNR_MC_UNITS); do syn/pnr.sh $$unit || status=1; done; \
	{ syn/synth.sh mc_small && dv/gate/run_mc.sh; } || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)
