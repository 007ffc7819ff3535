  // ---------------------------------------------------------------------------
  // Victim races, errors of one cycle and the hold behind queued data
  // ---------------------------------------------------------------------------
  localparam int unsigned ProbeSettings = 4;

  int unsigned spec_next_way;

  // Every round starts from reset, so that earlier rounds leave nothing in the sets
  task automatic spec_restart();
    quiesce();
    assert_reset(4);
    wait_ready();
    spec_next_way = CFG.WAYS + 1;
  endtask

  function automatic string spec_probe_text(int unsigned setting);
    case (setting)
      1: return "probe hold 6";
      2: return "probe hold 20";
      3: return "random probe delay up to 30";
      default: return "no probe hold";
    endcase
  endfunction

  // Probe answers held back at the named stops: a fixed hold, or the random delay knob
  function automatic string spec_probe_delay(int unsigned setting, int first, int second);
    int unsigned hold = 0;
    for (int unsigned stop = 0; stop < MaxStops; stop++) probe_hold_cycles[stop] = 0;
    fixed_timing = 1'b1;
    knob_probe_delay = 0;
    case (setting)
      1: hold = 6;
      2: hold = 20;
      3: begin
        fixed_timing = 1'b0;
        env::set_backpressure(0);
        knob_probe_delay = 100;
        probe_delay_max = 30;
      end
      default: hold = 0;
    endcase
    if (first >= 0) probe_hold_cycles[first] = hold;
    if (second >= 0) probe_hold_cycles[second] = hold;
    return spec_probe_text(setting);
  endfunction

  function automatic void spec_probe_plain();
    void'(spec_probe_delay(0, -1, -1));
  endfunction

  function automatic int spec_prio_holder(line_addr_t addr);
    for (int unsigned stop = 0; stop < Stops; stop++) begin
      if (env::mon_prio(stop, addr)) return int'(stop);
    end
    return -1;
  endfunction

  // Fill the set of the P holder with fresh lines until the line is back home
  task automatic spec_send_home(line_addr_t addr, string what);
    int unsigned home = home_stop(addr);
    for (int unsigned attempt = 0; attempt < 4; attempt++) begin
      int holder = spec_prio_holder(addr);
      if (holder < 0 || holder == int'(home)) break;
      for (int unsigned way = 0; way < CFG.WAYS; way++) begin
        void'(env::issue(agent_at(holder), OP_LOAD, env::same_set(addr, spec_next_way)));
        spec_next_way++;
      end
      wait_all_for(addr);
      quiesce();
    end
    if (env::mon_hold(home, addr) != int'(TokensPerLine) || !env::mon_prio(home, addr)) begin
      env::fail($sformatf("%s: line %h not back at memory stop %0d, which holds %0d tokens", what,
                          addr, home, env::mon_hold(home, addr)));
      env::dump_events(addr);
    end
  endtask

  // Cycle of the last take of a line at a stop at or after a cycle, or 0
  function automatic longint unsigned last_take(int unsigned stop, line_addr_t addr,
                                                longint unsigned after);
    longint unsigned cycle = 0;
    foreach (events[index]) begin
      if (events[index].kind == EV_TAKE && events[index].stop == stop &&
          events[index].addr == addr && events[index].cycle >= after) begin
        cycle = events[index].cycle;
      end
    end
    return cycle;
  endfunction

  // Token messages from one stop to another for a line at or after a cycle
  function automatic int token_sends(int unsigned from, int unsigned dest, line_addr_t addr,
                                     longint unsigned after);
    int count = 0;
    foreach (events[index]) begin
      if (events[index].kind == EV_TOK && events[index].stop == from &&
          events[index].dest == dest && events[index].addr == addr &&
          events[index].cycle >= after) begin
        count++;
      end
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // COLLECT victim met by a request while token answers wait for probes
  // ---------------------------------------------------------------------------
  // Stop 0 stores a line and keeps its L1 copy, and stop 3 reads it, so stop 0
  // holds P and 15 tokens with a shared copy in its L1 and stop 3 one token
  // with a copy in its own. A load of an eighth line of the set evicts the
  // line on the COLLECT route, and at 21 offsets after that load stop 4 reads
  // or writes it, or stop 3 evicts its own copy, whose victim entry then
  // answers the COLLECT with tokens only. Both L1s answer their probes late (+probe_setting: no
  // hold, 6 or 20 cycles, or a random delay), so the back-invalidation and
  // stop 3's token answer to the COLLECT or to the write wait. The offsets
  // span 20 cycles plus the hold, so that the request also falls after a
  // delayed COLLECT. Stop 1 loads the line at the end of each round.
  task automatic test_spec_collect_token_snoop(int unsigned setting);
    int unsigned holder = 0;
    int unsigned reader = 3;
    int unsigned asker = 4;
    int unsigned loader = 1;
    int unsigned span = 20 + (setting == 1 ? 6 : setting >= 2 ? 20 : 0);
    int met = 0;
    int token_answers = 0;
    int reader_answers = 0;
    int collects = 0;
    int skipped = 0;
    need_agents(4);
    for (int unsigned round = 0; round < 3 * 21; round++) begin
      int unsigned offset = (round / 3) * span / 20;
      bit write = round % 3 == 1;
      bit reader_evicts = round % 3 == 2;
      string kind_text = reader_evicts ? "stop 3 evicts" : write ? "write" : "read";
      int unsigned ring = (round / 3) % CFG.RING_COUNT;
      line_addr_t addr = env::line_at(ring, (round / 6) % 2, 800 + round);
      int unsigned home = home_stop(addr);
      result_t result;
      longint unsigned start;
      longint unsigned collect;
      longint unsigned asked;
      longint unsigned finished;
      string setting_text;
      string order;
      bit built;

      // Stop 0 keeps P and 15 tokens and its L1 copy, stop 3 one token
      spec_restart();
      run(agent_at(holder), OP_STORE, addr, result);
      run(agent_at(reader), OP_LOAD, addr, result);
      for (int unsigned way = 1; way < CFG.WAYS; way++) begin
        void'(env::issue(agent_at(holder), OP_LOAD, env::same_set(addr, way)));
        if (reader_evicts) begin
          void'(env::issue(agent_at(reader), OP_LOAD, env::same_set(addr, CFG.WAYS + way)));
        end
      end
      wait_all();
      quiesce();
      built = env::mon_hold(holder, addr) == 15 && env::mon_prio(holder, addr) &&
          env::mon_hold(reader, addr) == 1 && env::has_l1_copy(holder, addr) &&
          env::has_l1_copy(reader, addr);
      if (!built) begin
        skipped++;
        env::fail($sformatf("collect token snoop, round %0d: start state not built", round));
        env::dump_events(addr);
        continue;
      end

      // The eviction, then stop 4's request or stop 3's own eviction
      setting_text = spec_probe_delay(setting, int'(holder), int'(reader));
      start = now;
      void'(env::issue(agent_at(holder), OP_LOAD, env::same_set(addr, CFG.WAYS)));
      cycles(offset);
      if (reader_evicts) begin
        void'(env::issue(agent_at(reader), OP_LOAD, env::same_set(addr, 2 * CFG.WAYS)));
      end else begin
        void'(env::issue(agent_at(asker), write ? OP_STORE : OP_LOAD, addr));
      end
      wait_all_for(addr);
      quiesce();
      spec_probe_plain();

      collect = request_sent(holder, addr, REQ_COLLECT, start);
      asked = request_sent(asker, addr, write ? REQ_GETM : REQ_GETS, start);
      asked = asked != 0 ? request_at(asked, addr, asker, holder) : 0;
      finished = last_take(holder, addr, start);
      if (collect != 0) collects++;
      if (token_sends(reader, holder, addr, start) != 0 ||
          token_sends(reader, asker, addr, start) != 0) begin
        token_answers++;
        if (reader_evicts) reader_answers++;
      end

      // With both copies evicted and nobody asking, the line ends at home
      if (reader_evicts && (env::mon_hold(home, addr) != int'(TokensPerLine) ||
                            !env::mon_prio(home, addr))) begin
        env::fail($sformatf("collect token snoop, round %0d: memory stop %0d holds %0d tokens",
                            round, home, env::mon_hold(home, addr)));
        env::dump_events(addr);
      end

      // The evicted line is gone from stop 0 whatever the order
      if (env::mon_hold(holder, addr) != 0 || env::mon_prio(holder, addr)) begin
        env::fail($sformatf("collect token snoop, round %0d: stop 0 still holds %0d tokens", round,
                            env::mon_hold(holder, addr)));
        env::dump_events(addr);
      end

      // A request that met the outstanding COLLECT is recorded, and the
      // COLLECT sends everything to it on completion
      order = "request before the COLLECT or after it completed";
      if (reader_evicts) order = "both evicted";
      if (!reader_evicts && collect != 0 && asked != 0 && asked > collect && (finished == 0 || asked < finished)) begin
        order = "request met the outstanding COLLECT";
        met++;
        if (!env::mon_prio(asker, addr) || env::mon_hold(asker, addr) != int'(TokensPerLine)) begin
          env::fail($sformatf(
                    "collect token snoop, round %0d: stop 4 holds %0d tokens%s after its request met the COLLECT, expected all 16",
                    round, env::mon_hold(asker, addr), env::mon_prio(asker, addr) ? " with P" : ""));
          env::dump_events(addr);
        end
      end
      if (write) expect_writer(addr, asker, "collect token snoop");
      $display("collect token snoop, home %0d ring %0d, %s, offset %0d, %s: %s", home, ring,
               setting_text, offset, kind_text, order);

      // Stop 1 sees the latest store
      run(agent_at(loader), OP_LOAD, addr, result);
    end
    $display(
        "collect token snoop, %s: %0d COLLECTs, %0d requests met one, %0d rounds with a token answer from stop 3 (%0d with its own eviction), %0d not built",
        spec_probe_text(setting), collects, met, token_answers, reader_answers, skipped);
    if (met == 0) env::fail("collect token snoop: no request met an outstanding COLLECT");
    if (collects == 0) env::fail("collect token snoop: no eviction took the COLLECT route");
    if (token_answers == 0) env::fail("collect token snoop: stop 3 never answered with tokens");
    if (reader_answers == 0) begin
      env::fail("collect token snoop: stop 3 never answered the COLLECT while evicting");
    end
  endtask

  initial begin
    int unsigned setting;
    wait (test_go);
    if (test_name == "spec_collect_token_snoop") begin
      test_matched = 1'b1;
      if (!$value$plusargs("probe_setting=%d", setting)) setting = 0;
      test_spec_collect_token_snoop(setting % ProbeSettings);
      test_ran = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Dirty line read through the victim buffer
  // ---------------------------------------------------------------------------
  // Data messages with P that an agent sent clean while a store had not yet reached memory
  function automatic int clean_prio_sends(line_addr_t addr, longint unsigned stores[$]);
    int count = 0;
    foreach (events[index]) begin
      if (events[index].kind == EV_DATA && events[index].addr == addr && events[index].prio &&
          !events[index].dirty && stop_kind(events[index].stop) == STOP_AGENT) begin
        foreach (stores[store]) begin
          bit written = 1'b0;
          if (stores[store] >= events[index].cycle) continue;
          foreach (events[later]) begin
            if (events[later].kind == EV_TAKE && events[later].stop == home_stop(addr) &&
                events[later].addr == addr && events[later].cycle > stores[store] &&
                events[later].cycle < events[index].cycle) begin
              written = 1'b1;
            end
          end
          if (!written) begin
            count++;
            break;
          end
        end
      end
    end
    return count;
  endfunction

  // Stop 0 holds a line with all 16 tokens, written by its L1, and seven more
  // lines of its set. It stores once more, with the L1 keeping the line or
  // writing it back at once (+variant 2 and 3), and a load of an eighth line
  // of the set evicts the line 0 or 8 cycles after the store. Stop 4 or stop 1
  // reads (+variant 0 and 2) or writes the line 6 cycles before to 14 cycles
  // after the eviction, so its data answer is read from the array, from the
  // victim buffer or from the victim entry. The line then goes home, and a
  // third agent loads it from memory. Memory has not seen a store of this
  // round before that, so a data message with P that an agent sends must be
  // dirty until memory has taken the line after the latest store.
  task automatic test_spec_victim_dirty_read(bit write_back, bit write);
    int unsigned holder = 0;
    int unsigned gaps[2] = '{0, 8};
    int tag_answers = 0;
    int entry_answers = 0;
    need_agents(4);
    for (int unsigned round = 0; round < 2 * 21; round++) begin
      int offset = int'(round % 21) - 6;
      int unsigned gap = gaps[round / 21];
      int unsigned asker = round % 2 == 0 ? 4 : 1;
      int unsigned loader = asker == 4 ? 1 : 3;
      int unsigned ring = (round / 2) % CFG.RING_COUNT;
      line_addr_t addr = env::line_at(ring, (round / 4) % 2, 900 + round);
      int unsigned home = home_stop(addr);
      result_t result;
      longint unsigned start;
      event_t answer;
      int sends;
      int clean;
      int unsigned store_ticket;
      int unsigned ask_ticket;
      longint unsigned stores[$];
      string what;
      string order;

      // Stop 0 owns the line and seven more of its set
      spec_restart();
      run(agent_at(holder), OP_STORE, addr, result);
      stores.delete();
      stores.push_back(result.done_cycle);
      for (int unsigned way = 1; way < CFG.WAYS; way++) begin
        void'(env::issue(agent_at(holder), OP_LOAD, env::same_set(addr, way)));
      end
      wait_all();
      quiesce();
      if (env::mon_hold(holder, addr) != int'(TokensPerLine)) begin
        env::fail($sformatf("victim dirty read, round %0d: stop 0 holds %0d tokens", round,
                            env::mon_hold(holder, addr)));
        continue;
      end

      // Store, eviction and the other agent's request
      start = now;
      store_ticket = env::issue(agent_at(holder), OP_STORE, addr);
      if (write_back) void'(env::issue(agent_at(holder), OP_EVICT, addr));
      if (offset < 0) begin
        cycles(gap);
        ask_ticket = env::issue(agent_at(asker), write ? OP_STORE : OP_LOAD, addr);
        cycles(-offset);
        void'(env::issue(agent_at(holder), OP_LOAD, env::same_set(addr, CFG.WAYS)));
      end else begin
        cycles(gap);
        void'(env::issue(agent_at(holder), OP_LOAD, env::same_set(addr, CFG.WAYS)));
        cycles(offset);
        ask_ticket = env::issue(agent_at(asker), write ? OP_STORE : OP_LOAD, addr);
      end
      wait_all_for(addr);
      quiesce();
      stores.push_back(results[store_ticket].done_cycle);
      if (write) stores.push_back(results[ask_ticket].done_cycle);

      sends = sends_since(holder, addr, start, answer);
      order = "other";
      if (sends != 0 && answer.kind == EV_DATA && answer.dest == asker && !answer.prio) begin
        order = "read answered from the tags";
        tag_answers++;
      end else if (sends != 0 && answer.kind == EV_DATA && answer.dest == asker) begin
        order = "answered with P";
        entry_answers++;
      end
      what = $sformatf("victim dirty read, home %0d ring %0d, %s, store gap %0d, offset %0d, %s",
                       home, ring, write_back ? "written back" : "L1 copy", gap, offset,
                       write ? "write" : "read");
      $display("%s: %s", what, order);

      // Home, then a load from memory
      spec_send_home(addr, what);
      clean = clean_prio_sends(addr, stores);
      if (clean != 0) begin
        env::fail($sformatf("%s: %0d data messages with P left an agent clean", what, clean));
        env::dump_events(addr);
      end
      events.delete();
      run(agent_at(loader), OP_LOAD, addr, result);
      env::expect_send(home, addr, loader, EV_DATA, TokensPerLine, 1'b1, what);
    end
    $display("victim dirty read, %s, %s: %0d reads answered from the tags, %0d answers with P",
             write_back ? "written back" : "L1 copy", write ? "writes" : "reads", tag_answers,
             entry_answers);
    if (!write && tag_answers == 0) env::fail("victim dirty read: no read was answered from the tags");
  endtask

  initial begin
    int unsigned variant;
    wait (test_go);
    if (test_name == "spec_victim_dirty_read") begin
      test_matched = 1'b1;
      if (!$value$plusargs("variant=%d", variant)) variant = 0;
      test_spec_victim_dirty_read(variant / 2 % 2 != 0, variant % 2 != 0);
      test_ran = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Three error kinds in two cycles
  // ---------------------------------------------------------------------------
  // Memory stops place malformed messages so that they reach one agent stop in
  // two consecutive cycles. Token counts out of range and P on the token
  // subring are removed by the first agent stop downstream of the memory
  // stop, so they come from the nearest memory stop upstream on that ring. A
  // well-formed data message with P passes every agent without a requestor
  // and is removed only at its fdest, so on the other ring it can come from
  // further away. The expected capture follows the register chapter's rule
  // for errors found in one cycle: lowest unit (ring 0 stop, then ring 1
  // stop), then lowest kind bit, then ring 0 and the token subring first.
  typedef struct {
    bit data;
    int unsigned ring;
    int unsigned cycle;
    int unsigned tokens;
    bit prio;
    error_kind_e kind;
    line_addr_t addr;
    int unsigned from;
  } planned_error_t;

  int unsigned spec_error_lines;

  function automatic planned_error_t spec_error(bit data, int unsigned ring, int unsigned cycle,
                                                error_kind_e kind, int unsigned variant);
    planned_error_t planned;
    planned.data = data;
    planned.ring = ring;
    planned.cycle = cycle;
    planned.kind = kind;
    planned.prio = kind != ERR_TOKEN_COUNT;
    case (kind)
      ERR_TOKEN_COUNT: planned.tokens = variant % 2 == 0 ? 0 : 17 + variant % 15;
      ERR_PRIO_ON_TOKEN_RING: planned.tokens = 1 + variant % 16;
      default: planned.tokens = variant % 2 == 0 ? TokensPerLine : 1 + variant % 16;
    endcase
    planned.addr = env::line_at(ring, spec_error_lines % 2, 6000 + 7 * spec_error_lines) |
        (line_addr_t'(2'(spec_error_lines)) << 32);
    spec_error_lines++;
    return planned;
  endfunction

  // Unit of the register chapter's table that finds a ring message error
  function automatic int unsigned error_unit(planned_error_t planned);
    return planned.ring == 0 ? 0 : 2;
  endfunction

  function automatic bit captured_before(planned_error_t a, planned_error_t b);
    if (a.cycle != b.cycle) return a.cycle < b.cycle;
    if (error_unit(a) != error_unit(b)) return error_unit(a) < error_unit(b);
    if (a.kind != b.kind) return a.kind < b.kind;
    if (a.ring != b.ring) return a.ring < b.ring;
    return !a.data && b.data;
  endfunction

  task automatic spec_error_case(int unsigned target, planned_error_t plan[$], logic [31:0] mask,
                                 string what);
    int unsigned latest = 0;
    int unsigned first = 0;
    logic [31:0] status = '0;
    logic [31:0] value;
    longint unsigned arrival[$];
    longint unsigned earliest = '1;
    line_addr_t captured;
    bit irq_on;
    what = $sformatf("three kinds at stop %0d, %s", target, what);

    // Placement: each message leaves its memory stop so that it reaches the
    // target in its planned cycle
    foreach (plan[index]) begin
      plan[index].from = feeder(target, plan[index].ring);
      if (hops(plan[index].ring, plan[index].from, target) > latest) begin
        latest = hops(plan[index].ring, plan[index].from, target);
      end
      poison_line(plan[index].addr);
      status |= kind_bit(plan[index].kind);
      if (captured_before(plan[index], plan[first])) first = index;
    end
    irq_on = (status & ~mask) != '0;
    reg_write(target, RegErrMask, mask);
    irq_expected = irq_on ? MaxStops'(1) << target : '0;
    events.delete();
    for (int unsigned step = 0; step <= latest + 1; step++) begin
      @(posedge clk_i);
      #1;
      for (int unsigned ring = 0; ring < 2; ring++) begin
        foreach (plan[index]) begin
          if (plan[index].ring == ring &&
              latest - hops(ring, plan[index].from, target) + plan[index].cycle == step) begin
            if (plan[index].data) begin
              inject_data_q[plan[index].from].push_back(data_msg(
                  plan[index].addr, plan[index].tokens, plan[index].prio, 1'b0, target, target));
            end else begin
              inject_tok_q[plan[index].from].push_back(token_msg(
                  plan[index].addr, plan[index].tokens, plan[index].prio, target, target));
            end
          end
        end
      end
    end
    quiesce();

    // The messages reached the target as planned
    foreach (plan[index]) begin
      longint unsigned sent = 0;
      foreach (events[event_index]) begin
        if (events[event_index].stop == plan[index].from &&
            events[event_index].addr == plan[index].addr &&
            events[event_index].kind == (plan[index].data ? EV_DATA : EV_TOK)) begin
          sent = events[event_index].cycle;
        end
      end
      arrival.push_back(sent + 64'(hops(plan[index].ring, plan[index].from, target)) - 1);
      if (sent != 0 && arrival[index] < earliest) earliest = arrival[index];
      if (sent == 0) env::fail($sformatf("%s: line %h was never placed", what, plan[index].addr));
    end
    foreach (plan[index]) begin
      if (arrival[index] - earliest != 64'(plan[index].cycle)) begin
        env::fail($sformatf("%s: line %h reached stop %0d in cycle %0d, planned %0d", what,
                            plan[index].addr, target, arrival[index] - earliest, plan[index].cycle));
      end
    end

    // Every kind recorded, the first cycle's winner captured
    expect_reg(target, RegErrStatus, '1, status, {what, ": ERR_STATUS"});
    expect_reg(target, RegErrCapture, 32'h8000_000f, 32'h8000_0000 | 32'(plan[first].kind), {
               what, ": ERR_CAPTURE"});
    reg_read(target, RegErrAddrLo, value);
    captured[31:0] = value;
    reg_read(target, RegErrAddrHi, value);
    captured = {value[1:0], captured[31:0]};
    if (captured != plan[first].addr) begin
      env::fail($sformatf("%s: captured line %h, expected %h (%s on ring %0d, %s subring)", what,
                          captured, plan[first].addr, plan[first].kind.name(), plan[first].ring,
                          plan[first].data ? "data" : "token"));
    end
    for (int unsigned agent = 0; agent < agents; agent++) begin
      if (agent_stop(agent) != target) begin
        expect_reg(agent_stop(agent), RegErrStatus, '1, '0, {what, ": ERR_STATUS elsewhere"});
      end
    end

    // irq_o as the mask says, then with every kind masked and none
    expect_irq(target, irq_on, {"with the planned mask, ", what});
    irq_expected = MaxStops'(1) << target;
    reg_write(target, RegErrMask, ErrKindBits);
    expect_irq(target, 1'b0, {"with every kind masked, ", what});
    reg_write(target, RegErrMask, '0);
    expect_irq(target, 1'b1, {"with no kind masked, ", what});
    reg_write(target, RegErrStatus, status);
    expect_irq(target, 1'b0, {"after the clear, ", what});
    expect_reg(target, RegErrStatus, '1, '0, {what, ": ERR_STATUS after the clear"});
    expect_reg(target, RegErrCapture, '1, '0, {what, ": ERR_CAPTURE after the clear"});
    irq_expected = '0;
    $display("%s: status %h, captured %s of line %h", what, status, plan[first].kind.name(),
             plan[first].addr);
  endtask

  task automatic test_spec_err_three_kinds();
    logic [31:0] masks[8] = '{32'h0, 32'h7, 32'h1, 32'h6, 32'h2, 32'h5, 32'h4, 32'h3};
    int unsigned cases = 0;
    errors_begin();
    spec_error_lines = 0;

    // One ring: P on the token subring in one cycle, P at its fdest in one,
    // a count out of range in one of the two places left
    for (int unsigned ring = 0; ring < CFG.RING_COUNT; ring++) begin
      int unsigned target = env::next_agent(32'(CFG.MEM_STOP_ID[0]), ring);
      for (int unsigned arrangement = 0; arrangement < 8; arrangement++) begin
        int unsigned token_cycle = arrangement % 2;
        int unsigned data_cycle = (arrangement / 2) % 2;
        bit count_on_data = arrangement / 4 != 0;
        planned_error_t plan[$];
        plan.push_back(spec_error(1'b0, ring, token_cycle, ERR_PRIO_ON_TOKEN_RING, cases));
        plan.push_back(spec_error(1'b1, ring, data_cycle, ERR_PRIO_RETURN, cases));
        plan.push_back(spec_error(count_on_data, ring,
                                  count_on_data ? 1 - data_cycle : 1 - token_cycle,
                                  ERR_TOKEN_COUNT, cases));
        spec_error_case(target, plan, masks[cases % 8], $sformatf(
                        "ring %0d, P on tokens in %0d, P at fdest in %0d, count on %s",
                        ring, token_cycle, data_cycle, count_on_data ? "data" : "tokens"));
        cases++;
      end

      // Counts out of range on both subrings in one cycle: the token one is captured
      begin
        planned_error_t plan[$];
        plan.push_back(spec_error(1'b1, ring, 0, ERR_TOKEN_COUNT, cases));
        plan.push_back(spec_error(1'b0, ring, 0, ERR_TOKEN_COUNT, cases + 1));
        plan.push_back(spec_error(1'b0, ring, 1, ERR_PRIO_ON_TOKEN_RING, cases));
        plan.push_back(spec_error(1'b1, ring, 1, ERR_PRIO_RETURN, cases));
        spec_error_case(target, plan, masks[cases % 8], $sformatf(
                        "ring %0d, counts on both subrings in one cycle", ring));
        cases++;
      end
    end

    // Both rings: the stop first on one ring also gets P at its fdest over the other
    if (CFG.RING_COUNT == 2) begin
      for (int unsigned ring = 0; ring < 2; ring++) begin
        int unsigned target = env::next_agent(32'(CFG.MEM_STOP_ID[0]), ring);
        for (int unsigned arrangement = 0; arrangement < 4; arrangement++) begin
          int unsigned other_cycle = arrangement % 2;
          int unsigned token_cycle = arrangement / 2;
          planned_error_t plan[$];
          plan.push_back(spec_error(1'b1, 1 - ring, other_cycle, ERR_PRIO_RETURN, cases));
          plan.push_back(spec_error(1'b0, ring, token_cycle, ERR_TOKEN_COUNT, cases));
          plan.push_back(spec_error(1'b0, ring, 1 - token_cycle, ERR_PRIO_ON_TOKEN_RING, cases));
          plan.push_back(spec_error(1'b1, ring, 1 - other_cycle, ERR_PRIO_RETURN, cases + 1));
          spec_error_case(target, plan, masks[cases % 8], $sformatf(
                          "P at fdest on ring %0d in %0d, count on ring %0d tokens in %0d",
                          1 - ring, other_cycle, ring, token_cycle));
          cases++;
        end
      end
    end

    serve_after(env::next_agent(32'(CFG.MEM_STOP_ID[0]), 0), "three kinds");
    errors_end();
  endtask

  initial begin
    wait (test_go);
    if (test_name == "spec_err_three_kinds") begin
      test_matched = 1'b1;
      test_spec_err_three_kinds();
      test_ran = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // A request held behind its line group's data answers
  // ---------------------------------------------------------------------------
  // Stop 0 holds six lines of one line group (line address bits 5 to 1) with
  // all 16 tokens, and the memory stops fill every data slot they can. Stops
  // 1, 3 and 4 read all six lines, so stop 0 queues 18 data answers that
  // leave about one per revolution, and 0 to 40 cycles later stop 0 reads a
  // seventh line of the group. Its GETS may wait behind the answers, but it
  // must leave at most 2N cycles after the last answer of the group that left
  // before it. Only answers that leave more than the hit latency after the
  // read was accepted count, because the miss may not be ready before that.
  task automatic test_spec_hold_behind_stream();
    int unsigned holder = 0;
    int unsigned readers[3] = '{1, 3, 4};
    int unsigned bound = 2 * Stops;
    int unsigned held_rounds = 0;
    int unsigned longest = 0;
    need_agents(4);
    for (int unsigned round = 0; round < 11; round++) begin
      int unsigned offset = 4 * round;
      int unsigned ring = round % CFG.RING_COUNT;
      line_addr_t addr = env::line_at(ring, 0, 1200 + 8 * round);
      line_addr_t lines[$];
      int unsigned ticket;
      longint unsigned sent;
      longint unsigned last_data = 0;
      int unsigned ahead = 0;
      int unsigned waited;

      // Stop 0 owns the six lines, written back to its L2
      spec_restart();
      for (int unsigned index = 1; index <= 6; index++) begin
        lines.push_back(addr + line_addr_t'(64 * index));
        void'(env::issue(agent_at(holder), OP_STORE, lines[index-1]));
      end
      wait_all();
      foreach (lines[index]) void'(env::issue(agent_at(holder), OP_EVICT, lines[index]));
      wait_all();
      quiesce();

      // The reads under full load, then stop 0's own read
      filler_start(1'b1);
      events.delete();
      foreach (readers[reader]) begin
        foreach (lines[index]) void'(env::issue(agent_at(readers[reader]), OP_LOAD, lines[index]));
      end
      cycles(offset);
      ticket = env::issue(agent_at(holder), OP_LOAD, addr);
      wait_all_for(addr);
      filler_on = 1'b0;
      quiesce();

      // The wait behind the group's answers
      sent = request_sent(holder, addr, REQ_GETS, 0);
      if (sent == 0) begin
        env::fail($sformatf("hold behind stream, offset %0d: stop 0 sent no GETS", offset));
        continue;
      end
      foreach (events[index]) begin
        if (events[index].kind == EV_DATA && events[index].stop == holder &&
            events[index].ring == ring && events[index].addr[5:1] == addr[5:1] &&
            events[index].cycle <= sent) begin
          if (events[index].cycle > last_data) last_data = events[index].cycle;
          if (events[index].cycle > results[ticket].accept_cycle + 64'(HitLatency)) ahead++;
        end
      end
      waited = int'(sent - results[ticket].accept_cycle);
      if (ahead != 0) held_rounds++;
      if (waited > longest) longest = waited;
      $display(
          "hold behind stream, ring %0d, offset %0d: GETS %0d cycles after acceptance, behind %0d answers of its group, %0d cycles after the last",
          ring, offset, waited, ahead, last_data != 0 ? int'(sent - last_data) : -1);
      if (ahead != 0 && sent - last_data > 64'(bound)) begin
        env::fail($sformatf(
                  "hold behind stream, offset %0d: GETS left %0d cycles after the group's last answer, bound %0d",
                  offset, sent - last_data, bound));
        env::dump_events(addr);
      end
    end
    $display("hold behind stream: %0d rounds held behind the group's answers, longest wait %0d",
             held_rounds, longest);
    if (held_rounds == 0) env::fail("hold behind stream: no GETS left behind a data answer");
  endtask

  initial begin
    wait (test_go);
    if (test_name == "spec_hold_behind_stream") begin
      test_matched = 1'b1;
      test_spec_hold_behind_stream();
      test_ran = 1'b1;
    end
  end
