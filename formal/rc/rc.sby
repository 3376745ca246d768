[tasks]
prove_limit
prove_order
prove_progress
bmc
cover

[options]
prove_limit: mode prove
prove_limit: depth 8
prove_limit: timeout 600
prove_order: mode prove
prove_order: depth 4
prove_order: timeout 1800
prove_progress: mode prove
prove_progress: timeout 3600
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 20

[engines]
prove_limit: smtbmc yices
prove_order: smtbmc yices
prove_progress: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top pdl_rc_formal pdl_pkg.sv pdl_fifo.sv pdl_ram_1r1w.sv pdl_ram_1rw.sv pdl_rc_arb.sv pdl_rc_bank.sv pdl_rc_ingress.sv pdl_rc_scan.sv pdl_rc.sv pdl_rc_formal.sv
prep -top pdl_rc_formal
prove_limit: chformal -assert -remove pdl_rc_formal/p_rsp_in_order pdl_rc_formal/p_progress pdl_rc_formal/c:*h_rob_entries* pdl_rc_formal/c:*h_rob_tail* pdl_rc_formal/c:*h_order*
prove_order: chformal -assert -remove pdl_rc_formal/p_progress
bmc: chformal -assert -remove pdl_rc_formal/c:h_* pdl_rc_formal/c:*.h_*
prove_progress: chformal -assert2assume pdl_rc_formal/p_rsp_in_order pdl_rc_formal/p_port_limit pdl_rc_formal/c:h_* pdl_rc_formal/c:*.h_*

[files]
../../rtl/pdl_pkg.sv
../../rtl/pdl_fifo.sv
../../rtl/pdl_ram_1r1w.sv
../../rtl/pdl_ram_1rw.sv
../../rtl/pdl_rc_arb.sv
../../rtl/pdl_rc_bank.sv
../../rtl/pdl_rc_ingress.sv
../../rtl/pdl_rc_scan.sv
../../rtl/pdl_rc.sv
pdl_rc_formal.sv
