// Home-slot reservation on a closed subring of Stops stops: a held offer is
// placed within 2N-1 cycles once its stop is aligned, a snoop answer within
// 2N-1 cycles of its request's arrival, and a stop that keeps its home slot
// reserved sees an arrival that does not pass it (none, or its own message)
// within 2N-1 cycles
module ring_slot_bound #(
  parameter int unsigned Stops = 4
) (
  input logic               clk_i,
  input logic               rst_ni,
  input logic [Stops-1:0]   offer_i,
  input logic [Stops-1:0]   reserve_i,
  input logic [Stops-1:0]   remove_i,
  input logic [Stops-1:0]   arrive_i
);

  import tst_pkg::*;

  localparam int unsigned Bound = 2 * Stops - 1;

  // Tracked answer: request in stage 0, in stage 1, answer offered, waiting
  localparam logic [1:0] Idle = 2'd0;
  localparam logic [1:0] Decide = 2'd1;
  localparam logic [1:0] Offer = 2'd2;
  localparam logic [1:0] Waiting = 2'd3;

  localparam tst_cfg_t Cfg = '{
      NUM_STOPS: Stops,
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

  // One link register per stop, holding the slot it drives. A message
  // counts its hops so that it can be removed no later than its N-th stop.
  typedef struct packed {
    logic       valid;
    logic       want;
    logic       mark;
    logic [2:0] hops;
  } link_t;

  link_t [Stops-1:0] link_q;
  logic  [Stops-1:0] pending_q;
  logic  [Stops-1:0] fire;
  logic  [Stops-1:0] aligned;
  logic  [3:0]       wait_q[Stops];
  logic  [3:0]       passing_q[Stops];
  logic  [1:0]       answer_q[Stops];
  logic  [3:0]       answer_age_q[Stops];

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  for (genvar s = 0; s < Stops; s++) begin : g_stop
    localparam int unsigned Upstream = (s + Stops - 1) % Stops;

    link_t arriving;
    logic  removed;
    logic  free;
    logic  pending;
    logic  mark;
    logic  want;

    assign arriving = link_q[Upstream];
    assign removed = arriving.valid && (remove_i[s] || 32'(arriving.hops) >= Stops);
    assign free = !arriving.valid || removed;

    // An offer stays up until it is placed
    assign pending = pending_q[s] || offer_i[s];

    // One tracked answer at a time. Its request arrives with nothing pending,
    // the stop asks for its home slot in the arrival cycle and the next, and
    // the answer is offered in the cycle after that.
    always_comb begin
      if (arrive_i[s]) begin
        assume (rst_ni && aligned[s] && answer_q[s] == Idle && !pending_q[s]);
        assume (reserve_i[s] && !offer_i[s]);
      end
      if (answer_q[s] == Decide) assume (reserve_i[s] && !offer_i[s]);
      if (answer_q[s] == Offer) assume (offer_i[s]);
    end

    tst_ring_slot #(
      .CFG(Cfg)
    ) u_slot (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .stop_id_i(stop_id_t'(s)),
      .mark_i   (arriving.mark),
      .want_i   (arriving.want),
      .free_i   (free),
      .pending_i(pending),
      .allowed_i(1'b1),
      .reserve_i(reserve_i[s]),
      .fire_o   (fire[s]),
      .mark_o   (mark),
      .want_o   (want),
      .aligned_o(aligned[s])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        link_q[s]    <= '0;
        pending_q[s] <= 1'b0;
        wait_q[s]    <= '0;
        passing_q[s] <= '0;
        answer_q[s]  <= Idle;
        answer_age_q[s] <= '0;
      end else begin
        link_q[s].valid <= fire[s] || !free;
        link_q[s].want  <= want;
        link_q[s].mark  <= mark;
        link_q[s].hops  <= fire[s] ? 3'd1 : arriving.hops + 3'd1;
        pending_q[s]    <= pending && !fire[s];
        wait_q[s]       <= (pending && !fire[s] && aligned[s]) ? wait_q[s] + 4'd1 : '0;
        passing_q[s]    <= (reserve_i[s] && aligned[s] && !free) ? passing_q[s] + 4'd1 : '0;
        case (answer_q[s])
          Idle:    answer_q[s] <= arrive_i[s] ? Decide : Idle;
          Decide:  answer_q[s] <= Offer;
          default: answer_q[s] <= fire[s] ? Idle : Waiting;
        endcase
        answer_age_q[s] <= arrive_i[s] ? 4'd1 : answer_age_q[s] + 4'd1;
      end
    end

    always_comb begin
      if (rst_ni && (answer_q[s] == Offer || answer_q[s] == Waiting)) begin
        assert (32'(answer_age_q[s]) <= Bound);
      end
    end

    always_comb begin
      if (rst_ni) begin
        assert (32'(wait_q[s]) <= Bound);
        assert (32'(passing_q[s]) <= Bound);
      end
    end
  end

  // The bounds are met exactly at stop 2
  always_comb begin
    if (rst_ni) begin
      cover (32'(wait_q[2]) == Bound && fire[2]);
      cover (32'(passing_q[2]) == Bound && reserve_i[2] && g_stop[2].free);
      cover (answer_q[2] == Waiting && 32'(answer_age_q[2]) == Bound && fire[2]);
    end
  end

endmodule
