// Snoop pipeline of one ring. Stage 0 holds the request in the stop's input
// register (or, in a cycle without one, the oldest buffered return), compares
// its line with the MSHR and victim views and issues the snoop-copy read.
// Stage 1 compares the tags and decides by the request table: a queued message
// the request changes, a record for an outstanding MSHR, or one answer that
// gathers the victim entry, the buffered returns and the tags, with the tag
// write and any L1 probe. Stages 2 and 3 only report their line, so the
// neighbours hold local traffic for it.
module tst_snoop_pipe #(
  parameter  tst_pkg::tst_cfg_t CFG            = tst_pkg::TstCfgDefault,
  parameter  int unsigned       RING           = 0,
  parameter  type               ring_req_t     = tst_pkg::ring_req_t,
  parameter  type               desc_t         = tst_snoop_pkg::snoop_desc_t,
  parameter  type               open_entry_t   = tst_snoop_pkg::open_entry_t,
  parameter  type               open_merge_t   = tst_snoop_pkg::open_merge_t,
  parameter  type               return_entry_t = tst_snoop_pkg::return_entry_t,
  localparam int unsigned       Returns        = CFG.RETURN_ENTRIES,
  localparam int unsigned       RetIdxBits     = tst_snoop_pkg::RetIdxBits,
  localparam int unsigned       OpenEntries    = tst_snoop_pkg::open_table_size(CFG),
  localparam int unsigned       OpenIdxBits    = tst_snoop_pkg::OpenIdxBits,
  localparam int unsigned       DirtyLines     = tst_snoop_pkg::DirtyLines
) (
  input  logic                                                 clk_i,
  input  logic                                                 rst_ni,
  input  tst_pkg::stop_id_t                                    stop_id_i,
  input  logic                                                 active_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // The want and mark bits belong to the slot, not to the request
  input  ring_req_t                                            snoop_req_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output tst_pkg::busy_line_t       [tst_pkg::SnoopStages-1:0] busy_o,
  // snoop tag copy
  output tst_pkg::busy_line_t                                  tag_rd_o,
  input  tst_pkg::tag_way_t         [            CFG.WAYS-1:0] tag_rd_ways_i,
  output tst_pkg::snoop_tag_write_t                            tag_wr_o,
  input  tst_pkg::snoop_tag_write_t                            tag_wr_done_i,
  // MSHR file
  input  tst_pkg::mshr_view_t       [           CFG.MSHRS-1:0] mshr_view_i,
  output tst_pkg::mshr_record_t                                mshr_record_o,
  output tst_pkg::mshr_holder_t                                mshr_holder_o,
  // victim entries
  input  tst_pkg::victim_view_t     [         CFG.VICTIMS-1:0] victim_view_i,
  output tst_pkg::victim_event_t                               victim_claim_o,
  input  tst_pkg::victim_event_t                               victim_pushed_i,
  // lines a dirty L1 answer made dirty, from the issue window
  input  tst_pkg::busy_line_t       [          DirtyLines-1:0] dirty_lines_i,
  // return buffer
  input  return_entry_t             [             Returns-1:0] ret_entries_i,
  input  logic                                                 ret_head_valid_i,
  input  logic                      [          RetIdxBits-1:0] ret_head_idx_i,
  output logic                                                 ret_lookup_valid_o,
  output logic                      [          RetIdxBits-1:0] ret_lookup_idx_o,
  output logic                                                 ret_queue_valid_o,
  output logic                      [          RetIdxBits-1:0] ret_queue_idx_o,
  output logic                      [             Returns-1:0] ret_take_o,
  // open messages
  input  open_entry_t               [         OpenEntries-1:0] open_entries_i,
  input  logic                                                 open_free_valid_i,
  input  logic                      [         OpenIdxBits-1:0] open_free_idx_i,
  output open_merge_t                                          open_merge_o,
  output logic                      [         OpenEntries-1:0] open_merge_mask_o,
  // outbound queue
  output logic                                                 push_valid_o,
  output desc_t                                                push_o,
  output logic                                                 answer_o,
  output logic                                                 reserve_tok_o,
  output logic                                                 reserve_data_o,
  output tst_pkg::error_event_t                                error_o
);

  import tst_pkg::*;
  import tst_snoop_pkg::OPEN_PRIO;
  import tst_snoop_pkg::OPEN_HAND_ON;
  import tst_snoop_pkg::OPEN_TURN;
  import tst_snoop_pkg::OPEN_TURN_PRIO;

  localparam int unsigned Ways = CFG.WAYS;
  localparam int unsigned Mshrs = CFG.MSHRS;
  localparam int unsigned Victims = CFG.VICTIMS;
  localparam int unsigned BypassDepth = 2;
  localparam logic [TokenBits:0] FullTokens = (TokenBits + 1)'(TokensPerLine);

  // Stage 0: request or return lookup
  logic                              req_valid;
  logic                              lookup_valid;
  logic                              s0_valid;
  line_addr_t                        s0_addr;

  logic          [        Mshrs-1:0] s0_out_hit;
  logic          [        Mshrs-1:0] s0_alloc_hit;
  logic          [      Victims-1:0] s0_victim_line_hit;
  logic          [      Victims-1:0] s0_victim_hit;
  mshr_idx_t                         s0_out_idx;
  mshr_idx_t                         s0_alloc_idx;

  // Return entries padded to the index range, so a stray index reads an empty entry
  return_entry_t [2**RetIdxBits-1:0] ret_padded;

  always_comb begin
    ret_padded = '0;
    for (int unsigned i = 0; i < Returns; i++) begin
      ret_padded[i] = ret_entries_i[i];
    end
  end

  assign req_valid          = snoop_req_i.valid && active_i && (snoop_req_i.source != stop_id_i);
  assign lookup_valid       = !req_valid && active_i && ret_head_valid_i;
  assign s0_valid           = req_valid || lookup_valid;
  assign s0_addr            = req_valid ? snoop_req_i.addr : ret_padded[ret_head_idx_i].addr;

  assign tag_rd_o.valid     = s0_valid;
  assign tag_rd_o.addr      = s0_addr;
  assign ret_lookup_valid_o = lookup_valid;
  assign ret_lookup_idx_o   = ret_head_idx_i;

  always_comb begin
    s0_out_idx   = '0;
    s0_alloc_idx = '0;
    for (int i = 0; i < Mshrs; i++) begin
      s0_out_hit[i]   = mshr_view_i[i].valid && mshr_view_i[i].outstanding &&
                        (mshr_view_i[i].addr == s0_addr);
      s0_alloc_hit[i] = mshr_view_i[i].valid && !mshr_view_i[i].outstanding &&
                        (mshr_view_i[i].addr == s0_addr);
      if (s0_out_hit[i]) begin
        s0_out_idx = s0_out_idx | mshr_idx_t'(i);
      end
      if (s0_alloc_hit[i]) begin
        s0_alloc_idx = s0_alloc_idx | mshr_idx_t'(i);
      end
    end
    for (int i = 0; i < Victims; i++) begin
      s0_victim_line_hit[i] = victim_view_i[i].valid && (victim_view_i[i].addr == s0_addr);
      s0_victim_hit[i] = s0_victim_line_hit[i] && victim_view_i[i].unsent;
    end
  end

  // Stage 1 registers
  logic                               s1_valid;
  logic                               s1_lookup;
  line_addr_t                         s1_addr;
  ring_req_kind_e                     s1_kind;
  stop_id_t                           s1_source;
  logic             [ RetIdxBits-1:0] s1_ret_idx;
  logic                               s1_out_valid;
  mshr_idx_t                          s1_out_idx;
  logic                               s1_alloc_valid;
  mshr_idx_t                          s1_alloc_idx;
  logic             [    Victims-1:0] s1_victim_hit;

  // Later stages only carry the line
  busy_line_t       [SnoopStages-1:2] busy_q;

  snoop_tag_write_t [BypassDepth-1:0] wr_hist_q;
  logic             [    Victims-1:0] claimed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid       <= 1'b0;
      s1_lookup      <= 1'b0;
      s1_addr        <= '0;
      s1_kind        <= REQ_GETS;
      s1_source      <= '0;
      s1_ret_idx     <= '0;
      s1_out_valid   <= 1'b0;
      s1_out_idx     <= '0;
      s1_alloc_valid <= 1'b0;
      s1_alloc_idx   <= '0;
      s1_victim_hit  <= '0;
      busy_q         <= '0;
      wr_hist_q      <= '0;
    end else begin
      s1_valid       <= s0_valid;
      s1_lookup      <= lookup_valid;
      s1_addr        <= s0_addr;
      s1_kind        <= snoop_req_i.kind;
      s1_source      <= snoop_req_i.source;
      s1_ret_idx     <= ret_head_idx_i;
      s1_out_valid   <= s0_valid && (|s0_out_hit);
      s1_out_idx     <= s0_out_idx;
      s1_alloc_valid <= s0_valid && (|s0_alloc_hit);
      s1_alloc_idx   <= s0_alloc_idx;
      s1_victim_hit  <= s0_valid ? s0_victim_hit : '0;
      busy_q[2]      <= busy_o[1];
      busy_q[3]      <= busy_q[2];
      wr_hist_q      <= {wr_hist_q[BypassDepth-2:0], tag_wr_done_i};
    end
  end

  assign busy_o[0].valid = s0_valid;
  assign busy_o[0].addr  = s0_addr;
  assign busy_o[1].valid = s1_valid;
  assign busy_o[1].addr  = s1_addr;
  assign busy_o[2]       = busy_q[2];
  assign busy_o[3]       = busy_q[3];

  // Tag compare, with the snoop writes the read did not see
  line_state_t [Ways-1:0] way_state;
  logic        [Ways-1:0] way_hit;
  logic                   has_line;
  way_idx_t               hit_way;
  line_state_t            st;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      way_state[w] = tag_rd_ways_i[w].state;
      for (int k = BypassDepth - 1; k >= 0; k--) begin
        if (wr_hist_q[k].valid && (wr_hist_q[k].addr == s1_addr) &&
            (wr_hist_q[k].way == way_idx_t'(w))) begin
          way_state[w].tokens = wr_hist_q[k].tokens;
          way_state[w].prio   = wr_hist_q[k].prio;
        end
      end
      way_hit[w] = ((way_state[w].tokens != '0) || way_state[w].prio) &&
                   (tag_rd_ways_i[w].addr == s1_addr);
    end
    hit_way = '0;
    st      = '0;
    for (int w = 0; w < Ways; w++) begin
      if (way_hit[w]) begin
        hit_way = hit_way | way_idx_t'(w);
        st      = st | way_state[w];
      end
    end
    has_line = |way_hit;
  end

  // A victim entry takes the line's tokens before the evict unit's tag write
  // lands, so the tags hold none of a line that any entry holds, whatever they
  // show. The hit pipeline hands over no victim whose line is in stage 0 or 1,
  // so the view of stage 0 is recent enough.
  logic s1_victim_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_victim_line <= 1'b0;
    end else begin
      s1_victim_line <= s0_valid && (|s0_victim_line_hit);
    end
  end

  logic holder;
  assign holder = has_line && (st.tokens != '0) && !s1_victim_line;

  // Victim entry, unless an earlier snoop already claimed it
  logic        [Victims-1:0] victim_hit;
  logic                      victim_any;
  victim_idx_t               victim_idx;
  line_state_t               vst;

  always_comb begin
    victim_idx = '0;
    vst        = '0;
    for (int i = 0; i < Victims; i++) begin
      victim_hit[i] = s1_victim_hit[i] && !claimed_q[i] && victim_view_i[i].valid &&
                      victim_view_i[i].unsent;
      if (victim_hit[i]) begin
        victim_idx = victim_idx | victim_idx_t'(i);
        vst        = vst | victim_view_i[i].state;
      end
    end
    victim_any = |victim_hit;
  end

  // Buffered returns of the line, not those already queued to go home
  logic         [Returns-1:0] ret_hit;
  logic         [TokenBits:0] ret_sum;
  logic                       ret_own_live;
  token_count_t               ret_own_tokens;

  always_comb begin
    ret_sum = '0;
    for (int i = 0; i < Returns; i++) begin
      ret_hit[i] = ret_entries_i[i].valid && !ret_entries_i[i].queued &&
                   (ret_entries_i[i].addr == s1_addr);
      if (ret_hit[i]) begin
        ret_sum = ret_sum + (TokenBits + 1)'(ret_entries_i[i].tokens);
      end
    end
  end

  assign ret_own_live   = ret_padded[s1_ret_idx].valid && ret_padded[s1_ret_idx].looking;
  assign ret_own_tokens = ret_padded[s1_ret_idx].tokens;

  // Queued messages of the line that this request changes
  logic [OpenEntries-1:0] open_live;
  logic [OpenEntries-1:0] prio_hit;
  logic [OpenEntries-1:0] hand_on_hit;
  logic [OpenEntries-1:0] turn_hit;
  logic [OpenEntries-1:0] turn_prio_hit;

  always_comb begin
    for (int i = 0; i < OpenEntries; i++) begin
      open_live[i] = open_entries_i[i].valid && open_entries_i[i].open &&
                     (open_entries_i[i].addr == s1_addr);
      prio_hit[i] = open_live[i] && (open_entries_i[i].kind == OPEN_PRIO);
      hand_on_hit[i] = open_live[i] && (open_entries_i[i].kind == OPEN_HAND_ON);
      turn_hit[i] = open_live[i] && (open_entries_i[i].kind == OPEN_TURN);
      turn_prio_hit[i] = open_live[i] && (open_entries_i[i].kind == OPEN_TURN_PRIO);
    end
  end

  // Decision: a queued message with P, then a hand-on for a reader, then an
  // outstanding MSHR end the search; otherwise every holder answers at once
  logic                       is_req;
  logic                       is_write;
  logic                       joins_prio;
  logic                       joins_hand_on;
  logic                       record;
  logic                       answers;
  logic                       from_victim;
  logic                       from_tag;
  logic                       from_returns;
  logic                       give_prio;
  logic         [TokenBits:0] give_tokens;
  logic         [TokenBits:0] gathered;
  logic                       copy;
  logic                       send;
  logic                       absorb;
  logic                       reinject;
  logic                       tag_change;
  token_count_t               new_tokens;
  logic                       new_prio;
  logic         [TokenBits:0] absorb_sum;
  logic                       probe;
  probe_kind_e                probe_kind;
  logic                       gather_over;
  logic                       absorb_over;
  logic                       overflow;

  assign is_req        = s1_valid && !s1_lookup;
  assign is_write      = (s1_kind != REQ_GETS);
  assign joins_prio    = is_req && (|prio_hit);
  assign joins_hand_on = is_req && !joins_prio && !is_write && (|hand_on_hit);
  assign record        = is_req && !joins_prio && !joins_hand_on && s1_out_valid;
  assign answers       = is_req && !joins_prio && !joins_hand_on && !s1_out_valid;

  always_comb begin
    from_victim  = 1'b0;
    from_tag     = 1'b0;
    from_returns = 1'b0;
    copy         = 1'b0;
    if (answers) begin
      if (!is_write) begin
        from_victim = victim_any && vst.prio;
        from_tag    = !victim_any && holder && st.prio;
        copy        = from_tag && (st.tokens > token_count_t'(1));
      end else begin
        from_victim  = victim_any;
        from_tag     = !victim_any && holder;
        from_returns = |ret_hit;
      end
    end
  end

  // Holders and returns that gather more than 16 tokens can only follow a
  // wrong message from the ring. The answer carries 16 and the error is raised.
  always_comb begin
    give_prio = 1'b0;
    gathered  = '0;
    if (from_victim) begin
      give_prio = vst.prio;
      gathered  = (TokenBits + 1)'(vst.tokens);
    end else if (from_tag) begin
      give_prio = st.prio && !copy;
      gathered  = copy ? (TokenBits + 1)'(1) : (TokenBits + 1)'(st.tokens);
    end
    if (from_returns) begin
      gathered = gathered + ret_sum;
    end
    gather_over = gathered > FullTokens;
    give_tokens = gather_over ? FullTokens : gathered;
    send        = give_tokens != '0;
  end

  // Return lookup: a holder that is not leaving absorbs, anything else goes home
  assign absorb     = s1_lookup && ret_own_live && !s1_out_valid && holder;
  assign reinject   = s1_lookup && ret_own_live && !absorb;
  assign absorb_sum = (TokenBits + 1)'(st.tokens) + (TokenBits + 1)'(ret_own_tokens);

  always_comb begin
    tag_change = 1'b0;
    new_tokens = st.tokens;
    new_prio   = st.prio;
    if (from_tag) begin
      tag_change = 1'b1;
      if (copy) begin
        new_tokens = st.tokens - token_count_t'(1);
      end else begin
        // A line whose data is still to be sent stays reserved as leaving
        new_tokens = '0;
        new_prio   = st.prio;
      end
    end else if (absorb) begin
      tag_change = 1'b1;
      new_tokens = absorb_over ? token_count_t'(FullTokens) : token_count_t'(absorb_sum);
    end
  end

  always_comb begin
    probe      = 1'b0;
    probe_kind = PROBE_INVALIDATE;
    if (from_tag) begin
      if (new_tokens != '0) begin
        probe      = st.l1_unique;
        probe_kind = PROBE_DOWNGRADE;
      end else begin
        probe = st.l1_present;
      end
    end
  end

  assign absorb_over = absorb && (absorb_sum > FullTokens);
  assign overflow    = gather_over || absorb_over;

  // A dirty L1 answer reaches the tags some cycles after the issue window
  // sees it
  logic dirty_pending;

  always_comb begin
    dirty_pending = 1'b0;
    for (int k = 0; k < DirtyLines; k++) begin
      dirty_pending |= dirty_lines_i[k].valid && (dirty_lines_i[k].addr == s1_addr);
    end
  end

  // Outbound descriptor
  always_comb begin
    push_valid_o     = send || reinject;
    answer_o         = send;
    push_o           = '0;
    push_o.desc.addr = s1_addr;
    push_o.open_idx  = open_free_idx_i;
    if (reinject) begin
      push_o.desc.dest   = line_home(CFG, s1_addr);
      push_o.desc.fdest  = line_home(CFG, s1_addr);
      push_o.desc.tokens = ret_own_tokens;
      push_o.turn        = 1'b1;
      push_o.ret_valid   = 1'b1;
      push_o.ret_idx     = s1_ret_idx;
      push_o.open_valid  = open_free_valid_i;
    end else begin
      push_o.desc.dest          = s1_source;
      push_o.desc.fdest         = s1_source;
      push_o.desc.tokens        = token_count_t'(give_tokens);
      push_o.desc.prio          = give_prio;
      push_o.desc.store_pending = is_write;
      push_o.desc.way           = hit_way;
      push_o.desc.victim        = victim_idx;
      if (from_victim) begin
        push_o.desc.dirty     = vst.prio && vst.dirty;
        push_o.desc.data_src  = vst.prio ? SRC_VICTIM : SRC_NONE;
        push_o.victim_wait    = 1'b1;
        push_o.victim_release = 1'b1;
      end else if (from_tag) begin
        push_o.desc.dirty    = give_prio && (st.dirty || dirty_pending);
        push_o.desc.data_src = st.prio ? SRC_ARRAY : SRC_NONE;
        push_o.desc.free_way = st.prio && !copy;
      end
      push_o.probe      = probe;
      push_o.probe_kind = probe_kind;
      push_o.open_valid = give_prio && open_free_valid_i;
    end
  end

  // Home-slot reservation
  // The home slot may pass while the request is still in stage 0, before the
  // tags are read, and an answer that lets it go by can wait a whole extra
  // revolution. So stage 0 asks for the slot unless the line has an
  // outstanding MSHR (the request is then recorded, not answered), and only a
  // write asks for the token slot, because a read is answered with data or
  // not at all. Stage 1 asks only for the subring its answer will take.
  logic s0_tok_sign;
  logic s0_data_sign;
  logic s1_data_answer;
  logic s1_tok_answer;

  assign s0_data_sign   = req_valid && !(|s0_out_hit);
  assign s0_tok_sign    = s0_data_sign && (snoop_req_i.kind != REQ_GETS);

  assign s1_data_answer = (from_victim && vst.prio) || (from_tag && st.prio);
  assign s1_tok_answer  = (from_victim || from_tag || from_returns) && !s1_data_answer;

  assign reserve_tok_o  = s0_tok_sign || s1_tok_answer;
  assign reserve_data_o = s0_data_sign || s1_data_answer;

  // Side effects
  always_comb begin
    tag_wr_o.valid  = tag_change;
    tag_wr_o.addr   = s1_addr;
    tag_wr_o.way    = hit_way;
    tag_wr_o.tokens = new_tokens;
    tag_wr_o.prio   = new_prio;

    mshr_record_o.valid  = record;
    mshr_record_o.idx    = s1_out_idx;
    mshr_record_o.source = s1_source;
    mshr_record_o.write  = is_write;

    mshr_holder_o.valid = s1_alloc_valid && (tag_change || from_victim);
    mshr_holder_o.idx   = s1_alloc_idx;
    mshr_holder_o.state = '0;
    if (tag_change) begin
      mshr_holder_o.state.tokens = new_tokens;
      mshr_holder_o.state.prio = new_prio;
      mshr_holder_o.state.dirty = st.dirty;
      mshr_holder_o.state.l1_present = st.l1_present && !(probe && probe_kind == PROBE_INVALIDATE);
      mshr_holder_o.state.l1_unique = st.l1_unique && !probe;
    end

    victim_claim_o.valid = from_victim;
    victim_claim_o.idx = victim_idx;

    // A writer also marks the queued hand-on store-pending, whatever answers it
    open_merge_mask_o = '0;
    if (joins_prio) begin
      open_merge_mask_o = prio_hit;
    end else if (joins_hand_on) begin
      open_merge_mask_o = hand_on_hit;
    end else if (answers) begin
      open_merge_mask_o = is_write ? (turn_hit | turn_prio_hit) : turn_prio_hit;
    end
    if (is_req && is_write) begin
      open_merge_mask_o = open_merge_mask_o | hand_on_hit;
    end
    open_merge_o.source = s1_source;
    open_merge_o.write = is_write;

    ret_take_o = '0;
    if (from_returns) begin
      ret_take_o = ret_hit;
    end
    for (int i = 0; i < Returns; i++) begin
      if (absorb && (s1_ret_idx == RetIdxBits'(i))) begin
        ret_take_o[i] = 1'b1;
      end
    end
    ret_queue_valid_o = reinject;
    ret_queue_idx_o = s1_ret_idx;

    error_o.kinds = overflow ? error_bit(ERR_MERGE_OVERFLOW) : '0;
    error_o.addr  = s1_addr;
  end

  // Claims stay masked until the victim view has caught up
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claimed_q <= '0;
    end else begin
      for (int i = 0; i < Victims; i++) begin
        if ((from_victim && (victim_idx == victim_idx_t'(i))) ||
            (victim_pushed_i.valid && (victim_pushed_i.idx == victim_idx_t'(i)))) begin
          claimed_q[i] <= 1'b1;
        end else if (!victim_view_i[i].valid || !victim_view_i[i].unsent) begin
          claimed_q[i] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_one_mshr_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s0_valid |-> $onehot0(
      s0_out_hit | s0_alloc_hit
  ))
  else $error("tst_snoop_pipe: two MSHRs hold line %h", s0_addr);

  a_one_way_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid |-> $onehot0(way_hit))
  else $error("tst_snoop_pipe: line %h hits two ways", s1_addr);

  // A probe comes only with a tag answer, and the tags hold no tokens of a
  // line that a victim entry holds
  logic [Victims-1:0] victim_line;

  always_comb begin
    for (int i = 0; i < Victims; i++) begin
      victim_line[i] = victim_view_i[i].valid && (victim_view_i[i].addr == s1_addr);
    end
  end

  a_probe_not_victim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_valid_o && push_o.probe |-> victim_line == '0)
  else $error("tst_snoop_pipe: probe of line %h decided while a victim entry holds it", s1_addr);

  a_absorb_not_victim :
  assert property (@(posedge clk_i) disable iff (!rst_ni) absorb |-> victim_line == '0)
  else $error("tst_snoop_pipe: return absorbed into line %h, which a victim entry holds", s1_addr);

  a_one_victim_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid |-> $onehot0(victim_hit))
  else $error("tst_snoop_pipe: line %h in two victim entries", s1_addr);

  a_one_open_message_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid |-> $onehot0(
      prio_hit
  ) && $onehot0(
      hand_on_hit
  ))
  else $error("tst_snoop_pipe: two open messages of one kind for line %h", s1_addr);

  a_reinjection_has_open_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reinject |-> open_free_valid_i)
  else $error("tst_snoop_pipe: open-message table full at a return re-injection");

  a_line_on_this_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s0_valid |-> line_ring(
      CFG, s0_addr
  ) == 1'(RING))
  else $error("tst_snoop_pipe: line %h belongs to the other ring", s0_addr);

  a_tag_write_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tag_wr_o.valid |-> tag_wr_o.tokens <= token_count_t'(TokensPerLine))
  else $error("tst_snoop_pipe: tag write of %0d tokens for line %h", tag_wr_o.tokens, s1_addr);

  a_prio_answer_has_open_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_valid_o && push_o.desc.prio |-> push_o.open_valid)
  else $error("tst_snoop_pipe: open-message table full, merges for line %h would be lost", s1_addr);

  // Every answer asked for its home slot in stage 1, and in stage 0 before it
  logic check_tok_sign_q;
  logic check_data_sign_q;

  always_ff @(posedge clk_i) begin
    check_tok_sign_q  <= s0_tok_sign;
    check_data_sign_q <= s0_data_sign;
  end

  a_answer_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    answer_o |-> ((push_o.desc.data_src != SRC_NONE) ? reserve_data_o && check_data_sign_q
                                                     : reserve_tok_o && check_tok_sign_q))
  else $error("tst_snoop_pipe: answer for line %h without its home-slot reservation", s1_addr);

  a_prio_travels_with_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_valid_o && push_o.desc.prio |-> push_o.desc.data_src != SRC_NONE)
  else $error("tst_snoop_pipe: priority token without data for line %h", s1_addr);
`endif

endmodule
