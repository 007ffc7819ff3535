  // A local read held behind its own stop's answers to other lines of its group
  //
  // Agent 0 owns a few lines of one line group with all their tokens, and
  // every other agent reads them at full load, so agent 0's stop queues a
  // stream of data answers of that group. While the stream flows, agent 0
  // misses on a fresh line of the same group. Its request may leave only once
  // the group has no data message queued, and then within 2N cycles of the
  // last one's injection, as the protocol chapter states. The lines share one
  // set in the small builds, so we use fewer than the ways.
  task automatic test_hold_behind_data();
    int unsigned holder_stop = agent_stop(0);
    int unsigned lines = 6;
    int unsigned limit = 2 * Stops;
    line_addr_t waiting = env::line_at(0, 0, 7000);
    queued_group_t group = queued_group(waiting);
    line_addr_t others[$];
    result_t result;
    int unsigned ticket;
    longint unsigned start;
    longint unsigned sent;
    longint unsigned last_data = 0;
    int unsigned behind = 0;
    int unsigned stream = 0;
    need_agents(2);
    for (int unsigned index = 1; index <= lines; index++) begin
      others.push_back(env::line_at(0, 0, 7000 + 16 * index));
    end

    foreach (others[index]) begin
      run(0, OP_STORE, others[index], result);
      run(0, OP_EVICT, others[index], result);
    end
    quiesce();
    filler_lines();
    filler_free_every = 0;
    filler_on = 1'b1;
    cycles(4 * Stops);

    // Reads from every other agent, then the miss once the stream has begun
    events.delete();
    start = now;
    foreach (others[index]) begin
      for (int unsigned reader = 1; reader < agents; reader++) begin
        void'(env::issue(reader, OP_LOAD, others[index]));
      end
    end
    while (stream == 0 && now - start < 64'(OpLimit)) begin
      @(posedge clk_i);
      foreach (events[index]) begin
        if (events[index].kind == EV_DATA && events[index].stop == holder_stop &&
            queued_group(events[index].addr) == group) begin
          stream++;
        end
      end
    end
    ticket = env::issue(0, OP_LOAD, waiting);
    wait_all();
    filler_on = 1'b0;
    quiesce();

    // The request against the data answers of its group that left before it
    sent = request_sent(holder_stop, waiting, REQ_GETS, start);
    if (sent == 0) begin
      env::fail("hold behind data: the held request never left");
      return;
    end
    stream = 0;
    foreach (events[index]) begin
      if (events[index].kind == EV_DATA && events[index].stop == holder_stop &&
          events[index].ring == 0 && events[index].addr != waiting &&
          queued_group(events[index].addr) == group) begin
        stream++;
        if (events[index].cycle < sent) begin
          if (events[index].cycle > results[ticket].accept_cycle) behind++;
          if (events[index].cycle > last_data) last_data = events[index].cycle;
        end
      end
    end
    $display(
        "hold behind data: %0d answers of the group, request accepted at %0d, %0d answers left after that, the last at %0d, request at %0d: waited %0d cycles, %0d after the last answer, bound %0d",
        stream, results[ticket].accept_cycle, behind, last_data, sent,
        sent - results[ticket].accept_cycle, sent - last_data, limit);
    if (stream != lines * (agents - 1)) begin
      env::fail($sformatf("hold behind data: %0d answers of the group, expected %0d", stream,
                          lines * (agents - 1)));
    end
    if (behind == 0) env::fail("hold behind data: the request was not held behind the stream");
    if (sent - last_data > 64'(limit)) begin
      env::fail($sformatf("hold behind data: request left %0d cycles after the last answer, bound %0d",
                          sent - last_data, limit));
    end
  endtask

  // Home-slot use under heavy load
  //
  // Two phases at full background load, one where agent 0 answers reads one at
  // a time and one where every agent stores to a pool of lines, so that
  // requests pass every stop nearly every cycle. For each we print, per ring
  // and subring, how many reserved home slots came back to their agent stop
  // and how many of those left it empty, and the messages delivered per cycle.
  // The first phase is also held to the full-load answer bound.
  function automatic void slot_counts_clear();
    slot_cycles = 0;
    slot_delivered = '{default: 0};
    slot_reserved = '{default: 0};
    slot_reserved_empty = '{default: 0};
  endfunction

  function automatic void slot_counts_report(string label);
    string names[3] = '{"request", "token", "data"};
    longint unsigned reserved = 0;
    if (slot_cycles == 0) begin
      env::fail($sformatf("slot use, %s: no cycle counted", label));
      return;
    end
    for (int unsigned ring = 0; ring < CFG.RING_COUNT; ring++) begin
      for (int unsigned subring = 0; subring < 3; subring++) begin
        longint unsigned empty_permille = slot_reserved[ring][subring] == 0 ? 0 :
            slot_reserved_empty[ring][subring] * 1000 / slot_reserved[ring][subring];
        longint unsigned per_kilocycle = slot_delivered[ring][subring] * 1000 / slot_cycles;
        $display(
            "slot use, %s, ring %0d %s subring: %0d reserved, %0d passed empty (%0d.%0d%%), %0d.%03d delivered per cycle over %0d cycles",
            label, ring, names[subring], slot_reserved[ring][subring],
            slot_reserved_empty[ring][subring], empty_permille / 10, empty_permille % 10,
            per_kilocycle / 1000, per_kilocycle % 1000, slot_cycles);
        if (subring != 0) reserved += slot_reserved[ring][subring];
      end
    end
    if (reserved == 0) env::fail($sformatf("slot use, %s: no reserved home slot seen", label));
  endfunction

  task automatic test_slot_use();
    int unsigned lines = 2 * (agents - 1);
    result_t result;
    need_agents(2);
    filler_lines();

    // Reads answered by agent 0, one at a time
    for (int unsigned index = 0; index < lines; index++) begin
      line_addr_t addr = env::line_at(0, 0, 7200 + index);
      run(0, OP_STORE, addr, result);
      run(0, OP_EVICT, addr, result);
    end
    quiesce();
    filler_free_every = 0;
    filler_on = 1'b1;
    cycles(4 * Stops);
    clear_snoop_latency();
    slot_counts_clear();
    slot_count_on = 1'b1;
    for (int unsigned index = 0; index < lines; index++) begin
      run(1 + index % (agents - 1), OP_LOAD, env::line_at(0, 0, 7200 + index), result);
    end
    slot_count_on = 1'b0;
    report_snoop_latency("reads at full load", 2 * Stops);
    slot_counts_report("reads at full load");
    filler_on = 1'b0;
    quiesce();

    // Stores from every agent to a shared pool
    filler_free_every = 0;
    filler_on = 1'b1;
    load_stop = 1'b0;
    fork
      snoop_load(7400, 1'b1);
    join_none
    cycles(200);
    slot_counts_clear();
    slot_count_on = 1'b1;
    cycles(1000);
    slot_count_on = 1'b0;
    load_stop = 1'b1;
    slot_counts_report("stores from every agent at full load");
    filler_on = 1'b0;
    quiesce();
  endtask
