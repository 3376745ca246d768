# Pardalote-RFC build and check targets.

BUILDS      := small large
BUILD_DIR   ?= build
JOBS        ?= 2
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys

# README test command: the checks first, the coverage of the tests, then the mutants and proofs
ci:
	$(MAKE) lint elab test
	$(MAKE) coverage
	$(MAKE) mutants formal

.PHONY: all ci lint elab test coverage model formal mutants synth pnr clean

all: lint elab test

# LINT
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f rtl/pdl_rfc_$*.f --top-module pdl_rfc_$*
	$(SLANG) -q -f rtl/pdl_rfc_$*.f --top pdl_rfc_$*

# ELABORATION CHECKS
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	mkdir -p $(BUILD_DIR)/elab
	$(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -p "read_slang -f rtl/pdl_rfc_$*.f --top pdl_rfc_$*; script syn/elab.ys"

# TESTS
test:
	$(MAKE) -C dv test JOBS=$(JOBS)

# COVERAGE OF THE LAST TEST RUN
coverage:
	$(MAKE) -f dv/cov.mk coverage

# MUTANTS (the units listed in mutants/ci_units)
mutants:
	JOBS=$(JOBS) mutants/run.sh

# FORMAL PROOFS AT SMALL SIZES
formal:
	$(MAKE) -C formal -j $(JOBS) all

# PROTOCOL MODELS (outside CI)
model:
	$(MAKE) -C model model

# SYNTHESIS AND TIMING, BOTH BUILDS (outside CI)
synth: $(addprefix synth-,$(BUILDS))

synth-%:
	syn/synth.sh $*

# LAYOUT AND GATE-LEVEL CHECKS (outside CI)
# A failed unit layout does not stop the reduced-build steps, but the target
# fails. The gate-level checks run only on a netlist that has just passed
# synthesis, to avoid checking a stale one.
PNR_UNITS   := cmp pwr loc_lane

pnr:
	status=0; \
	for unit in $(PNR_UNITS); do syn/pnr.sh $$unit || status=1; done; \
	{ syn/synth.sh layout && dv/gate/run.sh; } || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)
