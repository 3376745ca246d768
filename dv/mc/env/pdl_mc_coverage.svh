class pdl_mc_coverage;
  localparam int unsigned HoldClocks = 100;  // a request waiting this long is a port hold

  typedef struct {
    bit          legal;
    pdl_mc_cmd_t cmd;
    bit [2:0]    error_at[3];  // by plane: first, middle, last block read
  } pending_t;

  virtual pdl_mc_tb_if   vif;
  virtual pdl_mc_port_if port_vif;
  pdl_mc_ref_model       model;
  pdl_mc_scoreboard      scoreboard;

  pending_t        pending[$];
  int              unfinished = 0;
  longint unsigned out_held_run = 0;
  longint unsigned port_held_run[8];

  // SAMPLED VALUES
  int unsigned width;
  int unsigned height;
  int unsigned list;
  int unsigned luma_x;
  int unsigned luma_y;
  int unsigned chroma_x;
  int unsigned chroma_y;
  int unsigned weighting;  // explicit, then bi
  int unsigned status;
  int unsigned plane;
  int unsigned position;
  longint unsigned held_length;
  int unsigned port;
  int unsigned order_fill;  // no command, some, OrderDepth commands unfinished

  // PUs of height 4 get a cross of their own to keep 4x4 out, because
  // ignore_bins in a cross is not supported by Verilator
  covergroup cg_shape;
    cp_width: coverpoint width {
      bins w4 = {4}; bins w8 = {8}; bins w12 = {12}; bins w16 = {16};
      bins w20 = {20}; bins w24 = {24}; bins w28 = {28}; bins w32 = {32};
      bins w36 = {36}; bins w40 = {40}; bins w44 = {44}; bins w48 = {48};
      bins w52 = {52}; bins w56 = {56}; bins w60 = {60}; bins w64 = {64};
    }
    cp_height: coverpoint height {
      bins h8 = {8}; bins h12 = {12}; bins h16 = {16};
      bins h20 = {20}; bins h24 = {24}; bins h28 = {28}; bins h32 = {32};
      bins h36 = {36}; bins h40 = {40}; bins h44 = {44}; bins h48 = {48};
      bins h52 = {52}; bins h56 = {56}; bins h60 = {60}; bins h64 = {64};
    }
    cp_wide_width: coverpoint width {
      bins w8 = {8}; bins w12 = {12}; bins w16 = {16};
      bins w20 = {20}; bins w24 = {24}; bins w28 = {28}; bins w32 = {32};
      bins w36 = {36}; bins w40 = {40}; bins w44 = {44}; bins w48 = {48};
      bins w52 = {52}; bins w56 = {56}; bins w60 = {60}; bins w64 = {64};
    }
    cp_flat_height: coverpoint height {bins h4 = {4};}
    x_shape: cross cp_width, cp_height;
    x_flat_shape: cross cp_wide_width, cp_flat_height;
  endgroup

  covergroup cg_fraction;
    cp_list: coverpoint list {bins l0 = {0}; bins l1 = {1};}
    cp_luma_x: coverpoint luma_x {
      bins zero = {0}; bins quarter = {1}; bins half = {2}; bins three_quarter = {3};
    }
    cp_luma_y: coverpoint luma_y {
      bins zero = {0}; bins quarter = {1}; bins half = {2}; bins three_quarter = {3};
    }
    cp_chroma_x: coverpoint chroma_x {
      bins zero = {0}; bins eighth1 = {1}; bins eighth2 = {2}; bins eighth3 = {3};
      bins eighth4 = {4}; bins eighth5 = {5}; bins eighth6 = {6}; bins eighth7 = {7};
    }
    cp_chroma_y: coverpoint chroma_y {
      bins zero = {0}; bins eighth1 = {1}; bins eighth2 = {2}; bins eighth3 = {3};
      bins eighth4 = {4}; bins eighth5 = {5}; bins eighth6 = {6}; bins eighth7 = {7};
    }
    x_luma_x: cross cp_list, cp_luma_x;
    x_luma_y: cross cp_list, cp_luma_y;
    x_chroma_x: cross cp_list, cp_chroma_x;
    x_chroma_y: cross cp_list, cp_chroma_y;
  endgroup

  covergroup cg_weighting;
    cp_mode: coverpoint weighting {
      bins default_uni = {0}; bins default_bi = {1}; bins explicit_uni = {2}; bins explicit_bi = {3};
    }
  endgroup

  covergroup cg_status;
    cp_status: coverpoint status {
      bins done = {McDone}; bins read_error = {McReadErr}; bins illegal = {McIllegal};
    }
  endgroup

  covergroup cg_read_error;
    cp_plane: coverpoint plane {bins luma = {0}; bins cb = {1}; bins cr = {2};}
    cp_position: coverpoint position {bins first = {0}; bins middle = {1}; bins last = {2};}
    x_plane_position: cross cp_plane, cp_position;
  endgroup

  covergroup cg_out_held;
    cp_length: coverpoint held_length {
      bins short_hold = {[1 : 15]}; bins medium_hold = {[16 : 999]}; bins long_hold = {[1000 : $]};
    }
  endgroup

  covergroup cg_port_hold;
    cp_port: coverpoint port {bins port[] = {[0 : NumPorts - 1]};}
  endgroup

  covergroup cg_order;
    cp_fill: coverpoint order_fill {
      bins empty = {0}; bins partial = {1}; bins full = {2};
    }
  endgroup

  function new(virtual pdl_mc_tb_if vif, virtual pdl_mc_port_if port_vif, pdl_mc_ref_model model,
               pdl_mc_scoreboard scoreboard);
    this.vif = vif;
    this.port_vif = port_vif;
    this.model = model;
    this.scoreboard = scoreboard;
    foreach (port_held_run[p]) port_held_run[p] = 0;
    cg_shape = new();
    cg_fraction = new();
    cg_weighting = new();
    cg_status = new();
    cg_read_error = new();
    cg_out_held = new();
    cg_port_hold = new();
    cg_order = new();
  endfunction

  // ACCEPTED COMMAND
  // Error blocks are placed before the commands that read them, so the
  // model's set at acceptance is the set the engine meets.
  function void accepted(pdl_mc_cmd_t cmd);
    pending_t entry;
    entry.cmd = cmd;
    entry.legal = model.legal(cmd, scoreboard.pic_width, scoreboard.pic_height,
                              scoreboard.bit_depth);
    foreach (entry.error_at[p]) entry.error_at[p] = '0;
    if (entry.legal) begin
      for (int l = 0; l < 2; l++) begin
        if (!cmd.list[l].pred) continue;
        for (int p = 0; p < 3; p++) begin
          pdl_rd_req_t reads[$];
          model.window_reads(model.window_of(cmd, l, p, scoreboard.pic_width,
                                             scoreboard.pic_height), reads);
          foreach (reads[k]) begin
            if (!model.is_error_block(reads[k].slot, reads[k].plane, reads[k].x, reads[k].y))
              continue;
            if (k == 0) entry.error_at[p][0] = 1;
            else if (k == reads.size() - 1) entry.error_at[p][2] = 1;
            else entry.error_at[p][1] = 1;
          end
        end
      end
    end
    pending.push_back(entry);
  endfunction

  // FINISHED COMMAND
  function void finished(pdl_mc_status_e seen);
    pending_t entry;
    if (pending.size() == 0) return;
    entry = pending.pop_front();
    status = seen;
    cg_status.sample();
    if (!entry.legal || seen == McIllegal) return;

    width = entry.cmd.w;
    height = entry.cmd.h;
    cg_shape.sample();

    for (int l = 0; l < 2; l++) begin
      if (!entry.cmd.list[l].pred) continue;
      list = l;
      luma_x = entry.cmd.list[l].mv.x & 3;
      luma_y = entry.cmd.list[l].mv.y & 3;
      chroma_x = entry.cmd.list[l].mv.x & 7;
      chroma_y = entry.cmd.list[l].mv.y & 7;
      cg_fraction.sample();
    end

    weighting = 2 * int'(entry.cmd.explicit) +
        int'(entry.cmd.list[0].pred && entry.cmd.list[1].pred);
    cg_weighting.sample();

    if (seen != McReadErr) return;
    for (int p = 0; p < 3; p++) begin
      for (int k = 0; k < 3; k++) begin
        if (!entry.error_at[p][k]) continue;
        plane = p;
        position = k;
        cg_read_error.sample();
      end
    end
  endfunction

  // ONE CLOCK
  // Called on the falling edge before the command driver, while the interface
  // still holds the command the last rising edge took.
  function void step();
    int fill;
    if (!vif.rst_n || !vif.rst_n_q) begin
      pending.delete();
      unfinished = 0;
      out_held_run = 0;
      foreach (port_held_run[p]) port_held_run[p] = 0;
      return;
    end

    fill = unfinished;
    if (vif.cmd_fire_q && vif.cmd_valid) begin
      accepted(vif.cmd);
      fill++;
    end
    if (vif.out_fire_q && vif.out_q.last) begin
      finished(pdl_mc_status_e'(vif.out_q.status));
      fill--;
    end
    if (fill != unfinished) begin
      unfinished = fill;
      order_fill = fill == 0 ? 0 : fill < int'(Cfg.OrderDepth) ? 1 : 2;
      cg_order.sample();
    end

    if (vif.out_held_q) begin
      out_held_run++;
    end else if (out_held_run != 0) begin
      held_length = out_held_run;
      cg_out_held.sample();
      out_held_run = 0;
    end

    for (int p = 0; p < int'(NumPorts); p++) begin
      if (port_vif.req_valid_q[p] && !port_vif.req_ready_q[p]) port_held_run[p]++;
      else port_held_run[p] = 0;
      if (port_held_run[p] == HoldClocks) begin
        port = p;
        cg_port_hold.sample();
      end
    end
  endfunction
endclass
