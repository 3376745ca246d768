module pdl_tb;
  import pdl_pkg::*;
  import pdl_tb_build_pkg::*;
  import pdl_env_pkg::*;
  import pdl_top_tests_pkg::*;

  logic clk = 0;

  always #1.5 clk = ~clk;

  pdl_sys_if  sys (.clk_i(clk));
  pdl_wr_if   wr (.clk_i(clk));
  pdl_rd_if   rd (.clk_i(clk));
  pdl_bank_if bank (.clk_i(clk));
  pdl_apb_if  apb (.clk_i(clk));

  // DUT
`ifdef PDL_BUILD_LARGE
  pdl_rfc_large u_dut (
`elsif PDL_BUILD_LAYOUT
  pdl_rfc_layout u_dut (
`else
  pdl_rfc_small u_dut (
`endif
      .clk_i         (clk),
      .rst_ni        (sys.rst_n),
      .wr_valid_i    (wr.valid),
      .wr_ready_o    (wr.ready),
      .wr_beat_i     (wr.beat),
      .rd_req_valid_i(rd.req_valid),
      .rd_req_ready_o(rd.req_ready),
      .rd_req_i      (rd.req),
      .rd_rsp_valid_o(rd.rsp_valid),
      .rd_rsp_ready_i(rd.rsp_ready),
      .rd_rsp_o      (rd.rsp),
      .bank_req_o    (bank.req),
      .bank_rdata_i  (bank.rdata),
      .bank_pwr_req_o(bank.pwr_req),
      .bank_pwr_ack_i(bank.pwr_ack),
      .psel_i        (apb.psel),
      .penable_i     (apb.penable),
      .pwrite_i      (apb.pwrite),
      .paddr_i       (apb.paddr),
      .pwdata_i      (apb.pwdata),
      .pstrb_i       (apb.pstrb),
      .pprot_i       (apb.pprot),
      .pready_o      (apb.pready),
      .prdata_o      (apb.prdata),
      .pslverr_o     (apb.pslverr),
      .irq_o         (apb.irq)
  );

  // PORT RULES
  // Ports stay closed in reset and in the first clock after it.
  always @(posedge clk) begin
    if (!sys.rst_n || !sys.rst_n_q) begin
      if (wr.ready) pdl_log::error("wr_ready_o high in reset or the clock after it");
      if (rd.req_ready != '0) pdl_log::error("rd_req_ready_o high in reset or the clock after it");
      if (rd.rsp_valid != '0) pdl_log::error("rd_rsp_valid_o high in reset or the clock after it");
      if (apb.pready) pdl_log::error("pready_o high in reset or the clock after it");
    end
  end

  // A response is held until it is taken
  logic        [NumPorts-1:0] rsp_held_q;
  pdl_rd_rsp_t [NumPorts-1:0] rsp_held_data_q;

  always @(posedge clk) begin
    for (int p = 0; p < int'(NumPorts); p++) begin
      if (sys.rst_n && rsp_held_q[p] && (!rd.rsp_valid[p] || rd.rsp[p] != rsp_held_data_q[p]))
        pdl_log::error($sformatf("port %0d: response withdrawn or changed before it was taken", p));
      rsp_held_q[p] <= sys.rst_n && rd.rsp_valid[p] && !rd.rsp_ready[p];
      rsp_held_data_q[p] <= rd.rsp[p];
    end
  end

  // SCHEDULER READ RETURNS
  // Word reads at the bank scheduler's lanes, for the read bound. The reduced
  // build also runs as a netlist, which has no such signals, so it goes
  // without this monitor.
`ifndef PDL_BUILD_LAYOUT
  initial pdl_bsch_reads::present = 1;

  always @(posedge clk) begin
    if (!sys.rst_n) begin
      pdl_bsch_reads::reset();
    end else begin
      for (int l = 0; l < 2 * int'(Cfg.NumLookupBanks); l++) begin
        if (u_dut.u_rfc.u_bsch.rsp_valid_o[l])
          pdl_bsch_reads::returned(l, int'(u_dut.u_rfc.u_bsch.rsp_o[l].tag));
        if (u_dut.u_rfc.u_bsch.rd_valid_i[l] && u_dut.u_rfc.u_bsch.rd_ready_o[l])
          pdl_bsch_reads::accept(l, int'(u_dut.u_rfc.u_bsch.rd_i[l].tag),
                                 int'(u_dut.u_rfc.u_bsch.rd_i[l].bank));
      end
    end
  end
`endif

  // TEST
  initial begin
    string           name;
    longint unsigned budget;
    int unsigned     wake_max;
    pdl_env          env;
    pdl_life_tests   test;

    // Reset falls before the first clock edge, so every flop is reset from a known edge
    sys.rst_n = 1;
    #0.5 sys.rst_n = 0;
    if (!$value$plusargs("test=%s", name)) name = "none given";
    if (!$value$plusargs("budget=%d", budget)) budget = 1_000_000;
    if (!$value$plusargs("wake_max=%d", wake_max)) wake_max = 4096;
    env = new(sys, wr, rd, bank, apb, name, budget, wake_max);
    env.start();
    test = new(env);
    test.run();
    env.finish();
  end
endmodule
