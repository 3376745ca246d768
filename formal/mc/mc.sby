[tasks]
prove_port
prove_order
bmc
bmc_deep
cover
progress
progress_kind

[options]
prove_port: mode prove
prove_port: depth 3
prove_order: mode prove
prove_order: depth 3
bmc: mode bmc
bmc: depth 20
bmc_deep: mode bmc
bmc_deep: depth 36
bmc_deep: timeout 1500
cover: mode cover
cover: depth 24
progress: mode prove
progress: timeout 1200
progress_kind: mode prove
progress_kind: depth 12
progress_kind: timeout 1200

[engines]
prove_port: smtbmc yices
prove_order: smtbmc yices
bmc: abc bmc3
bmc_deep: abc bmc3
cover: btor btormc
progress: abc pdr
progress_kind: smtbmc yices

[script]
prove_port: read_slang -D SYNTHESIS -D FORMAL --top pdl_mc_formal pdl_pkg.sv pdl_mc_pkg.sv pdl_fifo.sv pdl_ram_1r1w.sv pdl_ram_1rw.sv pdl_mc_cmd.sv pdl_mc_fetch_port.sv pdl_mc_fetch.sv pdl_mc_band.sv pdl_mc_filt.sv pdl_mc_wp.sv pdl_mc_out.sv pdl_mc_regs.sv pdl_mc.sv pdl_mc_formal.sv
prove_order: read_slang -D SYNTHESIS -D FORMAL --top pdl_mc_formal pdl_pkg.sv pdl_mc_pkg.sv pdl_fifo.sv pdl_ram_1r1w.sv pdl_ram_1rw.sv pdl_mc_cmd.sv pdl_mc_fetch_port.sv pdl_mc_fetch.sv pdl_mc_band.sv pdl_mc_filt.sv pdl_mc_wp.sv pdl_mc_out.sv pdl_mc_regs.sv pdl_mc.sv pdl_mc_formal.sv
bmc: read_slang -D SYNTHESIS -D FORMAL --top pdl_mc_formal pdl_pkg.sv pdl_mc_pkg.sv pdl_fifo.sv pdl_ram_1r1w.sv pdl_ram_1rw.sv pdl_mc_cmd.sv pdl_mc_fetch_port.sv pdl_mc_fetch.sv pdl_mc_band.sv pdl_mc_filt.sv pdl_mc_wp.sv pdl_mc_out.sv pdl_mc_regs.sv pdl_mc.sv pdl_mc_formal.sv
bmc_deep: read_slang -D SYNTHESIS -D FORMAL --top pdl_mc_formal pdl_pkg.sv pdl_mc_pkg.sv pdl_fifo.sv pdl_ram_1r1w.sv pdl_ram_1rw.sv pdl_mc_cmd.sv pdl_mc_fetch_port.sv pdl_mc_fetch.sv pdl_mc_band.sv pdl_mc_filt.sv pdl_mc_wp.sv pdl_mc_out.sv pdl_mc_regs.sv pdl_mc.sv pdl_mc_formal.sv
cover: read_slang -D SYNTHESIS -D FORMAL --top pdl_mc_formal pdl_pkg.sv pdl_mc_pkg.sv pdl_fifo.sv pdl_ram_1r1w.sv pdl_ram_1rw.sv pdl_mc_cmd.sv pdl_mc_fetch_port.sv pdl_mc_fetch.sv pdl_mc_band.sv pdl_mc_filt.sv pdl_mc_wp.sv pdl_mc_out.sv pdl_mc_regs.sv pdl_mc.sv pdl_mc_formal.sv
progress: read_slang -D SYNTHESIS -D FORMAL -D MC_TIMED -G PicMaxF=8 -G ProgressF=128 --top pdl_mc_formal pdl_pkg.sv pdl_mc_pkg.sv pdl_fifo.sv pdl_ram_1r1w.sv pdl_ram_1rw.sv pdl_mc_cmd.sv pdl_mc_fetch_port.sv pdl_mc_fetch.sv pdl_mc_band.sv pdl_mc_filt.sv pdl_mc_wp.sv pdl_mc_out.sv pdl_mc_regs.sv pdl_mc.sv pdl_mc_formal.sv
progress_kind: read_slang -D SYNTHESIS -D FORMAL -D MC_TIMED -G PicMaxF=8 -G ProgressF=128 --top pdl_mc_formal pdl_pkg.sv pdl_mc_pkg.sv pdl_fifo.sv pdl_ram_1r1w.sv pdl_ram_1rw.sv pdl_mc_cmd.sv pdl_mc_fetch_port.sv pdl_mc_fetch.sv pdl_mc_band.sv pdl_mc_filt.sv pdl_mc_wp.sv pdl_mc_out.sv pdl_mc_regs.sv pdl_mc.sv pdl_mc_formal.sv
prep -top pdl_mc_formal
prove_port: chformal -assert -remove pdl_mc_formal/p_last_once pdl_mc_formal/p_order_id pdl_mc_formal/p_order pdl_mc_formal/p_drained pdl_mc_formal/p_lockstep pdl_mc_formal/h_order
prove_order: chformal -assert -remove pdl_mc_formal/p_order pdl_mc_formal/p_port_room pdl_mc_formal/p_rsp_taken pdl_mc_formal/p_consumed pdl_mc_formal/p_drained pdl_mc_formal/p_bi_paired pdl_mc_formal/p_lockstep pdl_mc_formal/h_port
prove_port: chformal -cover -remove
prove_order: chformal -cover -remove
progress: chformal -assert -remove pdl_mc_formal/p_order pdl_mc_formal/p_drained pdl_mc_formal/p_lockstep
progress_kind: chformal -assert -remove pdl_mc_formal/p_order pdl_mc_formal/p_drained pdl_mc_formal/p_lockstep
progress: chformal -assert2assume pdl_mc_formal/p_last_once pdl_mc_formal/p_order_id pdl_mc_formal/p_port_room pdl_mc_formal/p_rsp_taken pdl_mc_formal/p_consumed pdl_mc_formal/p_bi_paired pdl_mc_formal/h_order pdl_mc_formal/h_port
progress_kind: chformal -assert2assume pdl_mc_formal/p_last_once pdl_mc_formal/p_order_id pdl_mc_formal/p_port_room pdl_mc_formal/p_rsp_taken pdl_mc_formal/p_consumed pdl_mc_formal/p_bi_paired pdl_mc_formal/h_order pdl_mc_formal/h_port
progress: chformal -cover -remove
progress_kind: chformal -cover -remove

[files]
../../rtl/pdl_pkg.sv
../../rtl/pdl_mc_pkg.sv
../../rtl/pdl_fifo.sv
../../rtl/pdl_ram_1r1w.sv
../../rtl/pdl_ram_1rw.sv
../../rtl/pdl_mc_cmd.sv
../../rtl/pdl_mc_fetch_port.sv
../../rtl/pdl_mc_fetch.sv
../../rtl/pdl_mc_band.sv
../../rtl/pdl_mc_filt.sv
../../rtl/pdl_mc_wp.sv
../../rtl/pdl_mc_out.sv
../../rtl/pdl_mc_regs.sv
../../rtl/pdl_mc.sv
pdl_mc_formal.sv
