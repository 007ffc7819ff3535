  // ---------------------------------------------------------------------------
  // Stores lost to writeback and probe races, a hand-on that misses a writer,
  // and hits right after a writeback
  // ---------------------------------------------------------------------------
  localparam longint unsigned LostOpLimit = 3000;

  // Stops of the full-size ring or the six-stop ring that each case names
  function automatic int unsigned lost_stop(int unsigned full_ring, int unsigned six_stops);
    return Stops == 16 ? full_ring : six_stops;
  endfunction

  // Every operation done within the bound, or the line's log and a fatal end
  task automatic lost_wait(line_addr_t addr, string what);
    longint unsigned start = now;
    while (open_tickets != 0) begin
      @(posedge clk_i);
      if (now - start > LostOpLimit) begin
        env::fail($sformatf("%s: %0d operations still open %0d cycles later", what, open_tickets,
                            LostOpLimit));
        env::dump_events(addr);
        $fatal(1, "TEST FAILED: operations hang");
      end
    end
  endtask

  // First probe answer of a stop's L1 for a line at or after a cycle
  function automatic bit lost_probe_after(int unsigned stop, line_addr_t addr,
                                          longint unsigned after, output probe_answer_t found);
    foreach (probe_answers[index]) begin
      if (probe_answers[index].stop == stop && probe_answers[index].addr == addr &&
          probe_answers[index].first_cycle >= after) begin
        found = probe_answers[index];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Messages from one stop to another for a line
  function automatic int sends_to(int unsigned from, int unsigned dest, line_addr_t addr);
    int count = 0;
    foreach (events[index]) begin
      if (events[index].kind inside {EV_TOK, EV_DATA} && events[index].stop == from &&
          events[index].dest == dest && events[index].addr == addr) begin
        count++;
      end
    end
    return count;
  endfunction

  // The line goes home from wherever P is, and a third agent loads it from memory
  task automatic lost_read_back(line_addr_t addr, int unsigned loader, string what);
    result_t result;
    spec_send_home(addr, what);
    events.delete();
    run(agent_at(loader), OP_LOAD, addr, result);
    env::expect_send(home_stop(addr), addr, loader, EV_DATA, TokensPerLine, 1'b1, what);
    if (result.data != env::ref_value(addr)) begin
      env::fail($sformatf("%s: load from memory saw %s, expected %s", what,
                          env::describe_value(addr, result.data),
                          env::describe_value(addr, env::ref_value(addr))));
    end
  endtask

  // ---------------------------------------------------------------------------
  // A writer's answer decided while the L1's dirty downgrade answer is awaited
  // ---------------------------------------------------------------------------
  // The holder stores a line from memory and keeps it written in its L1, so
  // its L2 copy is clean and memory holds the power-up value. A read and a
  // write from two agents upstream then pass it close together, GETM offsets
  // -12 to +24 cycles from the GETS, and the L1 answers each probe 6 cycles
  // late. The read's downgrade brings the store back dirty, so the P message
  // to the writer must be dirty as well (protocol chapter, Line state), and so
  // must every message with P until memory has the store.
  task automatic test_dirty_prio_after_downgrade();
    int unsigned holder = lost_stop(1, 1);
    int unsigned reader = lost_stop(14, 0);
    int unsigned writer = lost_stop(13, 4);
    int unsigned home = lost_stop(7, 2);
    int both = 0;
    need_agents(4);
    for (int offset = -12; offset <= 24; offset++) begin
      line_addr_t addr = env::line_homed(0, home, 7000 + offset + 12);
      string what = $sformatf("dirty P after downgrade, GETM offset %0d", offset);
      longint unsigned stores[$];
      longint unsigned start;
      longint unsigned read_sent;
      longint unsigned write_sent;
      int clean;
      int unsigned write_ticket;
      result_t result;

      spec_restart();
      spec_probe_plain();
      run(agent_at(holder), OP_STORE, addr, result);
      quiesce();
      if (env::mon_hold(holder, addr) != int'(TokensPerLine) || !env::has_l1_copy(holder, addr)) begin
        env::fail($sformatf("%s: holder has %0d tokens, L1 copy %0d (not built)", what,
                            env::mon_hold(holder, addr), env::has_l1_copy(holder, addr)));
        continue;
      end
      stores.push_back(result.done_cycle);

      probe_hold_cycles[holder] = 6;
      start = now;
      events.delete();
      if (offset < 0) begin
        write_ticket = env::issue(agent_at(writer), OP_STORE, addr);
        cycles(-offset);
        void'(env::issue(agent_at(reader), OP_LOAD, addr));
      end else begin
        void'(env::issue(agent_at(reader), OP_LOAD, addr));
        cycles(offset);
        write_ticket = env::issue(agent_at(writer), OP_STORE, addr);
      end
      lost_wait(addr, what);
      quiesce();
      probe_hold_cycles[holder] = 0;
      stores.push_back(results[write_ticket].done_cycle);

      read_sent  = request_sent(reader, addr, REQ_GETS, start);
      write_sent = request_sent(writer, addr, REQ_GETM, start);
      if (read_sent != 0 && write_sent != 0 && sends_to(holder, reader, addr) != 0 &&
          sends_to(holder, writer, addr) != 0) begin
        both++;
      end
      $display("%s: GETS at the holder in %0d, GETM in %0d", what,
               request_at(read_sent, addr, reader, holder),
               request_at(write_sent, addr, writer, holder));
      clean = clean_prio_sends(addr, stores);
      if (clean != 0) begin
        env::fail($sformatf("%s: %0d data messages with P left an agent clean before memory had the store",
                            what, clean));
        env::dump_events(addr);
      end
    end
    if (both == 0) env::fail("dirty P after downgrade: the holder never answered both requests");
  endtask

  initial begin
    wait (test_go);
    if (test_name == "dirty_prio_after_downgrade") begin
      test_matched = 1'b1;
      test_dirty_prio_after_downgrade();
      test_ran = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // A writeback that crossed a probe answer
  // ---------------------------------------------------------------------------
  // The L1 asks twice for a line with read-unique. The first is granted with
  // all 16 tokens and stored, so the second waits for an invalidation. The L1
  // moves the line into its writeback buffer as the probe arrives and answers
  // from there. The first beat follows 0 to 20 cycles after the move, always
  // after the answer, so the L2 must drop the writeback. The L1 takes the
  // second grant only after that beat (interface chapter, Writebacks), and in
  // the later rounds the grant waits for it, so the L2 must take the beat
  // meanwhile. The second grant carries the first store, and the L1 stores
  // again. Another agent reads the line at once or 24 cycles later, which must
  // draw a downgrade and see the second store, and so must a load after the
  // line went home.
  localparam int unsigned WbAnswerHolds = 11;
  localparam int unsigned WbAnswerWaitsNeeded = 8;

  task automatic test_wb_after_probe_answer();
    int unsigned holder = lost_stop(1, 1);
    int unsigned reader = lost_stop(14, 0);
    int unsigned loader = lost_stop(3, 3);
    int waited = 0;
    need_agents(4);
    line_jobs = 2;
    for (int unsigned round = 0; round < 2 * WbAnswerHolds; round++) begin
      int unsigned delay = 24 * (round / WbAnswerHolds);
      int unsigned hold = 2 * (round % WbAnswerHolds);
      line_addr_t addr = env::line_at(0, round % 2, 7100 + round);
      string what = $sformatf("writeback after probe answer, beats %0d cycles late, read %0d cycles later",
                              hold, delay);
      int unsigned first_ticket;
      int unsigned second_ticket;
      int unsigned read_ticket;
      longint unsigned asked;
      longint unsigned first_beat;
      result_t second;
      probe_answer_t answer;

      spec_restart();
      spec_probe_plain();
      l1_wb_on_probe[holder] = 1'b1;
      l1_wb_start_hold[holder] = hold;
      events.delete();
      first_ticket  = env::issue(agent_at(holder), OP_STORE, addr);
      second_ticket = env::issue(agent_at(holder), OP_STORE, addr);
      wait_ticket(first_ticket);
      wait_ticket(second_ticket);
      second = results[second_ticket];
      first_beat = wb_first_beat_cycle[holder];
      if (!second.sent || second.accept_cycle >= results[first_ticket].first_beat_cycle) begin
        env::fail($sformatf("%s: the second read-unique was not accepted before the first answer (not built)",
                            what));
      end
      if (!lost_probe_after(holder, addr, results[first_ticket].first_beat_cycle, answer) ||
          !answer.had_copy || !answer.dirty || answer.first_cycle > second.first_beat_cycle) begin
        env::fail($sformatf("%s: no dirty probe answer came between the grants (not built)", what));
      end else if (first_beat <= answer.cycle || first_beat >= second.taken_cycle) begin
        env::fail($sformatf(
                  "%s: the writeback's first beat in %0d did not fall between the answer in %0d and the second grant in %0d (not built)",
                  what, first_beat, answer.cycle, second.taken_cycle));
      end else if (second.first_beat_cycle <= first_beat) begin
        waited++;
        $display("%s: the second grant, offered in %0d, waited for the writeback's first beat in %0d", what,
                 second.first_beat_cycle, first_beat);
      end
      cycles(delay);
      asked = now;
      read_ticket = env::issue(agent_at(reader), OP_LOAD, addr);
      lost_wait(addr, what);
      quiesce();
      l1_wb_on_probe[holder] = 1'b0;
      l1_wb_start_hold[holder] = 0;

      if (!lost_probe_after(holder, addr, asked, answer)) begin
        env::fail($sformatf("%s: the holder's L1, which holds the second store, was not probed for the read",
                            what));
        env::dump_events(addr);
      end else if (!answer.had_copy) begin
        env::fail($sformatf("%s: the probe for the read found no copy", what));
      end
      lost_read_back(addr, loader, what);
    end
    line_jobs = 1;
    if (waited < WbAnswerWaitsNeeded) begin
      env::fail($sformatf("writeback after probe answer: the second grant waited for the writeback in %0d rounds, expected %0d or more",
                          waited, WbAnswerWaitsNeeded));
    end
  endtask

  initial begin
    wait (test_go);
    if (test_name == "wb_after_probe_answer") begin
      test_matched = 1'b1;
      test_wb_after_probe_answer();
      test_ran = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // An upgrade answered after a downgrade that the writeback buffer served
  // ---------------------------------------------------------------------------
  // The holder reads a line that another agent owns written, so its L1 has a
  // shared copy and its L2 one token. The L1 then offers an upgrade, and a
  // second one 11 to 19 cycles later, while the first still waits for its
  // grant. A read from the stop upstream, 10 to 18 cycles after the first
  // upgrade, passes while the first collects the tokens, so the hand-on to it
  // needs a downgrade. On a longer ring both times grow by the owner's extra
  // hops to the holder, which its answer travels. The L1 holds that probe for
  // 10 cycles, moves the line into its writeback buffer meanwhile and answers
  // from there. An upgrade answered after that finds no copy in the L1 and
  // must carry two data beats, and a load after the line went home must see
  // the last store. Every round must build this case.
  localparam int unsigned UpgradeRounds = 5 * 3;

  task automatic test_upgrade_after_wb_probe();
    int unsigned holder = lost_stop(1, 1);
    int unsigned owner = lost_stop(3, 3);
    int unsigned reader = lost_stop(0, 0);
    int unsigned loader = lost_stop(4, 4);
    int collected = 0;
    int unsigned shift = hops(0, owner, holder) - 4;
    need_agents(4);
    for (int unsigned round = 0; round < UpgradeRounds; round++) begin
      int unsigned second = shift + 11 + 2 * (round / 3);
      int unsigned offset = shift + 10 + 4 * (round % 3);
      line_addr_t addr = env::line_at(0, round % 2, 7200 + round);
      string what = $sformatf("upgrade after writeback probe, second upgrade %0d, read %0d cycles after the first",
                              second, offset);
      int unsigned tickets[2];
      result_t result;
      probe_answer_t answer;
      longint unsigned start;

      spec_restart();
      spec_probe_plain();
      run(agent_at(owner), OP_STORE, addr, result);
      run(agent_at(holder), OP_LOAD, addr, result);
      quiesce();
      if (!env::has_l1_copy(holder, addr) || env::mon_hold(holder, addr) == int'(TokensPerLine)) begin
        env::fail($sformatf("%s: the holder has %0d tokens, L1 copy %0d (not built)", what,
                            env::mon_hold(holder, addr), env::has_l1_copy(holder, addr)));
        continue;
      end

      line_jobs = 2;
      l1_wb_on_probe[holder] = 1'b1;
      probe_accept_hold[holder] = 10;
      start = now;
      tickets[0] = env::issue(agent_at(holder), OP_STORE, addr);
      for (int unsigned cycle = 0; cycle <= shift + 40; cycle++) begin
        if (cycle == second) tickets[1] = env::issue(agent_at(holder), OP_STORE, addr);
        if (cycle == offset) void'(env::issue(agent_at(reader), OP_LOAD, addr));
        cycles(1);
      end
      lost_wait(addr, what);
      quiesce();
      line_jobs = 1;
      l1_wb_on_probe[holder] = 1'b0;
      probe_accept_hold[holder] = 0;

      foreach (tickets[index]) begin
        if (!results[tickets[index]].sent || results[tickets[index]].kind != CORE_UPGRADE) begin
          env::fail($sformatf("%s: store %0d was not sent as an upgrade (not built)", what, index));
        end
      end
      if (!lost_probe_after(holder, addr, start, answer) || !answer.had_copy || !answer.dirty ||
          answer.cycle >= results[tickets[1]].first_beat_cycle) begin
        env::fail($sformatf("%s: no probe collected the copy before the second answer (not built)", what));
      end else begin
        collected++;
        if (!results[tickets[1]].has_data) begin
          env::fail($sformatf(
                    "%s: the second upgrade was granted without data after a probe collected the copy in %0d",
                    what, answer.cycle));
          env::dump_events(addr);
        end
      end
      lost_read_back(addr, loader, what);
    end
    $display("upgrade after writeback probe: %0d of %0d rounds built", collected, UpgradeRounds);
  endtask

  initial begin
    wait (test_go);
    if (test_name == "upgrade_after_wb_probe") begin
      test_matched = 1'b1;
      test_upgrade_after_wb_probe();
      test_ran = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // A reads-only hand-on passed by a writer while it waits
  // ---------------------------------------------------------------------------
  // Data messages without P that a stop sent after a writer's GETM passed it,
  // for a line, towards an fdest beyond the writer. Each must carry
  // store-pending. The first three cycles after the GETM was at the stop's
  // input are left out, because the request is still in the snoop pipeline.
  function automatic int lost_hand_ons(int unsigned sender, int unsigned writer, line_addr_t addr,
                                       longint unsigned write_passed, string what);
    int count = 0;
    if (write_passed == 0) return 0;
    foreach (events[index]) begin
      event_t sent = events[index];
      if (sent.kind != EV_DATA || sent.stop != sender || sent.addr != addr || sent.prio ||
          sent.cycle < write_passed + 3 || sent.dest == writer ||
          hops(0, sender, writer) >= hops(0, sender, sent.fdest)) begin
        continue;
      end
      count++;
      if (!sent.store_pending) begin
        env::fail($sformatf(
                  "%s: data message to stop %0d, fdest %0d, left in %0d without store-pending, after stop %0d's GETM passed in %0d",
                  what, sent.dest, sent.fdest, sent.cycle, writer, write_passed));
        env::dump_events(addr);
      end
    end
    return count;
  endfunction

  // The sender reads a line from the memory stop just upstream, and the reader
  // upstream of that memory stop asks shortly after, so the sender takes all
  // 16 tokens with the reader recorded and owes it data and 14 tokens. The
  // hand-on is kept in the sender's queue, in the first half of the rounds by
  // the memory stop filling every data slot into the sender and in the second
  // half by its L1 answering the downgrade 20 cycles late (which needs the
  // exclusive grant). The writer just downstream of the sender stores 0 or 8
  // cycles after the grant. Once its GETM has passed the sender, a second
  // reader between the writer and the first one reads, and with the slots held
  // the hand-on is let go 0 to 4 cycles after that read's request came back,
  // so the reader could copy a token from a hand-on without store-pending and
  // keep it from the writer. The writer lies
  // between the sender and the hand-on's fdest, so a hand-on that leaves after
  // the GETM passed must carry store-pending (protocol chapter, Messages), and
  // every store completes.
  task automatic test_hand_on_passed_by_getm();
    int unsigned home = lost_stop(7, 2);
    int unsigned sender = env::next_agent(home, 0);
    int unsigned writer = env::next_agent(sender, 0);
    int unsigned reader = lost_stop(6, 1);
    int unsigned copier = lost_stop(0, 0);
    int passed = 0;
    need_agents(4);
    for (int unsigned round = 0; round < 8; round++) begin
      bit slots_held = round >= 2;
      int unsigned delay = 8 * (round % 2);
      int unsigned late = 2 * (round / 2 - 1);
      line_addr_t addr = env::line_homed(0, home, 7300 + round);
      string what = $sformatf("hand-on passed by a GETM, %s, store %0d cycles after the grant",
                              slots_held ? $sformatf("slots held until %0d cycles after the second read came back", late) :
                              "probe held", delay);
      int unsigned read_ticket;
      longint unsigned start;
      longint unsigned write_sent;
      longint unsigned write_passed;
      longint unsigned copy_sent;

      spec_restart();
      spec_probe_plain();
      if (slots_held) begin
        filler_start(1'b1);
        hold_stop = int'(home);
      end else begin
        probe_hold_cycles[sender] = 20;
      end
      start = now;
      events.delete();
      read_ticket = env::issue(agent_at(sender), OP_LOAD, addr);
      cycles(Stops + 4);
      void'(env::issue(agent_at(reader), OP_LOAD, addr));
      wait_ticket(read_ticket);
      cycles(delay);
      void'(env::issue(agent_at(writer), OP_STORE, addr));

      // The second read once the GETM has passed the sender, and the hand-on
      // let go once that read's request is back
      write_passed = 0;
      while (write_passed == 0 || now <= write_passed) begin
        @(posedge clk_i);
        write_sent = request_sent(writer, addr, REQ_GETM, start);
        if (write_sent != 0) write_passed = request_at(write_sent, addr, writer, sender) + 1;
        if (now - start > LostOpLimit) break;
      end
      void'(env::issue(agent_at(copier), OP_LOAD, addr));
      copy_sent = 0;
      while (slots_held && (copy_sent == 0 || now < copy_sent + 64'(Stops + late))) begin
        @(posedge clk_i);
        copy_sent = request_sent(copier, addr, REQ_GETS, start);
        if (now - start > LostOpLimit) break;
      end
      hold_release();

      // The hand-on first, because a lost token stops the writer for good
      cycles(4 * Stops + 32);
      if (lost_hand_ons(sender, writer, addr, write_passed, what) != 0) passed++;
      lost_wait(addr, what);
      quiesce();
      probe_hold_cycles[sender] = 0;
    end
    if (passed == 0) env::fail("hand-on passed by a GETM: no hand-on left after the GETM passed");
  endtask

  initial begin
    wait (test_go);
    if (test_name == "hand_on_passed_by_getm") begin
      test_matched = 1'b1;
      test_hand_on_passed_by_getm();
      test_ran = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Hit of a line the L1 has just written back
  // ---------------------------------------------------------------------------
  // The L1 writes a line back and reads it again 1 to 8 cycles after the
  // writeback's last beat was accepted. The L2 holds all 16 tokens, so every
  // read is a hit with its first beat 8 cycles after acceptance (interface
  // chapter, L1 requests). A read of another line after a writeback is the
  // control.
  task automatic test_hit_after_writeback();
    int unsigned stop = agent_stop(0);
    l1_evict_early[stop] = 1'b1;
    for (int unsigned round = 0; round < 2 * 8; round++) begin
      int unsigned gap = round % 8;
      bit other = round >= 8;
      line_addr_t addr = env::line_at(round % CFG.RING_COUNT, 0, 7400 + round);
      line_addr_t read_addr = other ? env::line_at(round % CFG.RING_COUNT, 0, 7500 + round) : addr;
      string what = $sformatf("hit after a writeback, %s", other ? "another line" : "same line");
      result_t result;
      int unsigned ticket;
      int offset;

      run(0, OP_STORE, addr, result);
      if (other) begin
        run(0, OP_LOAD, read_addr, result);
        run(0, OP_EVICT, read_addr, result);
      end
      quiesce();
      l1_wb_req_gap[stop] = gap;
      void'(env::issue(0, OP_EVICT, addr));
      ticket = env::issue(0, OP_LOAD, read_addr);
      wait_ticket(ticket);
      result = results[ticket];
      offset = int'(result.offer_cycle - wb_last_beat_cycle[stop]);
      wait_all();
      l1_wb_req_gap[stop] = 0;
      what = $sformatf("%s, offered %0d and accepted %0d cycles after the last beat", what, offset,
                       result.accept_cycle - wb_last_beat_cycle[stop]);
      if (!other && offset != int'(gap) + 1) begin
        env::fail($sformatf("%s: expected the offer %0d cycles after it (not built)", what, gap + 1));
      end
      env::expect_result(result, 1'b1, CORE_READ_SHARED,
                         CFG.EXCLUSIVE_GRANT ? GRANT_UNIQUE : GRANT_SHARED, what);
      env::expect_hit_latency(result, what);
      quiesce();
    end
    l1_evict_early[stop] = 1'b0;
  endtask

  initial begin
    wait (test_go);
    if (test_name == "hit_after_writeback") begin
      test_matched = 1'b1;
      test_hit_after_writeback();
      test_ran = 1'b1;
    end
  end
