// Eviction and token return.
// Each entry takes one victim from the core port, writes its way invalid in
// the tags, back-invalidates the L1 and captures the line when it holds P,
// and is then prepared. A prepared entry that no snoop has claimed sends its
// tokens home (with P and the line when it holds all 16) or, holding P with
// fewer than 16, hands them to a COLLECT in the MSHR file. An offer is raised
// only while its line is out of the snoop pipeline and held until taken; the
// taker waits while the line is busy and drops an offer whose entry a snoop
// has claimed meanwhile. A handed entry is still answered from until its
// COLLECT is injected. It frees once its buffered line is no longer read by
// any message.
module tst_evict #(
  parameter tst_pkg::tst_cfg_t CFG        = tst_pkg::TstCfgDefault,
  parameter type               ring_req_t = tst_pkg::ring_req_t
) (
  input logic              clk_i,
  input logic              rst_ni,
  input tst_pkg::stop_id_t stop_id_i,

  input  logic                                    victim_valid_i,
  input  tst_pkg::victim_req_t                    victim_i,
  output logic                                    victim_ready_o,
  output tst_pkg::victim_view_t [CFG.VICTIMS-1:0] view_o,

  input tst_pkg::victim_event_t [tst_pkg::MaxRings-1:0]                           claim_i,
  input tst_pkg::victim_event_t [tst_pkg::MaxRings-1:0]                           release_i,
  input tst_pkg::busy_line_t    [tst_pkg::MaxRings-1:0][tst_pkg::SnoopStages-1:0] busy_i,

  output logic                 probe_valid_o,
  output tst_pkg::probe_req_t  probe_o,
  input  logic                 probe_ready_i,
  input  tst_pkg::probe_done_t probe_done_i,

  output logic                     capture_valid_o,
  output tst_pkg::victim_capture_t capture_o,
  input  logic                     capture_ready_i,
  input  tst_pkg::victim_event_t   capture_done_i,

  output logic                 tag_upd_valid_o,
  output tst_pkg::tag_update_t tag_upd_o,
  input  logic                 tag_upd_ready_i,

  output logic               [tst_pkg::MaxRings-1:0] out_valid_o,
  output tst_pkg::out_desc_t [tst_pkg::MaxRings-1:0] out_o,
  input  logic               [tst_pkg::MaxRings-1:0] out_ready_i,

  output logic                 collect_valid_o,
  output tst_pkg::mshr_alloc_t collect_o,
  input  logic                 collect_ready_i,

  input logic      [tst_pkg::MaxRings-1:0] req_inject_valid_i,
  input ring_req_t [tst_pkg::MaxRings-1:0] req_inject_i,
  input logic      [tst_pkg::MaxRings-1:0] req_inject_ready_i,

  output tst_pkg::error_event_t  error_o,
  output tst_pkg::event_pulses_t events_o
);

  import tst_pkg::*;

  localparam int unsigned Entries = CFG.VICTIMS;

  typedef struct packed {
    logic        valid;
    line_addr_t  addr;
    way_idx_t    way;
    line_state_t state;
    logic        invalidated;
    logic        probe_wanted;
    logic        probe_wait;
    logic        capture_wanted;
    logic        capture_wait;
    logic        handed;
    logic        sent;
    logic        claimed;
    logic        release_wait;
  } entry_t;

  // Lowest set bit of an entry mask
  function automatic logic [VictimIdxBits:0] first_entry(logic [Entries-1:0] mask);
    logic [VictimIdxBits:0] result;
    result = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (mask[i]) begin
        result = {1'b1, victim_idx_t'(i)};
      end
    end
    return result;
  endfunction

  logic ready_en_q;
  entry_t [Entries-1:0] entry_q;

  // Requests shown and not yet taken keep their entry, so the payload holds
  logic inval_held_q;
  victim_idx_t inval_held_idx_q;
  logic probe_held_q;
  victim_idx_t probe_held_idx_q;
  logic capture_held_q;
  victim_idx_t capture_held_idx_q;
  logic collect_held_q;
  victim_idx_t collect_held_idx_q;
  logic [MaxRings-1:0] out_held_q;
  victim_idx_t [MaxRings-1:0] out_held_idx_q;

  logic [Entries-1:0] prepared;
  logic [Entries-1:0] line_busy;
  logic [Entries-1:0] ready_to_send;
  logic [Entries-1:0] all_tokens;
  logic [Entries-1:0] holds_prio;
  logic [Entries-1:0] free_now;
  logic [Entries-1:0] on_offer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
    end
  end


  // Per-entry status
  // Stage 0 is the ring's arrival cycle, so it is left out of the busy check
  // here and only the takers compare against it. An offer raised beside a
  // request for its line then waits, and is dropped if that request claims it.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      prepared[i] = entry_q[i].valid && entry_q[i].invalidated && !entry_q[i].probe_wanted &&
          !entry_q[i].probe_wait && !entry_q[i].capture_wanted && !entry_q[i].capture_wait;
      line_busy[i] = 1'b0;
      for (int r = 0; r < MaxRings; r++) begin
        for (int s = 1; s < SnoopStages; s++) begin
          line_busy[i] |= busy_i[r][s].valid && busy_i[r][s].addr == entry_q[i].addr;
        end
      end
      holds_prio[i] = entry_q[i].state.prio;
      all_tokens[i] = holds_prio[i] && 32'(entry_q[i].state.tokens) == TokensPerLine;
      ready_to_send[i] = prepared[i] && !entry_q[i].handed && !entry_q[i].sent &&
          !entry_q[i].claimed && !line_busy[i];
      free_now[i] = prepared[i] && (entry_q[i].sent || entry_q[i].claimed) &&
          !entry_q[i].release_wait && !on_offer[i];
    end
  end

  // Taking a victim into the lowest free entry
  logic [VictimIdxBits:0] free_pick;
  logic take;
  victim_idx_t take_idx;
  logic [Entries-1:0] entry_valid;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      entry_valid[i] = entry_q[i].valid;
    end
  end

  assign free_pick = first_entry(~entry_valid);
  assign victim_ready_o = ready_en_q && free_pick[VictimIdxBits];
  assign take = victim_valid_i && victim_ready_o;
  assign take_idx = free_pick[VictimIdxBits-1:0];

  // Tag invalidation, tag kept
  logic [VictimIdxBits:0] inval_pick;
  logic [Entries-1:0] inval_wanted;
  victim_idx_t inval_idx;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      inval_wanted[i] = entry_q[i].valid && !entry_q[i].invalidated;
    end
  end

  assign inval_pick = first_entry(inval_wanted);
  assign inval_idx = inval_held_q ? inval_held_idx_q : inval_pick[VictimIdxBits-1:0];
  assign tag_upd_valid_o = inval_held_q || inval_pick[VictimIdxBits];

  always_comb begin
    tag_upd_o = '0;
    tag_upd_o.addr = entry_q[inval_idx].addr;
    tag_upd_o.way = entry_q[inval_idx].way;
    tag_upd_o.mask.tokens = 1'b1;
    tag_upd_o.mask.prio = 1'b1;
  end

  // Back-invalidation, tagged with the entry
  logic [VictimIdxBits:0] probe_pick;
  logic [Entries-1:0] probe_wanted;
  victim_idx_t probe_idx;
  victim_idx_t done_idx;
  logic done_expected;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      probe_wanted[i] = entry_q[i].valid && entry_q[i].probe_wanted;
    end
  end

  assign probe_pick = first_entry(probe_wanted);
  assign probe_idx = probe_held_q ? probe_held_idx_q : probe_pick[VictimIdxBits-1:0];
  assign probe_valid_o = probe_held_q || probe_pick[VictimIdxBits];
  assign probe_o.addr = entry_q[probe_idx].addr;
  assign probe_o.way = entry_q[probe_idx].way;
  assign probe_o.kind = PROBE_INVALIDATE;
  assign probe_o.tag = probe_tag_t'(probe_idx);
  assign done_idx = victim_idx_t'(probe_done_i.tag);
  assign done_expected = entry_q[done_idx].valid && entry_q[done_idx].probe_wait &&
      (probe_done_i.tag >> VictimIdxBits) == '0;

  // Capture once the L1's copy is back in the array
  logic [VictimIdxBits:0] capture_pick;
  logic [Entries-1:0] capture_wanted;
  victim_idx_t capture_idx;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      capture_wanted[i] = entry_q[i].valid && entry_q[i].capture_wanted &&
          !entry_q[i].probe_wanted && !entry_q[i].probe_wait;
    end
  end

  assign capture_pick = first_entry(capture_wanted);
  assign capture_idx = capture_held_q ? capture_held_idx_q : capture_pick[VictimIdxBits-1:0];
  assign capture_valid_o = capture_held_q || capture_pick[VictimIdxBits];
  assign capture_o.addr = entry_q[capture_idx].addr;
  assign capture_o.way = entry_q[capture_idx].way;
  assign capture_o.victim = capture_idx;

  // Token and data messages home, one per ring
  logic [MaxRings-1:0][VictimIdxBits:0] out_pick;
  logic [MaxRings-1:0][Entries-1:0] out_wanted;
  victim_idx_t [MaxRings-1:0] out_idx;

  always_comb begin
    for (int r = 0; r < MaxRings; r++) begin
      for (int i = 0; i < Entries; i++) begin
        out_wanted[r][i] = ready_to_send[i] && (all_tokens[i] || !holds_prio[i]) &&
            (line_ring(CFG, entry_q[i].addr) == 1'(r));
      end
      out_pick[r] = first_entry(out_wanted[r]);
      out_idx[r]  = out_held_q[r] ? out_held_idx_q[r] : out_pick[r][VictimIdxBits-1:0];
    end
  end

  always_comb begin
    for (int r = 0; r < MaxRings; r++) begin
      victim_idx_t idx;
      idx = out_idx[r];
      out_valid_o[r] = out_held_q[r] || out_pick[r][VictimIdxBits];
      out_o[r] = '0;
      out_o[r].addr = entry_q[idx].addr;
      out_o[r].dest = line_home(CFG, entry_q[idx].addr);
      out_o[r].fdest = line_home(CFG, entry_q[idx].addr);
      out_o[r].way = entry_q[idx].way;
      out_o[r].victim = idx;
      out_o[r].tokens = entry_q[idx].state.tokens;
      if (entry_q[idx].state.prio) begin
        out_o[r].prio = 1'b1;
        out_o[r].dirty = entry_q[idx].state.dirty;
        out_o[r].data_src = SRC_VICTIM;
      end else begin
        out_o[r].data_src = SRC_NONE;
      end
    end
  end

  // COLLECT for a victim holding P with fewer than 16 tokens
  logic [VictimIdxBits:0] collect_pick;
  logic [Entries-1:0] collect_wanted;
  victim_idx_t collect_idx;
  logic collect_keep;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      collect_wanted[i] = ready_to_send[i] && holds_prio[i] && !all_tokens[i];
    end
  end

  assign collect_pick = first_entry(collect_wanted);
  assign collect_keep = collect_held_q;
  assign collect_idx = collect_keep ? collect_held_idx_q : collect_pick[VictimIdxBits-1:0];
  assign collect_valid_o = collect_keep || collect_pick[VictimIdxBits];

  always_comb begin
    collect_o = '0;
    collect_o.kind = ALLOC_COLLECT;
    collect_o.addr = entry_q[collect_idx].addr;
    collect_o.way = entry_q[collect_idx].way;
    collect_o.state = entry_q[collect_idx].state;
    collect_o.victim = collect_idx;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_held_q <= 1'b0;
      inval_held_idx_q <= '0;
      probe_held_q <= 1'b0;
      probe_held_idx_q <= '0;
      capture_held_q <= 1'b0;
      capture_held_idx_q <= '0;
      collect_held_q <= 1'b0;
      collect_held_idx_q <= '0;
      out_held_q <= '0;
      out_held_idx_q <= '0;
    end else begin
      inval_held_q <= tag_upd_valid_o && !tag_upd_ready_i;
      inval_held_idx_q <= inval_idx;
      probe_held_q <= probe_valid_o && !probe_ready_i;
      probe_held_idx_q <= probe_idx;
      capture_held_q <= capture_valid_o && !capture_ready_i;
      capture_held_idx_q <= capture_idx;
      collect_held_q <= collect_valid_o && !collect_ready_i;
      collect_held_idx_q <= collect_idx;
      out_held_q <= out_valid_o & ~out_ready_i;
      out_held_idx_q <= out_idx;
    end
  end

  // An entry on offer stays until the offer is taken, so the payload holds
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      on_offer[i] = collect_held_q && collect_held_idx_q == victim_idx_t'(i);
      for (int r = 0; r < MaxRings; r++) begin
        on_offer[i] |= out_held_q[r] && out_held_idx_q[r] == victim_idx_t'(i);
      end
    end
  end

  // A handed COLLECT leaves with the stop's injection of its line. Until then
  // a request that passes is answered from the entry, and the MSHR drops the
  // COLLECT because nothing is left to collect.
  logic [Entries-1:0] collect_left;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      collect_left[i] = 1'b0;
      for (int r = 0; r < MaxRings; r++) begin
        collect_left[i] |= req_inject_valid_i[r] && req_inject_ready_i[r] &&
            req_inject_i[r].kind == REQ_COLLECT && req_inject_i[r].addr == entry_q[i].addr;
      end
      collect_left[i] &= entry_q[i].valid && entry_q[i].handed && !entry_q[i].sent &&
          !entry_q[i].claimed;
    end
  end

  // Entry checks, the first failing one keeps its address
  error_event_t error_d;

  always_comb begin
    error_d = '0;
    if (probe_done_i.valid && !done_expected) begin
      error_d = error_of(ERR_UNEXPECTED_MESSAGE, '0);
    end
    if (capture_done_i.valid && !entry_q[capture_done_i.idx].capture_wait) begin
      error_d =
          error_merge(error_d, error_of(ERR_UNEXPECTED_MESSAGE, entry_q[capture_done_i.idx].addr));
    end
    for (int r = 0; r < MaxRings; r++) begin
      victim_idx_t claimed;
      victim_idx_t released;
      claimed  = claim_i[r].idx;
      released = release_i[r].idx;
      if (claim_i[r].valid &&
          !(entry_q[claimed].valid && !entry_q[claimed].sent && !entry_q[claimed].claimed)) begin
        error_d = error_merge(error_d, error_of(ERR_UNEXPECTED_MESSAGE, entry_q[claimed].addr));
      end
      if (release_i[r].valid && !(entry_q[released].valid && entry_q[released].release_wait)) begin
        error_d = error_merge(error_d, error_of(ERR_UNEXPECTED_MESSAGE, entry_q[released].addr));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      error_o <= '0;
    end else begin
      error_o <= error_d;

      for (int i = 0; i < Entries; i++) begin
        if (free_now[i]) begin
          entry_q[i].valid <= 1'b0;
        end
      end

      if (take) begin
        entry_q[take_idx] <= '{
            valid: 1'b1,
            addr: victim_i.addr,
            way: victim_i.way,
            state: victim_i.state,
            invalidated: 1'b0,
            probe_wanted: victim_i.state.l1_present,
            probe_wait: 1'b0,
            capture_wanted: victim_i.state.prio || victim_i.state.dirty,
            capture_wait: 1'b0,
            handed: 1'b0,
            sent: 1'b0,
            claimed: 1'b0,
            release_wait: 1'b0
        };
      end

      if (tag_upd_valid_o && tag_upd_ready_i) begin
        entry_q[inval_idx].invalidated <= 1'b1;
      end

      if (probe_valid_o && probe_ready_i) begin
        entry_q[probe_idx].probe_wanted <= 1'b0;
        entry_q[probe_idx].probe_wait <= 1'b1;
      end

      if (probe_done_i.valid && done_expected) begin
        entry_q[done_idx].probe_wait <= 1'b0;
        entry_q[done_idx].state.l1_present <= 1'b0;
        entry_q[done_idx].state.l1_unique <= 1'b0;
        if (probe_done_i.dirty) begin
          entry_q[done_idx].state.dirty <= 1'b1;
          entry_q[done_idx].capture_wanted <= 1'b1;
        end
      end

      if (capture_valid_o && capture_ready_i) begin
        entry_q[capture_idx].capture_wanted <= 1'b0;
        entry_q[capture_idx].capture_wait   <= 1'b1;
      end

      if (capture_done_i.valid) begin
        entry_q[capture_done_i.idx].capture_wait <= 1'b0;
      end

      // The taker drops an offer whose entry was claimed while it waited
      for (int r = 0; r < MaxRings; r++) begin
        if (out_valid_o[r] && out_ready_i[r] && !entry_q[out_idx[r]].claimed) begin
          entry_q[out_idx[r]].sent <= 1'b1;
          entry_q[out_idx[r]].release_wait <= out_o[r].data_src == SRC_VICTIM;
        end
      end

      if (collect_valid_o && collect_ready_i && !entry_q[collect_idx].claimed) begin
        entry_q[collect_idx].handed <= 1'b1;
        entry_q[collect_idx].release_wait <= 1'b1;
      end

      for (int i = 0; i < Entries; i++) begin
        if (collect_left[i]) begin
          entry_q[i].sent <= 1'b1;
        end
      end

      // Every claim holds the entry until its answer has left, also one
      // without P. That answer waits for the entry to be prepared, and an
      // entry freed in the same cycle would strand it with its tokens.
      for (int r = 0; r < MaxRings; r++) begin
        if (claim_i[r].valid) begin
          entry_q[claim_i[r].idx].claimed <= 1'b1;
          entry_q[claim_i[r].idx].release_wait <= 1'b1;
        end
      end

      for (int r = 0; r < MaxRings; r++) begin
        if (release_i[r].valid) begin
          entry_q[release_i[r].idx].release_wait <= 1'b0;
        end
      end
    end
  end

  // Registered view for the snoop engines and the core port
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      view_o[i].valid = entry_q[i].valid;
      view_o[i].unsent = entry_q[i].valid && !entry_q[i].sent && !entry_q[i].claimed;
      view_o[i].prepared = prepared[i];
      view_o[i].addr = entry_q[i].addr;
      view_o[i].way = entry_q[i].way;
      view_o[i].state = entry_q[i].state;
    end
  end

  always_comb begin
    events_o = '0;
    events_o.eviction = take;
  end

  // Victim messages go to the home stop, so the own stop ID is not needed, and
  // the L1's answer matters only for its dirty bit
  logic unused_inputs;
  assign unused_inputs = ^{stop_id_i, probe_done_i.had_copy};

`ifndef SYNTHESIS
  logic [Entries-1:0] out_send_mask;
  logic [Entries-1:0] collect_send_mask;
  logic [Entries-1:0] same_line;
  logic [Entries-1:0] line_in_pipe;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      line_in_pipe[i] = 1'b0;
      for (int r = 0; r < MaxRings; r++) begin
        for (int s = 0; s < SnoopStages; s++) begin
          line_in_pipe[i] |= busy_i[r][s].valid && busy_i[r][s].addr == entry_q[i].addr;
        end
      end
    end
  end

  always_comb begin
    out_send_mask = '0;
    collect_send_mask = '0;
    for (int r = 0; r < MaxRings; r++) begin
      if (out_valid_o[r] && out_ready_i[r] && !entry_q[out_idx[r]].claimed) begin
        out_send_mask[out_idx[r]] = 1'b1;
      end
    end
    if (collect_valid_o && collect_ready_i && !entry_q[collect_idx].claimed) begin
      collect_send_mask[collect_idx] = 1'b1;
    end
    for (int i = 0; i < Entries; i++) begin
      same_line[i] = entry_q[i].valid && !free_now[i] && entry_q[i].addr == victim_i.addr;
    end
  end

  a_victim_holds_tokens :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_valid_i |-> victim_i.state.tokens != 0 && 32'(victim_i.state.tokens) <= TokensPerLine)
  else $error("victim with a token count of %0d", victim_i.state.tokens);
  a_all_tokens_prio :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_valid_i && 32'(victim_i.state.tokens) == TokensPerLine |-> victim_i.state.prio)
  else $error("victim holds 16 tokens without P");
  a_no_line_twice :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> same_line == '0)
  else $error("line taken into two victim entries");
  a_send_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((out_send_mask | collect_send_mask) & line_in_pipe) == '0)
  else $error("victim sent while its line is in the snoop pipeline");
  a_send_prepared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((out_send_mask | collect_send_mask) & ~prepared) == '0)
  else $error("victim sent before it was prepared");
  a_claim_one_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(claim_i[0].valid && claim_i[1].valid && claim_i[0].idx == claim_i[1].idx))
  else $error("one victim claimed on both rings");
  a_probe_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (probe_valid_o && !probe_ready_i) |=> (probe_valid_o && $stable(
      probe_o
  )))
  else $error("probe request changed before it was accepted");
  a_capture_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (capture_valid_o && !capture_ready_i) |=> (capture_valid_o && $stable(
      capture_o
  )))
  else $error("capture request changed before it was accepted");
  a_tag_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tag_upd_valid_o && !tag_upd_ready_i) |=> (tag_upd_valid_o && $stable(
      tag_upd_o
  )))
  else $error("tag invalidation changed before it was accepted");
  a_collect_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (collect_valid_o && !collect_ready_i) |=> (collect_valid_o && $stable(
      collect_o
  )))
  else $error("COLLECT offer changed before it was accepted");

  for (genvar r = 0; r < MaxRings; r++) begin : g_out_check
    a_out_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (out_valid_o[r] && !out_ready_i[r]) |=> (out_valid_o[r] && $stable(
        out_o[r]
    )))
    else $error("home message on ring %0d changed before it was accepted", r);
  end

  logic [MaxRings-1:0] collect_injected;
  logic [MaxRings-1:0][Entries-1:0] collect_owner;

  always_comb begin
    for (int r = 0; r < MaxRings; r++) begin
      collect_injected[r] = req_inject_valid_i[r] && req_inject_ready_i[r] &&
          req_inject_i[r].kind == REQ_COLLECT;
      for (int i = 0; i < Entries; i++) begin
        collect_owner[r][i] = entry_q[i].valid && entry_q[i].handed && !entry_q[i].sent &&
            !entry_q[i].claimed && req_inject_i[r].addr == entry_q[i].addr;
      end
    end
  end

  for (genvar r = 0; r < MaxRings; r++) begin : g_collect_check
    a_collect_has_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni) collect_injected[r] |-> $onehot(
        collect_owner[r]
    ))
    else $error("COLLECT for line %h injected without a handed entry", req_inject_i[r].addr);
  end

  for (genvar r = 0; r < MaxRings; r++) begin : g_claim_check
    a_claim_not_left :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        claim_i[r].valid |-> !collect_left[claim_i[r].idx])
    else $error("victim %0d claimed in the cycle its COLLECT was injected", claim_i[r].idx);
  end

  // Each victim takes exactly one entry, its tokens leave once (home, to a
  // COLLECT when that is injected, or to a claiming snoop), and the entry frees
  // only after that and after every message reading its line has released it.
  // A claim of a handed entry leaves its COLLECT nothing to collect, so the
  // claim's answer stands in for the hand-on as the reader.
  logic [Entries-1:0] check_valid_q;
  logic [Entries-1:0] check_owed_q;
  logic [Entries-1:0] check_handed_q;
  logic [Entries-1:0] check_claimed_q;
  logic [Entries-1:0][1:0] check_readers_q;
  logic check_take_q;
  logic [Entries-1:0] check_rose;
  logic [Entries-1:0] check_home;
  logic [Entries-1:0] check_home_read;
  logic [Entries-1:0] check_handed;
  logic [Entries-1:0] check_claim;
  logic [Entries-1:0] check_injected;
  logic [Entries-1:0] check_released;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      check_rose[i] = view_o[i].valid && !check_valid_q[i];
      check_home[i] = 1'b0;
      check_home_read[i] = 1'b0;
      check_claim[i] = 1'b0;
      check_injected[i] = 1'b0;
      check_released[i] = 1'b0;
      for (int r = 0; r < MaxRings; r++) begin
        if (out_valid_o[r] && out_ready_i[r] && out_o[r].victim == victim_idx_t'(i) &&
            !check_claimed_q[i]) begin
          check_home[i] = 1'b1;
          check_home_read[i] = out_o[r].data_src == SRC_VICTIM;
        end
        check_claim[i] |= claim_i[r].valid && claim_i[r].idx == victim_idx_t'(i);
        check_released[i] |= release_i[r].valid && release_i[r].idx == victim_idx_t'(i);
        check_injected[i] |= req_inject_valid_i[r] && req_inject_ready_i[r] &&
            req_inject_i[r].kind == REQ_COLLECT && req_inject_i[r].addr == view_o[i].addr;
      end
      check_handed[i] = collect_valid_o && collect_ready_i &&
          collect_o.victim == victim_idx_t'(i) && !check_claimed_q[i];
      check_injected[i] &= check_handed_q[i] && check_owed_q[i] && !check_claimed_q[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= '0;
      check_owed_q <= '0;
      check_handed_q <= '0;
      check_claimed_q <= '0;
      check_readers_q <= '0;
      check_take_q <= 1'b0;
    end else begin
      check_take_q <= take;
      for (int i = 0; i < Entries; i++) begin
        check_valid_q[i] <= view_o[i].valid;
        if (check_rose[i]) begin
          check_owed_q[i] <= 1'b1;
          check_handed_q[i] <= 1'b0;
          check_claimed_q[i] <= 1'b0;
          check_readers_q[i] <= '0;
        end else begin
          if (check_home[i] || check_injected[i] || check_claim[i]) check_owed_q[i] <= 1'b0;
          if (check_handed[i]) check_handed_q[i] <= 1'b1;
          if (check_claim[i]) check_claimed_q[i] <= 1'b1;
          check_readers_q[i] <= check_readers_q[i] + 2'(check_home_read[i] || check_handed[i]) +
              2'(check_claim[i] && !check_handed_q[i]) - 2'(check_released[i]);
        end
      end
    end
  end

  a_one_entry_per_victim :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      check_rose
  ) == 32'(check_take_q))
  else $error("victim taken into %0d entries", $countones(check_rose));

  for (genvar i = 0; i < Entries; i++) begin : g_entry_check
    a_tokens_leave_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        check_home[i] || check_handed[i] |-> check_owed_q[i] && !check_handed_q[i])
    else $error("victim %0d sent or handed twice", i);

    a_free_when_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        check_valid_q[i] && !view_o[i].valid |-> !check_owed_q[i] && check_readers_q[i] == '0)
    else $error("victim %0d freed with its tokens owed or its line still read", i);
  end

`endif

endmodule
