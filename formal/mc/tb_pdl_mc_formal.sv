// Random stimulus for the motion-compensation engine formal harness, so its assertions run in simulation.
module tb_pdl_mc_formal #(
    parameter int unsigned PicMax   = 64,
    parameter int unsigned Progress = 60
);
  import pdl_pkg::*;
  import pdl_mc_pkg::*;

  localparam int unsigned NumPorts = 2;
  localparam int unsigned RspBits = $bits(pdl_rd_rsp_t) - 1;
  localparam int unsigned Watchdog = 20000;  // clocks without a beat while a command is unfinished
  localparam int unsigned Epoch = 50000;  // clocks between resets

  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h008;
  localparam logic [ApbAddrW-1:0] RegPicWidth = 12'h014;
  localparam logic [ApbAddrW-1:0] RegPicHeight = 12'h018;

  logic                                    clk;
  logic                                    rst_n;
  logic                                    cmd_valid;
  pdl_mc_cmd_t                             cmd;
  logic        [NumPorts-1:0]              req_ready;
  logic        [NumPorts-1:0]              rsp_valid;
  logic        [NumPorts-1:0]              rsp_err;
  logic        [NumPorts-1:0][RspBits-1:0] rsp_samples;
  logic                                    out_ready;
  logic                                    apb_start;
  logic                                    apb_write;
  logic        [ApbAddrW-1:0]              apb_addr;
  logic        [ApbDataW-1:0]              apb_data;
  logic                                    cmd_ready;
  logic        [NumPorts-1:0]              req_valid;
  logic        [NumPorts-1:0]              req_due;
  logic        [NumPorts-1:0]              rsp_open;
  logic        [NumPorts-1:0]              rsp_due;
  logic                                    out_valid;
  logic                                    out_due;
  logic                                    apb_access;

  pdl_mc_formal #(
      .PicMaxF  (PicMax),
      .ProgressF(Progress)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cmd_valid_i  (cmd_valid),
      .cmd_i        (cmd),
      .req_ready_i  (req_ready),
      .rsp_valid_i  (rsp_valid),
      .rsp_err_i    (rsp_err),
      .rsp_samples_i(rsp_samples),
      .out_ready_i  (out_ready),
      .apb_start_i  (apb_start),
      .apb_write_i  (apb_write),
      .apb_addr_i   (apb_addr),
      .apb_data_i   (apb_data),
      .cmd_ready_o  (cmd_ready),
      .req_valid_o  (req_valid),
      .req_due_o    (req_due),
      .rsp_open_o   (rsp_open),
      .rsp_due_o    (rsp_due),
      .out_valid_o  (out_valid),
      .out_due_o    (out_due),
      .apb_access_o (apb_access)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // COMMANDS
  int unsigned width;
  int unsigned height;
  logic [McIdW-1:0] next_id;

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic pdl_mc_cmd_t make_command(logic [McIdW-1:0] id);
    pdl_mc_cmd_t c;
    int unsigned w;
    int unsigned h;
    int unsigned kind;
    int unsigned span;
    int unsigned rule;
    c = '0;
    c.id = id;

    // Size: 4 to 64 in steps of 4, inside the picture, at least 32 samples
    do begin
      w = 4 * pick(1, ((width < 64) ? width : 64) / 4);
      h = 4 * pick(1, ((height < 64) ? height : 64) / 4);
    end while (w * h < 32);
    c.w = McSizeW'(w);
    c.h = McSizeW'(h);
    c.x = McPosW'(4 * pick(0, (width - w) / 4));
    c.y = McPosW'(4 * pick(0, (height - h) / 4));
    c.explicit = 1'($urandom);
    c.luma_denom = McDenomW'($urandom);
    c.chroma_denom = McDenomW'($urandom);
    span = ($urandom % 8 == 0) ? 32767 : 4 * (PicMax + 16);
    for (int list = 0; list < 2; list++) begin
      c.list[list].slot = SlotW'($urandom);
      c.list[list].mv.x = McMvW'(int'($urandom % (2 * span + 1)) - int'(span));
      c.list[list].mv.y = McMvW'(int'($urandom % (2 * span + 1)) - int'(span));
      for (int plane = 0; plane < 3; plane++) begin
        c.list[list].wt[plane].weight = McWeightW'(int'(pick(0, 383)) - 128);
        c.list[list].wt[plane].offset = McOffsetW'($urandom);
      end
    end
    kind = $urandom % 3;
    if (w * h < 64 && kind == 2) begin
      kind = $urandom % 2;
    end
    c.list[0].pred = (kind != 1);
    c.list[1].pred = (kind != 0);

    // One command in ten breaks one legality rule
    rule = $urandom % 60;
    if (rule < 6) begin
      unique case (rule)
        0: c.w = McSizeW'(w + 2);
        1: c.h = McSizeW'(68);
        2: c.x = McPosW'(width - w + 4);
        3: begin
          c.list[0].pred = 1'b0;
          c.list[1].pred = 1'b0;
        end
        4: begin
          c.w = McSizeW'(8);
          c.h = McSizeW'(4);
          c.list[0].pred = 1'b1;
          c.list[1].pred = 1'b1;
        end
        default: begin
          c.explicit = 1'b1;
          c.list[0].pred = 1'b1;
          c.list[0].wt[1].weight = McWeightW'(-200);
        end
      endcase
    end
    return c;
  endfunction

  // APB
  task automatic apb_write_reg(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data);
    apb_start = 1'b1;
    apb_write = 1'b1;
    apb_addr  = addr;
    apb_data  = data;
    @(posedge clk);
    #0.5;
    apb_start = 1'b0;
    @(posedge clk);
    #0.5;
  endtask

  task automatic program_geometry();
    width  = 8 * pick(1, PicMax / 8);
    height = 8 * pick(1, PicMax / 8);
    apb_write_reg(RegPicWidth, ApbDataW'(width));
    apb_write_reg(RegPicHeight, ApbDataW'(height));
    apb_write_reg(RegCtrl, 32'd1);
  endtask

  // STIMULUS
  // Inputs change just after each rising edge and follow the harness rules.
  int unsigned cycles;
  int unsigned mode;
  int unsigned accepted;
  int unsigned illegal;
  int unsigned bi_commands;
  int unsigned idle;
  int unsigned longest;
  int unsigned resets;
  int unsigned geometries;
  logic        pausing;  // no new command until the engine is idle

  // Mode 0 is busy traffic, mode 1 slow ports, mode 2 a slow output, and
  // mode 3 waits out every bound of the harness.
  task automatic drive(logic held);
    int unsigned load;
    load = (mode == 0 || mode == 3) ? 90 : 35;
    if (!held) begin
      cmd_valid = !pausing && (($urandom % 100) < load);
      if (cmd_valid) begin
        cmd = make_command(next_id);
        next_id++;
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      req_ready[p] = req_due[p] || ((mode != 3) && (($urandom % 100) < (mode == 1 ? 30 : 80)));
      rsp_valid[p] = rsp_open[p]
          && (rsp_due[p] || ((mode != 3) && (($urandom % 100) < (mode == 1 ? 30 : 70))));
      rsp_err[p] = ($urandom % 200) == 0;
      rsp_samples[p] = {RspBits / 32 + 1{$urandom}};
    end
    out_ready = out_due || ((mode != 3) && (($urandom % 100) < (mode == 2 ? 25 : 85)));
  endtask

  initial begin
    int unsigned total;
    if (!$value$plusargs("cycles=%d", total)) total = 200000;
    cmd_valid = 1'b0;
    cmd = '0;
    req_ready = '0;
    rsp_valid = '0;
    rsp_err = '0;
    rsp_samples = '0;
    out_ready = 1'b0;
    apb_start = 1'b0;
    apb_write = 1'b0;
    apb_addr = '0;
    apb_data = '0;
    // Reset falls just after time zero, so the asynchronous reset takes effect
    // before the first clock edge.
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    next_id = '0;
    accepted = 0;
    illegal = 0;
    bi_commands = 0;
    idle = 0;
    longest = 0;
    resets = 0;
    geometries = 0;
    mode = 0;
    pausing = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    @(posedge clk);
    #0.5;
    program_geometry();
    geometries++;
    for (cycles = 0; cycles < total; cycles++) begin
      logic held;
      @(negedge clk);
      held = cmd_valid && !cmd_ready;
      @(posedge clk);
      #0.5;
      if (cycles % 4000 == 0) mode = $urandom % 4;

      // A reset in mid-traffic, then the registers again
      if (cycles % Epoch == Epoch - 1) begin
        rst_n = 1'b0;
        cmd_valid = 1'b0;
        rsp_valid = '0;
        @(posedge clk);
        #0.5 rst_n = 1'b1;
        @(posedge clk);
        #0.5;
        program_geometry();
        geometries++;
        resets++;
        continue;
      end

      // A new picture size now and then, once the engine is idle
      if (cycles % 3000 == 2999) pausing = 1'b1;
      if (pausing && !cmd_valid && (u_dut.count_q == '0)) begin
        req_ready = '0;
        rsp_valid = '0;
        out_ready = 1'b0;
        program_geometry();
        geometries++;
        pausing = 1'b0;
        continue;
      end
      drive(held);
    end
    $display(
        "PASS tb_pdl_mc_formal %0d clocks, %0d commands (%0d illegal), %0d bi commands, %0d pictures, %0d resets",
        total, accepted, illegal, bi_commands, geometries, resets);
    $display("PASS tb_pdl_mc_formal oldest command waited %0d clocks at most, bound %0d", longest,
             Progress);
    $finish;
  end

  // COUNTS AND WATCHDOG
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.head_age_q > longest) longest <= u_dut.head_age_q;
      if (u_dut.accept) accepted <= accepted + 1;
      if (u_dut.finish && u_dut.out.status == McIllegal) illegal <= illegal + 1;
      if (u_dut.bi_taken[0] && u_dut.pred[0].last && u_dut.pred[0].info.pu_last) begin
        bi_commands <= bi_commands + 1;
      end
      if (u_dut.taken || (u_dut.count_q == '0)) begin
        idle <= 0;
      end else begin
        idle <= idle + 1;
        if (idle == Watchdog) begin
          $display("FAIL tb_pdl_mc_formal no beat in %0d clocks at cycle %0d", Watchdog, cycles);
          $fatal(1);
        end
      end
    end
  end

endmodule
