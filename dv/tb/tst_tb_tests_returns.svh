  // ---------------------------------------------------------------------------
  // Victim turn-round, returns under load, the returns counter, APB after reset
  // ---------------------------------------------------------------------------
  localparam logic [11:0] RegReturns = RegCounters + 12'h018;
  localparam longint unsigned ServeLimit = 1500;
  localparam longint unsigned LoadedLimit = 400;
  localparam int unsigned ClockHalfPeriodTb = 5;

  // Waits for every open operation, at most limit cycles; 1 when all are done
  task automatic settle_within(longint unsigned limit, output bit done);
    longint unsigned start = now;
    while (open_tickets != 0 && now - start < limit) @(posedge clk_i);
    done = open_tickets == 0;
  endtask

  // Ends the test when an operation of the line stays open past the limit
  task automatic serve_or_stop(line_addr_t addr, longint unsigned limit, string what);
    bit done;
    settle_within(limit, done);
    if (!done) begin
      env::fail($sformatf("%s: %0d operations still open %0d cycles on, line %h", what,
                          open_tickets, limit, addr));
      for (int unsigned stop = 0; stop < Stops; stop++) begin
        if (env::mon_hold(stop, addr) != 0) begin
          $display("  stop %0d holds %0d tokens%s", stop, env::mon_hold(stop, addr),
                   env::mon_prio(stop, addr) ? " with P" : "");
        end
      end
      env::dump_events(addr);
      $fatal(1, "TEST FAILED: %s", what);
    end
  endtask

  // First data message a stop sent for a line at or after a cycle
  function automatic bit first_data(int unsigned stop, line_addr_t addr, longint unsigned after,
                                    output event_t found);
    foreach (events[index]) begin
      if (events[index].kind == EV_DATA && events[index].stop == stop &&
          events[index].addr == addr && events[index].cycle >= after) begin
        found = events[index];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int takes_since(int unsigned stop, line_addr_t addr, longint unsigned after);
    int total = 0;
    foreach (events[index]) begin
      if (events[index].kind == EV_TAKE && events[index].stop == stop &&
          events[index].addr == addr && events[index].cycle >= after) begin
        total += events[index].tokens;
      end
    end
    return total;
  endfunction

  function automatic longint unsigned first_take(int unsigned stop, line_addr_t addr,
                                                 longint unsigned after);
    foreach (events[index]) begin
      if (events[index].kind == EV_TAKE && events[index].stop == stop &&
          events[index].addr == addr && events[index].cycle >= after) begin
        return events[index].cycle;
      end
    end
    return 0;
  endfunction

  function automatic longint unsigned first_return(int unsigned stop, line_addr_t addr,
                                                   longint unsigned after);
    foreach (events[index]) begin
      if (events[index].kind == EV_TOK && events[index].stop == stop &&
          events[index].addr == addr && events[index].cycle >= after &&
          events[index].dest == home_stop(addr)) begin
        return events[index].cycle;
      end
    end
    return 0;
  endfunction

  // Lines of the request load, kept out of the checks
  function automatic void req_filler_lines();
    for (int ring = 0; ring < 2; ring++) begin
      req_filler_line[ring] = env::line_at(ring, 0, 4100);
      poison[req_filler_line[ring]] = 1'b1;
      touched[req_filler_line[ring]] = 1'b1;
    end
  endfunction

  // Token returns a stop made for a line at or after a cycle
  function automatic int returns_made(int unsigned stop, line_addr_t addr, longint unsigned after);
    int count = 0;
    foreach (events[index]) begin
      if (events[index].kind == EV_TOK && events[index].stop == stop &&
          events[index].addr == addr && events[index].cycle >= after &&
          events[index].dest == home_stop(addr) && events[index].fdest == home_stop(addr)) begin
        count++;
      end
    end
    return count;
  endfunction

  // Only the given stop holds the line, with all 16 tokens and P
  function automatic void expect_whole_at(int unsigned stop, line_addr_t addr, string what);
    predict_none(addr);
    env::pred_set(stop, addr, TokensPerLine, 1'b1);
    env::check_pred(addr, what);
  endfunction

  // A queued victim with P is turned round to the first request it meets
  //
  // Stop 1 holds all 16 tokens of a line and its set is full. Memory stop 5
  // fills every data slot into stops 0 and 1, so when a ninth load of the
  // set evicts the line its return with P waits in stop 1's queue. Stop 4
  // then reads the line and stop 3 writes it 0 to 4 cycles later, and the
  // slots are released once both requests have passed stop 1. The victim
  // entry answers the read with the whole entry, turned round to stop 4
  // (dest and fdest 4), and the write extends that answer, so stop 4 reads
  // and hands everything to stop 3. The sweep runs with the line homed at
  // stop 2 and at stop 5, where stop 4 lies before the home stop and an
  // extended return would keep its fdest at memory.
  task automatic test_victim_turn_round();
    int unsigned holder = 1;
    int unsigned reader = 4;
    int unsigned writer = 3;
    int unsigned upstream_memory = 5;
    need_agents(4);
    if (stop_kind(upstream_memory) != STOP_MEM || env::next_agent(upstream_memory, 0) != 0) begin
      env::fail("victim turn round: needs memory stop 5 feeding stops 0 and 1 on ring 0");
      return;
    end
    for (int unsigned round = 0; round < 10; round++) begin
      int unsigned gap = round % 5;
      line_addr_t addr = proto_line(round / 5, 400 + round);
      longint unsigned start;
      longint unsigned deadline;
      longint unsigned read_sent;
      longint unsigned write_sent;
      int unsigned read_ticket;
      int unsigned write_ticket;
      event_t answer;
      result_t result;

      // Stop 1 holds the line whole with no L1 copy, the line oldest in its full set
      own_line(holder, addr, 1'b0);
      for (int unsigned way = 1; way < CFG.WAYS; way++) begin
        void'(env::issue(agent_at(holder), OP_LOAD, env::same_set(addr, way)));
      end
      wait_all();
      quiesce();
      if (env::mon_hold(holder, addr) != TokensPerLine) begin
        env::fail($sformatf("victim turn round, round %0d: stop 1 holds %0d tokens, the case needs 16",
                            round, env::mon_hold(holder, addr)));
        env::dump_events(addr);
        continue;
      end

      // Slots into stop 1 held full while the line is evicted and both requests pass
      start = now;
      filler_start(1'b1);
      hold_stop = int'(upstream_memory);
      void'(env::issue(agent_at(holder), OP_LOAD, env::same_set(addr, CFG.WAYS)));
      cycles(40);
      read_ticket = env::issue(agent_at(reader), OP_LOAD, addr);
      cycles(gap);
      write_ticket = env::issue(agent_at(writer), OP_STORE, addr);
      deadline = now + 200;
      do begin
        @(posedge clk_i);
        read_sent  = request_sent(reader, addr, REQ_GETS, start);
        write_sent = request_sent(writer, addr, REQ_GETM, start);
      end while ((read_sent == 0 || write_sent == 0) && now < deadline);
      if (read_sent == 0 || write_sent == 0) begin
        hold_release();
        env::fail($sformatf("victim turn round, round %0d: the requests did not leave", round));
        serve_or_stop(addr, ServeLimit, "victim turn round");
        continue;
      end
      while (now < request_at(read_sent, addr, reader, holder) + 4 ||
             now < request_at(write_sent, addr, writer, holder) + 4) begin
        @(posedge clk_i);
      end
      if (sends_since(holder, addr, start, answer) != 0) begin
        $display("victim turn round, home %0d, gap %0d: the victim left before the requests",
                 home_stop(addr), gap);
      end
      hold_release();

      // The victim goes to the reader, and both requests are served
      deadline = now + 200;
      while (!first_data(holder, addr, start, answer) && now < deadline) @(posedge clk_i);
      if (!first_data(holder, addr, start, answer)) begin
        env::fail($sformatf("victim turn round, home %0d, gap %0d: stop 1 sent no data message",
                            home_stop(addr), gap));
      end else begin
        $display("victim turn round, home %0d, gap %0d: victim left in %0d, %0d tokens%s dest %0d fdest %0d",
                 home_stop(addr), gap, answer.cycle, answer.tokens, answer.prio ? " P" : "",
                 answer.dest, answer.fdest);
        if (answer.tokens != TokensPerLine || !answer.prio || answer.dest != reader ||
            answer.fdest != reader) begin
          env::fail($sformatf(
                    "victim turn round, home %0d, gap %0d: victim sent with %0d tokens P %0d dest %0d fdest %0d, expected 16 with P to stop 4",
                    home_stop(addr), gap, answer.tokens, answer.prio, answer.dest,
                    answer.fdest));
        end
      end
      serve_or_stop(addr, ServeLimit, $sformatf(
                    "victim turn round, home %0d, gap %0d", home_stop(addr), gap));
      quiesce();
      if (!results[read_ticket].done || !results[write_ticket].done) begin
        env::fail("victim turn round: a request was left open");
      end
      // Stop 3 takes the turned-round victim on its way to stop 4 and writes.
      // The message carried store-pending and fdest 4, so stop 3 then sends
      // everything on to stop 4, which drops its record of stop 3 when it
      // takes P and keeps the line (protocol chapter, take rule 4 and records).
      if (!ref_writer.exists(addr) || ref_writer[addr] != writer) begin
        env::fail($sformatf("victim turn round: line %h was last written by stop %0d, expected %0d",
                            addr, ref_writer.exists(addr) ? ref_writer[addr] : 99, writer));
      end
      expect_whole_at(reader, addr, "victim turn round");

      // Stop 4 takes stop 1's other lines of the set, so the next round starts clean
      for (int unsigned way = 1; way <= CFG.WAYS; way++) begin
        void'(env::issue(agent_at(reader), OP_STORE, env::same_set(addr, way)));
      end
      wait_all();
      quiesce();
    end
  endtask

  initial begin
    wait (test_go);
    if (test_name == "victim_turn_round") begin
      test_matched = 1'b1;
      test_victim_turn_round();
      test_ran = 1'b1;
    end
  end

  // A return that reaches a stop as it evicts the line
  //
  // Stop 3 holds P and 15 tokens of a line and stop 1 the last token, each with
  // the line oldest in a full set and no L1 copy. A ninth load of the set at
  // each stop evicts the line there: stop 3's victim goes the COLLECT route and
  // stop 1's token goes home as a return, which stop 3 takes into its return
  // buffer. Odd rounds leave stop 3's L1 a copy, so the eviction waits for a
  // back-invalidation. In the first 7 rounds stop 3's load follows stop 1's
  // by 11 to 5 cycles. A lookup runs only in a cycle without a request, so in
  // the other 9 rounds the memory stops keep the request subring full from
  // before the return arrives until 2 to 10 cycles after stop 3's load, which
  // comes 14 cycles after stop 1's. The lookup then falls before, in and after the
  // cycles in which stop 3 hands the line to its victim entry. Stop 4 reads
  // the line 6 cycles after the later load. Whatever the order, no token may
  // be lost: stop 3 must keep nothing, and a write from stop 4 must then
  // gather all 16 tokens within the limit.
  task automatic test_return_meets_victim();
    int unsigned giver = 1;
    int unsigned holder = 3;
    int unsigned asker = 4;
    int first_round = 0;
    int last_round = 15;
    int only_round;
    need_agents(4);
    req_filler_lines();
    if ($value$plusargs("round=%d", only_round)) begin
      first_round = only_round;
      last_round  = only_round;
    end
    for (int round = first_round; round <= last_round; round++) begin
      bit copy = round % 2 != 0;
      bit loaded = round >= 7;
      int unsigned lag = loaded ? 14 : 11 - round;
      int unsigned load_end = loaded ? lag + round - 5 : 0;
      line_addr_t addr = proto_line(0, 440 + round);
      longint unsigned start;
      longint unsigned collect;
      string label;
      result_t result;

      label = loaded ? $sformatf("return meets victim, load until %0d", load_end) :
          $sformatf("return meets victim, lag %0d", lag);

      // Stop 3 keeps P and 15 tokens, stop 1 one token, both sets full with the line oldest
      own_line(holder, addr, copy);
      run(agent_at(giver), OP_LOAD, addr, result);
      run(agent_at(giver), OP_EVICT, addr, result);
      for (int unsigned way = 1; way < CFG.WAYS; way++) begin
        void'(env::issue(agent_at(holder), OP_LOAD, env::same_set(addr, way)));
        void'(env::issue(agent_at(giver), OP_LOAD, env::same_set(addr, CFG.WAYS + way)));
      end
      wait_all();
      quiesce();
      if (env::mon_hold(holder, addr) != 15 || !env::mon_prio(holder, addr) ||
          env::mon_hold(giver, addr) != 1) begin
        env::fail($sformatf("%s: holdings %0d at stop 3, %0d at stop 1", label,
                            env::mon_hold(holder, addr), env::mon_hold(giver, addr)));
        env::dump_events(addr);
        continue;
      end

      // Both evictions, stop 3's after stop 1's
      if (loaded) begin
        req_filler_on = 1'b1;
        cycles(2 * Stops);
      end
      start = now;
      void'(env::issue(agent_at(giver), OP_LOAD, env::same_set(addr, 2 * CFG.WAYS)));
      cycles(lag);
      void'(env::issue(agent_at(holder), OP_LOAD, env::same_set(addr, CFG.WAYS)));
      if (loaded) begin
        cycles(load_end - lag);
        req_filler_on = 1'b0;
      end
      cycles(6);
      void'(env::issue(agent_at(asker), OP_LOAD, addr));
      serve_or_stop(addr, ServeLimit, {label, ", read"});
      quiesce();
      collect = request_sent(holder, addr, REQ_COLLECT, start);
      $display("%s%s: stop 1 returned in %0d, stop 3 took %0d tokens (first in %0d), COLLECT %s, stop 3 now holds %0d",
               label, copy ? ", L1 copy" : "", first_return(giver, addr, start) - start,
               takes_since(holder, addr, start), first_take(holder, addr, start) - start,
               collect != 0 ? $sformatf("in %0d", collect - start) : "not sent",
               env::mon_hold(holder, addr));

      // Stop 3 evicted the line, so a token that stays there is lost
      if (env::mon_hold(holder, addr) != 0) begin
        env::fail($sformatf("%s: %0d tokens stay at stop 3 after it evicted the line", label,
                            env::mon_hold(holder, addr)));
        env::dump_events(addr);
      end

      // A write gathers every token
      void'(env::issue(agent_at(asker), OP_STORE, addr));
      serve_or_stop(addr, ServeLimit, {label, ", write"});
      quiesce();
      expect_whole_at(asker, addr, label);

      // Stop 4 takes the other lines of both sets
      for (int unsigned way = 1; way <= 2 * CFG.WAYS; way++) begin
        void'(env::issue(agent_at(asker), OP_STORE, env::same_set(addr, way)));
      end
      wait_all();
      quiesce();
    end
  endtask

  initial begin
    wait (test_go);
    if (test_name == "return_meets_victim") begin
      test_matched = 1'b1;
      test_return_meets_victim();
      test_ran = 1'b1;
    end
  end

  // A writer that needs a buffered return while the request subring is full
  //
  // Stop 1 holds P and 15 tokens of a line with no L1 copy and stop 0 the last
  // token. Both memory stops keep the request subring full, each putting a
  // request of its own into every free slot that nobody has reserved, so an
  // agent stop sees a request in nearly every cycle. Stop 3 then writes the
  // line. Stop 0 answers with its token and stop 1 with P and 15, and memory
  // stop 5 holds stop 1's data answer back for 4 x offset cycles, so the
  // token reaches stop 3 before P and goes on as a return, which a return
  // buffer downstream takes. The write must complete within 400 cycles while
  // the load goes on, whatever the offset.
  task automatic test_return_under_load();
    int unsigned giver = 0;
    int unsigned holder = 1;
    int unsigned writer = 3;
    int unsigned upstream_memory = 5;
    int late = 0;
    string late_offsets = "";
    need_agents(4);
    req_filler_lines();
    for (int unsigned offset = 0; offset < 9; offset++) begin
      line_addr_t addr = proto_line(offset % 2, 480 + offset);
      longint unsigned start;
      longint unsigned finished;
      int unsigned ticket;
      int unsigned empty_slots[MaxStops];
      bit done;
      result_t result;

      // Stop 1 keeps P and 15 tokens, stop 0 one, neither L1 a copy
      own_line(holder, addr, 1'b0);
      run(agent_at(giver), OP_LOAD, addr, result);
      run(agent_at(giver), OP_EVICT, addr, result);
      quiesce();
      if (env::mon_hold(holder, addr) != 15 || env::mon_hold(giver, addr) != 1) begin
        env::fail($sformatf("return under load, offset %0d: holdings %0d at stop 1, %0d at stop 0",
                            offset, env::mon_hold(holder, addr), env::mon_hold(giver, addr)));
        continue;
      end

      // The request load, then the write
      req_filler_on = 1'b1;
      cycles(4 * Stops);
      foreach (empty_slots[stop]) empty_slots[stop] = 0;
      filler_start(1'b1);
      hold_stop = int'(upstream_memory);
      start  = now;
      ticket = env::issue(agent_at(writer), OP_STORE, addr);
      fork
        begin
          cycles(4 * offset + 28);
          hold_release();
        end
      join_none
      while (!results[ticket].done && now - start < LoadedLimit) begin
        @(posedge clk_i);
        for (int unsigned stop = 0; stop < Stops; stop++) begin
          if (stop_kind(stop) == STOP_AGENT &&
              !tb.u_ring.req_in[stop][ring_of(addr)].valid) begin
            empty_slots[stop]++;
          end
        end
      end
      done = results[ticket].done;
      $display("return under load, offset %0d: write %s after %0d cycles, empty request slots at stops 0, 1, 3, 4: %0d %0d %0d %0d",
               offset, done ? "done" : "open", now - start, empty_slots[0], empty_slots[1],
               empty_slots[3], empty_slots[4]);
      if (!done) begin
        late++;
        late_offsets = {late_offsets, $sformatf(" %0d", offset)};
        env::fail($sformatf(
                  "return under load, offset %0d: stop 3's write not done %0d cycles after it was issued, with the request subring full",
                  offset, LoadedLimit));
        for (int unsigned stop = 0; stop < Stops; stop++) begin
          if (env::mon_hold(stop, addr) != 0) begin
            $display("  stop %0d holds %0d tokens%s", stop, env::mon_hold(stop, addr),
                     env::mon_prio(stop, addr) ? " with P" : "");
          end
        end
        env::dump_events(addr);
      end

      // Without the load the write must complete at once
      req_filler_on = 1'b0;
      hold_release();
      finished = now;
      serve_or_stop(addr, ServeLimit, $sformatf("return under load, offset %0d, load off", offset));
      if (!done) begin
        $display("return under load, offset %0d: write done %0d cycles after the load stopped",
                 offset, now - finished);
      end
      quiesce();
      expect_writer(addr, writer, "return under load");
      expect_whole_at(writer, addr, "return under load");
    end
    if (late != 0) begin
      $display("return under load: the write waited past %0d cycles at offsets%s", LoadedLimit,
               late_offsets);
    end
  endtask

  initial begin
    wait (test_go);
    if (test_name == "return_under_load") begin
      test_matched = 1'b1;
      test_return_under_load();
      test_ran = 1'b1;
    end
  end

  // The returns counter counts each buffered return once
  //
  // Stop 3 holds P and 15 tokens of a line and stop 1 the last token, with the
  // line oldest in stop 1's full set. A ninth load at stop 1 sends the token
  // home as a return, which stop 3, the next agent stop on the ring, takes
  // into its return buffer and absorbs. The ring monitor counts the returns
  // stop 3 took, and counter 6 of stop 3 must advance by exactly that.
  task automatic test_returns_counter();
    int unsigned giver = 1;
    int unsigned keeper = 3;
    need_agents(4);
    for (int unsigned round = 0; round < 3; round++) begin
      line_addr_t addr = proto_line(0, 520 + round);
      longint unsigned start;
      logic [31:0] keeper_before;
      logic [31:0] keeper_after;
      logic [31:0] giver_before;
      logic [31:0] giver_after;
      int made;
      int taken;
      event_t answer;
      result_t result;

      own_line(keeper, addr, 1'b0);
      run(agent_at(giver), OP_LOAD, addr, result);
      run(agent_at(giver), OP_EVICT, addr, result);
      for (int unsigned way = 1; way < CFG.WAYS; way++) begin
        void'(env::issue(agent_at(giver), OP_LOAD, env::same_set(addr, CFG.WAYS + way)));
      end
      wait_all();
      quiesce();
      if (env::mon_hold(keeper, addr) != 15 || env::mon_hold(giver, addr) != 1) begin
        env::fail($sformatf("returns counter, round %0d: holdings %0d at stop 3, %0d at stop 1",
                            round, env::mon_hold(keeper, addr), env::mon_hold(giver, addr)));
        continue;
      end
      reg_read(keeper, RegReturns, keeper_before);
      reg_read(giver, RegReturns, giver_before);

      start = now;
      run(agent_at(giver), OP_LOAD, env::same_set(addr, 2 * CFG.WAYS), result);
      quiesce();
      reg_read(keeper, RegReturns, keeper_after);
      reg_read(giver, RegReturns, giver_after);

      // Returns seen on the ring: made at stop 1, taken and absorbed at stop 3
      made  = returns_made(giver, addr, start);
      taken = sends_since(keeper, addr, start, answer) == 0 ? takes_since(keeper, addr, start) :
          -1;
      $display("returns counter, round %0d: stop 1 made %0d returns, stop 3 took %0d; counter 6 advanced by %0d at stop 3 and %0d at stop 1",
               round, made, taken, keeper_after - keeper_before, giver_after - giver_before);
      if (made != 1 || taken != 1) begin
        env::fail($sformatf("returns counter, round %0d: case not built, %0d returns made, %0d taken",
                            round, made, taken));
        env::dump_events(addr);
      end else if (keeper_after - keeper_before != 32'(taken)) begin
        env::fail($sformatf(
                  "returns counter, round %0d: stop 3 took %0d return into its buffer, counter 6 advanced by %0d",
                  round, taken, keeper_after - keeper_before));
      end
      expect_whole_at(keeper, addr, "returns counter");

      // Stop 4 takes stop 1's other lines of the set
      for (int unsigned way = 1; way <= CFG.WAYS; way++) begin
        void'(env::issue(agent_at(4), OP_STORE, env::same_set(addr, CFG.WAYS + way)));
      end
      wait_all();
      quiesce();
    end
  endtask

  initial begin
    wait (test_go);
    if (test_name == "returns_counter") begin
      test_matched = 1'b1;
      test_returns_counter();
      test_ran = 1'b1;
    end
  end

  // An APB access whose setup phase comes a chosen number of cycles after reset
  //
  // Reset is released phase time units after a rising edge, between two edges.
  // Cycle 0 ends at the first rising edge after the release. The test drives
  // the bus itself on falling edges: PSEL with PENABLE low in cycle setup,
  // PENABLE from the next cycle until PREADY, and it samples PRDATA and
  // PSLVERR at the edge that completes the access.
  task automatic apb_after_release(int unsigned stop, int unsigned phase, int unsigned setup,
                                   bit write, logic [11:0] offset, logic [31:0] wdata,
                                   output logic [31:0] rdata, output logic error);
    int unsigned waited = 0;
    @(posedge clk_i);
    #2;
    rst_no = 1'b0;
    env::reset_state();
    cycles(3);
    #(phase);
    rst_no = 1'b1;
    if (phase < ClockHalfPeriodTb) begin
      @(negedge clk_i);
    end
    repeat (setup) @(negedge clk_i);
    apb_psel_o = MaxStops'(1) << stop;
    apb_penable_o = 1'b0;
    apb_pwrite_o = write;
    apb_paddr_o = offset;
    apb_pwdata_o = wdata;
    @(negedge clk_i);
    apb_penable_o = 1'b1;
    #1;
    while (!apb_pready_i[stop] && waited < 16) begin
      @(negedge clk_i);
      #1;
      waited++;
    end
    if (!apb_pready_i[stop]) begin
      env::fail($sformatf("APB access %0d cycles after reset: PREADY low for 16 cycles", setup));
    end
    rdata = apb_prdata_i[stop];
    error = apb_pslverr_i[stop];
    @(posedge clk_i);
    #1;
    apb_psel_o = '0;
    apb_penable_o = 1'b0;
    apb_pwrite_o = 1'b0;
    apb_paddr_o = '0;
    apb_pwdata_o = '0;
  endtask

  task automatic test_apb_after_reset();
    int unsigned stop = agent_stop(0);
    int unsigned phases[3] = '{2, 5, 8};
    logic [31:0] data;
    logic error;
    foreach (phases[index]) begin
      for (int unsigned setup = 0; setup < 4; setup++) begin
        apb_after_release(stop, phases[index], setup, 1'b0, RegId, '0, data, error);
        $display("APB read of ID, release %0d after the edge, setup in cycle %0d: %h, PSLVERR %0d",
                 phases[index], setup, data, error);
        if (data != BlockId || error) begin
          env::fail($sformatf(
                    "APB read of ID with the setup phase in cycle %0d after reset (release %0d after the edge): %h with PSLVERR %0d, expected %h without",
                    setup, phases[index], data, error, BlockId));
        end
        wait_ready();
      end
      for (int unsigned setup = 0; setup < 3; setup++) begin
        logic [31:0] mask = 32'h0000_0001 << (setup + index) | 32'h0000_0020;
        apb_after_release(stop, phases[index], setup, 1'b1, RegErrMask, mask, data, error);
        if (error) begin
          env::fail($sformatf("APB write of ERR_MASK in cycle %0d after reset: PSLVERR", setup));
        end
        expect_reg(stop, RegErrMask, 32'h0000_003f, mask, $sformatf(
                   "ERR_MASK written %0d cycles after reset", setup));
        apb_after_release(stop, phases[index], setup, 1'b0, RegErrMask, '0, data, error);
        if (data != '0 || error) begin
          env::fail($sformatf(
                    "APB read of ERR_MASK in cycle %0d after reset: %h with PSLVERR %0d, expected 0 without",
                    setup, data, error));
        end
        wait_ready();
      end
    end
  endtask

  initial begin
    wait (test_go);
    if (test_name == "apb_after_reset") begin
      test_matched = 1'b1;
      test_apb_after_reset();
      test_ran = 1'b1;
    end
  end
