[tasks]
prove_order
prove_limit
prove_progress
bmc
cover

[options]
prove_order: mode prove
prove_order: timeout 3600
prove_limit: mode prove
prove_limit: timeout 3600
prove_progress: mode prove
prove_progress: timeout 3600
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 20

[engines]
prove_order: abc pdr
prove_limit: abc pdr
prove_progress: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top pdl_rc_formal pdl_pkg.sv pdl_fifo.sv pdl_ram_1r1w.sv pdl_ram_1rw.sv pdl_rc_arb.sv pdl_rc_bank.sv pdl_rc_ingress.sv pdl_rc_scan.sv pdl_rc.sv pdl_rc_formal.sv
prep -top pdl_rc_formal
prove_order: chformal -assert -remove pdl_rc_formal/p_port_limit pdl_rc_formal/p_progress
prove_limit: chformal -assert -remove pdl_rc_formal/p_rsp_in_order pdl_rc_formal/p_progress
prove_progress: chformal -assert -remove pdl_rc_formal/p_rsp_in_order pdl_rc_formal/p_port_limit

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
