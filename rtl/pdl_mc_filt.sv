// Separable eight-lane interpolation filter of one pipe.
module pdl_mc_filt
  import pdl_mc_pkg::*;
#(
    parameter pdl_mc_cfg_t Cfg = McCfgLarge
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         bd10_i,
    input  logic         seg_valid_i,
    output logic         seg_ready_o,
    input  pdl_mc_seg_t  seg_i,
    output logic         pred_valid_o,
    input  logic         pred_ready_i,
    output pdl_mc_pred_t pred_o
);

  localparam bit HasBd10 = (Cfg.SampleW > 8);
  localparam int unsigned Taps = 8;  // luma taps; chroma uses the first or last four
  localparam int unsigned ChromaTaps = 4;
  localparam int unsigned ChromaSamples = McLanes + ChromaTaps - 1;
  localparam int unsigned HistRows = Taps - 1;
  localparam int unsigned HistCols = 8;  // segments of the widest window row
  localparam int unsigned Parts = 4;
  localparam int unsigned VShift = 6;
  localparam int unsigned HSumW = McInterW + 2;  // before the 10-bit shift
  localparam int unsigned VSumW = McPredW + VShift;

  typedef logic [McLanes-1:0][McInterW-1:0] inter_row_t;

  // CONSTANT PRODUCTS
  // Sums wrap at their width. Only the bits kept after the final shift are
  // used, and no bit depends on the bits above it, so the results are exact.
  typedef logic signed [VSumW-1:0] term_t;

  // A filter result is (parts[0] + parts[1]) - (parts[2] + parts[3])
  typedef term_t [Parts-1:0] parts_t;

  typedef struct packed {
    term_t times6;
    term_t times10;
    term_t times28;
    term_t times36;
    term_t times46;
    term_t times54;
    term_t times58;
  } multiples_t;

  // Fraction 1, and fraction 3 with the window reversed
  function automatic parts_t quarter_parts(term_t [Taps-2:0] x);
    parts_t parts;
    parts[0] = ((x[1] <<< 2) + (x[3] <<< 6)) + ((x[3] <<< 1) + (x[4] <<< 4));
    parts[1] = x[4] + x[6];
    parts[2] = (x[0] + (x[2] <<< 3)) + ((x[2] <<< 1) + (x[3] <<< 3));
    parts[3] = (x[5] <<< 2) + x[5];
    return parts;
  endfunction

  function automatic parts_t half_parts(term_t [Taps-1:0] x);
    term_t  outer;
    term_t  second;
    term_t  third;
    term_t  inner;
    parts_t parts;
    outer    = x[0] + x[7];
    second   = x[1] + x[6];
    third    = x[2] + x[5];
    inner    = x[3] + x[4];
    parts[0] = (second <<< 2) + (inner <<< 5);
    parts[1] = inner <<< 3;
    parts[2] = outer + (third <<< 3);
    parts[3] = (third <<< 1) + third;
    return parts;
  endfunction

  function automatic multiples_t multiples(term_t x);
    multiples_t m;
    m.times6  = (x <<< 2) + (x <<< 1);
    m.times10 = (x <<< 3) + (x <<< 1);
    m.times28 = (x <<< 5) - (x <<< 2);
    m.times36 = (x <<< 5) + (x <<< 2);
    m.times46 = m.times36 + m.times10;
    m.times54 = (x <<< 6) - m.times10;
    m.times58 = (x <<< 6) - m.times6;
    return m;
  endfunction

  // Outer chroma taps go to the subtracted parts
  function automatic parts_t chroma_parts(term_t [ChromaTaps-1:0] y, multiples_t [ChromaTaps-1:0] m,
                                          logic [McFracW-1:0] frac);
    parts_t parts;
    unique case (frac)
      3'd0: parts[0] = y[1] <<< 6;
      3'd1: parts[0] = m[1].times58;
      3'd2: parts[0] = m[1].times54;
      3'd3: parts[0] = m[1].times46;
      3'd4: parts[0] = m[1].times36;
      3'd5: parts[0] = m[1].times28;
      3'd6: parts[0] = y[1] <<< 4;
      default: parts[0] = m[1].times10;
    endcase
    unique case (frac)
      3'd0: parts[1] = '0;
      3'd1: parts[1] = m[2].times10;
      3'd2: parts[1] = y[2] <<< 4;
      3'd3: parts[1] = m[2].times28;
      3'd4: parts[1] = m[2].times36;
      3'd5: parts[1] = m[2].times46;
      3'd6: parts[1] = m[2].times54;
      default: parts[1] = m[2].times58;
    endcase
    unique case (frac)
      3'd0: parts[2] = '0;
      3'd1, 3'd6, 3'd7: parts[2] = y[0] <<< 1;
      3'd3: parts[2] = m[0].times6;
      default: parts[2] = y[0] <<< 2;
    endcase
    unique case (frac)
      3'd0: parts[3] = '0;
      3'd1, 3'd2, 3'd7: parts[3] = y[3] <<< 1;
      3'd5: parts[3] = m[3].times6;
      default: parts[3] = y[3] <<< 2;
    endcase
    return parts;
  endfunction

  // Vertical chroma taps for fractions 0 to 4. The taps sum to 64, so the
  // second sample is taken 64 times and every other tap multiplies its
  // sample's difference from the second.
  function automatic parts_t chroma_centred_parts(term_t [ChromaTaps-1:0] y,
                                                  logic [McFracW-1:0] frac);
    term_t  lead;
    term_t  near;
    term_t  trail;
    parts_t parts;
    lead     = y[0] - y[1];
    near     = y[2] - y[1];
    trail    = y[3] - y[1];
    parts[0] = y[1] <<< 6;
    unique case (frac)
      3'd0: parts[1] = '0;
      3'd1: parts[1] = (near <<< 3) + (near <<< 1);
      3'd2: parts[1] = near <<< 4;
      3'd3: parts[1] = (near <<< 5) - (near <<< 2);
      default: parts[1] = (near <<< 5) + (near <<< 2);
    endcase
    unique case (frac)
      3'd0: parts[2] = '0;
      3'd1: parts[2] = lead <<< 1;
      3'd3: parts[2] = (lead <<< 2) + (lead <<< 1);
      default: parts[2] = lead <<< 2;
    endcase
    unique case (frac)
      3'd0: parts[3] = '0;
      3'd1, 3'd2: parts[3] = trail <<< 1;
      default: parts[3] = trail <<< 2;
    endcase
    return parts;
  endfunction

  // A zero luma fraction takes the identity tap on the fourth sample
  function automatic parts_t select_parts(logic chroma, logic [1:0] luma_frac, parts_t quarter,
                                          parts_t half, term_t centre, parts_t chroma_result);
    parts_t parts;
    parts = '0;
    if (chroma) begin
      parts = chroma_result;
    end else if (luma_frac == 2'd2) begin
      parts = half;
    end else if (luma_frac != 2'd0) begin
      parts = quarter;
    end else begin
      parts[0] = centre <<< 6;
    end
    return parts;
  endfunction

  function automatic logic is_chroma(pdl_pkg::pdl_plane_e plane);
    return plane != pdl_pkg::PlaneY;
  endfunction

  // SEGMENT FIELDS CARRIED ALONG
  typedef struct packed {
    pdl_mc_info_t         info;
    logic                 first;
    logic                 last;
    logic [McWinRowW-1:0] row;
    logic [McSegW-1:0]    seg;
    logic                 err;
  } meta_t;

  // HISTORY WORD
  // Row 0 is the oldest of the previous window rows of one segment column.
  typedef struct packed {
    logic [HistRows-1:0]       err;
    inter_row_t [HistRows-1:0] rows;
  } hist_t;

  // PIPELINE CONTROL
  // The output keeps a spare result, so every stage advances on a flop and
  // the weighting unit's ready loads only the output register. The spare is
  // filled when the output is held, and the stages stop until it drains.
  logic run_q;
  logic advance;
  logic accept;
  logic a_valid_q;
  logic b_valid_q;
  logic c_valid_q;
  logic d_valid_q;
  logic e_valid_q;
  logic out_valid_q;
  logic spare_valid_q;
  logic push;
  logic out_load;
  logic bd10;

  assign bd10 = HasBd10 && bd10_i;
  assign advance = !spare_valid_q;
  assign seg_ready_o = run_q && advance;
  assign accept = seg_valid_i && seg_ready_o;
  assign push = advance && e_valid_q;
  assign out_load = !out_valid_q || pred_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // STAGE A: INPUT
  logic                                    c_out_row;
  meta_t                                   a_meta_q;
  logic  [McSegSamples-1:0][McSampleW-1:0] a_samples_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
    end else if (advance) begin
      a_valid_q <= accept;
      b_valid_q <= a_valid_q;
      c_valid_q <= b_valid_q;
      d_valid_q <= c_valid_q && c_out_row;
      e_valid_q <= d_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      a_meta_q <= '{
          info: seg_i.info,
          first: seg_i.first,
          last: seg_i.last,
          row: seg_i.row,
          seg: seg_i.seg,
          err: seg_i.err
      };
      for (int s = 0; s < McSegSamples; s++) begin
        a_samples_q[s] <= bd10 ? seg_i.samples[s] : McSampleW'(seg_i.samples[s][7:0]);
      end
    end
  end

  // STAGE B: HORIZONTAL PRODUCTS
  // Each chroma sample is multiplied once, for the up to four lanes reading it
  logic                                                 a_chroma;
  logic                                                 a_mirror;
  multiples_t [ChromaSamples-1:0]                       h_multiples;
  logic       [      McLanes-1:0][Parts-1:0][HSumW-1:0] h_parts;
  meta_t                                                b_meta_q;
  logic       [      McLanes-1:0][Parts-1:0][HSumW-1:0] b_parts_q;

  assign a_chroma = is_chroma(a_meta_q.info.plane);
  assign a_mirror = a_meta_q.info.frac_x[1:0] == 2'd3;

  always_comb begin
    for (int s = 0; s < ChromaSamples; s++) begin
      h_multiples[s] = multiples(term_t'(a_samples_q[s]));
    end
  end

  always_comb begin
    for (int i = 0; i < McLanes; i++) begin
      term_t      [      Taps-1:0] window;
      term_t      [      Taps-2:0] quarter_window;
      term_t      [ChromaTaps-1:0] chroma_window;
      multiples_t [ChromaTaps-1:0] chroma_multiples;
      parts_t                      quarter;
      parts_t                      half;
      parts_t                      chroma;
      parts_t                      parts;
      for (int k = 0; k < Taps; k++) begin
        window[k] = term_t'(a_samples_q[i+k]);
      end
      for (int k = 0; k < Taps - 1; k++) begin
        quarter_window[k] = a_mirror ? window[Taps-1-k] : window[k];
      end
      for (int k = 0; k < ChromaTaps; k++) begin
        chroma_window[k]    = window[k];
        chroma_multiples[k] = h_multiples[i+k];
      end
      quarter = quarter_parts(quarter_window);
      half = half_parts(window);
      chroma = chroma_parts(chroma_window, chroma_multiples, a_meta_q.info.frac_x);
      parts = select_parts(a_chroma, a_meta_q.info.frac_x[1:0], quarter, half, window[3], chroma);
      for (int p = 0; p < Parts; p++) begin
        h_parts[i][p] = HSumW'(parts[p]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && a_valid_q) begin
      b_meta_q  <= a_meta_q;
      b_parts_q <= h_parts;
    end
  end

  // STAGE C: HORIZONTAL SUM AND HISTORY
  inter_row_t t_row;
  meta_t      c_meta_q;
  inter_row_t c_t_q;
  hist_t      hist_rdata;
  hist_t      hist_c;
  hist_t      hist_wdata;
  logic       hist_we;
  logic       hist_re;
  logic       bypass_q;
  hist_t      bypass_word_q;

  always_comb begin
    for (int i = 0; i < McLanes; i++) begin
      logic signed [HSumW-1:0] sum;
      sum = (b_parts_q[i][0] + b_parts_q[i][1]) - (b_parts_q[i][2] + b_parts_q[i][3]);
      t_row[i] = McInterW'(sum >>> (bd10 ? 2 : 0));
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && b_valid_q) begin
      c_meta_q <= b_meta_q;
      c_t_q    <= t_row;
    end
  end

  // Every segment of a window row reads its column's previous rows as it
  // enters this stage and writes them back, shifted by its own row, as it
  // leaves. With one segment per row the same word is read and written in
  // one clock, and the RAM then returns the old word, so the written word is
  // forwarded instead.
  assign hist_re = advance;
  assign hist_we = advance && c_valid_q;
  assign hist_c  = bypass_q ? bypass_word_q : hist_rdata;

  always_comb begin
    hist_wdata = '0;
    for (int r = 0; r < HistRows - 1; r++) begin
      hist_wdata.rows[r] = hist_c.rows[r+1];
      hist_wdata.err[r]  = hist_c.err[r+1];
    end
    hist_wdata.rows[HistRows-1] = c_t_q;
    hist_wdata.err[HistRows-1]  = c_meta_q.err;
  end

  always_ff @(posedge clk_i) begin
    if (hist_re) begin
      bypass_q      <= hist_we && (c_meta_q.seg == b_meta_q.seg);
      bypass_word_q <= hist_wdata;
    end
  end

  pdl_ram_1r1w #(
      .Words(HistCols),
      .Width($bits(hist_t))
  ) u_hist (
      .clk_i  (clk_i),
      .we_i   (hist_we),
      .waddr_i(c_meta_q.seg),
      .wdata_i(hist_wdata),
      .re_i   (hist_re),
      .raddr_i(b_meta_q.seg),
      .rdata_o(hist_rdata)
  );

  // STAGE D: VERTICAL WINDOW
  // Window rows 0 to T-2 only fill the history. A chroma job reads only the
  // newest three rows, and the older ones may hold another job's rows.
  logic                         c_chroma;
  logic         [McWinRowW-1:0] c_first_out;
  logic         [  McSizeW-1:0] c_remain;
  pdl_mc_info_t                 d_info_q;
  logic         [   McColW-1:0] d_col_q;
  logic                         d_last_q;
  logic         [   McRowW-1:0] d_row_q;
  logic         [ McCountW-1:0] d_count_q;
  logic                         d_err_q;
  inter_row_t   [     Taps-1:0] d_rows_q;

  assign c_chroma    = is_chroma(c_meta_q.info.plane);
  assign c_first_out = McWinRowW'(c_chroma ? ChromaTaps - 1 : Taps - 1);
  assign c_out_row   = c_meta_q.row >= c_first_out;
  assign c_remain    = c_meta_q.info.w - McSizeW'({c_meta_q.seg, 3'b000});

  always_ff @(posedge clk_i) begin
    if (advance && c_valid_q && c_out_row) begin
      d_info_q  <= c_meta_q.info;
      d_col_q   <= McColW'({c_meta_q.seg, 3'b000});
      d_last_q  <= c_meta_q.last;
      d_row_q   <= McRowW'(c_meta_q.row - c_first_out);
      d_count_q <= (c_remain >= McSizeW'(McLanes)) ? McCountW'(McLanes) : McCountW'(c_remain);
      if (c_chroma) begin
        d_err_q <= c_meta_q.err || (|hist_c.err[HistRows-1-:ChromaTaps-1]);
      end else begin
        d_err_q <= c_meta_q.err || (|hist_c.err);
      end
      d_rows_q[HistRows-1:0] <= hist_c.rows;
      d_rows_q[Taps-1]       <= c_t_q;
    end
  end

  // STAGE E: VERTICAL PRODUCTS
  logic                                              d_chroma;
  logic                                              d_mirror;
  logic                                              d_chroma_mirror;  // fractions 5 to 7
  logic         [ McFracW-1:0]                       d_chroma_frac;  // 8 - frac when mirrored
  logic         [ McLanes-1:0][Parts-1:0][VSumW-1:0] v_parts;
  pdl_mc_info_t                                      e_info_q;
  logic         [  McColW-1:0]                       e_col_q;
  logic                                              e_last_q;
  logic         [  McRowW-1:0]                       e_row_q;
  logic         [McCountW-1:0]                       e_count_q;
  logic                                              e_err_q;
  logic         [ McLanes-1:0][Parts-1:0][VSumW-1:0] e_parts_q;

  assign d_chroma = is_chroma(d_info_q.plane);
  assign d_mirror = d_info_q.frac_y[1:0] == 2'd3;
  assign d_chroma_mirror = d_info_q.frac_y > 3'd4;
  assign d_chroma_frac = d_chroma_mirror ? 3'd0 - d_info_q.frac_y : d_info_q.frac_y;

  always_comb begin
    for (int i = 0; i < McLanes; i++) begin
      term_t  [      Taps-1:0] column;
      term_t  [      Taps-2:0] quarter_column;
      term_t  [ChromaTaps-1:0] chroma_column;
      parts_t                  quarter;
      parts_t                  half;
      parts_t                  chroma;
      for (int k = 0; k < Taps; k++) begin
        column[k] = term_t'($signed(d_rows_q[k][i]));
      end
      for (int k = 0; k < Taps - 1; k++) begin
        quarter_column[k] = d_mirror ? column[Taps-1-k] : column[k];
      end
      for (int k = 0; k < ChromaTaps; k++) begin
        chroma_column[k] = d_chroma_mirror ? column[Taps-1-k] : column[Taps-ChromaTaps+k];
      end
      quarter = quarter_parts(quarter_column);
      half = half_parts(column);
      chroma = chroma_centred_parts(chroma_column, d_chroma_frac);
      v_parts[i] = select_parts(d_chroma, d_info_q.frac_y[1:0], quarter, half, column[3], chroma);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && d_valid_q) begin
      e_info_q  <= d_info_q;
      e_col_q   <= d_col_q;
      e_last_q  <= d_last_q;
      e_row_q   <= d_row_q;
      e_count_q <= d_count_q;
      e_err_q   <= d_err_q;
      e_parts_q <= v_parts;
    end
  end

  // STAGE F: VERTICAL SUM AND OUTPUT
  pdl_mc_pred_t result;
  pdl_mc_pred_t spare_q;

  always_comb begin
    result.info  = e_info_q;
    result.row   = e_row_q;
    result.col   = e_col_q;
    result.count = e_count_q;
    result.last  = e_last_q;
    result.err   = e_err_q;
    for (int i = 0; i < McLanes; i++) begin
      logic signed [VSumW-1:0] sum;
      sum = (e_parts_q[i][0] + e_parts_q[i][1]) - (e_parts_q[i][2] + e_parts_q[i][3]);
      result.pred[i] = McPredW'(sum >>> VShift);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q   <= spare_valid_q || push;
      spare_valid_q <= 1'b0;
    end else if (push) begin
      spare_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      spare_q <= result;
    end
    if (out_load && (spare_valid_q || push)) begin
      pred_o <= spare_valid_q ? spare_q : result;
    end
  end

  assign pred_valid_o = out_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic                        job_open_q;
  logic        [McWinRowW-1:0] next_row_q;
  logic        [   McSegW-1:0] next_seg_q;
  logic        [   McSegW-1:0] in_last_seg;
  logic        [McWinRowW-1:0] in_last_row;
  int unsigned                 in_flight_q;
  logic                        retire_out;
  logic                        retire_fill;
  logic        [          7:0] job_tag_q;
  logic        [          7:0] c_job_tag;
  logic        [          7:0] shadow_q    [HistCols][HistRows];
  logic                        shadow_ok;

  assign in_last_seg = McSegW'((seg_i.info.w + McSizeW'(McLanes - 1)) >> 3) - McSegW'(1);
  assign in_last_row = McWinRowW'(seg_i.info.h) + McWinRowW'(is_chroma(seg_i.info.plane) ? 2 : 6);
  assign retire_out  = pred_valid_o && pred_ready_i;
  assign retire_fill = advance && c_valid_q && !c_out_row;
  assign c_job_tag   = c_meta_q.first ? job_tag_q + 8'd1 : job_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q  <= 1'b0;
      next_row_q  <= '0;
      next_seg_q  <= '0;
      in_flight_q <= 0;
      job_tag_q   <= '0;
    end else begin
      in_flight_q <= in_flight_q + 32'(accept) - 32'(retire_out) - 32'(retire_fill);
      if (accept) begin
        job_open_q <= !seg_i.last;
        if (seg_i.seg == in_last_seg) begin
          next_row_q <= seg_i.row + McWinRowW'(1);
          next_seg_q <= '0;
        end else begin
          next_row_q <= seg_i.row;
          next_seg_q <= seg_i.seg + McSegW'(1);
        end
      end
      if (hist_we) begin
        job_tag_q <= c_job_tag;
      end
    end
  end

  // Job tags of the rows held in the history, kept beside the RAM
  always_ff @(posedge clk_i) begin
    if (hist_we) begin
      for (int r = 0; r < HistRows - 1; r++) begin
        shadow_q[c_meta_q.seg][r] <= shadow_q[c_meta_q.seg][r+1];
      end
      shadow_q[c_meta_q.seg][HistRows-1] <= c_job_tag;
    end
  end

  always_comb begin
    shadow_ok = 1'b1;
    for (int r = 0; r < HistRows; r++) begin
      if ((!c_chroma || r >= Taps - ChromaTaps) && shadow_q[c_meta_q.seg][r] != c_job_tag) begin
        shadow_ok = 1'b0;
      end
    end
  end

  a_seg_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seg_valid_i && !seg_ready_o |=> seg_valid_i && $stable(
      seg_i
  ));
  a_pred_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pred_valid_o && !pred_ready_i |=> pred_valid_o && $stable(
      pred_o
  ));
  a_closed_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !seg_ready_o);
  a_spare_behind_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_valid_q |-> pred_valid_o);
  a_spare_drains :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spare_valid_q && pred_ready_i |=> !spare_valid_q);
  a_spare_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spare_valid_q && !pred_ready_i |=> spare_valid_q && $stable(
      spare_q
  ));
  a_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight_q <= 7);
  a_job_starts_at_origin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && seg_i.first |-> !job_open_q && seg_i.row == '0 && seg_i.seg == '0);
  a_job_raster :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && job_open_q |-> !seg_i.first && seg_i.row == next_row_q && seg_i.seg == next_seg_q);
  a_job_ends_on_last_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> seg_i.last == (seg_i.row == in_last_row && seg_i.seg == in_last_seg));
  a_history_one_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) c_valid_q && c_out_row |-> shadow_ok);
`endif

endmodule
