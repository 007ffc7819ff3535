  // ---------------------------------------------------------------------------
  // L1 copies against token holdings, and the L1 bits around a dropped writeback
  // ---------------------------------------------------------------------------

  // An L1 copy needs at least one token at its agent, so no other stop can
  // hold all 16. Each case is reported once, when it starts.
  bit wb_clear_flagged[key_t];

  always @(posedge clk_i) begin
    if (rst_no) begin
      foreach (l1_copies[addr]) begin
        if (l1_copies[addr] == '0 || poison.exists(addr) || planted.exists(addr)) continue;
        for (int unsigned stop = 0; stop < Stops; stop++) begin
          automatic int other = -1;
          automatic bit bad;
          if (!l1_copies[addr][stop]) begin
            wb_clear_flagged.delete(key(stop, addr));
            continue;
          end
          for (int unsigned next = 0; next < Stops; next++) begin
            if (next != stop && env::holds_all(next, addr)) other = int'(next);
          end
          bad = env::mon_hold(stop, addr) <= 0 || other >= 0;
          if (bad && !wb_clear_flagged.exists(key(stop, addr))) begin
            env::fail($sformatf("L1 %0d holds a copy of line %h while its agent holds %0d tokens%s",
                                stop, addr, env::mon_hold(stop, addr),
                                other >= 0 ? $sformatf(" and stop %0d holds all 16", other) : ""));
            env::dump_events(addr);
          end
          if (bad) wb_clear_flagged[key(stop, addr)] = 1'b1;
          else wb_clear_flagged.delete(key(stop, addr));
        end
      end
    end
  end

  // One round: the holder's L1 has a shared copy and one token, the owner
  // holds P and 15 tokens with the line written. The holder stores twice, so
  // two upgrades are outstanding. The first is granted dataless and stored, so
  // the second waits for an invalidation. The L1 moves the line into its
  // writeback buffer as that probe is offered, answers from there, and its
  // writeback, started hold cycles after the move, is dropped. The reader
  // loads the line gap cycles after the move. Once the L1 has moved the line
  // it answers later probes from its copy.
  typedef struct {
    longint unsigned moved;
    longint unsigned first_beat;
    longint unsigned read_issued;
    longint unsigned read_passed;
    int unsigned upgrades[2];
    bit copy_at[longint unsigned];
  } wb_clear_round_t;

  localparam int unsigned WbClearMoveLimit = 400;

  task automatic wb_clear_round(int unsigned holder, int unsigned owner, int unsigned reader,
                                line_addr_t addr, int unsigned accept_hold,
                                int unsigned answer_hold, int unsigned hold, int unsigned gap,
                                string what, output wb_clear_round_t round, output bit built);
    string move_cover = "line moved to the writeback buffer by a probe";
    int unsigned moves;
    longint unsigned start;
    longint unsigned sent;
    result_t result;

    built = 1'b0;
    round.moved = 0;
    round.first_beat = 0;
    round.read_issued = 0;
    round.read_passed = 0;
    round.copy_at.delete();
    spec_restart();
    spec_probe_plain();

    // Shared copy at the holder, P and 15 tokens at the owner
    run(agent_at(owner), OP_STORE, addr, result);
    run(agent_at(holder), OP_LOAD, addr, result);
    quiesce();
    if (!env::has_l1_copy(holder, addr) || env::mon_hold(holder, addr) != 1) begin
      env::fail($sformatf("%s: the holder has %0d tokens, L1 copy %0d (not built)", what,
                          env::mon_hold(holder, addr), env::has_l1_copy(holder, addr)));
      return;
    end

    // Two upgrades, and the move into the writeback buffer
    line_jobs = 2;
    l1_wb_on_probe[holder] = 1'b1;
    l1_wb_start_hold[holder] = hold;
    probe_accept_hold[holder] = accept_hold;
    probe_hold_cycles[holder] = answer_hold;
    moves = cover_count.exists(move_cover) ? cover_count[move_cover] : 0;
    start = now;
    round.upgrades[0] = env::issue(agent_at(holder), OP_STORE, addr);
    round.upgrades[1] = env::issue(agent_at(holder), OP_STORE, addr);
    while (round.moved == 0 && now - start < WbClearMoveLimit) begin
      @(posedge clk_i);
      if (cover_count.exists(move_cover) && cover_count[move_cover] != moves) round.moved = now;
    end
    l1_wb_on_probe[holder] = 1'b0;
    if (round.moved == 0) begin
      env::fail($sformatf("%s: the L1 never moved the line into its writeback buffer (not built)",
                          what));
      lost_wait(addr, what);
      line_jobs = 1;
      return;
    end

    // The read, and the holder's L1 copy in every cycle until all is done
    while (open_tickets != 0 || round.read_issued == 0) begin
      if (probe_accept_hold[holder] != 0 && wb_clear_probed_any(holder, addr, start)) begin
        probe_accept_hold[holder] = 0;
      end
      if (round.first_beat == 0 && wb_first_beat_cycle[holder] >= round.moved) begin
        round.first_beat = wb_first_beat_cycle[holder];
      end
      if (round.read_issued == 0 && now >= round.moved + 64'(gap)) begin
        void'(env::issue(agent_at(reader), OP_LOAD, addr));
        round.read_issued = now;
      end
      round.copy_at[now] = env::has_l1_copy(holder, addr);
      @(posedge clk_i);
      if (now - start > LostOpLimit) break;
    end
    lost_wait(addr, what);
    quiesce();
    line_jobs = 1;
    l1_wb_start_hold[holder] = 0;
    probe_accept_hold[holder] = 0;
    probe_hold_cycles[holder] = 0;

    sent = request_sent(reader, addr, REQ_GETS, round.read_issued);
    if (sent != 0) round.read_passed = request_at(sent, addr, reader, holder) + 1;
    foreach (round.upgrades[index]) begin
      if (!results[round.upgrades[index]].sent ||
          results[round.upgrades[index]].kind != CORE_UPGRADE) begin
        env::fail($sformatf("%s: store %0d was not sent as an upgrade (not built)", what, index));
        return;
      end
    end
    if (round.first_beat == 0 || round.read_passed == 0) begin
      env::fail($sformatf("%s: no writeback beat or no GETS from stop %0d (not built)", what,
                          reader));
      return;
    end
    built = 1'b1;
  endtask

  // Any probe answer from the stop's L1 for the line at or after a cycle
  function automatic bit wb_clear_probed_any(int unsigned stop, line_addr_t addr,
                                             longint unsigned after);
    foreach (probe_answers[index]) begin
      if (probe_answers[index].stop == stop && probe_answers[index].addr == addr &&
          probe_answers[index].first_cycle >= after) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // First message of a stop to another for a line at or after a cycle, or 0
  function automatic longint unsigned wb_clear_first_send(int unsigned from, int unsigned dest,
                                                          line_addr_t addr,
                                                          longint unsigned after);
    foreach (events[index]) begin
      if (events[index].kind inside {EV_TOK, EV_DATA} && events[index].stop == from &&
          events[index].dest == dest && events[index].addr == addr &&
          events[index].cycle >= after) begin
        return events[index].cycle;
      end
    end
    return 0;
  endfunction

  // A probe answer with had_copy from the stop's L1 in [after, limit)
  function automatic bit wb_clear_probed(int unsigned stop, line_addr_t addr,
                                         longint unsigned after, longint unsigned limit,
                                         probe_kind_e kind);
    foreach (probe_answers[index]) begin
      if (probe_answers[index].stop == stop && probe_answers[index].addr == addr &&
          probe_answers[index].first_cycle >= after && probe_answers[index].cycle < limit &&
          probe_answers[index].had_copy && probe_answers[index].kind == kind) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // A read recorded by the second upgrade's MSHR, then a writer
  // ---------------------------------------------------------------------------
  // Stop 1 holds the line shared, stop 4 written. Stop 1's L1 holds the
  // invalidation for 10 cycles and starts its writeback 11 to 23 cycles after
  // the move. Stop 0's read is issued 2 to 18 cycles after the move, so it
  // passes while the second upgrade still collects, and the hand-on after that
  // upgrade's grant and store needs a downgrade that leaves the L1 a shared
  // copy. The L2 must go on counting that copy. In odd rounds stop 0's L2 then
  // evicts the line, so its 14 tokens come back to stop 1.
  //
  // With ending 0, stop 4 then stores. Stop 1's L1 must be invalidated before
  // its last token leaves, and a load at stop 1 after that must miss in the L1
  // and see stop 4's store. With ending 1, stop 1 stores instead, while its
  // L1 still holds the copy: the upgrade must be answered without data.
  localparam int unsigned WbClearGaps = 5;
  localparam int unsigned WbClearHolds = 5;

  task automatic test_wb_clear_recorded_read(int unsigned ending);
    int unsigned holder = lost_stop(1, 1);
    int unsigned owner = lost_stop(13, 4);
    int unsigned reader = lost_stop(0, 0);
    int unsigned home = lost_stop(15, 5);
    int built_count = 0;
    int failed = 0;
    need_agents(4);
    for (int unsigned index = 0; index < 2 * WbClearGaps * WbClearHolds; index++) begin
      bit tokens_back = index % 2 == 1;
      int unsigned gap = 2 + 4 * (index / 2 % WbClearGaps);
      int unsigned hold = 11 + 3 * (index / (2 * WbClearGaps));
      line_addr_t addr = env::line_homed(0, home, 7600 + index);
      string what = $sformatf("%s, read %0d cycles after the move, writeback %0d cycles after it%s",
                              ending == 0 ? "recorded read then writer" : "recorded read then upgrade",
                              gap, hold, tokens_back ? ", tokens back" : "");
      int errors_before;
      wb_clear_round_t round;
      bit built;
      result_t result;
      longint unsigned start;
      longint unsigned passed;
      longint unsigned left;
      bit copy;

      errors_before = int'(errors);
      wb_clear_round(holder, owner, reader, addr, 10, 0, hold, gap, what, round, built);
      if (!built) begin
        failed++;
        continue;
      end

      if (tokens_back) begin
        for (int unsigned way = 1; way <= CFG.WAYS; way++) begin
          void'(env::issue(agent_at(reader), OP_LOAD, env::same_set(addr, way)));
        end
        wait_all_for(addr);
        quiesce();
      end

      // Built when the holder's L1 kept a copy through the read
      copy = env::has_l1_copy(holder, addr);
      if (!copy || env::mon_hold(holder, addr) == 0) begin
        if (int'(errors) != errors_before) failed++;
        continue;
      end
      built_count++;
      start = now;
      if (ending == 0) begin
        run(agent_at(owner), OP_STORE, addr, result);
        quiesce();
        passed = request_sent(owner, addr, REQ_GETM, start);
        passed = passed == 0 ? 0 : request_at(passed, addr, owner, holder) + 1;
        left = wb_clear_first_send(holder, owner, addr, start);
        if (passed == 0 || left == 0) begin
          env::fail($sformatf("%s: no GETM of stop %0d, or stop %0d sent it nothing", what, owner,
                              holder));
        end else if (!wb_clear_probed(holder, addr, passed, left, PROBE_INVALIDATE)) begin
          env::fail($sformatf(
                    "%s: stop %0d's last token left in %0d for stop %0d's GETM without PROBE_INVALIDATE of its L1, which held a shared copy",
                    what, holder, left, owner));
          env::dump_events(addr);
        end
        run(agent_at(holder), OP_LOAD, addr, result);
        if (result.l1_hit) begin
          env::fail($sformatf("%s: stop %0d's load after stop %0d's store was served by its old L1 copy",
                              what, holder, owner));
        end
      end else begin
        run(agent_at(holder), OP_STORE, addr, result);
        if (result.sent && result.kind == CORE_UPGRADE && result.has_data &&
            !wb_clear_probed(holder, addr, start, now, PROBE_INVALIDATE)) begin
          env::fail($sformatf(
                    "%s: stop %0d's upgrade was answered with data while its L1 held the shared copy",
                    what, holder));
        end else if (!result.sent || result.kind != CORE_UPGRADE) begin
          env::fail($sformatf("%s: the store was not sent as an upgrade (not built)", what));
        end
      end
      quiesce();
      if (int'(errors) != errors_before) failed++;
    end
    $display("%s: %0d of %0d rounds built, %0d rounds failed",
             ending == 0 ? "recorded read then writer" : "recorded read then upgrade", built_count,
             2 * WbClearGaps * WbClearHolds, failed);
    if (built_count < int'(WbClearGaps)) begin
      env::fail($sformatf("recorded read: %0d rounds left the holder's L1 a copy, expected %0d or more",
                          built_count, WbClearGaps));
    end
  endtask

  // ---------------------------------------------------------------------------
  // A read after the second upgrade's MSHR has gone
  // ---------------------------------------------------------------------------
  // Stop 0 holds the line shared, stop 3 written. Stop 0's L1 answers the
  // invalidation 6 cycles late, and its dropped writeback starts 10 to 20
  // cycles after the move, so in the later rounds the second upgrade's answer
  // waits for the writeback's first beat and is taken with its second. Stop 3
  // reads 6 to 36 cycles after the move, in most rounds after stop 0's L1 has
  // stored again. Whenever stop 0's L1 held a copy as stop 0's first message to
  // stop 3 left, a probe answer with had_copy must have come between the read
  // passing stop 0 and that message, and the reader must see the newer store.
  localparam int unsigned WbClearLateHolds = 6;
  localparam int unsigned WbClearLateGaps = 6;
  localparam int unsigned WbClearLateNeeded = 12;

  task automatic test_wb_clear_late_read();
    int unsigned holder = lost_stop(0, 0);
    int unsigned owner = lost_stop(3, 3);
    int built_count = 0;
    int failed = 0;
    need_agents(4);
    for (int unsigned index = 0; index < WbClearLateHolds * WbClearLateGaps; index++) begin
      int unsigned hold = 10 + 2 * (index % WbClearLateHolds);
      int unsigned gap = 6 + 6 * (index / WbClearLateHolds);
      line_addr_t addr = env::line_at(0, index % 2, 7800 + index);
      string what = $sformatf("late read, writeback %0d cycles after the move, read %0d cycles after it",
                              hold, gap);
      int errors_before;
      wb_clear_round_t round;
      bit built;
      longint unsigned left;

      errors_before = int'(errors);
      wb_clear_round(holder, owner, owner, addr, 0, 6, hold, gap, what, round, built);
      left = built ? wb_clear_first_send(holder, owner, addr, round.read_passed) : 0;
      if (built && left == 0) begin
        env::fail($sformatf("%s: stop %0d sent stop %0d nothing for its read", what, holder, owner));
      end else if (built && round.copy_at.exists(left) && round.copy_at[left]) begin
        if (results[round.upgrades[1]].done_cycle < round.read_passed) built_count++;
        if (!wb_clear_probed(holder, addr, round.read_passed, left, PROBE_DOWNGRADE) &&
            !wb_clear_probed(holder, addr, round.read_passed, left, PROBE_INVALIDATE)) begin
          env::fail($sformatf(
                    "%s: stop %0d sent stop %0d's read a message in %0d without probing its L1, which held the line since the second grant in %0d",
                    what, holder, owner, left, results[round.upgrades[1]].taken_cycle));
          env::dump_events(addr);
        end
      end
      if (int'(errors) != errors_before) failed++;
    end
    $display("late read: %0d of %0d rounds read after the second store, %0d rounds failed",
             built_count, WbClearLateHolds * WbClearLateGaps, failed);
    if (built_count < int'(WbClearLateNeeded)) begin
      env::fail($sformatf("late read: %0d rounds read after the second store, expected %0d or more",
                          built_count, WbClearLateNeeded));
    end
  endtask

  initial begin
    wait (test_go);
    if (test_name == "wb_clear_recorded_read") begin
      test_matched = 1'b1;
      test_wb_clear_recorded_read(0);
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "wb_clear_shared_upgrade") begin
      test_matched = 1'b1;
      test_wb_clear_recorded_read(1);
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "wb_clear_late_read") begin
      test_matched = 1'b1;
      test_wb_clear_late_read();
      test_ran = 1'b1;
    end
  end
