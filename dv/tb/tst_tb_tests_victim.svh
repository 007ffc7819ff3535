  // ---------------------------------------------------------------------------
  // Victim entries beside snoop probes and moved array reads
  // ---------------------------------------------------------------------------
  // A snoop answer that decided to read the array and whose way is captured
  // by a victim entry before the read reads the victim buffer instead. The
  // cover point counts such moved reads at every agent.
`ifndef TST_GATE_LEVEL
  for (genvar stop = 0; stop < MaxStops; stop++) begin : g_moved_cover
    if (stop < Stops && AgentMask[stop]) begin : g_agent
      for (genvar ring = 0; ring < MaxRings; ring++) begin : g_ring
        if (ring < CFG.RING_COUNT) begin : g_present
          always @(posedge clk_i) begin
            if (rst_no &&
                tb.u_ring.g_stop[stop].g_agent.u_l2c.g_ring[ring].g_present.u_snoop_engine.u_pool.data_rd_o.valid &&
                tb.u_ring.g_stop[stop].g_agent.u_l2c.g_ring[ring].g_present.u_snoop_engine.u_pool.data_rd_o.src == SRC_VICTIM &&
                tb.u_ring.g_stop[stop].g_agent.u_l2c.g_ring[ring].g_present.u_snoop_engine.u_pool.rd_desc.desc.data_src == SRC_ARRAY) begin
              env::count_cover("snoop array read moved to the victim buffer");
            end
          end
        end
      end
    end
  end
`endif

  // A line taken back and evicted after a token answer whose probe waits
  //
  // Stop 0 holds one token of a line and a shared L1 copy, stop 3 holds P and
  // the rest, and stop 0's set is full. Every L1's probe channel is stopped
  // while stop 4 reads fourteen lines that stop 0's L1 holds written, so
  // stop 0 queues a downgrade for each. Stop 1 then writes the line, and
  // stop 0 answers with its token only and queues an invalidation of its L1
  // behind the downgrades. After an offset stop 0 writes the line itself.
  // That miss must wait until the L1 has answered the invalidation, so the
  // line comes back in the way the probe names only after the probe is done.
  // Once the probes run again, stop 3 reads the line and stop 0 misses on
  // eight more lines of the set, which evicts the line with P and 15 tokens
  // on the COLLECT route. Stop 4 finally reads the line back from memory.
  // At the smallest offset stop 0's own GETM can leave before stop 1's write
  // passes it, and then stop 1 ends with the line instead.
  task automatic test_victim_token_probe();
    int unsigned holder = 0;
    int unsigned writer = 1;
    int unsigned reader = 3;
    int unsigned asker = 4;
    int collects = 0;
    need_agents(4);
    for (int unsigned round = 0; round < 8; round++) begin
      int unsigned offset = 12 * round;
      line_addr_t addr = env::line_at(0, 1, 7000 + round);
      line_addr_t others[14];
      result_t result;
      longint unsigned start;
      longint unsigned probed = 0;
      longint unsigned taken_back;
      longint unsigned collect;
      bit built;
      bit answered;

      for (int unsigned index = 0; index < 14; index++) begin
        others[index] = env::line_at(0, 0, 6000 + 16 * round + index);
      end

      // Stop 0 holds a token and a shared copy, the rest of its set and the written lines
      run(agent_at(reader), OP_STORE, addr, result);
      run(agent_at(holder), OP_LOAD, addr, result);
      for (int unsigned way = 1; way < CFG.WAYS; way++) begin
        void'(env::issue(agent_at(holder), OP_LOAD, env::same_set(addr, way)));
      end
      foreach (others[index]) void'(env::issue(agent_at(holder), OP_STORE, others[index]));
      wait_all();
      quiesce();
      built = env::mon_hold(holder, addr) == 1 && !env::mon_prio(holder, addr);

      // Downgrades fill the probe path, then the token answer queues its invalidation
      fixed_timing = 1'b0;
      knob_probe_stall = 100;
      foreach (others[index]) void'(env::issue(agent_at(asker), OP_LOAD, others[index]));
      cycles(40);
      start = now;
      void'(env::issue(agent_at(writer), OP_STORE, addr));
      cycles(offset);
      void'(env::issue(agent_at(holder), OP_STORE, addr));
      cycles(300);
      knob_probe_stall = 0;
      fixed_timing = 1'b1;
      wait_all_for(addr);
      quiesce();

      // The copy that leaves P and 15 tokens at stop 0, then the misses that evict it
      run(agent_at(reader), OP_LOAD, addr, result);
      for (int unsigned way = CFG.WAYS; way < 2 * CFG.WAYS; way++) begin
        void'(env::issue(agent_at(holder), OP_LOAD, env::same_set(addr, way)));
      end
      wait_all_for(addr);
      quiesce();

      // Which came first at stop 0: stop 1's write or its own
      answered = 1'b0;
      foreach (events[index]) begin
        if (events[index].kind == EV_TOK && events[index].stop == holder &&
            events[index].addr == addr && events[index].cycle >= start &&
            events[index].dest == writer && events[index].tokens == 1 && !events[index].prio) begin
          answered = 1'b1;
        end
      end
      foreach (probe_answers[index]) begin
        if (probe_answers[index].stop == holder && probe_answers[index].addr == addr &&
            probe_answers[index].kind == PROBE_INVALIDATE && probe_answers[index].cycle >= start &&
            probed == 0) begin
          probed = probe_answers[index].cycle;
        end
      end
      taken_back = request_sent(holder, addr, REQ_GETM, start);
      collect = request_sent(holder, addr, REQ_COLLECT, start);
      $display(
          "victim token probe, offset %0d, %s: invalidation answered in %0d, GETM in %0d, COLLECT in %0d",
          offset, !built ? "not built" : answered ? "token answer first" : "own GETM first", probed,
          taken_back, collect);
      predict_none(addr);
      if (built && answered) begin
        if (probed == 0 || taken_back == 0 || collect == 0) begin
          env::fail($sformatf("victim token probe, offset %0d: %s", offset, probed == 0 ?
                              "stop 0's L1 was not asked to invalidate the line" :
                              taken_back == 0 ? "stop 0 sent no GETM for the line" :
                              "stop 0 did not evict the line by a COLLECT"));
          env::dump_events(addr);
        end else if (taken_back < probed || collect < probed) begin
          env::fail($sformatf(
                    "victim token probe, offset %0d: GETM in %0d and COLLECT in %0d, the invalidation answered only in %0d",
                    offset, taken_back, collect, probed));
          env::dump_events(addr);
        end else begin
          collects++;
        end
        env::pred_set(home_stop(addr), addr, 16, 1'b1);
        env::check_pred(addr, "victim token probe");
      end else if (built) begin
        // Stop 0's GETM recorded stop 1's, so stop 1 wrote last and stop 3 copied from it
        env::pred_set(writer, addr, 15, 1'b1);
        env::pred_set(reader, addr, 1, 1'b0);
        env::check_pred(addr, "victim token probe");
      end
      run(agent_at(asker), OP_LOAD, addr, result);

      // Stop 4 takes every line stop 0 holds, so the next round starts clean
      for (int unsigned way = 1; way < 2 * CFG.WAYS; way++) begin
        void'(env::issue(agent_at(asker), OP_STORE, env::same_set(addr, way)));
      end
      foreach (others[index]) void'(env::issue(agent_at(asker), OP_STORE, others[index]));
      wait_all();
      quiesce();
    end
    $display("victim token probe: %0d rounds answered with the token first and evicted by a COLLECT",
             collects);
    if (collects == 0) env::fail("victim token probe: no round built the token answer and COLLECT");
  endtask

  initial begin
    wait (test_go);
    if (test_name == "victim_token_probe") begin
      test_matched = 1'b1;
      test_victim_token_probe();
      test_ran = 1'b1;
    end
  end

  // A written line sent home by a COLLECT after a copy of it was answered
  //
  // Stop 0 holds a written line with P and all 16 tokens, and the rest of its
  // set. Stop 1 reads the line, and after an offset stop 0 misses on an
  // eighth line of the set, which evicts the line with P and 15 tokens on the
  // COLLECT route. The line must reach memory marked dirty, and stop 4's load
  // after that must see the store.
  //
  // In the first pass the L1 has written the line back, and stop 0's data
  // slots are held full while stop 1 first reads two other lines, so the
  // copy's array read waits for a line buffer and an eviction within the
  // window moves it to the victim buffer. In the second pass the L1 keeps
  // the line written, so the copy waits for a downgrade whose dirty answer
  // lands in the array and tags while the miss sweeps past it.
  task automatic test_victim_moved_read();
    int unsigned holder = 0;
    int unsigned reader = 1;
    int unsigned asker = 4;
    int unsigned moved_before;
    int moved_rounds = 0;
    string moved = "snoop array read moved to the victim buffer";
    need_agents(4);
    for (int unsigned round = 0; round < 28; round++) begin
      bit held = round < 12;
      int unsigned offset = held ? 4 * round : 2 * (round - 12);
      line_addr_t addr = env::line_at(0, 1, 7400 + round);
      line_addr_t first = env::line_at(0, 1, 7600 + 4 * round + (round + 1) % 4);
      line_addr_t second = env::line_at(0, 1, 7600 + 4 * round + (round + 2) % 4);
      int unsigned mem = home_stop(addr);
      result_t result;
      longint unsigned start;
      longint unsigned collect;
      event_t answer;
      int sends;
      bit whole;
      bit built;

      if (held && (holder + Stops - 1) % Stops != mem) begin
        env::fail("victim moved read: the line's memory stop must feed stop 0 on ring 0");
        return;
      end

      // Stop 0 holds the written line with P and all tokens, and the rest of its set
      own_line(holder, addr, !held);
      if (held) begin
        own_line(holder, first, 1'b0);
        own_line(holder, second, 1'b0);
      end
      for (int unsigned way = 1; way < CFG.WAYS; way++) begin
        void'(env::issue(agent_at(holder), OP_LOAD, env::same_set(addr, way)));
      end
      wait_all();
      quiesce();
      built = env::mon_hold(holder, addr) == TokensPerLine && env::mon_prio(holder, addr);

      moved_before = cover_count.exists(moved) ? cover_count[moved] : 0;
      start = now;
      if (held) begin
        filler_start(1'b1);
        hold_stop = int'(mem);
        void'(env::issue(agent_at(reader), OP_LOAD, first));
        void'(env::issue(agent_at(reader), OP_LOAD, second));
        cycles(2);
      end
      void'(env::issue(agent_at(reader), OP_LOAD, addr));
      cycles(offset);
      void'(env::issue(agent_at(holder), OP_LOAD, env::same_set(addr, CFG.WAYS)));
      if (held) begin
        cycles(160);
        hold_release();
      end
      wait_all_for(addr);
      quiesce();

      collect = request_sent(holder, addr, REQ_COLLECT, start);
      sends = sends_since(holder, addr, start, answer);
      whole = sends != 0 && answer.kind == EV_DATA && answer.prio &&
          answer.tokens == TokensPerLine;
      if ((cover_count.exists(moved) ? cover_count[moved] : 0) > moved_before) moved_rounds++;
      $display("victim moved read, %s, offset %0d, %s: COLLECT in %0d, %0d moved reads so far",
               held ? "slots held" : "downgrade", offset,
               !built ? "not built" : whole ? "line left whole" : "copy answered",
               collect, cover_count.exists(moved) ? cover_count[moved] : 0);

      // A victim that left before the copy was decided, as a return or as the
      // entry's answer, ends at stop 1. Otherwise the COLLECT takes the line home.
      if (built) begin
        predict_none(addr);
        if (whole) begin
          env::pred_set(reader, addr, 16, 1'b1);
        end else begin
          if (collect == 0) begin
            env::fail($sformatf("victim moved read, offset %0d: no COLLECT after the copy", offset));
            env::dump_events(addr);
          end
          env::pred_set(mem, addr, 16, 1'b1);
        end
        env::check_pred(addr, "victim moved read");
      end
      run(agent_at(asker), OP_LOAD, addr, result);

      // Stop 4 takes the rest of the set, so the next round finds it empty
      for (int unsigned way = 1; way <= CFG.WAYS; way++) begin
        void'(env::issue(agent_at(asker), OP_STORE, env::same_set(addr, way)));
      end
      if (held) begin
        void'(env::issue(agent_at(asker), OP_STORE, first));
        void'(env::issue(agent_at(asker), OP_STORE, second));
      end
      wait_all();
      quiesce();
    end
    $display("victim moved read: %0d rounds moved an array read to the victim buffer",
             moved_rounds);
    if (moved_rounds == 0) env::fail("victim moved read: no array read was moved");
  endtask

  initial begin
    wait (test_go);
    if (test_name == "victim_moved_read") begin
      test_matched = 1'b1;
      test_victim_moved_read();
      test_ran = 1'b1;
    end
  end
