rtl/pdl_pkg.sv
rtl/pdl_bsch.sv
rtl/pdl_bsch_arb.sv
rtl/pdl_bsch_bank.sv
rtl/pdl_bsch_pool.sv
rtl/pdl_bsch_ret.sv
rtl/pdl_cmp.sv
rtl/pdl_dcmp.sv
rtl/pdl_dcmp_lane.sv
rtl/pdl_fifo.sv
rtl/pdl_loc.sv
rtl/pdl_loc_awc.sv
rtl/pdl_loc_lane.sv
rtl/pdl_loc_map.sv
rtl/pdl_pack.sv
rtl/pdl_pack_outq.sv
rtl/pdl_pack_seq.sv
rtl/pdl_pwr.sv
rtl/pdl_pwr_bank.sv
rtl/pdl_pwr_thresh.sv
rtl/pdl_ram_1r1w.sv
rtl/pdl_ram_1rw.sv
rtl/pdl_rc.sv
rtl/pdl_rc_arb.sv
rtl/pdl_rc_bank.sv
rtl/pdl_rc_ingress.sv
rtl/pdl_rc_scan.sv
rtl/pdl_regs.sv
rtl/pdl_regs_cnt.sv
rtl/pdl_regs_geom.sv
rtl/pdl_regs_table.sv
rtl/pdl_rfc.sv
rtl/pdl_rfc_layout.sv
