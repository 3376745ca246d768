// Block fetch of one motion-compensation pipe: window walk, read ports and the in-order block stream.
module pdl_mc_fetch
  import pdl_mc_pkg::*;
#(
    parameter pdl_mc_cfg_t Cfg = McCfgLarge,
    parameter type rd_req_t = pdl_pkg::pdl_rd_req_t,
    parameter type rd_rsp_t = pdl_pkg::pdl_rd_rsp_t,
    localparam int unsigned Ports = Cfg.NumPorts / 2,
    localparam int unsigned TakeW = $clog2(Ports + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Jobs from the command unit
    input  logic        job_valid_i,
    output logic        job_ready_o,
    input  pdl_mc_job_t job_i,

    // Read ports of the pipe
    output logic    [Ports-1:0] rd_req_valid_o,
    input  logic    [Ports-1:0] rd_req_ready_i,
    output rd_req_t [Ports-1:0] rd_req_o,
    input  logic    [Ports-1:0] rd_rsp_valid_i,
    output logic    [Ports-1:0] rd_rsp_ready_o,
    input  rd_rsp_t [Ports-1:0] rd_rsp_i,

    // Jobs and blocks towards the band
    output logic                    band_job_valid_o,
    input  logic                    band_job_ready_i,
    output pdl_mc_job_t             band_job_o,
    output logic        [TakeW-1:0] blk_avail_o,
    output pdl_mc_blk_t [Ports-1:0] blk_o,
    input  logic        [TakeW-1:0] blk_take_i,

    // Events of this clock
    output logic [TakeW-1:0] requested_o,
    output logic [TakeW-1:0] read_errors_o
);

  localparam int unsigned PortW = (Ports > 1) ? $clog2(Ports) : 1;
  localparam int unsigned InDepth = 2;
  localparam int unsigned BandJobDepth = 4;

  typedef logic [pdl_pkg::BlkXW-1:0] blk_x_t;
  typedef logic [pdl_pkg::BlkYW-1:0] blk_y_t;
  typedef logic [pdl_pkg::SlotW-1:0] slot_t;
  typedef logic [PortW-1:0] port_t;

  // Port that follows port by steps, for steps up to Ports
  function automatic logic [PortW-1:0] port_after(logic [PortW-1:0] port, logic [PortW:0] steps);
    logic [PortW:0] sum;
    sum = (PortW + 1)'(port) + steps;
    if (sum >= (PortW + 1)'(Ports)) begin
      sum = sum - (PortW + 1)'(Ports);
    end
    return PortW'(sum);
  endfunction

  // JOB INPUT
  /* verilator lint_off PINCONNECTEMPTY */
  logic        in_empty;
  logic        in_full;
  logic        in_pop;
  pdl_mc_job_t in_job;

  pdl_fifo #(
      .Depth (InDepth),
      .data_t(pdl_mc_job_t)
  ) u_in (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (job_valid_i && job_ready_o),
      .data_i (job_i),
      .full_o (in_full),
      .pop_i  (in_pop),
      .data_o (in_job),
      .empty_o(in_empty),
      .count_o()
  );

  assign job_ready_o = !in_full;

  // BAND JOB QUEUE
  logic band_full;
  logic band_empty;

  pdl_fifo #(
      .Depth (BandJobDepth),
      .data_t(pdl_mc_job_t)
  ) u_band_job (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (in_pop),
      .data_i (in_job),
      .full_o (band_full),
      .pop_i  (band_job_valid_o && band_job_ready_i),
      .data_o (band_job_o),
      .empty_o(band_empty),
      .count_o()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign band_job_valid_o = !band_empty;

  // WALKER STATE
  logic                            active_q;
  port_t                           next_port_q;
  blk_x_t                          x_q;
  blk_y_t                          y_q;
  blk_x_t                          bx0_q;
  blk_x_t                          bx1_q;
  blk_y_t                          by1_q;
  slot_t                           slot_q;
  pdl_pkg::pdl_plane_e             plane_q;

  // BLOCKS OF THIS CLOCK
  // Block i of the clock is the i-th block after the walker position and
  // goes to the i-th port after the next port. Blocks stop at the first
  // port that cannot take one and at the end of the job.
  logic                [Ports-1:0] can_push;
  blk_x_t              [  Ports:0] step_x;
  blk_y_t              [  Ports:0] step_y;
  logic                [Ports-1:0] job_end;
  logic                [Ports-1:0] go;
  port_t               [Ports-1:0] step_port;
  logic                [TakeW-1:0] issued;
  logic                            job_done;

  always_comb begin
    blk_x_t x;
    blk_y_t y;
    logic   run;
    x        = x_q;
    y        = y_q;
    run      = active_q;
    issued   = '0;
    job_done = 1'b0;
    for (int i = 0; i < Ports; i++) begin
      logic row_end;
      step_port[i] = port_after(next_port_q, (PortW + 1)'(i));
      step_x[i] = x;
      step_y[i] = y;
      row_end = (x == bx1_q);
      job_end[i] = row_end && (y == by1_q);
      run = run && can_push[step_port[i]];
      go[i] = run;
      if (run) begin
        issued   = TakeW'(i + 1);
        job_done = job_end[i];
      end
      run = run && !job_end[i];
      x   = row_end ? bx0_q : x + 1'b1;
      y   = row_end ? y + 1'b1 : y;
    end
    step_x[Ports] = x;
    step_y[Ports] = y;
  end

  // A job is loaded in the clock the previous one issues its last block
  assign in_pop = (!active_q || job_done) && !in_empty && !band_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      x_q         <= '0;
      y_q         <= '0;
      next_port_q <= '0;
    end else begin
      next_port_q <= port_after(next_port_q, (PortW + 1)'(issued));
      if (in_pop) begin
        active_q <= 1'b1;
        x_q      <= in_job.bx0;
        y_q      <= in_job.by0;
      end else begin
        if (job_done) begin
          active_q <= 1'b0;
        end
        x_q <= step_x[issued];
        y_q <= step_y[issued];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_pop) begin
      slot_q  <= in_job.slot;
      plane_q <= in_job.info.plane;
      bx0_q   <= in_job.bx0;
      bx1_q   <= in_job.bx1;
      by1_q   <= in_job.by1;
    end
  end

  // PORTS
  logic        [Ports-1:0] push;
  rd_req_t     [Ports-1:0] push_req;
  logic        [Ports-1:0] head_valid;
  pdl_mc_blk_t [Ports-1:0] head;
  logic        [Ports-1:0] pop;
  logic        [Ports-1:0] port_requested;
  logic        [Ports-1:0] port_error;

  always_comb begin
    push = '0;
    push_req = '0;
    for (int i = 0; i < Ports; i++) begin
      push[step_port[i]] = go[i];
      push_req[step_port[i]].slot = slot_q;
      push_req[step_port[i]].plane = plane_q;
      push_req[step_port[i]].x = step_x[i];
      push_req[step_port[i]].y = step_y[i];
    end
  end

  for (genvar p = 0; p < Ports; p++) begin : g_port
    pdl_mc_fetch_port #(
        .Cfg     (Cfg),
        .rd_req_t(rd_req_t),
        .rd_rsp_t(rd_rsp_t)
    ) u_port (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .can_push_o    (can_push[p]),
        .push_i        (push[p]),
        .push_req_i    (push_req[p]),
        .rd_req_valid_o(rd_req_valid_o[p]),
        .rd_req_ready_i(rd_req_ready_i[p]),
        .rd_req_o      (rd_req_o[p]),
        .rd_rsp_valid_i(rd_rsp_valid_i[p]),
        .rd_rsp_ready_o(rd_rsp_ready_o[p]),
        .rd_rsp_i      (rd_rsp_i[p]),
        .head_valid_o  (head_valid[p]),
        .head_o        (head[p]),
        .pop_i         (pop[p]),
        .requested_o   (port_requested[p]),
        .read_error_o  (port_error[p])
    );
  end

  // STREAM VIEW
  // The stream head sits on the port after the last one taken, and the
  // blocks after it follow on the next ports in turn.
  logic [PortW-1:0] head_port_q;

  always_comb begin
    logic run;
    run = 1'b1;
    blk_avail_o = '0;
    for (int i = 0; i < Ports; i++) begin
      blk_o[i] = head[port_after(head_port_q, (PortW+1)'(i))];
      run = run && head_valid[port_after(head_port_q, (PortW+1)'(i))];
      if (run) begin
        blk_avail_o = TakeW'(i + 1);
      end
    end
  end

  always_comb begin
    pop = '0;
    for (int i = 0; i < Ports; i++) begin
      pop[port_after(head_port_q, (PortW+1)'(i))] = (TakeW'(i) < blk_take_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_port_q <= '0;
    end else begin
      head_port_q <= port_after(head_port_q, (PortW + 1)'(blk_take_i));
    end
  end

  // EVENTS
  always_comb begin
    requested_o   = '0;
    read_errors_o = '0;
    for (int p = 0; p < Ports; p++) begin
      requested_o   = requested_o + TakeW'(port_requested[p]);
      read_errors_o = read_errors_o + TakeW'(port_error[p]);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) blk_take_i <= blk_avail_o);
  a_band_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      band_job_valid_o && !band_job_ready_i |=> band_job_valid_o && $stable(
      band_job_o
  ));
  a_job_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i |-> job_i.bx0 <= job_i.bx1 && job_i.by0 <= job_i.by1);
  a_job_in_plane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i |-> job_i.bx1 <= pdl_pkg::BlkXW'(job_i.last_x >> 2) &&
      job_i.by1 <= pdl_pkg::BlkYW'(job_i.last_y >> 2));
  a_walk_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q |-> x_q >= bx0_q && x_q <= bx1_q && y_q <= by1_q);
  a_issue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(issued) <= Ports);
`endif

endmodule
