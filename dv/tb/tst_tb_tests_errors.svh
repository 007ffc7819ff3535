  // ---------------------------------------------------------------------------
  // Error kinds of the register block
  // ---------------------------------------------------------------------------
  localparam logic [31:0] ErrKindBits = 32'((1 << ErrorKinds) - 1);
  localparam longint unsigned ErrWaitLimit = 2000;

  bit irq_watch;
  bit irq_misfired;
  logic [MaxStops-1:0] irq_expected;
  int unsigned serve_count;

  // While a case runs, only the stop it names may raise irq_o
  always @(posedge clk_i) begin
    if (rst_no && irq_watch && !irq_misfired && (irq_i & ~irq_expected) != '0) begin
      env::fail($sformatf("irq_o high at stops %b, expected at most %b", irq_i, irq_expected));
      irq_misfired = 1'b1;
    end
  end

  task automatic errors_begin();
    irq_allowed  = 1'b1;
    irq_watch    = 1'b1;
    irq_misfired = 1'b0;
    irq_expected = '0;
  endtask

  task automatic errors_end();
    irq_watch = 1'b0;
    irq_allowed = 1'b0;
  endtask

  function automatic line_addr_t err_line(int unsigned ring, int unsigned home, int unsigned index,
                                          int unsigned high);
    return env::line_at(ring, home, 5000 + 9 * index) | (line_addr_t'(high) << 32);
  endfunction

  // The memory stop fewest hops upstream of a stop
  function automatic int unsigned feeder(int unsigned stop, int unsigned ring);
    int unsigned best = 32'(CFG.MEM_STOP_ID[0]);
    int unsigned other = 32'(CFG.MEM_STOP_ID[1]);
    if (hops(ring, other, stop) < hops(ring, best, stop)) best = other;
    return best;
  endfunction

  function automatic int unsigned other_agent(int unsigned stop);
    return agent_stop((agent_at(stop) + 1) % agents);
  endfunction

  function automatic ring_tok_t token_msg(line_addr_t addr, int unsigned tokens, bit prio,
                                          int unsigned dest, int unsigned fdest);
    ring_tok_t msg = '0;
    msg.addr = addr;
    msg.tokens = token_count_t'(tokens);
    msg.prio = prio;
    msg.dest = stop_id_t'(dest);
    msg.fdest = stop_id_t'(fdest);
    return msg;
  endfunction

  function automatic ring_data_t data_msg(line_addr_t addr, int unsigned tokens, bit prio,
                                          bit dirty, int unsigned dest, int unsigned fdest);
    ring_data_t msg = '0;
    msg.addr = addr;
    msg.tokens = token_count_t'(tokens);
    msg.prio = prio;
    msg.dirty = dirty;
    msg.dest = stop_id_t'(dest);
    msg.fdest = stop_id_t'(fdest);
    msg.data = env::ref_value(addr);
    return msg;
  endfunction

  function automatic void poison_line(line_addr_t addr);
    poison[addr]  = 1'b1;
    touched[addr] = 1'b1;
  endfunction

  function automatic void plant_line(line_addr_t addr);
    planted[addr] = 1'b1;
    touched[addr] = 1'b1;
  endfunction

  function automatic logic [31:0] kind_bit(error_kind_e kind);
    return 32'(1) << kind;
  endfunction

  task automatic expect_irq(int unsigned stop, bit level, string what);
    cycles(2);
    if (irq_i[stop] !== level) begin
      env::fail($sformatf("stop %0d: irq_o is %b %s, expected %b", stop, irq_i[stop], what, level));
    end
  endtask

  // Registers of one recorded error, its masking and its clear. With masked
  // set, ERR_MASK already masks the kind.
  task automatic expect_error(int unsigned stop, error_kind_e kind, line_addr_t addr, bit masked,
                              string what);
    logic [31:0] status;
    logic [31:0] capture;
    logic [31:0] low;
    logic [31:0] high;
    line_addr_t captured;
    string label = $sformatf("%s, %s", what, kind.name());

    for (int unsigned agent = 0; agent < agents; agent++) begin
      int unsigned at = agent_stop(agent);
      if (at != stop) begin
        expect_reg(at, RegErrStatus, '1, '0, {label, ": ERR_STATUS of a stop without the error"});
        expect_reg(at, RegErrCapture, '1, '0, {label, ": ERR_CAPTURE of a stop without the error"});
        if (irq_i[at] !== 1'b0) env::fail($sformatf("%s: irq_o high at stop %0d", label, at));
      end
    end

    reg_read(stop, RegErrStatus, status);
    env::compare_reg(stop, RegErrStatus, status, '1, kind_bit(kind), {label, ": ERR_STATUS"});
    reg_read(stop, RegErrCapture, capture);
    env::compare_reg(stop, RegErrCapture, capture, 32'h8000_000f, 32'h8000_0000 | 32'(kind), {
                     label, ": ERR_CAPTURE"});
    reg_read(stop, RegErrAddrLo, low);
    reg_read(stop, RegErrAddrHi, high);
    captured = {high[1:0], low};
    if (captured != addr) begin
      env::fail($sformatf("%s: stop %0d captured line %h, expected %h", label, stop, captured, addr
                ));
    end

    // Masking
    irq_expected = MaxStops'(1) << stop;
    if (masked) begin
      expect_irq(stop, 1'b0, {"with the error masked, ", label});
    end else begin
      expect_irq(stop, 1'b1, {"with the error pending, ", label});
      reg_write(stop, RegErrMask, kind_bit(kind));
      expect_irq(stop, 1'b0, {"with the error masked, ", label});
    end
    expect_reg(stop, RegErrStatus, '1, kind_bit(kind), {label, ": ERR_STATUS while masked"});
    reg_write(stop, RegErrMask, ErrKindBits & ~kind_bit(kind));
    expect_irq(stop, 1'b1, {"with the other kinds masked, ", label});
    reg_write(stop, RegErrMask, '0);

    // Writing ones to the other bits leaves it, its own bit clears it
    reg_write(stop, RegErrStatus, ErrKindBits & ~kind_bit(kind));
    expect_irq(stop, 1'b1, {"after clearing other bits, ", label});
    expect_reg(stop, RegErrStatus, '1, kind_bit(kind), {label, ": ERR_STATUS after clearing others"
               });
    reg_write(stop, RegErrStatus, kind_bit(kind));
    expect_irq(stop, 1'b0, {"after the clear, ", label});
    expect_reg(stop, RegErrStatus, '1, '0, {label, ": ERR_STATUS after the clear"});
    expect_reg(stop, RegErrCapture, '1, '0, {label, ": ERR_CAPTURE after the clear"});
    expect_reg(stop, RegErrAddrLo, '1, '0, {label, ": ERR_ADDR_LO after the clear"});
    expect_reg(stop, RegErrAddrHi, '1, '0, {label, ": ERR_ADDR_HI after the clear"});
    irq_expected = '0;
    $display("%s: recorded at stop %0d, line %h captured", label, stop, captured);
  endtask

  task automatic expect_no_error(string what);
    for (int unsigned agent = 0; agent < agents; agent++) begin
      expect_reg(agent_stop(agent), RegErrStatus, '1, '0, {what, ": ERR_STATUS"});
    end
  endtask

  // A store, a writeback and a load of a fresh line, then a load elsewhere
  task automatic serve_after(int unsigned stop, string what);
    line_addr_t addr = env::line_at(serve_count % 2, serve_count / 2 % 2, 7000 + 9 * serve_count);
    result_t result;
    serve_count++;
    run(agent_at(stop), OP_STORE, addr, result);
    env::expect_result(result, 1'b1, CORE_READ_UNIQUE, GRANT_UNIQUE, {what, ": store after"});
    run(agent_at(stop), OP_EVICT, addr, result);
    run(agent_at(stop), OP_LOAD, addr, result);
    env::expect_result(result, 1'b1, CORE_READ_SHARED, CFG.EXCLUSIVE_GRANT ? GRANT_UNIQUE :
                       GRANT_SHARED, {what, ": load after"});
    if (agents > 1) run(agent_at(other_agent(stop)), OP_LOAD, addr, result);
    quiesce();
  endtask

  // The stop gives the whole line away and takes it back, which shows that it
  // held exactly 16 tokens and the latest data
  task automatic prove_line(int unsigned stop, line_addr_t addr, string what);
    result_t result;
    if (agents > 1) begin
      run(agent_at(other_agent(stop)), OP_STORE, addr, result);
      run(agent_at(stop), OP_LOAD, addr, result);
      quiesce();
      return;
    end
    for (int unsigned way = 1; way <= 3 * CFG.WAYS; way++) begin
      run(agent_at(stop), OP_LOAD, env::same_set(addr, way), result);
      quiesce();
      if (env::mon_hold(home_stop(addr), addr) == int'(TokensPerLine)) break;
    end
    if (env::mon_hold(home_stop(addr), addr) != int'(TokensPerLine)) begin
      env::fail($sformatf("%s: line %h never went home", what, addr));
    end
    run(agent_at(stop), OP_LOAD, addr, result);
    quiesce();
  endtask

  // First event of a kind for a line from a stop at or after a cycle, waited for
  task automatic wait_event(ev_kind_e kind, int unsigned stop, line_addr_t addr,
                            longint unsigned after, string what, output longint unsigned cycle);
    longint unsigned start = now;
    cycle = 0;
    forever begin
      foreach (events[index]) begin
        if (events[index].kind == kind && events[index].stop == stop &&
            events[index].addr == addr && events[index].cycle >= after) begin
          cycle = events[index].cycle;
          return;
        end
      end
      if (now - start > ErrWaitLimit) begin
        env::fail($sformatf("%s: no %s from stop %0d for line %h", what, kind.name(), stop, addr));
        return;
      end
      @(posedge clk_i);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Token counts out of range
  // ---------------------------------------------------------------------------
  // Each message goes to an agent beyond the first one downstream of the
  // memory stop that sends it, and the first agent must remove and record it.
  task automatic ring_format_case(int unsigned index, bit data, int unsigned tokens, bit prio,
                                  bit dirty, int unsigned high, error_kind_e kind);
    int unsigned ring = index % CFG.RING_COUNT;
    int unsigned from = 32'(CFG.MEM_STOP_ID[index/2%2]);
    line_addr_t addr = err_line(ring, index % 2, index, high);
    int unsigned first = env::next_agent(from, ring_of(addr));
    int unsigned far = env::next_agent(first, ring_of(addr));
    string what = $sformatf("%s message, %0d tokens, P %0d", data ? "data" : "token", tokens, prio);
    poison_line(addr);
    irq_expected = MaxStops'(1) << first;
    if (data) inject_data_q[from].push_back(data_msg(addr, tokens, prio, dirty, far, far));
    else inject_tok_q[from].push_back(token_msg(addr, tokens, prio, far, far));
    quiesce();
    expect_error(first, kind, addr, 1'b0, what);
    serve_after(first, what);
  endtask

  task automatic test_err_token_count();
    errors_begin();
    ring_format_case(0, 1'b0, 17, 1'b0, 1'b0, 0, ERR_TOKEN_COUNT);
    ring_format_case(1, 1'b0, 31, 1'b1, 1'b0, 1, ERR_TOKEN_COUNT);
    ring_format_case(2, 1'b0, 18 + env::urange(13), 1'b0, 1'b0, 2, ERR_TOKEN_COUNT);
    ring_format_case(3, 1'b0, 16, 1'b1, 1'b0, 3, ERR_PRIO_ON_TOKEN_RING);
    ring_format_case(4, 1'b1, 17, 1'b1, 1'b1, 0, ERR_TOKEN_COUNT);
    ring_format_case(5, 1'b1, 31, 1'b0, 1'b0, 2, ERR_TOKEN_COUNT);
    ring_format_case(8, 1'b0, 0, 1'b1, 1'b0, 3, ERR_TOKEN_COUNT);
    errors_end();
  endtask

  task automatic test_err_data_no_tokens();
    errors_begin();
    ring_format_case(6, 1'b1, 0, 1'b0, 1'b0, 1, ERR_TOKEN_COUNT);
    ring_format_case(7, 1'b1, 0, 1'b0, 1'b1, 0, ERR_TOKEN_COUNT);
    ring_format_case(9, 1'b1, 0, 1'b1, 1'b1, 2, ERR_TOKEN_COUNT);
    errors_end();
  endtask

  // ---------------------------------------------------------------------------
  // Capture of the first error, and a kind masked before it happens
  // ---------------------------------------------------------------------------
  task automatic test_err_capture();
    int unsigned from = 32'(CFG.MEM_STOP_ID[0]);
    line_addr_t first_addr = err_line(0, 0, 10, 1);
    line_addr_t second_addr = err_line(0, 0, 11, 2);
    line_addr_t masked_addr = err_line(0, 0, 12, 3);
    int unsigned stop = env::next_agent(from, ring_of(first_addr));
    errors_begin();
    poison_line(first_addr);
    poison_line(second_addr);
    poison_line(masked_addr);
    irq_expected = MaxStops'(1) << stop;

    // Two kinds in turn: the capture keeps the first until the status is all clear
    inject_tok_q[from].push_back(token_msg(first_addr, 20, 1'b0, stop, stop));
    quiesce();
    inject_tok_q[from].push_back(token_msg(second_addr, 4, 1'b1, stop, stop));
    quiesce();
    expect_reg(stop, RegErrStatus, '1, kind_bit(ERR_TOKEN_COUNT) | kind_bit(ERR_PRIO_ON_TOKEN_RING),
               "two errors: ERR_STATUS");
    expect_reg(stop, RegErrCapture, 32'h8000_000f, 32'h8000_0000 | 32'(ERR_TOKEN_COUNT),
               "two errors: ERR_CAPTURE");
    expect_reg(stop, RegErrAddrLo, '1, first_addr[31:0], "two errors: ERR_ADDR_LO");
    expect_reg(stop, RegErrAddrHi, 32'h3, 32'(first_addr[33:32]), "two errors: ERR_ADDR_HI");
    expect_irq(stop, 1'b1, "with two errors pending");
    reg_write(stop, RegErrStatus, kind_bit(ERR_TOKEN_COUNT));
    expect_irq(stop, 1'b1, "with one of two errors cleared");
    expect_reg(stop, RegErrStatus, '1, kind_bit(ERR_PRIO_ON_TOKEN_RING),
               "one of two errors cleared: ERR_STATUS");
    expect_reg(stop, RegErrCapture, 32'h8000_000f, 32'h8000_0000 | 32'(ERR_TOKEN_COUNT),
               "one of two errors cleared: ERR_CAPTURE");
    expect_reg(stop, RegErrAddrLo, '1, first_addr[31:0], "one of two errors cleared: ERR_ADDR_LO");
    expect_reg(stop, RegErrAddrHi, 32'h3, 32'(first_addr[33:32]),
               "one of two errors cleared: ERR_ADDR_HI");
    reg_write(stop, RegErrStatus, kind_bit(ERR_PRIO_ON_TOKEN_RING));
    expect_irq(stop, 1'b0, "with both errors cleared");
    expect_reg(stop, RegErrStatus, '1, '0, "both errors cleared: ERR_STATUS");
    expect_reg(stop, RegErrCapture, '1, '0, "both errors cleared: ERR_CAPTURE");
    expect_reg(stop, RegErrAddrLo, '1, '0, "both errors cleared: ERR_ADDR_LO");
    serve_after(stop, "two errors");

    // Masked before it happens: recorded and captured, irq_o stays low
    irq_expected = '0;
    reg_write(stop, RegErrMask, kind_bit(ERR_TOKEN_COUNT));
    inject_tok_q[from].push_back(token_msg(masked_addr, 0, 1'b0, stop, stop));
    quiesce();
    expect_error(stop, ERR_TOKEN_COUNT, masked_addr, 1'b1, "masked first");
    serve_after(stop, "masked first");
    errors_end();
  endtask

  // ---------------------------------------------------------------------------
  // P at its fdest and not taken
  // ---------------------------------------------------------------------------
  task automatic test_err_prio_return();
    int unsigned ring_one = CFG.RING_COUNT - 1;
    line_addr_t addr;
    int unsigned from;
    int unsigned first;
    int unsigned far;
    int unsigned holder;
    errors_begin();

    // The whole line to an agent past the first one downstream
    addr = err_line(0, 0, 20, 0);
    from = feeder(agent_stop(0), ring_of(addr));
    first = env::next_agent(from, ring_of(addr));
    far = env::next_agent(first, ring_of(addr));
    poison_line(addr);
    irq_expected = MaxStops'(1) << far;
    inject_data_q[from].push_back(data_msg(addr, 16, 1'b1, 1'b0, far, far));
    quiesce();
    expect_error(far, ERR_PRIO_RETURN, addr, 1'b0, "P and 16 tokens");
    serve_after(far, "P and 16 tokens");

    // P as the only token, dirty, with dest short of fdest
    addr = err_line(ring_one, 1, 21, 2);
    from = 32'(CFG.MEM_STOP_ID[1]);
    first = env::next_agent(from, ring_of(addr));
    far = env::next_agent(first, ring_of(addr));
    poison_line(addr);
    irq_expected = MaxStops'(1) << far;
    inject_data_q[from].push_back(data_msg(addr, 1, 1'b1, 1'b1, first, far));
    quiesce();
    expect_error(far, ERR_PRIO_RETURN, addr, 1'b0, "P alone, dest short of fdest");
    serve_after(far, "P alone");

    // The fdest holds the line in its tags; the message must not reach them
    addr = err_line(0, 1, 22, 1);
    holder = agent_stop(agents - 1);
    from = feeder(holder, ring_of(addr));
    own_line(holder, addr, 1'b0);
    plant_line(addr);
    irq_expected = MaxStops'(1) << holder;
    inject_data_q[from].push_back(data_msg(addr, 3, 1'b1, 1'b0, holder, holder));
    quiesce();
    expect_error(holder, ERR_PRIO_RETURN, addr, 1'b0, "P to a holder without a miss");
    env::drop_extra_tokens(holder, addr, TokensPerLine);
    prove_line(holder, addr, "P to a holder");
    serve_after(holder, "P to a holder");

    // A return with P passes every agent: no error anywhere
    addr = err_line(ring_one, 0, 23, 0);
    from = home_stop(addr);
    poison_line(addr);
    inject_data_q[from].push_back(data_msg(addr, 16, 1'b1, 1'b1, from, from));
    quiesce();
    expect_no_error("return with P");
    errors_end();
  endtask

  // ---------------------------------------------------------------------------
  // More than 16 tokens
  // ---------------------------------------------------------------------------
  // Tokens follow memory's answer to a miss, so they reach it while it holds P
  task automatic test_err_overflow_miss();
    errors_begin();
    for (int unsigned round = 0; round < 2; round++) begin
      line_addr_t addr = err_line(round % CFG.RING_COUNT, round, 30 + round, round);
      int unsigned stop = agent_stop(round % agents);
      int unsigned home = home_stop(addr);
      op_e op = round == 0 ? OP_STORE : OP_LOAD;
      int unsigned ticket;
      longint unsigned answered;
      string what = $sformatf("tokens behind memory's answer to a %s",
                              round == 0 ? "store" : "load");
      plant_line(addr);
      irq_expected = MaxStops'(1) << stop;
      ticket = env::issue(agent_at(stop), op, addr);
      wait_event(EV_DATA, home, addr, 0, what, answered);
      inject_tok_q[home].push_back(token_msg(addr, 3, 1'b0, stop, stop));
      wait_ticket(ticket);
      quiesce();
      expect_error(stop, ERR_MERGE_OVERFLOW, addr, 1'b0, what);
      env::drop_extra_tokens(stop, addr, TokensPerLine);
      prove_line(stop, addr, what);
      serve_after(stop, what);
    end
    errors_end();
  endtask

  // Tokens sent to a store miss while memory's answer is still on its way.
  // Without P the miss does not take them, so they come back as returns.
  task automatic test_err_overflow_early();
    line_addr_t addr = err_line(0, 1, 32, 3);
    int unsigned stop = agent_stop(agents - 1);
    int unsigned from = feeder(stop, ring_of(addr));
    int unsigned ticket;
    longint unsigned sent;
    errors_begin();
    plant_line(addr);
    irq_expected = MaxStops'(1) << stop;
    ticket = env::issue(agent_at(stop), OP_STORE, addr);
    wait_event(EV_REQ, stop, addr, 0, "early tokens", sent);
    inject_tok_q[from].push_back(token_msg(addr, 2, 1'b0, stop, stop));
    inject_tok_q[from].push_back(token_msg(addr, 3, 1'b0, stop, stop));
    wait_ticket(ticket);
    quiesce();
    expect_error(stop, ERR_MERGE_OVERFLOW, addr, 1'b0, "early tokens");
    env::drop_extra_tokens(stop, addr, TokensPerLine);
    prove_line(stop, addr, "early tokens");
    serve_after(stop, "early tokens");
    errors_end();
  endtask

  // A return absorbed into a line that holds all 16 tokens. The first round
  // reaches the holder first, the others pass a stop without the line.
  task automatic test_err_overflow_return();
    errors_begin();
    for (int unsigned round = 0; round < 3; round++) begin
      line_addr_t addr = err_line(round % CFG.RING_COUNT, round % 2, 40 + round, round);
      int unsigned ring = ring_of(addr);
      int unsigned from = 32'(CFG.MEM_STOP_ID[round%2]);
      int unsigned stop = env::next_agent(from, ring);
      int unsigned home = home_stop(addr);
      string what = $sformatf("return absorbed past 16, round %0d", round);
      if (round != 0) stop = env::next_agent(stop, ring);
      own_line(stop, addr, 1'b0);
      plant_line(addr);
      irq_expected = MaxStops'(1) << stop;
      if (round == 2) inject_data_q[from].push_back(data_msg(addr, 4, 1'b0, 1'b0, home, home));
      else inject_tok_q[from].push_back(token_msg(addr, 4, 1'b0, home, home));
      quiesce();
      expect_error(stop, ERR_MERGE_OVERFLOW, addr, 1'b0, what);
      env::drop_extra_tokens(stop, addr, TokensPerLine);
      prove_line(stop, addr, what);
      serve_after(stop, what);
    end
    errors_end();
  endtask

  // ---------------------------------------------------------------------------
  // Unexpected messages
  // ---------------------------------------------------------------------------
  // A reader takes P with the line's last token at its holder, and a planted
  // second P follows right behind. Stop A reads the line from memory with
  // stop D's read recorded, so it keeps P and one more token; stop B's read
  // takes that token and stop C's read takes P. The memory stop between A and
  // C plants the second P once the first has passed it.
  task automatic test_err_unexpected_p();
    int unsigned holder = agent_stop(0);
    int unsigned mem = holder;
    int unsigned taker;
    int unsigned copier;
    int unsigned recorded;
    line_addr_t addr = err_line(0, 1, 50, 2);
    int unsigned ticket;
    longint unsigned start;
    longint unsigned sent;
    need_agents(4);
    while (stop_kind(mem) != STOP_MEM) mem = (mem + 1) % Stops;
    taker = env::next_agent(mem, 0);
    copier = env::next_agent(taker, 0);
    recorded = env::next_agent(copier, 0);
    if (recorded == holder) recorded = env::next_agent(holder, 0);
    if (copier == holder || recorded == taker || recorded == copier) begin
      env::fail("unexpected P: four distinct agents are needed on ring 0");
      return;
    end
    errors_begin();

    ticket = env::issue(agent_at(holder), OP_LOAD, addr);
    cycles(3);
    void'(env::issue(agent_at(recorded), OP_LOAD, addr));
    wait_ticket(ticket);
    quiesce();
    void'(env::issue(agent_at(copier), OP_LOAD, addr));
    quiesce();
    if (env::mon_hold(holder, addr) != 1 || !env::mon_prio(holder, addr)) begin
      env::fail($sformatf("unexpected P: stop %0d holds %0d tokens, expected P alone", holder,
                          env::mon_hold(holder, addr)));
      env::dump_events(addr);
    end

    plant_line(addr);
    irq_expected = MaxStops'(1) << taker;
    start = now;
    ticket = env::issue(agent_at(taker), OP_LOAD, addr);
    wait_event(EV_DATA, holder, addr, start, "unexpected P", sent);
    while (now <= sent + 64'(hops(0, holder, mem))) @(posedge clk_i);
    inject_data_q[mem].push_back(data_msg(addr, 3, 1'b1, 1'b0, taker, taker));
    wait_ticket(ticket);
    quiesce();
    if (extra_prio[addr] != 0) env::fail("unexpected P: the planted P stayed apart");
    expect_error(taker, ERR_UNEXPECTED_MESSAGE, addr, 1'b0, "second P");
    serve_after(taker, "second P");
    errors_end();
  endtask

  // A read miss waits for a holder whose data slots are held full, and takes a
  // planted dirty message without P meanwhile
  task automatic test_err_unexpected_dirty();
    int unsigned hold = 32'(CFG.MEM_STOP_ID[1]);
    int unsigned holder = env::next_agent(hold, 0);
    int unsigned stop = env::next_agent(holder, 0);
    line_addr_t addr = err_line(0, 0, 60, 1);
    int unsigned ticket;
    longint unsigned sent;
    need_agents(2);
    if (hops(0, hold, stop) >= hops(0, hold, 32'(CFG.MEM_STOP_ID[0]))) begin
      env::fail("unexpected dirty: two agents must follow the holding memory stop on ring 0");
      return;
    end
    errors_begin();
    own_line(holder, addr, 1'b0);
    plant_line(addr);
    irq_expected = MaxStops'(1) << stop;
    filler_start(1'b1);
    hold_stop = int'(hold);
    ticket = env::issue(agent_at(stop), OP_LOAD, addr);
    wait_event(EV_REQ, stop, addr, 0, "unexpected dirty", sent);
    inject_data_q[hold].push_back(data_msg(addr, 2, 1'b0, 1'b1, stop, stop));
    wait_ticket(ticket);
    if (env::count_sends(holder, addr) != 0) begin
      env::fail("unexpected dirty: the holder answered while its slots were held");
    end
    hold_release();
    quiesce();
    expect_error(stop, ERR_UNEXPECTED_MESSAGE, addr, 1'b0, "dirty without P");
    serve_after(stop, "dirty without P");
    errors_end();
  endtask

  // ---------------------------------------------------------------------------
  // L1 protocol
  // ---------------------------------------------------------------------------
  function automatic probe_rsp_t answer_beat(bit had_copy, bit dirty, bit last);
    probe_rsp_t beat = '0;
    beat.had_copy = had_copy;
    beat.dirty = dirty;
    beat.last = last;
    beat.data = {(BeatBits / 32) {32'hdead_beef}};
    return beat;
  endfunction

  function automatic core_wb_t wb_beat(line_addr_t addr, bit last);
    core_wb_t beat = '0;
    beat.addr = addr;
    beat.last = last;
    beat.data = {(BeatBits / 32) {32'hbad0_f00d}};
    return beat;
  endfunction

  task automatic wait_extra_beats(int unsigned stop, string what);
    longint unsigned start = now;
    while (l1_extra_answer[stop].size() != 0 || l1_extra_wb[stop].size() != 0) begin
      @(posedge clk_i);
      if (now - start > ErrWaitLimit) begin
        env::fail($sformatf("%s: the L2 at stop %0d never accepted the added beats", what, stop));
        l1_extra_answer[stop].delete();
        l1_extra_wb[stop].delete();
        return;
      end
    end
    cycles(8);
  endtask

  // A probe of the line at the stop: another agent writes it, or with one
  // agent the line's set fills until a probe has carried the added beat. The
  // broken answer completes the probe and the proper beats that follow are
  // answers with no probe waiting. A store then makes the line's data defined
  // again.
  task automatic probe_case(int unsigned stop, line_addr_t addr, op_e op, extra_slot_e slot,
                            probe_rsp_t beat, string what);
    result_t result;
    line_addr_t probed;
    run(agent_at(stop), op, addr, result);
    quiesce();
    l1_extra_answer_slot[stop] = slot;
    l1_extra_answer_line[stop] = '0;
    l1_extra_answer[stop].push_back(beat);
    irq_expected = MaxStops'(1) << stop;
    if (agents > 1) begin
      run(agent_at(other_agent(stop)), OP_STORE, addr, result);
    end else begin
      for (int unsigned way = 1; way <= 3 * CFG.WAYS; way++) begin
        run(agent_at(stop), op, env::same_set(addr, way), result);
        quiesce();
        if (l1_extra_answer[stop].size() == 0) break;
      end
    end
    wait_extra_beats(stop, what);
    quiesce();
    probed = l1_extra_answer_line[stop];
    if (agents > 1 && probed != addr) begin
      env::fail($sformatf("%s: the added beat went with a probe of line %h", what, probed));
    end
    expect_error(stop, ERR_L1_PROTOCOL, probed, 1'b0, what);
    run(agent_at(stop), OP_STORE, probed, result);
    run(agent_at(stop), OP_EVICT, probed, result);
    run(agent_at(stop), OP_LOAD, probed, result);
    quiesce();
    serve_after(stop, what);
  endtask

  task automatic test_err_l1_answer();
    int unsigned stop = agent_stop(0);
    errors_begin();

    // No probe waits
    l1_extra_answer_slot[stop] = EXTRA_NO_PROBE;
    l1_extra_answer[stop].push_back(answer_beat(1'b1, 1'b0, 1'b1));
    irq_expected = MaxStops'(1) << stop;
    wait_extra_beats(stop, "answer without a probe");
    quiesce();
    expect_error(stop, ERR_L1_PROTOCOL, '0, 1'b0, "answer without a probe");
    serve_after(stop, "answer without a probe");

    irq_expected = '0;
    reg_write(stop, RegErrMask, kind_bit(ERR_L1_PROTOCOL));
    l1_extra_answer[stop].push_back(answer_beat(1'b1, 1'b1, 1'b0));
    wait_extra_beats(stop, "masked answer without a probe");
    quiesce();
    expect_error(stop, ERR_L1_PROTOCOL, '0, 1'b1, "masked answer without a probe");

    // First beat with dirty equal to last, ahead of a clean and a dirty answer
    probe_case(stop, err_line(0, 0, 70, 1), OP_LOAD, EXTRA_BEFORE_FIRST, answer_beat(1'b1, 1'b0,
                                                                                   1'b0),
               "first beat clean without last");
    probe_case(stop, err_line(1 % CFG.RING_COUNT, 1, 71, 2), OP_STORE, EXTRA_BEFORE_FIRST,
               answer_beat(1'b1, 1'b1, 1'b1), "first beat dirty with last");

    // Second dirty beat without last
    probe_case(stop, err_line(0, 1, 72, 3), OP_STORE, EXTRA_BEFORE_SECOND, answer_beat(1'b1, 1'b1,
                                                                                     1'b0),
               "second dirty beat without last");
    errors_end();
  endtask

  // Broken writebacks of a modified line must leave the L2's copy and the L1's
  // ownership as they were; a proper writeback and a load then show the data.
  task automatic writeback_case(int unsigned stop, line_addr_t addr, line_addr_t other,
                                core_wb_t beats[$], string what);
    result_t result;
    run(agent_at(stop), OP_STORE, addr, result);
    if (other != addr) run(agent_at(stop), OP_STORE, other, result);
    quiesce();
    irq_expected = MaxStops'(1) << stop;
    foreach (beats[index]) l1_extra_wb[stop].push_back(beats[index]);
    wait_extra_beats(stop, what);
    quiesce();
    expect_error(stop, ERR_L1_PROTOCOL, beats[beats.size() - 1].addr, 1'b0, what);
    run(agent_at(stop), OP_EVICT, addr, result);
    run(agent_at(stop), OP_LOAD, addr, result);
    if (other != addr) begin
      run(agent_at(stop), OP_EVICT, other, result);
      run(agent_at(stop), OP_LOAD, other, result);
    end
    if (agents > 1) run(agent_at(other_agent(stop)), OP_LOAD, addr, result);
    quiesce();
    serve_after(stop, what);
  endtask

  task automatic test_err_l1_writeback();
    int unsigned stop = agent_stop(agents - 1);
    line_addr_t addr;
    line_addr_t other;
    core_wb_t beats[$];
    errors_begin();

    addr = err_line(0, 0, 80, 1);
    beats.push_back(wb_beat(addr, 1'b1));
    writeback_case(stop, addr, addr, beats, "first writeback beat with last");

    addr  = err_line(1 % CFG.RING_COUNT, 1, 81, 2);
    beats.delete();
    beats.push_back(wb_beat(addr, 1'b0));
    beats.push_back(wb_beat(addr, 1'b0));
    writeback_case(stop, addr, addr, beats, "second writeback beat without last");

    addr  = err_line(0, 1, 82, 0);
    other = err_line(0, 1, 83, 3);
    beats.delete();
    beats.push_back(wb_beat(addr, 1'b0));
    beats.push_back(wb_beat(other, 1'b1));
    writeback_case(stop, addr, other, beats, "second writeback beat of another line");
    errors_end();
  endtask

  initial begin
    wait (test_go);
    if (test_name == "err_token_count") begin
      test_matched = 1'b1;
      test_err_token_count();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "err_data_no_tokens") begin
      test_matched = 1'b1;
      test_err_data_no_tokens();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "err_capture") begin
      test_matched = 1'b1;
      test_err_capture();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "err_prio_return") begin
      test_matched = 1'b1;
      test_err_prio_return();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "err_overflow_miss") begin
      test_matched = 1'b1;
      test_err_overflow_miss();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "err_overflow_early") begin
      test_matched = 1'b1;
      test_err_overflow_early();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "err_overflow_return") begin
      test_matched = 1'b1;
      test_err_overflow_return();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "err_unexpected_p") begin
      test_matched = 1'b1;
      test_err_unexpected_p();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "err_unexpected_dirty") begin
      test_matched = 1'b1;
      test_err_unexpected_dirty();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "err_l1_answer") begin
      test_matched = 1'b1;
      test_err_l1_answer();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "err_l1_writeback") begin
      test_matched = 1'b1;
      test_err_l1_writeback();
      test_ran = 1'b1;
    end
  end
