// MSHR file: the entries, their fill buffers and the ports they share. Each
// entry runs on its own, and the file only routes the stop's and snoop
// engine's events to it by index and picks, round robin, which entry uses a
// shared port in a cycle. A hand-on writes the tags and pushes its outbound
// message in the same cycle, and both are offered only in a cycle where both
// are taken, because a request for the line arriving while they waited would
// change what they carry.
module tst_mshr_file #(
  parameter tst_pkg::tst_cfg_t CFG        = tst_pkg::TstCfgDefault,
  parameter type               ring_req_t = tst_pkg::ring_req_t,
  parameter type               core_rsp_t = tst_pkg::core_rsp_t
) (
  input logic clk_i,
  input logic rst_ni,
  input tst_pkg::stop_id_t stop_id_i,
  output tst_pkg::mshr_view_t [CFG.MSHRS-1:0] view_o,
  output logic [CFG.MSHRS-1:0] l1_unique_o,
  input logic [CFG.MSHRS-1:0] l1_lost_i,
  // core port
  input logic alloc_valid_i,
  input tst_pkg::mshr_alloc_t alloc_i,
  output logic alloc_ready_o,
  input logic merge_valid_i,
  input tst_pkg::mshr_merge_t merge_i,
  output logic merge_ready_o,
  output logic rsp_valid_o,
  output core_rsp_t rsp_o,
  output tst_pkg::line_addr_t rsp_addr_o,
  input logic rsp_ready_i,
  // eviction
  input logic collect_valid_i,
  input tst_pkg::mshr_alloc_t collect_i,
  output logic collect_ready_o,
  // stops and snoop engines, per ring
  input tst_pkg::mshr_take_t [tst_pkg::MaxRings-1:0] take_tok_i,
  input tst_pkg::mshr_take_t [tst_pkg::MaxRings-1:0] take_data_i,
  input tst_pkg::req_back_t [tst_pkg::MaxRings-1:0] req_back_i,
  input tst_pkg::mshr_record_t [tst_pkg::MaxRings-1:0] record_i,
  input tst_pkg::mshr_holder_t [tst_pkg::MaxRings-1:0] holder_i,
  input tst_pkg::busy_line_t [tst_pkg::MaxRings-1:0][tst_pkg::SnoopStages-1:0] busy_i,
  input tst_pkg::queued_view_t [tst_pkg::MaxRings-1:0] queued_i,
  input tst_pkg::queued_push_t [tst_pkg::MaxRings-1:0] queued_push_i,
  output tst_pkg::queued_lines_t [tst_pkg::MaxRings-1:0] flip_o,
  input tst_pkg::victim_view_t [CFG.VICTIMS-1:0] victim_view_i,
  output logic [tst_pkg::MaxRings-1:0] req_inject_valid_o,
  output ring_req_t [tst_pkg::MaxRings-1:0] req_inject_o,
  input logic [tst_pkg::MaxRings-1:0] req_inject_ready_i,
  output logic [tst_pkg::MaxRings-1:0] out_valid_o,
  output tst_pkg::out_desc_t [tst_pkg::MaxRings-1:0] out_o,
  input logic [tst_pkg::MaxRings-1:0] out_ready_i,
  // L1 probes through the core port
  output logic probe_valid_o,
  output tst_pkg::probe_req_t probe_o,
  input logic probe_ready_i,
  input tst_pkg::probe_done_t probe_done_i,
  // tag array
  output logic tag_upd_valid_o,
  output tst_pkg::tag_update_t tag_upd_o,
  input logic tag_upd_ready_i,
  // data array
  output logic fill_valid_o,
  output tst_pkg::data_fill_t fill_o,
  input logic fill_ready_i,
  output logic load_valid_o,
  output tst_pkg::data_line_ref_t load_o,
  input logic load_ready_i,
  input logic load_data_valid_i,
  input tst_pkg::line_data_t load_data_i,
  // register block
  output tst_pkg::error_event_t error_o,
  output tst_pkg::event_pulses_t events_o
);

  import tst_pkg::*;

  localparam int unsigned Entries = CFG.MSHRS;
  localparam int unsigned Rings = MaxRings;
  localparam int unsigned ForwardOwedBits = 3;

  localparam int unsigned IdxBits = $clog2(Entries);

  typedef logic [Entries-1:0] entry_mask_t;
  typedef logic [IdxBits-1:0] entry_idx_t;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  mshr_view_t [Entries-1:0] view;
  entry_mask_t free;
  entry_mask_t in_flight;
  entry_mask_t ring_of;
  line_addr_t [Entries-1:0] addr_of;

  entry_mask_t alloc_en;
  entry_mask_t alloc_from_collect;
  logic alloc_blocked;
  entry_idx_t alloc_blocker;
  logic collect_blocked;
  entry_idx_t collect_blocker;
  entry_mask_t merge_en;

  entry_mask_t inject_req;
  entry_mask_t inject_done;
  entry_mask_t push_req;
  out_desc_t [Entries-1:0] push_desc;
  entry_mask_t tag_req;
  tag_update_t [Entries-1:0] tag_desc;
  entry_mask_t out_done;
  entry_mask_t rsp_req;
  core_id_t [Entries-1:0] rsp_id;
  grant_e [Entries-1:0] rsp_grant;
  entry_mask_t rsp_has_data;
  entry_mask_t rsp_done;
  grant_e rsp_done_grant;
  entry_mask_t probe_req;
  probe_kind_e [Entries-1:0] probe_kind;
  entry_mask_t probe_locked;
  entry_mask_t probe_sent;
  entry_mask_t probe_done;
  probe_kind_e probe_done_kind;
  entry_mask_t fill_req;
  entry_mask_t fill_done;
  entry_mask_t load_req;
  entry_mask_t load_sent;
  entry_mask_t load_done;
  entry_mask_t err_overflow;
  entry_mask_t err_unexpected;

  for (genvar i = 0; i < Entries; i++) begin : g_entry
    mshr_take_t take_tok;
    mshr_take_t take_data;
    mshr_record_t record;
    mshr_holder_t holder;
    logic ring;

    // Route this ring's events by index
    assign ring = ring_of[i];

    always_comb begin
      take_tok = take_tok_i[ring];
      take_tok.valid = take_tok_i[ring].valid && 32'(take_tok_i[ring].idx) == i;
      take_data = take_data_i[ring];
      take_data.valid = take_data_i[ring].valid && 32'(take_data_i[ring].idx) == i;
      record = record_i[ring];
      record.valid = record_i[ring].valid && 32'(record_i[ring].idx) == i;
      holder = holder_i[ring];
      holder.valid = holder_i[ring].valid && 32'(holder_i[ring].idx) == i;
    end

    tst_mshr_entry #(
      .CFG(CFG)
    ) u_entry (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .stop_id_i        (stop_id_i),
      .view_o           (view[i]),
      .free_o           (free[i]),
      .in_flight_o      (in_flight[i]),
      .ring_o           (ring_of[i]),
      .addr_o           (addr_of[i]),
      .alloc_i          (alloc_en[i]),
      .alloc_data_i     (alloc_from_collect[i] ? collect_i : alloc_i),
      .alloc_blocked_i  (alloc_from_collect[i] ? collect_blocked : alloc_blocked),
      .alloc_blocker_i  (alloc_from_collect[i] ? collect_blocker : alloc_blocker),
      .in_flight_all_i  (in_flight),
      .merge_i          (merge_en[i]),
      .merge_id_i       (merge_i.core_id),
      .merge_kind_i     (merge_i.core_kind),
      .take_tok_i       (take_tok),
      .take_data_i      (take_data),
      .record_i         (record),
      .holder_i         (holder),
      .req_back_i       (req_back_i[ring]),
      .busy_i           (busy_i),
      .inject_req_o     (inject_req[i]),
      .inject_done_i    (inject_done[i]),
      .push_req_o       (push_req[i]),
      .push_o           (push_desc[i]),
      .tag_req_o        (tag_req[i]),
      .tag_o            (tag_desc[i]),
      .out_done_i       (out_done[i]),
      .rsp_req_o        (rsp_req[i]),
      .rsp_id_o         (rsp_id[i]),
      .rsp_grant_o      (rsp_grant[i]),
      .rsp_has_data_o   (rsp_has_data[i]),
      .rsp_done_i       (rsp_done[i]),
      .rsp_done_grant_i (rsp_done_grant),
      .probe_req_o      (probe_req[i]),
      .probe_kind_o     (probe_kind[i]),
      .probe_locked_i   (probe_locked[i]),
      .probe_sent_i     (probe_sent[i]),
      .probe_done_i     (probe_done[i]),
      .probe_done_kind_i(probe_done_kind),
      .probe_had_copy_i (probe_done_i.had_copy),
      .probe_dirty_i    (probe_done_i.dirty),
      .l1_unique_o      (l1_unique_o[i]),
      .l1_lost_i        (l1_lost_i[i]),
      .fill_req_o       (fill_req[i]),
      .fill_done_i      (fill_done[i]),
      .load_req_o       (load_req[i]),
      .load_sent_i      (load_sent[i]),
      .load_data_i      (load_done[i]),
      .err_overflow_o   (err_overflow[i]),
      .err_unexpected_o (err_unexpected[i])
    );
  end

  assign view_o = view;

  // ---------------------------------------------------------------------------
  // Allocation: the core port takes the lowest free entry, eviction the highest
  // ---------------------------------------------------------------------------
  logic any_free;
  logic two_free;
  entry_idx_t low_free;
  entry_idx_t high_free;
  logic turn_q;
  logic active_q;
  logic alloc_fire;
  logic collect_fire;
  logic collect_busy;
  logic collect_dropped;

  always_comb begin
    low_free  = '0;
    high_free = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (free[i]) begin
        low_free = entry_idx_t'(i);
      end
    end
    for (int i = 0; i < Entries; i++) begin
      if (free[i]) begin
        high_free = entry_idx_t'(i);
      end
    end
  end

  assign any_free = |free;
  assign two_free = |(free & (free - 1'b1));

  // A COLLECT waits while a request for its line is in the snoop pipeline,
  // because that request decides from the victim entry and not from the MSHR.
  // One whose victim a snoop claimed meanwhile is taken and dropped.
  always_comb begin
    collect_busy = 1'b0;
    for (int r = 0; r < MaxRings; r++) begin
      for (int s = 0; s < SnoopStages; s++) begin
        collect_busy |= busy_i[r][s].valid && busy_i[r][s].addr == collect_i.addr;
      end
    end
    collect_dropped = 1'b0;
    for (int v = 0; v < CFG.VICTIMS; v++) begin
      if (collect_i.victim == victim_idx_t'(v)) begin
        collect_dropped = collect_valid_i && !victim_view_i[v].unsent;
      end
    end
  end

  // With one entry left the two sides take turns; nothing is taken in reset
  assign alloc_ready_o = active_q && (two_free || (any_free && !turn_q));
  assign collect_ready_o = active_q &&
      (collect_dropped || (!collect_busy && (two_free || (any_free && turn_q))));
  assign alloc_fire = alloc_valid_i && alloc_ready_o;
  assign collect_fire = collect_valid_i && collect_ready_o && !collect_dropped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q   <= 1'b0;
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
      if (any_free && !two_free) begin
        turn_q <= !turn_q;
      end
    end
  end

  // A freed entry whose request is still on the ring holds back a new
  // request for its line, so that an own request coming back is never
  // credited to the wrong entry
  always_comb begin
    alloc_en           = '0;
    alloc_from_collect = '0;
    if (alloc_fire) begin
      alloc_en[low_free] = 1'b1;
    end
    if (collect_fire) begin
      alloc_en[high_free] = 1'b1;
      alloc_from_collect[high_free] = 1'b1;
    end
  end

  always_comb begin
    alloc_blocked   = 1'b0;
    alloc_blocker   = '0;
    collect_blocked = 1'b0;
    collect_blocker = '0;
    for (int i = 0; i < Entries; i++) begin
      if (in_flight[i] && addr_of[i] == alloc_i.addr) begin
        alloc_blocked = 1'b1;
        alloc_blocker = entry_idx_t'(i);
      end
      if (in_flight[i] && addr_of[i] == collect_i.addr) begin
        collect_blocked = 1'b1;
        collect_blocker = entry_idx_t'(i);
      end
    end
  end

  // Merge into the entry the core port names
  entry_idx_t merge_idx;

  assign merge_idx = entry_idx_t'(merge_i.idx);
  assign merge_ready_o = active_q && 32'(merge_i.idx) < Entries && view[merge_idx].mergeable;

  always_comb begin
    merge_en = '0;
    if (merge_valid_i && merge_ready_o) begin
      merge_en[merge_idx] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Fill buffers, one line per entry in flops, because two data takes and a
  // line load can land in the same cycle
  // ---------------------------------------------------------------------------
  line_data_t buffer_q[Entries];
  logic load_busy_q;
  entry_idx_t load_idx_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Entries; i++) begin
      if (take_data_i[0].valid && take_data_i[0].has_data && 32'(take_data_i[0].idx) == i) begin
        buffer_q[i] <= take_data_i[0].data;
      end else if (take_data_i[1].valid && take_data_i[1].has_data &&
                   32'(take_data_i[1].idx) == i) begin
        buffer_q[i] <= take_data_i[1].data;
      end else if (load_data_valid_i && load_busy_q && 32'(load_idx_q) == i) begin
        buffer_q[i] <= load_data_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hold behind queued data (local order). An entry waiting to inject first
  // flips its group's epoch in the outbound queue, as soon as the other epoch
  // is empty, and then waits for the old epoch to empty. From the flip on it
  // also counts the data messages of its own line queued after the flip. The
  // request may leave while its group has no data message at all, or once the
  // old epoch was seen empty and its own count is zero.
  // ---------------------------------------------------------------------------
  localparam int unsigned OwnBits = $clog2(CFG.RSP_QUEUE_DEPTH + 1);

  entry_mask_t waiting;
  entry_mask_t flipped_q;
  entry_mask_t flipped_d;
  entry_mask_t drained_q;
  entry_mask_t drained_d;
  entry_mask_t wait_epoch_q;
  entry_mask_t wait_epoch_d;
  entry_mask_t hold_q;
  entry_mask_t hold_d;
  entry_mask_t own_push;
  entry_mask_t own_left;
  logic [Entries-1:0][OwnBits-1:0] own_q;
  logic [Entries-1:0][OwnBits-1:0] own_d;
  queued_group_t [Entries-1:0] group_of;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      // The injection reads the queued bits, per ring
      /* verilator lint_off UNUSEDSIGNAL */
      queued_view_t queue;
      /* verilator lint_on UNUSEDSIGNAL */
      queued_push_t push;
      queue = queued_i[ring_of[i]];
      push = queued_push_i[ring_of[i]];
      group_of[i] = queued_group(addr_of[i]);
      waiting[i] = view[i].valid && !view[i].outstanding;

      // A departure counts only if its push was counted: it left from the new
      // epoch, or after the old one was seen empty
      own_push[i] = push.valid && push.addr == addr_of[i];
      own_left[i] = queue.left.valid && queue.left.addr == addr_of[i] &&
          (queue.left.epoch != wait_epoch_q[i] || drained_q[i]);

      flipped_d[i] = flipped_q[i];
      drained_d[i] = drained_q[i];
      wait_epoch_d[i] = wait_epoch_q[i];
      own_d[i] = own_q[i];
      if (!waiting[i]) begin
        flipped_d[i] = 1'b0;
        drained_d[i] = 1'b0;
        own_d[i] = '0;
      end else if (!flipped_q[i]) begin
        if (queue.empty[!queue.epoch[group_of[i]]][group_of[i]]) begin
          flipped_d[i] = 1'b1;
          wait_epoch_d[i] = queue.epoch[group_of[i]];
        end
      end else begin
        drained_d[i] = drained_q[i] || queue.empty[wait_epoch_q[i]][group_of[i]];
        own_d[i] = own_q[i] + OwnBits'(own_push[i]) - OwnBits'(own_left[i]);
      end
      hold_d[i] = !flipped_d[i] || !drained_d[i] || own_d[i] != '0;
    end
  end

  always_comb begin
    flip_o = '0;
    for (int i = 0; i < Entries; i++) begin
      if (waiting[i] && !flipped_q[i]) begin
        flip_o[ring_of[i]][group_of[i]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flipped_q    <= '0;
      drained_q    <= '0;
      wait_epoch_q <= '0;
      own_q        <= '0;
      hold_q       <= '1;
    end else begin
      flipped_q    <= flipped_d;
      drained_q    <= drained_d;
      wait_epoch_q <= wait_epoch_d;
      own_q        <= own_d;
      hold_q       <= hold_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Request injection, per ring
  // ---------------------------------------------------------------------------
  // Entries see only the registered snoop stages. Snoop stage 0 is this
  // cycle's ring input, so it is compared once, with the winner of each port.
  function automatic logic in_stage0(busy_line_t stage0, line_addr_t addr);
    return stage0.valid && stage0.addr == addr;
  endfunction

  // Each entry's line against stage 0 of its own ring, beside the arbiters
  // rather than behind the multiplexers of their picks
  entry_mask_t stage0_hit;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      stage0_hit[i] = in_stage0(busy_i[ring_of[i]][0], addr_of[i]);
    end
  end

  logic [Rings-1:0] inject_valid;
  entry_idx_t [Rings-1:0] inject_idx;

  for (genvar r = 0; r < Rings; r++) begin : g_inject
    entry_mask_t behind_data;
    entry_mask_t req;
    logic pick_valid;
    logic valid;
    entry_idx_t idx;
    entry_mask_t onehot;

    assign inject_valid[r] = valid;
    assign inject_idx[r] = idx;

    // Only entries of this ring ask here, so this ring's queue view serves them all
    always_comb begin
      for (int i = 0; i < Entries; i++) begin
        behind_data[i] = queued_i[r].queued[group_of[i]] && hold_q[i];
      end
    end

    assign req = inject_req & ~behind_data & ((r == 0) ? ~ring_of : ring_of);

    tst_mshr_arbiter #(
      .CFG(CFG)
    ) u_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req),
      .advance_i(valid && req_inject_ready_i[r]),
      .valid_o  (pick_valid),
      .idx_o    (idx),
      .onehot_o (onehot)
    );

    assign valid = pick_valid && (onehot & stage0_hit) == '0;
    assign req_inject_valid_o[r] = valid;

    always_comb begin
      mshr_view_t picked;
      req_inject_o[r] = '0;
      picked = '0;
      for (int i = 0; i < Entries; i++) begin
        if (onehot[i]) begin
          req_inject_o[r].addr |= addr_of[i];
          picked |= view[i];
        end
      end
      req_inject_o[r].valid  = valid;
      req_inject_o[r].kind   = picked.kind;
      req_inject_o[r].source = stop_id_i;
    end
  end

  always_comb begin
    inject_done = '0;
    for (int r = 0; r < Rings; r++) begin
      if (inject_valid[r] && req_inject_ready_i[r]) begin
        inject_done[inject_idx[r]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outbound pushes and tag writes. The tag winner goes first on its ring's
  // push port when it also sends a message. Every offer is raised only in a
  // cycle where it is taken, so nothing is withdrawn, and a hand-on's pair
  // happens in one cycle.
  // ---------------------------------------------------------------------------
  logic tag_valid;
  entry_idx_t tag_idx;
  entry_mask_t tag_onehot;
  out_desc_t tag_out;
  logic tag_stage0;
  logic tag_push;
  logic tag_ring;
  logic tag_fire;
  logic [Rings-1:0] out_fire;
  logic [Rings-1:0] handon_here;
  logic [Rings-1:0] fwd_valid;
  entry_idx_t [Rings-1:0] fwd_idx;

  tst_mshr_arbiter #(
    .CFG(CFG)
  ) u_tag_arbiter (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (tag_req),
    .advance_i(tag_fire),
    .valid_o  (tag_valid),
    .idx_o    (tag_idx),
    .onehot_o (tag_onehot)
  );

  assign tag_push = push_req[tag_idx];
  assign tag_ring = ring_of[tag_idx];
  assign tag_stage0 = (tag_onehot & stage0_hit) != '0;

  always_comb begin
    tag_out = '0;
    tag_upd_o = '0;
    for (int i = 0; i < Entries; i++) begin
      if (tag_onehot[i]) begin
        tag_out |= push_desc[i];
        tag_upd_o |= tag_desc[i];
      end
    end
  end

  // The tag winner's push and the forward winner's are selected apart and
  // joined last, so that the hand-on decision is not behind a wide select
  for (genvar r = 0; r < Rings; r++) begin : g_out
    entry_mask_t req;
    entry_mask_t onehot;
    out_desc_t fwd_out;
    logic fwd_stage0;

    assign req = push_req & ~tag_req & ((r == 0) ? ~ring_of : ring_of);

    tst_mshr_arbiter #(
      .CFG(CFG)
    ) u_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req),
      .advance_i(out_fire[r] && !handon_here[r]),
      .valid_o  (fwd_valid[r]),
      .idx_o    (fwd_idx[r]),
      .onehot_o (onehot)
    );

    always_comb begin
      fwd_out = '0;
      for (int i = 0; i < Entries; i++) begin
        if (onehot[i]) begin
          fwd_out |= push_desc[i];
        end
      end
    end

    assign fwd_stage0 = (onehot & stage0_hit) != '0;
    assign handon_here[r] = tag_valid && (tag_onehot & push_req & ((r == 0) ? ~ring_of : ring_of)) != '0;
    assign out_o[r] = handon_here[r] ? tag_out : fwd_out;
    // A hand-on's push takes the terms of its tag write from this ring alone,
    // which keeps the other ring's ready and stage 0 off this ring's push
    assign out_valid_o[r] = (handon_here[r] ? tag_upd_ready_i && !tag_stage0 : fwd_valid[r] && !fwd_stage0) &&
        out_ready_i[r];
    assign out_fire[r] = out_valid_o[r] && out_ready_i[r];
  end

  assign tag_upd_valid_o = tag_valid && tag_upd_ready_i && !tag_stage0 &&
      (!tag_push || out_ready_i[tag_ring]);
  assign tag_fire = tag_upd_valid_o && tag_upd_ready_i;

  always_comb begin
    out_done = '0;
    if (tag_fire) begin
      out_done[tag_idx] = 1'b1;
    end
    for (int r = 0; r < Rings; r++) begin
      if (out_fire[r] && !handon_here[r]) begin
        out_done[fwd_idx[r]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // L1 responses and probes
  // ---------------------------------------------------------------------------
  entry_mask_t rsp_select;
  line_data_t rsp_line;
  entry_idx_t probe_idx;

  always_comb begin
    rsp_line = '0;
    rsp_addr_o = '0;
    for (int i = 0; i < Entries; i++) begin
      if (rsp_select[i]) begin
        rsp_line |= buffer_q[i];
        rsp_addr_o |= addr_of[i];
      end
    end
  end

  tst_mshr_l1 #(
    .CFG       (CFG),
    .core_rsp_t(core_rsp_t)
  ) u_l1 (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .rsp_req_i        (rsp_req),
    .rsp_id_i         (rsp_id),
    .rsp_grant_i      (rsp_grant),
    .rsp_has_data_i   (rsp_has_data),
    .rsp_select_o     (rsp_select),
    .rsp_line_i       (rsp_line),
    .rsp_valid_o      (rsp_valid_o),
    .rsp_o            (rsp_o),
    .rsp_ready_i      (rsp_ready_i),
    .rsp_done_o       (rsp_done),
    .rsp_done_grant_o (rsp_done_grant),
    .probe_req_i      (probe_req),
    .probe_kind_i     (probe_kind),
    .probe_valid_o    (probe_valid_o),
    .probe_idx_o      (probe_idx),
    .probe_kind_o     (probe_o.kind),
    .probe_ready_i    (probe_ready_i),
    .probe_done_i     (probe_done_i.valid),
    .probe_done_idx_i (entry_idx_t'(probe_done_i.tag)),
    .probe_locked_o   (probe_locked),
    .probe_sent_o     (probe_sent),
    .probe_done_o     (probe_done),
    .probe_done_kind_o(probe_done_kind)
  );

  assign probe_o.addr = addr_of[probe_idx];
  assign probe_o.way  = view[probe_idx].way;
  assign probe_o.tag  = probe_tag_t'(probe_idx);

  // ---------------------------------------------------------------------------
  // Fills into the data array
  // ---------------------------------------------------------------------------
  logic fill_pick_valid;
  entry_idx_t fill_pick;
  entry_mask_t fill_onehot;
  entry_mask_t fill_select;
  logic fill_lock_q;
  entry_idx_t fill_idx_q;
  entry_idx_t fill_idx;
  logic fill_fire;

  // A fill waits until the victim that last held its way has been captured,
  // because the probe's dirty data and the capture both use that way
  localparam int unsigned SetBits = $clog2(CFG.SETS);
  entry_mask_t fill_blocked;

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      fill_blocked[i] = 1'b0;
      for (int unsigned v = 0; v < CFG.VICTIMS; v++) begin
        if (victim_view_i[v].valid && !victim_view_i[v].prepared &&
            victim_view_i[v].way == view[i].way &&
            victim_view_i[v].addr[SetBits-1:0] == addr_of[i][SetBits-1:0]) begin
          fill_blocked[i] = 1'b1;
        end
      end
    end
  end

  tst_mshr_arbiter #(
    .CFG(CFG)
  ) u_fill_arbiter (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (fill_req & ~fill_blocked),
    .advance_i(fill_pick_valid && !fill_lock_q),
    .valid_o  (fill_pick_valid),
    .idx_o    (fill_pick),
    .onehot_o (fill_onehot)
  );

  assign fill_idx     = fill_lock_q ? fill_idx_q : fill_pick;
  assign fill_select  = fill_lock_q ? entry_mask_t'(1) << fill_idx_q : fill_onehot;
  assign fill_valid_o = fill_lock_q || fill_pick_valid;
  assign fill_fire    = fill_valid_o && fill_ready_i;

  always_comb begin
    mshr_view_t picked;
    fill_o = '0;
    picked = '0;
    for (int i = 0; i < Entries; i++) begin
      if (fill_select[i]) begin
        fill_o.addr |= addr_of[i];
        fill_o.data |= buffer_q[i];
        picked |= view[i];
      end
    end
    fill_o.way = picked.way;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_lock_q <= 1'b0;
      fill_idx_q  <= '0;
    end else begin
      fill_lock_q <= fill_valid_o && !fill_ready_i;
      fill_idx_q  <= fill_idx;
    end
  end

  always_comb begin
    fill_done = '0;
    if (fill_fire) begin
      fill_done[fill_idx] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Line loads from the data array, one at a time
  // ---------------------------------------------------------------------------
  logic load_pick_valid;
  entry_idx_t load_pick;
  entry_mask_t load_onehot;
  entry_mask_t load_select;
  logic load_lock_q;
  entry_idx_t load_lock_idx_q;
  entry_idx_t load_idx;
  logic load_fire;

  tst_mshr_arbiter #(
    .CFG(CFG)
  ) u_load_arbiter (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (load_req),
    .advance_i(load_pick_valid && !load_lock_q && !load_busy_q),
    .valid_o  (load_pick_valid),
    .idx_o    (load_pick),
    .onehot_o (load_onehot)
  );

  assign load_idx     = load_lock_q ? load_lock_idx_q : load_pick;
  assign load_select  = load_lock_q ? entry_mask_t'(1) << load_lock_idx_q : load_onehot;
  assign load_valid_o = load_lock_q || (load_pick_valid && !load_busy_q);
  assign load_fire    = load_valid_o && load_ready_i;

  always_comb begin
    mshr_view_t picked;
    load_o = '0;
    picked = '0;
    for (int i = 0; i < Entries; i++) begin
      if (load_select[i]) begin
        load_o.addr |= addr_of[i];
        picked |= view[i];
      end
    end
    load_o.way = picked.way;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_lock_q     <= 1'b0;
      load_lock_idx_q <= '0;
      load_busy_q     <= 1'b0;
      load_idx_q      <= '0;
    end else begin
      load_lock_q     <= load_valid_o && !load_ready_i;
      load_lock_idx_q <= load_idx;
      if (load_fire) begin
        load_busy_q <= 1'b1;
        load_idx_q  <= load_idx;
      end else if (load_data_valid_i) begin
        load_busy_q <= 1'b0;
      end
    end
  end

  always_comb begin
    load_sent = '0;
    load_done = '0;
    if (load_fire) begin
      load_sent[load_idx] = 1'b1;
    end
    if (load_data_valid_i && load_busy_q) begin
      load_done[load_idx_q] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Errors and events, registered
  // ---------------------------------------------------------------------------
  mshr_take_t [2*Rings-1:0] takes;
  logic [2*Rings-1:0] stray;
  error_event_t overflow_event;
  error_event_t unexpected_event;
  error_event_t error_d;
  error_event_t error_q;
  event_pulses_t events_q;
  logic [ForwardOwedBits-1:0] forward_owed_q;
  logic [ForwardOwedBits-1:0] forward_owed_d;

  // Takes in capture order, token before data and ring 0 first. A take past
  // the last entry or on the wrong ring reaches no entry's checks.
  always_comb begin
    for (int r = 0; r < Rings; r++) begin
      takes[2*r]   = take_tok_i[r];
      takes[2*r+1] = take_data_i[r];
    end
    for (int t = 0; t < 2 * Rings; t++) begin
      stray[t] = takes[t].valid &&
          (32'(takes[t].idx) >= Entries || 32'(ring_of[entry_idx_t'(takes[t].idx)]) != t / 2);
    end
  end

  // Each kind takes the address of the first take that raised it
  always_comb begin
    overflow_event   = '0;
    unexpected_event = '0;
    if (err_overflow != '0) begin
      overflow_event.kinds = error_bit(ERR_MERGE_OVERFLOW);
    end
    if (err_unexpected != '0 || stray != '0) begin
      unexpected_event.kinds = error_bit(ERR_UNEXPECTED_MESSAGE);
    end
    for (int t = 2 * Rings - 1; t >= 0; t--) begin
      if (takes[t].valid && stray[t]) begin
        unexpected_event.addr = '0;
      end else if (takes[t].valid) begin
        if (err_overflow[entry_idx_t'(takes[t].idx)]) begin
          overflow_event.addr = addr_of[entry_idx_t'(takes[t].idx)];
        end
        if (err_unexpected[entry_idx_t'(takes[t].idx)]) begin
          unexpected_event.addr = addr_of[entry_idx_t'(takes[t].idx)];
        end
      end
    end
    error_d = error_merge(overflow_event, unexpected_event);
  end

  // Two rings can push in one cycle; the second forward is counted a cycle later
  always_comb begin
    forward_owed_d = forward_owed_q;
    for (int r = 0; r < Rings; r++) begin
      if (out_fire[r] && !(&forward_owed_d)) begin
        forward_owed_d = forward_owed_d + 1'b1;
      end
    end
    if (forward_owed_d != '0) begin
      forward_owed_d = forward_owed_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q        <= '0;
      events_q       <= '0;
      forward_owed_q <= '0;
    end else begin
      error_q          <= error_d;
      events_q         <= '0;
      events_q.miss    <= alloc_fire;
      events_q.collect <= collect_fire;
      events_q.forward <= forward_owed_q != '0 || |out_fire;
      forward_owed_q   <= forward_owed_d;
    end
  end

  assign error_o  = error_q;
  assign events_o = events_q;

`ifndef SYNTHESIS
  // Handshakes hold their payload until taken
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rsp_valid_o && !rsp_ready_i) |=> rsp_valid_o && $stable(
      rsp_o
  ) && $stable(
      rsp_addr_o
  ))
  else $error("tst_mshr_file: response changed before it was taken");
  a_probe_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (probe_valid_o && !probe_ready_i) |=> probe_valid_o && $stable(
      probe_o
  ))
  else $error("tst_mshr_file: probe changed before it was taken");
  a_fill_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fill_valid_o && !fill_ready_i) |=> fill_valid_o && $stable(
      fill_o.addr
  ) && $stable(
      fill_o.way
  ))
  else $error("tst_mshr_file: fill changed before it was taken");
  a_load_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (load_valid_o && !load_ready_i) |=> load_valid_o && $stable(
      load_o
  ))
  else $error("tst_mshr_file: line load changed before it was taken");

  // Data messages queued per line, from every push and departure the file
  // sees. A departure shows a cycle late, so it is taken off here at once.
  int unsigned data_queued[line_addr_t];
  logic [Rings-1:0] behind_own;

  // An associative array takes no nonblocking assignment
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_queued.delete();
    end else begin
      for (int r = 0; r < Rings; r++) begin
        logic pushed;
        logic same;
        line_addr_t pushed_addr;
        line_addr_t left_addr;
        pushed = queued_push_i[r].valid || (out_fire[r] && out_o[r].data_src != SRC_NONE);
        pushed_addr = queued_push_i[r].valid ? queued_push_i[r].addr : out_o[r].addr;
        left_addr = queued_i[r].left.addr;
        same = pushed && queued_i[r].left.valid && pushed_addr == left_addr;
        if (pushed && !same) begin
          data_queued[pushed_addr] = data_queued.exists(pushed_addr) ?
              data_queued[pushed_addr] + 1 : 1;
        end
        if (queued_i[r].left.valid && !same) begin
          if (data_queued.exists(left_addr) && data_queued[left_addr] > 1) begin
            data_queued[left_addr] = data_queued[left_addr] - 1;
          end else begin
            data_queued.delete(left_addr);
          end
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  always_comb begin
    for (int r = 0; r < Rings; r++) begin
      line_addr_t addr;
      addr = req_inject_o[r].addr;
      behind_own[r] = data_queued.exists(addr) &&
          !(data_queued[addr] == 1 && queued_i[r].left.valid && queued_i[r].left.addr == addr);
    end
  end

  // Local order: nothing leaves for a line in the snoop pipeline
  for (genvar r = 0; r < Rings; r++) begin : g_order_checks
    logic out_busy;
    logic inject_busy;
    always_comb begin
      out_busy    = 1'b0;
      inject_busy = 1'b0;
      for (int s = 0; s < SnoopStages; s++) begin
        out_busy = out_busy || (busy_i[r][s].valid && busy_i[r][s].addr == out_o[r].addr);
        inject_busy = inject_busy ||
            (busy_i[r][s].valid && busy_i[r][s].addr == req_inject_o[r].addr);
      end
    end
    a_out_not_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o[r] |-> !out_busy)
    else $error("tst_mshr_file: push on ring %0d for a busy line", r);
    a_inject_not_behind_data :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_inject_valid_o[r] |-> !behind_own[r])
    else
      $error(
          "tst_mshr_file: request on ring %0d for line %h behind a queued data message of its line",
          r,
          req_inject_o[r].addr
      );
    a_own_push_not_waiting :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire[r] && out_o[r].data_src != SRC_NONE |-> !(|(waiting & addr_eq(
        addr_of, out_o[r].addr
    ))))
    else
      $error("tst_mshr_file: data push for line %h while its entry waits to inject", out_o[r].addr);
    a_inject_not_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_inject_valid_o[r] |-> !inject_busy)
    else $error("tst_mshr_file: request on ring %0d for a busy line", r);
    a_out_on_own_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o[r] |-> 32'(line_ring(
        CFG, out_o[r].addr
    )) == r)
    else $error("tst_mshr_file: push on the wrong ring");
    a_back_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_back_i[r].valid |-> $countones(
        in_flight & ((r == 0) ? ~ring_of : ring_of) & addr_eq(addr_of, req_back_i[r].addr)
    ) == 1)
    else $error("tst_mshr_file: own request back on ring %0d matches no entry", r);
  end

  for (genvar i = 0; i < Entries; i++) begin : g_hold_checks
    a_own_count_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiting[i] && flipped_q[i] && own_left[i] && !own_push[i] |-> own_q[i] != '0)
    else
      $error("tst_mshr_file: entry %0d counted a departure of line %h it never saw", i, addr_of[i]);
    a_own_count_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiting[i] && flipped_q[i] && own_push[i] |-> !(&own_q[i]))
    else $error("tst_mshr_file: entry %0d own-line count overflows", i);
  end

  // One valid entry per line
  for (genvar i = 0; i < Entries; i++) begin : g_one_line_i
    for (genvar j = i + 1; j < Entries; j++) begin : g_one_line_j
      a_one_entry_per_line :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(view[i].valid && view[j].valid && addr_of[i] == addr_of[j]))
      else $error("tst_mshr_file: entries %0d and %0d hold one line", i, j);
    end
  end

  a_load_data_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_data_valid_i |-> load_busy_q)
  else $error("tst_mshr_file: line load data with no load outstanding");
  a_out_taken_when_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_valid_o & ~out_ready_i) == '0 && (!tag_upd_valid_o || tag_upd_ready_i))
  else $error("tst_mshr_file: push or tag write offered in a cycle where it is not taken");
  a_tag_pairs_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tag_fire && tag_push |-> out_fire[tag_ring])
  else $error("tst_mshr_file: tag write without its push");
  a_collect_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    collect_fire |-> collect_i.kind == ALLOC_COLLECT)
  else $error("tst_mshr_file: collect allocation of another kind");
  a_alloc_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_fire && collect_fire |-> low_free != high_free)
  else $error("tst_mshr_file: allocation and collect share an entry");
  a_alloc_new_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_fire |-> !(|(valid_mask(
      view
  ) & addr_eq(
      addr_of, alloc_i.addr
  ))))
  else $error("tst_mshr_file: allocation for a line that has an entry");
  a_collect_new_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) collect_fire |-> !(|(valid_mask(
      view
  ) & addr_eq(
      addr_of, collect_i.addr
  ))))
  else $error("tst_mshr_file: collect for a line that has an entry");

  // Assertion helpers take every value as an argument, so that they see sampled values
  function automatic entry_mask_t valid_mask(mshr_view_t [Entries-1:0] views);
    entry_mask_t mask;
    for (int i = 0; i < Entries; i++) begin
      mask[i] = views[i].valid;
    end
    return mask;
  endfunction

  function automatic entry_mask_t addr_eq(line_addr_t [Entries-1:0] addrs, line_addr_t addr);
    entry_mask_t eq;
    for (int i = 0; i < Entries; i++) begin
      eq[i] = addrs[i] == addr;
    end
    return eq;
  endfunction
`endif

endmodule
