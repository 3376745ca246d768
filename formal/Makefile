ROOT      ?= $(abspath ..)
BUILD_DIR ?= $(ROOT)/build/formal
SBY       ?= sby
VERILATOR ?= verilator

# POWER MANAGER
PWR_TASKS = prove cover

.PHONY: all open pwr rc rc-open bsch rc-sim bsch-sim bsch-sim-one mc mc-open mc-sim clean

# The proofs that decide in a few minutes, the longest first. The others are in open.
all: pwr mc bsch rc

open: rc-open mc-open

pwr: $(addprefix pwr-,$(PWR_TASKS))

$(addprefix pwr-,$(PWR_TASKS)): pwr-%:
	mkdir -p $(BUILD_DIR)
	cd pwr && $(SBY) -f -d $(BUILD_DIR)/pwr_$* pwr.sby $*

# READ CACHE
RC_RTL = $(addprefix $(ROOT)/rtl/,pdl_pkg.sv pdl_fifo.sv pdl_ram_1r1w.sv pdl_ram_1rw.sv \
         pdl_rc_arb.sv pdl_rc_bank.sv pdl_rc_ingress.sv pdl_rc_scan.sv pdl_rc.sv)
RC_TB  = rc/pdl_rc_formal.sv rc/tb_pdl_rc_formal.sv

RC_TASKS = bmc prove_order cover prove_limit

rc: $(addprefix rc-,$(RC_TASKS)) rc-sim

# The unbounded progress proof has not converged, so it is kept out of rc. It
# stops and fails after an hour.
RC_OPEN = prove_progress

rc-open: $(addprefix rc-,$(RC_OPEN))

$(addprefix rc-,$(RC_TASKS) $(RC_OPEN)): rc-%:
	mkdir -p $(BUILD_DIR)
	cd rc && $(SBY) -f -d $(BUILD_DIR)/rc_$* rc.sby $*

# The simulation builds compile on one job each, because make -j runs two
# targets at once.

# The harness shrinks the MSHR count below the range of the package's MSHR id,
# so width warnings are off here. The unit itself is linted at both builds.
$(BUILD_DIR)/rc_sim/Vtb_pdl_rc_formal: $(RC_RTL) $(RC_TB)
	mkdir -p $(BUILD_DIR)/rc_sim
	$(VERILATOR) --binary --timing --assert -j 1 --timescale 1ns/1ps \
	  -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND --x-initial unique --x-assign unique -CFLAGS -O1 \
	  --top-module tb_pdl_rc_formal --Mdir $(BUILD_DIR)/rc_sim $(RC_RTL) $(RC_TB) \
	  > $(BUILD_DIR)/rc_sim.build.log 2>&1 || { tail -40 $(BUILD_DIR)/rc_sim.build.log; exit 1; }

rc-sim: $(BUILD_DIR)/rc_sim/Vtb_pdl_rc_formal
	$< +verilator+seed+7101 +verilator+rand+reset+2 +cycles=200000 > $(BUILD_DIR)/rc_sim.log 2>&1; \
	  grep -q '^PASS tb_pdl_rc_formal' $(BUILD_DIR)/rc_sim.log || { tail -20 $(BUILD_DIR)/rc_sim.log; exit 1; }
	grep '^PASS' $(BUILD_DIR)/rc_sim.log

# BANK SCHEDULER
BSCH_RTL = $(addprefix $(ROOT)/rtl/,pdl_pkg.sv pdl_fifo.sv pdl_ram_1r1w.sv pdl_bsch_arb.sv \
           pdl_bsch_bank.sv pdl_bsch_pool.sv pdl_bsch_ret.sv pdl_bsch.sv)
BSCH_TB  = bsch/pdl_bsch_formal.sv bsch/tb_pdl_bsch_formal.sv

BSCH_TASKS = bound_rd safe_pool bound_wr safe_wr safe_rd cover

bsch: $(addprefix bsch-,$(BSCH_TASKS)) bsch-sim bsch-sim-one

$(addprefix bsch-,$(BSCH_TASKS)): bsch-%:
	mkdir -p $(BUILD_DIR)
	cd bsch && $(SBY) -f -d $(BUILD_DIR)/bsch_$* bsch.sby $*

