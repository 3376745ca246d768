module pdl_int_tb;
  import pdl_pkg::*;
  import pdl_mc_pkg::*;
  import pdl_env_pkg::*;
  import pdl_int_env_pkg::*;
  import pdl_int_tests_pkg::*;

  localparam int unsigned StorePorts = pdl_tb_build_pkg::NumPorts;
  localparam int unsigned EnginePorts = pdl_mc_tb_build_pkg::NumPorts;
  localparam int unsigned NumEngines = StorePorts / EnginePorts;

  logic clk = 0;

  always #1.5 clk = ~clk;

  pdl_sys_if     sys (.clk_i(clk));
  pdl_wr_if      wr (.clk_i(clk));
  pdl_rd_if      rd (.clk_i(clk));
  pdl_rd_if      rd_spare (.clk_i(clk));  // for the frame store env's read driver, not connected
  pdl_bank_if    bank (.clk_i(clk));
  pdl_apb_if     apb (.clk_i(clk));
  pdl_int_tap_if tap (.clk_i(clk));

  virtual pdl_mc_tb_if   engine_vif[NumEngines];
  virtual pdl_mc_port_if port_vif  [NumEngines];

  assign rd_spare.req_ready = '0;
  assign rd_spare.rsp_valid = '0;
  assign rd_spare.rsp = '0;

  // FRAME STORE
