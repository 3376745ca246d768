// Functional coverage of the test plan's cover points. Covergroups need
// --coverage-user, and Verilator reports them only in the coverage data file,
// so the counts are read back with verilator_coverage.
class pdl_coverage;
  typedef enum int {
    ErrWrSlot,
    ErrWrOrder,
    ErrCfgThreshold,
    ErrCfgGeometry,
    ErrPoolEmpty,
    ErrLateWake,
    ErrRdSlot,
    ErrRdOutside,
    ErrApbUnmapped,
    ErrApbAllocBusy,
    ErrApbReleaseNotAllocated,
    ErrApbSequenceBusy,
    ErrApbCtuCode
  } error_e;

  typedef enum int {
    SlotAllocate,
    SlotRelease,
    SlotFreed,
    SlotAllocRefusedAllocated,
    SlotAllocRefusedReleasing,
    SlotReleaseRefusedFree,
    SlotReleaseRefusedReleasing
  } slot_event_e;

  typedef enum int {
    MeetReadRelease,
    MeetBeatRelease,
    MeetBeatAlloc
  } meet_e;

  // SAMPLED VALUES
  int unsigned r;
  int unsigned size;
  int unsigned plane;
  bit          split;
  int unsigned ctu;
  bit          page_cross;
  bit          bank_cross;
  error_e      error_kind;
  slot_event_e slot_event;
  int unsigned port;
  bit          err;
  int unsigned reads_in_flight;
  bit          held_head;
  bit          ctx_mid_row;
  meet_e       meet;

  covergroup cg_block;
    cp_r: coverpoint r {bins r[] = {[0 : 10]};}
    cp_size: coverpoint size {
      bins flat = {8, 10};
      bins up_to_64 = {[11 : 64]};
      bins up_to_128 = {[65 : 128]};
      bins over_128 = {[129 : 170]};
    }
    cp_plane: coverpoint plane {bins y = {0}; bins cb = {1}; bins cr = {2};}
    cp_split: coverpoint split;
    cp_ctu: coverpoint ctu {bins ctu16 = {16}; bins ctu32 = {32}; bins ctu64 = {64};}
    x_size_split: cross cp_size, cp_split;
  endgroup

  covergroup cg_group;
    cp_page_cross: coverpoint page_cross;
    cp_bank_cross: coverpoint bank_cross;
  endgroup

  // Enum coverpoints get explicit bins because Verilator spreads automatic
  // bins over the whole int range
  covergroup cg_error;
    cp_kind: coverpoint error_kind {
      bins wr_slot = {ErrWrSlot};
      bins wr_order = {ErrWrOrder};
      bins cfg_threshold = {ErrCfgThreshold};
      bins cfg_geometry = {ErrCfgGeometry};
      bins pool_empty = {ErrPoolEmpty};
      bins late_wake = {ErrLateWake};
      bins rd_slot = {ErrRdSlot};
      bins rd_outside = {ErrRdOutside};
      bins apb_unmapped = {ErrApbUnmapped};
      bins apb_alloc_busy = {ErrApbAllocBusy};
      bins apb_release_not_allocated = {ErrApbReleaseNotAllocated};
      bins apb_sequence_busy = {ErrApbSequenceBusy};
      bins apb_ctu_code = {ErrApbCtuCode};
    }
  endgroup

  covergroup cg_slot;
    cp_event: coverpoint slot_event {
      bins allocate = {SlotAllocate};
      bins release_command = {SlotRelease};
      bins freed = {SlotFreed};
      bins alloc_refused_allocated = {SlotAllocRefusedAllocated};
      bins alloc_refused_releasing = {SlotAllocRefusedReleasing};
      bins release_refused_free = {SlotReleaseRefusedFree};
      bins release_refused_releasing = {SlotReleaseRefusedReleasing};
    }
  endgroup

  covergroup cg_response;
    cp_port: coverpoint port {bins port[] = {[0 : NumPorts - 1]};}
    cp_err: coverpoint err;
    x_port_err: cross cp_port, cp_err;
  endgroup

  covergroup cg_held;
    cp_port: coverpoint port {bins port[] = {[0 : NumPorts - 1]};}
  endgroup

  covergroup cg_release;
    cp_in_flight: coverpoint reads_in_flight {
      bins none = {0};
      bins some = {[1 : 31]};
      bins many = {[32 : $]};
    }
    cp_held: coverpoint held_head;
    cp_mid_row: coverpoint ctx_mid_row;
  endgroup

  covergroup cg_meet;
    cp_meet: coverpoint meet {
      bins read_release = {MeetReadRelease};
      bins beat_release = {MeetBeatRelease};
      bins beat_alloc = {MeetBeatAlloc};
    }
  endgroup

  function new();
    cg_block = new();
    cg_group = new();
    cg_error = new();
    cg_slot = new();
    cg_response = new();
    cg_held = new();
    cg_release = new();
    cg_meet = new();
  endfunction

  function void sample_error(error_e kind);
    error_kind = kind;
    cg_error.sample();
  endfunction

  function void sample_slot(slot_event_e kind);
    slot_event = kind;
    cg_slot.sample();
  endfunction

  function void sample_release(int unsigned in_flight, bit held, bit mid_row);
    reads_in_flight = in_flight;
    held_head = held;
    ctx_mid_row = mid_row;
    cg_release.sample();
  endfunction

  function void sample_meet(meet_e kind);
    meet = kind;
    cg_meet.sample();
  endfunction

  // Every block of a committed row, from the model's address words
  function void sample_row(pdl_ref_model model, int unsigned slot, int unsigned row);
    int unsigned groups, index, page_offset, offset, depth;
    logic [127:0] word, successor;
    depth = model.bit_depth;
    groups = model.width_ctus * model.groups_per_ctu;
    for (int unsigned g = 0; g < groups; g++) begin
      index = row * model.words_per_row + g;
      word = model.get_word(slot, 0, index);
      successor = model.get_word(slot, 0, index + 1);
      page_offset = int'(word[31:0] % PageBits);
      offset = 0;
      for (int j = 0; j < GroupBlocks; j++) begin
        r = int'(word[32+4*j+:4]);
        size = depth + 16 * r;
        plane = j < 16 ? 0 : j < 20 ? 1 : 2;
        split = page_offset + offset < PageBits && page_offset + offset + size > PageBits;
        ctu = model.ctu_size;
        cg_block.sample();
        offset += size;
      end
      page_cross = page_offset + offset > PageBits;
      bank_cross = page_cross &&
          (word[31:0] >> model.bank_offset_bits) != (successor[31:0] >> model.bank_offset_bits);
      cg_group.sample();
    end
  endfunction

  // PORT MONITOR

  // Rows as the model commits them, read responses, and heads held at the
  // watermark, for whatever test runs
  task run(pdl_env env);
    pdl_ref_model model = null;
    int unsigned  seen = 0;
    fork
      forever begin
        @(negedge env.sys.clk_i);
        #0.2;
        if (env.model != model) begin
          model = env.model;
          seen = 0;
        end
        while (seen < model.commits.size()) begin
          sample_row(model, model.commits[seen].slot, model.commits[seen].row);
          seen++;
        end
        for (int p = 0; p < int'(NumPorts); p++) begin
          if (env.rd_vif.rsp_fire_q[p]) begin
            port = p;
            err = env.rd_vif.rsp_q[p].err;
            cg_response.sample();
          end
          if (env.rd_vif.req_valid[p] && !env.rd_vif.req_ready[p] && held_at_watermark(env, p)) begin
            port = p;
            cg_held.sample();
          end
        end
      end
    join_none
  endtask

  function bit held_at_watermark(pdl_env env, int unsigned port);
    pdl_rd_req_t request;
    if (env.rd.pending[port].size() == 0) return 0;
    request = env.rd.pending[port][0].request;
    if (!env.model.allocated[request.slot] ||
        !env.model.inside_picture(request.plane, request.x, request.y))
      return 0;
    return env.rd.row_of(request) >= env.model.watermark(request.slot);
  endfunction
endclass