$(BUILD_DIR)/bsch_sim/Vtb_pdl_bsch_formal: $(BSCH_RTL) $(BSCH_TB)
	mkdir -p $(BUILD_DIR)/bsch_sim
	$(VERILATOR) --binary --timing --assert -j 1 --timescale 1ns/1ps \
	  -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND --x-initial unique --x-assign unique -CFLAGS -O1 \
	  --top-module tb_pdl_bsch_formal --Mdir $(BUILD_DIR)/bsch_sim $(BSCH_RTL) $(BSCH_TB) \
	  > $(BUILD_DIR)/bsch_sim.build.log 2>&1 || { tail -40 $(BUILD_DIR)/bsch_sim.build.log; exit 1; }

bsch-sim: $(BUILD_DIR)/bsch_sim/Vtb_pdl_bsch_formal
	$< +verilator+seed+7201 +verilator+rand+reset+2 +cycles=200000 > $(BUILD_DIR)/bsch_sim.log 2>&1; \
	  grep -q '^PASS tb_pdl_bsch_formal' $(BUILD_DIR)/bsch_sim.log || { tail -20 $(BUILD_DIR)/bsch_sim.log; exit 1; }
	grep '^PASS' $(BUILD_DIR)/bsch_sim.log

# The same harness with one write context, which gives the write pool a
# zero-width context index, and an age limit of 2, so that staged words reach
# the pool already old. The run fails unless that happens.
$(BUILD_DIR)/bsch_sim_one/Vtb_pdl_bsch_formal: $(BSCH_RTL) $(BSCH_TB)
	mkdir -p $(BUILD_DIR)/bsch_sim_one
	$(VERILATOR) --binary --timing --assert -j 1 --timescale 1ns/1ps \
	  -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND --x-initial unique --x-assign unique -CFLAGS -O1 \
	  -GNumCtx=1 -GAgeLimit=2 \
	  --top-module tb_pdl_bsch_formal --Mdir $(BUILD_DIR)/bsch_sim_one $(BSCH_RTL) $(BSCH_TB) \
	  > $(BUILD_DIR)/bsch_sim_one.build.log 2>&1 || { tail -40 $(BUILD_DIR)/bsch_sim_one.build.log; exit 1; }

bsch-sim-one: $(BUILD_DIR)/bsch_sim_one/Vtb_pdl_bsch_formal
	$< +verilator+seed+7202 +verilator+rand+reset+2 +cycles=100000 +require_staged_old \
	  > $(BUILD_DIR)/bsch_sim_one.log 2>&1; \
	  grep -q '^PASS tb_pdl_bsch_formal' $(BUILD_DIR)/bsch_sim_one.log || { tail -20 $(BUILD_DIR)/bsch_sim_one.log; exit 1; }
	grep '^PASS' $(BUILD_DIR)/bsch_sim_one.log

# MOTION-COMPENSATION ENGINE
MC_RTL = $(addprefix $(ROOT)/rtl/,pdl_pkg.sv pdl_mc_pkg.sv pdl_fifo.sv pdl_ram_1r1w.sv \
         pdl_ram_1rw.sv pdl_mc_cmd.sv pdl_mc_fetch_port.sv pdl_mc_fetch.sv pdl_mc_band.sv \
         pdl_mc_filt.sv pdl_mc_wp.sv pdl_mc_out.sv pdl_mc_regs.sv pdl_mc.sv)
MC_TB  = mc/pdl_mc_formal.sv mc/tb_pdl_mc_formal.sv

MC_TASKS = bmc cover prove_order prove_port

mc: $(addprefix mc-,$(MC_TASKS)) mc-sim

# Neither progress proof has decided, so both are kept out of mc. Each stops
# and fails after 20 minutes. The 36-step bounded run is too long for mc and
# stops after 25 minutes.
MC_OPEN = progress progress_kind bmc_deep

mc-open: $(addprefix mc-,$(MC_OPEN))

$(addprefix mc-,$(MC_TASKS) $(MC_OPEN)): mc-%:
	mkdir -p $(BUILD_DIR)
	cd mc && $(SBY) -f -d $(BUILD_DIR)/mc_$* mc.sby $*

