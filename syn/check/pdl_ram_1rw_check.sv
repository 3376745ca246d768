// Random reads and writes on one pdl_ram_1rw against a scoreboard array.
module pdl_ram_1rw_check #(
    parameter  int unsigned Words = 256,
    parameter  int unsigned Width = 64,
    parameter  int unsigned Ops   = 20000,
    localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  logic             en;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  logic [Width-1:0] model          [Words];
  logic [Width-1:0] expected;
  logic             expected_valid;

  pdl_ram_1rw #(
      .Words(Words),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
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
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    // FILL
    for (int a = 0; a < Words; a++) begin
      @(negedge clk_i);
      en = 1'b1;
      we = 1'b1;
      addr = AddrW'(a);
      wdata = random_word();
      model[a] = wdata;
    end

    // RANDOM TRAFFIC
    // Idle clocks and writes between reads check that read data holds.
    for (int n = 0; n < Ops; n++) begin
      @(negedge clk_i);
      if (expected_valid && rdata !== expected) begin
        errors_o++;
        if (errors_o <= 5) begin
          $display("pdl_ram_1rw %0dx%0d: read %h, expected %h", Words, Width, rdata, expected);
        end
      end
      en = ($urandom_range(3) != 0);
      we = $urandom_range(1) == 1;
      addr = AddrW'($urandom_range(Words - 1));
      wdata = random_word();
      if (en && we) begin
        model[addr] = wdata;
      end else if (en) begin
        expected = model[addr];
        expected_valid = 1'b1;
      end
    end

    @(negedge clk_i);
    en = 1'b0;
    done_o = 1'b1;
  end

endmodule
