package pdl_rc_tb_pkg;

  import pdl_pkg::*;

  typedef logic [BlockSamples-1:0][SampleW-1:0] samples_t;

  // PICTURE GEOMETRY
  class rc_picture;
    int unsigned ctu;
    int unsigned width;
    int unsigned height;
    bit          bd10;

    function new(int unsigned ctu, int unsigned width, int unsigned height, bit bd10);
      this.ctu = ctu;
      this.width = width;
      this.height = height;
      this.bd10 = bd10;
    endfunction

    function pdl_geom_t geom();
      pdl_geom_t g;
      int unsigned groups = (ctu / 16) * (ctu / 16);
      int unsigned across = (width + ctu - 1) / ctu;
      int unsigned rows = (height + ctu - 1) / ctu;
      g = '0;
      g.ctu_size = (ctu == 16) ? Ctu16 : (ctu == 32) ? Ctu32 : Ctu64;
      g.bd10 = bd10;
      g.width = PelW'(width);
      g.height = PelW'(height);
      g.width_ctus = 8'(across);
      g.height_ctus = RowW'(rows);
      g.groups_per_ctu = 5'(groups);
      g.row_words = 10'(across * groups + 1);
      g.table_words = TableWordW'(rows * (across * groups + 1));
      g.table_pages = 8'((rows * (across * groups + 1) + PageWords - 1) / PageWords);
      g.err = 1'b0;
      return g;
    endfunction

    function int unsigned rows();
      return (height + ctu - 1) / ctu;
    endfunction

    // Blocks across and down a plane
    function int unsigned blocks_x(int unsigned plane);
      return (plane == 0) ? width / 4 : width / 8;
    endfunction

    function int unsigned blocks_y(int unsigned plane);
      return (plane == 0) ? height / 4 : height / 8;
    endfunction

    function bit in_picture(pdl_rd_req_t req);
      if (req.plane > 2) return 1'b0;
      return req.x < blocks_x(req.plane) && req.y < blocks_y(req.plane);
    endfunction

    function int unsigned ctu_row(pdl_rd_req_t req);
      return (req.plane == 0) ? (req.y * 4) / ctu : (req.y * 8) / ctu;
    endfunction
  endclass

  // BLOCK CONTENTS
  // Contents are a hash of the slot, its allocation count and the position, so a slot that is
  // released and allocated again holds new samples everywhere.
  function automatic samples_t block_content(int unsigned slot, int unsigned generation,
                                             pdl_rd_req_t req, bit bd10);
    samples_t    samples;
    logic [31:0] h;
    h = 32'h2545_f491 ^ (slot << 27) ^ (generation << 11) ^ (32'(req.plane) << 24);
    h = h ^ (32'(req.x) * 32'h0001_0193) ^ (32'(req.y) * 32'h27d4_eb2f);
    for (int i = 0; i < BlockSamples; i++) begin
      h = h ^ (h >> 15);
      h = h * 32'h2c1b_3c6d;
      h = h ^ (h >> 12);
      h = h * 32'h297a_2d39;
      h = h ^ (h >> 15);
      samples[i] = bd10 ? h[25:16] : {2'b00, h[23:16]};
    end
    return samples;
  endfunction

  // Lookup bank of a block, as given in the read cache protocol notes (engineering notes)
  function automatic int unsigned lookup_bank(pdl_rd_req_t req, int unsigned lanes);
    int unsigned shift = $clog2(lanes) / 2;
    return (int'(req.x) + (int'(req.y) << shift)) % lanes;
  endfunction

  function automatic longint unsigned block_key(int unsigned generation, pdl_rd_req_t req);
    return (longint'(generation) << 32) | longint'($bits(pdl_rd_req_t)'(req));
  endfunction

  // EXPECTED RESPONSE
  typedef struct {
    pdl_rd_req_t     req;
    bit              err;
    samples_t        samples;
    bit              has_old;       // the slot held other contents before
    samples_t        old_samples;
    longint          accept_cycle;
    longint          first_valid;   // first clock with the response valid
    bit              head;          // nothing else outstanding at acceptance
    bit              hit_candidate;
    longint          fill_reference;
    longint unsigned key;
  } rc_expect_t;

  typedef struct {
    pdl_rd_req_t req;
    int unsigned port;
    longint      cycle;
  } rc_error_t;

  // REQUEST DRIVER ITEM
  typedef struct {
    pdl_rd_req_t req;
    longint      not_before;  // earliest clock at which the request is offered
  } rc_item_t;

  class rc_port_driver;
    rc_item_t items[$];
    int unsigned idle_percent;  // chance of leaving valid low in a clock
    bit offering;

    function new();
      idle_percent = 0;
      offering = 0;
    endfunction

    function void push(pdl_rd_req_t req, longint not_before = 0);
      rc_item_t item;
      item.req = req;
      item.not_before = not_before;
      items.push_back(item);
    endfunction

    // Valid for the next clock. Once raised it stays up until the transfer.
    function bit next_valid(longint next_cycle);
      if (offering) return 1'b1;
      if (items.size() == 0) return 1'b0;
      if (items[0].not_before > next_cycle) return 1'b0;
      if (idle_percent != 0 && ($urandom % 100) < idle_percent) return 1'b0;
      offering = 1'b1;
      return 1'b1;
    endfunction

    function void accepted();
      void'(items.pop_front());
      offering = 1'b0;
    endfunction

    function void flush();
      items.delete();
      offering = 1'b0;
    endfunction
  endclass

  // MISS RESPONDER
  typedef struct {
    int unsigned     lane;
    int unsigned     id;
    longint unsigned key;
    pdl_rd_req_t     req;
    samples_t        samples;
    longint          due;
    bit              held;
  } rc_fill_t;

  class rc_responder;
    int unsigned lanes;
    int unsigned ids;
    int unsigned delay_min;
    int unsigned delay_max;
    int unsigned ready_percent;
    bit          hold_lane[4];      // misses of these lanes wait for release
    bit          hold_key[longint unsigned];
    rc_fill_t    pending[$];
    longint      misses;
    longint      lane_misses[4];

    function new(int unsigned lanes, int unsigned ids);
      this.lanes = lanes;
      this.ids = ids;
      delay_min = 10;
      delay_max = 40;
      ready_percent = 100;
      misses = 0;
      foreach (hold_lane[i]) begin
        hold_lane[i] = 1'b0;
        lane_misses[i] = 0;
      end
    endfunction

    function bit id_busy(int unsigned lane, int unsigned id);
      foreach (pending[i]) if (pending[i].lane == lane && pending[i].id == id) return 1'b1;
      return 1'b0;
    endfunction

    function int unsigned lane_pending(int unsigned lane);
      int unsigned count = 0;
      foreach (pending[i]) if (pending[i].lane == lane) count++;
      return count;
    endfunction

    function bit slot_pending(int unsigned slot);
      foreach (pending[i]) if (pending[i].req.slot == slot) return 1'b1;
      return 1'b0;
    endfunction

    function void take(int unsigned lane, int unsigned id, pdl_rd_req_t req, longint unsigned key,
                       samples_t samples, longint cycle);
      rc_fill_t fill;
      fill.lane = lane;
      fill.id = id;
      fill.key = key;
      fill.req = req;
      fill.samples = samples;
      fill.due = cycle + delay_min + $urandom_range(delay_max - delay_min);
      fill.held = hold_lane[lane] || hold_key.exists(key);
      pending.push_back(fill);
      misses++;
      lane_misses[lane]++;
    endfunction

    // Release held fills: one of a lane, all of a key at a chosen clock, or every one
    function bit release_one(int unsigned lane, longint due);
      foreach (pending[i]) begin
        if (pending[i].lane == lane && pending[i].held) begin
          pending[i].held = 1'b0;
          pending[i].due = due;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void release_key(longint unsigned key, longint due);
      foreach (pending[i]) begin
        if (pending[i].key == key && pending[i].held) begin
          pending[i].held = 1'b0;
          pending[i].due = due;
        end
      end
    endfunction

    function void release_all(longint due);
      foreach (pending[i]) begin
        if (pending[i].held) begin
          pending[i].held = 1'b0;
          pending[i].due = due;
        end
      end
    endfunction

    function bit has_key(longint unsigned key);
      foreach (pending[i]) if (pending[i].key == key) return 1'b1;
      return 1'b0;
    endfunction

    // One due fill of the lane, taken at random among those due
    function bit pick(int unsigned lane, longint cycle, output rc_fill_t fill);
      int unsigned due[$];
      int unsigned choice;
      foreach (pending[i]) begin
        if (pending[i].lane == lane && !pending[i].held && pending[i].due <= cycle) due.push_back(i);
      end
      if (due.size() == 0) return 1'b0;
      choice = due[$urandom_range(due.size() - 1)];
      fill = pending[choice];
      pending.delete(choice);
      return 1'b1;
    endfunction

    function void flush();
      pending.delete();
      hold_key.delete();
      foreach (hold_lane[i]) hold_lane[i] = 1'b0;
    endfunction
  endclass

endpackage
