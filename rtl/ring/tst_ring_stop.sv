// Ring stop of one ring: one output register per subring and nothing that waits.
// Every message that arrives is judged in its arrival cycle from registered
// state and this cycle's own request injection, and then either leaves through
// the output register in the next cycle or is removed into a take, the return
// buffer, the error capture or, for an own request, the MSHR file. Takes reach
// the MSHR file through a register, and the next cycle's decisions see them
// through a bypass into the view. Local messages fill empty or freed slots under
// home-slot reservation, and a local request also waits while its line is in
// the snoop pipeline.
module tst_ring_stop #(
  parameter tst_pkg::tst_cfg_t CFG         = tst_pkg::TstCfgDefault,
  parameter int unsigned       RING        = 0,
  parameter type               ring_req_t  = tst_pkg::ring_req_t,
  parameter type               ring_tok_t  = tst_pkg::ring_tok_t,
  parameter type               ring_data_t = tst_pkg::ring_data_t
) (
  input  logic                                              clk_i,
  input  logic                                              rst_ni,
  input  tst_pkg::stop_id_t                                 stop_id_i,
  input  logic                                              active_i,
  input  ring_req_t                                         ring_req_i,
  output ring_req_t                                         ring_req_o,
  input  ring_tok_t                                         ring_tok_i,
  output ring_tok_t                                         ring_tok_o,
  input  ring_data_t                                        ring_data_i,
  output ring_data_t                                        ring_data_o,
  output ring_req_t                                         snoop_req_o,
  input  tst_pkg::busy_line_t    [tst_pkg::SnoopStages-1:0] busy_i,
  input  logic                                              reserve_req_i,
  input  logic                                              reserve_tok_i,
  input  logic                                              reserve_data_i,
  input  logic                                              ret_room_i,
  output ring_tok_t                                         ret_o,
  input  tst_pkg::mshr_view_t    [           CFG.MSHRS-1:0] mshr_view_i,
  output tst_pkg::mshr_take_t                               take_tok_o,
  output tst_pkg::mshr_take_t                               take_data_o,
  output tst_pkg::req_back_t                                req_back_o,
  input  logic                                              req_inject_valid_i,
  input  ring_req_t                                         req_inject_i,
  output logic                                              req_inject_ready_o,
  input  logic                                              tok_inject_valid_i,
  input  ring_tok_t                                         tok_inject_i,
  output logic                                              tok_inject_ready_o,
  input  logic                                              data_inject_valid_i,
  input  ring_data_t                                        data_inject_i,
  input  logic                                              data_inject_late_i,
  input  tst_pkg::line_data_t                               data_payload_i,
  output logic                                              data_inject_ready_o,
  output tst_pkg::error_event_t                             error_o,
  output tst_pkg::event_pulses_t                            events_o
);

  typedef struct packed {
    logic valid;
    logic want;
    logic mark;
  } slot_bits_t;

  // Build checks
  if (CFG.NUM_STOPS < 2 || CFG.NUM_STOPS > (1 << tst_pkg::StopBits)) begin : g_bad_stops
    $error("tst_ring_stop: NUM_STOPS must be 2 to 16");
  end
  if (CFG.MSHRS < 1 || CFG.MSHRS > (1 << tst_pkg::MshrIdxBits)) begin : g_bad_mshrs
    $error("tst_ring_stop: MSHRS must be 1 to 16");
  end

  // The stop takes part from the second cycle after reset, so that nothing
  // but invalid outputs is seen while rst_ni is low, whatever active_i does.
  logic live_q;
  logic act;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Everything that leaves the stop is also gated with the reset itself. A reset
  // that is low from time zero has no falling edge, so in simulation the flops
  // clear only at the first clock edge and hold their start values before it.
  assign act = rst_ni && live_q && active_i;

  // ---------------------------------------------------------------------------
  // Request subring
  // ---------------------------------------------------------------------------
  logic       req_own;
  logic       req_free;
  logic       busy_hit;
  logic       req_fire;
  logic       req_mark;
  logic       req_want;
  logic       req_aligned;
  ring_req_t  req_next;
  slot_bits_t req_bits_next;
  ring_req_t  req_q;
  slot_bits_t req_bits_q;

  // Own request back after its revolution
  assign req_own  = act && ring_req_i.valid && (ring_req_i.source == stop_id_i);
  assign req_free = !ring_req_i.valid || req_own;

  always_comb begin
    req_back_o       = '0;
    req_back_o.valid = req_own;
    req_back_o.addr  = ring_req_i.addr;
  end

  // Forward, then snoop
  always_comb begin
    snoop_req_o       = ring_req_i;
    snoop_req_o.valid = act && ring_req_i.valid && !req_own;
    snoop_req_o.want  = 1'b0;
    snoop_req_o.mark  = 1'b0;
  end

  // Local order against the snoop pipeline
  always_comb begin
    busy_hit = 1'b0;
    for (int unsigned s = 0; s < tst_pkg::SnoopStages; s++) begin
      busy_hit = busy_hit | (busy_i[s].valid && (busy_i[s].addr == req_inject_i.addr));
    end
  end

  // A buffered return that waits for a cycle without a request to snoop
  // reserves the home slot, which then comes back empty or with our own request
  tst_ring_slot #(
    .CFG(CFG)
  ) u_req_slot (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .stop_id_i(stop_id_i),
    .mark_i   (ring_req_i.mark),
    .want_i   (ring_req_i.want),
    .free_i   (req_free),
    .pending_i(act && req_inject_valid_i),
    .allowed_i(!busy_hit),
    .reserve_i(reserve_req_i),
    .fire_o   (req_fire),
    .mark_o   (req_mark),
    .want_o   (req_want),
    .aligned_o(req_aligned)
  );

  assign req_inject_ready_o = req_fire;

  always_comb begin
    if (req_fire) begin
      req_next        = req_inject_i;
      req_next.source = stop_id_i;
    end else begin
      req_next = ring_req_i;
    end
    req_bits_next.valid = req_fire || !req_free;
    req_bits_next.want  = req_want;
    req_bits_next.mark  = req_mark;
  end

  // ---------------------------------------------------------------------------
  // View of the requestors
  // ---------------------------------------------------------------------------
  // A take reaches the MSHR file a cycle after its decision, so the view lags
  // by one take. The decisions read it with the registered takes applied, from
  // flops only.
  tst_pkg::mshr_take_t                 take_tok_d;
  tst_pkg::mshr_take_t                 take_data_d;
  tst_pkg::mshr_take_t                 take_tok_q;
  tst_pkg::mshr_take_t                 take_data_q;
  tst_pkg::mshr_view_t [CFG.MSHRS-1:0] view_seen;

  always_comb begin
    for (int unsigned e = 0; e < CFG.MSHRS; e++) begin
      tst_pkg::mshr_take_t tok_here;
      tst_pkg::mshr_take_t data_here;
      tok_here = take_tok_q;
      tok_here.valid = take_tok_q.valid && (32'(take_tok_q.idx) == e);
      data_here = take_data_q;
      data_here.valid = take_data_q.valid && (32'(take_data_q.idx) == e);
      view_seen[e] = tst_pkg::view_after_take(mshr_view_i[e], tok_here, data_here);
    end
  end

  // ---------------------------------------------------------------------------
  // Token subring
  // ---------------------------------------------------------------------------
  logic                 tok_take;
  // Token messages are never copied; the copy output is constant 0 here
  // verilator lint_off UNUSEDSIGNAL
  logic                 tok_copy;
  // verilator lint_on UNUSEDSIGNAL
  tst_pkg::mshr_idx_t   tok_idx;
  logic                 tok_error;
  tst_pkg::error_kind_e tok_error_kind;
  logic                 tok_made_return;
  logic                 tok_return;
  ring_tok_t            tok_pass;
  logic                 tok_ret;
  logic                 tok_free;
  logic                 tok_fire;
  logic                 tok_mark;
  logic                 tok_want;
  logic                 tok_aligned;
  ring_tok_t            tok_next;
  slot_bits_t           tok_bits_next;
  ring_tok_t            tok_q;
  slot_bits_t           tok_bits_q;

  tst_ring_take #(
    .CFG  (CFG),
    .DATA (1'b0),
    .msg_t(ring_tok_t)
  ) u_tok_take (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .stop_id_i    (stop_id_i),
    .enable_i     (act),
    .msg_i        (ring_tok_i),
    .mshr_view_i  (view_seen),
    .inject_i     (req_fire),
    .inject_addr_i(req_inject_i.addr),
    .take_o       (tok_take),
    .copy_o       (tok_copy),
    .idx_o        (tok_idx),
    .error_o      (tok_error),
    .error_kind_o (tok_error_kind),
    .made_return_o(tok_made_return),
    .return_o     (tok_return),
    .pass_o       (tok_pass)
  );

  // ---------------------------------------------------------------------------
  // Data subring
  // ---------------------------------------------------------------------------
  logic                 data_take;
  logic                 data_copy;
  tst_pkg::mshr_idx_t   data_idx;
  logic                 data_error;
  tst_pkg::error_kind_e data_error_kind;
  logic                 data_made_return;
  logic                 data_return;
  ring_data_t           data_pass;
  logic                 data_ret;
  logic                 data_free;
  logic                 data_fire;
  logic                 data_mark;
  logic                 data_want;
  logic                 data_aligned;
  ring_data_t           data_next;
  slot_bits_t           data_bits_next;
  ring_data_t           data_q;
  slot_bits_t           data_bits_q;

  tst_ring_take #(
    .CFG  (CFG),
    .DATA (1'b1),
    .msg_t(ring_data_t)
  ) u_data_take (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .stop_id_i    (stop_id_i),
    .enable_i     (act),
    .msg_i        (ring_data_i),
    .mshr_view_i  (view_seen),
    .inject_i     (req_fire),
    .inject_addr_i(req_inject_i.addr),
    .take_o       (data_take),
    .copy_o       (data_copy),
    .idx_o        (data_idx),
    .error_o      (data_error),
    .error_kind_o (data_error_kind),
    .made_return_o(data_made_return),
    .return_o     (data_return),
    .pass_o       (data_pass)
  );

  // ---------------------------------------------------------------------------
  // Return buffer, one return a cycle, data subring first
  // ---------------------------------------------------------------------------
  assign data_ret = data_return && ret_room_i;
  assign tok_ret  = tok_return && ret_room_i && !data_ret;

  // A data return keeps only its tokens, because the home memory stop is the
  // only stop that could use the line and it never takes a partial count.
  always_comb begin
    ret_o = '0;
    if (data_ret) begin
      ret_o.valid         = 1'b1;
      ret_o.addr          = ring_data_i.addr;
      ret_o.tokens        = ring_data_i.tokens;
      ret_o.store_pending = ring_data_i.store_pending;
      ret_o.fdest         = ring_data_i.fdest;
      ret_o.dest          = ring_data_i.dest;
    end else if (tok_ret) begin
      ret_o      = ring_tok_i;
      ret_o.want = 1'b0;
      ret_o.mark = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Takes for the MSHR file, registered
  // ---------------------------------------------------------------------------
  always_comb begin
    take_tok_d               = '0;
    take_tok_d.valid         = tok_take;
    take_tok_d.idx           = tok_idx;
    take_tok_d.tokens        = ring_tok_i.tokens;
    take_tok_d.store_pending = ring_tok_i.store_pending;
    take_tok_d.fdest         = ring_tok_i.fdest;
    take_tok_d.dest          = ring_tok_i.dest;
  end

  always_comb begin
    take_data_d               = '0;
    take_data_d.valid         = data_take || data_copy;
    take_data_d.idx           = data_idx;
    take_data_d.copy          = data_copy;
    take_data_d.has_data      = 1'b1;
    take_data_d.tokens        = data_copy ? tst_pkg::token_count_t'(1) : ring_data_i.tokens;
    take_data_d.prio          = ring_data_i.prio && !data_copy;
    // A copy keeps the dirty bit, so that the MSHR sees a dirty message without P
    take_data_d.dirty         = ring_data_i.dirty;
    take_data_d.store_pending = ring_data_i.store_pending;
    take_data_d.fdest         = ring_data_i.fdest;
    take_data_d.dest          = ring_data_i.dest;
    take_data_d.data          = ring_data_i.data;
  end

  // Only valid is reset, the payload follows it
  logic                take_tok_valid_q;
  logic                take_data_valid_q;
  tst_pkg::mshr_take_t take_tok_held_q;
  tst_pkg::mshr_take_t take_data_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_tok_valid_q  <= 1'b0;
      take_data_valid_q <= 1'b0;
    end else begin
      take_tok_valid_q  <= take_tok_d.valid;
      take_data_valid_q <= take_data_d.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    take_tok_held_q  <= take_tok_d;
    take_data_held_q <= take_data_d;
  end

  // Gated with reset like the ring outputs, so a take register that starts
  // set in simulation shows nothing before its first clock edge in reset
  always_comb begin
    take_tok_q        = take_tok_held_q;
    take_tok_q.valid  = rst_ni && take_tok_valid_q;
    take_data_q       = take_data_held_q;
    take_data_q.valid = rst_ni && take_data_valid_q;
  end

  assign take_tok_o  = take_tok_q;
  assign take_data_o = take_data_q;

  // ---------------------------------------------------------------------------
  // Errors and events
  // ---------------------------------------------------------------------------
  // Errors of both subrings in one cycle go out together a cycle later
  tst_pkg::error_event_t tok_event;
  tst_pkg::error_event_t data_event;
  tst_pkg::error_event_t error_d;
  tst_pkg::error_event_t error_q;

  always_comb begin
    tok_event  = '0;
    data_event = '0;
    if (tok_error) begin
      tok_event = tst_pkg::error_of(tok_error_kind, ring_tok_i.addr);
    end
    if (data_error) begin
      data_event = tst_pkg::error_of(data_error_kind, ring_data_i.addr);
    end
    error_d = tst_pkg::error_merge(tok_event, data_event);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else begin
      error_q <= error_d;
    end
  end

  // Gated with reset like the takes
  always_comb begin
    error_o       = error_q;
    error_o.kinds = rst_ni ? error_q.kinds : '0;
  end

  always_comb begin
    events_o     = '0;
    events_o.ret = tok_made_return || data_made_return;
  end

  // ---------------------------------------------------------------------------
  // Token and data injection
  // ---------------------------------------------------------------------------
  // An answer is offered two cycles after its request arrives, and a ready
  // answer can wait 2N-1 cycles for its reserved home slot. The snoop pipeline
  // asks for the home slots from the arrival of a request that may draw an
  // answer, so the wait counts from the arrival.
  assign tok_free  = !ring_tok_i.valid || tok_take || tok_error || tok_ret;
  assign data_free = !ring_data_i.valid || data_take || data_error || data_ret;

  tst_ring_slot #(
    .CFG(CFG)
  ) u_tok_slot (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .stop_id_i(stop_id_i),
    .mark_i   (ring_tok_i.mark),
    .want_i   (ring_tok_i.want),
    .free_i   (tok_free),
    .pending_i(act && tok_inject_valid_i),
    .allowed_i(1'b1),
    .reserve_i(reserve_tok_i),
    .fire_o   (tok_fire),
    .mark_o   (tok_mark),
    .want_o   (tok_want),
    .aligned_o(tok_aligned)
  );

  tst_ring_slot #(
    .CFG(CFG)
  ) u_data_slot (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .stop_id_i(stop_id_i),
    .mark_i   (ring_data_i.mark),
    .want_i   (ring_data_i.want),
    .free_i   (data_free),
    .pending_i(act && data_inject_valid_i),
    .allowed_i(1'b1),
    .reserve_i(reserve_data_i),
    .fire_o   (data_fire),
    .mark_o   (data_mark),
    .want_o   (data_want),
    .aligned_o(data_aligned)
  );

  assign tok_inject_ready_o  = tok_fire;
  assign data_inject_ready_o = data_fire;

  always_comb begin
    tok_next = tok_fire ? tok_inject_i : tok_pass;
    tok_bits_next.valid = tok_fire || !tok_free;
    tok_bits_next.want = tok_want;
    tok_bits_next.mark = tok_mark;
  end

  always_comb begin
    data_next = data_fire ? data_inject_i : data_pass;
    data_bits_next.valid = data_fire || !data_free;
    data_bits_next.want = data_want;
    data_bits_next.mark = data_mark;
  end

  // ---------------------------------------------------------------------------
  // Output registers; only the slot bits are reset, the payload follows valid
  // ---------------------------------------------------------------------------
  logic data_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_bits_q  <= '0;
      tok_bits_q  <= '0;
      data_bits_q <= '0;
      data_late_q <= 1'b0;
    end else begin
      req_bits_q  <= req_bits_next;
      tok_bits_q  <= tok_bits_next;
      data_bits_q <= data_bits_next;
      data_late_q <= data_fire && data_inject_late_i;
    end
  end

  always_ff @(posedge clk_i) begin
    req_q  <= req_next;
    tok_q  <= tok_next;
    data_q <= data_next;
  end

  always_comb begin
    ring_req_o       = req_q;
    ring_req_o.valid = rst_ni && req_bits_q.valid;
    ring_req_o.want  = req_bits_q.want;
    ring_req_o.mark  = req_bits_q.mark;
  end

  always_comb begin
    ring_tok_o       = tok_q;
    ring_tok_o.valid = rst_ni && tok_bits_q.valid;
    ring_tok_o.want  = tok_bits_q.want;
    ring_tok_o.mark  = tok_bits_q.mark;
  end

  // A data message placed in the cycle before its line leaves the data array
  // takes the line from the data array's output register in the next cycle.
  // This saves a snoop answer a cycle, and the line still leaves from a flop.
  always_comb begin
    ring_data_o = data_q;
    if (data_late_q) begin
      ring_data_o.data = data_payload_i;
    end
    ring_data_o.valid = rst_ni && data_bits_q.valid;
    ring_data_o.want  = data_bits_q.want;
    ring_data_o.mark  = data_bits_q.mark;
  end

`ifndef SYNTHESIS
  // Nothing valid leaves a stop in reset
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !(ring_req_o.valid || ring_tok_o.valid
                                                  || ring_data_o.valid || snoop_req_o.valid
                                                  || req_back_o.valid || take_tok_o.valid
                                                  || take_data_o.valid || ret_o.valid
                                                  || error_o.kinds != '0 || req_inject_ready_o
                                                  || tok_inject_ready_o || data_inject_ready_o))
  else $error("tst_ring_stop: valid output in reset");

  // Injection handshakes
  a_req_ready_needs_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_inject_ready_o |-> req_inject_valid_i)
  else $error("tst_ring_stop: request ready without valid");

  a_tok_ready_needs_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tok_inject_ready_o |-> tok_inject_valid_i)
  else $error("tst_ring_stop: token ready without valid");

  a_data_ready_needs_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_inject_ready_o |-> data_inject_valid_i)
  else $error("tst_ring_stop: data ready without valid");

  a_req_lands :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_inject_ready_o |=> ring_req_o.valid && ring_req_o.addr == $past(
      req_inject_i.addr
  ) && ring_req_o.source == stop_id_i)
  else $error("tst_ring_stop: injected request not in the output register");

  a_tok_lands :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tok_inject_ready_o |=> ring_tok_o.valid && ring_tok_o.addr == $past(
      tok_inject_i.addr
  ))
  else $error("tst_ring_stop: injected token message not in the output register");

  a_data_lands :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_inject_ready_o |=> ring_data_o.valid && ring_data_o.addr == $past(
      data_inject_i.addr
  ))
  else $error("tst_ring_stop: injected data message not in the output register");

  a_late_needs_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_inject_late_i |-> data_inject_valid_i)
  else $error("tst_ring_stop: early data flag without a data message");

  // Local order: nothing injected while its line is in the snoop pipeline
  a_req_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_inject_ready_o |-> !busy_hit)
  else $error("tst_ring_stop: request injected while its line is busy");

  // Injected messages belong to this ring and are well formed
  a_req_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_inject_valid_i |-> 32'(tst_pkg::line_ring(
      CFG, req_inject_i.addr
  )) == RING)
  else $error("tst_ring_stop: request for a line of the other ring");

  a_tok_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tok_inject_valid_i |-> 32'(tst_pkg::line_ring(
      CFG, tok_inject_i.addr
  )) == RING)
  else $error("tst_ring_stop: token message for a line of the other ring");

  a_data_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_inject_valid_i |-> 32'(tst_pkg::line_ring(
      CFG, data_inject_i.addr
  )) == RING)
  else $error("tst_ring_stop: data message for a line of the other ring");

  a_tok_inject_sane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tok_inject_valid_i |-> tok_inject_i.tokens != '0 && !tok_inject_i.prio
                           && 32'(tok_inject_i.tokens) <= tst_pkg::TokensPerLine)
  else $error("tst_ring_stop: malformed token message offered");

  a_data_inject_sane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_inject_valid_i |-> 32'(data_inject_i.tokens) <= tst_pkg::TokensPerLine)
  else $error("tst_ring_stop: malformed data message offered");

  // Nothing waits on the ring
  a_req_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ring_req_i.valid && !req_own |=> ring_req_o.valid && ring_req_o.addr == $past(
      ring_req_i.addr
  ) && ring_req_o.source == $past(
      ring_req_i.source
  ))
  else $error("tst_ring_stop: request lost on the way through");

  a_tok_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ring_tok_i.valid && !tok_free |=> ring_tok_o.valid && ring_tok_o.addr == $past(
      ring_tok_i.addr
  ))
  else $error("tst_ring_stop: token message lost on the way through");

  a_data_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ring_data_i.valid && !data_free |=> ring_data_o.valid
                                       && ring_data_o.addr == $past(
      ring_data_i.addr
  ))
  else $error("tst_ring_stop: data message lost on the way through");

  // Receive paths
  a_ret_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret_o.valid |-> ret_room_i && !ret_o.prio)
  else $error("tst_ring_stop: return removed without room or with P");

  // Takes go to a requestor: outstanding, or injecting its request now
  a_take_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_data_d.valid |-> view_seen[take_data_d.idx].valid
                          && (view_seen[take_data_d.idx].outstanding
                              || (req_fire && req_inject_i.addr == ring_data_i.addr))
                          && view_seen[take_data_d.idx].addr == ring_data_i.addr)
  else $error("tst_ring_stop: data take for an MSHR that is not a requestor");

  a_tok_take_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_tok_d.valid |-> view_seen[take_tok_d.idx].valid
                         && (view_seen[take_tok_d.idx].outstanding
                             || (req_fire && req_inject_i.addr == ring_tok_i.addr))
                         && view_seen[take_tok_d.idx].addr == ring_tok_i.addr)
  else $error("tst_ring_stop: token take for an MSHR that is not a requestor");

  // Only a requestor with P takes a token message
  a_tok_take_needs_prio :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_tok_d.valid |-> view_seen[take_tok_d.idx].take_all)
  else $error("tst_ring_stop: token message taken by a requestor without P");

  // Without P, a whole data take is P itself or a reader's own answer
  a_data_take_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_data_d.valid && !take_data_d.copy && !view_seen[take_data_d.idx].take_all
    |-> ring_data_i.prio || (view_seen[take_data_d.idx].kind == tst_pkg::REQ_GETS
                             && ring_data_i.dest == stop_id_i && ring_data_i.fdest == stop_id_i))
  else $error("tst_ring_stop: data message taken whole against the take rules");

  a_back_is_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_back_o.valid |-> !snoop_req_o.valid && ring_req_i.source == stop_id_i)
  else $error("tst_ring_stop: own request both snooped and removed");

  // Inactive stop forwards and does nothing else
  a_inactive_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !active_i |-> !(snoop_req_o.valid || req_back_o.valid || take_tok_d.valid
                    || take_data_d.valid || ret_o.valid || error_d.kinds != '0
                    || req_inject_ready_o || tok_inject_ready_o || data_inject_ready_o))
  else $error("tst_ring_stop: inactive stop acted");

  // Every token or data message that arrives leaves in the next cycle, is
  // taken or goes to the return buffer, and the tokens balance. A cycle that
  // reports an error may remove a message, so it is checked for loss only.
  logic [1:0] check_arrivals;
  logic [7:0] check_tokens_in;
  logic [7:0] check_tokens_ret;
  logic       check_ret_q;
  logic       check_tok_injected_q;
  logic       check_data_injected_q;
  logic [7:0] check_tokens_ret_q;
  logic [2:0] check_outcomes;
  logic [7:0] check_tokens_out;

  function automatic logic [7:0] check_count(logic valid, tst_pkg::token_count_t tokens);
    return valid ? 8'(tokens) : 8'd0;
  endfunction

  assign check_arrivals = 2'(ring_tok_i.valid) + 2'(ring_data_i.valid);
  assign check_tokens_in = check_count(ring_tok_i.valid, ring_tok_i.tokens)
                           + check_count(ring_data_i.valid, ring_data_i.tokens)
                           + check_count(tok_inject_ready_o, tok_inject_i.tokens)
                           + check_count(data_inject_ready_o, data_inject_i.tokens);
  assign check_tokens_ret = check_count(ret_o.valid, ret_o.tokens);

  always_ff @(posedge clk_i) begin
    check_ret_q           <= ret_o.valid;
    check_tok_injected_q  <= tok_inject_ready_o;
    check_data_injected_q <= data_inject_ready_o;
    check_tokens_ret_q    <= check_tokens_ret;
  end

  assign check_outcomes = 3'(ring_tok_o.valid && !check_tok_injected_q)
                          + 3'(ring_data_o.valid && !check_data_injected_q)
                          + 3'(take_tok_o.valid) + 3'(take_data_o.valid && !take_data_o.copy)
                          + 3'(check_ret_q);
  assign check_tokens_out = check_count(ring_tok_o.valid, ring_tok_o.tokens)
                            + check_count(ring_data_o.valid, ring_data_o.tokens)
                            + check_count(take_tok_o.valid, take_tok_o.tokens)
                            + check_count(take_data_o.valid, take_data_o.tokens)
                            + check_tokens_ret_q;

  a_arrival_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    error_d.kinds == '0 |=> check_outcomes == 3'($past(
      check_arrivals
  )))
  else
    $error("tst_ring_stop: %0d arrivals had %0d outcomes", $past(check_arrivals), check_outcomes);

  a_tokens_balance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    error_d.kinds == '0 |=> check_tokens_out == $past(
      check_tokens_in
  ))
  else $error("tst_ring_stop: %0d tokens in, %0d out", $past(check_tokens_in), check_tokens_out);

  a_nothing_doubled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> check_outcomes <= 3'($past(
      check_arrivals
  )) && check_tokens_out <= $past(
      check_tokens_in
  ))
  else $error("tst_ring_stop: a message or its tokens doubled");

  a_copy_passes_on :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take_data_o.valid && take_data_o.copy |-> ring_data_o.valid && !check_data_injected_q)
  else $error("tst_ring_stop: copy take without the message going on");

  // The three subrings are marked in one cycle, so they stay in step
  a_subrings_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (req_aligned == tok_aligned) && (tok_aligned == data_aligned))
  else $error("tst_ring_stop: subrings aligned in different cycles");
`endif

endmodule
