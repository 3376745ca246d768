[tasks]
safe_pool
safe_wr
safe_rd
bound_wr
bound_rd
cover

[options]
safe_pool: mode prove
safe_pool: depth 2
safe_wr: mode prove
safe_wr: depth 2
safe_rd: mode prove
safe_rd: depth 2
bound_wr: mode prove
bound_wr: depth 2
bound_rd: mode prove
bound_rd: depth 26
cover: mode cover
cover: depth 30

[engines]
safe_pool: smtbmc yices
safe_wr: smtbmc yices
safe_rd: smtbmc yices
bound_wr: smtbmc yices
bound_rd: smtbmc yices
cover: smtbmc yices

[script]
safe_pool: read_slang -D SYNTHESIS -D FORMAL --top pdl_bsch_formal pdl_pkg.sv pdl_fifo.sv pdl_ram_1r1w.sv pdl_bsch_arb.sv pdl_bsch_bank.sv pdl_bsch_pool.sv pdl_bsch_ret.sv pdl_bsch.sv pdl_bsch_formal.sv
safe_wr: read_slang -D SYNTHESIS -D FORMAL --top pdl_bsch_formal pdl_pkg.sv pdl_fifo.sv pdl_ram_1r1w.sv pdl_bsch_arb.sv pdl_bsch_bank.sv pdl_bsch_pool.sv pdl_bsch_ret.sv pdl_bsch.sv pdl_bsch_formal.sv
safe_rd: read_slang -D SYNTHESIS -D FORMAL --top pdl_bsch_formal pdl_pkg.sv pdl_fifo.sv pdl_ram_1r1w.sv pdl_bsch_arb.sv pdl_bsch_bank.sv pdl_bsch_pool.sv pdl_bsch_ret.sv pdl_bsch.sv pdl_bsch_formal.sv
bound_wr: read_slang -D SYNTHESIS -D FORMAL --top pdl_bsch_formal pdl_pkg.sv pdl_fifo.sv pdl_ram_1r1w.sv pdl_bsch_arb.sv pdl_bsch_bank.sv pdl_bsch_pool.sv pdl_bsch_ret.sv pdl_bsch.sv pdl_bsch_formal.sv
bound_rd: read_slang -D SYNTHESIS -D FORMAL --top pdl_bsch_formal pdl_pkg.sv pdl_fifo.sv pdl_ram_1r1w.sv pdl_bsch_arb.sv pdl_bsch_bank.sv pdl_bsch_pool.sv pdl_bsch_ret.sv pdl_bsch.sv pdl_bsch_formal.sv
cover: read_slang -D SYNTHESIS -D FORMAL --top pdl_bsch_formal pdl_pkg.sv pdl_fifo.sv pdl_ram_1r1w.sv pdl_bsch_arb.sv pdl_bsch_bank.sv pdl_bsch_pool.sv pdl_bsch_ret.sv pdl_bsch.sv pdl_bsch_formal.sv
prep -top pdl_bsch_formal
safe_pool: chformal -assert -remove pdl_bsch_formal/p_* pdl_bsch_formal/h_rd pdl_bsch_formal/h_wr pdl_bsch_formal/h_rank_wr
safe_wr: chformal -assert -remove pdl_bsch_formal/p_wr_bound pdl_bsch_formal/p_rd_* pdl_bsch_formal/p_rsp_* pdl_bsch_formal/h_rd pdl_bsch_formal/h_rank_wr
safe_wr: chformal -assert2assume pdl_bsch_formal/h_pool
safe_rd: chformal -assert -remove pdl_bsch_formal/p_wr_* pdl_bsch_formal/p_rd_bound pdl_bsch_formal/h_wr pdl_bsch_formal/h_rank_wr
safe_rd: chformal -assert2assume pdl_bsch_formal/h_pool
bound_wr: chformal -assert -remove pdl_bsch_formal/p_rd_* pdl_bsch_formal/p_rsp_* pdl_bsch_formal/h_rd
bound_wr: chformal -assert2assume pdl_bsch_formal/h_pool pdl_bsch_formal/h_wr pdl_bsch_formal/p_wr_once pdl_bsch_formal/p_wr_place
bound_rd: chformal -assert -remove pdl_bsch_formal/p_wr_* pdl_bsch_formal/h_wr pdl_bsch_formal/h_rank_wr
bound_rd: chformal -assert2assume pdl_bsch_formal/h_pool pdl_bsch_formal/h_rd pdl_bsch_formal/p_rd_once pdl_bsch_formal/p_rd_place pdl_bsch_formal/p_rsp_*

[files]
../../rtl/pdl_pkg.sv
../../rtl/pdl_fifo.sv
../../rtl/pdl_ram_1r1w.sv
../../rtl/pdl_bsch_arb.sv
../../rtl/pdl_bsch_bank.sv
../../rtl/pdl_bsch_pool.sv
../../rtl/pdl_bsch_ret.sv
../../rtl/pdl_bsch.sv
pdl_bsch_formal.sv
