rtl/pdl_pkg.sv
rtl/pdl_mc_pkg.sv
rtl/pdl_fifo.sv
rtl/pdl_ram_1r1w.sv
rtl/pdl_ram_1rw.sv
rtl/pdl_mc_cmd.sv
rtl/pdl_mc_fetch_port.sv
rtl/pdl_mc_fetch.sv
rtl/pdl_mc_band.sv
rtl/pdl_mc_filt.sv
rtl/pdl_mc_wp.sv
rtl/pdl_mc_out.sv
rtl/pdl_mc_regs.sv
rtl/pdl_mc.sv
rtl/pdl_mc_small.sv
