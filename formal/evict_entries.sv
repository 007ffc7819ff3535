// Eviction unit with two entries: each victim takes exactly one entry, its
// tokens leave exactly once, and the entry frees only after they have left
// and every message that reads its buffered line has released it
module evict_entries (
  input logic                                                              clk_i,
  input logic                                                              rst_ni,
  input logic                                                              victim_valid_i,
  input tst_pkg::victim_req_t                                              victim_i,
  input tst_pkg::victim_event_t [tst_pkg::MaxRings-1:0]                    claim_i,
  input tst_pkg::victim_event_t [tst_pkg::MaxRings-1:0]                    release_i,
  input tst_pkg::busy_line_t [tst_pkg::MaxRings-1:0][tst_pkg::SnoopStages-1:0] busy_i,
  input logic                                                              probe_ready_i,
  input tst_pkg::probe_done_t                                              probe_done_i,
  input logic                                                              capture_ready_i,
  input tst_pkg::victim_event_t                                            capture_done_i,
  input logic                                                              tag_upd_ready_i,
  input logic [tst_pkg::MaxRings-1:0]                                      out_ready_i,
  input logic                                                              collect_ready_i,
  input logic [tst_pkg::MaxRings-1:0]                                      req_inject_valid_i,
  input tst_pkg::ring_req_t [tst_pkg::MaxRings-1:0]                        req_inject_i,
  input logic [tst_pkg::MaxRings-1:0]                                      req_inject_ready_i
);

  import tst_pkg::*;

  localparam int unsigned Entries = 2;

  localparam tst_cfg_t Cfg = '{
      NUM_STOPS: 4,
      MEM_STOP_ID: {4'd3, 4'd1},
      RING_COUNT: 1,
      EXCLUSIVE_GRANT: 1'b1,
      SETS: 16,
      WAYS: 2,
      MSHRS: 2,
      MERGES: 2,
      VICTIMS: Entries,
      RETURN_ENTRIES: 2,
      RSP_QUEUE_DEPTH: 4
  };

  logic                                victim_ready_o;
  victim_view_t [Entries-1:0]          view_o;
  logic                                probe_valid_o;
  probe_req_t                          probe_o;
  logic                                capture_valid_o;
  victim_capture_t                     capture_o;
  logic                                tag_upd_valid_o;
  tag_update_t                         tag_upd_o;
  logic         [MaxRings-1:0]         out_valid_o;
  out_desc_t    [MaxRings-1:0]         out_o;
  logic                                collect_valid_o;
  mshr_alloc_t                         collect_o;
  error_event_t                        error_o;
  event_pulses_t                       events_o;
  stop_id_t                            stop_id_i;

  assign stop_id_i = '0;

  tst_evict #(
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

  // Each entry as seen from the ports
  logic                       take;
  logic         [Entries-1:0] valid_q;
  logic         [Entries-1:0] owed_q;
  logic         [Entries-1:0] handed_q;
  logic         [Entries-1:0] claimed_q;
  logic         [Entries-1:0] capture_wait_q;
  logic         [1:0]         readers_q      [Entries];
  token_count_t [Entries-1:0] tokens_q;
  logic         [3:0]         probes_q;
  logic                       take_q;
  line_addr_t                 take_addr_q;
  token_count_t               take_tokens_q;

  assign take = victim_valid_i && victim_ready_o;

  logic [Entries-1:0] rose;

  always_comb begin
    for (int i = 0; i < Entries; i++) rose[i] = view_o[i].valid && !valid_q[i];
  end

  // Per entry, this cycle
  logic [Entries-1:0] sent_home;
  logic [Entries-1:0] handed_now;
  logic [Entries-1:0] claimed_now;
  logic [Entries-1:0] injected_now;
  logic [Entries-1:0] released_now;
  logic [Entries-1:0] reads_now;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      sent_home[i]    = 1'b0;
      claimed_now[i]  = 1'b0;
      injected_now[i] = 1'b0;
      released_now[i] = 1'b0;
      reads_now[i]    = 1'b0;
      for (int r = 0; r < MaxRings; r++) begin
        if (out_valid_o[r] && out_ready_i[r] && out_o[r].victim == victim_idx_t'(i)
            && !claimed_q[i]) begin
          sent_home[i] = 1'b1;
          reads_now[i] = out_o[r].data_src == SRC_VICTIM;
        end
        claimed_now[i] |= claim_i[r].valid && claim_i[r].idx == victim_idx_t'(i);
        released_now[i] |= release_i[r].valid && release_i[r].idx == victim_idx_t'(i);
        injected_now[i] |= req_inject_valid_i[r] && req_inject_ready_i[r]
                           && req_inject_i[r].kind == REQ_COLLECT
                           && req_inject_i[r].addr == view_o[i].addr;
      end
      handed_now[i] = collect_valid_o && collect_ready_i && collect_o.victim == victim_idx_t'(i)
                      && !claimed_q[i];
      injected_now[i] &= handed_q[i] && owed_q[i] && !claimed_q[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q        <= '0;
      owed_q         <= '0;
      handed_q       <= '0;
      claimed_q      <= '0;
      capture_wait_q <= '0;
      readers_q      <= '{default: '0};
      tokens_q       <= '0;
      probes_q       <= '0;
      take_q         <= 1'b0;
      take_addr_q    <= '0;
      take_tokens_q  <= '0;
    end else begin
      take_q        <= take;
      take_addr_q   <= victim_i.addr;
      take_tokens_q <= victim_i.state.tokens;
      probes_q      <= probes_q + 4'(probe_valid_o && probe_ready_i) - 4'(probe_done_i.valid);
      for (int i = 0; i < Entries; i++) begin
        valid_q[i] <= view_o[i].valid;
        if (view_o[i].valid && !valid_q[i]) begin
          owed_q[i]         <= 1'b1;
          handed_q[i]       <= 1'b0;
          claimed_q[i]      <= 1'b0;
          capture_wait_q[i] <= 1'b0;
          readers_q[i]      <= '0;
          tokens_q[i]       <= view_o[i].state.tokens;
        end else begin
          if (sent_home[i] || injected_now[i] || claimed_now[i]) owed_q[i] <= 1'b0;
          if (handed_now[i]) handed_q[i] <= 1'b1;
          if (claimed_now[i]) claimed_q[i] <= 1'b1;
          // A claim of a handed entry leaves its COLLECT nothing to collect, so
          // the MSHR drops it and the claim's answer is the reader instead
          readers_q[i] <= readers_q[i] + 2'(reads_now[i] || handed_now[i])
                          + 2'(claimed_now[i] && !handed_q[i]) - 2'(released_now[i]);
        end
        if (capture_valid_o && capture_ready_i && capture_o.victim == victim_idx_t'(i)) begin
          capture_wait_q[i] <= 1'b1;
        end
        if (capture_done_i.valid && capture_done_i.idx == victim_idx_t'(i)) begin
          capture_wait_q[i] <= 1'b0;
        end
      end
    end
  end

  function automatic logic in_pipe(int ring, line_addr_t addr);
    logic hit;
    hit = 1'b0;
    for (int s = 0; s < SnoopStages; s++) begin
      hit |= busy_i[ring][s].valid && busy_i[ring][s].addr == addr;
    end
    return hit;
  endfunction

  // The core port, the snoop engines and the MSHR file keep their side. One
  // ring is enough here, and three address bits keep the lines apart.
  always_comb begin
    assume (!claim_i[1].valid && !release_i[1].valid && !req_inject_valid_i[1]);
    assume (victim_i.addr[LineAddrBits-1:3] == '0);
    assume (req_inject_i[0].addr[LineAddrBits-1:3] == '0);
    for (int s = 0; s < SnoopStages; s++) assume (busy_i[0][s].addr[LineAddrBits-1:3] == '0);
    if (victim_valid_i) begin
      assume (victim_i.state.tokens != '0 && 32'(victim_i.state.tokens) <= TokensPerLine);
      assume (32'(victim_i.state.tokens) != TokensPerLine || victim_i.state.prio);
      for (int i = 0; i < Entries; i++) begin
        assume (!view_o[i].valid || view_o[i].addr != victim_i.addr);
      end
    end
    for (int r = 0; r < MaxRings; r++) begin
      if (claim_i[r].valid) begin
        assume (32'(claim_i[r].idx) < Entries && view_o[claim_i[r].idx].unsent);
        assume (!injected_now[claim_i[r].idx]);
      end
      if (release_i[r].valid) begin
        assume (32'(release_i[r].idx) < Entries && readers_q[release_i[r].idx] != '0);
        assume (!claimed_now[release_i[r].idx]);
      end
      if (req_inject_valid_i[r] && req_inject_ready_i[r] && req_inject_i[r].kind == REQ_COLLECT) begin
        assume (|injected_now);
      end
    end
    assume (!(claim_i[0].valid && claim_i[1].valid && claim_i[0].idx == claim_i[1].idx));

    // A claim comes from a request of the line in the snoop pipeline, and the
    // takers refuse an offer while its line is there
    for (int r = 0; r < MaxRings; r++) begin
      if (claim_i[r].valid) assume (in_pipe(r, view_o[claim_i[r].idx].addr));
      if (out_valid_o[r] && out_ready_i[r]) assume (!in_pipe(r, out_o[r].addr));
    end
    if (collect_valid_o && collect_ready_i) begin
      assume (!in_pipe(0, collect_o.addr) && !in_pipe(1, collect_o.addr));
    end
    assume (!(release_i[0].valid && release_i[1].valid && release_i[0].idx == release_i[1].idx));
    if (probe_done_i.valid) assume (probes_q != '0);
    if (capture_done_i.valid) begin
      assume (32'(capture_done_i.idx) < Entries && capture_wait_q[capture_done_i.idx]);
    end
  end

  always_comb begin
    if (rst_ni && started_q) begin
      // One entry per victim, holding its line and count
      assert (32'($countones(rose)) == 32'(take_q));
      for (int i = 0; i < Entries; i++) begin
        if (view_o[i].valid && !valid_q[i]) begin
          assert (view_o[i].addr == take_addr_q && view_o[i].state.tokens == take_tokens_q);
        end

        // Tokens leave once, and the entry stays until they have and its line is no longer read
        if (sent_home[i] || handed_now[i]) assert (owed_q[i] && !handed_q[i]);
        if (valid_q[i] && !view_o[i].valid) assert (!owed_q[i] && readers_q[i] == '0);
      end
    end
  end

  always_comb begin
    if (rst_ni && started_q) begin
      cover (valid_q[0] && !view_o[0].valid && handed_q[0] && !claimed_q[0]);
      cover (valid_q[1] && !view_o[1].valid && claimed_q[1] && take_q);
      cover (valid_q[0] && !view_o[0].valid && !handed_q[0] && !claimed_q[0] && view_o[1].valid);
    end
  end

endmodule
