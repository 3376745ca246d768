// Reset from X of the engine's small-build netlist on the ASAP7 cell models.
`timescale 1ns / 1ps
module pdl_gate_mc_reset_tb;

  // SMALL BUILD SHAPE
  // Icarus cannot read the configuration package, so the port widths of the
  // small build are given here. run_mc.sh fails on any port width mismatch.
  localparam int NumPorts = 4;
  localparam int CmdW = 253;
  localparam int ReqW = 26;
  localparam int RspW = 161;
  localparam int BeatW = 94;
  localparam int ResetClocks = 8;
  localparam int RunClocks = 400;
  localparam int EnableWait = 16;

  // Registers and reset values of the interface specification
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegConfig = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegBitDepth = 12'h010;
  localparam logic [11:0] RegPicWidth = 12'h014;
  localparam logic [11:0] RegPicHeight = 12'h018;

  logic                     clk;
  logic                     rst_n;
  logic                     cmd_valid;
  logic                     cmd_ready;
  logic [         CmdW-1:0] cmd;
  logic [     NumPorts-1:0] rd_req_valid;
  logic [     NumPorts-1:0] rd_req_ready;
  logic [NumPorts*ReqW-1:0] rd_req;
  logic [     NumPorts-1:0] rd_rsp_valid;
  logic [     NumPorts-1:0] rd_rsp_ready;
  logic [NumPorts*RspW-1:0] rd_rsp;
  logic                     out_valid;
  logic                     out_ready;
  logic [        BeatW-1:0] out_beat;
  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic [             11:0] paddr;
  logic [             31:0] pwdata;
  logic [              3:0] pstrb;
  logic [              2:0] pprot;
  logic                     pready;
  logic [             31:0] prdata;
  logic                     pslverr;
  logic                     irq;

  pdl_mc_small u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cmd_valid_i   (cmd_valid),
      .cmd_ready_o   (cmd_ready),
      .cmd_i         (cmd),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_ready_i(rd_req_ready),
      .rd_req_o      (rd_req),
      .rd_rsp_valid_i(rd_rsp_valid),
      .rd_rsp_ready_o(rd_rsp_ready),
      .rd_rsp_i      (rd_rsp),
      .out_valid_o   (out_valid),
      .out_ready_i   (out_ready),
      .out_o         (out_beat),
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

  // CHECKS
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
    expect_known("cmd_ready_o", 64'(cmd_ready), 1);
    expect_known("rd_req_valid_o", 64'(rd_req_valid), NumPorts);
    expect_known("rd_rsp_ready_o", 64'(rd_rsp_ready), NumPorts);
    expect_known("out_valid_o", 64'(out_valid), 1);
    expect_known("pready_o", 64'(pready), 1);
    expect_known("pslverr_o", 64'(pslverr), 1);
    expect_known("irq_o", 64'(irq), 1);
    if (pready !== 1'b1) begin
      errors++;
      $display("ERROR %0t: pready_o is %b", $time, pready);
    end
  endtask

  // Every port closed in reset and up to the first edge after it
  task automatic check_closed();
    if (cmd_ready !== 1'b0 || rd_req_valid !== '0 || rd_rsp_ready !== '0 || out_valid !== 1'b0 ||
        pslverr !== 1'b0 || irq !== 1'b0) begin
      errors++;
      $display("ERROR %0t: a port is open in reset or the clock after it", $time);
    end
  endtask

  // Without a command and with CTRL.ENABLE clear, nothing is requested or sent
  task automatic check_idle();
    if (cmd_ready !== 1'b0 || rd_req_valid !== '0 || out_valid !== 1'b0 || irq !== 1'b0) begin
      errors++;
      $display("ERROR %0t: the engine is not idle after reset", $time);
    end
    if (rd_rsp_ready !== '1) begin
      errors++;
      $display("ERROR %0t: rd_rsp_ready_o is %b after reset", $time, rd_rsp_ready);
    end
  endtask

  // APB ACCESSES
  // prdata_o and pslverr_o are sampled in the access phase, before its edge.
  task automatic apb_read(string name, logic [11:0] address, logic [31:0] expected);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = address;
    pstrb = '0;
    pprot = '0;
    @(negedge clk);
    check_controls();
    penable = 1'b1;
    #1;
    if (prdata !== expected || pslverr !== 1'b0) begin
      errors++;
      $display("ERROR %0t: %s read gave prdata %h, pslverr %b, expected %h", $time, name, prdata,
               pslverr, expected);
    end
    @(negedge clk);
    check_controls();
    psel = 1'b0;
    penable = 1'b0;
    paddr = 'x;
  endtask

  task automatic apb_write(string name, logic [11:0] address, logic [31:0] value);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = address;
    pwdata = value;
    pstrb = '1;
    pprot = '0;
    @(negedge clk);
    check_controls();
    penable = 1'b1;
    #1;
    if (pslverr !== 1'b0) begin
      errors++;
      $display("ERROR %0t: %s write refused (pslverr %b)", $time, name, pslverr);
    end
    @(negedge clk);
    check_controls();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'bx;
    paddr = 'x;
    pwdata = 'x;
  endtask

  // STIMULUS
  // Every data input is X, every valid and select is low.
  initial begin
    rst_n = 1'bx;
    cmd_valid = 1'b0;
    cmd = 'x;
    rd_req_ready = '1;
    rd_rsp_valid = '0;
    rd_rsp = 'x;
    out_ready = 1'b1;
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

    // Ports may open after the first edge with rst_ni high
    rst_n = 1'b1;
    #1;
    check_controls();
    check_closed();
    @(negedge clk);
    check_controls();
    repeat (RunClocks) begin
      @(negedge clk);
      check_controls();
      check_idle();
    end

    // Reset values of the small build
    apb_read("ID", RegId, 32'h4D43_0100);
    apb_read("CONFIG", RegConfig, 32'h0000_0004);
    apb_read("CTRL", RegCtrl, 32'h0000_0000);
    apb_read("STATUS", RegStatus, 32'h0000_0001);
    apb_read("BIT_DEPTH", RegBitDepth, 32'd8);
    apb_read("PIC_WIDTH", RegPicWidth, 32'd1920);
    apb_read("PIC_HEIGHT", RegPicHeight, 32'd1088);
    repeat (4) begin
      @(negedge clk);
      check_controls();
      check_idle();
    end

    // The command port opens once CTRL.ENABLE is set
    apb_write("CTRL", RegCtrl, 32'h0000_0001);
    wait_clocks = 0;
    while (cmd_ready !== 1'b1 && wait_clocks < EnableWait) begin
      @(negedge clk);
      check_controls();
      wait_clocks++;
    end
    if (cmd_ready !== 1'b1) begin
      errors++;
      $display("ERROR %0t: cmd_ready_o is %b %0d clocks after CTRL.ENABLE was set", $time,
               cmd_ready, wait_clocks);
    end
    repeat (20) begin
      @(negedge clk);
      check_controls();
      if (rd_req_valid !== '0 || out_valid !== 1'b0) begin
        errors++;
        $display("ERROR %0t: a request or beat without a command", $time);
      end
    end

    if (errors == 0) $display("PASS: %0d checks of the control outputs from reset", checks);
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
