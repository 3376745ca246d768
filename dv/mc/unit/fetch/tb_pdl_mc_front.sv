// Unit testbench of one pipe's fetch and band against a plain window computation.
module tb_pdl_mc_front;
  import pdl_mc_pkg::*;

  parameter int unsigned Build = 0;  // 0 large, 1 small, 2 dual, 3 six ports

  localparam int unsigned Ports = (Build == 0) ? 4 : (Build == 1) ? 2 : (Build == 2) ? 1 : 3;
  localparam int unsigned TakeW = $clog2(Ports + 1);
  localparam int unsigned MaxInFlight = 32;
  localparam longint unsigned Watchdog = 400000;

  // TEST SETTINGS
  int unsigned seed;
  string       mode;  // random, tiny, ideal, heavy, narrow, errors, hold, slow, reset
  int unsigned num_jobs;
  bit          ideal;
  bit          inject_errors;
  bit          long_holds;
  bit          slow;  // answers 60 to 140 clocks late, so the in-flight limit binds
  bit          mid_reset;
  bit          heavy_mix;
  bit          tiny;  // PUs of 4 and 8 samples
  bit          narrow;  // 4x8 PUs in the heavy mix

  logic        clk = 1'b0;
  logic        rst_n;

  always #1 clk = ~clk;

  // DUT
  logic                             job_valid;
  logic                             job_ready;
  pdl_mc_job_t                      job;
  logic                 [Ports-1:0] rd_req_valid;
  logic                 [Ports-1:0] rd_req_ready;
  pdl_pkg::pdl_rd_req_t [Ports-1:0] rd_req;
  logic                 [Ports-1:0] rd_rsp_valid;
  logic                 [Ports-1:0] rd_rsp_ready;
  pdl_pkg::pdl_rd_rsp_t [Ports-1:0] rd_rsp;
  logic                             seg_valid;
  logic                             seg_ready;
  pdl_mc_seg_t                      seg;
  logic                             wait_flag;
  logic                 [TakeW-1:0] requested;
  logic                 [TakeW-1:0] read_errors;

  pdl_mc_pipe_front #(
      .Build(Build)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .job_valid_i   (job_valid),
      .job_ready_o   (job_ready),
      .job_i         (job),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_ready_i(rd_req_ready),
      .rd_req_o      (rd_req),
      .rd_rsp_valid_i(rd_rsp_valid),
      .rd_rsp_ready_o(rd_rsp_ready),
      .rd_rsp_i      (rd_rsp),
      .seg_valid_o   (seg_valid),
      .seg_ready_i   (seg_ready),
      .seg_o         (seg),
      .wait_o        (wait_flag),
      .requested_o   (requested),
      .read_errors_o (read_errors)
  );

  // REFERENCE PICTURE
  // Samples and error answers are functions of the position, so expected
  // values need no stored picture.
  function automatic int unsigned mix(int unsigned a);
    a = a ^ (a >> 16);
    a = a * 32'h7feb352d;
    a = a ^ (a >> 15);
    a = a * 32'h846ca68b;
    a = a ^ (a >> 16);
    return a;
  endfunction

  function automatic int unsigned sample_at(int slot, int plane, int x, int y);
    return mix(seed * 977 + slot * 7919 + plane * 104729 + x * 65537 + y * 131 + 17) & 32'h3ff;
  endfunction

  function automatic bit block_err(int slot, int plane, int bx, int by);
    if (!inject_errors) return 1'b0;
    return (mix(seed + slot * 31 + plane * 1009 + bx * 7 + by * 92821 + 5) % 19) == 0;
  endfunction

  // JOBS
  typedef struct {
    pdl_mc_job_t job;
    int          pw;
    int          ph;
    int          taps;
  } job_rec_t;

  job_rec_t sent_jobs[$];
  pdl_pkg::pdl_rd_req_t expect_req[Ports][$];
  int unsigned stream_index;
  int unsigned luma_samples;

  function automatic int clamp(int v, int lo, int hi);
    return (v < lo) ? lo : (v > hi) ? hi : v;
  endfunction

  function automatic job_rec_t make_job();
    job_rec_t rec;
    int       plane;
    int       w;
    int       h;
    int       ox;
    int       oy;
    int       pic_w;
    int       pic_h;
    pic_w = 8 * (1 + $urandom_range(0, 40));
    pic_h = 8 * (1 + $urandom_range(0, 30));
    plane = $urandom_range(0, 2);
    w = 4 * $urandom_range(1, 16);
    h = 4 * $urandom_range(1, 16);
    if (tiny) begin
      w = 4 * $urandom_range(1, 2);
      h = 4 * $urandom_range(1, 2);
    end
    if (heavy_mix) begin
      plane = int'(jobs_sent % 3);
      w = narrow ? 4 : 8;
      h = 8;
      pic_w = 1920;
      pic_h = 1088;
    end
    rec.taps = (plane == 0) ? 8 : 4;
    rec.pw   = (plane == 0) ? pic_w : pic_w / 2;
    rec.ph   = (plane == 0) ? pic_h : pic_h / 2;
    if (plane != 0) begin
      w = w / 2;
      h = h / 2;
    end
    case ($urandom_range(
        0, 9
    ))
      0: begin
        ox = -$urandom_range(0, 30000);
        oy = $urandom_range(0, 200) - 100;
      end
      1: begin
        ox = rec.pw + $urandom_range(0, 30000);
        oy = -$urandom_range(0, 30000);
      end
      2: begin
        ox = $urandom_range(0, 40) - 20;
        oy = rec.ph - $urandom_range(0, 20);
      end
      3: begin
        ox = rec.pw - $urandom_range(0, 20);
        oy = $urandom_range(0, 40) - 20;
      end
      default: begin
        ox = $urandom_range(0, rec.pw + 20) - 10;
        oy = $urandom_range(0, rec.ph + 20) - 10;
      end
    endcase
    if (heavy_mix) begin
      ox = $urandom_range(0, rec.pw - 2 * w - 16) + 1;
      oy = $urandom_range(0, rec.ph - 2 * h - 16) + 1;
    end
    rec.job = '0;
    rec.job.info.plane = pdl_pkg::pdl_plane_e'(plane);
    rec.job.info.frac_x = McFracW'($urandom);
    rec.job.info.frac_y = McFracW'($urandom);
    rec.job.info.w = McSizeW'(w);
    rec.job.info.h = McSizeW'(h);
    rec.job.info.weight = McWeightW'($urandom);
    rec.job.info.offset = McOffsetW'($urandom);
    rec.job.slot = 4'($urandom);
    rec.job.ox = McWinW'(ox);
    rec.job.oy = McWinW'(oy);
    rec.job.last_x = McLastW'(rec.pw - 1);
    rec.job.last_y = McLastW'(rec.ph - 1);
    rec.job.bx0 = 10'(clamp(ox, 0, rec.pw - 1) >> 2);
    rec.job.bx1 = 10'(clamp(ox + w + rec.taps - 2, 0, rec.pw - 1) >> 2);
    rec.job.by0 = 10'(clamp(oy, 0, rec.ph - 1) >> 2);
    rec.job.by1 = 10'(clamp(oy + h + rec.taps - 2, 0, rec.ph - 1) >> 2);
    return rec;
  endfunction

  // Blocks of a job in walk order, each to the next port of the stream
  task automatic expect_blocks(job_rec_t rec);
    for (int by = int'(rec.job.by0); by <= int'(rec.job.by1); by++) begin
      for (int bx = int'(rec.job.bx0); bx <= int'(rec.job.bx1); bx++) begin
        pdl_pkg::pdl_rd_req_t req;
        req.slot = rec.job.slot;
        req.plane = rec.job.info.plane;
        req.x = 10'(bx);
        req.y = 10'(by);
        expect_req[stream_index%Ports].push_back(req);
        stream_index++;
      end
    end
  endtask

  // JOB DRIVER
  int unsigned jobs_sent;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
    end else begin
      if (!job_valid || job_ready) begin
        if (jobs_sent < num_jobs && (ideal || heavy_mix || $urandom_range(
                0, 3
            ) != 0) && (sent_jobs.size() < 64)) begin
          job_rec_t rec;
          rec = make_job();
          job <= rec.job;
          job_valid <= 1'b1;
          sent_jobs.push_back(rec);
          jobs_sent++;
          expect_blocks(rec);
          if (rec.job.info.plane == pdl_pkg::PlaneY) begin
            luma_samples += rec.job.info.w * rec.job.info.h;
          end
        end else begin
          job_valid <= 1'b0;
        end
      end
    end
  end

  // PORT MODEL
  typedef struct {
    pdl_pkg::pdl_rd_req_t req;
    longint unsigned      due;
  } pending_t;

  pending_t        pending          [Ports] [$];
  longint unsigned cycle;
  int unsigned     hold_left        [Ports];
  int unsigned     errors;
  int unsigned     blocks_requested;
  int unsigned     error_answers;
  int unsigned     most_in_flight;

  function automatic pdl_pkg::pdl_rd_rsp_t answer(pdl_pkg::pdl_rd_req_t req);
    pdl_pkg::pdl_rd_rsp_t rsp;
    rsp = '0;
    if (block_err(req.slot, req.plane, req.x, req.y)) begin
      rsp.err = 1'b1;
    end else begin
      for (int k = 0; k < 16; k++) begin
        rsp.samples[k] = 10'(sample_at(req.slot, req.plane, 4 * req.x + k % 4, 4 * req.y + k / 4));
      end
    end
    return rsp;
  endfunction

  bit was_live;

  always @(posedge clk) begin
    was_live <= rst_n;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_req_ready <= '0;
      rd_rsp_valid <= '0;
      for (int p = 0; p < Ports; p++) begin
        pending[p].delete();
        hold_left[p] = 0;
      end
    end else begin
      // Answers are refused in the first clock after reset and taken from then on
      if (rd_rsp_ready != (was_live ? '1 : '0)) begin
        $error("answer ready %b %0s the first clock after reset", rd_rsp_ready,
               was_live ? "after" : "in");
        errors++;
      end
      for (int p = 0; p < Ports; p++) begin
        if (rd_rsp_valid[p] && !rd_rsp_ready[p]) begin
          $error("port %0d: answer refused", p);
          errors++;
        end
        if (rd_rsp_valid[p] && rd_rsp_ready[p]) begin
          void'(pending[p].pop_front());
        end
        if (rd_req_valid[p] && rd_req_ready[p]) begin
          pending_t entry;
          blocks_requested++;
          if (expect_req[p].size() == 0) begin
            $error("port %0d: request with none expected", p);
            errors++;
          end else begin
            pdl_pkg::pdl_rd_req_t want;
            want = expect_req[p].pop_front();
            if (rd_req[p] != want) begin
              $error(
                  "port %0d: request slot %0d plane %0d (%0d,%0d), expected slot %0d plane %0d (%0d,%0d)",
                  p, rd_req[p].slot, rd_req[p].plane, rd_req[p].x, rd_req[p].y, want.slot,
                  want.plane, want.x, want.y);
              errors++;
            end
          end
          entry.req = rd_req[p];
          entry.due = cycle + (ideal ? 8 : slow ? $urandom_range(60, 140) : $urandom_range(1, 24));
          pending[p].push_back(entry);
          if (pending[p].size() > most_in_flight) most_in_flight = pending[p].size();
          if (pending[p].size() > MaxInFlight) begin
            $error("port %0d: %0d requests in flight", p, pending[p].size());
            errors++;
          end
        end

        // Next clock's ready and answer
        if (ideal) begin
          rd_req_ready[p] <= 1'b1;
        end else if (hold_left[p] != 0) begin
          hold_left[p]--;
          rd_req_ready[p] <= 1'b0;
        end else begin
          if (long_holds && $urandom_range(0, 199) == 0) begin
            hold_left[p] = $urandom_range(50, 400);
          end
          rd_req_ready[p] <= ($urandom_range(0, 3) != 0);
        end
        if (pending[p].size() != 0 && pending[p][0].due <= cycle && (ideal || $urandom_range(
                0, 4
            ) != 0)) begin
          rd_rsp_valid[p] <= 1'b1;
          rd_rsp[p] <= answer(pending[p][0].req);
        end else begin
          rd_rsp_valid[p] <= 1'b0;
          rd_rsp[p] <= '0;
        end
      end
    end
  end

  // A request held by the port keeps its contents
  pdl_pkg::pdl_rd_req_t [Ports-1:0] held_req;
  logic [Ports-1:0] held_valid;

  always @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (rst_n && held_valid[p] && !rd_req_valid[p]) begin
        $error("port %0d: request withdrawn", p);
        errors++;
      end
      if (rst_n && held_valid[p] && rd_req_valid[p] && rd_req[p] != held_req[p]) begin
        $error("port %0d: request changed while held", p);
        errors++;
      end
      held_valid[p] <= rst_n && rd_req_valid[p] && !rd_req_ready[p];
      held_req[p]   <= rd_req[p];
    end
  end

  // SEGMENT CHECK
  int unsigned     segs_seen;
  int unsigned     jobs_done;
  int              exp_row;
  int              exp_seg;
  longint unsigned first_seg_cycle;
  longint unsigned last_seg_cycle;
  int unsigned     wait_clocks;

  task automatic check_segment(pdl_mc_seg_t got);
    job_rec_t rec;
    int       wlast;
    int       nseg;
    int       rows;
    int       used;
    int       count;
    bit       err;
    int       plane_row;
    rec = sent_jobs[0];
    wlast = int'(rec.job.info.w) + rec.taps - 2;
    nseg = (int'(rec.job.info.w) + 7) / 8;
    rows = int'(rec.job.info.h) + rec.taps - 1;
    used = (rec.taps == 8) ? 15 : 11;
    count = (int'(rec.job.info.w) - 8 * exp_seg < 8) ? int'(rec.job.info.w) - 8 * exp_seg : 8;
    plane_row = clamp(int'(rec.job.oy) + exp_row, 0, rec.ph - 1);
    if (got.info != rec.job.info || int'(got.row) != exp_row || int'(got.seg) != exp_seg ||
        got.first != (exp_row == 0 && exp_seg == 0) ||
        got.last != (exp_row == rows - 1 && exp_seg == nseg - 1)) begin
      $error("job %0d: segment row %0d seg %0d first %0b last %0b, expected row %0d seg %0d",
             jobs_done, got.row, got.seg, got.first, got.last, exp_row, exp_seg);
      errors++;
    end
    for (int i = 0; i < 15; i++) begin
      int unsigned want;
      want = 0;
      if (i < used) begin
        int column;
        column = clamp(int'(rec.job.ox) + ((8 * exp_seg + i > wlast) ? wlast : 8 * exp_seg + i), 0,
                       rec.pw - 1);
        if (!block_err(rec.job.slot, rec.job.info.plane, column / 4, plane_row / 4)) begin
          want = sample_at(rec.job.slot, rec.job.info.plane, column, plane_row);
        end
      end
      if (int'(got.samples[i]) != want) begin
        $error("job %0d row %0d seg %0d: sample %0d is %0d, expected %0d", jobs_done, exp_row,
               exp_seg, i, got.samples[i], want);
        errors++;
      end
    end

    // Error flag over the columns the outputs are computed from
    err = 1'b0;
    for (int c = 8 * exp_seg; c <= 8 * exp_seg + count + rec.taps - 2 && c <= wlast; c++) begin
      int column;
      column = clamp(int'(rec.job.ox) + c, 0, rec.pw - 1);
      err |= block_err(rec.job.slot, rec.job.info.plane, column / 4, plane_row / 4);
    end
    if (got.err != err) begin
      $error("job %0d row %0d seg %0d: err %0b, expected %0b", jobs_done, exp_row, exp_seg,
             got.err, err);
      errors++;
    end

    if (exp_seg == nseg - 1) begin
      exp_seg = 0;
      exp_row++;
    end else begin
      exp_seg++;
    end
    if (exp_row == rows) begin
      exp_row = 0;
      void'(sent_jobs.pop_front());
      jobs_done++;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      seg_ready <= 1'b0;
    end else begin
      if (seg_valid && seg_ready) begin
        if (sent_jobs.size() == 0) begin
          $error("segment with no job outstanding");
          errors++;
        end else begin
          check_segment(seg);
        end
        if (segs_seen == 0) first_seg_cycle = cycle;
        last_seg_cycle = cycle;
        segs_seen++;
      end
      if (wait_flag) wait_clocks++;
      seg_ready <= ideal || heavy_mix || ($urandom_range(0, 4) != 0);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // RUN
  initial begin
    // Reset falls before the first clock edge, so every flop is reset from a known edge
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("jobs=%d", num_jobs)) num_jobs = 400;
    void'($urandom(seed));
    ideal = (mode == "ideal" || mode == "heavy" || mode == "narrow");
    heavy_mix = (mode == "heavy" || mode == "narrow");
    narrow = (mode == "narrow");
    tiny = (mode == "tiny");
    inject_errors = (mode == "errors");
    long_holds = (mode == "hold");
    slow = (mode == "slow");
    mid_reset = (mode == "reset");
    cycle = 0;
    job_valid = 1'b0;
    job = '0;
    rd_req_ready = '0;
    rd_rsp_valid = '0;
    rd_rsp = '0;
    seg_ready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    if (mid_reset) begin
      // Reset in mid-traffic, then a fresh run from an empty stream
      repeat (300) @(posedge clk);
      rst_n <= 1'b0;
      @(posedge clk);
      sent_jobs.delete();
      for (int p = 0; p < Ports; p++) expect_req[p].delete();
      stream_index = 0;
      jobs_sent = 0;
      jobs_done = 0;
      exp_row = 0;
      exp_seg = 0;
      segs_seen = 0;
      luma_samples = 0;
      @(posedge clk);
      rst_n <= 1'b1;
    end

    while (jobs_done < num_jobs && cycle < Watchdog) @(posedge clk);
    repeat (20) @(posedge clk);

    if (cycle >= Watchdog) begin
      $error("watchdog: %0d of %0d jobs finished after %0d clocks", jobs_done, num_jobs, cycle);
      errors++;
    end
    for (int p = 0; p < Ports; p++) begin
      if (expect_req[p].size() != 0) begin
        $error("port %0d: %0d expected requests never made", p, expect_req[p].size());
        errors++;
      end
    end
    if (heavy_mix) begin
      real per_sample;
      per_sample = real'(last_seg_cycle - first_seg_cycle + 1) / real'(luma_samples);
      $display("%s mix: %0d segments in %0d clocks, %0.3f clocks per luma sample", mode, segs_seen,
               last_seg_cycle - first_seg_cycle + 1, per_sample);
      // A 4x8 PU is uni-predicted and the other pipe takes the CU's other PU
      if (per_sample > (narrow ? 2 * 0.669 : 0.669)) begin
        $error("clocks per luma sample %0.3f over the limit", per_sample);
        errors++;
      end
    end
    $display(
        "build %0d mode %s seed %0d: %0d jobs, %0d segments, %0d blocks, %0d wait clocks, %0d most in flight",
        Build, mode, seed, jobs_done, segs_seen, blocks_requested, wait_clocks, most_in_flight);
    if (slow && most_in_flight != MaxInFlight) begin
      $error("slow answers never reached %0d requests in flight on a port", MaxInFlight);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
