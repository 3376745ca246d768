// One lookup bank of the read cache: arbitration, tags, MSHRs, refill and delivery.
module pdl_rc_bank
  import pdl_pkg::*;
#(
    parameter pdl_cfg_t Cfg = CfgSmall,
    parameter type rd_req_t = pdl_rd_req_t,
    parameter type miss_t = pdl_miss_t,
    parameter type fill_t = pdl_fill_t,
    localparam int unsigned NumPorts = Cfg.NumPorts,
    localparam int unsigned NumMshrs = Cfg.MshrsPerBank,
    localparam int unsigned SetW = $clog2(Cfg.SetsPerBank),
    localparam int unsigned RobIdxW = $clog2(Cfg.RobDepth),
    localparam int unsigned PortIdxW = (NumPorts > 1) ? $clog2(NumPorts) : 1,
    localparam int unsigned DataW = BlockSamples * SampleW
) (
    input logic clk_i,
    input logic rst_ni,

    input pdl_slot_e [NumSlots-1:0] slot_state_i,

    // New requests and replays from the ports
    input  logic    [NumPorts-1:0]              new_valid_i,
    input  logic    [NumPorts-1:0]              new_head_i,
    input  rd_req_t [NumPorts-1:0]              new_key_i,
    input  logic    [NumPorts-1:0][   SetW-1:0] new_set_i,
    input  logic    [NumPorts-1:0]              new_en_i,
    input  logic    [NumPorts-1:0][RobIdxW-1:0] new_idx_i,
    output logic    [NumPorts-1:0]              new_grant_o,
    input  logic    [NumPorts-1:0]              rep_valid_i,
    input  logic    [NumPorts-1:0]              rep_head_i,
    input  rd_req_t [NumPorts-1:0]              rep_key_i,
    input  logic    [NumPorts-1:0][   SetW-1:0] rep_set_i,
    input  logic    [NumPorts-1:0]              rep_en_i,
    input  logic    [NumPorts-1:0][RobIdxW-1:0] rep_idx_i,
    output logic    [NumPorts-1:0]              rep_grant_o,

    // Lookup result for the reorder entry
    output logic                res_valid_o,
    output logic [PortIdxW-1:0] res_port_o,
    output logic [ RobIdxW-1:0] res_idx_o,
    output logic [         1:0] res_kind_o,
    output logic [ MshrIdW-1:0] res_mshr_o,

    // Delivery of a refill to the waiting entries
    input  logic [NumPorts-1:0][Cfg.RobDepth-1:0]              wait_i,
    input  logic [NumPorts-1:0][Cfg.RobDepth-1:0][MshrIdW-1:0] wait_mshr_i,
    output logic [NumPorts-1:0]                                dlv_valid_o,
    output logic [NumPorts-1:0][     RobIdxW-1:0]              dlv_idx_o,

    // Per-port write queues
    output logic [NumPorts-1:0]              wq_valid_o,
    output logic [NumPorts-1:0][RobIdxW-1:0] wq_idx_o,
    output logic [NumPorts-1:0][  DataW-1:0] wq_data_o,
    input  logic [NumPorts-1:0]              wq_pop_i,

    output logic                mshr_free_o,
    output logic [NumSlots-1:0] mshr_slot_busy_o,

    // Locator lane
    output logic  miss_valid_o,
    input  logic  miss_ready_i,
    output miss_t miss_o,
    input  logic  fill_valid_i,
    input  fill_t fill_i,

    // Invalidation walk
    input  logic             inval_start_i,
    input  logic [SlotW-1:0] inval_slot_i,
    output logic             inval_done_o,

    output logic lookup_hit_o,
    output logic lookup_miss_o
);

  localparam int unsigned Sets = Cfg.SetsPerBank;
  localparam int unsigned Ways = 4;
  localparam int unsigned WayW = 2;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned CreditW = $clog2(QueueDepth + 1);
  localparam int unsigned FillWait = 8;  // clocks before an install takes a lookup slot
  localparam int unsigned AgeW = $clog2(FillWait + 1);
  localparam int unsigned DataAddrW = $clog2(Sets * Ways);
  localparam int unsigned KeyW = $bits(rd_req_t);
  localparam int unsigned MshrCountW = $clog2(NumMshrs + 1);

  localparam logic [1:0] ResHit = 2'd0;
  localparam logic [1:0] ResWait = 2'd1;
  localparam logic [1:0] ResPark = 2'd2;
  localparam logic [1:0] ResRetry = 2'd3;

  typedef struct packed {
    logic [RobIdxW-1:0] idx;
    logic [DataW-1:0]   data;
  } queue_entry_t;

  // WAY, LINE AND MSHR STATE
  logic    [     Sets-1:0][   Ways-1:0] valid_q;
  logic    [     Sets-1:0][   Ways-1:0] pending_q;
  logic    [     Sets-1:0][        2:0] plru_q;

  logic    [ NumMshrs-1:0]              mshr_valid_q;
  logic    [ NumMshrs-1:0]              mshr_open_q;  // refill not yet arrived
  logic    [ NumMshrs-1:0]              mshr_merge_q;  // allocated with the cache enabled
  logic    [ NumMshrs-1:0]              mshr_has_way_q;
  logic    [ NumMshrs-1:0][   WayW-1:0] mshr_way_q;
  logic    [ NumMshrs-1:0][   SetW-1:0] mshr_set_q;
  rd_req_t [ NumMshrs-1:0]              mshr_key_q;

  // PIPELINE REGISTERS
  logic                                 l1_valid_q;
  logic                                 l1_walk_q;
  logic                                 l1_walk_end_q;
  logic    [ PortIdxW-1:0]              l1_port_q;
  logic    [  RobIdxW-1:0]              l1_idx_q;
  rd_req_t                              l1_key_q;
  logic    [     SetW-1:0]              l1_set_q;
  logic                                 l1_en_q;

  logic                                 l2_valid_q;
  logic                                 l2_walk_q;
  logic                                 l2_walk_end_q;
  logic    [ PortIdxW-1:0]              l2_port_q;
  logic    [  RobIdxW-1:0]              l2_idx_q;
  rd_req_t                              l2_key_q;
  logic    [     SetW-1:0]              l2_set_q;
  logic                                 l2_en_q;

  logic                                 l3_valid_q;
  logic                                 l3_hit_q;
  logic    [ PortIdxW-1:0]              l3_port_q;
  logic    [  RobIdxW-1:0]              l3_idx_q;
  logic    [          1:0]              l3_kind_q;
  logic    [  MshrIdW-1:0]              l3_mshr_q;
  logic    [DataAddrW-1:0]              l3_addr_q;

  logic                                 l4_valid_q;
  logic    [ PortIdxW-1:0]              l4_port_q;
  logic    [  RobIdxW-1:0]              l4_idx_q;

  // CREDITS, REFILL AGE, WALK
  logic    [ NumPorts-1:0][CreditW-1:0] credit_q;
  logic    [ NumPorts-1:0]              take;
  logic    [ NumPorts-1:0]              refund;
  logic    [     AgeW-1:0]              age_q;
  logic                                 steal1_q;
  logic                                 steal2_q;
  logic                                 walking_q;
  logic                                 walk_last_q;
  logic    [     SetW-1:0]              walk_set_q;
  logic    [    SlotW-1:0]              walk_slot_q;

  // ARBITRATION, PORT HEADS FIRST
  logic                                 grant_any;
  logic    [ PortIdxW-1:0]              grant_port;
  logic                                 grant_rep;
  logic                                 offered;
  logic    [ NumPorts-1:0]              credit_ok;
  logic                                 steal;
  logic                                 fill_empty;
  logic                                 walk_turn;
  logic                                 walk_issue;

  assign walk_turn  = walking_q && (!walk_last_q || !offered);
  assign walk_issue = walk_turn && !steal;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      credit_ok[p] = (credit_q[p] + CreditW'(take[p])) < CreditW'(QueueDepth);
    end
  end

  pdl_rc_arb #(
      .NumPorts(NumPorts)
  ) u_arb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .new_valid_i (new_valid_i),
      .new_head_i  (new_head_i),
      .rep_valid_i (rep_valid_i),
      .rep_head_i  (rep_head_i),
      .credit_ok_i (credit_ok),
      .block_i     (steal || walk_turn),
      .offered_o   (offered),
      .grant_o     (grant_any),
      .grant_port_o(grant_port),
      .grant_rep_o (grant_rep),
      .new_grant_o (new_grant_o),
      .rep_grant_o (rep_grant_o)
  );

  // L1: REGISTERED CROSSBAR AND TAG READ
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_valid_q    <= 1'b0;
      l1_walk_q     <= 1'b0;
      l1_walk_end_q <= 1'b0;
    end else begin
      l1_valid_q    <= grant_any || walk_issue;
      l1_walk_q     <= walk_issue;
      l1_walk_end_q <= walk_issue && (walk_set_q == SetW'(Sets - 1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_issue) begin
      l1_set_q <= walk_set_q;
    end else if (grant_any) begin
      l1_port_q <= grant_port;
      l1_idx_q  <= grant_rep ? rep_idx_i[grant_port] : new_idx_i[grant_port];
      l1_key_q  <= grant_rep ? rep_key_i[grant_port] : new_key_i[grant_port];
      l1_set_q  <= grant_rep ? rep_set_i[grant_port] : new_set_i[grant_port];
      l1_en_q   <= grant_rep ? rep_en_i[grant_port] : new_en_i[grant_port];
    end
  end

  logic    [Ways-1:0]           tag_we;
  logic    [SetW-1:0]           tag_waddr;
  rd_req_t                      tag_wdata;
  logic    [Ways-1:0][KeyW-1:0] tag_rdata;

  for (genvar w = 0; w < Ways; w++) begin : g_tag
    pdl_ram_1r1w #(
        .Words(Sets),
        .Width(KeyW)
    ) u_tag (
        .clk_i  (clk_i),
        .we_i   (tag_we[w]),
        .waddr_i(tag_waddr),
        .wdata_i(tag_wdata),
        .re_i   (l1_valid_q),
        .raddr_i(l1_set_q),
        .rdata_o(tag_rdata[w])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l2_valid_q    <= 1'b0;
      l2_walk_q     <= 1'b0;
      l2_walk_end_q <= 1'b0;
    end else begin
      l2_valid_q    <= l1_valid_q;
      l2_walk_q     <= l1_walk_q;
      l2_walk_end_q <= l1_walk_end_q;
    end
  end

  always_ff @(posedge clk_i) begin
    l2_port_q <= l1_port_q;
    l2_idx_q  <= l1_idx_q;
    l2_key_q  <= l1_key_q;
    l2_set_q  <= l1_set_q;
    l2_en_q   <= l1_en_q;
  end

  // L2: TAG COMPARE, MSHR MATCH, ALLOCATION
  // The tag written by the lookup one clock ahead is not seen here. Its valid
  // bit is already clear and its MSHR is still open, so the MSHR match covers it.
  logic [   Ways-1:0] way_valid;
  logic [   Ways-1:0] way_pending;
  logic [   Ways-1:0] way_match;
  logic [   Ways-1:0] way_inval;
  logic               hit;
  logic [   WayW-1:0] hit_way;
  logic               retry;
  logic               merge;
  logic [MshrIdW-1:0] merge_id;
  logic               free_found;
  logic [MshrIdW-1:0] free_id;
  logic               victim_found;
  logic [   WayW-1:0] victim;
  logic [   WayW-1:0] plru_way;
  logic               lookup;
  logic               do_alloc;

  assign lookup = l2_valid_q && !l2_walk_q;

  always_comb begin
    logic [2:0] tree;
    tree = plru_q[l2_set_q];
    plru_way = tree[0] ? (tree[2] ? 2'd3 : 2'd2) : (tree[1] ? 2'd1 : 2'd0);
    way_valid = valid_q[l2_set_q];
    way_pending = pending_q[l2_set_q];
    for (int w = 0; w < Ways; w++) begin
      rd_req_t tag;
      tag = tag_rdata[w];
      way_match[w] = (tag == l2_key_q);
      way_inval[w] = way_valid[w] && (tag.slot == walk_slot_q);
    end

    hit = 1'b0;
    hit_way = '0;
    retry = 1'b0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (l2_en_q && way_valid[w] && way_match[w]) begin
        hit = 1'b1;
        hit_way = WayW'(w);
      end
      if (l2_en_q && way_pending[w] && way_match[w]) begin
        retry = 1'b1;
      end
    end

    merge = 1'b0;
    merge_id = '0;
    free_found = 1'b0;
    free_id = '0;
    for (int m = NumMshrs - 1; m >= 0; m--) begin
      if (l2_en_q && mshr_valid_q[m] && mshr_open_q[m] && mshr_merge_q[m] &&
          mshr_key_q[m] == l2_key_q) begin
        merge = 1'b1;
        merge_id = MshrIdW'(m);
      end
      if (!mshr_valid_q[m]) begin
        free_found = 1'b1;
        free_id = MshrIdW'(m);
      end
    end

    // Victim: an empty way, then the pseudo-LRU way, then any way not waiting
    victim_found = 1'b0;
    victim = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!way_pending[w] && !way_valid[w]) begin
        victim_found = 1'b1;
        victim = WayW'(w);
      end
    end
    if (!victim_found && !way_pending[plru_way]) begin
      victim_found = 1'b1;
      victim = plru_way;
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!victim_found && !way_pending[w]) begin
        victim_found = 1'b1;
        victim = WayW'(w);
      end
    end
    if (!l2_en_q) begin
      victim_found = 1'b0;
    end
  end

  assign do_alloc  = lookup && !hit && !merge && !retry && free_found;

  assign tag_waddr = l2_set_q;
  assign tag_wdata = l2_key_q;
  always_comb begin
    tag_we = '0;
    if (do_alloc && victim_found) begin
      tag_we[victim] = 1'b1;
    end
  end

  always_comb begin
    refund = '0;
    if (lookup && !hit) begin
      refund[l2_port_q] = 1'b1;
    end
  end

  function automatic logic [2:0] plru_touch(logic [2:0] tree, logic [WayW-1:0] way);
    logic [2:0] next;
    next = tree;
    if (way < 2'd2) begin
      next[0] = 1'b1;
      next[1] = (way == 2'd0);
    end else begin
      next[0] = 1'b0;
      next[2] = (way == 2'd2);
    end
    return next;
  endfunction

  // L3: DATA READ, RESULT RECORD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l3_valid_q <= 1'b0;
      l3_hit_q   <= 1'b0;
    end else begin
      l3_valid_q <= lookup;
      l3_hit_q   <= lookup && hit;
    end
  end

  always_ff @(posedge clk_i) begin
    l3_port_q <= l2_port_q;
    l3_idx_q  <= l2_idx_q;
    l3_addr_q <= DataAddrW'({l2_set_q, hit_way});
    l3_mshr_q <= merge ? merge_id : free_id;
    if (hit) begin
      l3_kind_q <= ResHit;
    end else if (merge) begin
      l3_kind_q <= ResWait;
    end else if (retry) begin
      l3_kind_q <= ResRetry;
    end else if (free_found) begin
      l3_kind_q <= ResWait;
    end else begin
      l3_kind_q <= ResPark;
    end
  end

  assign res_valid_o = l3_valid_q;
  assign res_port_o  = l3_port_q;
  assign res_idx_o   = l3_idx_q;
  assign res_kind_o  = l3_kind_q;
  assign res_mshr_o  = l3_mshr_q;

  // REFILL QUEUE, DELIVERY LOAD AND INSTALL BUFFER
  // A refill goes to the delivery register as soon as it is free, and its
  // line waits in the install buffer for a clock without a data read. The
  // MSHR is therefore freed by the delivery alone, and its way stays pending
  // until the install.
  typedef struct packed {
    logic [SetW-1:0]  set;
    logic [WayW-1:0]  way;
    logic [SlotW-1:0] slot;
    logic [DataW-1:0] data;
  } install_t;

  localparam int unsigned InstDepth = 4;  // lines waiting for the data port

  fill_t                     fill_head;
  logic                      load;
  logic                      load_inst;
  logic                      inst_room;
  logic                      install;
  logic                      install_way;
  logic     [ DataAddrW-1:0] install_addr;
  install_t [ InstDepth-1:0] inst_q;
  logic     [ InstDepth-1:0] inst_valid_q;
  logic     [ InstDepth-1:0] inst_valid_d;
  install_t                  inst_new;
  // verilator lint_off UNUSEDSIGNAL
  install_t                  inst_head_d;  // its data is written from inst_q[0]
  // verilator lint_on UNUSEDSIGNAL
  logic                      dlv_valid_q;
  logic     [   MshrIdW-1:0] dlv_id_q;
  logic     [     DataW-1:0] dlv_data_q;
  logic                      dlv_done;
  logic                      fill_full;
  // verilator lint_off UNUSEDSIGNAL
  logic     [MshrCountW-1:0] fill_count;  // status only
  logic     [MshrCountW-1:0] miss_count;  // status only
  // verilator lint_on UNUSEDSIGNAL

  pdl_fifo #(
      .Depth (NumMshrs),
      .data_t(fill_t)
  ) u_fill (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fill_valid_i),
      .data_i (fill_i),
      .full_o (fill_full),
      .pop_i  (load),
      .data_o (fill_head),
      .empty_o(fill_empty),
      .count_o(fill_count)
  );

  // The delivery register is reloaded in the clock its scan finishes
  assign install = inst_valid_q[0] && !l3_hit_q;
  assign steal = inst_valid_q[0] && (age_q == AgeW'(FillWait)) && !steal1_q && !steal2_q;
  assign inst_room = !inst_valid_q[InstDepth-1] || install;
  assign load_inst = mshr_has_way_q[fill_head.id];
  assign load = !fill_empty && (!dlv_valid_q || dlv_done) && (!load_inst || inst_room);
  assign install_addr = DataAddrW'({inst_q[0].set, inst_q[0].way});

  always_comb begin
    inst_valid_d = inst_valid_q;
    if (install) begin
      inst_valid_d = inst_valid_d >> 1;
    end
    if (load && load_inst) begin
      inst_valid_d = (inst_valid_d << 1) | InstDepth'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_valid_q <= '0;
    end else begin
      inst_valid_q <= inst_valid_d;
    end
  end

  // Entries are kept in order from entry 0, so the new line goes behind the last one
  logic [$clog2(InstDepth+1)-1:0] inst_tail;

  always_comb begin
    inst_tail = '0;
    for (int i = 0; i < InstDepth; i++) begin
      inst_tail = inst_tail + ($clog2(InstDepth + 1))'(inst_valid_q[i]);
    end
    if (install) begin
      inst_tail = inst_tail - 1'b1;
    end
  end

  always_comb begin
    inst_new.set  = mshr_set_q[fill_head.id];
    inst_new.way  = mshr_way_q[fill_head.id];
    inst_new.slot = mshr_key_q[fill_head.id].slot;
    inst_new.data = fill_head.samples;
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < InstDepth; i++) begin
      if (load && load_inst && (int'(inst_tail) == i)) begin
        inst_q[i] <= inst_new;
      end else if (install && (i + 1 < InstDepth)) begin
        inst_q[i] <= inst_q[i+1];
      end
    end
  end

  // Head of the install buffer in the next clock
  always_comb begin
    inst_head_d = install ? inst_q[1] : inst_q[0];
    if (load && load_inst && (inst_tail == '0)) begin
      inst_head_d = inst_new;
    end
  end

  // DATA ACCESS, DECIDED A CLOCK AHEAD
  // The read of a hit or the write of an install is chosen in L2 and kept in
  // registers of its own for each row of data macros, so the macro pins are
  // driven by a register and its wire.
  localparam int unsigned DataWords = Sets * Ways;
  localparam int unsigned MacroWords = 256;  // depth of one data macro
  localparam int unsigned RowWords = (DataWords < MacroWords) ? DataWords : MacroWords;
  localparam int unsigned DataRows = (DataWords + RowWords - 1) / RowWords;
  localparam int unsigned RowAddrW = $clog2(RowWords);
  localparam int unsigned DataRowW = (DataRows > 1) ? $clog2(DataRows) : 1;

  logic                               next_hit;
  logic                               next_install_way;
  logic                               next_en;
  logic [DataAddrW-1:0]               next_addr;
  logic [ DataRowW-1:0]               next_row;
  logic                               install_way_q;
  logic [ DataRows-1:0]               row_en_q;
  logic [ DataRows-1:0]               row_we_q;
  logic [ DataRows-1:0][RowAddrW-1:0] row_addr_q;
  logic [ DataRowW-1:0]               read_row_q;
  logic [ DataRows-1:0][   DataW-1:0] row_rdata;
  logic [    DataW-1:0]               data_rdata;

  assign next_hit = lookup && hit;
  assign next_install_way = (slot_state_i[inst_head_d.slot] == SlotAllocated);
  assign next_en = next_hit || (inst_valid_d[0] && next_install_way);
  assign next_addr = next_hit ? DataAddrW'({l2_set_q, hit_way})
      : DataAddrW'({inst_head_d.set, inst_head_d.way});
  assign next_row = (DataRows > 1) ? DataRowW'(next_addr >> RowAddrW) : '0;

  // The slot state of an install is sampled a clock early. A line installed in
  // the clock its slot leaves SlotAllocated is still cleared, because the
  // release waits for the install buffer to drain before the walk starts.
  assign install_way = install_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_way_q <= 1'b0;
      row_en_q      <= '0;
    end else begin
      install_way_q <= next_install_way;
      for (int r = 0; r < DataRows; r++) begin
        row_en_q[r] <= next_en && (next_row == DataRowW'(r));
      end
    end
  end

  // A row loads its address and write enable only when it is accessed, which
  // also keeps synthesis from merging the rows' registers into one.
  always_ff @(posedge clk_i) begin
    for (int r = 0; r < DataRows; r++) begin
      if (next_en && (next_row == DataRowW'(r))) begin
        row_we_q[r]   <= !next_hit;
        row_addr_q[r] <= RowAddrW'(next_addr);
      end
    end
    if (l3_hit_q) begin
      read_row_q <= (DataRows > 1) ? DataRowW'(l3_addr_q >> RowAddrW) : '0;
    end
  end

  for (genvar r = 0; r < DataRows; r++) begin : g_data
    pdl_ram_1rw #(
        .Words(RowWords),
        .Width(DataW)
    ) u_data (
        .clk_i  (clk_i),
        .en_i   (row_en_q[r]),
        .we_i   (row_we_q[r]),
        .addr_i (row_addr_q[r]),
        .wdata_i(inst_q[0].data),
        .rdata_o(row_rdata[r])
    );
  end

  assign data_rdata = row_rdata[read_row_q];

  // DELIVERY TO WAITING ENTRIES
  logic [NumPorts-1:0] scan_room;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      scan_room[p] = (credit_q[p] < CreditW'(QueueDepth)) &&
          !(l4_valid_q && (int'(l4_port_q) == p));
    end
  end

  pdl_rc_scan #(
      .NumPorts(NumPorts),
      .Depth   (Cfg.RobDepth),
      .IdW     (MshrIdW)
  ) u_scan (
      .valid_i  (dlv_valid_q),
      .id_i     (dlv_id_q),
      .wait_i   (wait_i),
      .wait_id_i(wait_mshr_i),
      .room_i   (scan_room),
      .take_o   (take),
      .idx_o    (dlv_idx_o),
      .done_o   (dlv_done)
  );

  assign dlv_valid_o = take;

  // L4: DATA INTO THE WRITE QUEUES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l4_valid_q <= 1'b0;
    end else begin
      l4_valid_q <= l3_hit_q;
    end
  end

  always_ff @(posedge clk_i) begin
    l4_port_q <= l3_port_q;
    l4_idx_q  <= l3_idx_q;
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_queue
    queue_entry_t                            push_entry;
    queue_entry_t                            head_entry;
    logic                                    push;
    logic                                    full;
    logic                                    empty;
    logic         [$clog2(QueueDepth+1)-1:0] count;

    assign push = (l4_valid_q && (int'(l4_port_q) == p)) || take[p];
    assign push_entry.idx = take[p] ? dlv_idx_o[p] : l4_idx_q;
    assign push_entry.data = take[p] ? dlv_data_q : data_rdata;

    pdl_fifo #(
        .Depth (QueueDepth),
        .data_t(queue_entry_t)
    ) u_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (push),
        .data_i (push_entry),
        .full_o (full),
        .pop_i  (wq_pop_i[p]),
        .data_o (head_entry),
        .empty_o(empty),
        .count_o(count)
    );

    assign wq_valid_o[p] = !empty;
    assign wq_idx_o[p]   = head_entry.idx;
    assign wq_data_o[p]  = head_entry.data;

`ifndef SYNTHESIS
    a_queue_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !full);
    a_queue_in_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) CreditW'(count) <= credit_q[p]);
    a_one_push :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(take[p] && l4_valid_q && (int'(l4_port_q) == p)));
`endif
  end

  // STATE UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q        <= '0;
      pending_q      <= '0;
      plru_q         <= '0;
      mshr_valid_q   <= '0;
      mshr_open_q    <= '0;
      mshr_merge_q   <= '0;
      mshr_has_way_q <= '0;
      mshr_way_q     <= '0;
      mshr_set_q     <= '0;
      mshr_key_q     <= '0;
      credit_q       <= '0;
      age_q          <= '0;
      steal1_q       <= 1'b0;
      steal2_q       <= 1'b0;
      walking_q      <= 1'b0;
      walk_last_q    <= 1'b0;
      walk_set_q     <= '0;
      walk_slot_q    <= '0;
      dlv_valid_q    <= 1'b0;
      dlv_id_q       <= '0;
    end else begin
      // lookup outcome
      if (lookup && hit) begin
        plru_q[l2_set_q] <= plru_touch(plru_q[l2_set_q], hit_way);
      end
      if (do_alloc) begin
        mshr_valid_q[free_id]   <= 1'b1;
        mshr_open_q[free_id]    <= 1'b1;
        mshr_merge_q[free_id]   <= l2_en_q;
        mshr_has_way_q[free_id] <= victim_found;
        mshr_way_q[free_id]     <= victim;
        mshr_set_q[free_id]     <= l2_set_q;
        mshr_key_q[free_id]     <= l2_key_q;
        if (victim_found) begin
          valid_q[l2_set_q][victim]   <= 1'b0;
          pending_q[l2_set_q][victim] <= 1'b1;
          plru_q[l2_set_q]            <= plru_touch(plru_q[l2_set_q], victim);
        end
      end
      if (l2_valid_q && l2_walk_q) begin
        valid_q[l2_set_q] <= way_valid & ~way_inval;
      end

      // refill arrival closes its MSHR
      if (fill_valid_i) begin
        mshr_open_q[fill_i.id] <= 1'b0;
      end

      // install
      if (install) begin
        pending_q[inst_q[0].set][inst_q[0].way] <= 1'b0;
        valid_q[inst_q[0].set][inst_q[0].way]   <= install_way;
        age_q                                   <= '0;
      end else if (inst_valid_q[0] && (age_q != AgeW'(FillWait))) begin
        age_q <= age_q + 1'b1;
      end
      steal1_q <= steal;
      steal2_q <= steal1_q;

      // delivery done frees the MSHR
      if (dlv_done) begin
        mshr_valid_q[dlv_id_q] <= 1'b0;
      end
      if (load) begin
        dlv_valid_q <= 1'b1;
        dlv_id_q    <= fill_head.id;
      end else if (dlv_done) begin
        dlv_valid_q <= 1'b0;
      end

      // credits
      for (int p = 0; p < NumPorts; p++) begin
        credit_q[p] <= credit_q[p] + CreditW'(new_grant_o[p] || rep_grant_o[p]) + CreditW'(take[p])
            - CreditW'(refund[p]) - CreditW'(wq_pop_i[p]);
      end

      // invalidation walk
      walk_last_q <= walk_issue;
      if (inval_start_i && !walking_q) begin
        walking_q   <= 1'b1;
        walk_set_q  <= '0;
        walk_slot_q <= inval_slot_i;
      end else if (walk_issue) begin
        walk_set_q <= walk_set_q + 1'b1;
        if (walk_set_q == SetW'(Sets - 1)) begin
          walking_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      dlv_data_q <= fill_head.samples;
    end
  end

  assign inval_done_o = l2_valid_q && l2_walk_end_q;

  // MISSES TO THE LOCATOR
  miss_t miss_entry;
  logic  miss_full;
  logic  miss_empty;

  always_comb begin
    miss_entry = '0;
    miss_entry.slot = l2_key_q.slot;
    miss_entry.plane = l2_key_q.plane;
    miss_entry.x = l2_key_q.x;
    miss_entry.y = l2_key_q.y;
    miss_entry.id = free_id;
  end

  pdl_fifo #(
      .Depth (NumMshrs),
      .data_t(miss_t)
  ) u_miss (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (do_alloc),
      .data_i (miss_entry),
      .full_o (miss_full),
      .pop_i  (miss_valid_o && miss_ready_i),
      .data_o (miss_o),
      .empty_o(miss_empty),
      .count_o(miss_count)
  );

  assign miss_valid_o = !miss_empty;

  // STATUS
  always_comb begin
    mshr_free_o = (mshr_valid_q != '1);
    mshr_slot_busy_o = '0;
    for (int m = 0; m < NumMshrs; m++) begin
      if (mshr_valid_q[m]) begin
        mshr_slot_busy_o[mshr_key_q[m].slot] = 1'b1;
      end
    end
    for (int i = 0; i < InstDepth; i++) begin
      if (inst_valid_q[i]) begin
        mshr_slot_busy_o[inst_q[i].slot] = 1'b1;
      end
    end
  end

  assign lookup_hit_o  = lookup && hit;
  assign lookup_miss_o = lookup && !hit && (merge || do_alloc);

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Cfg.NumWays == Ways)
    else $fatal(1, "pdl_rc_bank supports four ways");
  end

  a_miss_ready_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      miss_valid_o && !miss_ready_i |=> miss_valid_o && $stable(
      miss_o
  ));
  a_fill_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_valid_i |-> mshr_valid_q[fill_i.id] && mshr_open_q[fill_i.id]);
  a_fill_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_valid_i |-> !fill_full);
  a_miss_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) do_alloc |-> !miss_full);
  a_alloc_free_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) do_alloc |-> !mshr_valid_q[free_id]);
  a_load_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load |-> mshr_valid_q[fill_head.id] && !mshr_open_q[fill_head.id]);
  a_load_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load && load_inst |-> pending_q[mshr_set_q[fill_head.id]][mshr_way_q[fill_head.id]]);
  a_install_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install |-> pending_q[inst_q[0].set][inst_q[0].way]);
  a_inst_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load && load_inst |-> !inst_valid_q[InstDepth-1] || install);
  a_single_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup |-> $onehot0(
      way_match & way_valid
  ));
  a_merge_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup |-> $onehot0(
      mshr_valid_q & mshr_open_q & mshr_merge_q & key_match()
  ));
  a_valid_not_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      l2_valid_q |-> (way_valid & way_pending) == '0);
  a_access_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      l3_hit_q |-> row_en_q == (DataRows'(1) << row_of(
      l3_addr_q
  )) && !row_we_q[row_of(
      l3_addr_q
  )] && row_addr_q[row_of(
      l3_addr_q
  )] == RowAddrW'(l3_addr_q));
  a_access_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install && install_way |-> row_en_q == (DataRows'(1) << row_of(
      install_addr
  )) && row_we_q[row_of(
      install_addr
  )] && row_addr_q[row_of(
      install_addr
  )] == RowAddrW'(install_addr));
  a_access_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !l3_hit_q && !(install && install_way) |-> row_en_q == '0);
  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q[0] <= CreditW'(QueueDepth));

  function automatic logic [DataRowW-1:0] row_of(logic [DataAddrW-1:0] addr);
    return (DataRows > 1) ? DataRowW'(addr >> RowAddrW) : '0;
  endfunction

  function automatic logic [NumMshrs-1:0] key_match();
    logic [NumMshrs-1:0] v;
    for (int m = 0; m < NumMshrs; m++) begin
      v[m] = (mshr_key_q[m] == l2_key_q);
    end
    return v;
  endfunction
`endif

endmodule
