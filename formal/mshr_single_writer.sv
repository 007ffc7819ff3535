// One MSHR entry: the L1 is granted unique only while the entry holds all 16
// tokens and P, and no token leaves while the L1 may hold the line unique
module mshr_single_writer (
  input logic                                                              clk_i,
  input logic                                                              rst_ni,
  input tst_pkg::stop_id_t                                                 stop_id_i,
  input logic                                                              alloc_i,
  input tst_pkg::mshr_alloc_t                                              alloc_data_i,
  input logic                                                              alloc_blocked_i,
  input logic                                                              alloc_blocker_i,
  input logic [1:0]                                                        in_flight_all_i,
  input logic                                                              merge_i,
  input tst_pkg::core_id_t                                                 merge_id_i,
  input tst_pkg::core_req_kind_e                                           merge_kind_i,
  input tst_pkg::mshr_take_t                                               take_tok_i,
  input tst_pkg::mshr_take_t                                               take_data_i,
  input tst_pkg::mshr_record_t                                             record_i,
  input tst_pkg::mshr_holder_t                                             holder_i,
  input tst_pkg::req_back_t                                                req_back_i,
  input tst_pkg::busy_line_t [tst_pkg::MaxRings-1:0][tst_pkg::SnoopStages-1:0] busy_i,
  input logic                                                              inject_done_i,
  input logic                                                              out_done_i,
  input logic                                                              rsp_done_i,
  input logic                                                              probe_locked_i,
  input logic                                                              probe_sent_i,
  input logic                                                              probe_done_i,
  input tst_pkg::probe_kind_e                                              probe_done_kind_i,
  input logic                                                              probe_had_copy_i,
  input logic                                                              probe_dirty_i,
  input logic                                                              l1_lost_i,
  input logic                                                              fill_done_i,
  input logic                                                              load_sent_i,
  input logic                                                              load_data_i
);

  import tst_pkg::*;

  localparam tst_cfg_t Cfg = '{
      NUM_STOPS: 4,
      MEM_STOP_ID: {4'd3, 4'd1},
      RING_COUNT: 1,
      EXCLUSIVE_GRANT: 1'b1,
      SETS: 16,
      WAYS: 2,
      MSHRS: 2,
      MERGES: 2,
      VICTIMS: 2,
      RETURN_ENTRIES: 2,
      RSP_QUEUE_DEPTH: 4
  };

  mshr_view_t   view_o;
  logic         free_o;
  logic         in_flight_o;
  logic         ring_o;
  line_addr_t   addr_o;
  logic         inject_req_o;
  logic         push_req_o;
  out_desc_t    push_o;
  logic         tag_req_o;
  tag_update_t  tag_o;
  logic         rsp_req_o;
  core_id_t     rsp_id_o;
  grant_e       rsp_grant_o;
  logic         rsp_has_data_o;
  logic         probe_req_o;
  probe_kind_e  probe_kind_o;
  logic         l1_unique_o;
  logic         fill_req_o;
  logic         load_req_o;
  logic         err_overflow_o;
  logic         err_unexpected_o;
  grant_e       rsp_done_grant_i;

  assign rsp_done_grant_i = rsp_grant_o;

  tst_mshr_entry #(
    .CFG(Cfg)
  ) dut (
    .*
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  // What the entry holds, from its ports alone
  logic [5:0] tokens_q;
  logic       prio_q;
  logic       l1_unique_q;
  logic       probe_wait_q;
  logic       load_wait_q;
  logic [5:0] tokens_d;
  logic       prio_d;
  logic       l1_unique_d;
  logic       pushed;

  assign pushed = out_done_i && push_req_o;

  always_comb begin
    tokens_d    = tokens_q;
    prio_d      = prio_q;
    l1_unique_d = l1_unique_q;
    if (take_tok_i.valid) begin
      tokens_d = tokens_d + (take_tok_i.copy ? 6'd1 : 6'(take_tok_i.tokens));
      prio_d   = prio_d || (take_tok_i.prio && !take_tok_i.copy);
    end
    if (take_data_i.valid) begin
      tokens_d = tokens_d + (take_data_i.copy ? 6'd1 : 6'(take_data_i.tokens));
      prio_d   = prio_d || (take_data_i.prio && !take_data_i.copy);
    end
    if (pushed) begin
      tokens_d = tokens_d - 6'(push_o.tokens);
      prio_d   = prio_d && !push_o.prio;
    end
    if (holder_i.valid) begin
      tokens_d    = 6'(holder_i.state.tokens);
      prio_d      = holder_i.state.prio && holder_i.state.tokens != '0;
      l1_unique_d = holder_i.state.l1_unique;
    end
    if (rsp_done_i && rsp_grant_o == GRANT_UNIQUE) l1_unique_d = 1'b1;
    if (probe_done_i) l1_unique_d = 1'b0;
    if (alloc_i) begin
      tokens_d    = 6'(alloc_data_i.state.tokens);
      prio_d      = alloc_data_i.state.prio && alloc_data_i.state.tokens != '0;
      l1_unique_d = alloc_data_i.kind != ALLOC_COLLECT && alloc_data_i.state.l1_unique;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tokens_q     <= '0;
      prio_q       <= 1'b0;
      l1_unique_q  <= 1'b0;
      probe_wait_q <= 1'b0;
      load_wait_q  <= 1'b0;
    end else begin
      tokens_q     <= tokens_d;
      prio_q       <= prio_d;
      l1_unique_q  <= l1_unique_d;
      probe_wait_q <= (probe_wait_q || probe_sent_i) && !probe_done_i;
      load_wait_q  <= (load_wait_q || load_sent_i) && !load_data_i;
    end
  end

  // A probe of this allocation still out
  logic probe_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_out_q <= 1'b0;
    end else begin
      probe_out_q <= (probe_out_q || probe_sent_i) && !probe_done_i && !alloc_i;
    end
  end

  // The core port drops a writeback, and clears the entry's L1 copy, only in
  // an entry that answers the L1 and does not count it unique, unless the
  // entry's own probe is still out. A holder note that gives the entry a
  // unique L1 copy in the same cycle would mean the tags count the L1 unique,
  // and such a writeback is written, not dropped.
  always_comb begin
    if (l1_lost_i) begin
      assume (!free_o && view_o.kind != REQ_COLLECT && (!l1_unique_o || probe_out_q));
      assume (!(holder_i.valid && holder_i.state.l1_unique));
    end
  end

  // The file, the stop and the core port keep their side of each handshake
  function automatic logic legal_state(line_state_t state, logic collect);
    return 32'(state.tokens) <= TokensPerLine
        && (32'(state.tokens) != TokensPerLine || state.prio)
        && (!state.l1_unique || (32'(state.tokens) == TokensPerLine && state.l1_present))
        && (!state.dirty || state.prio)
        && (!collect || (state.prio && 32'(state.tokens) < TokensPerLine));
  endfunction

  always_comb begin
    if (alloc_i) begin
      assume (free_o);
      assume (alloc_data_i.kind != 2'd3);
      assume (legal_state(alloc_data_i.state, alloc_data_i.kind == ALLOC_COLLECT));
      assume (alloc_data_i.state.tokens == '0 || alloc_data_i.data_in_array
              || alloc_data_i.kind == ALLOC_COLLECT);
    end
    if (holder_i.valid) begin
      assume (view_o.valid && !view_o.outstanding);
      assume (legal_state(holder_i.state, view_o.kind == REQ_COLLECT));
    end
    if (merge_i) assume (view_o.mergeable && !view_o.full && merge_kind_i != 2'd3);
    if (record_i.valid) assume (view_o.outstanding);
    if (req_back_i.valid) assume (in_flight_o);
    if (inject_done_i) assume (inject_req_o);
    if (out_done_i) assume (push_req_o || tag_req_o);
    if (rsp_done_i) assume (rsp_req_o);
    if (probe_sent_i) assume (probe_req_o && !probe_wait_q);
    if (probe_done_i) assume (probe_wait_q);
    if (load_sent_i) assume (load_req_o && !load_wait_q);
    if (load_data_i) assume (load_wait_q);
    if (fill_done_i) assume (fill_req_o);

    // Takes that the entry accepts, with the line's 16 tokens and one P kept
    assume (!err_unexpected_o && !err_overflow_o);
    if (take_tok_i.valid || take_data_i.valid) assume (view_o.outstanding);
    if (!pushed) assume (32'(tokens_d) <= TokensPerLine);
    if (take_tok_i.valid) assume (take_tok_i.tokens != '0);
    if (take_data_i.valid) assume (take_data_i.tokens != '0);
    assume (32'(prio_q) + 32'(take_tok_i.valid && take_tok_i.prio && !take_tok_i.copy)
            + 32'(take_data_i.valid && take_data_i.prio && !take_data_i.copy) <= 1);
    assume (32'(tokens_d) < TokensPerLine || prio_d);
  end

  always_comb begin
    if (rst_ni && started_q) begin
      if (rsp_req_o && rsp_grant_o == GRANT_UNIQUE) assert (32'(tokens_q) == TokensPerLine && prio_q);
      if (pushed && push_o.tokens != '0) assert (!l1_unique_q);
      if (tag_req_o && tag_o.state.l1_unique) assert (32'(tag_o.state.tokens) == TokensPerLine);
    end
  end

  // A unique grant after takes from the ring, and tokens handed on after the
  // L1 held the line unique and was probed
  logic took_q;
  logic was_unique_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      took_q       <= 1'b0;
      was_unique_q <= 1'b0;
    end else if (alloc_i) begin
      took_q       <= 1'b0;
      was_unique_q <= 1'b0;
    end else begin
      took_q       <= took_q || take_tok_i.valid || take_data_i.valid;
      was_unique_q <= was_unique_q || l1_unique_q;
    end
  end

  always_comb begin
    if (rst_ni && started_q) begin
      cover (rsp_done_i && rsp_grant_o == GRANT_UNIQUE && took_q);
      cover (pushed && push_o.tokens != '0 && was_unique_q);
    end
  end

endmodule
