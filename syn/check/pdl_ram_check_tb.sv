// Checks the RAM wrapper shapes of both builds, with or without macro mapping.
module pdl_ram_check_tb;

  localparam int unsigned NumChecks = 9;

  logic                 clk;
  logic [NumChecks-1:0] done;
  int                   errors[NumChecks];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // CACHE DATA, SMALL AND LARGE
  pdl_ram_1rw_check #(
      .Words(1536),
      .Width(160)
  ) u_rc_data_small (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  pdl_ram_1rw_check #(
      .Words(1664),
      .Width(160)
  ) u_rc_data_large (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  // CACHE TAGS, SMALL AND LARGE
  pdl_ram_1r1w_check #(
      .Words(384),
      .Width(26)
  ) u_rc_tag_small (
      .clk_i   (clk),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  pdl_ram_1r1w_check #(
      .Words(416),
      .Width(26)
  ) u_rc_tag_large (
      .clk_i   (clk),
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  // REORDER BUFFER DATA
  pdl_ram_1r1w_check #(
      .Words(32),
      .Width(160)
  ) u_rob_data (
      .clk_i   (clk),
      .done_o  (done[4]),
      .errors_o(errors[4])
  );

  // BANK SCHEDULER WRITE DATA, SMALL AND LARGE
  pdl_ram_1r1w_check #(
      .Words(224),
      .Width(128)
  ) u_bsch_small (
      .clk_i   (clk),
      .done_o  (done[5]),
      .errors_o(errors[5])
  );

  pdl_ram_1r1w_check #(
      .Words(256),
      .Width(128)
  ) u_bsch_large (
      .clk_i   (clk),
      .done_o  (done[6]),
      .errors_o(errors[6])
  );

  // ADDRESS-WORD CACHE, KEPT IN FLOPS
  pdl_ram_1r1w_check #(
      .Words(32),
      .Width(128)
  ) u_awc (
      .clk_i   (clk),
      .done_o  (done[7]),
      .errors_o(errors[7])
  );

  // ENGINE BAND ROW, ON A MACRO BELOW THE FLOP LIMIT
  pdl_ram_1r1w_check #(
      .Words(12),
      .Width(40),
      .Macro(1'b1)
  ) u_band_row (
      .clk_i   (clk),
      .done_o  (done[8]),
      .errors_o(errors[8])
  );

  initial begin
    int total;
    wait (&done);
    total = 0;
    for (int i = 0; i < NumChecks; i++) begin
      total += errors[i];
    end
    if (total == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d mismatches", total);
    end
    $finish;
  end

  initial begin
    #400000;
    $display("FAIL: watchdog");
    $finish;
  end

endmodule
