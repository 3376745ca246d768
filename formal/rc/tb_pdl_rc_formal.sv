// Random stimulus for the read cache formal harness, so its assertions run in simulation.
module tb_pdl_rc_formal;

  localparam int unsigned NumPorts = 2;
  localparam int unsigned NumLanes = 1;
  localparam int unsigned Mshrs = 2;
  localparam int unsigned Watchdog = 2000;  // clocks without a response while one is due

  logic                           clk;
  logic                           rst_n;
  logic [NumPorts-1:0]            req_valid;
  logic [NumPorts-1:0][      2:0] req_tag;
  logic [NumPorts-1:0]            rsp_ready;
  logic [NumLanes-1:0]            miss_ready;
  logic [NumLanes-1:0]            fill_valid;
  logic [NumLanes-1:0][      0:0] fill_id;
  logic                           cache_en;
  logic [NumPorts-1:0]            req_ready;
  logic [NumPorts-1:0]            rsp_valid;
  logic [NumPorts-1:0]            rsp_due;
  logic [NumLanes-1:0]            miss_valid;
  logic [NumLanes-1:0]            miss_due;
  logic [NumLanes-1:0][Mshrs-1:0] fill_open;
  logic [NumLanes-1:0][Mshrs-1:0] fill_due;

  pdl_rc_formal #(
      .NumLanesF(NumLanes)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_valid_i (req_valid),
      .req_tag_i   (req_tag),
      .rsp_ready_i (rsp_ready),
      .miss_ready_i(miss_ready),
      .fill_valid_i(fill_valid),
      .fill_id_i   (fill_id),
      .cache_en_i  (cache_en),
      .req_ready_o (req_ready),
      .rsp_valid_o (rsp_valid),
      .rsp_due_o   (rsp_due),
      .miss_valid_o(miss_valid),
      .miss_due_o  (miss_due),
      .fill_open_o (fill_open),
      .fill_due_o  (fill_due)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // STIMULUS
  // Inputs change just after each rising edge and follow the harness rules.
  int unsigned cycles;
  int unsigned answers;
  int unsigned idle;
  int unsigned mode;
  int unsigned longest;

  task automatic drive(logic [NumPorts-1:0] held);
    for (int p = 0; p < NumPorts; p++) begin
      if (!held[p]) begin
        req_valid[p] = ($urandom % 100) < (mode == 0 ? 90 : 40);
        req_tag[p]   = 3'($urandom);
      end
      rsp_ready[p] = rsp_due[p] || (($urandom % 100) < 60);
    end
    for (int l = 0; l < NumLanes; l++) begin
      logic [Mshrs-1:0] pick;
      miss_ready[l] = miss_due[l] || (($urandom % 100) < 50);
      pick = (fill_due[l] != '0) ? fill_due[l] : (($urandom % 100) < 40 ? fill_open[l] : '0);
      fill_valid[l] = 1'b0;
      fill_id[l] = '0;
      for (int m = 0; m < Mshrs; m++) begin
        if (pick[m] && (!fill_valid[l] || ($urandom % 2 == 0))) begin
          fill_valid[l] = 1'b1;
          fill_id[l] = 1'(m);
        end
      end
    end
    if ($urandom % 500 == 0) cache_en = !cache_en;
  endtask

  initial begin
    int unsigned total;
    int unsigned resets;
    if (!$value$plusargs("cycles=%d", total)) total = 200000;
    req_valid = '0;
    req_tag = '0;
    rsp_ready = '0;
    miss_ready = '0;
    fill_valid = '0;
    fill_id = '0;
    cache_en = 1'b1;
    rst_n = 1'b0;
    answers = 0;
    idle = 0;
    mode = 0;
    longest = 0;
    resets = 0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    for (cycles = 0; cycles < total; cycles++) begin
      logic [NumPorts-1:0] held;
      @(negedge clk);
      held = req_valid & ~req_ready;
      @(posedge clk);
      #0.5;
      if (cycles % 5000 == 0) mode = $urandom % 2;

      // A reset in mid-traffic, every environment rule starting over
      if (cycles % 40000 == 39999) begin
        rst_n = 1'b0;
        req_valid = '0;
        fill_valid = '0;
        @(posedge clk);
        #0.5 rst_n = 1'b1;
        resets++;
        continue;
      end
      drive(held);
    end
    $display(
        "PASS tb_pdl_rc_formal %0d clocks, %0d responses, %0d resets, oldest request waited %0d clocks at most",
        total, answers, resets, longest);
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (u_dut.head_age_q[p] > longest) longest <= u_dut.head_age_q[p];
      end
      if ((rsp_valid & rsp_ready) != '0) begin
        answers <= answers + $countones(rsp_valid & rsp_ready);
        idle <= 0;
      end else if (u_dut.count_q != '0) begin
        idle <= idle + 1;
        if (idle == Watchdog) begin
          $display("FAIL tb_pdl_rc_formal no response in %0d clocks at cycle %0d", Watchdog,
                   cycles);
          $fatal(1);
        end
      end else begin
        idle <= 0;
      end
    end
  end

endmodule
