# Formal proofs at small sizes, and simulation runs of the same properties.

ROOT      ?= $(abspath ..)
BUILD_DIR ?= $(ROOT)/build/formal
JOBS      ?= 2
SBY       ?= sby
VERILATOR ?= verilator

# POWER MANAGER
PWR_TASKS = prove cover

.PHONY: all pwr rc rc-open rc-prove_order rc-prove_progress rc-prove_limit rc-bmc rc-cover rc-sim clean

all: pwr rc

pwr: $(addprefix pwr-,$(PWR_TASKS))

$(addprefix pwr-,$(PWR_TASKS)): pwr-%:
	mkdir -p $(BUILD_DIR)
	cd pwr && $(SBY) -f -d $(BUILD_DIR)/pwr_$* pwr.sby $*

# READ CACHE
RC_RTL = $(addprefix $(ROOT)/rtl/,pdl_pkg.sv pdl_fifo.sv pdl_ram_1r1w.sv pdl_ram_1rw.sv \
         pdl_rc_arb.sv pdl_rc_bank.sv pdl_rc_ingress.sv pdl_rc_scan.sv pdl_rc.sv)
RC_TB  = rc/pdl_rc_formal.sv rc/tb_pdl_rc_formal.sv

RC_TASKS = bmc cover

rc: $(addprefix rc-,$(RC_TASKS)) rc-sim

# The unbounded proofs have not converged on the current RTL, so they are kept
# out of rc. Each stops and fails after an hour.
RC_OPEN = prove_order prove_limit prove_progress

rc-open: $(addprefix rc-,$(RC_OPEN))

$(addprefix rc-,$(RC_TASKS) $(RC_OPEN)): rc-%:
	mkdir -p $(BUILD_DIR)
	cd rc && $(SBY) -f -d $(BUILD_DIR)/rc_$* rc.sby $*

# The harness shrinks the MSHR count below the range of the package's MSHR id,
# so width warnings are off here. The unit itself is linted at both builds.
$(BUILD_DIR)/rc_sim/Vtb_pdl_rc_formal: $(RC_RTL) $(RC_TB)
	mkdir -p $(BUILD_DIR)/rc_sim
	$(VERILATOR) --binary --timing --assert -j $(JOBS) --timescale 1ns/1ps \
	  -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND --x-initial unique --x-assign unique -CFLAGS -O1 \
	  --top-module tb_pdl_rc_formal --Mdir $(BUILD_DIR)/rc_sim $(RC_RTL) $(RC_TB) \
	  > $(BUILD_DIR)/rc_sim.build.log 2>&1 || { tail -40 $(BUILD_DIR)/rc_sim.build.log; exit 1; }

rc-sim: $(BUILD_DIR)/rc_sim/Vtb_pdl_rc_formal
	$< +verilator+seed+7101 +verilator+rand+reset+2 +cycles=200000 > $(BUILD_DIR)/rc_sim.log 2>&1; \
	  grep -q '^PASS tb_pdl_rc_formal' $(BUILD_DIR)/rc_sim.log || { tail -20 $(BUILD_DIR)/rc_sim.log; exit 1; }
	grep '^PASS' $(BUILD_DIR)/rc_sim.log

clean:
	rm -rf $(addprefix $(BUILD_DIR)/rc_,$(RC_TASKS) $(RC_OPEN)) $(BUILD_DIR)/rc_sim \
	  $(BUILD_DIR)/rc_sim.build.log $(BUILD_DIR)/rc_sim.log