# Two builds: the 64 x 64 picture of the proofs, and the 8 x 8 picture of the
# progress proof with its bound of 128 clocks. The C++ keyword in the package
# (explicit) is waived by the lint as well, and the harness's one-command job
# queues make the queue's count bound a constant compare.
MC_VFLAGS = --binary --timing --assert -j 1 --timescale 1ns/1ps -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND \
            -Wno-CMPCONST -Wno-SYMRSVDWORD --x-initial unique --x-assign unique -CFLAGS -O1 \
            --top-module tb_pdl_mc_formal

$(BUILD_DIR)/mc_sim/Vtb_pdl_mc_formal: $(MC_RTL) $(MC_TB)
	mkdir -p $(BUILD_DIR)/mc_sim
	$(VERILATOR) $(MC_VFLAGS) -GPicMax=64 -GProgress=4000 --Mdir $(BUILD_DIR)/mc_sim \
	  $(MC_RTL) $(MC_TB) > $(BUILD_DIR)/mc_sim.build.log 2>&1 \
	  || { tail -40 $(BUILD_DIR)/mc_sim.build.log; exit 1; }

$(BUILD_DIR)/mc_sim_small/Vtb_pdl_mc_formal: $(MC_RTL) $(MC_TB)
	mkdir -p $(BUILD_DIR)/mc_sim_small
	$(VERILATOR) $(MC_VFLAGS) -GPicMax=8 -GProgress=128 --Mdir $(BUILD_DIR)/mc_sim_small \
	  $(MC_RTL) $(MC_TB) > $(BUILD_DIR)/mc_sim_small.build.log 2>&1 \
	  || { tail -40 $(BUILD_DIR)/mc_sim_small.build.log; exit 1; }

mc-sim: $(BUILD_DIR)/mc_sim/Vtb_pdl_mc_formal $(BUILD_DIR)/mc_sim_small/Vtb_pdl_mc_formal
	$(BUILD_DIR)/mc_sim/Vtb_pdl_mc_formal +verilator+seed+7301 +verilator+rand+reset+2 \
	  +cycles=200000 > $(BUILD_DIR)/mc_sim.log 2>&1; \
	  grep -q '^PASS tb_pdl_mc_formal' $(BUILD_DIR)/mc_sim.log || { tail -20 $(BUILD_DIR)/mc_sim.log; exit 1; }
	$(BUILD_DIR)/mc_sim_small/Vtb_pdl_mc_formal +verilator+seed+7302 +verilator+rand+reset+2 \
	  +cycles=200000 > $(BUILD_DIR)/mc_sim_small.log 2>&1; \
	  grep -q '^PASS tb_pdl_mc_formal' $(BUILD_DIR)/mc_sim_small.log \
	  || { tail -20 $(BUILD_DIR)/mc_sim_small.log; exit 1; }
	grep '^PASS' $(BUILD_DIR)/mc_sim.log $(BUILD_DIR)/mc_sim_small.log

clean:
	rm -rf $(addprefix $(BUILD_DIR)/rc_,$(RC_TASKS) $(RC_OPEN)) $(BUILD_DIR)/rc_sim \
	  $(BUILD_DIR)/rc_sim.build.log $(BUILD_DIR)/rc_sim.log \
	  $(addprefix $(BUILD_DIR)/bsch_,$(BSCH_TASKS)) $(BUILD_DIR)/bsch_sim \
	  $(BUILD_DIR)/bsch_sim.build.log $(BUILD_DIR)/bsch_sim.log $(BUILD_DIR)/bsch_sim_one \
	  $(BUILD_DIR)/bsch_sim_one.build.log $(BUILD_DIR)/bsch_sim_one.log \
	  $(addprefix $(BUILD_DIR)/mc_,$(MC_TASKS) $(MC_OPEN)) $(BUILD_DIR)/mc_sim $(BUILD_DIR)/mc_sim_small \
	  $(BUILD_DIR)/mc_sim.build.log $(BUILD_DIR)/mc_sim.log $(BUILD_DIR)/mc_sim_small.build.log \
	  $(BUILD_DIR)/mc_sim_small.log
