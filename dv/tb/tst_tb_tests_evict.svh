  // ---------------------------------------------------------------------------
  // Eviction offers that wait for a busy line or lose their entry to a claim
  // ---------------------------------------------------------------------------
  // Cover points read the eviction unit's offers directly. An offer counts as
  // waiting for a busy line when it stays untaken in a cycle in which its line
  // is in a snoop stage, and as dropped when its taker takes it after a snoop
  // has claimed the entry. Gate-level runs leave them out, because the
  // netlist has no eviction unit to look into.
`ifndef TST_GATE_LEVEL
  for (genvar stop = 0; stop < MaxStops; stop++) begin : g_evict_cover
    if (stop < Stops && AgentMask[stop]) begin : g_agent
      bit collect_waited;
      bit [MaxRings-1:0] out_waited;

      function automatic bit busy_line(line_addr_t addr);
        bit busy = 1'b0;
        for (int ring = 0; ring < MaxRings; ring++) begin
          for (int stage = 0; stage < SnoopStages; stage++) begin
            busy |= tb.u_ring.g_stop[stop].g_agent.u_l2c.u_evict.busy_i[ring][stage].valid &&
                tb.u_ring.g_stop[stop].g_agent.u_l2c.u_evict.busy_i[ring][stage].addr == addr;
          end
        end
        return busy;
      endfunction

      initial begin
        collect_waited = 1'b0;
        out_waited = '0;
      end

      always @(posedge clk_i) begin
        if (rst_no && tb.u_ring.g_stop[stop].g_agent.u_l2c.u_evict.collect_valid_o) begin
          if (!tb.u_ring.g_stop[stop].g_agent.u_l2c.u_evict.collect_ready_i) begin
            if (busy_line(tb.u_ring.g_stop[stop].g_agent.u_l2c.u_evict.collect_o.addr)) begin
              collect_waited <= 1'b1;
            end
          end else begin
            if (collect_waited) env::count_cover("evict COLLECT offer waited for a busy line");
            if (!tb.u_ring.g_stop[stop].g_agent.u_l2c.u_evict.view_o[
                tb.u_ring.g_stop[stop].g_agent.u_l2c.u_evict.collect_o.victim].unsent) begin
              env::count_cover("evict COLLECT offer dropped after a claim");
            end
            collect_waited <= 1'b0;
          end
        end
        for (int ring = 0; ring < MaxRings; ring++) begin
          if (rst_no && tb.u_ring.g_stop[stop].g_agent.u_l2c.u_evict.out_valid_o[ring]) begin
            if (!tb.u_ring.g_stop[stop].g_agent.u_l2c.u_evict.out_ready_i[ring]) begin
              if (busy_line(tb.u_ring.g_stop[stop].g_agent.u_l2c.u_evict.out_o[ring].addr)) begin
                out_waited[ring] <= 1'b1;
              end
            end else begin
              if (out_waited[ring]) env::count_cover("evict return offer waited for a busy line");
              if (!tb.u_ring.g_stop[stop].g_agent.u_l2c.u_evict.view_o[
                  tb.u_ring.g_stop[stop].g_agent.u_l2c.u_evict.out_o[ring].victim].unsent) begin
                env::count_cover("evict return offer dropped after a claim");
              end
              out_waited[ring] <= 1'b0;
            end
          end
        end
      end
    end
  end
`endif

  // A COLLECT offer kept waiting by full MSHRs
  //
  // Stop 0 holds P and 15 tokens of a line and stop 3 the last token, and
  // seven loads fill the rest of stop 0's set. Stop 0 then misses on fifteen
  // lines of other sets and on an eighth line of the set, which pushes the line
  // out as a COLLECT victim while all sixteen MSHRs are taken, so the COLLECT
  // offer waits for a free MSHR. Stop 4 reads or writes the line at an offset
  // after the last miss. Its request makes the line busy while the offer
  // waits, the victim entry answers it, and the offer is taken and dropped.
  task automatic test_evict_offer_wait();
    int unsigned holder = 0;
    int unsigned other = 3;
    int unsigned asker = 4;
    int unsigned next_line = 0;
    int claimed_rounds = 0;
    int skipped = 0;
    string waited = "evict COLLECT offer waited for a busy line";
    string dropped = "evict COLLECT offer dropped after a claim";
    need_agents(4);
    for (int unsigned round = 0; round < 24; round++) begin
      int unsigned offset = 4 * (round / 2);
      bit write = round % 2 != 0;
      line_addr_t addr = proto_line(round % 2, 600 + round);
      result_t result;
      longint unsigned start;
      longint unsigned collect;
      event_t answer;
      int sends;
      line_addr_t missed[$];
      string order;
      bit built;

      // Stop 0 keeps P and 15 tokens, stop 3 one, and the set is full
      own_line(holder, addr, 1'b0);
      run(agent_at(other), OP_LOAD, addr, result);
      for (int unsigned way = 1; way < CFG.WAYS; way++) begin
        void'(env::issue(agent_at(holder), OP_LOAD, env::same_set(addr, way)));
      end
      wait_all();
      quiesce();
      built = env::mon_hold(holder, addr) == 15 && env::mon_prio(holder, addr);
      if (!built) skipped++;

      // Fifteen misses elsewhere, then the one that evicts the line
      start = now;
      while (missed.size() < CFG.MSHRS - 1) begin
        line_addr_t miss = env::line_at(next_line % 2, (next_line / 2) % 2, 9000 + next_line);
        next_line++;
        if (miss % CFG.SETS == addr % CFG.SETS) continue;
        void'(env::issue(agent_at(holder), OP_LOAD, miss));
        missed.push_back(miss);
      end
      cycles(2);
      void'(env::issue(agent_at(holder), OP_LOAD, env::same_set(addr, CFG.WAYS)));
      cycles(offset);
      void'(env::issue(agent_at(asker), write ? OP_STORE : OP_LOAD, addr));
      wait_all_for(addr);
      quiesce();

      collect = request_sent(holder, addr, REQ_COLLECT, start);
      sends = sends_since(holder, addr, start, answer);
      predict_none(addr);
      if (!built) begin
        order = "not built";
      end else if (collect == 0 && sends == 1 && answer.kind == EV_DATA && answer.prio &&
                   answer.tokens == 15 && answer.dest == asker) begin
        order = "victim entry answered, COLLECT dropped";
        env::pred_set(asker, addr, write ? 16 : 15, 1'b1);
        if (!write) env::pred_set(other, addr, 1, 1'b0);
        claimed_rounds++;
      end else if (collect != 0 && answer.kind == EV_DATA && answer.prio &&
                   answer.tokens == TokensPerLine && answer.dest == asker) begin
        order = "COLLECT left first";
        env::pred_set(asker, addr, 16, 1'b1);
      end else if (collect != 0 && answer.kind == EV_DATA && answer.prio &&
                   answer.tokens == TokensPerLine && answer.dest == home_stop(addr)) begin
        order = "request after the COLLECT completed";
        env::pred_set(asker, addr, 16, 1'b1);
      end else if (!write && collect != 0 && answer.kind == EV_DATA && !answer.prio &&
                   answer.tokens == 1 && answer.dest == asker) begin
        // The read passed before the line was chosen as a victim
        order = "read answered from the tags";
        env::pred_set(home_stop(addr), addr, 16, 1'b1);
      end else begin
        order = "unexpected";
        env::fail($sformatf(
                  "evict offer wait, offset %0d: %0d messages from stop 0, COLLECT sent in %0d",
                  offset, sends, collect));
        env::dump_events(addr);
      end
      $display("evict offer wait, offset %0d, %s: %s", offset, write ? "write" : "read", order);
      if (built && order != "unexpected") env::check_pred(addr, "evict offer wait");

      // Stop 4 takes every line stop 0 loaded, so the next round finds its sets empty
      for (int unsigned way = 1; way <= CFG.WAYS; way++) begin
        void'(env::issue(agent_at(asker), OP_STORE, env::same_set(addr, way)));
      end
      foreach (missed[index]) void'(env::issue(agent_at(asker), OP_STORE, missed[index]));
      wait_all();
      quiesce();
    end
    $display("evict offer wait: %0d rounds answered from the victim entry, %0d not built",
             claimed_rounds, skipped);
    if (claimed_rounds == 0) env::fail("evict offer wait: no request met the waiting victim entry");
    if (!cover_count.exists(waited)) env::fail($sformatf("evict offer wait: no \"%s\"", waited));
    if (!cover_count.exists(dropped)) env::fail($sformatf("evict offer wait: no \"%s\"", dropped));
  endtask

  initial begin
    wait (test_go);
    if (test_name == "evict_offer_wait") begin
      test_matched = 1'b1;
      test_evict_offer_wait();
      test_ran = 1'b1;
    end
  end

  // A return offer kept waiting by snoop answers
  //
  // Stop 0 holds a line with P and all 16 tokens, seven more lines of its set
  // and 36 lines of other sets on the same ring. Stops 1 and 3 store to the 36
  // lines, and after a delay stop 0 misses on an eighth line of the set. Its
  // snoop pipeline then answers a request in most cycles, so the return offer
  // of the victim waits behind those answers. Stop 4 reads or writes the victim
  // line at an offset after the miss, which makes the line busy while the
  // offer waits, and the victim entry answers it. The delay and the offset are
  // swept because the offer has to fall into the densest part of the stream.
  // Whatever the order, stop 4 ends up with the line.
  task automatic test_evict_return_wait();
    int unsigned holder = 0;
    int unsigned asker = 4;
    int unsigned storers[2] = '{1, 3};
    int unsigned next_line = 0;
    string waited = "evict return offer waited for a busy line";
    string dropped = "evict return offer dropped after a claim";
    need_agents(4);
    for (int unsigned round = 0; round < 48; round++) begin
      int unsigned delay = 12 + (round / 2) % 12;
      int unsigned offset = 2 * (round / 24);
      bit write = round % 2 != 0;
      line_addr_t addr = proto_line(round % 2, 700 + round);
      line_addr_t streamed[$];
      result_t result;

      // Stop 0 holds the line, the rest of its set and the streamed lines
      own_line(holder, addr, 1'b0);
      for (int unsigned way = 1; way < CFG.WAYS; way++) begin
        void'(env::issue(agent_at(holder), OP_LOAD, env::same_set(addr, way)));
      end
      while (streamed.size() < 36) begin
        line_addr_t line = env::line_at(0, next_line % 2, 12000 + next_line);
        next_line++;
        if (line % CFG.SETS == addr % CFG.SETS) continue;
        void'(env::issue(agent_at(holder), OP_STORE, line));
        streamed.push_back(line);
      end
      wait_all();
      quiesce();

      // The stores, the miss that evicts the line, and stop 4's access
      foreach (streamed[index]) begin
        void'(env::issue(agent_at(storers[index % 2]), OP_STORE, streamed[index]));
      end
      cycles(delay);
      void'(env::issue(agent_at(holder), OP_LOAD, env::same_set(addr, CFG.WAYS)));
      cycles(offset);
      void'(env::issue(agent_at(asker), write ? OP_STORE : OP_LOAD, addr));
      wait_all_for(addr);
      quiesce();
      predict_none(addr);
      env::pred_set(asker, addr, 16, 1'b1);
      env::check_pred(addr, "evict return wait");
      $display("evict return wait, delay %0d, offset %0d, %s: %0d offers dropped so far", delay,
               offset, write ? "write" : "read",
               cover_count.exists(dropped) ? cover_count[dropped] : 0);

      // Stop 4 takes the rest of the set, so the next round finds it empty
      for (int unsigned way = 1; way <= CFG.WAYS; way++) begin
        void'(env::issue(agent_at(asker), OP_STORE, env::same_set(addr, way)));
      end
      wait_all();
      quiesce();
    end
    if (!cover_count.exists(waited)) env::fail($sformatf("evict return wait: no \"%s\"", waited));
    if (!cover_count.exists(dropped)) env::fail($sformatf("evict return wait: no \"%s\"", dropped));
  endtask

  initial begin
    wait (test_go);
    if (test_name == "evict_return_wait") begin
      test_matched = 1'b1;
      test_evict_return_wait();
      test_ran = 1'b1;
    end
  end
