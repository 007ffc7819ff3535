  // ---------------------------------------------------------------------------
  // Exclusive grant, local upgrades and the core port under probes. Agents sit
  // at stops 0, 1, 3 and 4 of the six-stop ring, memory stops at 2 and 5.
  // ---------------------------------------------------------------------------
  localparam longint unsigned GrantHoldLimit = 2000;

  function automatic int grant_requests_between(line_addr_t addr, longint unsigned first,
                                                longint unsigned last);
    int count = 0;
    foreach (events[index]) begin
      if (events[index].kind == EV_REQ && events[index].addr == addr &&
          events[index].cycle >= first && events[index].cycle <= last) begin
        count++;
      end
    end
    return count;
  endfunction

  // Probe answers of one L1 for a line whose last beat fell in a window
  function automatic int grant_probe_answers(int unsigned stop, line_addr_t addr,
                                             longint unsigned first, longint unsigned last,
                                             output probe_answer_t answer);
    int count = 0;
    foreach (probe_answers[index]) begin
      if (probe_answers[index].stop == stop && probe_answers[index].addr == addr &&
          probe_answers[index].cycle >= first && probe_answers[index].cycle <= last) begin
        answer = probe_answers[index];
        count++;
      end
    end
    return count;
  endfunction

  function automatic void grant_expect_probe(int unsigned stop, line_addr_t addr,
                                             longint unsigned after, probe_kind_e kind,
                                             bit dirty, string what);
    probe_answer_t answer;
    int count = grant_probe_answers(stop, addr, after, now, answer);
    if (count != 1 || answer.kind != kind || !answer.had_copy || answer.dirty != dirty) begin
      env::fail($sformatf(
                "%s: %0d probe answers from L1 %0d for line %h, last %s had %0d dirty %0d; expected one %s with the copy, dirty %0d",
                what, count, stop, addr, count != 0 ? answer.kind.name() : "-", answer.had_copy,
                answer.dirty, kind.name(), dirty));
    end
  endfunction

  // First token or data message from a stop for a line at or after a cycle, or 0
  function automatic longint unsigned grant_first_send(int unsigned stop, line_addr_t addr,
                                                       longint unsigned after);
    foreach (events[index]) begin
      if (events[index].kind inside {EV_TOK, EV_DATA} && events[index].stop == stop &&
          events[index].addr == addr && events[index].cycle >= after) begin
        return events[index].cycle;
      end
    end
    return 0;
  endfunction

  // Tokens a stop took for a line before a cycle
  function automatic int grant_tokens_taken(int unsigned stop, line_addr_t addr,
                                            longint unsigned limit);
    int tokens = 0;
    foreach (events[index]) begin
      if (events[index].kind == EV_TAKE && events[index].stop == stop &&
          events[index].addr == addr && events[index].cycle < limit) begin
        tokens += events[index].tokens;
      end
    end
    return tokens;
  endfunction

  function automatic grant_e grant_for_tokens(int tokens);
    return tokens == int'(TokensPerLine) && CFG.EXCLUSIVE_GRANT ? GRANT_UNIQUE : GRANT_SHARED;
  endfunction

  // An upgrade the L2 completes alone: one dataless beat, 8 cycles, no request
  task automatic grant_local_upgrade(int unsigned stop, line_addr_t addr, string what);
    result_t result;
    int unsigned stores = env::ref_stores_of(addr);
    longint unsigned start = now;
    run(agent_at(stop), OP_STORE, addr, result);
    env::expect_result(result, 1'b1, CORE_UPGRADE, GRANT_UNIQUE, what);
    if (result.has_data) env::fail($sformatf("%s: the upgrade was answered with data", what));
    env::expect_hit_latency(result, what);
    if (grant_requests_between(addr, result.accept_cycle, result.first_beat_cycle) != 0) begin
      env::fail($sformatf("%s: a ring request for the line between acceptance and answer", what));
      env::dump_events(addr);
    end
    quiesce();
    if (grant_requests_between(addr, start, now) != 0) begin
      env::fail($sformatf("%s: the upgrade went to the ring", what));
      env::dump_events(addr);
    end
    if (env::ref_stores_of(addr) != stores + 1 || ref_writer[addr] != stop) begin
      env::fail($sformatf("%s: the store was not performed at stop %0d", what, stop));
    end
    env::count_cover("upgrade completed in the L2");
  endtask

  // The store after a read-shared that found all 16 tokens: an L1 hit with the
  // exclusive grant, the local upgrade without it
  task automatic grant_store_after_read(int unsigned stop, line_addr_t addr, string what);
    result_t result;
    int unsigned requests = l2_requests;
    int unsigned stores = env::ref_stores_of(addr);
    if (!CFG.EXCLUSIVE_GRANT) begin
      grant_local_upgrade(stop, addr, what);
      return;
    end
    run(agent_at(stop), OP_STORE, addr, result);
    if (!result.l1_hit || result.sent || l2_requests != requests) begin
      env::fail($sformatf("%s: the store after a unique grant sent a request to the L2", what));
    end
    if (env::ref_stores_of(addr) != stores + 1 || ref_writer[addr] != stop) begin
      env::fail($sformatf("%s: the store was not performed at stop %0d", what, stop));
    end
    quiesce();
    env::count_cover("store hit after an exclusive grant");
  endtask

  // Another agent reads the stored line: the holder's L1 gives the store back
  task automatic grant_read_back(int unsigned holder, int unsigned reader, line_addr_t addr,
                                 string what);
    result_t result;
    longint unsigned start = now;
    line_data_t stored = env::ref_value(addr);
    void'(env::pred_read(reader, addr));
    events.delete();
    run(agent_at(reader), OP_LOAD, addr, result);
    quiesce();
    env::expect_result(result, 1'b1, CORE_READ_SHARED, GRANT_SHARED, {what, ", read back"});
    if (result.data != stored) begin
      env::fail($sformatf("%s: the reader saw %s, not the store", what, env::describe_value(
                          addr, result.data)));
    end
    grant_expect_probe(holder, addr, start, PROBE_DOWNGRADE, 1'b1, {what, ", read back"});
    env::expect_send(holder, addr, reader, EV_DATA, 1, 1'b0, {what, ", read back"});
    env::check_pred(addr, {what, ", read back"});
  endtask

  // ---------------------------------------------------------------------------
  // Upgrade completed in the L2
  //
  // Stop 0's L1 holds a shared copy while its L2 holds all 16 tokens, clean or
  // dirty. Without the exclusive grant a load gets there at once (from memory,
  // or as an L2 hit after a writeback). With it, stop 1's read downgrades the
  // L1 and stop 1's token comes back when it fills the set. The store's
  // upgrade is the case. Afterwards the L1 must be unique and dirty: a writer
  // invalidates it and gets the store, and in the dirty round a reader first
  // downgrades it.
  // ---------------------------------------------------------------------------
  task automatic test_no_exclusive_upgrade();
    int unsigned owner = 0;
    int unsigned helper = 1;
    int unsigned reader = 3;
    int unsigned writer = 4;
    need_agents(4);
    for (int unsigned round = 0; round < 4; round++) begin
      bit dirty = round % 2 != 0;
      line_addr_t addr = env::line_at((round / 2) % CFG.RING_COUNT, round / 2, 6000 + round);
      string what = $sformatf("local upgrade, %s line, home %0d", dirty ? "dirty" : "clean",
                              home_stop(addr));
      result_t result;
      line_data_t stored;
      longint unsigned start;

      // Shared L1 copy over all 16 tokens
      if (!CFG.EXCLUSIVE_GRANT) begin
        if (dirty) begin
          run(agent_at(owner), OP_STORE, addr, result);
          run(agent_at(owner), OP_EVICT, addr, result);
          quiesce();
        end
        events.delete();
        run(agent_at(owner), OP_LOAD, addr, result);
        env::expect_result(result, 1'b1, CORE_READ_SHARED, GRANT_SHARED, {what, ", load"});
        if (!dirty) env::expect_send(home_stop(addr), addr, owner, EV_DATA, 16, 1'b1, what);
        if (dirty && env::count_requests_any(addr) != 0) begin
          env::fail($sformatf("%s: the load after the writeback went to the ring", what));
        end
      end else begin
        run(agent_at(owner), dirty ? OP_STORE : OP_LOAD, addr, result);
        run(agent_at(helper), OP_LOAD, addr, result);
        quiesce();
        for (int unsigned way = 1; way <= CFG.WAYS; way++) begin
          run(agent_at(helper), OP_LOAD, env::same_set(addr, way), result);
        end
      end
      quiesce();
      if (env::mon_hold(owner, addr) != TokensPerLine || !env::has_l1_copy(owner, addr)) begin
        env::fail($sformatf("%s: stop 0 holds %0d tokens, L1 copy %0d; the case needs 16 and a copy",
                            what, env::mon_hold(owner, addr), env::has_l1_copy(owner, addr)));
        env::dump_events(addr);
        continue;
      end
      predict_none(addr);
      env::pred_set(owner, addr, 16, 1'b1);

      // The case
      events.delete();
      grant_local_upgrade(owner, addr, what);
      stored = env::ref_value(addr);

      // The L1 bits it left: unique and dirty
      if (dirty) begin
        grant_read_back(owner, reader, addr, what);
      end
      start = now;
      events.delete();
      void'(env::pred_write(writer, addr));
      run(agent_at(writer), OP_STORE, addr, result);
      quiesce();
      env::expect_result(result, 1'b1, CORE_READ_UNIQUE, GRANT_UNIQUE, {what, ", writer"});
      if (result.data != stored) begin
        env::fail($sformatf("%s: the writer saw %s, not stop 0's store", what,
                            env::describe_value(addr, result.data)));
      end
      grant_expect_probe(owner, addr, start, PROBE_INVALIDATE, !dirty, {what, ", writer"});
      env::check_pred(addr, {what, ", writer"});
      if (env::has_l1_copy(owner, addr)) env::fail($sformatf("%s: stop 0's L1 kept a copy", what));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Read-shared answered while the L2 holds all 16 tokens
  //
  // The grant is unique with the exclusive grant built in and shared without
  // it, and the later store hits in the L1 or is upgraded in the L2. Three
  // ways to get there: the line comes from memory; it comes with all 16 tokens
  // from stop 1's victim entry, which a read from stop 0 meets while memory
  // stop 5 fills every data slot of stops 0 and 1 (at a few offsets, each
  // round sorted by who answered); or a second read-shared merges behind the
  // first, after a probe when the first was granted unique. In every case stop
  // 4 then reads and must see the store.
  // ---------------------------------------------------------------------------
  task automatic test_exclusive_grant();
    int unsigned owner = 0;
    int unsigned holder = 1;
    int unsigned reader = 4;
    int unsigned offsets[4] = '{5, 15, 30, 45};
    int unsigned from_agent = 0;
    result_t result;
    need_agents(4);

    // From memory
    for (int unsigned round = 0; round < 2; round++) begin
      line_addr_t addr = env::line_at(round % CFG.RING_COUNT, round, 6100 + round);
      string what = $sformatf("exclusive grant from memory, home %0d", home_stop(addr));
      pred_t pred;
      events.delete();
      pred = env::pred_read(owner, addr);
      run(agent_at(owner), OP_LOAD, addr, result);
      quiesce();
      env::expect_result(result, 1'b1, CORE_READ_SHARED, grant_for_tokens(16), what);
      env::expect_requests(owner, addr, REQ_GETS, 1, what);
      env::expect_send(pred.responder, addr, owner, EV_DATA, 16, 1'b1, what);
      env::check_pred(addr, what);
      grant_store_after_read(owner, addr, what);
      grant_read_back(owner, reader, addr, what);
    end

    // From stop 1's victim entry: the line is the oldest of a full set at stop
    // 1, and one more load there makes it the victim while the slots are held
    for (int unsigned round = 0; round < 4; round++) begin
      line_addr_t addr = env::line_at(0, 0, 6400 + round);
      int unsigned ticket;
      int held;
      string source;
      string what;
      event_t answer;
      if (stop_kind((owner + Stops - 1) % Stops) != STOP_MEM) begin
        env::fail("exclusive grant: a memory stop must feed stop 0 on ring 0");
        return;
      end
      own_line(holder, addr, 1'b0);
      for (int unsigned way = 1; way < CFG.WAYS; way++) begin
        run(agent_at(holder), OP_LOAD, env::same_set(addr, way), result);
      end
      quiesce();
      filler_start(1'b1);
      hold_stop = int'((owner + Stops - 1) % Stops);
      events.delete();
      void'(env::issue(agent_at(holder), OP_LOAD, env::same_set(addr, CFG.WAYS)));
      cycles(offsets[round]);
      ticket = env::issue(agent_at(owner), OP_LOAD, addr);
      cycles(40);
      hold_release();
      wait_all_for(addr);
      quiesce();
      result = results[ticket];
      held = grant_tokens_taken(owner, addr, result.first_beat_cycle);
      void'(sends_since(holder, addr, 0, answer));
      if (held == 16 && env::count_sends(home_stop(addr), addr) == 0 &&
          env::count_sends(holder, addr) == 1 && answer.tokens == 16 && answer.prio) begin
        source = "stop 1's victim entry";
        from_agent++;
        env::count_cover("all 16 tokens from another agent");
      end else if (held == 16) begin
        source = "memory";
      end else begin
        source = $sformatf("stop 1's tags, %0d token(s)", held);
      end
      what = $sformatf("exclusive grant, offset %0d, from %s", offsets[round], source);
      $display("%s", what);
      env::expect_result(result, 1'b1, CORE_READ_SHARED, grant_for_tokens(held), what);
      if (held != 16) continue;
      predict_none(addr);
      env::pred_set(owner, addr, 16, 1'b1);
      quiesce();
      grant_store_after_read(owner, addr, what);
      grant_read_back(owner, reader, addr, what);
    end
    if (from_agent == 0) begin
      env::fail("exclusive grant: no read got all 16 tokens from stop 1's victim entry");
    end

    // A read-shared merged behind another
    line_jobs = 2;
    for (int unsigned round = 0; round < 2; round++) begin
      line_addr_t addr = env::line_at(round % CFG.RING_COUNT, 1 - round, 6160 + round);
      string what = $sformatf("exclusive grant, merged read, home %0d", home_stop(addr));
      int unsigned first_ticket;
      int unsigned second_ticket;
      result_t first;
      result_t second;
      probe_answer_t probe;
      events.delete();
      void'(env::pred_read(owner, addr));
      first_ticket = env::issue(agent_at(owner), OP_LOAD, addr);
      second_ticket = env::issue(agent_at(owner), OP_LOAD, addr);
      wait_ticket(first_ticket);
      wait_ticket(second_ticket);
      quiesce();
      first  = results[first_ticket];
      second = results[second_ticket];
      if (!second.sent || second.accept_cycle >= first.first_beat_cycle) begin
        env::fail($sformatf("%s: the second read was not accepted behind the first (not built)",
                            what));
        continue;
      end
      env::expect_result(first, 1'b1, CORE_READ_SHARED, grant_for_tokens(16), {what, ", first"});
      env::expect_result(second, 1'b1, CORE_READ_SHARED, grant_for_tokens(16), {what, ", second"});
      env::expect_requests(owner, addr, REQ_GETS, 1, what);
      if (first.grant == GRANT_UNIQUE &&
          grant_probe_answers(owner, addr, first.first_beat_cycle, second.first_beat_cycle, probe)
          != 1) begin
        env::fail($sformatf("%s: no single probe between the unique grant and the merged read",
                            what));
      end else if (first.grant == GRANT_UNIQUE && probe.kind != PROBE_INVALIDATE) begin
        env::fail($sformatf("%s: %s between the unique grant and the merged read", what,
                            probe.kind.name()));
      end
      env::check_pred(addr, what);
      env::count_cover("merged read-shared over all 16 tokens");
      grant_store_after_read(owner, addr, what);
      grant_read_back(owner, reader, addr, what);
    end
    line_jobs = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Upgrade against another agent's GETM
  //
  // Stop 1 holds P and 15 tokens, stop 0 one token and a shared L1 copy. Stop
  // 0 stores (an upgrade) while stop 3, or stop 1 itself, stores -4 to 12
  // cycles later, with the L1s on fixed timing and then with random delays.
  // Whenever a probe collected stop 0's copy before the upgrade's answer, the
  // answer must carry data; otherwise it is one dataless beat. Both stores
  // are performed, and every agent then reads the later one.
  // ---------------------------------------------------------------------------
  task automatic test_upgrade_vs_probe();
    int unsigned upgrader = 0;
    int unsigned holder = 1;
    int unsigned with_data = 0;
    int unsigned dataless = 0;
    need_agents(4);
    for (int unsigned sweep = 0; sweep < 4; sweep++) begin
      int unsigned rival = sweep % 2 == 0 ? 3 : holder;
      string timing = "";

      // The second pair of sweeps delays probe answers and stores at random
      if (sweep >= 2) begin
        timing = ", L1 delays";
        fixed_timing = 1'b0;
        knob_probe_delay = 50;
        probe_delay_max = 16;
        knob_probe_rsp_gap = 20;
        knob_store_delay = 30;
        knob_rsp_stall = 20;
      end
      for (int offset = -4; offset <= 12; offset++) begin
        line_addr_t addr = env::line_at(int'(offset + 4) % CFG.RING_COUNT, sweep % 2,
                                        6200 + 20 * sweep + offset + 4);
        string what = $sformatf("upgrade against stop %0d's store%s, offset %0d", rival, timing,
                                offset);
        int unsigned stores;
        int unsigned upgrade_ticket;
        int unsigned rival_ticket;
        longint unsigned start;
        result_t upgrade;
        result_t result;
        probe_answer_t probe;
        bit collected;

        run(agent_at(holder), OP_LOAD, addr, result);
        run(agent_at(upgrader), OP_LOAD, addr, result);
        quiesce();
        if (env::mon_hold(upgrader, addr) != 1 || !env::has_l1_copy(upgrader, addr) ||
            env::mon_hold(holder, addr) != 15) begin
          env::fail($sformatf("%s: stops 0 and 1 hold %0d and %0d tokens (not built)", what,
                              env::mon_hold(upgrader, addr), env::mon_hold(holder, addr)));
          continue;
        end

        events.delete();
        stores = env::ref_stores_of(addr);
        start  = now;
        if (offset < 0) begin
          rival_ticket = env::issue(agent_at(rival), OP_STORE, addr);
          cycles(-offset);
          upgrade_ticket = env::issue(agent_at(upgrader), OP_STORE, addr);
        end else begin
          upgrade_ticket = env::issue(agent_at(upgrader), OP_STORE, addr);
          cycles(offset);
          rival_ticket = env::issue(agent_at(rival), OP_STORE, addr);
        end
        wait_all_for(addr);
        quiesce();
        upgrade = results[upgrade_ticket];
        if (env::ref_stores_of(addr) != stores + 2) begin
          env::fail($sformatf("%s: %0d stores performed, expected 2", what,
                              env::ref_stores_of(addr) - stores));
        end

        // Data exactly when a probe collected the copy before the answer
        if (upgrade.sent && upgrade.kind == CORE_UPGRADE) begin
          collected = 1'b0;
          foreach (probe_answers[index]) begin
            probe = probe_answers[index];
            if (probe.stop == upgrader && probe.addr == addr && probe.cycle >= start &&
                probe.cycle < upgrade.first_beat_cycle && probe.kind == PROBE_INVALIDATE &&
                probe.had_copy) begin
              collected = 1'b1;
            end
          end
          $display("%s: upgrade accepted %0d, answered %0d, %s, copy %s", what,
                   upgrade.accept_cycle, upgrade.first_beat_cycle,
                   upgrade.has_data ? "with data" : "dataless",
                   collected ? "collected first" : "kept");
          if (upgrade.grant != GRANT_UNIQUE) env::fail($sformatf("%s: upgrade granted shared", what));
          if (collected && !upgrade.has_data) begin
            env::fail($sformatf("%s: dataless answer after a probe collected the copy", what));
          end else if (!collected && upgrade.has_data) begin
            env::fail($sformatf("%s: answer with data although the L1 kept its copy", what));
          end
          if (upgrade.has_data) with_data++;
          else dataless++;
        end else begin
          $display("%s: the copy was gone before the offer, sent as %s", what, upgrade.kind.name());
        end

        // One order: every agent reads the later store
        for (int unsigned agent = 0; agent < agents; agent++) begin
          run(agent, OP_LOAD, addr, result);
        end
        quiesce();
      end
    end
    fixed_timing = 1'b1;
    knob_probe_delay = 0;
    env::set_backpressure(0);
    $display("upgrade against a store: %0d answers with data, %0d dataless", with_data, dataless);
    if (with_data == 0 || dataless == 0) begin
      env::fail("upgrade against a store: the sweep did not reach both outcomes");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Response held by the L1 while snoops need the agent
  //
  // Stop 0's L1 keeps core_rsp_ready low for hundreds of cycles with a store
  // hit (line A1) answered and a read miss (line A2, from stop 1) behind it.
  // Stop 4 stores to both lines, and stops 1 and 3 read and write eight other
  // lines on both rings that stop 0 holds, half of them with an L1 copy. In
  // the last round the other lines are asked for 100 cycles before A1 and A2. The other lines'
  // operations must complete while the response waits. A1 and A2 keep their
  // tokens at stop 0 until the response is taken and the L1 has answered a
  // probe, and everything completes once ready rises.
  // ---------------------------------------------------------------------------
  task automatic test_rsp_backpressure_snoop();
    int unsigned owner = 0;
    int unsigned holder = 1;
    int unsigned writer = 4;
    int unsigned others[2] = '{1, 3};
    need_agents(4);
    for (int unsigned round = 0; round < 3; round++) begin
      int unsigned hold = round == 1 ? 600 : 300;
      bit others_first = round == 2;
      int unsigned ring = round % CFG.RING_COUNT;
      line_addr_t hit_line = env::line_at(ring, 0, 6300 + 16 * round);
      line_addr_t miss_line = env::line_at(ring, 1, 6301 + 16 * round);
      line_addr_t other[8];
      int unsigned other_ticket[8];
      int unsigned other_done = 0;
      int unsigned hit_ticket;
      int unsigned miss_ticket;
      int unsigned hit_rival;
      int unsigned miss_rival;
      longint unsigned start;
      longint unsigned ready_cycle;
      result_t result;
      string what = $sformatf("response held %0d cycles%s", hold,
                              others_first ? ", other lines first" : "");

      // Stop 0 owns A1 and the other lines, stop 1 owns A2
      own_line(owner, hit_line, 1'b0);
      own_line(holder, miss_line, 1'b0);
      for (int unsigned index = 0; index < 8; index++) begin
        other[index] = env::line_at((ring + index) % CFG.RING_COUNT, index % 2,
                                    6302 + 16 * round + index);
        run(agent_at(owner), OP_STORE, other[index], result);
        if (index / 2 % 2 != 0) run(agent_at(owner), OP_EVICT, other[index], result);
      end
      quiesce();

      events.delete();
      start = now;
      rsp_hold[owner] = 1'b1;
      hit_ticket = env::issue(agent_at(owner), OP_STORE, hit_line);
      miss_ticket = env::issue(agent_at(owner), OP_LOAD, miss_line);
      while (env::mon_hold(owner, miss_line) == 0 && now - start < GrantHoldLimit) cycles(1);
      if (env::mon_hold(owner, miss_line) == 0) begin
        env::fail($sformatf("%s: the read miss got no token", what));
      end
      cycles(10);
      if (!others_first) begin
        hit_rival  = env::issue(agent_at(writer), OP_STORE, hit_line);
        miss_rival = env::issue(agent_at(writer), OP_STORE, miss_line);
      end
      for (int unsigned index = 0; index < 8; index++) begin
        other_ticket[index] = env::issue(agent_at(others[index%2]),
                                         index % 3 == 0 ? OP_LOAD : OP_STORE, other[index]);
      end
      if (others_first) begin
        cycles(100);
        hit_rival  = env::issue(agent_at(writer), OP_STORE, hit_line);
        miss_rival = env::issue(agent_at(writer), OP_STORE, miss_line);
      end

      // Other lines complete while the response waits
      while (now - start < 64'(hold)) cycles(1);
      for (int unsigned index = 0; index < 8; index++) begin
        if (results[other_ticket[index]].done) other_done++;
        else begin
          env::fail($sformatf("%s: line %h of another agent not done while the response waited",
                              what, other[index]));
          env::dump_events(other[index]);
        end
      end
      if (results[hit_ticket].done || results[miss_ticket].done || results[hit_rival].done ||
          results[miss_rival].done) begin
        env::fail($sformatf("%s: an operation on the held lines finished before ready rose", what));
      end
      ready_cycle = now;
      rsp_hold[owner] = 1'b0;
      wait_all_for(hit_line);
      quiesce();

      // Held lines: tokens leave stop 0 only after the response and a probe
      env::expect_result(results[hit_ticket], 1'b1, CORE_READ_UNIQUE, GRANT_UNIQUE,
                         {what, ", store hit"});
      env::expect_result(results[miss_ticket], 1'b1, CORE_READ_SHARED, GRANT_SHARED,
                         {what, ", read miss"});
      if (results[hit_ticket].first_beat_cycle >= ready_cycle) begin
        env::fail($sformatf("%s: the store hit was not offered while ready was low", what));
      end
      grant_held_line(owner, hit_line, start, ready_cycle, {what, ", A1"});
      grant_held_line(owner, miss_line, start, ready_cycle, {what, ", A2"});
      if (ref_writer[hit_line] != writer || ref_writer[miss_line] != writer) begin
        env::fail($sformatf("%s: stop 4's stores are not the last", what));
      end
      $display("%s: %0d of 8 operations on other lines done while ready was low", what,
               other_done);
    end
  endtask

  task automatic grant_held_line(int unsigned stop, line_addr_t addr, longint unsigned start,
                                 longint unsigned ready_cycle, string what);
    longint unsigned sent = grant_first_send(stop, addr, start);
    probe_answer_t probe;
    if (sent == 0) begin
      env::fail($sformatf("%s: stop %0d never gave up line %h", what, stop, addr));
      return;
    end
    if (sent <= ready_cycle) begin
      env::fail($sformatf("%s: stop %0d sent line %h in cycle %0d, before ready rose in %0d", what,
                          stop, addr, sent, ready_cycle));
      env::dump_events(addr);
    end
    if (grant_probe_answers(stop, addr, ready_cycle, sent, probe) == 0) begin
      env::fail($sformatf("%s: stop %0d sent line %h without a probe answer after ready rose",
                          what, stop, addr));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Victim buffer full
  //
  // Stop 0 holds all 16 tokens of eight lines in each of the eight ring-0
  // sets. Memory stop 5 then fills every data slot it passes, so stops 0 and 1
  // inject no data message, and stop 0 misses once in every set and once more
  // in each. Each miss in a full set hands a victim to the victim buffer with
  // its allocation, and a victim entry holds its tokens until its message has
  // left the stop. So once k of the first misses have their GETS on the ring
  // and n messages of the old lines have left stop 0, at least k - n victims
  // are waiting. The cover point needs that figure to reach VICTIMS. The new
  // lines differ from the old ones in line address bits 5 and 4, so the
  // queued victims never hold their requests back. Then the other agents read
  // and write the old lines, and everything must complete once the slots are
  // released.
  // ---------------------------------------------------------------------------
  function automatic line_addr_t victim_old_line(int unsigned set, int unsigned way);
    return env::line_at(0, set / 4, 7040 + 16 * way + set % 4);
  endfunction

  function automatic line_addr_t victim_new_line(int unsigned set, int unsigned index);
    return env::line_at(0, set / 4, 7552 + 16 * index + 4 + set % 4);
  endfunction

  function automatic int unsigned victim_asker(int unsigned set, int unsigned way);
    return 1 + (set + way) % (agents - 1);
  endfunction

  function automatic bit victim_asks_store(int unsigned set, int unsigned way);
    return (set + way) % 2 == 0;
  endfunction

  task automatic test_victims_full();
    int unsigned owner = 0;
    int unsigned sets = 8;
    int unsigned waiting;
    int unsigned most = 0;
    int unsigned requested;
    int unsigned departed;
    int unsigned missing = 0;
    int unsigned met = 0;
    longint unsigned start;
    longint unsigned second;
    longint unsigned departed_at = 0;
    longint unsigned full_at = 0;
    need_agents(4);
    if (CFG.WAYS * 2 > 16 || 4 * CFG.SETS < 16 * sets / 2) begin
      env::fail("victims full: the lines assume eight ways and 16 sets");
      return;
    end

    // Stop 0 owns every way of the ring-0 sets, without L1 copies
    for (int unsigned set = 0; set < sets; set++) begin
      for (int unsigned way = 0; way < CFG.WAYS; way++) begin
        void'(env::issue(agent_at(owner), way % 2 == 0 ? OP_STORE : OP_LOAD,
                         victim_old_line(set, way)));
      end
    end
    wait_all();
    for (int unsigned set = 0; set < sets; set++) begin
      for (int unsigned way = 0; way < CFG.WAYS; way++) begin
        void'(env::issue(agent_at(owner), OP_EVICT, victim_old_line(set, way)));
      end
    end
    wait_all();
    quiesce();
    for (int unsigned set = 0; set < sets; set++) begin
      for (int unsigned way = 0; way < CFG.WAYS; way++) begin
        if (env::mon_hold(owner, victim_old_line(set, way)) != TokensPerLine) missing++;
      end
    end
    if (missing != 0) begin
      env::fail($sformatf("victims full: %0d old lines are not whole at stop 0 (not built)",
                          missing));
      return;
    end

    // Every data slot of stops 0 and 1 on ring 0 held, then the misses
    filler_start(1'b1);
    hold_stop = int'((owner + Stops - 1) % Stops);
    events.delete();
    start = now;
    for (int unsigned set = 0; set < sets; set++) begin
      void'(env::issue(agent_at(owner), OP_LOAD, victim_new_line(set, 0)));
    end
    for (int unsigned set = 0; set < sets; set++) begin
      void'(env::issue(agent_at(owner), OP_LOAD, victim_new_line(set, 1)));
    end

    // Victims known to wait, from the ring
    while (now - start < 120 && full_at == 0) begin
      cycles(1);
      requested = 0;
      departed  = 0;
      for (int unsigned set = 0; set < sets; set++) begin
        if (request_sent(owner, victim_new_line(set, 0), REQ_GETS, start) != 0) requested++;
        for (int unsigned way = 0; way < CFG.WAYS; way++) begin
          if (grant_first_send(owner, victim_old_line(set, way), start) != 0) departed++;
        end
      end
      waiting = requested > departed ? requested - departed : 0;
      if (waiting > most) most = waiting;
      if (waiting >= CFG.VICTIMS && full_at == 0) full_at = now;
    end
    $display("victims full: %0d victims known to wait %0d cycles after the first miss", most,
             now - start);
    if (most >= CFG.VICTIMS) env::count_cover("victim buffer full");
    else env::fail($sformatf("victims full: at most %0d victims were seen waiting, expected %0d",
                            most, CFG.VICTIMS));

    // Other agents meet the victims and the lines still in the tags
    for (int unsigned set = 0; set < sets; set++) begin
      for (int unsigned way = 0; way < 2; way++) begin
        void'(env::issue(victim_asker(set, way), victim_asks_store(set, way) ? OP_STORE : OP_LOAD,
                         victim_old_line(set, way)));
      end
    end
    cycles(300);
    hold_release();
    wait_all();
    quiesce();

    // A request met a victim when it passed stop 0 before the victim message
    // left and its source then took that message whole. The message leaves
    // for home, or turned round to the source when the request met it queued.
    for (int unsigned set = 0; set < sets; set++) begin
      for (int unsigned way = 0; way < 2; way++) begin
        line_addr_t addr = victim_old_line(set, way);
        int unsigned asker = agent_stop(victim_asker(set, way));
        longint unsigned sent = request_sent(asker, addr,
                                             victim_asks_store(set, way) ? REQ_GETM : REQ_GETS,
                                             start);
        longint unsigned left = 0;
        bit taken = 1'b0;
        foreach (events[index]) begin
          if (left == 0 && events[index].kind == EV_DATA && events[index].stop == owner &&
              events[index].addr == addr && events[index].cycle >= start &&
              events[index].prio && events[index].tokens == TokensPerLine &&
              (events[index].dest == home_stop(addr) || events[index].dest == asker)) begin
            left = events[index].cycle;
          end
          if (left != 0 && events[index].kind == EV_TAKE && events[index].stop == asker &&
              events[index].addr == addr && events[index].prio &&
              events[index].tokens == TokensPerLine) begin
            taken = 1'b1;
          end
        end
        if (sent != 0 && left != 0 && taken && request_at(sent, addr, asker, owner) < left) met++;
      end
    end
    second = 0;
    for (int unsigned set = 0; set < sets; set++) begin
      longint unsigned sent = request_sent(owner, victim_new_line(set, 1), REQ_GETS, start);
      if (sent != 0 && (second == 0 || sent < second)) second = sent;
    end
    for (int unsigned set = 0; set < sets; set++) begin
      for (int unsigned way = 0; way < CFG.WAYS; way++) begin
        longint unsigned sent = grant_first_send(owner, victim_old_line(set, way), start);
        if (sent != 0 && (departed_at == 0 || sent < departed_at)) departed_at = sent;
      end
    end
    $display("victims full: first victim message in cycle %0d, first request of a second miss in %0d",
             departed_at - start, second - start);
    $display("victims full: %0d of %0d requests of other agents met a waiting victim", met,
             2 * sets);
    if (met == 0) env::fail("victims full: no request of another agent met a waiting victim");
    else env::count_cover("request met a waiting victim");

    // Everything back, with the latest values
    for (int unsigned set = 0; set < sets; set++) begin
      for (int unsigned way = 0; way < CFG.WAYS; way++) begin
        void'(env::issue(agent_at(3), OP_LOAD, victim_old_line(set, way)));
      end
      void'(env::issue(agent_at(3), OP_LOAD, victim_new_line(set, 0)));
    end
    wait_all();
    quiesce();
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  initial begin
    wait (test_go);
    if (test_name == "no_exclusive_upgrade") begin
      test_matched = 1'b1;
      test_no_exclusive_upgrade();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "exclusive_grant") begin
      test_matched = 1'b1;
      test_exclusive_grant();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "upgrade_vs_probe") begin
      test_matched = 1'b1;
      test_upgrade_vs_probe();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "rsp_backpressure_snoop") begin
      test_matched = 1'b1;
      test_rsp_backpressure_snoop();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "victims_full") begin
      test_matched = 1'b1;
      test_victims_full();
      test_ran = 1'b1;
    end
  end
