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

  // ---------------------------------------------------------------------------
  // The bounded hold of the local-order rule
  // ---------------------------------------------------------------------------
  // Lines that share the set, and so the line group and ring, of a base line
  // in every build
  function automatic line_addr_t hold_line(line_addr_t base, int unsigned index);
    longint unsigned step = CFG.SETS > 64 ? CFG.SETS : 64;
    return line_addr_t'(longint'(base) + longint'(index) * step);
  endfunction

  // One group and one ring: line address bits 5 to 1 and the ring bit
  function automatic bit hold_same_group(line_addr_t first, line_addr_t second);
    return first[5:0] == second[5:0];
  endfunction

  typedef struct {
    line_addr_t addr;
    int unsigned source;
    longint unsigned arrived;
    longint unsigned sent;
  } hold_answer_t;

  // The data answers a stop sent to other agents' requests for lines of a
  // group, each with the cycle its request sat at the stop's input. A request
  // takes the stop's first data message for its line and source that leaves
  // after it arrives and before the source asks again, so a request the stop
  // did not answer gets none.
  function automatic void hold_answers(int unsigned stop, line_addr_t group_line,
                                       ref hold_answer_t answers[$]);
    answers.delete();
    foreach (events[index]) begin
      event_t request = events[index];
      longint unsigned arrived;
      if (request.kind != EV_REQ || request.stop == stop ||
          !hold_same_group(request.addr, group_line)) begin
        continue;
      end
      arrived = request_at(request.cycle, request.addr, request.stop, stop);
      for (int later = index + 1; later < events.size(); later++) begin
        if (events[later].kind == EV_REQ && events[later].stop == request.stop &&
            events[later].addr == request.addr) begin
          break;
        end
        if (events[later].kind == EV_DATA && events[later].stop == stop &&
            events[later].addr == request.addr && events[later].dest == request.stop &&
            events[later].cycle > arrived) begin
          answers.push_back('{request.addr, request.stop, arrived, events[later].cycle});
          break;
        end
      end
    end
  endfunction

  bit hold_stream_stop;

  // One reader of the stream: loads its lines in turn, never more than two waiting
  task automatic hold_reader(int unsigned agent, line_addr_t order[$]);
    int unsigned next = 0;
    while (!hold_stream_stop) begin
      if (cmd_q[agent].size() < 2) begin
        void'(env::issue(agent, OP_LOAD, order[next]));
        next = (next + 1) % order.size();
      end
      @(posedge clk_i);
    end
  endtask

  // A local read overtakes a long stream of its group's data answers
  //
  // Agent 0 owns a few lines of one set with all their tokens. Every other
  // agent loads them in turn with lines of its own from memory in the same
  // set, more lines than the set has ways, so each load of agent 0's lines
  // misses again and agent 0 answers with data for as long as the readers
  // run. The memory stops fill every data slot they can, so the answers queue.
  // While they flow, agent 0 misses on another line of the set, and with two
  // misses on a second one 16 cycles later.
  //
  // The protocol chapter (section Local order) counts a group's queued data
  // messages in two epochs. A waiting request flips its group's epoch once
  // the other epoch is empty, then waits until the old epoch has emptied, and
  // after that at most 2N - 1 cycles for a slot. The first read has no earlier
  // request of its group, so it flips when it begins to wait and leaves within
  // 2N cycles of the last answer queued before that. The second may find the
  // first one's old epoch still full. It then flips in the cycle after the
  // last of those answers left, and waits for every answer queued up to then.
  // Each read must also leave within 2Q x (2N - 1) + 2N - 1 cycles of
  // beginning to wait, the chapter's bound for any request.
  //
  // We do not see when a miss begins to wait, only when it is accepted. It is
  // decided where a hit would be answered, so it waits from the hit latency
  // after acceptance at the latest. Every answer whose request reached stop 0
  // by a flip counts as queued before it, which can only widen the bound.
  typedef struct {
    longint unsigned flip;
    longint unsigned old_left;
  } hold_epoch_t;

  function automatic hold_epoch_t hold_judge(string what, int unsigned ticket,
                                             line_addr_t waiting, longint unsigned issued,
                                             longint unsigned other_left,
                                             ref hold_answer_t answers[$]);
    int unsigned limit = 2 * Stops;
    longint unsigned worst = 2 * longint'(CFG.RSP_QUEUE_DEPTH) * longint'(limit - 1) + limit - 1;
    longint unsigned sent = request_sent(agent_stop(0), waiting, REQ_GETS, issued);
    longint unsigned accepted = results[ticket].accept_cycle;
    longint unsigned waits = accepted + 64'(HitLatency);
    hold_epoch_t epoch;
    longint unsigned bound;
    longint unsigned began_left = 0;
    int unsigned ahead = 0;
    int unsigned overtaken = 0;
    epoch.flip = other_left + 1 > waits ? other_left + 1 : waits;
    epoch.old_left = 0;
    foreach (answers[index]) begin
      if (answers[index].arrived <= epoch.flip && answers[index].sent >= accepted) begin
        ahead++;
        if (answers[index].sent > epoch.old_left) epoch.old_left = answers[index].sent;
        if (answers[index].arrived <= waits && answers[index].sent > began_left) begin
          began_left = answers[index].sent;
        end
      end
      if (sent != 0 && answers[index].sent > sent) overtaken++;
    end
    bound = (epoch.old_left > epoch.flip ? epoch.old_left : epoch.flip) + 64'(limit);
    $display(
        "%s: accepted at %0d, epoch flip by %0d, request at %0d: waited %0d cycles behind %0d answers, %0d answers left after it; bounds cycle %0d (2N after the last answer queued by the flip) and cycle %0d (2Q x (2N - 1) + 2N - 1)",
        what, accepted, epoch.flip, sent, sent - accepted, ahead, overtaken, bound,
        waits + worst);
    $display("%s: left %0d cycles after the last answer queued before it began to wait", what,
             longint'(sent) - longint'(began_left));
    if (sent == 0) begin
      env::fail($sformatf("%s: agent 0's read never left", what));
      return epoch;
    end
    if (ahead == 0) begin
      env::fail($sformatf("%s: no answer of the group was queued when the read began to wait",
                          what));
    end
    if (sent > bound) begin
      env::fail($sformatf(
                "%s: read left in cycle %0d, %0d cycles after the last answer queued by its flip, bound %0d",
                what, sent, sent - epoch.old_left, limit));
    end
    if (sent > waits + worst) begin
      env::fail($sformatf("%s: read left %0d cycles after it began to wait, bound %0d", what,
                          sent - waits, worst));
    end
    if (overtaken == 0) env::fail($sformatf("%s: the stream ended before the read left", what));
    return epoch;
  endfunction

  task automatic test_hold_bound(int unsigned misses);
    int unsigned holder = agent_stop(0);
    int unsigned readers = agents - 1;
    int unsigned lines = 18 / readers;
    int unsigned order_length = CFG.WAYS + 4;
    longint unsigned warmup = 400;
    longint unsigned spacing = 16;
    longint unsigned stream_cycles;
    line_addr_t base = env::line_at(0, 0, 7600);
    line_addr_t waiting[2];
    line_addr_t owned[$];
    hold_answer_t answers[$];
    result_t result;
    int unsigned tickets[2];
    longint unsigned issued[2];
    int unsigned scanned = 0;
    longint unsigned stream_start = 0;
    longint unsigned first_answer = 0;
    longint unsigned last_answer = 0;
    hold_epoch_t epoch;
    need_agents(2);
    if (lines < 2) lines = 2;
    if (lines > 6) lines = 6;
    stream_cycles = 2 * longint'(readers * lines + 1) * longint'(2 * Stops);
    if (stream_cycles < 1200) stream_cycles = 1200;
    waiting[0] = hold_line(base, 0);
    waiting[1] = hold_line(base, 1 + lines);

    // Agent 0 owns its lines, written back to the L2
    for (int unsigned index = 1; index <= lines; index++) begin
      owned.push_back(hold_line(base, index));
      run(0, OP_STORE, owned[index-1], result);
      run(0, OP_EVICT, owned[index-1], result);
    end
    quiesce();
    filler_lines();
    filler_free_every = 0;
    filler_on = 1'b1;
    cycles(4 * Stops);

    // The readers, each with lines of its own from memory between agent 0's
    events.delete();
    hold_stream_stop = 1'b0;
    for (int unsigned reader = 1; reader <= readers; reader++) begin
      line_addr_t order[$];
      int unsigned taken = 0;
      for (int unsigned slot = 0; slot < order_length; slot++) begin
        if (taken < lines && slot * lines >= taken * order_length) begin
          order.push_back(owned[taken]);
          taken++;
        end else begin
          order.push_back(hold_line(base, 1 + lines + reader * order_length + slot));
        end
      end
      fork
        automatic int unsigned agent = reader;
        automatic line_addr_t own_order[$] = order;
        hold_reader(agent, own_order);
      join_none
    end

    // The misses once the stream has run for a while, then the stream runs on
    while (now - stream_start < warmup || stream_start == 0) begin
      @(posedge clk_i);
      while (stream_start == 0 && scanned < events.size()) begin
        if (events[scanned].kind == EV_DATA && events[scanned].stop == holder &&
            hold_same_group(events[scanned].addr, base) &&
            stop_kind(events[scanned].dest) == STOP_AGENT) begin
          stream_start = events[scanned].cycle;
        end
        scanned++;
      end
      if (stream_start == 0 && now > 64'(OpLimit)) begin
        env::fail("hold bound: agent 0 never answered the readers");
        $fatal(1, "TEST FAILED: no stream");
      end
    end
    for (int unsigned miss = 0; miss < misses; miss++) begin
      if (miss != 0) cycles(spacing);
      issued[miss]  = now;
      tickets[miss] = env::issue(0, OP_LOAD, waiting[miss]);
    end
    while (now - issued[0] < stream_cycles) @(posedge clk_i);
    hold_stream_stop = 1'b1;
    wait_all();
    filler_on = 1'b0;
    quiesce();

    // Each read against the answers queued before it became ready
    hold_answers(holder, base, answers);
    foreach (answers[index]) begin
      if (first_answer == 0 || answers[index].sent < first_answer) begin
        first_answer = answers[index].sent;
      end
      if (answers[index].sent > last_answer) last_answer = answers[index].sent;
    end
    $display("hold bound: %0d answers of the group from cycle %0d to %0d", answers.size(),
             first_answer, last_answer);
    if (last_answer < first_answer + 1500) begin
      env::fail($sformatf("hold bound: the stream lasted only %0d cycles",
                          last_answer - first_answer));
    end
    epoch.old_left = 0;
    for (int unsigned miss = 0; miss < misses; miss++) begin
      epoch = hold_judge($sformatf("hold bound, read %0d", miss), tickets[miss], waiting[miss],
                         issued[miss], miss == 0 ? 0 : epoch.old_left, answers);
    end
  endtask

  // A local store waits for every data answer of its own line
  //
  // Agent 0 owns a line L and five more lines of its group, and agent 1 reads
  // L, so agent 0 keeps P and 15 tokens. Under full data load agents 1 to 3
  // read the five lines, agent 0 stores to L 20 cycles later, and agents 2
  // and 3 read L 16 cycles before to 96 cycles after that store,
  // so their answers are queued before and after the GETM became ready. In
  // odd rounds agent 0's L1 first loads L, so the store is an upgrade rather
  // than a read-unique. The GETM may never leave before an answer for L that
  // was decided before it: an answer to a request that reached stop 0 before
  // the GETM was injected.
  task automatic test_hold_own_line();
    int unsigned holder = agent_stop(0);
    int offsets[4] = '{-16, 8, 32, 96};
    int unsigned others = 5;
    int unsigned lead = 20;
    int unsigned rounds = 8;
    int unsigned readers = 3;
    int unsigned late_answers = 0;
    int unsigned upgrades = 0;
    int unsigned unique_reads = 0;
    result_t result;
    need_agents(4);
    filler_lines();
    for (int unsigned round = 0; round < rounds; round++) begin
      int offset = offsets[round/2%4];
      bit upgrade = round % 2 == 1;
      line_addr_t base = env::line_at(round / 4 % CFG.RING_COUNT, round % 2, 7800 + round / 2);
      line_addr_t own = hold_line(base, 0);
      hold_answer_t answers[$];
      int unsigned ticket;
      longint unsigned start;
      longint unsigned sent;
      longint unsigned ready_late;
      int unsigned ahead = 0;
      int unsigned queued_late = 0;
      longint unsigned last_ahead = 0;

      // Agent 0 owns the lines, agent 1 takes a token of L
      for (int unsigned index = 0; index <= others; index++) begin
        run(0, OP_STORE, hold_line(base, index), result);
        run(0, OP_EVICT, hold_line(base, index), result);
      end
      run(1, OP_LOAD, own, result);
      if (upgrade) run(0, OP_LOAD, own, result);
      quiesce();

      // The reads of the other lines, agent 0's store, the reads of L
      filler_free_every = 0;
      filler_on = 1'b1;
      cycles(4 * Stops);
      events.delete();
      start = now;
      for (int unsigned reader = 1; reader <= readers; reader++) begin
        for (int unsigned index = 1; index <= others; index++) begin
          void'(env::issue(reader, OP_LOAD, hold_line(base, index)));
        end
      end
      if (offset < 0) cycles(lead + offset);
      else cycles(lead);
      if (offset < 0) begin
        for (int unsigned reader = 2; reader <= readers; reader++) begin
          void'(env::issue(reader, OP_LOAD, own));
        end
        cycles(-offset);
        ticket = env::issue(0, OP_STORE, own);
      end else begin
        ticket = env::issue(0, OP_STORE, own);
        cycles(offset);
        for (int unsigned reader = 2; reader <= readers; reader++) begin
          void'(env::issue(reader, OP_LOAD, own));
        end
      end
      wait_all_for(own);
      filler_on = 1'b0;
      quiesce();

      // Every answer for L decided before the GETM left ahead of it
      if (results[ticket].kind == CORE_UPGRADE) upgrades++;
      if (results[ticket].kind == CORE_READ_UNIQUE) unique_reads++;
      sent = request_sent(holder, own, REQ_GETM, start);
      if (sent == 0) begin
        env::fail($sformatf("hold own line, round %0d: agent 0 sent no GETM for %h", round, own));
        env::dump_events(own);
        continue;
      end
      ready_late = results[ticket].accept_cycle + 64'(HitLatency);
      hold_answers(holder, own, answers);
      foreach (answers[index]) begin
        if (answers[index].addr != own || answers[index].arrived >= sent) continue;
        ahead++;
        if (answers[index].sent > last_ahead) last_ahead = answers[index].sent;
        if (answers[index].arrived > ready_late) queued_late++;
        if (answers[index].sent >= sent) begin
          env::fail($sformatf(
                    "hold own line, round %0d: GETM for %h left in cycle %0d, the answer to stop %0d's request of cycle %0d only in cycle %0d",
                    round, own, sent, answers[index].source, answers[index].arrived,
                    answers[index].sent));
          env::dump_events(own);
        end
      end
      late_answers += queued_late;
      $display(
          "hold own line, round %0d, %s, reads %0d cycles from the store: GETM %0d cycles after acceptance, behind %0d answers of its line (%0d decided after it was ready), %0d cycles after the last",
          round, results[ticket].kind.name(), offset, sent - results[ticket].accept_cycle, ahead,
          queued_late, ahead == 0 ? -1 : longint'(sent - last_ahead));
    end
    $display("hold own line: %0d answers of the line decided while its GETM waited", late_answers);
    if (late_answers == 0) begin
      env::fail("hold own line: no answer of the line was decided while the GETM waited");
    end
    if (upgrades == 0 || unique_reads == 0) begin
      env::fail($sformatf("hold own line: %0d upgrades and %0d read-unique stores, expected both",
                          upgrades, unique_reads));
    end
  endtask
