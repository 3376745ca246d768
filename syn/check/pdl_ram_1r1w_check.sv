// Random reads and writes on one pdl_ram_1r1w against a scoreboard array.
module pdl_ram_1r1w_check #(
    parameter  int unsigned Words = 32,
    parameter  int unsigned Width = 64,
    parameter  bit          Macro = 1'b0,
    parameter  int unsigned Ops   = 20000,
    localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  logic             we;
  logic [AddrW-1:0] waddr;
  logic [Width-1:0] wdata;
  logic             re;
  logic [AddrW-1:0] raddr;
  logic [Width-1:0] rdata;

  logic [Width-1:0] model          [Words];
  logic [Width-1:0] expected;
  logic             expected_valid;

  pdl_ram_1r1w #(
      .Words(Words),
      .Width(Width),
      .Macro(Macro)
  ) u_dut (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word = '0;
    for (int i = 0; i < Width; i += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    expected_valid = 1'b0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;

    // FILL
    for (int a = 0; a < Words; a++) begin
      @(negedge clk_i);
      we = 1'b1;
      waddr = AddrW'(a);
      wdata = random_word();
      model[a] = wdata;
    end

    // RANDOM TRAFFIC
    // One read in four goes to the address written in the same clock.
    for (int n = 0; n < Ops; n++) begin
      @(negedge clk_i);
      if (expected_valid && rdata !== expected) begin
        errors_o++;
        if (errors_o <= 5) begin
          $display("pdl_ram_1r1w %0dx%0d: read %h, expected %h", Words, Width, rdata, expected);
        end
      end
      we = $urandom_range(1) == 1;
      re = $urandom_range(1) == 1;
      waddr = AddrW'($urandom_range(Words - 1));
      raddr = ($urandom_range(3) == 0) ? waddr : AddrW'($urandom_range(Words - 1));
      wdata = random_word();
      if (re) begin
        expected = model[raddr];
        expected_valid = 1'b1;
      end
      if (we) begin
        model[waddr] = wdata;
      end
    end

    @(negedge clk_i);
    we = 1'b0;
    re = 1'b0;
    done_o = 1'b1;
  end

endmodule
