[tasks]
prove
cover

[options]
prove: mode prove
prove: timeout 1800
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top pdl_pwr_formal pdl_pkg.sv pdl_fifo.sv pdl_pwr_bank.sv pdl_pwr_thresh.sv pdl_pwr.sv pdl_pwr_formal.sv
prep -top pdl_pwr_formal

[files]
../../rtl/pdl_pkg.sv
../../rtl/pdl_fifo.sv
../../rtl/pdl_pwr_bank.sv
../../rtl/pdl_pwr_thresh.sv
../../rtl/pdl_pwr.sv
pdl_pwr_formal.sv
