// Merge limit of the core request buffer.
// We count, for every MSHR, the requests accepted for its line since it was
// allocated, the allocating one included, and hold a request whose line has
// an MSHR at CFG.MERGES. The count starts from the buffered requests for the
// line when the MSHR appears in its view, one cycle after the allocation.
module tst_core_merge_limit #(
  parameter tst_pkg::tst_cfg_t CFG         = tst_pkg::TstCfgDefault,
  parameter int unsigned       REQ_ENTRIES = 4
) (
  input logic clk_i,
  input logic rst_ni,

  input tst_pkg::mshr_view_t [CFG.MSHRS-1:0] mshr_view_i,

  // offered and accepted request
  input  tst_pkg::line_addr_t offer_addr_i,
  input  logic                accept_i,
  output logic                hold_o,
  output logic                mshr_match_o,

  // buffered requests, allocation from the head
  input logic                [REQ_ENTRIES-1:0] buffer_valid_i,
  input tst_pkg::line_addr_t [REQ_ENTRIES-1:0] buffer_addr_i,
  input logic                                  alloc_i,
  input tst_pkg::line_addr_t                   alloc_addr_i
);

  import tst_pkg::*;

  localparam int unsigned Mshrs = CFG.MSHRS;
  localparam int unsigned Merges = CFG.MERGES;
  localparam int unsigned ClaimBits = $clog2(Merges + REQ_ENTRIES + 1);

  typedef logic [ClaimBits-1:0] claim_t;
  typedef logic [Mshrs-1:0] mshr_mask_t;

  claim_t [Mshrs-1:0] claim_q;
  claim_t [Mshrs-1:0] claim;
  mshr_mask_t seen_q;
  mshr_mask_t fresh;
  mshr_mask_t offer_match;
  mshr_mask_t at_limit;
  logic start_valid_q;
  claim_t start_q;
  claim_t start_d;

  // Requests for the allocated line, the head that allocates included
  always_comb begin
    start_d = claim_t'(accept_i && offer_addr_i == alloc_addr_i);
    for (int e = 0; e < REQ_ENTRIES; e++) begin
      start_d += claim_t'(buffer_valid_i[e] && buffer_addr_i[e] == alloc_addr_i);
    end
  end

  // A collect holds no core request and is never counted
  always_comb begin
    for (int m = 0; m < Mshrs; m++) begin
      fresh[m] = mshr_view_i[m].valid && !seen_q[m] && mshr_view_i[m].kind != REQ_COLLECT;
      claim[m] = fresh[m] ? start_q : claim_q[m];
      offer_match[m] = mshr_view_i[m].valid && mshr_view_i[m].kind != REQ_COLLECT &&
          mshr_view_i[m].addr == offer_addr_i;
      at_limit[m] = 32'(claim[m]) >= Merges;
    end
  end

  assign hold_o = |(offer_match & at_limit);
  assign mshr_match_o = |offer_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q <= '0;
      seen_q <= '0;
      start_valid_q <= 1'b0;
      start_q <= '0;
    end else begin
      for (int m = 0; m < Mshrs; m++) begin
        seen_q[m] <= mshr_view_i[m].valid;
        if (!mshr_view_i[m].valid) begin
          claim_q[m] <= '0;
        end else begin
          claim_q[m] <= claim[m] + claim_t'(accept_i && offer_match[m]);
        end
      end
      start_valid_q <= alloc_i;
      if (alloc_i) begin
        start_q <= start_d;
      end
    end
  end

`ifndef SYNTHESIS
  // Every buffered request for a line with an MSHR is one of its count, so a
  // full MSHR has none waiting
  function automatic logic waiting_for_full(mshr_view_t [Mshrs-1:0] views,
                                            logic [REQ_ENTRIES-1:0] valid,
                                            line_addr_t [REQ_ENTRIES-1:0] addrs);
    logic found;
    found = 1'b0;
    for (int m = 0; m < Mshrs; m++) begin
      for (int e = 0; e < REQ_ENTRIES; e++) begin
        found |= views[m].valid && views[m].full && valid[e] && addrs[e] == views[m].addr;
      end
    end
    return found;
  endfunction

  function automatic logic offer_at_full(mshr_view_t [Mshrs-1:0] views, line_addr_t addr);
    logic found;
    found = 1'b0;
    for (int m = 0; m < Mshrs; m++) begin
      found |= views[m].valid && views[m].full && views[m].addr == addr;
    end
    return found;
  endfunction

  initial begin
    a_buffer_within_limit :
    assert (REQ_ENTRIES <= Merges)
    else $error("tst_core_merge_limit: %0d buffer entries exceed %0d merges", REQ_ENTRIES, Merges);
  end

  a_no_accept_at_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_i |-> !offer_at_full(
      mshr_view_i, offer_addr_i
  ))
  else $error("tst_core_merge_limit: request accepted for a line whose MSHR is full");
  a_none_waiting_for_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !waiting_for_full(
      mshr_view_i, buffer_valid_i, buffer_addr_i
  ))
  else $error("tst_core_merge_limit: a buffered request waits for a full MSHR");
  a_one_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(offer_match))
  else $error("tst_core_merge_limit: two MSHRs hold the offered line");
  a_fresh_from_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_valid_q ? $onehot(
      fresh
  ) : fresh == '0)
  else $error("tst_core_merge_limit: new MSHRs in the view do not match the allocations");
  for (genvar m = 0; m < Mshrs; m++) begin : g_claim_checks
    a_claim_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mshr_view_i[m].valid && mshr_view_i[m].kind != REQ_COLLECT |-> 32'(claim[m]) <= Merges)
    else $error("tst_core_merge_limit: %0d requests counted for MSHR %0d", claim[m], m);
  end
`endif

endmodule
