  // ---------------------------------------------------------------------------
  // A writer's answer decided before the L1 writes the line back
  // ---------------------------------------------------------------------------
  // The holder stores a line from memory and five more lines, and its L1 keeps
  // all six written. A writer upstream stores to the five while the holder's
  // L1 keeps probe_ready low for WbDirtyHold cycles after each probe is
  // offered, so their invalidations queue at the holder. A second writer then
  // stores to the first line, whose invalidation waits behind them, and the
  // holder's L1 writes that line back 0 to 40 cycles after the second store
  // was issued (every sixth cycle on the full ring, which is slow to
  // simulate), mostly before the probe of the line reaches it. The store
  // comes back by the writeback, so the P message to the second writer must
  // be dirty (protocol chapter, Line state), and the line must go home with
  // the latest store. +wb_delay=N runs the round with that delay alone.
  localparam int unsigned WbDirtyLines = 5;
  localparam int unsigned WbDirtyHold = 40;
  localparam int unsigned WbDirtyLastDelay = 40;
  localparam int unsigned WbDirtyStep = Stops == 16 ? 6 : 1;

  // First data message with P that a stop sent for a line at or after a cycle
  function automatic bit wb_dirty_prio_send(int unsigned stop, line_addr_t addr,
                                            longint unsigned after, output event_t found);
    foreach (events[index]) begin
      if (events[index].kind == EV_DATA && events[index].stop == stop &&
          events[index].addr == addr && events[index].prio && events[index].cycle >= after) begin
        found = events[index];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic test_dirty_prio_after_writeback();
    int unsigned holder = lost_stop(1, 1);
    int unsigned queuer = lost_stop(13, 3);
    int unsigned writer = lost_stop(14, 4);
    int unsigned home = lost_stop(7, 2);
    int unsigned loader = lost_stop(3, 0);
    int in_window = 0;
    int failed_in_window = 0;
    int failed = 0;
    int rounds = 0;
    string failed_offsets = "";
    int unsigned first_delay = 0;
    int unsigned last_delay = WbDirtyLastDelay;
    int unsigned step = WbDirtyStep;
    need_agents(4);
    if ($value$plusargs("wb_delay=%d", first_delay)) begin
      last_delay = first_delay;
      step = 1;
    end
    for (int unsigned delay = first_delay; delay <= last_delay; delay += step) begin
      line_addr_t addr = env::line_homed(0, home, 9000 + 8 * delay);
      line_addr_t others[WbDirtyLines];
      string what = $sformatf("dirty P after writeback, writeback %0d cycles after the store", delay);
      longint unsigned stores[$];
      longint unsigned start;
      longint unsigned passed;
      longint unsigned others_passed;
      longint unsigned first_beat;
      int unsigned write_ticket;
      int offset;
      int clean;
      bit window;
      bit probed;
      bit built;
      event_t answer;
      probe_answer_t probe;
      result_t result;

      // The holder owns all six lines, written in its L1
      spec_restart();
      spec_probe_plain();
      run(agent_at(holder), OP_STORE, addr, result);
      stores.push_back(result.done_cycle);
      foreach (others[index]) begin
        others[index] = env::line_homed(0, home, 9001 + 8 * delay + index);
        void'(env::issue(agent_at(holder), OP_STORE, others[index]));
      end
      wait_all();
      quiesce();
      built = env::mon_hold(holder, addr) == int'(TokensPerLine) && env::has_l1_copy(holder, addr);
      foreach (others[index]) begin
        built &= env::mon_hold(holder, others[index]) == int'(TokensPerLine) &&
            env::has_l1_copy(holder, others[index]);
      end
      if (!built) begin
        env::fail($sformatf("%s: the holder does not own all six lines written (not built)", what));
        continue;
      end

      // Five invalidations queue behind a closed probe channel
      probe_accept_hold[holder] = WbDirtyHold;
      start = now;
      events.delete();
      foreach (others[index]) void'(env::issue(agent_at(queuer), OP_STORE, others[index]));
      others_passed = 0;
      while (others_passed == 0) begin
        longint unsigned last = 0;
        @(posedge clk_i);
        foreach (others[index]) begin
          longint unsigned sent = request_sent(queuer, others[index], REQ_GETM, start);
          if (sent == 0) begin
            last = 0;
            break;
          end
          if (request_at(sent, others[index], queuer, holder) > last) begin
            last = request_at(sent, others[index], queuer, holder);
          end
        end
        others_passed = last;
        if (now - start > LostOpLimit) break;
      end

      // The second store, and the writeback of its line
      cycles(4);
      write_ticket = env::issue(agent_at(writer), OP_STORE, addr);
      cycles(delay);
      void'(env::issue(agent_at(holder), OP_EVICT, addr));
      lost_wait(addr, what);
      quiesce();
      probe_accept_hold[holder] = 0;
      stores.push_back(results[write_ticket].done_cycle);

      passed = request_sent(writer, addr, REQ_GETM, start);
      if (passed != 0) passed = request_at(passed, addr, writer, holder);
      first_beat = wb_first_beat_cycle[holder];
      offset = int'(first_beat) - int'(passed);
      if (others_passed == 0 || passed == 0 || others_passed >= passed) begin
        env::fail($sformatf("%s: the five GETMs did not pass the holder before the second writer's (not built)",
                            what));
        env::dump_events(addr);
        continue;
      end
      if (!wb_dirty_prio_send(holder, addr, start, answer) || answer.dest != writer) begin
        env::fail($sformatf("%s: the holder sent no P message to stop %0d (not built)", what, writer));
        env::dump_events(addr);
        continue;
      end
      rounds++;
      probed = lost_probe_after(holder, addr, start, probe);
      window = first_beat > passed && probed && !probe.had_copy && probe.first_cycle < answer.cycle;
      if (window) in_window++;
      $display("%s: GETM at the holder in %0d, first writeback beat %0d cycles after it, %s, P message in %0d dirty %0d%s",
               what, passed, offset,
               probed ? $sformatf("probe answered in %0d with had_copy %0d", probe.cycle, probe.had_copy) :
               "no probe", answer.cycle, answer.dirty, window ? ", writeback between the decision and the probe" : "");

      clean = clean_prio_sends(addr, stores);
      if (clean != 0) begin
        failed++;
        if (window) failed_in_window++;
        failed_offsets = {failed_offsets, $sformatf(" %0d", offset)};
        env::fail($sformatf("%s: %0d data messages with P left an agent clean before memory had the store",
                            what, clean));
        env::dump_events(addr);
      end
      lost_read_back(addr, loader, what);
    end
    $display("dirty P after writeback: %0d of %0d rounds sent P clean (writeback offsets%s), %0d of the %0d rounds with the writeback between the decision and the probe",
             failed, rounds, failed == 0 ? " none" : failed_offsets, failed_in_window, in_window);
    if (in_window == 0) begin
      env::fail("dirty P after writeback: no writeback fell between the second writer's GETM and its probe");
    end
  endtask

  initial begin
    wait (test_go);
    if (test_name == "dirty_prio_after_writeback") begin
      test_matched = 1'b1;
      test_dirty_prio_after_writeback();
      test_ran = 1'b1;
    end
  end
