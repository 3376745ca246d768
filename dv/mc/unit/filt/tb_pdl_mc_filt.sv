// Unit testbench of the interpolation filters of both pipes and the weighting behind them.
module tb_pdl_mc_filt;
  import pdl_mc_pkg::*;

`ifdef TB_CFG_SMALL
  localparam pdl_mc_cfg_t Cfg = McCfgSmall;
`else
  localparam pdl_mc_cfg_t Cfg = McCfgLarge;
`endif
  localparam int Watchdog = 2_000_000;

  // TAP TABLES
  // Typed from the specification's tables, and checked below to sum to 64.
  int luma_taps[4][8] = '{
      '{0, 0, 0, 64, 0, 0, 0, 0},
      '{-1, 4, -10, 58, 17, -5, 1, 0},
      '{-1, 4, -11, 40, 40, -11, 4, -1},
      '{0, 1, -5, 17, 58, -10, 4, -1}
  };
  int chroma_taps[8][4] = '{
      '{0, 64, 0, 0},
      '{-2, 58, 10, -2},
      '{-4, 54, 16, -2},
      '{-6, 46, 28, -4},
      '{-4, 36, 36, -4},
      '{-4, 28, 46, -6},
      '{-2, 16, 54, -4},
      '{-2, 10, 58, -2}
  };

  // DUT
  logic clk = 1'b0;
  logic rst_n;
  logic bd10;

  logic          [McPipes-1:0] seg_valid;
  logic          [McPipes-1:0] seg_ready;
  pdl_mc_seg_t   [McPipes-1:0] seg;
  logic          [McPipes-1:0] pred_valid;
  logic          [McPipes-1:0] pred_ready;
  pdl_mc_pred_t  [McPipes-1:0] pred;
  logic          [McPipes-1:0] obeat_valid;
  logic          [McPipes-1:0] obeat_ready;
  pdl_mc_obeat_t [McPipes-1:0] obeat;

  always #1 clk = ~clk;

  for (genvar pipe = 0; pipe < McPipes; pipe++) begin : g_filt
    pdl_mc_filt #(
        .Cfg(Cfg)
    ) u_filt (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .bd10_i      (bd10),
        .seg_valid_i (seg_valid[pipe]),
        .seg_ready_o (seg_ready[pipe]),
        .seg_i       (seg[pipe]),
        .pred_valid_o(pred_valid[pipe]),
        .pred_ready_i(pred_ready[pipe]),
        .pred_o      (pred[pipe])
    );
  end

  pdl_mc_wp #(
      .Cfg(Cfg)
  ) u_wp (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .bd10_i       (bd10),
      .pred_valid_i (pred_valid),
      .pred_ready_o (pred_ready),
      .pred_i       (pred),
      .obeat_valid_o(obeat_valid),
      .obeat_ready_i(obeat_ready),
      .obeat_o      (obeat)
  );

  // EXPECTED RESULTS
  typedef struct {
    int row;
    int col;
    int count;
    bit last;
    bit err;
    int p[8];
  } exp_pred_t;

  typedef struct {
    int plane;
    int row;
    int col;
    int count;
    bit err;
    bit pu_last;
    int s[8];
  } exp_beat_t;

  // One job: one list and one plane of a PU
  typedef struct {
    pdl_mc_info_t info;
    int t;      // taps, 8 or 4
    int w;
    int h;
    int fx;
    int fy;
    int win[][];   // [row][column]
    bit seg_err[][];
    int p[][];     // predSamples [row][column]
    bit p_err[][]; // [row][segment]
  } job_t;

  pdl_mc_seg_t seg_q[McPipes][$];
  exp_pred_t pred_q[McPipes][$];
  exp_beat_t beat_q[McPipes][$];

  int bd;
  int max_sample;
  string test_name;
  int gap_pct;       // input clocks without valid, percent
  int hold_pct;      // output clocks without ready, percent
  int errors;
  int preds_checked;
  int beats_checked;
  int stalls[McPipes];
  int p_min;
  int p_max;
  int unsigned seed;

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic int tap(bit chroma, int frac, int k);
    return chroma ? chroma_taps[frac][k] : luma_taps[frac][k];
  endfunction

  function automatic int clip(longint v);
    if (v < 0) return 0;
    if (v > max_sample) return max_sample;
    return int'(v);
  endfunction

  // Window content of one job
  function automatic int pattern_sample(int pattern, int c, int r, int fx, int fy);
    bit col_pos;
    bit row_pos;
    // Columns and rows under the positive taps of the half-sample filter
    col_pos = ((c % 8) inside {1, 3, 4, 6});
    row_pos = ((r % 8) inside {1, 3, 4, 6});
    case (pattern)
      0: return rnd(0, max_sample);
      1: return (col_pos == row_pos) ? max_sample : 0;  // largest 2-D result
      2: return (col_pos != row_pos) ? max_sample : 0;  // smallest 2-D result
      3: return ((c + r) % 2 == 0) ? max_sample : 0;
      4: return max_sample;
      5: return 0;
      6: return (c >= (fx + 3)) ? max_sample : 0;
      default: return (r >= (fy + 3)) ? max_sample : 0;
    endcase
  endfunction

  function automatic void make_job(ref job_t job, input pdl_pkg::pdl_plane_e plane, input int w,
                                   input int h, input int fx, input int fy, input int pattern,
                                   input int err_pct);
    bit chroma;
    int rows;
    int cols;
    int segs;
    int t[][];
    chroma = (plane != pdl_pkg::PlaneY);
    job.t = chroma ? 4 : 8;
    job.w = w;
    job.h = h;
    job.fx = fx;
    job.fy = fy;
    rows = h + job.t - 1;
    cols = w + job.t - 1;
    segs = (w + 7) / 8;
    job.win = new[rows];
    job.seg_err = new[rows];
    t = new[rows];
    for (int r = 0; r < rows; r++) begin
      job.win[r] = new[cols];
      job.seg_err[r] = new[segs];
      t[r] = new[w];
      for (int c = 0; c < cols; c++) begin
        job.win[r][c] = pattern_sample(pattern, c, r, fx, fy);
      end
      for (int s = 0; s < segs; s++) begin
        job.seg_err[r][s] = ($urandom_range(99) < err_pct);
      end
    end

    // Horizontal then vertical stage, as the specification writes them
    for (int r = 0; r < rows; r++) begin
      for (int i = 0; i < w; i++) begin
        longint sum = 0;
        for (int k = 0; k < job.t; k++) begin
          sum += tap(chroma, fx, k) * job.win[r][i+k];
        end
        t[r][i] = int'(sum >>> (bd - 8));
        if (t[r][i] < -32768 || t[r][i] > 32767) begin
          $error("intermediate out of 16 bits: %0d", t[r][i]);
          errors++;
        end
      end
    end
    job.p = new[h];
    job.p_err = new[h];
    for (int j = 0; j < h; j++) begin
      job.p[j] = new[w];
      job.p_err[j] = new[segs];
      for (int i = 0; i < w; i++) begin
        longint sum = 0;
        for (int k = 0; k < job.t; k++) begin
          sum += tap(chroma, fy, k) * t[j+k][i];
        end
        job.p[j][i] = int'(sum >>> 6);
        if (job.p[j][i] < p_min) p_min = job.p[j][i];
        if (job.p[j][i] > p_max) p_max = job.p[j][i];
        if (job.p[j][i] < -65536 || job.p[j][i] > 65535) begin
          $error("predSample out of 17 bits: %0d", job.p[j][i]);
          errors++;
        end
      end
      for (int s = 0; s < segs; s++) begin
        job.p_err[j][s] = 1'b0;
        for (int k = 0; k < job.t; k++) begin
          job.p_err[j][s] |= job.seg_err[j+k][s];
        end
      end
    end

    job.info = '0;
    job.info.plane = plane;
    job.info.frac_x = McFracW'(fx);
    job.info.frac_y = McFracW'(fy);
    job.info.w = McSizeW'(w);
    job.info.h = McSizeW'(h);
  endfunction

  // Segments of a job, as the band sends them
  function automatic void queue_segments(int pipe, ref job_t job);
    int rows;
    int segs;
    int span;
    rows = job.h + job.t - 1;
    segs = (job.w + 7) / 8;
    span = (job.t == 8) ? 15 : 11;
    for (int r = 0; r < rows; r++) begin
      for (int s = 0; s < segs; s++) begin
        pdl_mc_seg_t item;
        item = '0;
        item.info = job.info;
        item.first = (r == 0 && s == 0);
        item.last = (r == rows - 1 && s == segs - 1);
        item.row = McWinRowW'(r);
        item.seg = McSegW'(s);
        item.err = job.seg_err[r][s];
        for (int i = 0; i < span; i++) begin
          int c;
          int v;
          c = 8 * s + i;
          if (c > job.w + job.t - 2) c = job.w + job.t - 2;
          v = job.win[r][c];
          // Bits above the bit depth are don't-care at 8 bits
          if (bd == 8) v |= (rnd(0, 3) << 8);
          item.samples[i] = McSampleW'(v);
        end
        seg_q[pipe].push_back(item);
      end
    end
  endfunction

  function automatic void queue_preds(int pipe, ref job_t job);
    int segs;
    segs = (job.w + 7) / 8;
    for (int j = 0; j < job.h; j++) begin
      for (int s = 0; s < segs; s++) begin
        exp_pred_t e;
        e.row = j;
        e.col = 8 * s;
        e.count = (job.w - 8 * s > 8) ? 8 : job.w - 8 * s;
        e.last = (j == job.h - 1 && s == segs - 1);
        e.err = job.p_err[j][s];
        for (int i = 0; i < 8; i++) begin
          e.p[i] = (i < e.count) ? job.p[j][8*s+i] : 0;
        end
        pred_q[pipe].push_back(e);
      end
    end
  endfunction

  // Weighted beats of one list (second job absent) or of both
  function automatic void queue_beats(int pipe, ref job_t job0, ref job_t job1, input bit bi);
    int segs;
    int log2wd;
    segs = (job0.w + 7) / 8;
    log2wd = int'(job0.info.log2wd);
    for (int j = 0; j < job0.h; j++) begin
      for (int s = 0; s < segs; s++) begin
        exp_beat_t e;
        e.plane = int'(job0.info.plane);
        e.row = j;
        e.col = 8 * s;
        e.count = (job0.w - 8 * s > 8) ? 8 : job0.w - 8 * s;
        e.err = job0.p_err[j][s] || (bi && job1.p_err[j][s]);
        e.pu_last = job0.info.pu_last && (j == job0.h - 1 && s == segs - 1);
        for (int i = 0; i < 8; i++) begin
          longint p0;
          longint p1;
          longint w0;
          longint w1;
          longint o0;
          longint o1;
          if (i >= e.count) begin
            e.s[i] = 0;
            continue;
          end
          p0 = job0.p[j][8*s+i];
          w0 = job0.info.weight;
          o0 = job0.info.offset;
          if (bi) begin
            p1 = job1.p[j][8*s+i];
            w1 = job1.info.weight;
            o1 = job1.info.offset;
          end
          if (!job0.info.explicit) begin
            if (bi) e.s[i] = clip((p0 + p1 + (64'sd1 <<< (14 - bd))) >>> (15 - bd));
            else e.s[i] = clip((p0 + (64'sd1 <<< (13 - bd))) >>> (14 - bd));
          end else begin
            if (bi) e.s[i] = clip((p0 * w0 + p1 * w1 + ((o0 + o1 + 1) <<< log2wd)) >>> (log2wd + 1));
            else e.s[i] = clip(((p0 * w0 + (64'sd1 <<< (log2wd - 1))) >>> log2wd) + o0);
          end
        end
        beat_q[pipe].push_back(e);
      end
    end
  endfunction

  function automatic int pick_weight();
    case ($urandom_range(5))
      0: return -128;
      1: return 255;
      2: return 0;
      3: return 1;
      default: return rnd(-128, 255);
    endcase
  endfunction

  function automatic int pick_offset();
    case ($urandom_range(4))
      0: return -2048;
      1: return 2047;
      2: return 0;
      default: return rnd(-2048, 2047);
    endcase
  endfunction

  // One PU's jobs for one plane: kind 0 uni on pipe 0, 1 uni on pipe 1, 2 bi
  function automatic void add_pu_plane(int kind, pdl_pkg::pdl_plane_e plane, int w, int h,
                                       bit explicit_wp, int denom, bit pu_last, int pattern,
                                       int fracs[4], int err_pct);
    job_t job0;
    job_t job1;
    int lists;
    lists = (kind == 2) ? 2 : 1;
    make_job(job0, plane, w, h, fracs[0], fracs[1], pattern, err_pct);
    if (lists == 2) make_job(job1, plane, w, h, fracs[2], fracs[3], pattern, err_pct);
    job0.info.bi = (lists == 2);
    job0.info.pu_last = pu_last;
    job0.info.explicit = explicit_wp;
    job0.info.log2wd = McLog2WdW'(denom + 14 - bd);
    job0.info.weight = McWeightW'(pick_weight());
    job0.info.offset = McOffsetW'(pick_offset());
    if (lists == 2) begin
      job1.info.bi = 1'b1;
      job1.info.pu_last = pu_last;
      job1.info.explicit = explicit_wp;
      job1.info.log2wd = job0.info.log2wd;
      job1.info.weight = McWeightW'(pick_weight());
      job1.info.offset = McOffsetW'(pick_offset());
      queue_segments(0, job0);
      queue_segments(1, job1);
      queue_preds(0, job0);
      queue_preds(1, job1);
      queue_beats(0, job0, job1, 1'b1);
    end else begin
      // Default weighting ignores the weight fields, so they keep random values
      queue_segments(kind, job0);
      queue_preds(kind, job0);
      queue_beats(kind, job0, job0, 1'b0);
    end
  endfunction

  // A fraction choice of -1 picks random fractions
  function automatic void add_pu(int kind, int pattern, int err_pct, int f);
    int w;
    int h;
    bit explicit_wp;
    int luma_denom;
    int chroma_denom;
    int fracs[4];
    int shapes[][2];
    shapes = '{'{8, 4}, '{4, 8}, '{8, 8}, '{12, 16}, '{16, 16}, '{24, 32}, '{32, 32},
        '{48, 64}, '{64, 16}, '{64, 64}, '{16, 4}, '{4, 16}, '{64, 48}};
    do begin
      int pick;
      pick = $urandom_range(shapes.size() + 3);
      if (pick < shapes.size()) begin
        w = shapes[pick][0];
        h = shapes[pick][1];
      end else begin
        w = 4 * rnd(1, 16);
        h = 4 * rnd(1, 16);
      end
    end while (w * h < 32 || (kind == 2 && w * h < 64));
    explicit_wp = $urandom_range(1);
    luma_denom = $urandom_range(7);
    chroma_denom = $urandom_range(7);
    if (f >= 0) fracs = '{f & 3, (f >> 2) & 3, (f >> 4) & 3, (f + 1) & 3};
    else foreach (fracs[l]) fracs[l] = rnd(0, 3);
    add_pu_plane(kind, pdl_pkg::PlaneY, w, h, explicit_wp, luma_denom, 1'b0, pattern, fracs,
                 err_pct);
    for (int plane = 1; plane < 3; plane++) begin
      if (f >= 0) fracs = '{f & 7, (f >> 3) & 7, (f * 5 + plane) & 7, (f * 3 + 1) & 7};
      else foreach (fracs[l]) fracs[l] = rnd(0, 7);
      add_pu_plane(kind, pdl_pkg::pdl_plane_e'(plane), w / 2, h / 2, explicit_wp, chroma_denom,
                   plane == 2, pattern, fracs, err_pct);
    end
  endfunction

  // DRIVERS
  for (genvar pipe = 0; pipe < McPipes; pipe++) begin : g_drive
    always @(posedge clk) begin
      if (!rst_n) begin
        seg_valid[pipe] <= 1'b0;
      end else begin
        if (seg_valid[pipe] && !seg_ready[pipe]) begin
          stalls[pipe]++;
        end else begin
          if (seg_valid[pipe]) void'(seg_q[pipe].pop_front());
          if (seg_q[pipe].size() != 0 && $urandom_range(99) >= gap_pct) begin
            seg_valid[pipe] <= 1'b1;
            seg[pipe] <= seg_q[pipe][0];
          end else begin
            seg_valid[pipe] <= 1'b0;
            seg[pipe] <= 'x;
          end
        end
      end
    end

    always @(posedge clk) begin
      obeat_ready[pipe] <= ($urandom_range(99) >= hold_pct);
    end

    // Filter results
    always @(posedge clk) begin
      if (rst_n && pred_valid[pipe] && pred_ready[pipe]) begin
        if (pred_q[pipe].size() == 0) begin
          $error("pipe %0d: unexpected pred", pipe);
          errors++;
        end else begin
          exp_pred_t e;
          bit bad;
          e = pred_q[pipe].pop_front();
          bad = (int'(pred[pipe].row) != e.row) || (int'(pred[pipe].col) != e.col)
              || (int'(pred[pipe].count) != e.count) || (pred[pipe].last != e.last)
              || (pred[pipe].err != e.err);
          for (int i = 0; i < e.count; i++) begin
            if (int'($signed(pred[pipe].pred[i])) != e.p[i]) bad = 1'b1;
          end
          if (bad) begin
            errors++;
            if (errors < 20) begin
              $display("pipe %0d pred mismatch: plane %0d fx %0d fy %0d w %0d h %0d", pipe,
                       pred[pipe].info.plane, pred[pipe].info.frac_x, pred[pipe].info.frac_y,
                       pred[pipe].info.w, pred[pipe].info.h);
              $display("  expected row %0d col %0d count %0d last %0d err %0d p %p", e.row,
                       e.col, e.count, e.last, e.err, e.p);
              $write("  seen     row %0d col %0d count %0d last %0d err %0d p", pred[pipe].row,
                     pred[pipe].col, pred[pipe].count, pred[pipe].last, pred[pipe].err);
              for (int i = 0; i < 8; i++) $write(" %0d", $signed(pred[pipe].pred[i]));
              $write("\n");
            end
          end
          preds_checked++;
        end
      end
    end

    // Weighted beats
    always @(posedge clk) begin
      if (rst_n && obeat_valid[pipe] && obeat_ready[pipe]) begin
        if (beat_q[pipe].size() == 0) begin
          $error("pipe %0d: unexpected beat", pipe);
          errors++;
        end else begin
          exp_beat_t e;
          bit bad;
          e = beat_q[pipe].pop_front();
          bad = (int'(obeat[pipe].plane) != e.plane) || (int'(obeat[pipe].row) != e.row)
              || (int'(obeat[pipe].col) != e.col) || (int'(obeat[pipe].count) != e.count)
              || (obeat[pipe].err != e.err) || (obeat[pipe].pu_last != e.pu_last);
          for (int i = 0; i < 8; i++) begin
            if (int'(obeat[pipe].samples[i]) != e.s[i]) bad = 1'b1;
          end
          if (bad) begin
            errors++;
            if (errors < 20) begin
              $display("pipe %0d beat mismatch: expected plane %0d row %0d col %0d count %0d err %0d pu_last %0d s %p",
                       pipe, e.plane, e.row, e.col, e.count, e.err, e.pu_last, e.s);
              $write("  seen plane %0d row %0d col %0d count %0d err %0d pu_last %0d s",
                     obeat[pipe].plane, obeat[pipe].row, obeat[pipe].col, obeat[pipe].count,
                     obeat[pipe].err, obeat[pipe].pu_last);
              for (int i = 0; i < 8; i++) $write(" %0d", obeat[pipe].samples[i]);
              $write("\n");
            end
          end
          beats_checked++;
        end
      end
    end
  end

  // TESTS
  function automatic bit idle();
    for (int p = 0; p < McPipes; p++) begin
      if (seg_q[p].size() != 0 || pred_q[p].size() != 0 || beat_q[p].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    int pus;
    int cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "rand";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("bd=%d", bd)) bd = 10;
    if (!$value$plusargs("pus=%d", pus)) pus = 200;
    if (Cfg.SampleW == 8 && bd != 8) begin
      $display("FAIL: bit depth %0d on an 8-bit build", bd);
      $finish;
    end
    void'($urandom(seed));
    max_sample = (1 << bd) - 1;
    bd10 = (bd == 10);
    errors = 0;
    gap_pct = 0;
    hold_pct = 0;
    stalls = '{0, 0};
    p_min = 0;
    p_max = 0;

    for (int f = 0; f < 4; f++) begin
      automatic int luma_sum = 0;
      for (int k = 0; k < 8; k++) luma_sum += luma_taps[f][k];
      if (luma_sum != 64) begin
        $error("luma taps %0d sum to %0d", f, luma_sum);
        errors++;
      end
    end
    for (int f = 0; f < 8; f++) begin
      automatic int chroma_sum = 0;
      for (int k = 0; k < 4; k++) chroma_sum += chroma_taps[f][k];
      if (chroma_sum != 64) begin
        $error("chroma taps %0d sum to %0d", f, chroma_sum);
        errors++;
      end
    end

    case (test_name)
      // Every fraction pair of both planes on every content pattern, mixed kinds
      "fracs": begin
        gap_pct  = 10;
        hold_pct = 10;
        for (int pattern = 0; pattern < 8; pattern++) begin
          for (int f = 0; f < 64; f++) add_pu((f + pattern) % 3, pattern, 2, f);
        end
      end
      // Random PUs, gaps and output holds
      "rand": begin
        gap_pct  = 20;
        hold_pct = 25;
        for (int n = 0; n < pus; n++) add_pu($urandom_range(2), $urandom_range(7), 3, -1);
      end
      // Full rate: every pair of bi PUs must pass with no stall at the inputs
      "rate_bi": begin
        for (int n = 0; n < pus; n++) add_pu(2, 0, 0, -1);
      end
      // Full rate: uni PUs of each pipe run side by side with no stall
      "rate_uni": begin
        for (int n = 0; n < pus; n++) add_pu(n % 2, 0, 0, -1);
      end
      // Reset in traffic, then a fresh run from whatever the history holds
      "reset": begin
        gap_pct  = 10;
        hold_pct = 20;
        for (int n = 0; n < 20; n++) add_pu($urandom_range(2), $urandom_range(7), 3, -1);
      end
      default: begin
        $display("FAIL: unknown test %s", test_name);
        $finish;
      end
    endcase

    // Start high, so the reset edge comes whatever the random start value was
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    if (test_name == "reset") begin
      repeat (rnd(500, 3000)) @(posedge clk);
      #0.5 rst_n = 1'b0;
      for (int p = 0; p < McPipes; p++) begin
        seg_q[p].delete();
        pred_q[p].delete();
        beat_q[p].delete();
      end
      for (int n = 0; n < pus; n++) add_pu($urandom_range(2), $urandom_range(7), 3, -1);
      repeat (2) @(posedge clk);
      #0.5 rst_n = 1'b1;
    end

    cycles = 0;
    while (!idle() && cycles < Watchdog) begin
      @(posedge clk);
      cycles++;
    end
    repeat (10) @(posedge clk);

    if (cycles >= Watchdog) begin
      $display("FAIL: watchdog after %0d clocks", cycles);
      errors++;
    end
    if (test_name.substr(0, 4) == "rate_") begin
      for (int p = 0; p < McPipes; p++) begin
        if (stalls[p] != 0) begin
          $display("FAIL: pipe %0d input stalled %0d clocks at full rate", p, stalls[p]);
          errors++;
        end
      end
    end
    if (preds_checked == 0 || beats_checked == 0) begin
      $display("FAIL: nothing checked");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS %s bd %0d seed %0d: %0d preds, %0d beats, %0d clocks, predSamples %0d to %0d",
               test_name, bd, seed, preds_checked, beats_checked, cycles, p_min, p_max);
    end else begin
      $display("FAIL %s bd %0d seed %0d: %0d errors", test_name, bd, seed, errors);
    end
    $finish;
  end

endmodule
