// APB4 registers, counters and interrupt of the motion-compensation engine.
module pdl_mc_regs
  import pdl_pkg::ApbAddrW;
  import pdl_pkg::ApbDataW;
  import pdl_mc_pkg::*;
#(
    parameter pdl_mc_cfg_t Cfg = McCfgLarge
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o,
    output logic                irq_o,

    // Engine
    input  pdl_mc_events_t        events_i,
    input  logic                  busy_i,
    output logic                  enable_o,
    output logic                  bd10_o,
    output logic           [12:0] pic_width_o,
    output logic           [12:0] pic_height_o,
    output logic                  hold_o
);

  localparam int unsigned PicW = 13;
  localparam int unsigned NumIrq = 2;
  localparam int unsigned NumCounters = 5;

  localparam logic [ApbDataW-1:0] IdValue = 32'h4D43_0100;
  localparam logic [ApbDataW-1:0] ConfigValue = ApbDataW'(Cfg.NumPorts) |
      (ApbDataW'(Cfg.SampleW - 8) << 8);
  localparam logic [PicW-1:0] ResetWidth = PicW'(Cfg.MaxWidth);
  localparam logic [PicW-1:0] ResetHeight = PicW'(Cfg.MaxHeight);

  // Register offsets
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegConfig = 12'h004;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h008;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegBitDepth = 12'h010;
  localparam logic [ApbAddrW-1:0] RegPicWidth = 12'h014;
  localparam logic [ApbAddrW-1:0] RegPicHeight = 12'h018;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h020;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h024;
  localparam logic [ApbAddrW-1:0] RegFailId = 12'h028;
  localparam logic [ApbAddrW-1:0] RegCntCommands = 12'h030;
  localparam logic [ApbAddrW-1:0] RegCntBlocks = 12'h034;
  localparam logic [ApbAddrW-1:0] RegCntReadErrors = 12'h038;
  localparam logic [ApbAddrW-1:0] RegCntOutHeld = 12'h03C;
  localparam logic [ApbAddrW-1:0] RegCntFetchWait = 12'h040;
  localparam logic [ApbAddrW-1:0] RegCntClear = 12'h044;

  // Interrupt bits
  localparam int unsigned IrqCmdErr = 0;
  localparam int unsigned IrqReadErr = 1;

  // FAIL_ID fields
  localparam int unsigned FailValidBit = 8;
  localparam int unsigned FailStatusLsb = 9;

  // APB PHASES
  logic active_q;  // low in reset and in the first clock after it
  logic access;
  logic write_access;
  logic read_access;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign access       = psel_i && penable_i && active_q;
  assign write_access = access && pwrite_i;
  assign read_access  = access && !pwrite_i;

  // ADDRESS DECODE
  logic mapped;
  logic read_only;
  logic geometry;

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    unique case (paddr_i)
      RegId, RegConfig, RegStatus: read_only = 1'b1;
      RegCntCommands, RegCntBlocks, RegCntReadErrors, RegCntOutHeld, RegCntFetchWait:
      read_only = 1'b1;
      RegCtrl, RegBitDepth, RegPicWidth, RegPicHeight: ;
      RegIrqStatus, RegIrqEnable, RegFailId, RegCntClear: ;
      default: mapped = 1'b0;
    endcase
  end

  assign geometry = (paddr_i == RegBitDepth) || (paddr_i == RegPicWidth) ||
      (paddr_i == RegPicHeight);

  // WRITE CHECKS
  // The range of a register applies to the whole written word.
  function automatic logic size_legal(logic [ApbDataW-1:0] value, int unsigned largest);
    return (value[2:0] == 3'b000) && (value >= ApbDataW'(8)) && (value <= ApbDataW'(largest));
  endfunction

  logic range_ok;
  logic write_refused;
  logic write_ok;

  always_comb begin
    unique case (paddr_i)
      RegBitDepth:
      range_ok = (pwdata_i == ApbDataW'(8)) || ((Cfg.SampleW == 10) && (pwdata_i == ApbDataW'(10)));
      RegPicWidth: range_ok = size_legal(pwdata_i, Cfg.MaxWidth);
      RegPicHeight: range_ok = size_legal(pwdata_i, Cfg.MaxHeight);
      default: range_ok = 1'b1;
    endcase
  end

  assign write_refused = !mapped || read_only || (pstrb_i != 4'hF) || !range_ok ||
      (geometry && busy_i);
  assign write_ok = write_access && !write_refused;

  function automatic logic writes(logic [ApbAddrW-1:0] offset);
    return write_ok && (paddr_i == offset);
  endfunction

  // The access phase of any geometry write holds off commands, so a command can never be
  // accepted in the clock a new geometry is taken.
  assign hold_o = write_access && geometry;

  // CONFIGURATION
  logic            enable_q;
  logic            bd10_q;
  logic [PicW-1:0] width_q;
  logic [PicW-1:0] height_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      bd10_q   <= 1'b0;
      width_q  <= ResetWidth;
      height_q <= ResetHeight;
    end else begin
      if (writes(RegCtrl)) begin
        enable_q <= pwdata_i[0];
      end
      if (writes(RegBitDepth)) begin
        bd10_q <= pwdata_i[1];
      end
      if (writes(RegPicWidth)) begin
        width_q <= pwdata_i[PicW-1:0];
      end
      if (writes(RegPicHeight)) begin
        height_q <= pwdata_i[PicW-1:0];
      end
    end
  end

  assign enable_o     = enable_q;
  assign bd10_o       = bd10_q;
  assign pic_width_o  = width_q;
  assign pic_height_o = height_q;

  // INTERRUPTS
  logic [NumIrq-1:0] irq_status_q;
  logic [NumIrq-1:0] irq_enable_q;
  logic [NumIrq-1:0] irq_set;
  logic [NumIrq-1:0] irq_clear;
  logic              irq_q;

  assign irq_set[IrqCmdErr]  = events_i.pu_done && (events_i.pu_status == McIllegal);
  assign irq_set[IrqReadErr] = events_i.pu_done && (events_i.pu_status == McReadErr);
  assign irq_clear           = writes(RegIrqStatus) ? pwdata_i[NumIrq-1:0] : '0;

  // A bit set and cleared in the same clock stays set, so no error is lost
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (writes(RegIrqEnable)) begin
        irq_enable_q <= pwdata_i[NumIrq-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // FIRST FAILED COMMAND
  logic                       fail_valid_q;
  logic           [McIdW-1:0] fail_id_q;
  pdl_mc_status_e             fail_status_q;
  logic                       fail_capture;
  logic                       fail_clear;

  assign fail_capture = events_i.pu_done && (events_i.pu_status != McDone) && !fail_valid_q;
  assign fail_clear   = writes(RegFailId) && pwdata_i[FailValidBit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_valid_q  <= 1'b0;
      fail_id_q     <= '0;
      fail_status_q <= McDone;
    end else begin
      fail_valid_q <= fail_capture || (fail_valid_q && !fail_clear);
      if (fail_capture) begin
        fail_id_q     <= events_i.pu_id;
        fail_status_q <= events_i.pu_status;
      end
    end
  end

  // COUNTERS
  // Events are registered before they are counted, and a clear drops the registered ones too.
  pdl_mc_events_t                                 events_q;
  logic                                           counter_clear;
  logic           [NumCounters-1:0][ApbDataW-1:0] count_q;
  logic           [NumCounters-1:0][ApbDataW-1:0] count_add;

  assign counter_clear = writes(RegCntClear) && pwdata_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else if (counter_clear) begin
      events_q <= '0;
    end else begin
      events_q <= events_i;
    end
  end

  assign count_add[0] = ApbDataW'(events_q.cmd_accepted);
  assign count_add[1] = ApbDataW'(events_q.blocks_requested);
  assign count_add[2] = ApbDataW'(events_q.read_errors);
  assign count_add[3] = ApbDataW'(events_q.out_held);
  assign count_add[4] = ApbDataW'(events_q.fetch_wait[0]) + ApbDataW'(events_q.fetch_wait[1]);

  for (genvar counter = 0; counter < NumCounters; counter++) begin : g_counter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[counter] <= '0;
      end else if (counter_clear) begin
        count_q[counter] <= '0;
      end else begin
        count_q[counter] <= count_q[counter] + count_add[counter];
      end
    end
  end

  // READ MUX
  logic [ApbDataW-1:0] read_value;

  always_comb begin
    read_value = '0;
    unique case (paddr_i)
      RegId: read_value = IdValue;
      RegConfig: read_value = ConfigValue;
      RegCtrl: read_value = ApbDataW'(enable_q);
      RegStatus: read_value = ApbDataW'(!busy_i);
      RegBitDepth: read_value = bd10_q ? ApbDataW'(10) : ApbDataW'(8);
      RegPicWidth: read_value = ApbDataW'(width_q);
      RegPicHeight: read_value = ApbDataW'(height_q);
      RegIrqStatus: read_value = ApbDataW'(irq_status_q);
      RegIrqEnable: read_value = ApbDataW'(irq_enable_q);
      RegFailId:
      read_value = (ApbDataW'(fail_status_q) << FailStatusLsb) |
          (ApbDataW'(fail_valid_q) << FailValidBit) | ApbDataW'(fail_id_q);
      RegCntCommands: read_value = count_q[0];
      RegCntBlocks: read_value = count_q[1];
      RegCntReadErrors: read_value = count_q[2];
      RegCntOutHeld: read_value = count_q[3];
      RegCntFetchWait: read_value = count_q[4];
      default: read_value = '0;
    endcase
  end

  // No wait states, so PREADY is high at all times, reset included. An access before
  // active_q rises is ignored and answers zero without an error.
  assign pready_o  = 1'b1;
  assign prdata_o  = read_access ? read_value : '0;
  assign pslverr_o = access && (pwrite_i ? write_refused : !mapped);

  // PPROT is not decoded, and the illegal-command event is seen at the output instead
  logic unused_bits;
  assign unused_bits = ^{pprot_i, events_i.cmd_illegal, events_q.cmd_illegal, events_q.pu_done,
                         events_q.pu_id, events_q.pu_status};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_enable_needs_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i);
  a_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && !penable_i |=> psel_i && penable_i);
  a_stable_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i && $past(
      psel_i
  ) |-> $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ));
  a_stable_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i && $past(
      psel_i
  ) && pwrite_i |-> $stable(
      pwdata_i
  ));
  a_geometry_only_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_ok && geometry |-> !busy_i);
  a_refused_changes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_access && write_refused |=> $stable(
      enable_q
  ) && $stable(
      bd10_q
  ) && $stable(
      width_q
  ) && $stable(
      height_q
  ) && $stable(
      irq_enable_q
  ));
  if (Cfg.SampleW != 10) begin : g_eight_bit_checks
    a_no_ten_bit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !bd10_q);
  end
  a_fail_valid_holds_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fail_valid_q && $past(
      fail_valid_q
  ) |-> $stable(
      fail_id_q
  ) && $stable(
      fail_status_q
  ));
`endif

endmodule
