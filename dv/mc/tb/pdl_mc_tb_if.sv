interface pdl_mc_tb_if (
    input logic clk_i
);
  import pdl_pkg::*;
  import pdl_mc_pkg::*;

  // RESET
  logic rst_n;
  logic rst_n_q;

  // COMMAND
  logic           cmd_valid;
  logic           cmd_ready;
  pdl_mc_cmd_t    cmd;

  // OUTPUT
  logic           out_valid;
  logic           out_ready;
  pdl_mc_beat10_t out;  // 8-bit builds are widened in the top

  // APB
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [         3:0] pstrb;
  logic [         2:0] pprot;
  logic                pready;
  logic [ApbDataW-1:0] prdata;
  logic                pslverr;
  logic                irq;

  // RISING-EDGE CAPTURE
  // The classes drive and look on the falling edge, so the interface keeps
  // what the last rising edge transferred.
  logic                cmd_fire_q;
  logic                cmd_stall_q;
  logic                out_fire_q;
  logic                out_held_q;
  pdl_mc_beat10_t      out_q;
  logic                apb_done_q;
  logic [ApbDataW-1:0] prdata_q;
  logic                pslverr_q;
  logic                irq_q;
  longint unsigned     edge_q = 0;  // rising edges so far, numbering the clock each one ends

  always @(posedge clk_i) begin
    rst_n_q     <= rst_n;
    cmd_fire_q  <= cmd_valid && cmd_ready;
    cmd_stall_q <= cmd_valid && !cmd_ready;
    out_fire_q  <= out_valid && out_ready;
    out_held_q  <= out_valid && !out_ready;
    out_q       <= out;
    apb_done_q  <= psel && penable && pready;
    prdata_q    <= prdata;
    pslverr_q   <= pslverr;
    irq_q       <= irq;
    edge_q      <= edge_q + 1;
  end
endinterface