`ifdef PDL_BUILD_LARGE
  pdl_rfc_large u_store (
`else
  pdl_rfc_small u_store (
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

  assign tap.rst_n = sys.rst_n;
  assign tap.req_valid = rd.req_valid;
  assign tap.req_ready = rd.req_ready;
  assign tap.req = rd.req;
  assign tap.rsp_valid = rd.rsp_valid;
  assign tap.rsp_ready = rd.rsp_ready;
  assign tap.rsp = rd.rsp;

  // ENGINES
  // Engine e drives the frame store's ports e * EnginePorts and up
  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    localparam int unsigned First = e * EnginePorts;

    pdl_mc_tb_if tb (.clk_i(clk));
    pdl_mc_port_if port (
        .clk  (clk),
        .rst_n(sys.rst_n)
    );

    assign tb.rst_n = sys.rst_n;

    // The port interface has eight ports, and the checker looks at the first EnginePorts
    if (EnginePorts < 8) begin : g_unused_ports
      assign port.req_valid[7:EnginePorts] = '0;
      assign port.req[7:EnginePorts] = '0;
      assign port.rsp_ready[7:EnginePorts] = '0;
      assign port.req_ready[7:EnginePorts] = '0;
      assign port.rsp_valid[7:EnginePorts] = '0;
      assign port.rsp[7:EnginePorts] = '0;
    end

    assign rd.req_valid[First+:EnginePorts] = port.req_valid[EnginePorts-1:0];
    assign rd.req[First+:EnginePorts] = port.req[EnginePorts-1:0];
    assign rd.rsp_ready[First+:EnginePorts] = port.rsp_ready[EnginePorts-1:0];
    assign port.req_ready[EnginePorts-1:0] = rd.req_ready[First+:EnginePorts];
    assign port.rsp_valid[EnginePorts-1:0] = rd.rsp_valid[First+:EnginePorts];
    assign port.rsp[EnginePorts-1:0] = rd.rsp[First+:EnginePorts];

`ifdef PDL_MC_BUILD_LARGE
    pdl_mc_beat10_t out_beat;

    assign tb.out = out_beat;

    pdl_mc_large u_engine (
`else
    pdl_mc_beat8_t out_beat;

    always_comb begin
      tb.out.id = out_beat.id;
      tb.out.plane = out_beat.plane;
      tb.out.row = out_beat.row;
      tb.out.col = out_beat.col;
      tb.out.count = out_beat.count;
      tb.out.err = out_beat.err;
      tb.out.last = out_beat.last;
      tb.out.status = out_beat.status;
      for (int s = 0; s < int'(McLanes); s++) tb.out.samples[s] = {2'b00, out_beat.samples[s]};
    end

`ifdef PDL_MC_BUILD_DUAL
    pdl_mc_dual u_engine (
`else
    pdl_mc_small u_engine (
`endif
`endif
        .clk_i         (clk),
        .rst_ni        (sys.rst_n),
        .cmd_valid_i   (tb.cmd_valid),
        .cmd_ready_o   (tb.cmd_ready),
        .cmd_i         (tb.cmd),
        .rd_req_valid_o(port.req_valid[EnginePorts-1:0]),
        .rd_req_ready_i(port.req_ready[EnginePorts-1:0]),
        .rd_req_o      (port.req[EnginePorts-1:0]),
        .rd_rsp_valid_i(port.rsp_valid[EnginePorts-1:0]),
        .rd_rsp_ready_o(port.rsp_ready[EnginePorts-1:0]),
        .rd_rsp_i      (port.rsp[EnginePorts-1:0]),
        .out_valid_o   (tb.out_valid),
        .out_ready_i   (tb.out_ready),
        .out_o         (out_beat),
        .psel_i        (tb.psel),
        .penable_i     (tb.penable),
        .pwrite_i      (tb.pwrite),
        .paddr_i       (tb.paddr),
        .pwdata_i      (tb.pwdata),
        .pstrb_i       (tb.pstrb),
        .pprot_i       (tb.pprot),
        .pready_o      (tb.pready),
        .prdata_o      (tb.prdata),
        .pslverr_o     (tb.pslverr),
        .irq_o         (tb.irq)
    );

    // An output beat is held until it is taken
    logic           out_waiting_q;
    pdl_mc_beat10_t out_waiting_beat_q;

    always @(posedge clk) begin
      if (sys.rst_n && out_waiting_q && (!tb.out_valid || tb.out !== out_waiting_beat_q))
        pdl_log::error($sformatf("engine %0d: output beat withdrawn or changed before it was taken", e));
      out_waiting_q <= sys.rst_n && tb.out_valid && !tb.out_ready;
      out_waiting_beat_q <= tb.out;
    end

    initial begin
      engine_vif[e] = tb;
      port_vif[e] = port;
    end
  end

  // READ PORT RULES
  // Requests and answers are held until taken, and no port moves in reset or in the first
  // clock after it.
  logic        [StorePorts-1:0] req_waiting_q;
  pdl_rd_req_t [StorePorts-1:0] req_waiting_data_q;
  logic        [StorePorts-1:0] rsp_waiting_q;
  pdl_rd_rsp_t [StorePorts-1:0] rsp_waiting_data_q;

  always @(posedge clk) begin
    if (!sys.rst_n || !sys.rst_n_q) begin
      if (rd.req_ready != '0) pdl_log::error("rd_req_ready_o high in reset or the clock after it");
      if (rd.rsp_valid != '0) pdl_log::error("rd_rsp_valid_o high in reset or the clock after it");
      if (rd.req_valid != '0) pdl_log::error("rd_req_valid_o high in reset or the clock after it");
    end
    for (int p = 0; p < int'(StorePorts); p++) begin
      if (sys.rst_n && req_waiting_q[p] && (!rd.req_valid[p] || rd.req[p] != req_waiting_data_q[p]))
        pdl_log::error($sformatf("port %0d: request withdrawn or changed before it was taken", p));
      if (sys.rst_n && rsp_waiting_q[p] && (!rd.rsp_valid[p] || rd.rsp[p] != rsp_waiting_data_q[p]))
        pdl_log::error($sformatf("port %0d: answer withdrawn or changed before it was taken", p));
      req_waiting_q[p] <= sys.rst_n && rd.req_valid[p] && !rd.req_ready[p];
      req_waiting_data_q[p] <= rd.req[p];
      rsp_waiting_q[p] <= sys.rst_n && rd.rsp_valid[p] && !rd.rsp_ready[p];
      rsp_waiting_data_q[p] <= rd.rsp[p];
    end
  end

  // TEST
  initial begin
    string           name;
    longint unsigned budget;
    string           build_name;
    pdl_env          store;
    pdl_int_env      bench;
    pdl_int_tests    test;

    // Reset falls before the first clock edge, so every flop is reset from a known edge
    sys.rst_n = 1;
    #0.5 sys.rst_n = 0;
    if (!$value$plusargs("test=%s", name)) name = "none given";
    if (!$value$plusargs("budget=%d", budget)) budget = 1_000_000;
    build_name = pdl_mc_tb_build_pkg::BuildName == "dual" ? "dual" : pdl_tb_build_pkg::BuildName;

    // The frame store env's own watchdog stays behind the bench's
    store = new(sys, wr, rd_spare, bank, apb, name, budget + 16, 4096);
    bench = new(store, tap, name, build_name, budget);
    for (int e = 0; e < int'(NumEngines); e++) bench.add_engine(engine_vif[e], port_vif[e]);
    bench.start();
    test = new(bench);
    test.run();
    bench.finish();
  end
endmodule
