// Motion-compensation fetch and interpolation engine, shared by every build.
module pdl_mc
  import pdl_pkg::ApbAddrW;
  import pdl_pkg::ApbDataW;
  import pdl_mc_pkg::*;
#(
    parameter pdl_mc_cfg_t Cfg = McCfgLarge,
    parameter type cmd_t = pdl_mc_cmd_t,
    parameter type beat_t = pdl_mc_beat10_t,
    parameter type rd_req_t = pdl_pkg::pdl_rd_req_t,
    parameter type rd_rsp_t = pdl_pkg::pdl_rd_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Commands
    input  logic cmd_valid_i,
    output logic cmd_ready_o,
    input  cmd_t cmd_i,

    // Read ports
    output logic    [Cfg.NumPorts-1:0] rd_req_valid_o,
    input  logic    [Cfg.NumPorts-1:0] rd_req_ready_i,
    output rd_req_t [Cfg.NumPorts-1:0] rd_req_o,
    input  logic    [Cfg.NumPorts-1:0] rd_rsp_valid_i,
    output logic    [Cfg.NumPorts-1:0] rd_rsp_ready_o,
    input  rd_rsp_t [Cfg.NumPorts-1:0] rd_rsp_i,

    // Predicted samples
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output beat_t out_o,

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
    output logic                irq_o
);

  localparam int unsigned Ports = Cfg.NumPorts / McPipes;
  localparam int unsigned AvailW = $clog2(Ports + 1);
  localparam int unsigned EventW = 4;  // width of the per-clock event counts

  // CONFIGURATION
  logic                        enable;
  logic                        bd10;
  logic          [       12:0] pic_width;
  logic          [       12:0] pic_height;
  logic                        hold;

  // COMMAND UNIT
  logic          [McPipes-1:0] job_valid;
  logic          [McPipes-1:0] job_ready;
  pdl_mc_job_t   [McPipes-1:0] job;
  logic                        order_valid;
  logic                        order_ready;
  pdl_mc_order_t               order;
  logic                        busy;
  logic                        cmd_accepted;
  logic                        cmd_illegal;

  pdl_mc_cmd #(
      .Cfg  (Cfg),
      .cmd_t(cmd_t)
  ) u_cmd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable),
      .bd10_i       (bd10),
      .pic_width_i  (pic_width),
      .pic_height_i (pic_height),
      .hold_i       (hold),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_ready_o  (cmd_ready_o),
      .cmd_i        (cmd_i),
      .job_valid_o  (job_valid),
      .job_ready_i  (job_ready),
      .job_o        (job),
      .order_valid_o(order_valid),
      .order_ready_i(order_ready),
      .order_o      (order),
      .busy_o       (busy),
      .accepted_o   (cmd_accepted),
      .illegal_o    (cmd_illegal)
  );

  // PIPES
  logic         [McPipes-1:0][AvailW-1:0] requested;
  logic         [McPipes-1:0][AvailW-1:0] read_errors;
  logic         [McPipes-1:0]             fetch_wait;
  logic         [McPipes-1:0]             pred_valid;
  logic         [McPipes-1:0]             pred_ready;
  pdl_mc_pred_t [McPipes-1:0]             pred;

  for (genvar pipe = 0; pipe < McPipes; pipe++) begin : g_pipe
    localparam int unsigned First = pipe * Ports;

    logic                     band_job_valid;
    logic                     band_job_ready;
    pdl_mc_job_t              band_job;
    logic        [AvailW-1:0] blk_avail;
    pdl_mc_blk_t [ Ports-1:0] blk;
    logic        [AvailW-1:0] blk_take;
    logic                     seg_valid;
    logic                     seg_ready;
    pdl_mc_seg_t              seg;

    // FETCH
    pdl_mc_fetch #(
        .Cfg     (Cfg),
        .rd_req_t(rd_req_t),
        .rd_rsp_t(rd_rsp_t)
    ) u_fetch (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .job_valid_i     (job_valid[pipe]),
        .job_ready_o     (job_ready[pipe]),
        .job_i           (job[pipe]),
        .rd_req_valid_o  (rd_req_valid_o[First+:Ports]),
        .rd_req_ready_i  (rd_req_ready_i[First+:Ports]),
        .rd_req_o        (rd_req_o[First+:Ports]),
        .rd_rsp_valid_i  (rd_rsp_valid_i[First+:Ports]),
        .rd_rsp_ready_o  (rd_rsp_ready_o[First+:Ports]),
        .rd_rsp_i        (rd_rsp_i[First+:Ports]),
        .band_job_valid_o(band_job_valid),
        .band_job_ready_i(band_job_ready),
        .band_job_o      (band_job),
        .blk_avail_o     (blk_avail),
        .blk_o           (blk),
        .blk_take_i      (blk_take),
        .requested_o     (requested[pipe]),
        .read_errors_o   (read_errors[pipe])
    );

    // BAND
    pdl_mc_band #(
        .Cfg(Cfg)
    ) u_band (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .job_valid_i(band_job_valid),
        .job_ready_o(band_job_ready),
        .job_i      (band_job),
        .blk_avail_i(blk_avail),
        .blk_i      (blk),
        .blk_take_o (blk_take),
        .seg_valid_o(seg_valid),
        .seg_ready_i(seg_ready),
        .seg_o      (seg),
        .wait_o     (fetch_wait[pipe])
    );

    // FILTER
    pdl_mc_filt #(
        .Cfg(Cfg)
    ) u_filt (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .bd10_i      (bd10),
        .seg_valid_i (seg_valid),
        .seg_ready_o (seg_ready),
        .seg_i       (seg),
        .pred_valid_o(pred_valid[pipe]),
        .pred_ready_i(pred_ready[pipe]),
        .pred_o      (pred[pipe])
    );
  end

  // WEIGHTING
  logic          [McPipes-1:0] obeat_valid;
  logic          [McPipes-1:0] obeat_ready;
  pdl_mc_obeat_t [McPipes-1:0] obeat;

  pdl_mc_wp #(
      .Cfg(Cfg)
  ) u_wp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .bd10_i       (bd10),
      .pred_valid_i (pred_valid),
      .pred_ready_o (pred_ready),
      .pred_i       (pred),
      .obeat_valid_o(obeat_valid),
      .obeat_ready_i(obeat_ready),
      .obeat_o      (obeat)
  );

  // OUTPUT
  logic                       done;
  logic           [McIdW-1:0] done_id;
  pdl_mc_status_e             done_status;
  logic                       out_held;

  pdl_mc_out #(
      .Cfg   (Cfg),
      .beat_t(beat_t)
  ) u_out (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .obeat_valid_i(obeat_valid),
      .obeat_ready_o(obeat_ready),
      .obeat_i      (obeat),
      .order_valid_i(order_valid),
      .order_ready_o(order_ready),
      .order_i      (order),
      .out_valid_o  (out_valid_o),
      .out_ready_i  (out_ready_i),
      .out_o        (out_o),
      .done_o       (done),
      .done_id_o    (done_id),
      .done_status_o(done_status),
      .held_o       (out_held)
  );

  // EVENTS
  pdl_mc_events_t events;

  always_comb begin
    events                  = '0;
    events.cmd_accepted     = cmd_accepted;
    events.cmd_illegal      = cmd_illegal;
    events.blocks_requested = EventW'(requested[0]) + EventW'(requested[1]);
    events.read_errors      = EventW'(read_errors[0]) + EventW'(read_errors[1]);
    events.out_held         = out_held;
    events.fetch_wait       = fetch_wait;
    events.pu_done          = done;
    events.pu_id            = done_id;
    events.pu_status        = done_status;
  end

  // REGISTERS
  pdl_mc_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .paddr_i     (paddr_i),
      .pwdata_i    (pwdata_i),
      .pstrb_i     (pstrb_i),
      .pprot_i     (pprot_i),
      .pready_o    (pready_o),
      .prdata_o    (prdata_o),
      .pslverr_o   (pslverr_o),
      .irq_o       (irq_o),
      .events_i    (events),
      .busy_i      (busy),
      .enable_o    (enable),
      .bd10_o      (bd10),
      .pic_width_o (pic_width),
      .pic_height_o(pic_height),
      .hold_o      (hold)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_i
  ));
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ));
  // Ports start to work at the second clock edge after reset
  logic started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  a_rsp_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_q |-> rd_rsp_ready_o == '1);
  a_quiet_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !started_q |-> !cmd_ready_o && (rd_req_valid_o == '0) && (rd_rsp_ready_o == '0) &&
      !out_valid_o && !pslverr_o && !irq_o);
  a_no_ready_while_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable |-> !cmd_ready_o);
  a_no_ready_while_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold |-> !cmd_ready_o);
  a_apb_no_wait :
  assert property (@(posedge clk_i) pready_o);
`endif

endmodule
