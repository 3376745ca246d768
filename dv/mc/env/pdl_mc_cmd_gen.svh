class pdl_mc_cmd_gen;
  int unsigned pic_width;
  int unsigned pic_height;
  int unsigned slots[$];  // slots that hold a reference picture
  int unsigned next_id = 0;

  // RANDOM SHAPE
  int unsigned bi_percent = 50;
  int unsigned explicit_percent = 30;
  int unsigned far_percent = 5;  // vectors over the full 16-bit range
  int unsigned mv_range = 256;  // quarter samples, otherwise

  function new(int unsigned pic_width, int unsigned pic_height);
    this.pic_width = pic_width;
    this.pic_height = pic_height;
    slots.push_back(0);
  endfunction

  static function bit legal_shape(int unsigned w, int unsigned h);
    return w % 4 == 0 && h % 4 == 0 && w >= 4 && w <= 64 && h >= 4 && h <= 64 && w * h >= 32;
  endfunction

  function int unsigned take_id();
    take_id = next_id;
    next_id = (next_id + 1) % 256;
  endfunction

  // A uni-predicted L0 command with default weights
  function pdl_mc_cmd_t base(int unsigned x, int unsigned y, int unsigned w, int unsigned h);
    pdl_mc_cmd_t cmd;
    cmd = '0;
    cmd.id = McIdW'(take_id());
    cmd.x = McPosW'(x);
    cmd.y = McPosW'(y);
    cmd.w = McSizeW'(w);
    cmd.h = McSizeW'(h);
    cmd.list[0].pred = 1;
    cmd.list[0].slot = SlotW'(slots[0]);
    cmd.list[1].slot = SlotW'(slots[slots.size()-1]);
    for (int l = 0; l < 2; l++)
      for (int c = 0; c < 3; c++) begin
        cmd.list[l].wt[c].weight = 9'sd64;
        cmd.list[l].wt[c].offset = '0;
      end
    return cmd;
  endfunction

  function void set_mv(ref pdl_mc_cmd_t cmd, input int list, int mv_x, int mv_y);
    cmd.list[list].pred = 1;
    cmd.list[list].mv.x = McMvW'(mv_x);
    cmd.list[list].mv.y = McMvW'(mv_y);
  endfunction

  function int unsigned pick_slot();
    return slots[$urandom_range(slots.size() - 1)];
  endfunction

  function int random_mv(int unsigned range);
    if ($urandom_range(99) < far_percent) return int'($urandom_range(65535)) - 32768;
    return int'($urandom_range(2 * range)) - int'(range);
  endfunction

  function void random_weights(ref pdl_mc_cmd_t cmd);
    cmd.explicit = 1;
    cmd.luma_denom = McDenomW'($urandom_range(7));
    cmd.chroma_denom = McDenomW'($urandom_range(7));
    for (int l = 0; l < 2; l++)
      for (int c = 0; c < 3; c++) begin
        case ($urandom_range(5))
          0: cmd.list[l].wt[c].weight = -9'sd128;
          1: cmd.list[l].wt[c].weight = 9'sd255;
          default: cmd.list[l].wt[c].weight = McWeightW'(int'($urandom_range(383)) - 128);
        endcase
        case ($urandom_range(4))
          0: cmd.list[l].wt[c].offset = -12'sd2048;
          1: cmd.list[l].wt[c].offset = 12'sd2047;
          default: cmd.list[l].wt[c].offset = McOffsetW'(int'($urandom_range(1023)) - 512);
        endcase
      end
  endfunction

  // A legal shape of the given kind
  function void random_shape(output int unsigned w, output int unsigned h, input bit bi);
    do begin
      w = 4 * $urandom_range(1, 16);
      h = 4 * $urandom_range(1, 16);
    end while (!legal_shape(w, h) || (bi && w * h < 64) || w > pic_width || h > pic_height);
  endfunction

  // A legal command anywhere in the picture
  function pdl_mc_cmd_t random_legal();
    pdl_mc_cmd_t cmd;
    int unsigned w, h;
    bit bi;
    bi = $urandom_range(99) < bi_percent;
    random_shape(w, h, bi);
    cmd = base(4 * $urandom_range((pic_width - w) / 4), 4 * $urandom_range((pic_height - h) / 4),
               w, h);
    if (bi) begin
      set_mv(cmd, 0, random_mv(mv_range), random_mv(mv_range));
      set_mv(cmd, 1, random_mv(mv_range), random_mv(mv_range));
    end else begin
      cmd.list[0].pred = 0;
      set_mv(cmd, $urandom_range(1), random_mv(mv_range), random_mv(mv_range));
    end
    cmd.list[0].slot = SlotW'(pick_slot());
    cmd.list[1].slot = SlotW'(pick_slot());
    if ($urandom_range(99) < explicit_percent) random_weights(cmd);
    return cmd;
  endfunction
endclass
