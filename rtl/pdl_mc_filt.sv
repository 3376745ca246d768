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
  localparam int unsigned HistRows = Taps - 1;
  localparam int unsigned HistCols = 8;  // segments of the widest window row
  localparam int unsigned Pairs = Taps / 2;
  localparam int unsigned TapW = 8;
  localparam int unsigned HProdW = McSampleW + 1 + TapW;
  localparam int unsigned HPairW = HProdW + 1;
  localparam int unsigned HSumW = HProdW + 3;
  localparam int unsigned VProdW = McInterW + TapW;
  localparam int unsigned VPairW = VProdW + 1;
  localparam int unsigned VSumW = VProdW + 3;
  localparam int unsigned VShift = 6;

  // TAP TABLES
  localparam int LumaTable[4][Taps] = '{
      '{0, 0, 0, 64, 0, 0, 0, 0},
      '{-1, 4, -10, 58, 17, -5, 1, 0},
      '{-1, 4, -11, 40, 40, -11, 4, -1},
      '{0, 1, -5, 17, 58, -10, 4, -1}
  };
  localparam int ChromaTable[8][ChromaTaps] = '{
      '{0, 64, 0, 0},
      '{-2, 58, 10, -2},
      '{-4, 54, 16, -2},
      '{-6, 46, 28, -4},
      '{-4, 36, 36, -4},
      '{-4, 28, 46, -6},
      '{-2, 16, 54, -4},
      '{-2, 10, 58, -2}
  };

  typedef logic signed [TapW-1:0] tap_t;
  typedef tap_t [Taps-1:0] taps_t;
  typedef logic [McLanes-1:0][McInterW-1:0] inter_row_t;

  // Chroma taps sit on the first four samples horizontally and on the last
  // four rows vertically, where the newest rows of the history are.
  function automatic taps_t select_taps(logic chroma, logic [McFracW-1:0] frac, logic vertical);
    taps_t taps;
    taps = '0;
    if (!chroma) begin
      for (int k = 0; k < Taps; k++) begin
        taps[k] = TapW'(LumaTable[frac[1:0]][k]);
      end
    end else if (vertical) begin
      for (int k = 0; k < ChromaTaps; k++) begin
        taps[k+Taps-ChromaTaps] = TapW'(ChromaTable[frac][k]);
      end
    end else begin
      for (int k = 0; k < ChromaTaps; k++) begin
        taps[k] = TapW'(ChromaTable[frac][k]);
      end
    end
    return taps;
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
  // A stall holds every stage, and the input skid register keeps the
  // segment port's ready off the output's ready.
  logic run_q;
  logic advance;
  logic accept;
  logic skid_valid_q;
  pdl_mc_seg_t skid_q;
  logic src_valid;
  pdl_mc_seg_t src_seg;
  logic a_valid_q;
  logic b_valid_q;
  logic c_valid_q;
  logic d_valid_q;
  logic e_valid_q;
  logic f_valid_q;
  logic bd10;

  assign bd10 = HasBd10 && bd10_i;
  assign advance = !f_valid_q || pred_ready_i;
  assign seg_ready_o = run_q && !skid_valid_q;
  assign accept = seg_valid_i && seg_ready_o;
  assign src_valid = skid_valid_q || accept;
  assign src_seg = skid_valid_q ? skid_q : seg_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
      if (advance) begin
        skid_valid_q <= 1'b0;
      end else if (accept) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && !advance) begin
      skid_q <= seg_i;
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
      f_valid_q <= 1'b0;
    end else if (advance) begin
      a_valid_q <= src_valid;
      b_valid_q <= a_valid_q;
      c_valid_q <= b_valid_q;
      d_valid_q <= c_valid_q && c_out_row;
      e_valid_q <= d_valid_q;
      f_valid_q <= e_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && src_valid) begin
      a_meta_q <= '{
          info: src_seg.info,
          first: src_seg.first,
          last: src_seg.last,
          row: src_seg.row,
          seg: src_seg.seg,
          err: src_seg.err
      };
      for (int s = 0; s < McSegSamples; s++) begin
        a_samples_q[s] <= bd10 ? src_seg.samples[s] : McSampleW'(src_seg.samples[s][7:0]);
      end
    end
  end

  // STAGE B: HORIZONTAL PRODUCTS
  taps_t                                            taps_h;
  logic signed [McLanes-1:0][Pairs-1:0][HPairW-1:0] h_pairs;
  meta_t                                            b_meta_q;
  logic signed [McLanes-1:0][Pairs-1:0][HPairW-1:0] b_pairs_q;

  assign taps_h = select_taps(is_chroma(a_meta_q.info.plane), a_meta_q.info.frac_x, 1'b0);

  always_comb begin
    for (int i = 0; i < McLanes; i++) begin
      for (int m = 0; m < Pairs; m++) begin
        logic signed [HProdW-1:0] even;
        logic signed [HProdW-1:0] odd;
        even = HProdW'($signed({1'b0, a_samples_q[i+2*m]}) * $signed(taps_h[2*m]));
        odd = HProdW'($signed({1'b0, a_samples_q[i+2*m+1]}) * $signed(taps_h[2*m+1]));
        h_pairs[i][m] = HPairW'(even) + HPairW'(odd);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && a_valid_q) begin
      b_meta_q  <= a_meta_q;
      b_pairs_q <= h_pairs;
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
      sum = '0;
      for (int m = 0; m < Pairs; m++) begin
        sum += HSumW'($signed(b_pairs_q[i][m]));
      end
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
  // Window rows 0 to T-2 only fill the history. The chroma rows older than
  // its three may hold another job's rows, so they are cleared.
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
      for (int r = 0; r < HistRows; r++) begin
        d_rows_q[r] <= (c_chroma && r < Taps - ChromaTaps) ? '0 : hist_c.rows[r];
      end
      d_rows_q[Taps-1] <= c_t_q;
    end
  end

  // STAGE E: VERTICAL PRODUCTS
  taps_t                                              taps_v;
  logic signed  [ McLanes-1:0][Pairs-1:0][VPairW-1:0] v_pairs;
  pdl_mc_info_t                                       e_info_q;
  logic         [  McColW-1:0]                        e_col_q;
  logic                                               e_last_q;
  logic         [  McRowW-1:0]                        e_row_q;
  logic         [McCountW-1:0]                        e_count_q;
  logic                                               e_err_q;
  logic signed  [ McLanes-1:0][Pairs-1:0][VPairW-1:0] e_pairs_q;

  assign taps_v = select_taps(is_chroma(d_info_q.plane), d_info_q.frac_y, 1'b1);

  always_comb begin
    for (int i = 0; i < McLanes; i++) begin
      for (int m = 0; m < Pairs; m++) begin
        logic signed [VProdW-1:0] even;
        logic signed [VProdW-1:0] odd;
        even = VProdW'($signed(d_rows_q[2*m][i]) * $signed(taps_v[2*m]));
        odd = VProdW'($signed(d_rows_q[2*m+1][i]) * $signed(taps_v[2*m+1]));
        v_pairs[i][m] = VPairW'(even) + VPairW'(odd);
      end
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
      e_pairs_q <= v_pairs;
    end
  end

  // STAGE F: VERTICAL SUM
  logic signed [McLanes-1:0][McPredW-1:0] pred_row;

  always_comb begin
    for (int i = 0; i < McLanes; i++) begin
      logic signed [VSumW-1:0] sum;
      sum = '0;
      for (int m = 0; m < Pairs; m++) begin
        sum += VSumW'($signed(e_pairs_q[i][m]));
      end
      pred_row[i] = McPredW'(sum >>> VShift);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && e_valid_q) begin
      pred_o.info  <= e_info_q;
      pred_o.row   <= e_row_q;
      pred_o.col   <= e_col_q;
      pred_o.count <= e_count_q;
      pred_o.last  <= e_last_q;
      pred_o.err   <= e_err_q;
      pred_o.pred  <= pred_row;
    end
  end

  assign pred_valid_o = f_valid_q;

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
  a_skid_not_overwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !skid_valid_q);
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
