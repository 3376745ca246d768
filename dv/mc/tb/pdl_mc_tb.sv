module pdl_mc_tb;
  import pdl_pkg::*;
  import pdl_mc_pkg::*;
  import pdl_mc_tb_build_pkg::*;
  import pdl_mc_env_pkg::*;
  import pdl_mc_tests_pkg::*;

  logic clk = 0;

  always #1.5 clk = ~clk;

  pdl_mc_tb_if tb (.clk_i(clk));
  pdl_mc_port_if port (
      .clk  (clk),
      .rst_n(tb.rst_n)
  );

  // The port interface has eight ports, and the model looks at the first NumPorts
  if (NumPorts < 8) begin : g_unused_ports
    assign port.req_valid[7:NumPorts] = '0;
    assign port.req[7:NumPorts] = '0;
    assign port.rsp_ready[7:NumPorts] = '0;
  end

  // DUT
`ifdef PDL_MC_BUILD_LARGE
  pdl_mc_beat10_t out_beat;

  assign tb.out = out_beat;

  pdl_mc_large u_dut (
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
  pdl_mc_dual u_dut (
`else
  pdl_mc_small u_dut (
`endif
`endif
      .clk_i         (clk),
      .rst_ni        (tb.rst_n),
      .cmd_valid_i   (tb.cmd_valid),
      .cmd_ready_o   (tb.cmd_ready),
      .cmd_i         (tb.cmd),
      .rd_req_valid_o(port.req_valid[NumPorts-1:0]),
      .rd_req_ready_i(port.req_ready[NumPorts-1:0]),
      .rd_req_o      (port.req[NumPorts-1:0]),
      .rd_rsp_valid_i(port.rsp_valid[NumPorts-1:0]),
      .rd_rsp_ready_o(port.rsp_ready[NumPorts-1:0]),
      .rd_rsp_i      (port.rsp[NumPorts-1:0]),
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

  // PORT RULES IN RESET
  // No port takes a transfer in reset or in the first clock after it
  always @(posedge clk) begin
    if (!tb.rst_n || !tb.rst_n_q) begin
      if (tb.cmd_ready) pdl_mc_log::error("cmd_ready_o high in reset or the clock after it");
      if (port.req_valid[NumPorts-1:0] != '0)
        pdl_mc_log::error("rd_req_valid_o high in reset or the clock after it");
      if (port.rsp_ready[NumPorts-1:0] != '0)
        pdl_mc_log::error("rd_rsp_ready_o high in reset or the clock after it");
      if (tb.out_valid) pdl_mc_log::error("out_valid_o high in reset or the clock after it");
      if (tb.pslverr) pdl_mc_log::error("pslverr_o high in reset or the clock after it");
      if (tb.irq) pdl_mc_log::error("irq_o high in reset or the clock after it");
    end
    if (!tb.pready) pdl_mc_log::error("pready_o low");
  end

  // ENABLE SHADOW
  // Kept from the accepted APB writes to CTRL, for the command-ready rule.
  logic                enable_q;
  logic                apb_write_access;

  assign apb_write_access = tb.psel && tb.penable && tb.pwrite && !tb.pslverr;

  always @(posedge clk or negedge tb.rst_n) begin
    if (!tb.rst_n) begin
      enable_q <= 1'b0;
    end else if (apb_write_access && tb.paddr == 12'h008) begin
      enable_q <= tb.pwdata[0];
    end
  end

  // COMMAND READY RULES
  int unsigned unfinished;
  int unsigned most_unfinished = 0;

  final $display("most commands unfinished at once: %0d of %0d", most_unfinished, Cfg.OrderDepth);

  always @(posedge clk or negedge tb.rst_n) begin
    if (!tb.rst_n) begin
      unfinished <= 0;
    end else begin
      if (tb.cmd_ready && !enable_q) pdl_mc_log::error("cmd_ready_o high with CTRL.ENABLE clear");
      if (tb.cmd_ready && unfinished >= Cfg.OrderDepth)
        pdl_mc_log::error($sformatf("cmd_ready_o high with %0d commands unfinished", unfinished));
      if (tb.cmd_ready && tb.psel && tb.penable && tb.pwrite &&
          tb.paddr inside {12'h010, 12'h014, 12'h018})
        pdl_mc_log::error($sformatf("cmd_ready_o high in the access phase of a write to 0x%03h",
                                    tb.paddr));
      if (tb.psel && tb.penable && tb.pwrite && tb.paddr inside {12'h010, 12'h014, 12'h018} &&
          unfinished != 0 && !tb.pslverr)
        pdl_mc_log::error($sformatf("write to 0x%03h taken with %0d commands unfinished",
                                    tb.paddr, unfinished));
      if (tb.psel && tb.penable && !tb.pwrite && tb.paddr == 12'h00C && !tb.pslverr &&
          tb.prdata[0] != (unfinished == 0))
        pdl_mc_log::error($sformatf("STATUS.IDLE read %0b with %0d commands unfinished",
                                    tb.prdata[0], unfinished));
      unfinished <= unfinished + int'(tb.cmd_valid && tb.cmd_ready) -
          int'(tb.out_valid && tb.out_ready && tb.out.last);
      if (unfinished > most_unfinished) most_unfinished <= unfinished;
    end
  end

  // OUTPUT HELD UNTIL TAKEN
  logic           out_waiting_q;
  pdl_mc_beat10_t out_waiting_beat_q;

  always @(posedge clk) begin
    if (tb.rst_n && out_waiting_q && (!tb.out_valid || tb.out !== out_waiting_beat_q))
      pdl_mc_log::error("output beat withdrawn or changed before it was taken");
    out_waiting_q <= tb.rst_n && tb.out_valid && !tb.out_ready;
    out_waiting_beat_q <= tb.out;
  end

  // TEST
  initial begin
    string           name;
    longint unsigned budget;
    pdl_mc_env       env;

    // Reset falls before the first clock edge, so every flop is reset from a known edge
    tb.rst_n = 1;
    #0.5 tb.rst_n = 0;
    if (!$value$plusargs("test=%s", name)) name = "none given";
    if (!$value$plusargs("budget=%d", budget)) budget = 1_000_000;
    env = new(tb, port, name, budget);
    env.start();
    run_test(env);
    env.finish();
  end
endmodule
