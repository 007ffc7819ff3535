// Token and data subrings of one ring stop: every arrival has one outcome and
// the tokens balance
module ring_stop_flow (
  input logic                                         clk_i,
  input logic                                         rst_ni,
  input tst_pkg::stop_id_t                            stop_id_i,
  input logic                                         active_i,
  input tst_pkg::ring_req_t                           ring_req_i,
  input tst_pkg::ring_tok_t                           ring_tok_i,
  input tst_pkg::ring_data_t                          ring_data_i,
  input tst_pkg::busy_line_t [tst_pkg::SnoopStages-1:0] busy_i,
  input logic                                         reserve_req_i,
  input logic                                         reserve_tok_i,
  input logic                                         reserve_data_i,
  input logic                                         ret_room_i,
  input tst_pkg::mshr_view_t [1:0]                    mshr_view_i,
  input logic                                         req_inject_valid_i,
  input tst_pkg::ring_req_t                           req_inject_i,
  input logic                                         tok_inject_valid_i,
  input tst_pkg::ring_tok_t                           tok_inject_i,
  input logic                                         data_inject_valid_i,
  input tst_pkg::ring_data_t                          data_inject_i,
  input logic                                         data_inject_late_i,
  input tst_pkg::line_data_t                          data_payload_i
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

  ring_req_t     ring_req_o;
  ring_tok_t     ring_tok_o;
  ring_data_t    ring_data_o;
  ring_req_t     snoop_req_o;
  ring_tok_t     ret_o;
  mshr_take_t    take_tok_o;
  mshr_take_t    take_data_o;
  req_back_t     req_back_o;
  logic          req_inject_ready_o;
  logic          tok_inject_ready_o;
  logic          data_inject_ready_o;
  error_event_t  error_o;
  event_pulses_t events_o;

  tst_ring_stop #(
    .CFG (Cfg),
    .RING(0)
  ) dut (
    .*
  );

  // Reset for the first cycle only, then a fixed stop and an environment
  // that keeps the rules the stop asserts on its inputs
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  stop_id_t stop_id_q;

  always_ff @(posedge clk_i) stop_id_q <= stop_id_i;

  always_comb begin
    if (started_q) assume (stop_id_i == stop_id_q);
  end

  always_comb begin
    assume (!(mshr_view_i[0].valid && mshr_view_i[1].valid
              && mshr_view_i[0].addr == mshr_view_i[1].addr));
    if (tok_inject_valid_i) begin
      assume (tok_inject_i.tokens != '0 && tok_inject_i.tokens <= 5'd16 && !tok_inject_i.prio);
    end
    if (data_inject_valid_i) assume (data_inject_i.tokens <= 5'd16);
    if (data_inject_late_i) assume (data_inject_valid_i);
  end

  // Tokens on each side of the stop in one cycle
  function automatic logic [7:0] count(logic valid, token_count_t tokens);
    return valid ? 8'(tokens) : 8'd0;
  endfunction

  logic [7:0] tokens_in;
  logic [7:0] tokens_ret;
  logic [1:0] arrivals;

  assign tokens_in = count(ring_tok_i.valid, ring_tok_i.tokens)
                     + count(ring_data_i.valid, ring_data_i.tokens)
                     + count(tok_inject_ready_o, tok_inject_i.tokens)
                     + count(data_inject_ready_o, data_inject_i.tokens);
  assign tokens_ret = count(ret_o.valid, ret_o.tokens);
  assign arrivals = 2'(ring_tok_i.valid) + 2'(ring_data_i.valid);

  // The arrival cycle as seen one cycle later, when its error event is reported
  logic         error_now;
  assign error_now = error_o.kinds != '0;

  logic         checking_q;
  logic   [7:0] tokens_in_q;
  logic   [7:0] tokens_ret_q;
  logic   [1:0] arrivals_q;
  logic         ret_q;
  logic         tok_valid_q;
  logic         data_valid_q;
  line_addr_t   tok_addr_q;
  line_addr_t   data_addr_q;
  logic         tok_injected_q;
  logic         data_injected_q;

  always_ff @(posedge clk_i) begin
    checking_q      <= rst_ni;
    tokens_in_q     <= tokens_in;
    tokens_ret_q    <= tokens_ret;
    arrivals_q      <= arrivals;
    ret_q           <= ret_o.valid;
    tok_valid_q     <= ring_tok_i.valid;
    data_valid_q    <= ring_data_i.valid;
    tok_addr_q      <= ring_tok_i.addr;
    data_addr_q     <= ring_data_i.addr;
    tok_injected_q  <= tok_inject_ready_o;
    data_injected_q <= data_inject_ready_o;
  end

  // Outcomes, one cycle after the arrival
  logic       tok_left;
  logic       data_left;
  logic       data_whole;
  logic [2:0] outcomes;
  logic [7:0] tokens_out;

  assign tok_left = ring_tok_o.valid && !tok_injected_q;
  assign data_left = ring_data_o.valid && !data_injected_q;
  assign data_whole = take_data_o.valid && !take_data_o.copy;
  assign outcomes = 3'(tok_left) + 3'(data_left) + 3'(take_tok_o.valid) + 3'(data_whole)
                    + 3'(ret_q);
  assign tokens_out = count(ring_tok_o.valid, ring_tok_o.tokens)
                      + count(ring_data_o.valid, ring_data_o.tokens)
                      + count(take_tok_o.valid, take_tok_o.tokens)
                      + count(take_data_o.valid, take_data_o.tokens) + tokens_ret_q;

  always_comb begin
    if (checking_q && rst_ni) begin
      // Each subring on its own
      assert (32'(tok_left) + 32'(take_tok_o.valid) <= 32'(tok_valid_q));
      assert (32'(data_left) + 32'(data_whole) <= 32'(data_valid_q));
      assert (!take_data_o.copy || data_left);
      assert (!tok_left || ring_tok_o.addr == tok_addr_q);
      assert (!data_left || ring_data_o.addr == data_addr_q);

      // Both subrings and the return buffer
      assert (outcomes <= 3'(arrivals_q));
      assert (tokens_out <= tokens_in_q);
      assert (error_now || outcomes == 3'(arrivals_q));
      assert (error_now || tokens_out == tokens_in_q);
    end
  end

  // The interesting cases occur without an error
  always_comb begin
    if (checking_q && rst_ni && !error_now) begin
      cover (take_data_o.valid && take_data_o.copy && take_tok_o.valid);
      cover (ret_q && tok_valid_q && data_valid_q && tok_injected_q);
      cover (data_whole && take_data_o.prio && data_injected_q);
    end
  end

endmodule
