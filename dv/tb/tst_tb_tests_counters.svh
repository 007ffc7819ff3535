  // ---------------------------------------------------------------------------
  // Event counters across resets, and the forwards counter
  // ---------------------------------------------------------------------------
  localparam int unsigned EventCounters = 7;
  localparam logic [11:0] RegForwards = RegCounters + 12'h00C;
  localparam int unsigned CounterIdleCycles = 40;
  localparam int unsigned MissKinds = 3;
  localparam int unsigned SendWaitLimit = 400;

  // Every counter of every agent, after the walk and after idle cycles
  task automatic expect_counters_clear(string when);
    for (int unsigned pass = 0; pass < 2; pass++) begin
      if (pass != 0) cycles(CounterIdleCycles);
      for (int unsigned agent = 0; agent < agents; agent++) begin
        for (int unsigned counter = 0; counter < EventCounters; counter++) begin
          expect_reg(agent_stop(agent), RegCounters + 12'(4 * counter), '1, '0, $sformatf(
                     "counter %0d %s%s", counter, when, pass != 0 ? ", after idle cycles" : ""));
        end
      end
    end
  endtask

  function automatic string miss_kind_name(int unsigned kind);
    case (kind)
      0: return "loads";
      1: return "stores";
      default: return "loads and stores";
    endcase
  endfunction

  function automatic line_addr_t counted_line(int unsigned ring, int unsigned kind,
                                             int unsigned round);
    return env::line_at(ring, (ring + kind) % 2, 5000 + 8 * round + kind);
  endfunction

  // Every agent misses on one line in the same cycle: kind 0 all load, kind 1
  // all store, kind 2 alternates
  task automatic miss_together(line_addr_t addr, int unsigned kind);
    for (int unsigned agent = 0; agent < agents; agent++) begin
      bit store = kind == 1 || kind == 2 && agent % 2 != 0;
      void'(env::issue(agent, store ? OP_STORE : OP_LOAD, addr));
    end
  endtask

  function automatic bit agent_message(event_t record);
    return record.kind inside {EV_TOK, EV_DATA} && stop_kind(record.stop) == STOP_AGENT &&
        record.dest != home_stop(record.addr);
  endfunction

  // Messages a stop sent for a line to another agent. Returns and victims go
  // home and are left out.
  function automatic int unsigned agent_sends(int unsigned stop, line_addr_t addr);
    int unsigned count = 0;
    foreach (events[index]) begin
      if (agent_message(events[index]) && events[index].stop == stop && events[index].addr == addr)
      begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit agent_message_since(int first);
    for (int index = first; index < events.size(); index++) begin
      if (agent_message(events[index])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic longint unsigned first_agent_send(line_addr_t addr);
    foreach (events[index]) begin
      if (agent_message(events[index]) && events[index].addr == addr) return events[index].cycle;
    end
    return 0;
  endfunction

  // The line is fresh since the reset, and every request for it went once
  // round the ring before the memory stop answered. No agent then held a
  // token, a victim or a return of the line when a request passed it, so no
  // agent answered from its tags, and every message one agent sent another is
  // an MSHR hand-on or forward.
  function automatic bit only_mshr_sends(line_addr_t addr, string what);
    longint unsigned answer = 0;
    longint unsigned last_request = 0;
    int unsigned requests = 0;
    foreach (events[index]) begin
      if (events[index].addr != addr) continue;
      if (events[index].kind == EV_REQ) begin
        requests++;
        if (events[index].cycle > last_request) last_request = events[index].cycle;
      end else if (events[index].kind == EV_DATA && stop_kind(events[index].stop) == STOP_MEM &&
                   answer == 0) begin
        answer = events[index].cycle;
      end
    end
    if (requests != agents || answer == 0 || last_request + 64'(Stops) >= answer) begin
      env::fail($sformatf(
                "%s: case not built, %0d requests for %0d agents, last in cycle %0d, memory answer in cycle %0d",
                what, requests, agents, last_request, answer));
      env::dump_events(addr);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // The three kinds of miss on each ring, one after another, with the
  // counters at 0 from a reset. Counter 3 of each agent must then equal the
  // hand-ons and forwards the monitor saw it send. delay gives the cycles from
  // the issue to the first hand-on of each case.
  task automatic count_hand_ons(int unsigned round, output longint unsigned delay[2][MissKinds]);
    int unsigned expected[MaxStops];
    delay = '{default: 0};
    for (int unsigned agent = 0; agent < agents; agent++) expected[agent_stop(agent)] = 0;

    for (int unsigned ring = 0; ring < CFG.RING_COUNT; ring++) begin
      for (int unsigned kind = 0; kind < MissKinds; kind++) begin
        line_addr_t addr = counted_line(ring, kind, round);
        string what = $sformatf("%s together on ring %0d", miss_kind_name(kind), ring);
        longint unsigned start;
        int unsigned total = 0;
        miss_together(addr, kind);
        start = now;
        quiesce();
        if (!only_mshr_sends(addr, what)) continue;
        for (int unsigned agent = 0; agent < agents; agent++) begin
          int unsigned sent = agent_sends(agent_stop(agent), addr);
          expected[agent_stop(agent)] += sent;
          total += sent;
        end
        if (total == 0) begin
          env::fail($sformatf("%s: case not built, no agent handed the line on", what));
          env::dump_events(addr);
          continue;
        end
        delay[ring][kind] = first_agent_send(addr) - start;
        $display("%s: %0d messages from MSHRs, the first %0d cycles after the issue", what, total,
                 delay[ring][kind]);
      end
    end

    for (int unsigned agent = 0; agent < agents; agent++) begin
      int unsigned stop = agent_stop(agent);
      expect_reg(stop, RegForwards, '1, 32'(expected[stop]), $sformatf(
                 "counter 3 after %0d hand-ons and forwards", expected[stop]));
    end
  endtask

  // Reset at each cycle around the first hand-on of a miss, so that the reset
  // meets hand-ons and forwards in every stage of being counted. The line is
  // in the same set as the one count_hand_ons timed, and the first round finds
  // it fresh without a reset.
  task automatic reset_in_hand_ons(int unsigned ring, int unsigned kind, longint unsigned delay);
    line_addr_t addr = counted_line(ring, kind, 2);
    longint unsigned first = delay > 8 ? delay - 8 : 0;
    for (longint unsigned offset = first; offset <= delay + 2; offset++) begin
      int unsigned sent = 0;
      miss_together(addr, kind);
      cycles(32'(offset));
      for (int unsigned agent = 0; agent < agents; agent++) begin
        sent += agent_sends(agent_stop(agent), addr);
      end
      assert_reset(1 + env::urange(3));
      wait_ready();
      expect_counters_clear($sformatf(
                            "after a reset %0d cycles into %s on ring %0d (%0d hand-ons sent)",
                            offset, miss_kind_name(kind), ring, sent));
    end
  endtask

  // Random traffic on a few hot lines, reset soon after an agent has sent
  // another agent a message
  task automatic reset_in_traffic(int unsigned rounds);
    fixed_timing = 1'b0;
    env::set_backpressure(20);
    pool_sets = 2;
    pool_ways = 4;
    hot_percent = 40;
    hot_lines = 2;
    for (int unsigned round = 0; round < rounds; round++) begin
      longint unsigned start = now;
      int unsigned requests = l2_requests;
      int unsigned between_agents = 0;
      int logged;
      traffic_stop = 1'b0;
      fork
        random_traffic(100000, 4);
      join_none
      cycles(150 + env::urange(250));

      // With one agent nothing goes to another agent, and the reset comes at the limit
      logged = events.size();
      repeat (SendWaitLimit) begin
        if (agent_message_since(logged)) break;
        @(posedge clk_i);
      end
      cycles(env::urange(4));
      traffic_stop = 1'b1;
      foreach (events[index]) between_agents += agent_message(events[index]);
      $display(
          "counters_reset: reset %0d after %0d cycles of traffic, %0d L2 requests and %0d messages between agents",
          round + 1, now - start, l2_requests - requests, between_agents);
      assert_reset(1 + env::urange(12));
      wait_ready();
      expect_counters_clear($sformatf("after reset %0d in random traffic", round + 1));
    end
    traffic_stop = 1'b0;
    hot_percent = 0;
    fixed_timing = 1'b1;
    env::set_backpressure(0);
  endtask

  task automatic test_counters_reset();
    longint unsigned delay[2][MissKinds];
    result_t result;
    expect_counters_clear("after the first reset");

    if (agents > 1) begin
      count_hand_ons(0, delay);

      // Hand-ons with P on ring 0, reads-only hand-ons on the last ring
      if (delay[0][1] != 0) reset_in_hand_ons(0, 1, delay[0][1]);
      if (delay[CFG.RING_COUNT-1][0] != 0) begin
        reset_in_hand_ons(CFG.RING_COUNT - 1, 0, delay[CFG.RING_COUNT-1][0]);
      end
    end else begin
      $display("counters_reset: one agent, so no hand-ons to count");
    end

    reset_in_traffic(3);

    // One agent has no other agent to hand a line on to
    if (agents > 1) begin
      count_hand_ons(1, delay);
    end else begin
      for (int unsigned index = 0; index < 8; index++) begin
        run(0, index % 2 != 0 ? OP_STORE : OP_LOAD, counted_line(index % CFG.RING_COUNT, 0, index),
            result);
      end
      quiesce();
      expect_reg(agent_stop(0), RegForwards, '1, '0, "counter 3 of the only agent after misses");
    end
  endtask

  initial begin
    wait (test_go);
    if (test_name == "counters_reset") begin
      test_matched = 1'b1;
      test_counters_reset();
      test_ran = 1'b1;
    end
  end
