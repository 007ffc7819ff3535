// One MSHR. It injects its request, gathers tokens, P and data from the takes
// the stop delivers, records the requests that pass while it is outstanding,
// and once complete answers the queued L1 requests in order, probing the L1
// first whenever it may hold the line unique. It then probes the L1 as far as
// the tokens it keeps demand and hands the line on, or goes on as a GETM when
// a queued write needs all 16 tokens.
module tst_mshr_entry #(
  parameter tst_pkg::tst_cfg_t CFG = tst_pkg::TstCfgDefault
) (
  input logic clk_i,
  input logic rst_ni,
  input tst_pkg::stop_id_t stop_id_i,
  output tst_pkg::mshr_view_t view_o,
  output logic free_o,
  output logic in_flight_o,
  output logic ring_o,
  output tst_pkg::line_addr_t addr_o,
  // allocation and merge
  input logic alloc_i,
  input tst_pkg::mshr_alloc_t alloc_data_i,
  input logic alloc_blocked_i,
  input logic [$clog2(CFG.MSHRS)-1:0] alloc_blocker_i,
  input logic [CFG.MSHRS-1:0] in_flight_all_i,
  input logic merge_i,
  input tst_pkg::core_id_t merge_id_i,
  input tst_pkg::core_req_kind_e merge_kind_i,
  // events of this entry's ring, already matched to this entry
  input tst_pkg::mshr_take_t take_tok_i,
  input tst_pkg::mshr_take_t take_data_i,
  input tst_pkg::mshr_record_t record_i,
  input tst_pkg::mshr_holder_t holder_i,
  input tst_pkg::req_back_t req_back_i,
  input tst_pkg::busy_line_t [tst_pkg::MaxRings-1:0][tst_pkg::SnoopStages-1:0] busy_i,
  // request injection
  output logic inject_req_o,
  input logic inject_done_i,
  // outbound push and tag write, performed together
  output logic push_req_o,
  output tst_pkg::out_desc_t push_o,
  output logic tag_req_o,
  output tst_pkg::tag_update_t tag_o,
  input logic out_done_i,
  // L1 response
  output logic rsp_req_o,
  output tst_pkg::core_id_t rsp_id_o,
  output tst_pkg::grant_e rsp_grant_o,
  output logic rsp_has_data_o,
  input logic rsp_done_i,
  input tst_pkg::grant_e rsp_done_grant_i,
  // L1 probe
  output logic probe_req_o,
  output tst_pkg::probe_kind_e probe_kind_o,
  input logic probe_locked_i,
  input logic probe_sent_i,
  input logic probe_done_i,
  input tst_pkg::probe_kind_e probe_done_kind_i,
  input logic probe_had_copy_i,
  input logic probe_dirty_i,
  // L1 copy as the core port needs it
  output logic l1_unique_o,
  input logic l1_lost_i,
  // data array
  output logic fill_req_o,
  input logic fill_done_i,
  output logic load_req_o,
  input logic load_sent_i,
  input logic load_data_i,
  // errors
  output logic err_overflow_o,
  output logic err_unexpected_o
);

  import tst_pkg::*;

  localparam int unsigned Merges = CFG.MERGES;
  localparam int unsigned SlotBits = (Merges > 1) ? $clog2(Merges) : 1;
  localparam int unsigned CountBits = $clog2(Merges + 1);
  localparam token_count_t AllTokens = token_count_t'(TokensPerLine);
  // A reads-only hand-on of all 16 tokens keeps P and one more token
  localparam token_count_t KeptTokens = token_count_t'(2);

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [CountBits-1:0] count_t;

  typedef enum logic [2:0] {
    PHASE_IDLE    = 3'd0,
    PHASE_INJECT  = 3'd1,
    PHASE_COLLECT = 3'd2,
    PHASE_RESPOND = 3'd3,
    PHASE_FINISH  = 3'd4,
    PHASE_HANDON  = 3'd5
  } phase_e;

  // The file has matched the index and writes the data into the fill buffer
  /* verilator lint_off UNUSEDSIGNAL */
  mshr_take_t   take_tok;
  mshr_take_t   take_data;
  mshr_record_t record;
  mshr_holder_t holder;
  /* verilator lint_on UNUSEDSIGNAL */

  assign take_tok  = take_tok_i;
  assign take_data = take_data_i;
  assign record    = record_i;
  assign holder    = holder_i;

  // Line and request
  phase_e phase_q, phase_d;
  ring_req_kind_e kind_q, kind_d;
  line_addr_t addr_q, addr_d;
  way_idx_t way_q, way_d;
  victim_idx_t victim_q, victim_d;
  logic ring_q, ring_d;

  // Tokens and data
  token_count_t tokens_q, tokens_d;
  logic prio_q, prio_d;
  logic dirty_q, dirty_d;
  logic buf_valid_q, buf_valid_d;
  logic buf_fill_q, buf_fill_d;
  logic arr_valid_q, arr_valid_d;
  logic l1_present_q, l1_present_d;
  logic l1_unique_q, l1_unique_d;
  logic l1_lost;

  // Requests seen while outstanding; fdest equal to this stop means none
  stop_id_t rec_fdest_q, rec_fdest_d;
  logic rec_store_q, rec_store_d;

  // Own request on the ring
  logic in_flight_q, in_flight_d;
  logic back_q, back_d;
  logic blocked_q, blocked_d;
  logic [$clog2(CFG.MSHRS)-1:0] blocker_q, blocker_d;

  // Queued L1 requests
  core_id_t [Merges-1:0] ids_q, ids_d;
  core_req_kind_e [Merges-1:0] kinds_q, kinds_d;
  slot_t head_q, head_d;
  count_t count_q, count_d;
  count_t accepted_q, accepted_d;

  // Side activities
  logic probe_wait_q, probe_wait_d;
  logic load_wait_q, load_wait_d;
  logic rearm_q, rearm_d;

  mshr_view_t view_q, view_d;

  // Busy line compare on the registered stages. The file holds back an offer
  // whose line is in stage 0, which is this cycle's ring input.
  // Each stage holds in this cycle what the stage before it held in the last,
  // so the match with stages 1 to 3 is taken a cycle early from stages 0 to 2
  // and the line the entry holds from the next edge on. That keeps the address
  // compare off the paths from the entry through the file's arbiters. A line
  // is only ever in its own ring's pipeline, so both rings are searched.
  logic busy_match;
  logic busy_match_d;
  logic busy_match_q;
  logic busy_any;

  always_comb begin
    busy_match_d = 1'b0;
    for (int r = 0; r < MaxRings; r++) begin
      for (int s = 0; s < SnoopStages - 1; s++) begin
        if (busy_i[r][s].valid && busy_i[r][s].addr == addr_d) begin
          busy_match_d = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_match_q <= 1'b0;
    end else begin
      busy_match_q <= busy_match_d;
    end
  end

  assign busy_match = busy_match_q;
  assign busy_any   = busy_match || (busy_i[ring_q][0].valid && busy_i[ring_q][0].addr == addr_q);

  // Takes of this cycle, decided by the stop in the last one
  logic tok_hit;
  logic data_hit;

  assign tok_hit  = take_tok.valid;
  assign data_hit = take_data.valid;

  // Decisions on the registered state
  stop_id_t home;
  logic outstanding;
  logic taking;
  logic rec_any;
  logic fwd_due;
  logic fwd_ready;
  logic send_all;
  logic keep_part;
  token_count_t kept_tokens;
  logic need_inv;
  logic need_down;
  logic finish_need;
  logic handon_ready;
  core_req_kind_e head_kind;
  logic head_write;
  logic head_ok;
  logic head_data;
  logic reprobe;
  logic respond_ready;

  assign outstanding = phase_q inside {PHASE_COLLECT, PHASE_RESPOND, PHASE_FINISH, PHASE_HANDON};

  // The stop takes for the entry from the cycle its request is injected, and
  // the take arrives a cycle later, when the entry is outstanding
  assign taking = outstanding;
  assign rec_any = rec_fdest_q != stop_id_i;
  assign home = line_home(CFG, addr_q);

  // Passive forwarding of a GETM or COLLECT that lacks P
  assign fwd_due = phase_q == PHASE_COLLECT && kind_q != REQ_GETS && !prio_q && rec_store_q &&
      rec_any && tokens_q != '0;
  // A take arriving now changes the tokens and P from the next cycle on, so
  // the forward is not offered in its cycle
  assign fwd_ready = fwd_due && !l1_present_q && !probe_wait_q && !probe_locked_i && !busy_match &&
      !tok_hit && !data_hit;

  // What the completed line keeps
  assign send_all = rec_any && (rec_store_q || (prio_q && tokens_q != AllTokens));
  assign keep_part = rec_any && !rec_store_q && prio_q && tokens_q == AllTokens;
  assign kept_tokens = send_all ? '0 : (keep_part ? KeptTokens : tokens_q);
  assign need_inv = kept_tokens == '0 && l1_present_q;
  assign need_down = !need_inv && kept_tokens != AllTokens && l1_unique_q;
  assign finish_need = kind_q != REQ_COLLECT && (need_inv || need_down);
  // A take decided in the cycle before the freeze can still arrive in the first
  // hand-on cycle; it sends the entry back to FINISH
  assign handon_ready = phase_q == PHASE_HANDON && !finish_need && !buf_fill_q &&
      !(rearm_q && head_ok) && !busy_match && !tok_hit && !data_hit;

  // Head of the L1 queue
  assign head_kind = kinds_q[head_q];
  assign head_write = head_kind != CORE_READ_SHARED;
  assign head_ok = !head_write || tokens_q == AllTokens;
  assign head_data = head_kind != CORE_UPGRADE || !l1_present_q;

  // While the L1 may hold the line unique it may have written it, so the next
  // answer waits for a probe to bring that write back
  assign reprobe = phase_q == PHASE_RESPOND && count_q != '0 && l1_unique_q;
  assign respond_ready = phase_q == PHASE_RESPOND && count_q != '0 && head_ok && !reprobe &&
      !probe_wait_q && !probe_locked_i;

  // Requests to the file
  assign inject_req_o = phase_q == PHASE_INJECT && !busy_match && !in_flight_q && !blocked_q &&
      !(kind_q == REQ_COLLECT && tokens_q == '0);

  // A response decided in the cycle of a clear would still count the L1 copy
  assign rsp_req_o = respond_ready && (!head_data || buf_valid_q) && !l1_lost_i;
  assign rsp_id_o = ids_q[head_q];
  assign rsp_has_data_o = head_data;
  assign rsp_grant_o = (head_write || (CFG.EXCLUSIVE_GRANT && tokens_q == AllTokens && !rec_any)) ?
      GRANT_UNIQUE : GRANT_SHARED;
  assign load_req_o = respond_ready && head_data && !buf_valid_q && arr_valid_q && !load_wait_q;

  assign fill_req_o = buf_fill_q && phase_q inside {PHASE_RESPOND, PHASE_FINISH};

  assign probe_req_o = !probe_wait_q &&
      ((fwd_due && l1_present_q) || (reprobe && !buf_fill_q) ||
       (phase_q == PHASE_FINISH && finish_need && !buf_fill_q && !(rearm_q && head_ok)));
  assign probe_kind_o = (fwd_due || reprobe || need_inv) ? PROBE_INVALIDATE : PROBE_DOWNGRADE;

  assign push_req_o = fwd_ready ||
      (handon_ready && (kind_q == REQ_COLLECT || send_all || keep_part));
  assign tag_req_o = handon_ready && kind_q != REQ_COLLECT;

  // Outbound message
  always_comb begin
    push_o = '0;
    push_o.addr = addr_q;
    push_o.way = way_q;
    push_o.victim = victim_q;
    push_o.store_pending = rec_store_q;
    if (phase_q == PHASE_COLLECT) begin
      // passive forward, tokens only
      push_o.dest = rec_fdest_q;
      push_o.fdest = rec_fdest_q;
      push_o.tokens = tokens_q;
      push_o.data_src = SRC_NONE;
    end else if (kind_q == REQ_COLLECT) begin
      push_o.dest = rec_any ? rec_fdest_q : home;
      push_o.fdest = push_o.dest;
      push_o.tokens = tokens_q;
      push_o.prio = prio_q;
      push_o.dirty = dirty_q;
      push_o.data_src = SRC_VICTIM;
    end else begin
      push_o.dest = rec_fdest_q;
      push_o.fdest = rec_fdest_q;
      push_o.tokens = keep_part ? AllTokens - KeptTokens : tokens_q;
      push_o.prio = send_all && prio_q;
      push_o.dirty = send_all && dirty_q;
      push_o.data_src = prio_q ? SRC_ARRAY : SRC_NONE;
      push_o.free_way = send_all && prio_q;
    end
  end

  // The core port sends a clear only in the cycle after a dropped writeback's
  // first beat, and never while a response of the line is on its way
  assign l1_lost = l1_lost_i && phase_q != PHASE_IDLE;

  // Tag write at hand-on; a way whose data leaves keeps P with no tokens until read out
  always_comb begin
    tag_o = '0;
    tag_o.addr = addr_q;
    tag_o.way = way_q;
    tag_o.mask = '1;
    tag_o.state.tokens = kept_tokens;
    tag_o.state.prio = prio_q;
    tag_o.state.dirty = dirty_q && !send_all;
    tag_o.state.l1_present = l1_present_q && !l1_lost;
    tag_o.state.l1_unique = l1_unique_q;
  end

  // Takes and records
  logic         prio_in;
  logic         dirty_in;
  logic         data_in;
  token_count_t merged_tokens;
  logic         overflow;
  logic         unexpected;
  stop_id_t     merged_fdest;
  logic         merged_store;
  logic         pushed_all;

  // Check a take against the view the stop decided from: last cycle's view with
  // last cycle's takes applied
  // Only the take flags are read
  /* verilator lint_off UNUSEDSIGNAL */
  mshr_view_t   seen_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else begin
      seen_q <= view_after_take(view_q, take_tok, take_data);
    end
  end

  tst_mshr_merge #(
    .CFG(CFG)
  ) u_merge (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .stop_id_i       (stop_id_i),
    .ring_i          (ring_q),
    .home_i          (home),
    .kind_i          (kind_q),
    .outstanding_i   (taking),
    .tokens_i        (tokens_q),
    .prio_i          (prio_q),
    .rec_fdest_i     (rec_fdest_q),
    .rec_store_i     (rec_store_q),
    .seen_take_all_i (seen_q.take_all),
    .seen_take_prio_i(seen_q.take_prio),
    .seen_take_copy_i(seen_q.take_copy),
    .take_tok_i      (take_tok),
    .take_data_i     (take_data),
    .record_i        (record),
    .prio_in_o       (prio_in),
    .dirty_in_o      (dirty_in),
    .data_in_o       (data_in),
    .tokens_o        (merged_tokens),
    .overflow_o      (overflow),
    .unexpected_o    (unexpected),
    .fdest_o         (merged_fdest),
    .store_o         (merged_store)
  );

  assign err_overflow_o = overflow;
  assign err_unexpected_o = unexpected;

  // A passive forward sends every token held. It is never offered in a cycle
  // with a take, so the push only clears the sum, after the adders.
  assign pushed_all = phase_q == PHASE_COLLECT && out_done_i;

  // Completion on the next state
  logic complete_d;

  always_comb begin
    unique case (kind_q)
      REQ_GETS: complete_d = (buf_valid_d || arr_valid_d) && tokens_d != '0;
      REQ_GETM: complete_d = (buf_valid_d || arr_valid_d) && tokens_d == AllTokens;
      default:  complete_d = tokens_d == AllTokens;
    endcase
  end

  // Queue tail, wrapping without a divide
  slot_t tail;

  always_comb begin
    logic [SlotBits:0] sum;
    sum  = {1'b0, head_q} + (SlotBits + 1)'(count_q);
    tail = (32'(sum) >= Merges) ? slot_t'(32'(sum) - Merges) : slot_t'(sum);
  end

  // Next state
  alloc_kind_e alloc_kind;
  logic alloc_held;
  logic alloc_complete;

  assign alloc_kind = alloc_data_i.kind;
  assign alloc_held = alloc_data_i.data_in_array || alloc_kind == ALLOC_COLLECT;

  // A line already held with the tokens its request needs
  assign alloc_complete = alloc_data_i.data_in_array && alloc_data_i.state.tokens != '0 &&
      (alloc_kind == ALLOC_GETS ||
       (alloc_kind == ALLOC_GETM && alloc_data_i.state.tokens == AllTokens));

  always_comb begin
    phase_d      = phase_q;
    kind_d       = kind_q;
    addr_d       = addr_q;
    way_d        = way_q;
    victim_d     = victim_q;
    ring_d       = ring_q;
    tokens_d     = tokens_q;
    prio_d       = prio_q;
    dirty_d      = dirty_q;
    buf_valid_d  = buf_valid_q;
    buf_fill_d   = buf_fill_q;
    arr_valid_d  = arr_valid_q;
    l1_present_d = l1_present_q;
    l1_unique_d  = l1_unique_q;
    rec_fdest_d  = rec_fdest_q;
    rec_store_d  = rec_store_q;
    in_flight_d  = in_flight_q;
    back_d       = back_q;
    blocked_d    = blocked_q && in_flight_all_i[blocker_q];
    blocker_d    = blocker_q;
    ids_d        = ids_q;
    kinds_d      = kinds_q;
    head_d       = head_q;
    count_d      = count_q;
    accepted_d   = accepted_q;
    probe_wait_d = probe_wait_q;
    load_wait_d  = load_wait_q;
    rearm_d      = rearm_q;

    // Own request back after its revolution, also after the entry has freed
    if (in_flight_q && req_back_i.valid && req_back_i.addr == addr_q) begin
      in_flight_d = 1'b0;
      back_d = 1'b1;
    end

    // Takes and records
    if (taking) begin
      tokens_d = pushed_all ? '0 : merged_tokens;
      prio_d = prio_q || prio_in;
      dirty_d = dirty_q || dirty_in;
      rec_fdest_d = merged_fdest;
      rec_store_d = merged_store;
    end

    // Fill buffer and data array copy
    if (fill_done_i) begin
      buf_fill_d  = 1'b0;
      arr_valid_d = 1'b1;
    end
    if (load_data_i) begin
      load_wait_d = 1'b0;
      buf_valid_d = 1'b1;
    end
    if (load_sent_i) begin
      load_wait_d = 1'b1;
    end
    if (pushed_all) begin
      buf_valid_d = 1'b0;
      buf_fill_d  = 1'b0;
      arr_valid_d = 1'b0;
    end
    if (data_in) begin
      // while the array holds a copy, tokens were held throughout and the data is the same
      buf_valid_d = 1'b1;
      buf_fill_d  = buf_fill_d || !arr_valid_d;
    end

    // L1 probes
    if (probe_sent_i) begin
      probe_wait_d = 1'b1;
    end
    if (probe_done_i) begin
      probe_wait_d = 1'b0;
      l1_unique_d  = 1'b0;
      // An L1 that answers from its writeback buffer keeps no copy, so a
      // downgrade never brings back a copy that a dropped writeback cleared
      l1_present_d = l1_present_q && probe_done_kind_i == PROBE_DOWNGRADE && probe_had_copy_i;
      if (probe_dirty_i) begin
        // the core port has written the L1's line into the array
        dirty_d = 1'b1;
        buf_valid_d = 1'b0;
        arr_valid_d = 1'b1;
      end
    end

    // L1 queue
    if (rsp_done_i) begin
      head_d = (32'(head_q) == Merges - 1) ? '0 : head_q + 1'b1;
      l1_present_d = 1'b1;
      l1_unique_d = l1_unique_q || rsp_done_grant_i == GRANT_UNIQUE;
    end
    if (merge_i) begin
      ids_d[tail] = merge_id_i;
      kinds_d[tail] = merge_kind_i;
      accepted_d = accepted_q + 1'b1;
    end
    count_d = count_q + count_t'(merge_i) - count_t'(rsp_done_i);

    unique case (phase_q)
      PHASE_IDLE: begin
        if (alloc_i) begin
          phase_d = PHASE_INJECT;
          unique case (alloc_kind)
            ALLOC_GETS: kind_d = REQ_GETS;
            ALLOC_GETM: kind_d = REQ_GETM;
            default:    kind_d = REQ_COLLECT;
          endcase
          addr_d = alloc_data_i.addr;
          way_d = alloc_data_i.way;
          victim_d = alloc_data_i.victim;
          ring_d = line_ring(CFG, alloc_data_i.addr);
          tokens_d = alloc_held ? alloc_data_i.state.tokens : '0;
          prio_d = alloc_held && alloc_data_i.state.prio && alloc_data_i.state.tokens != '0;
          dirty_d = prio_d && alloc_data_i.state.dirty;
          buf_valid_d = 1'b0;
          buf_fill_d = 1'b0;
          arr_valid_d = alloc_data_i.data_in_array && alloc_data_i.state.tokens != '0;
          l1_present_d = alloc_kind != ALLOC_COLLECT && alloc_data_i.state.l1_present;
          l1_unique_d = alloc_kind != ALLOC_COLLECT && alloc_data_i.state.l1_unique;
          rec_fdest_d = stop_id_i;
          rec_store_d = 1'b0;
          back_d = 1'b0;
          blocked_d = alloc_blocked_i;
          blocker_d = alloc_blocker_i;
          head_d = '0;
          probe_wait_d = 1'b0;
          load_wait_d = 1'b0;
          rearm_d = 1'b0;
          if (alloc_kind == ALLOC_COLLECT) begin
            count_d = '0;
            accepted_d = count_t'(Merges);
          end else begin
            ids_d[0] = alloc_data_i.core_id;
            kinds_d[0] = alloc_data_i.core_kind;
            count_d = count_t'(1);
            accepted_d = count_t'(1);
          end
          // it sends no request and answers after probing the L1
          if (alloc_complete) begin
            phase_d = PHASE_RESPOND;
          end
        end
      end

      PHASE_INJECT: begin
        // The entry's copy of its line follows the snoop engine until the request leaves
        if (holder.valid) begin
          tokens_d = holder.state.tokens;
          prio_d = holder.state.prio && holder.state.tokens != '0;
          dirty_d = prio_d && holder.state.dirty;
          l1_present_d = holder.state.l1_present;
          l1_unique_d = holder.state.l1_unique;
          if (holder.state.tokens == '0) begin
            arr_valid_d = 1'b0;
            buf_valid_d = 1'b0;
          end
        end
        if (inject_done_i) begin
          phase_d = PHASE_COLLECT;
          in_flight_d = 1'b1;
          back_d = 1'b0;
        end else if (kind_q == REQ_COLLECT && tokens_q == '0 && !busy_any) begin
          // the victim answered a request with everything, nothing is left to collect
          phase_d = PHASE_IDLE;
        end
      end

      PHASE_COLLECT: begin
        if (complete_d) begin
          phase_d = kind_q == REQ_COLLECT ? PHASE_HANDON : PHASE_RESPOND;
        end
      end

      PHASE_RESPOND: begin
        if (count_d == '0) begin
          phase_d = PHASE_FINISH;
          rearm_d = 1'b0;
        end else if (count_q != '0 && !head_ok) begin
          // a queued write needs all 16 tokens, so the entry goes on as a GETM
          phase_d = PHASE_FINISH;
          rearm_d = 1'b1;
        end
      end

      PHASE_FINISH: begin
        if (rearm_q && head_ok) begin
          // a take has brought every token, so the queued write is answered here
          phase_d = PHASE_RESPOND;
          rearm_d = 1'b0;
        end else if (!finish_need && !probe_wait_q && !probe_locked_i && !buf_fill_q &&
                     !tok_hit && !data_hit) begin
          // a take in this cycle can change what is kept, so the freeze waits a cycle
          phase_d = PHASE_HANDON;
        end
      end

      PHASE_HANDON: begin
        if (finish_need || buf_fill_q || (rearm_q && head_ok) || tok_hit || data_hit) begin
          phase_d = PHASE_FINISH;
        end else if (out_done_i) begin
          if (rearm_q) begin
            phase_d = PHASE_INJECT;
            kind_d = REQ_GETM;
            tokens_d = kept_tokens;
            prio_d = prio_q && !send_all;
            dirty_d = dirty_q && !send_all;
            arr_valid_d = kept_tokens != '0;
            buf_valid_d = buf_valid_q && kept_tokens != '0;
            buf_fill_d = 1'b0;
            rec_fdest_d = stop_id_i;
            rec_store_d = 1'b0;
            back_d = 1'b0;
            rearm_d = 1'b0;
          end else begin
            phase_d = PHASE_IDLE;
          end
        end
      end

      default: phase_d = PHASE_IDLE;
    endcase

    // A writeback that crossed a probe answer was dropped: the L1 answered
    // from its writeback buffer and kept nothing
    if (l1_lost) begin
      l1_present_d = 1'b0;
      l1_unique_d  = 1'b0;
    end
  end

  // View for the stop, the snoop engine and the core port
  always_comb begin
    logic frozen;
    logic outstanding_d;
    logic gets_d;
    frozen = phase_d == PHASE_HANDON;
    outstanding_d = phase_d inside {PHASE_COLLECT, PHASE_RESPOND, PHASE_FINISH, PHASE_HANDON};
    gets_d = kind_d == REQ_GETS;
    view_d = '0;
    view_d.valid = phase_d != PHASE_IDLE;
    view_d.outstanding = outstanding_d;
    view_d.addr = addr_d;
    view_d.way = way_d;
    view_d.kind = kind_d;
    // a requestor without P takes only P, and a reader may copy once its request is back
    // an entry waiting to inject shows the flags it takes with in its injection cycle
    view_d.take_all = (outstanding_d || phase_d == PHASE_INJECT) && !frozen && prio_d;
    view_d.take_prio = (outstanding_d || phase_d == PHASE_INJECT) && !frozen && !prio_d;
    view_d.take_copy = view_d.take_prio && gets_d && back_d && !(buf_valid_d || arr_valid_d);
    // a reader that recorded a store may also copy from a store-pending message
    view_d.store_recorded = rec_store_d;
    view_d.mergeable = phase_d inside {PHASE_INJECT, PHASE_COLLECT, PHASE_RESPOND} &&
        kind_d != REQ_COLLECT && 32'(accepted_d) < Merges;
    view_d.full = phase_d != PHASE_IDLE && kind_d != REQ_COLLECT && 32'(accepted_d) >= Merges;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= PHASE_IDLE;
      kind_q       <= REQ_GETS;
      addr_q       <= '0;
      way_q        <= '0;
      victim_q     <= '0;
      ring_q       <= 1'b0;
      tokens_q     <= '0;
      prio_q       <= 1'b0;
      dirty_q      <= 1'b0;
      buf_valid_q  <= 1'b0;
      buf_fill_q   <= 1'b0;
      arr_valid_q  <= 1'b0;
      l1_present_q <= 1'b0;
      l1_unique_q  <= 1'b0;
      rec_fdest_q  <= '0;
      rec_store_q  <= 1'b0;
      in_flight_q  <= 1'b0;
      back_q       <= 1'b0;
      blocked_q    <= 1'b0;
      blocker_q    <= '0;
      ids_q        <= '0;
      kinds_q      <= '{default: CORE_READ_SHARED};
      head_q       <= '0;
      count_q      <= '0;
      accepted_q   <= '0;
      probe_wait_q <= 1'b0;
      load_wait_q  <= 1'b0;
      rearm_q      <= 1'b0;
      view_q       <= '0;
    end else begin
      phase_q      <= phase_d;
      kind_q       <= kind_d;
      addr_q       <= addr_d;
      way_q        <= way_d;
      victim_q     <= victim_d;
      ring_q       <= ring_d;
      tokens_q     <= tokens_d;
      prio_q       <= prio_d;
      dirty_q      <= dirty_d;
      buf_valid_q  <= buf_valid_d;
      buf_fill_q   <= buf_fill_d;
      arr_valid_q  <= arr_valid_d;
      l1_present_q <= l1_present_d;
      l1_unique_q  <= l1_unique_d;
      rec_fdest_q  <= rec_fdest_d;
      rec_store_q  <= rec_store_d;
      in_flight_q  <= in_flight_d;
      back_q       <= back_d;
      blocked_q    <= blocked_d;
      blocker_q    <= blocker_d;
      ids_q        <= ids_d;
      kinds_q      <= kinds_d;
      head_q       <= head_d;
      count_q      <= count_d;
      accepted_q   <= accepted_d;
      probe_wait_q <= probe_wait_d;
      load_wait_q  <= load_wait_d;
      rearm_q      <= rearm_d;
      view_q       <= view_d;
    end
  end

  assign view_o      = view_q;
  assign l1_unique_o = l1_unique_q;
  assign free_o      = phase_q == PHASE_IDLE && !in_flight_q;
  assign in_flight_o = in_flight_q;
  assign ring_o      = ring_q;
  assign addr_o      = addr_q;

`ifndef SYNTHESIS
  a_forward_without_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pushed_all |-> !(tok_hit || data_hit))
  else $error("tst_mshr_entry: passive forward in a cycle with a take");
  a_tokens_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tokens_q <= AllTokens)
  else $error("tst_mshr_entry: %0d tokens", tokens_q);
  a_dirty_needs_prio :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dirty_q |-> prio_q)
  else $error("tst_mshr_entry: dirty without P");
  a_queue_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count_q) <= Merges && count_q <= accepted_q)
  else $error("tst_mshr_entry: queue count %0d of %0d accepted", count_q, accepted_q);
  a_merge_when_mergeable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_i |-> view_q.mergeable)
  else $error("tst_mshr_entry: merge into an entry that is not mergeable");
  a_merge_not_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    merge_i |-> 32'(accepted_q) < Merges && !view_q.full)
  else $error("tst_mshr_entry: merge into an entry that holds %0d requests", accepted_q);
  // Single writer: the L1 is granted unique only with all 16 tokens and P
  // here, and no token leaves while the L1 may still hold the line unique
  a_unique_needs_all_tokens :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_req_o && rsp_grant_o == GRANT_UNIQUE |-> tokens_q == AllTokens && prio_q)
  else $error("tst_mshr_entry: unique grant with %0d tokens", tokens_q);

  a_no_tokens_leave_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_done_i && push_req_o && push_o.tokens != '0 |-> !l1_unique_q)
  else $error("tst_mshr_entry: tokens handed on while the L1 may hold the line unique");

  a_unique_kept_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tag_req_o && tag_o.state.l1_unique |-> tag_o.state.tokens == AllTokens)
  else $error("tst_mshr_entry: L1 left unique with %0d tokens in the tags", tag_o.state.tokens);

  a_no_answer_to_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_done_i |-> !l1_unique_q)
  else $error("tst_mshr_entry: answer while the L1 may hold the line unique");
  a_lost_not_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_lost |-> !l1_unique_q || probe_wait_q || probe_done_i)
  else $error("tst_mshr_entry: L1 copy dropped while the L1 may hold the line unique");
  a_lost_after_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_lost_i |-> phase_q != PHASE_IDLE && kind_q != REQ_COLLECT)
  else $error("tst_mshr_entry: L1 copy dropped in an entry that does not answer the L1");
  a_lost_no_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) l1_lost_i |-> !rsp_done_i)
  else $error("tst_mshr_entry: L1 copy dropped while an answer is on its way");
  a_alloc_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> free_o)
  else $error("tst_mshr_entry: allocation of a busy entry");
  a_inject_when_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inject_done_i |-> inject_req_o)
  else $error("tst_mshr_entry: injected without a request");
  a_out_when_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_done_i |-> (push_req_o || tag_req_o))
  else $error("tst_mshr_entry: push or tag write without a request");
  logic busy_match_now;

  always_comb begin
    busy_match_now = 1'b0;
    for (int s = 1; s < SnoopStages; s++) begin
      if (busy_i[ring_q][s].valid && busy_i[ring_q][s].addr == addr_q) begin
        busy_match_now = 1'b1;
      end
    end
  end

  a_busy_match_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_match == busy_match_now)
  else $error("tst_mshr_entry: early busy match disagrees with the stages");
  a_no_busy_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (push_req_o || tag_req_o || inject_req_o) |-> !busy_match)
  else $error("tst_mshr_entry: request for a line in the snoop pipeline");
  a_record_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record.valid |-> outstanding)
  else $error("tst_mshr_entry: record for an entry that is not outstanding");
  a_holder_not_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) holder.valid |-> phase_q == PHASE_INJECT)
  else $error("tst_mshr_entry: holder note for an entry that is not waiting to inject");
  a_rsp_when_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_done_i |-> phase_q == PHASE_RESPOND && count_q != '0)
  else $error("tst_mshr_entry: response done with nothing queued");
  a_probe_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe_sent_i |-> !probe_wait_q)
  else $error("tst_mshr_entry: second probe while one is outstanding");
  a_probe_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe_done_i |-> probe_wait_q)
  else $error("tst_mshr_entry: probe done without a probe");
  a_load_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_data_i |-> load_wait_q)
  else $error("tst_mshr_entry: line load data without a load");
  a_respond_has_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (respond_ready && head_data) |-> (buf_valid_q || arr_valid_q || load_wait_q))
  else $error("tst_mshr_entry: response due with no copy of the line");
  a_view_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!view_q.outstanding || view_q.valid) && (!view_q.take_copy || view_q.take_prio) &&
    !(view_q.take_all && view_q.take_prio))
  else $error("tst_mshr_entry: inconsistent view");
`endif

endmodule
