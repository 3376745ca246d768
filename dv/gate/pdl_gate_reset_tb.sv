// Reset from X of the layout build's netlist on the ASAP7 cell models.
`timescale 1ns / 1ps
module pdl_gate_reset_tb;

  // LAYOUT BUILD SHAPE
  // Icarus cannot read the configuration package, so the port widths of
  // the layout build are given here. run.sh fails on any port width mismatch.
  localparam int NumPorts = 2;
  localparam int NumBanks = 17;
  localparam int BeatW = 190;
  localparam int ReqW = 26;
  localparam int RspW = 161;
  localparam int BankReqW = 148;
  localparam int WordBits = 128;
  localparam int BankEnBit = 147;
  localparam int BankWeBit = 146;
  localparam int WakeDelay = 6;  // clocks from power request to acknowledge
  localparam int ResetClocks = 8;
  localparam int RunClocks = 400;
  localparam int ApbWait = 16;
  localparam logic [31:0] IdValue = 32'h5044_4C01;

  logic                         clk;
  logic                         rst_n;
  logic                         wr_valid;
  logic                         wr_ready;
  logic [            BeatW-1:0] wr_beat;
  logic [         NumPorts-1:0] rd_req_valid;
  logic [         NumPorts-1:0] rd_req_ready;
  logic [    NumPorts*ReqW-1:0] rd_req;
  logic [         NumPorts-1:0] rd_rsp_valid;
  logic [         NumPorts-1:0] rd_rsp_ready;
  logic [    NumPorts*RspW-1:0] rd_rsp;
  logic [NumBanks*BankReqW-1:0] bank_req;
  logic [NumBanks*WordBits-1:0] bank_rdata;
  logic [         NumBanks-1:0] bank_pwr_req;
  logic [         NumBanks-1:0] bank_pwr_ack;
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic [                 11:0] paddr;
  logic [                 31:0] pwdata;
  logic [                  3:0] pstrb;
  logic [                  2:0] pprot;
  logic                         pready;
  logic [                 31:0] prdata;
  logic                         pslverr;
  logic                         irq;

  pdl_rfc_layout u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .wr_valid_i    (wr_valid),
      .wr_ready_o    (wr_ready),
      .wr_beat_i     (wr_beat),
      .rd_req_valid_i(rd_req_valid),
      .rd_req_ready_o(rd_req_ready),
      .rd_req_i      (rd_req),
      .rd_rsp_valid_o(rd_rsp_valid),
      .rd_rsp_ready_i(rd_rsp_ready),
      .rd_rsp_o      (rd_rsp),
      .bank_req_o    (bank_req),
      .bank_rdata_i  (bank_rdata),
      .bank_pwr_req_o(bank_pwr_req),
      .bank_pwr_ack_i(bank_pwr_ack),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .pprot_i       (pprot),
      .pready_o      (pready),
      .prdata_o      (prdata),
      .pslverr_o     (pslverr),
      .irq_o         (irq)
  );

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // BANK POWER
  // Each acknowledge follows its request a few clocks later.
  logic [WakeDelay-1:0][NumBanks-1:0] wake_q;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) wake_q <= '0;
    else wake_q <= {wake_q[WakeDelay-2:0], bank_pwr_req};
  end
  assign bank_pwr_ack = wake_q[WakeDelay-1];

  // CONTROL OUTPUTS
  logic [NumBanks-1:0] bank_en;
  logic [NumBanks-1:0] bank_we;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_en[b] = bank_req[b*BankReqW+BankEnBit];
      bank_we[b] = bank_req[b*BankReqW+BankWeBit];
    end
  end

  int errors = 0;
  int checks = 0;
  int wait_clocks;

  task automatic expect_known(string name, logic [63:0] value, int width);
    checks++;
    for (int i = 0; i < width; i++) begin
      if (value[i] !== 1'b0 && value[i] !== 1'b1) begin
        errors++;
        $display("ERROR %0t: %s bit %0d is %b", $time, name, i, value[i]);
        return;
      end
    end
  endtask

  task automatic check_controls();
    expect_known("wr_ready_o", 64'(wr_ready), 1);
    expect_known("rd_req_ready_o", 64'(rd_req_ready), NumPorts);
    expect_known("rd_rsp_valid_o", 64'(rd_rsp_valid), NumPorts);
    expect_known("bank enables", 64'(bank_en), NumBanks);
    expect_known("bank write enables", 64'(bank_we), NumBanks);
    expect_known("bank_pwr_req_o", 64'(bank_pwr_req), NumBanks);
    expect_known("pready_o", 64'(pready), 1);
    expect_known("pslverr_o", 64'(pslverr), 1);
    expect_known("irq_o", 64'(irq), 1);
  endtask

  // Ports closed and banks unpowered in reset
  task automatic check_closed();
    if (wr_ready !== 1'b0 || rd_req_ready !== '0 || rd_rsp_valid !== '0 || pready !== 1'b0) begin
      errors++;
      $display("ERROR %0t: a port is open in reset", $time);
    end
    if (bank_pwr_req !== '0 || bank_en !== '0) begin
      errors++;
      $display("ERROR %0t: a bank is powered or accessed in reset", $time);
    end
  endtask

  // STIMULUS
  // Every data input is X, every valid and select is low.
  initial begin
    rst_n = 1'bx;
    wr_valid = 1'b0;
    wr_beat = 'x;
    rd_req_valid = '0;
    rd_req = 'x;
    rd_rsp_ready = '1;
    bank_rdata = 'x;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'bx;
    paddr = 'x;
    pwdata = 'x;
    pstrb = 'x;
    pprot = 'x;

    repeat (2) @(negedge clk);
    rst_n = 1'b0;
    repeat (ResetClocks) begin
      @(negedge clk);
      check_controls();
      check_closed();
    end

    rst_n = 1'b1;
    repeat (RunClocks) begin
      @(negedge clk);
      check_controls();
    end

    // One register read after reset
    psel = 1'b1;
    pwrite = 1'b0;
    paddr = 12'h000;
    pstrb = '0;
    pprot = '0;
    @(negedge clk);
    penable = 1'b1;
    wait_clocks = 0;
    while (pready !== 1'b1 && wait_clocks < ApbWait) begin
      @(negedge clk);
      check_controls();
      wait_clocks++;
    end
    if (pready !== 1'b1 || prdata !== IdValue || pslverr !== 1'b0) begin
      errors++;
      $display("ERROR %0t: ID read gave pready %b, prdata %h, pslverr %b", $time, pready, prdata,
               pslverr);
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    paddr = 'x;
    repeat (20) begin
      @(negedge clk);
      check_controls();
    end

    if (errors == 0) $display("PASS: %0d checks of the control outputs from reset", checks);
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
