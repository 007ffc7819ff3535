// Takes and records of one cycle for one MSHR entry. A token take and a data
// take can arrive with a record in the same cycle; this checks each take
// against the view the stop decided from, adds up the tokens, and widens the
// furthest destination and store-pending from the message and the record.
module tst_mshr_merge #(
  // The configuration is taken like every unit's; the merge reads none of it
  /* verilator lint_off UNUSEDPARAM */
  parameter tst_pkg::tst_cfg_t CFG = tst_pkg::TstCfgDefault
  /* verilator lint_on UNUSEDPARAM */
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  tst_pkg::stop_id_t       stop_id_i,
  // entry state
  input  logic                    ring_i,
  input  tst_pkg::stop_id_t       home_i,
  input  tst_pkg::ring_req_kind_e kind_i,
  input  logic                    outstanding_i,
  input  tst_pkg::token_count_t   tokens_i,
  input  logic                    prio_i,
  input  tst_pkg::stop_id_t       rec_fdest_i,
  input  logic                    rec_store_i,
  // take flags of the view the stop decided from
  input  logic                    seen_take_all_i,
  input  logic                    seen_take_prio_i,
  input  logic                    seen_take_copy_i,
  // events of this cycle, already matched to the entry
  input  tst_pkg::mshr_take_t     take_tok_i,
  input  tst_pkg::mshr_take_t     take_data_i,
  input  tst_pkg::mshr_record_t   record_i,
  // merged result
  output logic                    prio_in_o,
  output logic                    dirty_in_o,
  output logic                    data_in_o,
  output tst_pkg::token_count_t   tokens_o,
  output logic                    overflow_o,
  output logic                    unexpected_o,
  output tst_pkg::stop_id_t       fdest_o,
  output logic                    store_o
);

  import tst_pkg::*;

  localparam int unsigned SumBits = TokenBits + 2;
  localparam token_count_t AllTokens = token_count_t'(TokensPerLine);

  typedef logic [SumBits-1:0] token_sum_t;

  // The file has matched the index and writes the data into the fill buffer
  /* verilator lint_off UNUSEDSIGNAL */
  mshr_take_t   take_tok;
  mshr_take_t   take_data;
  mshr_record_t record;
  /* verilator lint_on UNUSEDSIGNAL */

  assign take_tok  = take_tok_i;
  assign take_data = take_data_i;
  assign record    = record_i;

  // Takes
  logic tok_hit;
  logic data_hit;
  logic tok_whole;
  logic data_whole;
  logic tok_allowed;
  logic data_allowed;
  logic prio_gained;
  token_sum_t token_sum;

  assign tok_hit     = take_tok.valid;
  assign data_hit    = take_data.valid;
  assign tok_whole   = tok_hit && !take_tok.copy;
  assign data_whole  = data_hit && !take_data.copy;
  assign prio_in_o   = (tok_whole && take_tok.prio) || (data_whole && take_data.prio);
  // A dirty bit counts only with the P it travels with
  assign dirty_in_o  = (tok_whole && take_tok.prio && take_tok.dirty) ||
                       (data_whole && take_data.prio && take_data.dirty);
  assign data_in_o   = data_hit && take_data.has_data && kind_i != REQ_COLLECT && outstanding_i;
  assign prio_gained = prio_in_o && !prio_i && outstanding_i;

  function automatic logic take_ok(logic valid, logic copy, logic has_data, logic prio,
                                   logic to_self, logic take_all, logic take_prio, logic take_copy);
    if (!valid) begin
      return 1'b1;
    end
    if (copy) begin
      return take_copy && has_data;
    end
    if (take_all) begin
      return 1'b1;
    end
    // without P only a data message with P, or one that ends here, is taken whole
    return take_prio && has_data && (prio || to_self);
  endfunction

  assign tok_allowed = take_ok(
      tok_hit,
      take_tok.copy,
      take_tok.has_data,
      take_tok.prio,
      1'b0,
      seen_take_all_i,
      seen_take_prio_i,
      seen_take_copy_i
  ) && !(tok_hit && take_tok.has_data);
  assign data_allowed = take_ok(
      data_hit,
      take_data.copy,
      take_data.has_data,
      take_data.prio,
      take_data.dest == stop_id_i && take_data.fdest == stop_id_i,
      seen_take_all_i,
      seen_take_prio_i,
      seen_take_copy_i
  );

  // Token sum, held at 16 on an overflow
  always_comb begin
    token_sum = token_sum_t'(tokens_i);
    if (tok_hit) begin
      token_sum = token_sum + (take_tok.copy ? token_sum_t'(1) : token_sum_t'(take_tok.tokens));
    end
    if (data_hit) begin
      token_sum = token_sum + (take_data.copy ? token_sum_t'(1) : token_sum_t'(take_data.tokens));
    end
  end

  assign overflow_o = outstanding_i && token_sum > token_sum_t'(TokensPerLine);
  assign tokens_o = overflow_o ? AllTokens : token_count_t'(token_sum);
  // A second P or a dirty message without P is taken, and the extra P or the
  // dirty bit is ignored
  logic dirty_without_prio;

  assign dirty_without_prio = (tok_hit && take_tok.dirty && !take_tok.prio) ||
                              (data_hit && take_data.dirty && !take_data.prio);
  assign unexpected_o = (tok_hit || data_hit) &&
      (!outstanding_i || !tok_allowed || !data_allowed || (prio_in_o && prio_i) ||
       (tok_whole && take_tok.prio && data_whole && take_data.prio) || dirty_without_prio);

  // Records and whole takes widen fdest, writes set store-pending
  function automatic stop_id_t further(logic ring, stop_id_t self, stop_id_t a, stop_id_t b);
    return (ring_distance(ring, self, b) > ring_distance(ring, self, a)) ? b : a;
  endfunction

  function automatic logic beyond(logic ring, stop_id_t self, stop_id_t stop);
    return ring_distance(ring, self, stop) != '0;
  endfunction

  // Only a whole data message brings requestors, and a dest or fdest naming the
  // home stop is none
  logic data_requestors;
  logic data_dest;
  logic data_fdest;

  assign data_requestors = data_whole && outstanding_i;
  assign data_dest       = data_requestors && take_data.dest != home_i;
  assign data_fdest      = data_requestors && take_data.fdest != home_i;

  // A take arrives a cycle after its message, together with the records of
  // requests that were in stage 0 beside it. Those were made in the cycle P was
  // taken and are kept, and they count after the message's requestors.
  always_comb begin
    // On taking P, earlier records are dropped and only the message's requestors count
    fdest_o = prio_gained ? stop_id_i : rec_fdest_i;
    store_o = prio_gained ? 1'b0 : rec_store_i;
    if (data_dest) begin
      fdest_o = further(ring_i, stop_id_i, fdest_o, take_data.dest);
    end
    if (data_fdest) begin
      fdest_o = further(ring_i, stop_id_i, fdest_o, take_data.fdest);
    end
    if (data_requestors) begin
      store_o = store_o || (take_data.store_pending && beyond(ring_i, stop_id_i, fdest_o));
    end
    if (record.valid && outstanding_i) begin
      fdest_o = further(ring_i, stop_id_i, fdest_o, record.source);
      store_o = store_o || record.write;
    end
  end

`ifndef SYNTHESIS
  // Without a new P the furthest destination only widens
  a_fdest_widens :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !prio_gained |-> ring_distance(
      ring_i, stop_id_i, fdest_o
  ) >= ring_distance(
      ring_i, stop_id_i, rec_fdest_i
  ))
  else $error("tst_mshr_merge: furthest destination moved nearer");
`endif

endmodule
