// Ring monitor. Each stop's token and P holdings per line follow from what
// enters it and what leaves it one cycle later; from these we check the bounds
// per stop, memory all-or-none, conservation per line and message formats, and
// we log every injection and take for the directed tests.
module tst_tb_ring_monitor #(
  parameter tst_pkg::tst_cfg_t CFG = tst_pkg::TstCfgDefault,
  parameter type ring_req_t = tst_pkg::ring_req_t,
  parameter type ring_tok_t = tst_pkg::ring_tok_t,
  parameter type ring_data_t = tst_pkg::ring_data_t
) (
  input logic             clk_i,
  input logic             rst_ni,
  input ring_req_t  [1:0] req_link_i [CFG.NUM_STOPS],
  input ring_tok_t  [1:0] tok_link_i [CFG.NUM_STOPS],
  input ring_data_t [1:0] data_link_i[CFG.NUM_STOPS]
);

  import tst_pkg::*;
  import tst_tb_pkg::*;

  localparam int unsigned Stops = CFG.NUM_STOPS;
  localparam int unsigned Rings = CFG.RING_COUNT;
  localparam int unsigned ConservationPeriod = 64;

  typedef logic [2*StopBits+LineAddrBits-1:0] snoop_key_t;

  ring_req_t [1:0] req_prev[Stops];
  ring_tok_t [1:0] tok_prev[Stops];
  ring_data_t [1:0] data_prev[Stops];
  bit started;
  longint unsigned snoop_arrival[snoop_key_t];

  function automatic int unsigned upstream(int unsigned stop, int unsigned ring);
    return ring == 0 ? (stop + Stops - 1) % Stops : (stop + 1) % Stops;
  endfunction

  function automatic bit known_line(line_addr_t addr);
    return touched.exists(addr);
  endfunction

  // Messages a test places from a memory stop on a planted line
  function automatic bit planted_send(int unsigned stop, line_addr_t addr);
    return planted.exists(addr) && stop_kind(stop) == STOP_MEM;
  endfunction

  function automatic int extra_of(line_addr_t addr);
    return extra_tokens.exists(addr) ? int'(extra_tokens[addr]) : 0;
  endfunction

  // A message a memory stop planted in an earlier cycle: it adds to the line
  // and leaves nothing at the stop
  function automatic bit take_planted(int unsigned stop, int unsigned ring, bit data,
                                      line_addr_t addr, int tokens, bit prio);
    foreach (planted_sends[index]) begin
      if (planted_sends[index].cycle < now && planted_sends[index].stop == stop &&
          planted_sends[index].ring == ring && planted_sends[index].data == data &&
          planted_sends[index].addr == addr) begin
        planted_sends.delete(index);
        extra_tokens[addr] = 32'(extra_of(addr) + tokens);
        extra_prio[addr] = (extra_prio.exists(addr) ? extra_prio[addr] : 0) + 32'(prio);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit stop_ok(int unsigned stop);
    return stop < Stops;
  endfunction

  function automatic bit same_req(ring_req_t a, ring_req_t b);
    return a.valid && b.valid && a.addr == b.addr && a.kind == b.kind && a.source == b.source;
  endfunction

  function automatic bit same_tok(ring_tok_t a, ring_tok_t b);
    return a.valid == b.valid && (!a.valid || a.addr == b.addr && a.tokens == b.tokens &&
                                  a.prio == b.prio && a.store_pending == b.store_pending &&
                                  a.fdest == b.fdest && a.dest == b.dest);
  endfunction

  function automatic bit same_data(ring_data_t a, ring_data_t b);
    return a.valid == b.valid && (!a.valid || a.addr == b.addr && a.tokens == b.tokens &&
                                  a.prio == b.prio && a.dirty == b.dirty &&
                                  a.store_pending == b.store_pending && a.fdest == b.fdest &&
                                  a.dest == b.dest && a.data == b.data);
  endfunction

  // A message that left a stop as the one that entered, perhaps one token lighter or redirected
  function automatic bit tok_derived(ring_tok_t in_msg, ring_tok_t out_msg);
    return in_msg.valid && out_msg.valid && in_msg.addr == out_msg.addr &&
        in_msg.fdest == out_msg.fdest &&
        (out_msg.tokens == in_msg.tokens || out_msg.tokens + 1 == in_msg.tokens);
  endfunction

  function automatic bit data_derived(ring_data_t in_msg, ring_data_t out_msg);
    return in_msg.valid && out_msg.valid && in_msg.addr == out_msg.addr &&
        in_msg.fdest == out_msg.fdest && in_msg.prio == out_msg.prio &&
        in_msg.data == out_msg.data &&
        (out_msg.tokens == in_msg.tokens || out_msg.tokens + 1 == in_msg.tokens);
  endfunction

  // A message at its fdest that went on as a return, perhaps one token lighter. The stop
  // rewrites both dest and fdest, so tok_derived and data_derived do not match it.
  function automatic bit tok_returned(int unsigned stop, ring_tok_t in_msg, ring_tok_t out_msg);
    int unsigned home = home_stop(in_msg.addr);
    return in_msg.valid && out_msg.valid && in_msg.addr == out_msg.addr &&
        32'(in_msg.fdest) == stop && 32'(in_msg.dest) != home && 32'(out_msg.dest) == home &&
        32'(out_msg.fdest) == home &&
        (out_msg.tokens == in_msg.tokens || out_msg.tokens + 1 == in_msg.tokens);
  endfunction

  function automatic bit data_returned(int unsigned stop, ring_data_t in_msg, ring_data_t out_msg);
    int unsigned home = home_stop(in_msg.addr);
    return in_msg.valid && out_msg.valid && in_msg.addr == out_msg.addr &&
        32'(in_msg.fdest) == stop && 32'(in_msg.dest) != home && 32'(out_msg.dest) == home &&
        32'(out_msg.fdest) == home && in_msg.prio == out_msg.prio && in_msg.data == out_msg.data &&
        (out_msg.tokens == in_msg.tokens || out_msg.tokens + 1 == in_msg.tokens);
  endfunction

  function automatic void check_req(int unsigned stop, int unsigned ring, ring_req_t msg);
    if (poison.exists(msg.addr)) return;
    if (!(msg.kind inside {REQ_GETS, REQ_GETM, REQ_COLLECT})) begin
      env::fail($sformatf("stop %0d ring %0d: request of unknown kind %0d", stop, ring, msg.kind));
    end
    if (int'(msg.source) != stop || stop_kind(stop) != STOP_AGENT) begin
      env::fail($sformatf(
                "stop %0d ring %0d: injects a request with source %0d", stop, ring, msg.source));
    end
    if (ring_of(msg.addr) != ring) begin
      env::fail($sformatf("stop %0d: request for line %h on ring %0d", stop, msg.addr, ring));
    end
    if (!known_line(msg.addr)) begin
      env::fail($sformatf("stop %0d: request for line %h that no L1 asked for", stop, msg.addr));
    end
  endfunction

  function automatic void check_dest(int unsigned stop, int unsigned ring, line_addr_t addr,
                                     stop_id_t dest, stop_id_t fdest, string what);
    if (!stop_ok(32'(dest)) || !stop_ok(32'(fdest))) begin
      env::fail($sformatf(
                "stop %0d ring %0d: %s for line %h with dest %0d fdest %0d",
                stop,
                ring,
                what,
                addr,
                dest,
                fdest
                ));
    end else if (stop_kind(
            32'(dest)
        ) == STOP_PASS || stop_kind(
            32'(dest)
        ) == STOP_MEM && 32'(dest) != home_stop(
            addr
        )) begin
      env::fail($sformatf(
                "stop %0d ring %0d: %s for line %h sent to stop %0d", stop, ring, what, addr, dest
                ));
    end
    if (ring_of(addr) != ring) begin
      env::fail($sformatf("stop %0d: %s for line %h on ring %0d", stop, what, addr, ring));
    end
    if (!known_line(addr)) begin
      env::fail($sformatf("stop %0d: %s for line %h that no L1 asked for", stop, what, addr));
    end
  endfunction

  function automatic void check_tok(int unsigned stop, int unsigned ring, ring_tok_t msg);
    if (poison.exists(msg.addr) || planted_send(stop, msg.addr)) return;
    if (msg.tokens == 0 || msg.tokens >= 5'(TokensPerLine) || msg.prio) begin
      env::fail($sformatf(
                "stop %0d ring %0d: malformed token message, line %h tokens %0d P %0d",
                stop,
                ring,
                msg.addr,
                msg.tokens,
                msg.prio
                ));
    end
    check_dest(stop, ring, msg.addr, msg.dest, msg.fdest, "token message");
  endfunction

  function automatic void check_data(int unsigned stop, int unsigned ring, ring_data_t msg);
    if (poison.exists(msg.addr) || planted_send(stop, msg.addr)) return;
    if (msg.tokens > 5'(TokensPerLine) || msg.tokens == 0 || msg.dirty && !msg.prio ||
        msg.tokens == 5'(TokensPerLine) && !msg.prio) begin
      env::fail($sformatf(
                "stop %0d ring %0d: malformed data message, line %h tokens %0d P %0d dirty %0d",
                stop,
                ring,
                msg.addr,
                msg.tokens,
                msg.prio,
                msg.dirty
                ));
    end
    check_dest(stop, ring, msg.addr, msg.dest, msg.fdest, "data message");
  endfunction

  // Answer latency: request arrival at a stop to that stop's answer to the source
  function automatic void note_answer(int unsigned stop, line_addr_t addr, stop_id_t dest);
    snoop_key_t  index = {stop_id_t'(stop), dest, addr};
    int unsigned latency;
    if (!snoop_arrival.exists(index)) return;
    latency = int'(now - snoop_arrival[index]);
    snoop_arrival.delete(index);
    snoop_latency_of[addr] = latency;
    snoop_latency_count++;
    if (latency > snoop_latency_max) snoop_latency_max = latency;
    snoop_latency_hist[latency>63?63 : latency]++;
  endfunction

  function automatic void check_holding(int unsigned stop, line_addr_t addr);
    int held = env::mon_hold(stop, addr);
    bit prio = env::mon_prio(stop, addr);
    case (stop_kind(
        stop
    ))
      STOP_PASS: begin
        if (held != 0 || prio) begin
          env::fail($sformatf("pass-through stop %0d holds %0d tokens of line %h", stop, held, addr
                    ));
        end
      end
      STOP_MEM: begin
        if (held != 0 && held != int'(TokensPerLine) || prio != (held != 0)) begin
          env::fail($sformatf(
                    "memory stop %0d holds %0d tokens (P %0d) of line %h", stop, held, prio, addr));
        end
      end
      default: begin
        if (held < 0 || held > int'(TokensPerLine) + extra_of(addr) ||
            prio && held == 0 && !(extra_prio.exists(addr) && extra_prio[addr] != 0)) begin
          env::fail($sformatf("stop %0d holds %0d tokens (P %0d) of line %h", stop, held, prio, addr
                    ));
        end
      end
    endcase
  endfunction

  // Tokens held by every stop plus tokens on the links equal 16, with one P
  function automatic void check_conservation();
    foreach (touched[addr]) begin
      int total = 0;
      int prios = 0;
      if (poison.exists(addr)) continue;
      for (int unsigned stop = 0; stop < Stops; stop++) begin
        total += env::mon_hold(stop, addr);
        prios += int'(env::mon_prio(stop, addr));
        for (int unsigned ring = 0; ring < Rings; ring++) begin
          if (tok_link_i[stop][ring].valid && tok_link_i[stop][ring].addr == addr) begin
            total += int'(tok_link_i[stop][ring].tokens);
          end
          if (data_link_i[stop][ring].valid && data_link_i[stop][ring].addr == addr) begin
            total += int'(data_link_i[stop][ring].tokens);
            prios += int'(data_link_i[stop][ring].prio);
          end
        end
      end
      if (total != int'(TokensPerLine) + extra_of(addr) ||
          prios != 1 + (extra_prio.exists(addr) ? int'(extra_prio[addr]) : 0)) begin
        env::fail($sformatf("line %h: %0d tokens and %0d P in the system", addr, total, prios));
      end
    end
  endfunction

  function automatic void account(int unsigned stop, int unsigned ring, ring_tok_t tok_in,
                                  ring_data_t data_in, ring_tok_t tok_out, ring_data_t data_out);
    line_addr_t lines[4];
    bit present[4];
    present[0] = tok_in.valid;
    lines[0]   = tok_in.addr;
    present[1] = data_in.valid;
    lines[1]   = data_in.addr;
    present[2] = tok_out.valid;
    lines[2]   = tok_out.addr;
    present[3] = data_out.valid;
    lines[3]   = data_out.addr;
    for (int index = 0; index < 4; index++) begin
      line_addr_t addr = lines[index];
      int delta = 0;
      int prio_delta = 0;
      int held;
      int prio;
      bit repeated = 1'b0;
      if (!present[index] || poison.exists(addr)) continue;
      for (int earlier = 0; earlier < index; earlier++) begin
        if (present[earlier] && lines[earlier] == addr) repeated = 1'b1;
      end
      if (repeated) continue;
      if (tok_in.valid && tok_in.addr == addr) delta += int'(tok_in.tokens);
      if (data_in.valid && data_in.addr == addr) begin
        delta += int'(data_in.tokens);
        prio_delta += int'(data_in.prio);
      end
      if (tok_out.valid && tok_out.addr == addr) delta -= int'(tok_out.tokens);
      if (data_out.valid && data_out.addr == addr) begin
        delta -= int'(data_out.tokens);
        prio_delta -= int'(data_out.prio);
      end
      if (delta == 0 && prio_delta == 0) continue;
      held = env::mon_hold(stop, addr) + delta;
      prio = int'(env::mon_prio(stop, addr)) + prio_delta;

      // A planted second P is dropped where it meets the first
      if (prio == 2 && stop_kind(stop) == STOP_AGENT && extra_prio.exists(addr) &&
          extra_prio[addr] != 0) begin
        prio = 1;
        extra_prio[addr]--;
        env::count_cover("planted P dropped");
      end
      if (prio < 0 || prio > 1) begin
        env::fail($sformatf("stop %0d: P count %0d for line %h", stop, prio, addr));
      end
      mon_tokens[key(stop, addr)]   = held;
      mon_prio_bit[key(stop, addr)] = prio > 0;
      if (delta > 0 || prio_delta > 0) begin
        env::log_event(stop, ring, EV_TAKE, addr, REQ_GETS, delta, prio_delta > 0, 1'b0, 1'b0, stop,
                       stop);
      end
      check_holding(stop, addr);
    end
  endfunction

  function automatic void cover_send(int unsigned stop, bit data, line_addr_t addr, int tokens,
                                     bit prio, bit store_pending, stop_id_t dest, stop_id_t fdest);
    if (poison.exists(addr) || planted_send(stop, addr)) return;
    if (stop_kind(stop) == STOP_MEM) begin
      env::count_cover("memory answer");
      if (dest != fdest) env::count_cover("memory answer widened by a later request");
      return;
    end
    if (stop_kind(32'(dest)) == STOP_MEM) begin
      env::count_cover(
          tokens == int'(TokensPerLine) ? "victim home with all tokens" :
                 data ? "data message home" : "tokens home");
      return;
    end
    if (!data) env::count_cover("token answer");
    else if (prio && tokens == int'(TokensPerLine)) env::count_cover("everything handed on");
    else if (prio) env::count_cover("P and line handed on with some tokens");
    else env::count_cover("line and tokens without P");
    if (store_pending) env::count_cover("answer with store-pending");
    if (dest != fdest) env::count_cover("answer with fdest beyond dest");
  endfunction

  function automatic void watch_stop(int unsigned stop, int unsigned ring);
    int unsigned from = upstream(stop, ring);
    ring_req_t req_in = req_prev[from][ring];
    ring_tok_t tok_in = tok_prev[from][ring];
    ring_data_t data_in = data_prev[from][ring];
    ring_req_t req_out = req_link_i[stop][ring];
    ring_tok_t tok_out = tok_link_i[stop][ring];
    ring_data_t data_out = data_link_i[stop][ring];
    bit req_forwarded = same_req(req_in, req_out);
    bit tok_back = tok_returned(stop, tok_in, tok_out);
    bit data_back = data_returned(stop, data_in, data_out);

    if (stop_kind(stop) == STOP_PASS) begin
      if (req_in.valid != req_out.valid || req_in.valid && !req_forwarded || !same_tok(
              tok_in, tok_out
          ) || !same_data(
              data_in, data_out
          )) begin
        env::fail($sformatf("pass-through stop %0d ring %0d changed a message", stop, ring));
      end
    end

    // Requests pass every stop but their source, unchanged, in the next cycle
    if (req_in.valid && !poison.exists(req_in.addr)) begin
      if (int'(req_in.source) != stop && !req_forwarded) begin
        env::fail($sformatf(
                  "stop %0d ring %0d did not pass on the %s of stop %0d for line %h",
                  stop,
                  ring,
                  req_in.kind.name(),
                  req_in.source,
                  req_in.addr
                  ));
      end
      if (int'(req_in.source) == stop && req_forwarded) begin
        env::fail($sformatf(
                  "stop %0d ring %0d passed on its own %s for line %h",
                  stop,
                  ring,
                  req_in.kind.name(),
                  req_in.addr
                  ));
      end
      if (int'(req_in.source) != stop && stop_kind(stop) == STOP_AGENT) begin
        snoop_arrival[{stop_id_t'(stop), req_in.source, req_in.addr}] = now - 1;
      end
    end
    if (req_out.valid && !req_forwarded) begin
      check_req(stop, ring, req_out);
      env::count_cover({"request ", req_out.kind.name()});
      env::log_event(stop, ring, EV_REQ, req_out.addr, req_out.kind, 0, 1'b0, 1'b0, 1'b0,
                     32'(req_out.source), 32'(req_out.source));
    end

    // New or changed token and data messages
    if (tok_out.valid && !same_tok(tok_in, tok_out)) begin
      check_tok(stop, ring, tok_out);
      if ((tok_derived(tok_in, tok_out) || tok_back) && tok_out.tokens != tok_in.tokens)
        env::count_cover("copy take");
      if (tok_back) begin
        env::count_cover("return formed");
        if (tok_out.prio || tok_out.store_pending) begin
          env::fail($sformatf(
                    "stop %0d ring %0d: token return for line %h formed with P %0d store-pending %0d",
                    stop,
                    ring,
                    tok_out.addr,
                    tok_out.prio,
                    tok_out.store_pending
                    ));
        end
        env::log_event(stop, ring, EV_TOK, tok_out.addr, REQ_GETS, int'(tok_out.tokens),
                       tok_out.prio, 1'b0, tok_out.store_pending, 32'(tok_out.dest),
                       32'(tok_out.fdest));
      end else if (!tok_derived(tok_in, tok_out)) begin
        cover_send(stop, 1'b0, tok_out.addr, int'(tok_out.tokens), tok_out.prio,
                   tok_out.store_pending, tok_out.dest, tok_out.fdest);
        env::log_event(stop, ring, EV_TOK, tok_out.addr, REQ_GETS, int'(tok_out.tokens),
                       tok_out.prio, 1'b0, tok_out.store_pending, 32'(tok_out.dest),
                       32'(tok_out.fdest));
        note_answer(stop, tok_out.addr, tok_out.dest);
      end
    end
    if (data_out.valid && !same_data(data_in, data_out)) begin
      check_data(stop, ring, data_out);
      if ((data_derived(data_in, data_out) || data_back) && data_out.tokens != data_in.tokens) begin
        env::count_cover("copy take");
      end
      if (data_back) begin
        env::count_cover("return formed");
        env::count_cover("return formed from a data message");
        if (data_out.prio || data_out.store_pending) begin
          env::fail($sformatf(
                    "stop %0d ring %0d: data return for line %h formed with P %0d store-pending %0d",
                    stop,
                    ring,
                    data_out.addr,
                    data_out.prio,
                    data_out.store_pending
                    ));
        end
        env::log_event(stop, ring, EV_DATA, data_out.addr, REQ_GETS, int'(data_out.tokens),
                       data_out.prio, data_out.dirty, data_out.store_pending, 32'(data_out.dest),
                       32'(data_out.fdest));
      end else if (!data_derived(data_in, data_out)) begin
        cover_send(stop, 1'b1, data_out.addr, int'(data_out.tokens), data_out.prio,
                   data_out.store_pending, data_out.dest, data_out.fdest);
        env::log_event(stop, ring, EV_DATA, data_out.addr, REQ_GETS, int'(data_out.tokens),
                       data_out.prio, data_out.dirty, data_out.store_pending, 32'(data_out.dest),
                       32'(data_out.fdest));
        note_answer(stop, data_out.addr, data_out.dest);
      end
    end

    if (stop_kind(
            stop
        ) == STOP_AGENT && (req_out.want && !req_in.want || tok_out.want && !tok_in.want ||
                            data_out.want && !data_in.want)) begin
      env::count_cover("home slot reserved");
    end

    // Planted messages leave nothing at their memory stop
    if (stop_kind(stop) == STOP_MEM && tok_out.valid && !same_tok(tok_in, tok_out) &&
        !poison.exists(tok_out.addr) &&
        take_planted(stop, ring, 1'b0, tok_out.addr, int'(tok_out.tokens), tok_out.prio)) begin
      tok_out.valid = 1'b0;
    end
    if (stop_kind(stop) == STOP_MEM && data_out.valid && !same_data(data_in, data_out) &&
        !poison.exists(data_out.addr) &&
        take_planted(stop, ring, 1'b1, data_out.addr, int'(data_out.tokens), data_out.prio)) begin
      data_out.valid = 1'b0;
    end
    account(stop, ring, tok_in, data_in, tok_out, data_out);
  endfunction

  // Slot numbers on each stop's output links, counted from the mark
  int unsigned link_slot[Stops][2][3];
  bit link_aligned[Stops][2][3];

  function automatic void count_slot(int unsigned stop, int unsigned ring, int unsigned subring,
                                     bit in_want, bit out_valid, bit delivered);
    int unsigned from = upstream(stop, ring);
    if (delivered) slot_delivered[ring][subring]++;
    if (stop_kind(stop) == STOP_AGENT && link_aligned[from][ring][subring] &&
        link_slot[from][ring][subring] == stop && in_want) begin
      slot_reserved[ring][subring]++;
      if (!out_valid) slot_reserved_empty[ring][subring]++;
    end
  endfunction

  function automatic void count_slots(int unsigned stop, int unsigned ring);
    int unsigned from = upstream(stop, ring);
    ring_req_t req_in = req_prev[from][ring];
    ring_tok_t tok_in = tok_prev[from][ring];
    ring_data_t data_in = data_prev[from][ring];
    ring_req_t req_out = req_link_i[stop][ring];
    ring_tok_t tok_out = tok_link_i[stop][ring];
    ring_data_t data_out = data_link_i[stop][ring];
    bit tok_kept = same_tok(tok_in, tok_out) || tok_derived(tok_in, tok_out) ||
        tok_returned(stop, tok_in, tok_out);
    bit data_kept = same_data(data_in, data_out) || data_derived(data_in, data_out) ||
        data_returned(stop, data_in, data_out);
    count_slot(stop, ring, 0, req_in.want, req_out.valid,
               req_in.valid && !same_req(req_in, req_out));
    count_slot(stop, ring, 1, tok_in.want, tok_out.valid, tok_in.valid && !tok_kept);
    count_slot(stop, ring, 2, data_in.want, data_out.valid, data_in.valid && !data_kept);
  endfunction

  function automatic void advance_slots();
    for (int unsigned stop = 0; stop < Stops; stop++) begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        bit mark[3];
        mark = '{req_link_i[stop][ring].mark, tok_link_i[stop][ring].mark,
                 data_link_i[stop][ring].mark};
        for (int unsigned subring = 0; subring < 3; subring++) begin
          if (mark[subring]) begin
            link_slot[stop][ring][subring] = 0;
            link_aligned[stop][ring][subring] = 1'b1;
          end else begin
            link_slot[stop][ring][subring] = (link_slot[stop][ring][subring] + 1) % Stops;
          end
        end
      end
    end
  endfunction

  function automatic bit ring_active();
    for (int unsigned stop = 0; stop < Stops; stop++) begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        if (req_link_i[stop][ring].valid || tok_link_i[stop][ring].valid ||
            data_link_i[stop][ring].valid) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic void report_links();
    for (int unsigned stop = 0; stop < Stops; stop++) begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        if (req_link_i[stop][ring].valid) begin
          $display("  after stop %0d ring %0d: %s %h from %0d", stop, ring,
                   req_link_i[stop][ring].kind.name(), req_link_i[stop][ring].addr,
                   req_link_i[stop][ring].source);
        end
        if (tok_link_i[stop][ring].valid) begin
          $display("  after stop %0d ring %0d: TOK %h tokens %0d dest %0d fdest %0d", stop, ring,
                   tok_link_i[stop][ring].addr, tok_link_i[stop][ring].tokens,
                   tok_link_i[stop][ring].dest, tok_link_i[stop][ring].fdest);
        end
        if (data_link_i[stop][ring].valid) begin
          $display("  after stop %0d ring %0d: DATA %h tokens %0d P %0d dest %0d fdest %0d", stop,
                   ring, data_link_i[stop][ring].addr, data_link_i[stop][ring].tokens,
                   data_link_i[stop][ring].prio, data_link_i[stop][ring].dest,
                   data_link_i[stop][ring].fdest);
        end
      end
    end
  endfunction

  // Ring outputs in reset and just after it
  //
  // As in the L1 model, the sample at the first clock edge in reset is skipped
  // because a flop without a reset edge keeps its start value until then. No
  // stop may inject before the marked slot has gone round, so the links also
  // stay empty in the first cycle after release.
  bit reset_armed = 1'b0;
  int unsigned edges_after_reset = 0;

  always @(posedge clk_i) begin
    if (reset_armed && (!rst_ni || edges_after_reset < 2)) begin
      for (int unsigned stop = 0; stop < Stops; stop++) begin
        for (int unsigned ring = 0; ring < 2; ring++) begin
          if (req_link_i[stop][ring].valid || tok_link_i[stop][ring].valid ||
              data_link_i[stop][ring].valid) begin
            env::fail($sformatf(
                      "stop %0d ring %0d drives a valid message %s",
                      stop,
                      ring,
                      rst_ni ? "in the first cycle after reset" : "during reset"
                      ));
          end
        end
      end
    end
    if (!rst_ni) begin
      reset_armed = 1'b1;
      edges_after_reset = 0;
    end else if (edges_after_reset < 2) begin
      edges_after_reset++;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started = 1'b0;
      link_aligned = '{default: '0};
      snoop_arrival.delete();
      mon_tokens.delete();
      mon_prio_bit.delete();
    end else begin
      if (started) begin
        for (int unsigned stop = 0; stop < Stops; stop++) begin
          for (int unsigned ring = 0; ring < Rings; ring++) watch_stop(stop, ring);
        end
      end
      if (started && slot_count_on) begin
        slot_cycles++;
        for (int unsigned stop = 0; stop < Stops; stop++) begin
          for (int unsigned ring = 0; ring < Rings; ring++) count_slots(stop, ring);
        end
      end
      advance_slots();
      if (ring_active()) begin
        last_ring_activity = now;
        if (expect_quiet) begin
          env::fail("ring traffic in a drained system");
          report_links();
          expect_quiet = 1'b0;
        end
      end
      if (now % 64'(ConservationPeriod) == 0) check_conservation();
      req_prev  = req_link_i;
      tok_prev  = tok_link_i;
      data_prev = data_link_i;
      started   = 1'b1;
    end
  end

endmodule
