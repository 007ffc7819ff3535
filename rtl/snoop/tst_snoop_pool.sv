// Issue window of the outbound queue. Descriptors leave the queue RAM in
// decision order into a few flop slots, where a slot waiting for its L1 probe
// answer or its victim entry lets slots of other lines go ahead; slots of one
// line stay in order. Token messages go to the ring from here. A data message
// reads its line once it may go, as early as the cycle it enters, and waits for
// a ring slot in a small line buffer. A data message whose line arrives in the
// next cycle may already take a slot: the stop then sends its line straight
// from the data array's output register a cycle later.
module tst_snoop_pool #(
  parameter  tst_pkg::tst_cfg_t CFG          = tst_pkg::TstCfgDefault,
  parameter  type               ring_tok_t   = tst_pkg::ring_tok_t,
  parameter  type               ring_data_t  = tst_pkg::ring_data_t,
  parameter  type               desc_t       = tst_snoop_pkg::snoop_desc_t,
  parameter  type               open_entry_t = tst_snoop_pkg::open_entry_t,
  localparam int unsigned       Slots        = tst_snoop_pkg::PoolEntries,
  localparam int unsigned       SlotBits     = tst_snoop_pkg::PoolIdxBits,
  localparam int unsigned       OpenEntries  = tst_snoop_pkg::open_table_size(CFG)
) (
  input  logic                                                      clk_i,
  input  logic                                                      rst_ni,
  input  logic                                                      insert_valid_i,
  input  desc_t                                                     insert_i,
  output logic                      [                   SlotBits:0] free_o,
  output logic                      [                   SlotBits:0] count_o,
  input  tst_pkg::busy_line_t       [                          1:0] busy_i,
  input  tst_pkg::victim_view_t     [              CFG.VICTIMS-1:0] victim_view_i,
  input  open_entry_t               [              OpenEntries-1:0] open_entries_i,
  output logic                      [              OpenEntries-1:0] open_free_o,
  // return buffer
  output logic                                                      ret_left_valid_o,
  output logic                      [tst_snoop_pkg::RetIdxBits-1:0] ret_left_idx_o,
  // L1 probes
  output logic                                                      probe_valid_o,
  output tst_pkg::probe_req_t                                       probe_o,
  input  logic                                                      probe_ready_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // A probe that found no copy still ends the wait, so had_copy is not needed,
  // and the tag is a slot index
  input  tst_pkg::probe_done_t                                      probe_done_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output tst_pkg::busy_line_t       [tst_snoop_pkg::DirtyLines-1:0] dirty_lines_o,
  input  tst_pkg::busy_line_t       [                          1:0] wb_stored_i,
  // data array
  output tst_pkg::data_snoop_read_t                                 data_rd_o,
  input  tst_pkg::line_data_t                                       data_rd_i,
  // ring stop
  output logic                                                      tok_inject_valid_o,
  output ring_tok_t                                                 tok_inject_o,
  input  logic                                                      tok_inject_ready_i,
  output logic                                                      data_inject_valid_o,
  output ring_data_t                                                data_inject_o,
  output logic                                                      data_inject_late_o,
  output logic                                                      data_inject_epoch_o,
  input  logic                                                      data_inject_ready_i,
  // evict unit and the snoop tag copy
  output tst_pkg::victim_event_t                                    victim_release_o,
  output logic                                                      free_wr_valid_o,
  output tst_pkg::snoop_tag_write_t                                 free_wr_o,
  input  logic                                                      free_wr_ready_i
);

  import tst_pkg::*;

  localparam int unsigned Latency = DataReadLatency;
  localparam int unsigned Buffers = tst_snoop_pkg::DataBuffers;
  localparam int unsigned BufBits = (Buffers > 1) ? $clog2(Buffers) : 1;
  localparam int unsigned FreeDepth = 2;
  localparam int unsigned FreeCntBits = 2;
  localparam int unsigned UseBits = $clog2(Buffers + Latency + 1);

  typedef logic [SlotBits-1:0] slot_t;

  // Build check
  if (Latency < 2) begin : g_bad_latency
    $error("tst_snoop_pool: the early slot needs a data read of at least two cycles");
  end
  if (SlotBits > ProbeTagBits) begin : g_bad_tag
    $error("tst_snoop_pool: a slot index does not fit the probe tag");
  end

  typedef struct packed {
    slot_t       slot;
    line_addr_t  addr;
    way_idx_t    way;
    probe_kind_e kind;
  } probe_entry_t;

  typedef struct packed {
    logic  valid;
    slot_t slot;
  } track_t;

  typedef struct packed {
    logic        valid;
    victim_idx_t idx;
  } moved_t;

  typedef struct packed {
    slot_t      slot;
    line_data_t data;
  } line_buf_t;

  // Slot state
  logic             [      Slots-1:0]            valid_q;
  desc_t            [      Slots-1:0]            desc_q;
  logic             [      Slots-1:0]            probe_wait_q;
  logic             [      Slots-1:0]            read_q;
  moved_t           [      Slots-1:0]            moved_q;
  logic             [      Slots-1:0][Slots-1:0] older_q;
  logic             [      Slots-1:0][Slots-1:0] same_q;

  // Probe queue
  probe_entry_t     [      Slots-1:0]            probe_fifo_q;
  logic             [   SlotBits-1:0]            probe_wr_q;
  logic             [   SlotBits-1:0]            probe_rd_q;
  logic             [     SlotBits:0]            probe_cnt_q;

  // Data reads in flight and lines waiting for a slot on the ring
  track_t           [    Latency-1:0]            track_q;
  line_buf_t        [    Buffers-1:0]            buf_q;
  logic             [    BufBits-1:0]            buf_wr_q;
  logic             [    BufBits-1:0]            buf_rd_q;
  logic             [      BufBits:0]            buf_cnt_q;

  // Way frees waiting for the tag write port
  snoop_tag_write_t [  FreeDepth-1:0]            free_fifo_q;
  logic                                          free_wr_q;
  logic                                          free_rd_q;
  logic             [FreeCntBits-1:0]            free_cnt_q;

  victim_event_t                                 release_q;

  // Dirty L1 answers and writebacks: the lines they made dirty, and the
  // queued messages with P that were decided before them
  localparam int unsigned DirtyLines = tst_snoop_pkg::DirtyLines;
  localparam int unsigned OpenSlots = 2 ** tst_snoop_pkg::OpenIdxBits;

  busy_line_t       [ DirtyLines-1:0]            dirty_q;
  busy_line_t                                    mark_q;
  busy_line_t       [            1:0]            stored_q;
  logic             [  OpenSlots-1:0]            open_dirty_q;

  // Occupancy
  always_comb begin
    count_o = '0;
    for (int i = 0; i < Slots; i++) begin
      count_o = count_o + (SlotBits + 1)'(valid_q[i]);
    end
    free_o = (SlotBits + 1)'(Slots) - count_o;
  end

  // Eligibility: answers in, victim ready, nothing older of the line left
  logic  [Slots-1:0] is_data;
  logic  [Slots-1:0] eligible;
  logic  [Slots-1:0] woken;
  slot_t             answered;

  /* verilator lint_off UNUSEDSIGNAL */
  // Descriptors are read in part wherever they are used
  function automatic logic victim_ready(desc_t d);
    return !d.victim_wait || victim_view_i[d.desc.victim].prepared;
  endfunction

  // The way of an array read can be handed to the evict unit after the
  // decision and then refilled. Such a read goes to the victim buffer once the
  // entry is prepared. A slot notes the move one cycle late, which is safe
  // because a refill waits for the capture.
  function automatic moved_t moved(desc_t d, victim_view_t [CFG.VICTIMS-1:0] view);
    moved_t r;
    r = '0;
    for (int v = 0; v < CFG.VICTIMS; v++) begin
      if (d.desc.data_src == SRC_ARRAY && view[v].valid && view[v].addr == d.desc.addr &&
          view[v].way == d.desc.way) begin
        r.valid = 1'b1;
        r.idx   = victim_idx_t'(v);
      end
    end
    return r;
  endfunction

  function automatic logic moved_ready(moved_t m, victim_view_t [CFG.VICTIMS-1:0] view);
    return !m.valid || view[m.idx].prepared;
  endfunction

  moved_t ins_moved;
  assign ins_moved = moved(insert_i, victim_view_i);

  // A slot may go in the cycle its probe done arrives. Its data read still sees
  // the L1's line, because the array lays a waiting probe beat over it, and the
  // dirty bit set here is first read a cycle after the read. Probes of several
  // slots can be done in any order, so the done pulse names the slot.
  assign answered = probe_done_i.tag[SlotBits-1:0];

  always_comb begin
    woken = '0;
    woken[answered] = probe_done_i.valid;
    for (int i = 0; i < Slots; i++) begin
      is_data[i] = desc_q[i].desc.data_src != SRC_NONE;
      eligible[i] = valid_q[i] && (!probe_wait_q[i] || woken[i]) && victim_ready(desc_q[i]) &&
          moved_ready(moved_q[i], victim_view_i) && (same_q[i] == '0);
    end
  end

  function automatic logic [Slots-1:0] oldest(logic [Slots-1:0] cand);
    logic [Slots-1:0] r;
    for (int i = 0; i < Slots; i++) begin
      r[i] = cand[i] && ((older_q[i] & cand) == '0);
    end
    return r;
  endfunction

  function automatic slot_t encode(logic [Slots-1:0] onehot);
    slot_t r;
    r = '0;
    for (int i = 0; i < Slots; i++) begin
      if (onehot[i]) begin
        r = r | slot_t'(i);
      end
    end
    return r;
  endfunction

  function automatic logic line_in_stage01(line_addr_t addr);
    return (busy_i[0].valid && (busy_i[0].addr == addr)) ||
           (busy_i[1].valid && (busy_i[1].addr == addr));
  endfunction

  function automatic logic line_stored(line_addr_t addr);
    return (stored_q[0].valid && (stored_q[0].addr == addr)) ||
           (stored_q[1].valid && (stored_q[1].addr == addr));
  endfunction

  // Open entries padded to the index range, so a stray index reads an empty entry
  open_entry_t [2**tst_snoop_pkg::OpenIdxBits-1:0] open_padded;

  for (genvar i = 0; i < 2 ** tst_snoop_pkg::OpenIdxBits; i++) begin : g_open_padded
    if (i < OpenEntries) begin : g_entry
      assign open_padded[i] = open_entries_i[i];
    end else begin : g_empty
      assign open_padded[i] = '0;
    end
  end

  // Data side: line buffer head, the line arriving this cycle, or the line
  // arriving in the next
  track_t     arrive;
  track_t     early;
  logic       arrive_live;
  logic       sent_early_q;
  logic       head_early;
  logic       head_valid;
  slot_t      head_slot;
  line_data_t head_data;
  desc_t      head_desc;
  desc_t      tok_desc;
  desc_t      rd_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       free_full;
  logic       data_go;

  assign arrive      = track_q[Latency-1];
  assign early       = track_q[Latency-2];
  assign arrive_live = arrive.valid && !sent_early_q;
  assign free_full   = free_cnt_q == FreeCntBits'(FreeDepth);

  always_comb begin
    head_early = 1'b0;
    if (buf_cnt_q != '0) begin
      head_valid = 1'b1;
      head_slot  = buf_q[buf_rd_q].slot;
      head_data  = buf_q[buf_rd_q].data;
    end else if (arrive_live) begin
      head_valid = 1'b1;
      head_slot  = arrive.slot;
      head_data  = data_rd_i;
    end else begin
      head_early = early.valid;
      head_valid = early.valid;
      head_slot  = early.slot;
      head_data  = '0;
    end
    head_desc = desc_q[head_slot];
  end

  // A message waits while a request for its line is in stage 0 or 1, because
  // that request is ordered ahead of it and may still change it
  logic data_blocked;
  always_comb begin
    data_blocked = line_in_stage01(head_desc.desc.addr) || (head_desc.desc.free_way && free_full);
  end

  always_comb begin
    data_inject_valid_o         = head_valid && !data_blocked;
    data_inject_o               = '0;
    data_inject_o.valid         = 1'b1;
    data_inject_o.addr          = head_desc.desc.addr;
    data_inject_o.tokens        = head_desc.desc.tokens;
    data_inject_o.prio          = head_desc.desc.prio;
    data_inject_o.dirty         = head_desc.desc.dirty ||
        (head_desc.open_valid && head_desc.desc.prio && open_dirty_q[head_desc.open_idx]) ||
        (head_desc.desc.prio && line_stored(head_desc.desc.addr));
    data_inject_o.store_pending = head_desc.desc.store_pending;
    data_inject_o.fdest         = head_desc.desc.fdest;
    data_inject_o.dest          = head_desc.desc.dest;
    data_inject_o.data          = head_data;

    // The L1 can answer the back-invalidation after the snoop decided, so a
    // line from the victim buffer takes the entry's dirty bit as it leaves
    if ((head_desc.desc.data_src == SRC_VICTIM) &&
        victim_view_i[head_desc.desc.victim].state.dirty) begin
      data_inject_o.dirty = 1'b1;
    end

    if (head_desc.open_valid) begin
      data_inject_o.dest          = open_padded[head_desc.open_idx].dest;
      data_inject_o.fdest         = open_padded[head_desc.open_idx].fdest;
      data_inject_o.store_pending = open_padded[head_desc.open_idx].store_pending;
    end
  end

  assign data_inject_late_o = head_early && !data_blocked;
  assign data_inject_epoch_o = head_desc.epoch;
  assign data_go            = data_inject_valid_o && data_inject_ready_i;

  // Token side: the oldest ready token message
  logic  [Slots-1:0] tok_cand;
  logic  [Slots-1:0] tok_sel;
  slot_t             tok_slot;
  logic              tok_go;

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      // One way free and one victim release a cycle, the data side first
      tok_cand[i] = eligible[i] && !is_data[i] && !line_in_stage01(desc_q[i].desc.addr) &&
          !(desc_q[i].desc.free_way && (free_full || (head_valid && head_desc.desc.free_way))) &&
          !(desc_q[i].victim_release && head_valid && head_desc.victim_release);
    end
    tok_sel  = oldest(tok_cand);
    tok_slot = encode(tok_sel);
    tok_desc = desc_q[tok_slot];
  end

  always_comb begin
    tok_inject_valid_o         = |tok_sel;
    tok_inject_o               = '0;
    tok_inject_o.valid         = 1'b1;
    tok_inject_o.addr          = tok_desc.desc.addr;
    tok_inject_o.tokens        = tok_desc.desc.tokens;
    tok_inject_o.store_pending = tok_desc.desc.store_pending;
    tok_inject_o.fdest         = tok_desc.desc.fdest;
    tok_inject_o.dest          = tok_desc.desc.dest;
    if (tok_desc.open_valid) begin
      tok_inject_o.dest          = open_padded[tok_desc.open_idx].dest;
      tok_inject_o.fdest         = open_padded[tok_desc.open_idx].fdest;
      tok_inject_o.store_pending = open_padded[tok_desc.open_idx].store_pending;
    end
  end

  assign tok_go = tok_inject_valid_o && tok_inject_ready_i;

  logic [Slots-1:0] leaving;
  always_comb begin
    leaving = '0;
    if (tok_go) begin
      leaving[tok_slot] = 1'b1;
    end
    if (data_go) begin
      leaving[head_slot] = 1'b1;
    end
  end

  // Data reads: the oldest waiting slot, else the one entering now
  logic                 credit;
  logic   [  Slots-1:0] rd_sel;
  logic                 rd_old;
  slot_t                ins_slot;
  logic   [  Slots-1:0] ins_same;
  logic                 rd_new;
  slot_t                rd_slot;
  logic   [UseBits-1:0] in_use;
  moved_t               rd_moved;

  always_comb begin
    in_use = UseBits'(buf_cnt_q);
    for (int k = 0; k < Latency; k++) begin
      in_use = in_use + UseBits'(track_q[k].valid);
    end
    credit   = in_use < UseBits'(Buffers);
    rd_sel   = oldest(eligible & is_data & ~read_q);
    rd_old   = credit && (|rd_sel);

    ins_slot = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        ins_slot = slot_t'(i);
      end
    end
    for (int i = 0; i < Slots; i++) begin
      ins_same[i] = valid_q[i] && !leaving[i] && (desc_q[i].desc.addr == insert_i.desc.addr);
    end
    rd_new = insert_valid_i && credit && !rd_old && (insert_i.desc.data_src != SRC_NONE) &&
        !insert_i.probe && victim_ready(insert_i) && moved_ready(ins_moved, victim_view_i) &&
        (ins_same == '0);

    rd_slot = rd_old ? encode(rd_sel) : ins_slot;
    rd_desc = rd_old ? desc_q[rd_slot] : insert_i;
    rd_moved = rd_old ? moved_q[rd_slot] : ins_moved;
  end

  always_comb begin
    data_rd_o.valid  = rd_old || rd_new;
    data_rd_o.src    = rd_moved.valid ? SRC_VICTIM : rd_desc.desc.data_src;
    data_rd_o.addr   = rd_desc.desc.addr;
    data_rd_o.way    = rd_desc.desc.way;
    data_rd_o.victim = rd_moved.valid ? rd_moved.idx : rd_desc.desc.victim;
  end

  // Probes go out in the order the slots were filled
  logic probe_go;
  logic probe_push;

  assign probe_push    = insert_valid_i && insert_i.probe;
  assign probe_valid_o = probe_cnt_q != '0;
  assign probe_o.addr  = probe_fifo_q[probe_rd_q].addr;
  assign probe_o.way   = probe_fifo_q[probe_rd_q].way;
  assign probe_o.kind  = probe_fifo_q[probe_rd_q].kind;
  assign probe_o.tag   = probe_tag_t'(probe_fifo_q[probe_rd_q].slot);
  assign probe_go      = probe_valid_o && probe_ready_i;

  // Way frees
  logic free_push;
  snoop_tag_write_t free_new;

  always_comb begin
    free_push      = 1'b0;
    free_new       = '0;
    free_new.valid = 1'b1;
    if (data_go && head_desc.desc.free_way) begin
      free_push     = 1'b1;
      free_new.addr = head_desc.desc.addr;
      free_new.way  = head_desc.desc.way;
    end else if (tok_go && tok_desc.desc.free_way) begin
      free_push     = 1'b1;
      free_new.addr = tok_desc.desc.addr;
      free_new.way  = tok_desc.desc.way;
    end
  end

  logic free_pop;
  assign free_wr_valid_o = free_cnt_q != '0;
  assign free_wr_o       = free_fifo_q[free_rd_q];
  assign free_pop        = free_wr_valid_o && free_wr_ready_i;

  always_comb begin
    for (int i = 0; i < OpenEntries; i++) begin
      open_free_o[i] = (data_go && head_desc.open_valid &&
                        (head_desc.open_idx == tst_snoop_pkg::open_idx_t'(i))) ||
                       (tok_go && tok_desc.open_valid &&
                        (tok_desc.open_idx == tst_snoop_pkg::open_idx_t'(i)));
    end
  end

  // A re-injected return frees its buffer entry once it has left
  assign ret_left_valid_o = tok_go && tok_desc.ret_valid;
  assign ret_left_idx_o   = tok_desc.ret_idx;
  assign victim_release_o = release_q;

  // Dirty L1 answers. The answer's line is recorded until a message with P of
  // the line leaves, or until newer answers push the record out, and stage 1
  // ORs the record into the dirty bit of what it decides while the tags may
  // still miss the answer. A message with P decided before the answer takes
  // it from its open entry, which is marked a cycle later so that an entry
  // pushed in the answer's cycle is marked too.
  //
  // L1 writebacks. The core port names the line in the cycle a kept
  // writeback's tag write is taken or a request in stage 3 takes its last
  // step over, and we register it here. Stage-0 reads from that cycle on find
  // the dirty bit in the tags, or the MSHR that took the step over, so only
  // the decision in stage 1 and the messages queued before it can carry a
  // stale bit. They are marked through their open entries from the registered
  // line, and a message of the line that leaves in the cycle of the mark
  // takes the registered line directly.
  localparam int unsigned DirtyIdxBits = (DirtyLines > 1) ? $clog2(DirtyLines) : 1;

  logic                          dirty_answer;
  line_addr_t                    dirty_addr;
  logic                          prio_left;
  logic       [DirtyIdxBits-1:0] dirty_end;
  busy_line_t [  DirtyLines-1:0] dirty_d;

  assign dirty_answer  = probe_done_i.valid && probe_done_i.dirty;
  assign dirty_addr    = desc_q[answered].desc.addr;
  assign prio_left     = data_go && head_desc.desc.prio;
  assign dirty_lines_o = dirty_q;

  always_comb begin
    dirty_d = dirty_q;
    for (int k = 0; k < DirtyLines; k++) begin
      if (prio_left && (dirty_q[k].addr == head_desc.desc.addr)) begin
        dirty_d[k].valid = 1'b0;
      end
    end

    // Newest first: the shift stops at the line's own record or a free one,
    // and drops the oldest otherwise
    dirty_end = DirtyIdxBits'(DirtyLines - 1);
    for (int k = DirtyLines - 1; k >= 0; k--) begin
      if (!dirty_d[k].valid) begin
        dirty_end = DirtyIdxBits'(k);
      end
    end
    for (int k = DirtyLines - 1; k >= 0; k--) begin
      if (dirty_d[k].valid && (dirty_d[k].addr == dirty_addr)) begin
        dirty_end = DirtyIdxBits'(k);
      end
    end
    if (dirty_answer) begin
      for (int k = DirtyLines - 1; k > 0; k--) begin
        if (DirtyIdxBits'(k) <= dirty_end) begin
          dirty_d[k] = dirty_d[k-1];
        end
      end
      dirty_d[0].valid = 1'b1;
      dirty_d[0].addr  = dirty_addr;
    end
  end

  // Open entries of messages with P that a dirty answer or writeback reaches
  logic [OpenEntries-1:0] open_marked;

  always_comb begin
    for (int i = 0; i < OpenEntries; i++) begin
      open_marked[i] = open_entries_i[i].valid &&
          (open_entries_i[i].kind == tst_snoop_pkg::OPEN_PRIO) &&
          ((mark_q.valid && (open_entries_i[i].addr == mark_q.addr)) ||
           line_stored(open_entries_i[i].addr));
    end
  end

  logic buf_push;
  logic buf_pop;
  assign buf_pop  = data_go && (buf_cnt_q != '0);
  assign buf_push = arrive_live && !(data_go && (buf_cnt_q == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      desc_q       <= '0;
      probe_wait_q <= '0;
      read_q       <= '0;
      moved_q      <= '0;
      older_q      <= '0;
      same_q       <= '0;
      probe_fifo_q <= '0;
      probe_wr_q   <= '0;
      probe_rd_q   <= '0;
      probe_cnt_q  <= '0;
      track_q      <= '0;
      buf_q        <= '0;
      buf_wr_q     <= '0;
      buf_rd_q     <= '0;
      buf_cnt_q    <= '0;
      free_fifo_q  <= '0;
      free_wr_q    <= 1'b0;
      free_rd_q    <= 1'b0;
      free_cnt_q   <= '0;
      release_q    <= '0;
      sent_early_q <= 1'b0;
      dirty_q      <= '0;
      mark_q       <= '0;
      stored_q     <= '0;
      open_dirty_q <= '0;
    end else begin
      sent_early_q <= data_go && head_early;

      // Slots leaving and entering
      for (int i = 0; i < Slots; i++) begin
        if (leaving[i]) begin
          valid_q[i] <= 1'b0;
        end
        for (int j = 0; j < Slots; j++) begin
          if (leaving[j]) begin
            older_q[i][j] <= 1'b0;
            same_q[i][j]  <= 1'b0;
          end
        end
      end
      if (rd_old) begin
        read_q[rd_slot] <= 1'b1;
      end
      for (int i = 0; i < Slots; i++) begin
        if (valid_q[i] && !read_q[i] && !moved_q[i].valid) begin
          moved_q[i] <= moved(desc_q[i], victim_view_i);
        end
      end
      if (insert_valid_i) begin
        valid_q[ins_slot]      <= 1'b1;
        desc_q[ins_slot]       <= insert_i;
        probe_wait_q[ins_slot] <= insert_i.probe;
        read_q[ins_slot]       <= rd_new;
        moved_q[ins_slot]      <= ins_moved;
        older_q[ins_slot]      <= valid_q & ~leaving;
        same_q[ins_slot]       <= ins_same;
      end

      // Probe answers
      if (probe_done_i.valid) begin
        probe_wait_q[answered] <= 1'b0;
        if (probe_done_i.dirty && desc_q[answered].desc.prio) begin
          desc_q[answered].desc.dirty <= 1'b1;
        end
      end

      // Dirty lines, and the open entries of messages with P they reach
      dirty_q      <= dirty_d;
      mark_q.valid <= dirty_answer;
      mark_q.addr  <= dirty_addr;
      stored_q     <= wb_stored_i;
      for (int i = 0; i < OpenEntries; i++) begin
        if (open_marked[i]) begin
          open_dirty_q[i] <= 1'b1;
        end
        if (open_free_o[i]) begin
          open_dirty_q[i] <= 1'b0;
        end
      end

      if (probe_push) begin
        probe_fifo_q[probe_wr_q].slot <= ins_slot;
        probe_fifo_q[probe_wr_q].addr <= insert_i.desc.addr;
        probe_fifo_q[probe_wr_q].way  <= insert_i.desc.way;
        probe_fifo_q[probe_wr_q].kind <= insert_i.probe_kind;
        probe_wr_q                    <= probe_wr_q + SlotBits'(1);
      end
      if (probe_go) begin
        probe_rd_q <= probe_rd_q + SlotBits'(1);
      end
      probe_cnt_q <= probe_cnt_q + (SlotBits + 1)'(probe_push) - (SlotBits + 1)'(probe_go);

      // Data reads and the line buffer
      track_q[0].valid <= rd_old || rd_new;
      track_q[0].slot <= rd_slot;
      for (int k = 1; k < Latency; k++) begin
        track_q[k] <= track_q[k-1];
      end
      if (buf_push) begin
        buf_q[buf_wr_q].slot <= arrive.slot;
        buf_q[buf_wr_q].data <= data_rd_i;
        buf_wr_q             <= (buf_wr_q == BufBits'(Buffers - 1)) ? '0 : buf_wr_q + BufBits'(1);
      end
      if (buf_pop) begin
        buf_rd_q <= (buf_rd_q == BufBits'(Buffers - 1)) ? '0 : buf_rd_q + BufBits'(1);
      end
      buf_cnt_q <= buf_cnt_q + (BufBits + 1)'(buf_push) - (BufBits + 1)'(buf_pop);

      // Way frees, oldest first
      if (free_push) begin
        free_fifo_q[free_wr_q] <= free_new;
        free_wr_q              <= free_wr_q + 1'b1;
      end
      if (free_pop) begin
        free_rd_q <= free_rd_q + 1'b1;
      end
      free_cnt_q <= free_cnt_q + FreeCntBits'(free_push) - FreeCntBits'(free_pop);

      // Victim entries whose message has left
      release_q  <= '0;
      if (data_go && head_desc.victim_release) begin
        release_q.valid <= 1'b1;
        release_q.idx   <= head_desc.desc.victim;
      end else if (tok_go && tok_desc.victim_release) begin
        release_q.valid <= 1'b1;
        release_q.idx   <= tok_desc.desc.victim;
      end
    end
  end

`ifndef SYNTHESIS
  a_insert_into_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) insert_valid_i |-> !valid_q[ins_slot])
  else $error("tst_snoop_pool: insert with no free slot");

  // Slots whose probe the core port has taken and not yet answered
  logic [Slots-1:0] asked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q <= '0;
    end else begin
      if (probe_done_i.valid) begin
        asked_q[answered] <= 1'b0;
      end
      if (probe_go) begin
        asked_q[probe_fifo_q[probe_rd_q].slot] <= 1'b1;
      end
    end
  end

  a_probe_answer_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    probe_done_i.valid |-> asked_q[answered] && valid_q[answered] && probe_wait_q[answered] &&
                           (probe_done_i.tag >> SlotBits) == '0)
  else
    $error(
        "tst_snoop_pool: probe answer for slot %0d, which has no probe outstanding",
        probe_done_i.tag
    );

  a_probe_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    probe_valid_o && !probe_ready_i |=> probe_valid_o && $stable(
      probe_o
  ))
  else $error("tst_snoop_pool: probe request changed before it was taken");

  a_line_buffer_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    buf_push |-> buf_cnt_q < (BufBits + 1)'(Buffers) || buf_pop)
  else $error("tst_snoop_pool: line buffer overflow");

  a_early_line_arrives :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_early_q |-> arrive.valid)
  else $error("tst_snoop_pool: no line for a data message sent a cycle early");

  moved_t rd_check;
  assign rd_check = moved(rd_desc, victim_view_i);

  for (genvar slot = 0; slot < Slots; slot++) begin : g_victim_live
    a_victim_wait_entry_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[slot] && desc_q[slot].victim_wait |->
        victim_view_i[desc_q[slot].desc.victim].valid &&
        (victim_view_i[desc_q[slot].desc.victim].addr == desc_q[slot].desc.addr))
    else $error("tst_snoop_pool: line %h waits on a freed victim entry", desc_q[slot].desc.addr);
  end

  a_victim_line_dirty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_go && (head_desc.desc.data_src == SRC_VICTIM) &&
      victim_view_i[head_desc.desc.victim].state.dirty |-> data_inject_o.dirty)
  else $error("tst_snoop_pool: line %h leaves the victim buffer clean", data_inject_o.addr);

  a_array_read_not_victim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_rd_o.valid && data_rd_o.src == SRC_ARRAY && rd_check.valid |->
      !victim_view_i[rd_check.idx].prepared)
  else $error("tst_snoop_pool: array read of line %h after its way was captured", data_rd_o.addr);

  // Only answers without P read an array way that a victim entry can take
  // over, so a moved read has no dirty bit to take from the entry
  a_moved_read_without_prio :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_rd_o.valid && rd_moved.valid |-> !rd_desc.desc.prio)
  else
    $error("tst_snoop_pool: answer with P for line %h moved to the victim buffer", data_rd_o.addr);

  a_moved_line_captured :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_rd_o.valid && rd_moved.valid |-> victim_view_i[rd_moved.idx].state.prio)
  else $error("tst_snoop_pool: line %h read from a victim entry without P", data_rd_o.addr);

  a_arrival_for_live_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arrive_live |-> valid_q[arrive.slot] && read_q[arrive.slot])
  else $error("tst_snoop_pool: line arrived for a slot that did not read");

  a_free_fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_push |-> !free_full || free_pop)
  else $error("tst_snoop_pool: way-free queue overflow");

  a_token_message_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tok_inject_valid_o |-> tok_inject_o.tokens != '0 && tok_inject_o.tokens <= 5'd16 &&
                           !tok_desc.desc.prio)
  else $error("tst_snoop_pool: malformed token message for line %h", tok_inject_o.addr);

  a_return_left_on_token_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_go |-> !head_desc.ret_valid)
  else $error("tst_snoop_pool: a return queued as a data message");

  a_data_message_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_inject_valid_o |-> data_inject_o.tokens != '0 && data_inject_o.tokens <= 5'd16 &&
                            (!data_inject_o.dirty || data_inject_o.prio))
  else $error("tst_snoop_pool: malformed data message for line %h", data_inject_o.addr);

  // Lines made dirty here whose P has not left since: by a dirty L1 answer,
  // or by a writeback while a message with P of the line was queued
  line_addr_t made_dirty_q[$];
  logic       head_made_dirty;
  logic [1:0] stored_behind;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      stored_behind[k] = 1'b0;
      for (int i = 0; i < OpenEntries; i++) begin
        stored_behind[k] |= stored_q[k].valid && open_entries_i[i].valid &&
            (open_entries_i[i].kind == tst_snoop_pkg::OPEN_PRIO) &&
            (open_entries_i[i].addr == stored_q[k].addr);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      made_dirty_q.delete();
    end else begin
      if (prio_left) begin
        for (int i = made_dirty_q.size() - 1; i >= 0; i--) begin
          if (made_dirty_q[i] == head_desc.desc.addr) made_dirty_q.delete(i);
        end
      end
      if (dirty_answer) begin
        made_dirty_q.push_back(dirty_addr);
      end
      for (int k = 0; k < 2; k++) begin
        if (stored_behind[k] && !(prio_left && (head_desc.desc.addr == stored_q[k].addr))) begin
          made_dirty_q.push_back(stored_q[k].addr);
        end
      end
    end
  end

  always_comb begin
    head_made_dirty = 1'b0;
    foreach (made_dirty_q[i]) begin
      if (made_dirty_q[i] == head_desc.desc.addr) head_made_dirty = 1'b1;
    end
    for (int k = 0; k < 2; k++) begin
      if (stored_behind[k] && (stored_q[k].addr == head_desc.desc.addr)) head_made_dirty = 1'b1;
    end
  end

  a_prio_leaves_dirty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_go && data_inject_o.prio && head_made_dirty |-> data_inject_o.dirty)
  else
    $error(
        "tst_snoop_pool: line %h leaves clean after a dirty L1 answer or writeback",
        data_inject_o.addr
    );

  // A message with P of a line the L1 holds waits for its invalidation, which
  // the L1 answers dirty once a writeback's beats are in, so no message of
  // the line leaves clean in the cycle the writeback's tag write is taken
  a_no_prio_left_at_writeback :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prio_left && ((wb_stored_i[0].valid && (wb_stored_i[0].addr == head_desc.desc.addr)) ||
                  (wb_stored_i[1].valid && (wb_stored_i[1].addr == head_desc.desc.addr))) |->
      data_inject_o.dirty)
  else $error("tst_snoop_pool: line %h leaves clean as its writeback lands", data_inject_o.addr);

  // A message with P of a line never leaves in the cycle of a dirty answer for
  // that line, nor in the next unless the answer was its own
  a_no_prio_left_at_dirty_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dirty_answer && prio_left |-> dirty_addr != head_desc.desc.addr)
  else $error("tst_snoop_pool: line %h leaves with P in the cycle of its dirty answer", dirty_addr);

  a_no_prio_left_before_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mark_q.valid && prio_left && (mark_q.addr == head_desc.desc.addr) |-> head_desc.desc.dirty)
  else $error("tst_snoop_pool: line %h leaves before its open entry is marked dirty", mark_q.addr);

  a_one_line_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tok_go && data_go |-> tok_desc.desc.addr != head_desc.desc.addr)
  else $error("tst_snoop_pool: two messages of one line injected together");
`endif

endmodule
