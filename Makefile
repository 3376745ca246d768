# Pardalote-RFC build and check targets.

BUILDS      := small large
BUILD_DIR   ?= build
JOBS        ?= 2
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys

# README test command: the checks first, then the mutants and proofs that build on them
ci:
	$(MAKE) lint elab test
	$(MAKE) mutants formal

.PHONY: all ci lint elab test model formal mutants synth pnr clean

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

# MUTANTS (the units listed in mutants/ci_units)
mutants:
	JOBS=$(JOBS) mutants/run.sh

# FORMAL PROOFS AT SMALL SIZES
formal:
	$(MAKE) -C formal all JOBS=$(JOBS)

# PROTOCOL MODELS (outside CI)
model:
	$(MAKE) -C model model

# SYNTHESIS AND TIMING, BOTH BUILDS (outside CI)
synth: $(addprefix synth-,$(BUILDS))

synth-%:
	syn/synth.sh $*

# LAYOUT AND GATE-LEVEL CHECKS (outside CI)
pnr:
	syn/pnr.sh cmp
	syn/synth.sh layout
	dv/gate/run.sh

clean:
	rm -rf $(BUILD_DIR)
