// Random traffic for the bank scheduler formal harness, so its assertions run in simulation.
module tb_pdl_bsch_formal #(
    parameter int unsigned NumCtx   = 2,
    parameter int unsigned AgeLimit = 8
);
  import pdl_pkg::*;

  localparam int unsigned UsedBanks = 4;
  localparam int unsigned NumBanks = UsedBanks;
  localparam int unsigned NumLanes = 2;
  localparam int unsigned Epoch = 1000;  // clocks between resets, one tracked pair each
  localparam int unsigned MarkBit = WordAddrW - 1;
  localparam int unsigned TagMark = ReadTagW - 1;

  logic                                      clk;
  logic                                      rst_n;
  logic         [         1:0]               wr_valid;
  pdl_bwr_t     [         1:0]               wr;
  logic         [  NumCtx-1:0]               commit_pending;
  logic         [NumLanes-1:0]               rd_valid;
  pdl_brd_req_t [NumLanes-1:0]               rd;
  logic         [NumBanks-1:0]               bank_on;
  logic         [NumBanks-1:0][WordBits-1:0] bank_rdata;
  logic                                      wr_ready;
  logic         [NumLanes-1:0]               rd_ready;
  logic         [NumBanks-1:0]               bank_idle;
  logic         [NumBanks-1:0]               bank_keep_on;
  logic                                      wr_marked;
  logic                                      rd_marked;

  pdl_bsch_formal #(
      .UsedBanksF(UsedBanks),
      .AgeLimitF (AgeLimit),
      .NumCtxF   (NumCtx)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .wr_valid_i      (wr_valid),
      .wr_i            (wr),
      .commit_pending_i(commit_pending),
      .rd_valid_i      (rd_valid),
      .rd_i            (rd),
      .bank_on_i       (bank_on),
      .bank_rdata_i    (bank_rdata),
      .wr_ready_o      (wr_ready),
      .rd_ready_o      (rd_ready),
      .bank_idle_o     (bank_idle),
      .bank_keep_on_o  (bank_keep_on),
      .wr_marked_o     (wr_marked),
      .rd_marked_o     (rd_marked)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // STIMULUS
  // Inputs change just after each rising edge and follow the harness rules.
  int unsigned mode;
  int unsigned writes_done;
  int unsigned reads_done;
  int unsigned epochs;
  int unsigned wr_longest;
  int unsigned rd_longest;
  int unsigned staged_old;  // words that reached the pool with their staged age at the limit

  function automatic logic [WordAddrW-1:0] pick_addr(logic mark);
    logic [WordAddrW-1:0] addr;
    addr          = WordAddrW'($urandom % 4);
    addr[MarkBit] = mark;
    return addr;
  endfunction

  task automatic drive(logic [1:0] wr_held, logic [NumLanes-1:0] rd_held);
    logic        [NumBanks-1:0] want_on;
    int unsigned                words;
    int unsigned                wr_pct;
    logic                       mark_free;

    // Banks: keep on what must stay on, toggle the rest now and then
    want_on = bank_keep_on;
    for (int k = 0; k < 2; k++) begin
      if (wr_held[k]) want_on[BankW'(wr[k].bank)] = 1'b1;
    end
    for (int l = 0; l < NumLanes; l++) begin
      if (rd_held[l]) want_on[BankW'(rd[l].bank)] = 1'b1;
    end
    for (int b = 0; b < UsedBanks; b++) begin
      if (!want_on[b] && ($urandom % 100 < 3)) bank_on[b] = !bank_on[b];
      if (want_on[b]) bank_on[b] = 1'b1;
    end

    // Writes to banks that are on
    wr_pct = (mode == 1) ? 40 : 90;
    words = 2;
    mark_free = !wr_marked && !(wr_held[0] && wr[0].addr[MarkBit])
        && !(wr_held[1] && wr[1].addr[MarkBit]);
    for (int k = 0; k < 2; k++) begin
      if (wr_held[k]) begin
        words = (words > 0) ? words - 1 : 0;
      end
    end
    for (int k = 0; k < 2; k++) begin
      if (!wr_held[k]) begin
        int unsigned bank;
        bank        = (mode == 2) ? 0 : $urandom % UsedBanks;
        wr_valid[k] = (words > 0) && bank_on[bank] && ($urandom % 100 < wr_pct);
        wr[k]       = '0;
        wr[k].bank  = BankW'(bank);
        wr[k].ctx   = CtxW'($urandom % NumCtx);
        wr[k].data  = {$urandom, $urandom, $urandom, $urandom};
        wr[k].addr  = pick_addr(mark_free && ($urandom % 60 == 0));
        if (wr_valid[k]) begin
          words = words - 1;
          if (wr[k].addr[MarkBit]) mark_free = 1'b0;
        end
      end
    end

    // Reads, to banks that are on
    mark_free = !rd_marked;
    for (int l = 0; l < NumLanes; l++) begin
      if (rd_held[l] && rd[l].addr[MarkBit]) mark_free = 1'b0;
    end
    for (int l = 0; l < NumLanes; l++) begin
      if (!rd_held[l]) begin
        int unsigned bank;
        bank               = ((mode == 2) && ($urandom % 4 != 0)) ? 0 : $urandom % UsedBanks;
        rd_valid[l]        = bank_on[bank] && ($urandom % 100 < ((mode == 2) ? 95 : 60));
        rd[l]              = '0;
        rd[l].bank         = BankW'(bank);
        rd[l].addr         = pick_addr(mark_free && rd_valid[l] && ($urandom % 40 == 0));
        rd[l].tag          = ReadTagW'($urandom % 4);
        rd[l].tag[TagMark] = rd[l].addr[MarkBit];
        if (rd[l].addr[MarkBit]) mark_free = 1'b0;
      end
    end

    if ($urandom % 100 < 5) begin
      int unsigned ctx;
      ctx = $urandom % NumCtx;
      commit_pending[ctx] = !commit_pending[ctx];
    end
    for (int b = 0; b < NumBanks; b++) begin
      bank_rdata[b] = {$urandom, $urandom, $urandom, $urandom};
    end
  endtask

  initial begin
    int unsigned total;
    if (!$value$plusargs("cycles=%d", total)) total = 200000;
    wr_valid = '0;
    wr = '0;
    rd_valid = '0;
    rd = '0;
    commit_pending = '0;
    bank_on = '0;
    bank_rdata = '0;
    rst_n = 1'b0;
    mode = 0;
    writes_done = 0;
    reads_done = 0;
    epochs = 0;
    wr_longest = 0;
    rd_longest = 0;
    staged_old = 0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < total; cycle++) begin
      logic [1:0] wr_held;
      logic [NumLanes-1:0] rd_held;
      @(negedge clk);
      wr_held = wr_valid & {2{!wr_ready}};
      rd_held = rd_valid & ~rd_ready;
      @(posedge clk);
      #0.5;
      if (cycle % 3000 == 0) mode = $urandom % 3;

      // A reset in mid-traffic starts a new epoch with a new tracked pair
      if (cycle % Epoch == Epoch - 1) begin
        rst_n = 1'b0;
        wr_valid = '0;
        rd_valid = '0;
        @(posedge clk);
        #0.5 rst_n = 1'b1;
        epochs++;
        continue;
      end
      drive(wr_held, rd_held);
    end
    if (writes_done < epochs / 4 || reads_done < epochs / 4) begin
      $display(
          "FAIL tb_pdl_bsch_formal only %0d tracked writes and %0d tracked reads in %0d epochs",
          writes_done, reads_done, epochs);
      $fatal(1);
    end
    if ($test$plusargs("require_staged_old") && staged_old == 0) begin
      $display(
          "FAIL tb_pdl_bsch_formal no write reached the pool with its staged age at the limit");
      $fatal(1);
    end
    $display(
        "PASS tb_pdl_bsch_formal %0d clocks, %0d epochs, %0d tracked writes, %0d tracked reads, %0d contexts",
        total, epochs, writes_done, reads_done, NumCtx);
    $display("PASS tb_pdl_bsch_formal %0d words reached the pool with their staged age at %0d",
             staged_old, AgeLimit);
    $display(
        "PASS tb_pdl_bsch_formal longest wait for the bank %0d clocks (write), %0d clocks (read)",
        wr_longest, rd_longest);
    $finish;
  end

  // TRACKED COMPLETIONS
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.bank_wr_mark != '0) writes_done <= writes_done + 1;
      if (u_dut.rsp_mark != '0) reads_done <= reads_done + 1;
      if (32'(u_dut.tw_wait_q) > wr_longest) wr_longest <= 32'(u_dut.tw_wait_q);
      if (32'(u_dut.tr_wait_q) > rd_longest) rd_longest <= 32'(u_dut.tr_wait_q);
      if (u_dut.u_bsch.stage_pop && (32'(u_dut.u_bsch.stage_head.age) == AgeLimit))
        staged_old <= staged_old + 1;
    end
  end

endmodule
