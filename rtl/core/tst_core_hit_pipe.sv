// Core request pipeline, stages 1 to 3 of the hit path.
// Accepted requests wait in a small buffer and issue in order into stage 1
// (tag read, MSHR and victim compare) and stage 2 (tag compare, hit or miss
// decision, victim choice). Everything commits together in stage 3: the data
// read, the L1-bit write, the MSHR allocation with its victim, or the merge.
// An access that cannot commit is replayed from stage 1 with the younger
// accesses behind it, so requests retire in acceptance order. Nothing is
// offered to the MSHR file or the evict unit unless it is taken at once.
module tst_core_hit_pipe #(
  parameter tst_pkg::tst_cfg_t CFG           = tst_pkg::TstCfgDefault,
  parameter type               core_req_t    = tst_pkg::core_req_t,
  parameter type               core_rsp_t    = tst_pkg::core_rsp_t,
  parameter int unsigned       REQ_ENTRIES   = 4,
  parameter int unsigned       HIT_CREDITS   = 6,
  parameter int unsigned       WB_ENTRIES    = 2,
  parameter int unsigned       PROBE_ENTRIES = 4
) (
  input logic clk_i,
  input logic rst_ni,
  input logic active_i,

  input  logic      core_req_valid_i,
  output logic      core_req_ready_o,
  input  core_req_t core_req_i,

  input  logic                wb_lookup_valid_i,
  input  tst_pkg::line_addr_t wb_lookup_addr_i,
  output logic                wb_lookup_ready_o,
  output logic                wb_result_valid_o,

  output logic                                tag_rd_valid_o,
  output tst_pkg::line_addr_t                 tag_rd_addr_o,
  input  logic                                tag_rd_ready_i,
  input  tst_pkg::tag_way_t    [CFG.WAYS-1:0] tag_rd_ways_i,
  input  logic                 [CFG.WAYS-1:0] tag_rd_mru_i,
  output logic                                mru_valid_o,
  output tst_pkg::line_addr_t                 mru_addr_o,
  output tst_pkg::way_idx_t                   mru_way_o,
  output logic                                tag_upd_valid_o,
  output tst_pkg::tag_update_t                tag_upd_o,
  output logic                                tag_upd_stale_o,
  input  logic                                tag_upd_ready_i,
  input  tst_pkg::tag_fill_t                  fill_i,

  input  logic                 aux_upd_valid_i,
  input  logic                 aux_upd_wb_i,
  input  tst_pkg::tag_update_t aux_upd_i,
  input  logic                 aux_upd_stale_i,
  output logic                 aux_upd_ready_o,

  input tst_pkg::busy_line_t    [tst_pkg::MaxRings-1:0][tst_pkg::SnoopStages-1:0] busy_i,
  input tst_pkg::queued_lines_t [tst_pkg::MaxRings-1:0]                           probing_i,
  input tst_pkg::mshr_view_t    [        CFG.MSHRS-1:0]                           mshr_view_i,
  input tst_pkg::victim_view_t  [      CFG.VICTIMS-1:0]                           victim_view_i,
  input tst_pkg::busy_line_t    [       WB_ENTRIES-1:0]                           wb_lines_i,
  input tst_pkg::busy_line_t    [       WB_ENTRIES-1:0]                           wb_settle_i,
  input logic                   [       WB_ENTRIES-1:0]                           wb_dirty_i,
  input logic                   [       WB_ENTRIES-1:0]                           wb_clear_i,
  input logic                                                                     wb_hold_i,
  input tst_pkg::busy_line_t    [    PROBE_ENTRIES-1:0]                           probe_lines_i,

  output logic                 alloc_valid_o,
  output tst_pkg::mshr_alloc_t alloc_o,
  input  logic                 alloc_ready_i,
  output logic                 merge_valid_o,
  output tst_pkg::mshr_merge_t merge_o,
  input  logic                 merge_ready_i,
  output logic                 victim_valid_o,
  output tst_pkg::victim_req_t victim_o,
  input  logic                 victim_ready_i,

  output logic                    data_rd_valid_o,
  output tst_pkg::data_line_ref_t data_rd_o,
  input  logic                    data_rd_gnt_i,

  input  logic                [$clog2(HIT_CREDITS+1)-1:0] hit_inflight_i,
  input  logic                                            rsp_pending_i,
  output logic                                            hit_valid_o,
  output core_rsp_t                                       hit_rsp_o,
  output tst_pkg::line_addr_t                             hit_addr_o,
  output tst_pkg::busy_line_t                             stage3_line_o,
  output tst_pkg::busy_line_t                             settle_o
);

  import tst_pkg::*;

  localparam int unsigned Ways = CFG.WAYS;
  localparam int unsigned SetBits = cfg_set_bits(CFG);
  localparam int unsigned PtrBits = $clog2(REQ_ENTRIES);
  localparam int unsigned HistDepth = 3;

  typedef logic [PtrBits:0] req_ptr_t;
  typedef logic [SetBits-1:0] set_t;

  typedef enum logic [1:0] {
    ACT_REPLAY = 2'd0,
    ACT_HIT    = 2'd1,
    ACT_MISS   = 2'd2,
    ACT_MERGE  = 2'd3
  } action_e;

  // A request is behind when an earlier one of its line had not reached the
  // L1 while it was offered
  typedef struct packed {
    logic      valid;
    logic      lookup_only;
    logic      killed;
    logic      behind;
    core_req_t req;
  } stage1_t;

  typedef struct packed {
    logic            valid;
    logic            lookup_only;
    logic            behind;
    core_req_t       req;
    logic            mshr_hit;
    mshr_idx_t       mshr_idx;
    logic            mshr_mergeable;
    logic            victim_hit;
    logic [Ways-1:0] reserved;
  } stage2_t;

  typedef struct packed {
    logic        valid;
    core_req_t   req;
    action_e     action;
    way_idx_t    way;
    grant_e      grant;
    logic        has_data;
    line_state_t state;
    alloc_kind_e alloc_kind;
    logic        data_in_array;
    logic        victim_valid;
    victim_req_t victim;
    mshr_idx_t   mshr_idx;
  } stage3_t;

  // Commits of the last cycles, which a tag read issued two cycles ago missed
  typedef struct packed {
    logic       commit;
    line_addr_t addr;
    logic       victim;
    line_addr_t victim_addr;
    logic       alloc;
    set_t       set;
    way_idx_t   way;
    logic       update;
    logic       update_wb;
    line_addr_t update_addr;
  } history_t;

  // Only the set bits of the address are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of(line_addr_t addr);
    return addr[SetBits-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic line_busy(busy_line_t [MaxRings-1:0][SnoopStages-1:0] busy,
                                     line_addr_t addr);
    logic found;
    found = 1'b0;
    for (int r = 0; r < MaxRings; r++) begin
      for (int s = 0; s < SnoopStages; s++) begin
        found |= busy[r][s].valid && (busy[r][s].addr == addr);
      end
    end
    return found;
  endfunction

  function automatic logic line_in_wb(busy_line_t [WB_ENTRIES-1:0] lines, line_addr_t addr);
    logic found;
    found = 1'b0;
    for (int i = 0; i < WB_ENTRIES; i++) begin
      found |= lines[i].valid && (lines[i].addr == addr);
    end
    return found;
  endfunction

  function automatic logic line_held(busy_line_t [1:0] lines, line_addr_t addr);
    return (lines[0].valid && lines[0].addr == addr) || (lines[1].valid && lines[1].addr == addr);
  endfunction

  function automatic logic line_in_probe(busy_line_t [PROBE_ENTRIES-1:0] lines, line_addr_t addr);
    logic found;
    found = 1'b0;
    for (int i = 0; i < PROBE_ENTRIES; i++) begin
      found |= lines[i].valid && (lines[i].addr == addr);
    end
    return found;
  endfunction

  // Lowest set bit of a way mask
  function automatic logic [WayBits:0] first_way(logic [Ways-1:0] mask);
    logic [WayBits:0] result;
    result = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (mask[w]) begin
        result = {1'b1, way_idx_t'(w)};
      end
    end
    return result;
  endfunction

  logic ready_en_q;

  core_req_t [REQ_ENTRIES-1:0] buffer_q;
  req_ptr_t head_q;
  req_ptr_t issue_q;
  req_ptr_t tail_q;
  req_ptr_t count;
  logic accept;

  stage1_t s1_q;
  stage2_t s2_q;
  stage3_t s3_q;
  stage2_t s2_d;
  stage3_t s3_d;
  history_t [HistDepth-1:0] history_q;
  history_t history_d;

  logic squash;
  logic commit;
  logic s1_free;
  logic load_wb;
  logic load_req;
  req_ptr_t issue_base;
  logic have_unissued;
  core_req_t issue_req;
  logic issue_behind;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
    end
  end

  // Request buffer and acceptance
  logic merge_hold;
  logic offer_mshr;
  logic offer_behind;
  logic offer_behind_q;
  logic [REQ_ENTRIES-1:0] buffer_live;
  logic [REQ_ENTRIES-1:0] buffer_match;
  line_addr_t [REQ_ENTRIES-1:0] buffer_addr;
  logic [REQ_ENTRIES-1:0] behind_q;

  assign count = tail_q - head_q;
  assign core_req_ready_o = ready_en_q && active_i && !wb_lookup_valid_i && !wb_hold_i &&
      !merge_hold &&
      (32'(count) < REQ_ENTRIES) && (32'(count) + 32'(hit_inflight_i) < HIT_CREDITS);
  assign accept = core_req_valid_i && core_req_ready_o;

  always_comb begin
    for (int e = 0; e < REQ_ENTRIES; e++) begin
      buffer_live[e]  = 32'(PtrBits'(PtrBits'(e) - head_q[PtrBits-1:0])) < 32'(count);
      buffer_addr[e]  = buffer_q[e].addr;
      buffer_match[e] = buffer_live[e] && buffer_q[e].addr == core_req_i.addr;
    end
  end

  // An offer that waits stays behind once it was, because the L1 cannot take
  // it back when the earlier answer reaches it
  assign offer_behind = offer_behind_q || rsp_pending_i || offer_mshr || (|buffer_match);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_behind_q <= 1'b0;
    end else begin
      offer_behind_q <= core_req_valid_i && !accept && offer_behind;
    end
  end

  tst_core_merge_limit #(
    .CFG        (CFG),
    .REQ_ENTRIES(REQ_ENTRIES)
  ) u_merge_limit (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .mshr_view_i   (mshr_view_i),
    .offer_addr_i  (core_req_i.addr),
    .accept_i      (accept),
    .hold_o        (merge_hold),
    .mshr_match_o  (offer_mshr),
    .buffer_valid_i(buffer_live),
    .buffer_addr_i (buffer_addr),
    .alloc_i       (alloc_valid_o && alloc_ready_i),
    .alloc_addr_i  (alloc_o.addr)
  );

  always_ff @(posedge clk_i) begin
    if (accept) begin
      buffer_q[tail_q[PtrBits-1:0]] <= core_req_i;
      behind_q[tail_q[PtrBits-1:0]] <= offer_behind;
    end
  end

  // Stage 1 load: writeback lookups first, then requests in order. A squashed
  // read that the tag array has not taken yet stays shown, because the tag
  // array expects a waiting read to hold; its result is dropped.
  assign s1_free = !s1_q.valid || tag_rd_ready_i;
  assign issue_base = squash ? head_q : issue_q;
  assign have_unissued = (issue_base != tail_q);
  assign issue_req = have_unissued ? buffer_q[issue_base[PtrBits-1:0]] : core_req_i;
  assign issue_behind = have_unissued ? behind_q[issue_base[PtrBits-1:0]] : offer_behind;
  assign load_wb = s1_free && wb_lookup_valid_i;
  assign load_req = s1_free && !wb_lookup_valid_i && (have_unissued || accept);
  assign wb_lookup_ready_o = load_wb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      issue_q <= '0;
      tail_q  <= '0;
    end else begin
      if (accept) begin
        tail_q <= tail_q + 1'b1;
      end
      if (commit) begin
        head_q <= head_q + 1'b1;
      end
      issue_q <= issue_base + req_ptr_t'(load_req);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
    end else if (s1_free) begin
      s1_q.valid <= load_wb || load_req;
      s1_q.lookup_only <= load_wb;
      s1_q.killed <= 1'b0;
      s1_q.behind <= !load_wb && issue_behind;
      s1_q.req <= issue_req;
      if (load_wb) begin
        s1_q.req.addr <= wb_lookup_addr_i;
      end
    end else if (squash && !s1_q.lookup_only) begin
      s1_q.killed <= 1'b1;
    end
  end

  assign tag_rd_valid_o = s1_q.valid;
  assign tag_rd_addr_o  = s1_q.req.addr;

  // Stage 1: MSHR and victim compare, reserved ways of the set
  always_comb begin
    s2_d = '0;
    s2_d.valid = s1_q.valid && tag_rd_ready_i && !s1_q.killed && !(squash && !s1_q.lookup_only);
    s2_d.lookup_only = s1_q.lookup_only;
    s2_d.behind = s1_q.behind;
    s2_d.req = s1_q.req;
    for (int m = 0; m < CFG.MSHRS; m++) begin
      if (mshr_view_i[m].valid) begin
        if (mshr_view_i[m].addr == s1_q.req.addr) begin
          s2_d.mshr_hit = 1'b1;
          s2_d.mshr_idx = mshr_idx_t'(m);
          s2_d.mshr_mergeable = mshr_view_i[m].mergeable;
        end
        if (set_of(
                mshr_view_i[m].addr
            ) == set_of(
                s1_q.req.addr
            ) && 32'(mshr_view_i[m].way) < Ways) begin
          s2_d.reserved[mshr_view_i[m].way] = 1'b1;
        end
      end
    end
    for (int v = 0; v < CFG.VICTIMS; v++) begin
      if (victim_view_i[v].valid) begin
        if (victim_view_i[v].addr == s1_q.req.addr) begin
          s2_d.victim_hit = 1'b1;
        end
        if (set_of(
                victim_view_i[v].addr
            ) == set_of(
                s1_q.req.addr
            ) && 32'(victim_view_i[v].way) < Ways) begin
          s2_d.reserved[victim_view_i[v].way] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
    end else begin
      s2_q <= s2_d;
    end
  end

  assign wb_result_valid_o = s2_q.valid && s2_q.lookup_only;

  // Stage 2: tag compare, hit decision and victim choice
  logic [Ways-1:0] way_match;
  logic [Ways-1:0] way_present;
  logic [Ways-1:0] way_leaving;
  logic [Ways-1:0] way_invalid;
  logic [Ways-1:0] way_unprobed;
  logic [Ways-1:0] allowed;
  logic [WayBits:0] hit_pick;
  logic [WayBits:0] invalid_pick;
  logic [WayBits:0] old_pick;
  logic [WayBits:0] any_pick;
  logic victim_found;
  way_idx_t victim_way;
  line_state_t hit_state;
  tag_way_t victim_entry;
  logic s2_busy;
  logic all_tokens;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      way_present[w] = |tag_rd_ways_i[w].state.tokens;
      way_leaving[w] = !way_present[w] && tag_rd_ways_i[w].state.prio;
      way_invalid[w] = !way_present[w] && !tag_rd_ways_i[w].state.prio;
      way_match[w]   = tag_rd_ways_i[w].addr == s2_q.req.addr;
    end
  end

  // An invalid way whose L1-present bit is still set waits for the probe that
  // clears it; reusing it earlier would let that probe's L1-bit write land on
  // the new line
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      way_unprobed[w] = !way_present[w] && tag_rd_ways_i[w].state.l1_present;
    end
  end

  assign allowed = ~s2_q.reserved & ~way_leaving & ~way_unprobed;
  assign hit_pick = first_way(way_match & way_present);
  assign invalid_pick = first_way(allowed & way_invalid);
  assign old_pick = first_way(allowed & ~tag_rd_mru_i);
  assign any_pick = first_way(allowed);

  always_comb begin
    victim_found = 1'b1;
    if (invalid_pick[WayBits]) begin
      victim_way = invalid_pick[WayBits-1:0];
    end else if (old_pick[WayBits]) begin
      victim_way = old_pick[WayBits-1:0];
    end else begin
      victim_way   = any_pick[WayBits-1:0];
      victim_found = any_pick[WayBits];
    end
  end

  assign hit_state = tag_rd_ways_i[hit_pick[WayBits-1:0]].state;

  // A writeback of the line whose clear of the L1 bits has not landed: the L1
  // holds no copy although the tags may still say so
  logic s2_wb_clear;

  always_comb begin
    s2_wb_clear = 1'b0;
    for (int i = 0; i < WB_ENTRIES; i++) begin
      s2_wb_clear |= wb_lines_i[i].valid && wb_clear_i[i] && wb_lines_i[i].addr == s2_q.req.addr;
    end
  end
  assign victim_entry = tag_rd_ways_i[victim_way];
  assign all_tokens = 32'(hit_state.tokens) == TokensPerLine;
  assign s2_busy = line_busy(busy_i, s2_q.req.addr);

  always_comb begin
    s3_d = '0;
    s3_d.valid = s2_q.valid && !s2_q.lookup_only && !squash;
    s3_d.req = s2_q.req;
    s3_d.action = ACT_REPLAY;
    s3_d.mshr_idx = s2_q.mshr_idx;
    s3_d.way = hit_pick[WayBits-1:0];
    s3_d.state = hit_state;
    s3_d.grant = GRANT_UNIQUE;
    s3_d.has_data = 1'b1;
    s3_d.alloc_kind = (s2_q.req.kind == CORE_READ_SHARED) ? ALLOC_GETS : ALLOC_GETM;

    if (s2_busy || s2_q.victim_hit || (|(way_match & way_leaving))) begin
      s3_d.action = ACT_REPLAY;
    end else if (s2_q.mshr_hit) begin
      s3_d.action = s2_q.mshr_mergeable ? ACT_MERGE : ACT_REPLAY;
    end else if (hit_pick[WayBits]) begin
      unique case (s2_q.req.kind)
        CORE_READ_SHARED: begin
          s3_d.action = ACT_HIT;
          s3_d.grant  = (CFG.EXCLUSIVE_GRANT && all_tokens) ? GRANT_UNIQUE : GRANT_SHARED;
        end
        CORE_UPGRADE: begin
          s3_d.action   = all_tokens ? ACT_HIT : ACT_MISS;
          s3_d.has_data = !hit_state.l1_present || s2_wb_clear;
        end
        default: begin
          s3_d.action = all_tokens ? ACT_HIT : ACT_MISS;
        end
      endcase
      s3_d.data_in_array = 1'b1;
      // An earlier answer may have granted the L1 unique after this request
      // was sent, and the L1 may have written the line since. An MSHR then
      // collects that copy with a probe before answering.
      if (hit_state.l1_unique && s2_q.behind) begin
        s3_d.action = ACT_MISS;
      end
    end else if (victim_found) begin
      s3_d.action = ACT_MISS;
      s3_d.way = victim_way;
      s3_d.state = '0;
      s3_d.victim_valid = |victim_entry.state.tokens;
      s3_d.victim.addr = victim_entry.addr;
      s3_d.victim.way = victim_way;
      s3_d.victim.state = victim_entry.state;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_q <= '0;
    end else begin
      s3_q <= s3_d;
    end
  end

  // Tag write port, and the hit writes it still holds
  logic hit_shown;
  logic port_free;
  logic port_taken;
  busy_line_t [1:0] held_lines;

  // Stage 3: hazards seen in the commit cycle
  line_addr_t s3_addr;
  logic s3_victim;
  logic s3_way_check;
  logic hazard_busy;
  logic hazard_history;
  logic hazard_local;
  logic merge_ok;
  logic go;
  logic hit_go;
  logic hit_update;
  logic victim_slot_found;
  victim_idx_t victim_slot;

  assign s3_addr = s3_q.req.addr;
  assign s3_victim = s3_q.victim_valid;

  // A miss into an absent line checks the chosen way's tag even when the way
  // is invalid: a probe of the old line may still be queued, and its L1-bit
  // write would land on the new line
  assign s3_way_check = (s3_q.action == ACT_MISS) && !s3_q.data_in_array;

  assign hazard_busy = line_busy(
      busy_i, s3_addr
  ) || (s3_way_check && line_busy(
      busy_i, s3_q.victim.addr
  ));

  // A writeback's tag write only clears the L1 bits and sets dirty. A hit
  // writes the L1 bits after it and never reads dirty, so a hit that read
  // the tags before that write needs no replay. An upgrade does: whether it
  // carries data depends on the L1-present bit.
  logic wb_write_harmless;

  assign wb_write_harmless = (s3_q.action == ACT_HIT) && (s3_q.req.kind != CORE_UPGRADE);

  always_comb begin
    hazard_history = 1'b0;
    for (int h = 0; h < HistDepth; h++) begin
      if (history_q[h].commit && history_q[h].addr == s3_addr) hazard_history = 1'b1;
      if (history_q[h].victim && history_q[h].victim_addr == s3_addr) hazard_history = 1'b1;
      if (history_q[h].update && history_q[h].update_addr == s3_addr &&
          !(history_q[h].update_wb && wb_write_harmless)) begin
        hazard_history = 1'b1;
      end
      if (s3_way_check) begin
        if (history_q[h].commit && history_q[h].addr == s3_q.victim.addr) hazard_history = 1'b1;
        if (history_q[h].victim && history_q[h].victim_addr == s3_q.victim.addr) begin
          hazard_history = 1'b1;
        end
        if (history_q[h].update && history_q[h].update_addr == s3_q.victim.addr) begin
          hazard_history = 1'b1;
        end
      end
      if (s3_q.action == ACT_MISS && history_q[h].alloc && history_q[h].set == set_of(
              s3_addr
          ) && history_q[h].way == s3_q.way) begin
        hazard_history = 1'b1;
      end
    end
  end

  // A writeback of the line blocks a commit until it is decided and its beats
  // are in the array. A hit, or a miss of a line in the array, then takes its
  // last step over: the hit sets dirty with its L1 bits, and the MSHR starts
  // with the writeback's dirty bit and, while the writeback's clear is still
  // due, no L1 copy.
  logic wb_block;
  logic wb_take;
  logic wb_dirty;
  logic wb_clear;
  logic wb_absorbs;

  assign wb_absorbs = (s3_q.action == ACT_HIT) || ((s3_q.action == ACT_MISS) && s3_q.data_in_array);

  always_comb begin
    wb_block = 1'b0;
    wb_take  = 1'b0;
    wb_dirty = 1'b0;
    wb_clear = 1'b0;
    for (int i = 0; i < WB_ENTRIES; i++) begin
      if (wb_lines_i[i].valid && wb_lines_i[i].addr == s3_addr) begin
        wb_block |= !(wb_settle_i[i].valid && wb_absorbs);
        wb_take |= wb_settle_i[i].valid;
        wb_dirty |= wb_settle_i[i].valid && wb_dirty_i[i];
        wb_clear |= wb_settle_i[i].valid && wb_clear_i[i];
      end
    end
  end

  assign hazard_local = wb_block || line_in_probe(
      probe_lines_i, s3_addr
  ) || line_held(
      held_lines, s3_addr
  ) || (s3_way_check && line_held(
      held_lines, s3_q.victim.addr
  )) || (s3_way_check && (line_in_wb(
      wb_lines_i, s3_q.victim.addr
  ) || line_in_probe(
      probe_lines_i, s3_q.victim.addr
  )));

  // A snoop's probe that the probe service has not taken yet shows only as a
  // group bit. A miss or merge waits for it, because the probe would reach
  // the copy this request is granted. Hits need no wait: the answer behind
  // such a probe holds some of the line's tokens, so the line only hits a
  // read, which is granted shared and which the probe then finds shared.
  logic hazard_probing;
  logic s3_ring;
  queued_group_t s3_group;
  queued_group_t s3_victim_group;

  assign s3_ring = line_ring(CFG, s3_addr);
  assign s3_group = queued_group(s3_addr);
  assign s3_victim_group = queued_group(s3_q.victim.addr);
  assign hazard_probing = (s3_q.action != ACT_HIT) && (probing_i[s3_ring][s3_group] ||
      (s3_way_check && probing_i[s3_ring][s3_victim_group]));

  assign merge_ok = mshr_view_i[s3_q.mshr_idx].valid && mshr_view_i[s3_q.mshr_idx].mergeable &&
      (mshr_view_i[s3_q.mshr_idx].addr == s3_addr);

  assign go = s3_q.valid && (s3_q.action != ACT_REPLAY) && !hazard_busy && !hazard_history &&
      !hazard_local && !hazard_probing && ((s3_q.action != ACT_MERGE) || merge_ok) &&
      ((s3_q.action != ACT_HIT) || port_free);

  // The evict unit takes the lowest free entry, so the MSHR learns which one
  always_comb begin
    victim_slot_found = 1'b0;
    victim_slot = '0;
    for (int v = CFG.VICTIMS - 1; v >= 0; v--) begin
      if (!victim_view_i[v].valid) begin
        victim_slot_found = 1'b1;
        victim_slot = victim_idx_t'(v);
      end
    end
  end

  // Every handshake of a commit happens in the same cycle or none does
  assign hit_go = go && (s3_q.action == ACT_HIT);
  assign hit_update = hit_go && (!s3_q.has_data || data_rd_gnt_i);
  assign data_rd_valid_o = hit_go && s3_q.has_data;
  assign data_rd_o.addr = s3_addr;
  assign data_rd_o.way = s3_q.way;

  // An allocation, its victim and a merge are offered only in a cycle where
  // they are taken. Holding them would let a snoop that passes meanwhile
  // change the tokens they carry, so a request that cannot hand them over
  // replays instead.
  logic miss_go;

  assign miss_go = go && (s3_q.action == ACT_MISS) && alloc_ready_i &&
      (!s3_victim || victim_ready_i);
  assign alloc_valid_o = miss_go;
  assign victim_valid_o = miss_go && s3_victim;
  assign merge_valid_o = go && (s3_q.action == ACT_MERGE) && merge_ready_i;

  assign commit = (hit_shown && tag_upd_ready_i && hit_update) ||
      (alloc_valid_o && alloc_ready_i) || (merge_valid_o && merge_ready_i);
  assign squash = s3_q.valid && !commit;

  always_comb begin
    alloc_o = '0;
    alloc_o.kind = s3_q.alloc_kind;
    alloc_o.addr = s3_addr;
    alloc_o.way = s3_q.way;
    alloc_o.core_id = s3_q.req.id;
    alloc_o.core_kind = s3_q.req.kind;
    alloc_o.state = s3_q.state;
    if (wb_clear) begin
      alloc_o.state.l1_present = 1'b0;
      alloc_o.state.l1_unique = 1'b0;
    end
    alloc_o.state.dirty = s3_q.state.dirty || wb_dirty;
    alloc_o.data_in_array = s3_q.data_in_array;
    alloc_o.victim = victim_slot;
  end

  assign victim_o = s3_q.victim;

  always_comb begin
    merge_o = '0;
    merge_o.idx = s3_q.mshr_idx;
    merge_o.core_id = s3_q.req.id;
    merge_o.core_kind = s3_q.req.kind;
  end

  // Hit L1-bit write, and the old bits for when the L1 gets nothing
  tag_update_t hit_upd;
  tag_update_t restore_upd;

  always_comb begin
    hit_upd = '0;
    hit_upd.addr = s3_addr;
    hit_upd.way = s3_q.way;
    hit_upd.mask.l1_present = 1'b1;
    hit_upd.mask.l1_unique = 1'b1;
    hit_upd.state = s3_q.state;
    hit_upd.state.l1_present = 1'b1;
    hit_upd.state.l1_unique = (s3_q.grant == GRANT_UNIQUE);
    hit_upd.mask.dirty = wb_take && wb_dirty;
    hit_upd.state.dirty = 1'b1;
    restore_upd = hit_upd;
    restore_upd.mask.dirty = 1'b0;
    restore_upd.state = s3_q.state;
  end

  // The hit write does not wait for the data grant, which keeps the grant out
  // of the tag array's ready path
  tst_core_tag_port #(
    .CFG         (CFG),
    .tag_update_t(tag_update_t),
    .busy_line_t (busy_line_t)
  ) u_tag_port (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .hit_valid_i    (hit_go),
    .hit_granted_i  (hit_update),
    .hit_upd_i      (hit_upd),
    .restore_upd_i  (restore_upd),
    .hit_shown_o    (hit_shown),
    .port_free_o    (port_free),
    .held_lines_o   (held_lines),
    .aux_upd_valid_i(aux_upd_valid_i),
    .aux_upd_i      (aux_upd_i),
    .aux_upd_stale_i(aux_upd_stale_i),
    .aux_upd_ready_o(aux_upd_ready_o),
    .fill_i         (fill_i),
    .tag_upd_valid_o(tag_upd_valid_o),
    .tag_upd_o      (tag_upd_o),
    .tag_upd_stale_o(tag_upd_stale_o),
    .tag_upd_ready_i(tag_upd_ready_i)
  );

  assign port_taken = tag_upd_valid_o && tag_upd_ready_i;

  assign mru_valid_o = commit && (s3_q.action != ACT_MERGE);
  assign mru_addr_o  = s3_addr;
  assign mru_way_o   = s3_q.way;

  // Hit handed to the response side
  assign hit_valid_o = commit && (s3_q.action == ACT_HIT);
  assign hit_addr_o  = s3_addr;

  always_comb begin
    hit_rsp_o = '0;
    hit_rsp_o.id = s3_q.req.id;
    hit_rsp_o.grant = s3_q.grant;
    hit_rsp_o.has_data = s3_q.has_data;
    hit_rsp_o.last = !s3_q.has_data;
  end

  assign stage3_line_o.valid = s3_q.valid;
  assign stage3_line_o.addr  = s3_addr;

  assign settle_o.valid = commit && wb_take && (s3_q.action != ACT_MERGE);
  assign settle_o.addr  = s3_addr;

  // Commit history
  always_comb begin
    history_d = '0;
    history_d.commit = commit;
    history_d.addr = s3_addr;
    history_d.victim = commit && (s3_q.action == ACT_MISS) && s3_victim;
    history_d.victim_addr = s3_q.victim.addr;
    history_d.alloc = commit && (s3_q.action == ACT_MISS);
    history_d.set = set_of(s3_addr);
    history_d.way = s3_q.way;
    history_d.update = port_taken;
    history_d.update_wb = aux_upd_valid_i && aux_upd_ready_o && aux_upd_wb_i;
    history_d.update_addr = tag_upd_o.addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else begin
      history_q <= {history_q[HistDepth-2:0], history_d};
    end
  end

`ifndef SYNTHESIS
  a_not_ready_inactive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active_i |-> !core_req_ready_o)
  else $error("core_req_ready_o high during the tag walk");
  a_buffer_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(count) <= REQ_ENTRIES && 32'(req_ptr_t'(issue_q - head_q)) <= 32'(count))
  else $error("request buffer pointers out of order");
  a_stage3_is_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_q.valid |-> s3_q.req == buffer_q[head_q[PtrBits-1:0]] && count != 0)
  else $error("stage 3 does not hold the oldest request");
  a_one_commit_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {hit_go, alloc_valid_o, merge_valid_o}
  ))
  else $error("two commit kinds at once");
  a_tag_read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tag_rd_valid_o && !tag_rd_ready_i) |=> (tag_rd_valid_o && $stable(
      tag_rd_addr_o
  )))
  else $error("tag read changed before it was taken");
  a_victim_with_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (victim_valid_o && victim_ready_i) |-> (alloc_valid_o && alloc_ready_i))
  else $error("victim handed over without its MSHR");
  a_alloc_with_victim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (alloc_valid_o && alloc_ready_i && s3_victim) |-> (victim_valid_o && victim_ready_i))
  else $error("MSHR allocated without handing its victim over");
  a_victim_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (victim_valid_o && victim_ready_i) |-> victim_slot_found)
  else $error("victim handed over with no free evict entry");
  a_victim_is_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_valid_o |-> (victim_o.state.tokens != 0))
  else $error("victim without tokens");

  // No victim entry may live beside a snoop probe of its line, because the
  // probe service finds the way's hand-over only through the entry
  logic victim_ring;
  queued_group_t victim_group;
  logic victim_in_probe;
  logic victim_probed;
  assign victim_ring = line_ring(CFG, victim_o.addr);
  assign victim_group = queued_group(victim_o.addr);
  assign victim_in_probe = line_in_probe(probe_lines_i, victim_o.addr);
  assign victim_probed = probing_i[victim_ring][victim_group] || victim_in_probe;

  a_victim_not_probed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (victim_valid_o && victim_ready_i) |-> !victim_probed)
  else $error("victim %h handed over while a probe of it is queued", victim_o.addr);

  a_no_commit_on_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |-> !line_busy(busy_i, s3_addr))
  else $error("commit on a line in the snoop pipeline");
  a_one_present_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (s2_q.valid && !s2_q.lookup_only) |-> $onehot0(
      way_match & way_present
  ))
  else $error("line present in two ways");
  a_alloc_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (alloc_valid_o && !alloc_ready_i) |=> (alloc_valid_o && $stable(
      alloc_o
  )))
  else $error("MSHR allocation withdrawn or changed before it was taken");
  a_merge_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (merge_valid_o && !merge_ready_i) |=> (merge_valid_o && $stable(
      merge_o
  )))
  else $error("MSHR merge withdrawn or changed before it was taken");
  a_victim_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (victim_valid_o && !victim_ready_i) |=> (victim_valid_o && $stable(
      victim_o
  )))
  else $error("victim hand-over withdrawn or changed before it was taken");
  a_commit_over_writeback :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |-> !wb_block)
  else $error("commit on line %h while its writeback is undecided", s3_addr);
  a_hit_write_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (data_rd_valid_o && data_rd_gnt_i) |-> hit_shown)
  else $error("granted hit read without its L1-bit write shown");
`endif

endmodule
