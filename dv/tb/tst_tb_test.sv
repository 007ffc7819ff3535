// Test sequences, chosen with +test=NAME
module tst_tb_test #(
  parameter tst_pkg::tst_cfg_t CFG = tst_pkg::TstCfgDefault
) (
  input  logic                            clk_i,
  output logic                            rst_no,
  output logic [tst_tb_pkg::MaxStops-1:0] apb_psel_o,
  output logic                            apb_penable_o,
  output logic                            apb_pwrite_o,
  output logic [                    11:0] apb_paddr_o,
  output logic [                    31:0] apb_pwdata_o,
  input  logic [                    31:0] apb_prdata_i [tst_tb_pkg::MaxStops],
  input  logic [tst_tb_pkg::MaxStops-1:0] apb_pready_i,
  input  logic [tst_tb_pkg::MaxStops-1:0] apb_pslverr_i,
  input  logic [tst_tb_pkg::MaxStops-1:0] irq_i
);

  import tst_pkg::*;
  import tst_tb_pkg::*;

  localparam int unsigned Stops = CFG.NUM_STOPS;
  localparam longint unsigned QuietCycles = 4 * Stops + 64;
  localparam longint unsigned DrainLimit = 20000;
  localparam longint unsigned OpLimit = 20000;
  localparam longint unsigned ResetWalkLimit = 4 * 1024 + 64;

  // Register map
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegConfig = 12'h004;
  localparam logic [11:0] RegStopId = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegErrStatus = 12'h010;
  localparam logic [11:0] RegErrMask = 12'h014;
  localparam logic [11:0] RegErrCapture = 12'h018;
  localparam logic [11:0] RegErrAddrLo = 12'h01C;
  localparam logic [11:0] RegErrAddrHi = 12'h020;
  localparam logic [11:0] RegCounterClear = 12'h03C;
  localparam logic [11:0] RegCounters = 12'h040;
  localparam logic [11:0] RegUnmapped = 12'h7F0;

  string test_name;
  int unsigned seed;
  bit irq_allowed;
  int unsigned agents;

  // ---------------------------------------------------------------------------
  // Basic steps
  // ---------------------------------------------------------------------------
  task automatic cycles(int unsigned count);
    repeat (count) @(posedge clk_i);
  endtask

  function automatic bit all_ready();
    for (int unsigned agent = 0; agent < agents; agent++) begin
      if (first_ready_cycle[agent_stop(agent)] == 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_ready();
    longint unsigned start = now;
    while (!all_ready()) begin
      @(posedge clk_i);
      if (now - start > ResetWalkLimit) begin
        env::fail($sformatf("agents not ready %0d cycles after reset", ResetWalkLimit));
        $fatal(1, "TEST FAILED: reset walk");
      end
    end
  endtask

  // Reset every stop together, asserted between clock edges
  task automatic assert_reset(int unsigned hold);
    @(posedge clk_i);
    #2;
    rst_no = 1'b0;
    env::reset_state();
    cycles(hold);
    @(negedge clk_i);
    rst_no = 1'b1;
  endtask

  task automatic wait_ticket(int unsigned ticket);
    longint unsigned start = now;
    while (!results[ticket].done) begin
      @(posedge clk_i);
      if (now - start > OpLimit) begin
        env::fail($sformatf("ticket %0d not done after %0d cycles", ticket, OpLimit));
        $fatal(1, "TEST FAILED: operation hangs");
      end
    end
  endtask

  task automatic run(int unsigned agent, op_e op, line_addr_t addr, output result_t result);
    int unsigned ticket = env::issue(agent, op, addr);
    wait_ticket(ticket);
    result = results[ticket];
  endtask

  task automatic wait_all();
    longint unsigned start = now;
    while (open_tickets != 0) begin
      @(posedge clk_i);
      if (now - start > DrainLimit) begin
        env::fail($sformatf("%0d operations still open after %0d cycles", open_tickets, DrainLimit
                  ));
        $fatal(1, "TEST FAILED: operations hang");
      end
    end
  endtask

  function automatic int unsigned backlog();
    int unsigned total = 0;
    for (int unsigned stop = 0; stop < Stops; stop++) begin
      total += mem_backlog[stop] + inject_tok_q[stop].size() + inject_data_q[stop].size();
    end
    return total;
  endfunction

  // Every operation done and the ring idle for a while
  task automatic quiesce();
    longint unsigned start;
    wait_all();
    start = now;
    while (backlog() != 0 || now - last_ring_activity < QuietCycles ||
           now - start < QuietCycles) begin
      @(posedge clk_i);
      if (now - start > DrainLimit) begin
        env::fail("ring still busy after the drain limit");
        expect_quiet = 1'b1;
        @(posedge clk_i);
        $fatal(1, "TEST FAILED: ring does not drain");
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // One APB master serves every test step
  bit apb_start;
  bit apb_busy;
  int unsigned apb_stop;
  bit apb_write;
  logic [11:0] apb_offset;
  logic [31:0] apb_wdata;
  logic [31:0] apb_rdata;
  logic apb_error;
  int unsigned apb_wait;

  always @(posedge clk_i) begin
    if (apb_start && !apb_busy) begin
      apb_start <= 1'b0;
      apb_busy <= 1'b1;
      apb_wait <= 0;
      apb_psel_o <= MaxStops'(1) << apb_stop;
      apb_penable_o <= 1'b0;
      apb_pwrite_o <= apb_write;
      apb_paddr_o <= apb_offset;
      apb_pwdata_o <= apb_wdata;
    end else if (apb_busy && !apb_penable_o) begin
      apb_penable_o <= 1'b1;
    end else if (apb_busy) begin
      apb_wait <= apb_wait + 1;
      if (apb_pready_i[apb_stop] || apb_wait > 16) begin
        if (!apb_pready_i[apb_stop]) begin
          env::fail($sformatf("APB access to stop %0d offset %h never ready", apb_stop, apb_offset
                    ));
        end
        apb_rdata <= apb_prdata_i[apb_stop];
        apb_error <= apb_pslverr_i[apb_stop];
        apb_busy <= 1'b0;
        apb_psel_o <= '0;
        apb_penable_o <= 1'b0;
        apb_pwrite_o <= 1'b0;
      end
    end
  end

  task automatic apb_access(int unsigned stop, bit write, logic [11:0] offset, logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    apb_stop   = stop;
    apb_write  = write;
    apb_offset = offset;
    apb_wdata  = wdata;
    apb_start  = 1'b1;
    @(posedge clk_i);
    while (apb_start || apb_busy) @(posedge clk_i);
    rdata = apb_rdata;
    error = apb_error;
  endtask

  task automatic reg_read(int unsigned stop, logic [11:0] addr, output logic [31:0] data);
    logic error;
    apb_access(stop, 1'b0, addr, '0, data, error);
    if (error) env::fail($sformatf("stop %0d: read of offset %h returns an error", stop, addr));
  endtask

  task automatic reg_write(int unsigned stop, logic [11:0] addr, logic [31:0] data);
    logic [31:0] unused;
    logic error;
    apb_access(stop, 1'b1, addr, data, unused, error);
    if (error) env::fail($sformatf("stop %0d: write of offset %h returns an error", stop, addr));
  endtask

  task automatic expect_reg(int unsigned stop, logic [11:0] addr, logic [31:0] mask,
                            logic [31:0] expected, string what);
    logic [31:0] data;
    reg_read(stop, addr, data);
    env::compare_reg(stop, addr, data, mask, expected, what);
  endtask

  // ---------------------------------------------------------------------------
  // Directed tests with one agent
  // ---------------------------------------------------------------------------
  task automatic test_read_miss();
    int unsigned stop = agent_stop(0);
    int unsigned mem = 32'(CFG.MEM_STOP_ID[0]);
    for (int unsigned ring = 0; ring < CFG.RING_COUNT; ring++) begin
      line_addr_t addr = env::line_homed(ring, mem, 5 + ring);
      pred_t pred;
      result_t result;
      events.delete();
      pred = env::pred_read(stop, addr);
      run(0, OP_LOAD, addr, result);
      quiesce();
      env::expect_result(result, 1'b1, CORE_READ_SHARED, pred.grant, "read miss");
      env::expect_requests(stop, addr, REQ_GETS, 1, "read miss");
      env::expect_send(pred.responder, addr, stop, EV_DATA, pred.tokens, pred.prio, "read miss");
      if (env::count_sends(stop, addr) != 0) begin
        env::fail("read miss: the agent sent a message");
        env::dump_events(addr);
      end
      env::check_pred(addr, "read miss");

      // The second load hits in the L1
      run(0, OP_LOAD, addr, result);
      if (!result.l1_hit) env::fail("read miss: second load did not hit in the L1");
    end
  endtask

  task automatic test_write_miss();
    int unsigned stop = agent_stop(0);
    int unsigned mem = 32'(CFG.MEM_STOP_ID[0]);
    for (int unsigned ring = 0; ring < CFG.RING_COUNT; ring++) begin
      line_addr_t addr = env::line_homed(ring, mem, 9 + ring);
      pred_t pred;
      result_t result;
      events.delete();
      pred = env::pred_write(stop, addr);
      run(0, OP_STORE, addr, result);
      quiesce();
      env::expect_result(result, 1'b1, CORE_READ_UNIQUE, GRANT_UNIQUE, "write miss");
      env::expect_requests(stop, addr, REQ_GETM, 1, "write miss");
      env::expect_send(pred.responder, addr, stop, EV_DATA, 16, 1'b1, "write miss");
      env::check_pred(addr, "write miss");

      // L1 hits, then the line goes back to the L2 and is read from there
      run(0, OP_LOAD, addr, result);
      if (!result.l1_hit) env::fail("write miss: load after the store missed the L1");
      run(0, OP_STORE, addr, result);
      if (!result.l1_hit) env::fail("write miss: second store missed the L1");
      run(0, OP_EVICT, addr, result);
      run(0, OP_LOAD, addr, result);
      env::expect_result(result, 1'b1, CORE_READ_SHARED,
                         CFG.EXCLUSIVE_GRANT ? GRANT_UNIQUE : GRANT_SHARED, "read after writeback");
      quiesce();
      if (env::count_requests_any(addr) != 1) begin
        env::fail("write miss: the read after the writeback went to the ring");
        env::dump_events(addr);
      end
    end
  endtask

  // Every kind of L2 hit answers 8 cycles after acceptance
  task automatic test_hit_latency();
    line_addr_t addr = env::line_at(0, 0, 21);
    line_addr_t dirty_addr = env::line_at(0, 0, 22);
    result_t result;

    // Read-shared hit on a clean line
    run(0, OP_LOAD, addr, result);
    run(0, OP_EVICT, addr, result);
    quiesce();
    run(0, OP_LOAD, addr, result);
    env::expect_result(result, 1'b1, CORE_READ_SHARED,
                       CFG.EXCLUSIVE_GRANT ? GRANT_UNIQUE : GRANT_SHARED, "read-shared hit");
    env::expect_hit_latency(result, "read-shared, clean line");

    // Read-unique hit
    run(0, OP_EVICT, addr, result);
    quiesce();
    run(0, OP_STORE, addr, result);
    env::expect_result(result, 1'b1, CORE_READ_UNIQUE, GRANT_UNIQUE, "read-unique hit");
    env::expect_hit_latency(result, "read-unique");

    // Read-shared hit on a line the L1 wrote back
    run(0, OP_STORE, dirty_addr, result);
    run(0, OP_EVICT, dirty_addr, result);
    quiesce();
    run(0, OP_LOAD, dirty_addr, result);
    env::expect_result(result, 1'b1, CORE_READ_SHARED,
                       CFG.EXCLUSIVE_GRANT ? GRANT_UNIQUE : GRANT_SHARED,
                       "read-shared hit, dirty line");
    env::expect_hit_latency(result, "read-shared, dirty line");

    // Upgrade hit: needs a shared L1 copy while the L2 holds all 16 tokens
    if (!CFG.EXCLUSIVE_GRANT) begin
      run(0, OP_STORE, dirty_addr, result);
      env::expect_result(result, 1'b1, CORE_UPGRADE, GRANT_UNIQUE, "upgrade hit");
      if (result.has_data) env::fail("upgrade hit: answer carries data although the L1 has a copy");
      env::expect_hit_latency(result, "upgrade");
    end
  endtask

  // A request issued right after a writeback's last beat sees the written data
  task automatic test_wb_order();
    result_t result;
    for (int unsigned hold = 0; hold < 8; hold++) begin
      line_addr_t  addr = env::line_at(hold % CFG.RING_COUNT, 0, 40 + hold);
      int unsigned store_ticket;
      int unsigned load_ticket;
      run(0, OP_STORE, addr, result);
      wb_hold_cycles = hold;
      void'(env::issue(0, OP_EVICT, addr));
      load_ticket = env::issue(0, OP_LOAD, addr);
      wait_ticket(load_ticket);
      store_ticket = env::issue(0, OP_STORE, addr);
      wait_ticket(store_ticket);
      void'(env::issue(0, OP_EVICT, addr));
      store_ticket = env::issue(0, OP_STORE, addr);
      wait_ticket(store_ticket);
      wb_hold_cycles = 0;
    end

    // Two writebacks back to back, each followed by a read of its line
    for (int unsigned pair = 0; pair < 4; pair++) begin
      line_addr_t first = env::line_at(0, 0, 60 + 2 * pair);
      line_addr_t second = env::line_at(0, 0, 61 + 2 * pair);
      run(0, OP_STORE, first, result);
      run(0, OP_STORE, second, result);
      void'(env::issue(0, OP_EVICT, first));
      void'(env::issue(0, OP_EVICT, second));
      void'(env::issue(0, OP_LOAD, first));
      void'(env::issue(0, OP_LOAD, second));
      wait_all();
    end
  endtask

  // Fill one set past its ways and follow the victim home
  task automatic test_evict(bit dirty);
    int unsigned stop = agent_stop(0);
    line_addr_t base = env::line_at(0, 0, 3);
    int unsigned mem = home_stop(base);
    int victims = 0;
    line_addr_t victim = base;
    result_t result;
    events.delete();
    for (int unsigned way = 0; way <= CFG.WAYS; way++) begin
      run(0, dirty ? OP_STORE : OP_LOAD, env::same_set(base, way), result);
      if (dirty) void'(env::pred_write(stop, env::same_set(base, way)));
      else void'(env::pred_read(stop, env::same_set(base, way)));
    end
    quiesce();
    for (int unsigned way = 0; way <= CFG.WAYS; way++) begin
      line_addr_t addr = env::same_set(base, way);
      if (env::mon_hold(mem, addr) == 16) begin
        victims++;
        victim = addr;
      end else if (env::mon_hold(stop, addr) != 16) begin
        env::fail($sformatf(
                  "evict: line %h has %0d tokens at the agent", addr, env::mon_hold(stop, addr)));
      end
    end
    if (victims != 1) begin
      env::fail($sformatf("evict: %0d of %0d lines went home, expected 1", victims, CFG.WAYS + 1));
      return;
    end
    env::expect_send(stop, victim, mem, EV_DATA, 16, 1'b1, "victim");
    foreach (events[index]) begin
      if (events[index].kind == EV_DATA && events[index].addr == victim &&
          events[index].stop == stop && events[index].dirty != dirty) begin
        env::fail($sformatf("evict: victim sent with dirty %0d", events[index].dirty));
      end
    end
    if (l1_copies.exists(victim) && l1_copies[victim][stop]) begin
      env::fail("evict: the L1 keeps a copy of the victim");
    end
    void'(env::pred_evict(stop, victim));
    for (int unsigned way = 0; way <= CFG.WAYS; way++)
      env::check_pred(env::same_set(base, way), "evict");

    // The victim comes back from memory with its last value
    events.delete();
    run(0, OP_LOAD, victim, result);
    quiesce();
    env::expect_send(mem, victim, stop, EV_DATA, 16, 1'b1, "victim reload");
  endtask

  // The first request after reset is accepted as soon as the walk ends
  task automatic test_first_access();
    for (int unsigned round = 0; round < 4; round++) begin
      line_addr_t  addr = env::line_at(round % CFG.RING_COUNT, round / 2 % 2, 80 + round);
      int unsigned ticket;
      @(posedge clk_i);
      #2;
      rst_no = 1'b0;
      env::reset_state();
      ticket = env::issue(0, round % 2 == 0 ? OP_LOAD : OP_STORE, addr);
      cycles(3 + round);
      @(negedge clk_i);
      rst_no = 1'b1;
      wait_ticket(ticket);
      if (results[ticket].accept_cycle != first_ready_cycle[agent_stop(0)]) begin
        env::fail($sformatf(
                  "first access accepted in cycle %0d, ready first in cycle %0d",
                  results[ticket].accept_cycle,
                  first_ready_cycle[agent_stop(
                      0
                  )]
                  ));
      end
      quiesce();
    end
  endtask

  task automatic test_regs();
    int unsigned stop = agent_stop(0);
    logic [31:0] expected_config;
    logic [31:0] data;
    logic error;
    result_t result;
    line_addr_t addr = env::line_at(0, 0, 90);
    expected_config = {
      8'(CFG.MSHRS),
      4'd0,
      4'($clog2(CFG.SETS)),
      4'(CFG.MEM_STOP_ID[1]),
      4'(CFG.MEM_STOP_ID[0]),
      1'b0,
      1'(CFG.EXCLUSIVE_GRANT),
      1'(CFG.RING_COUNT == 2),
      5'(CFG.NUM_STOPS)
    };
    for (int unsigned agent = 0; agent < agents; agent++) begin
      int unsigned at = agent_stop(agent);
      expect_reg(at, RegId, '1, BlockId, "ID");
      expect_reg(at, RegConfig, 32'hff0f_ff7f, expected_config, "CONFIG");
      expect_reg(at, RegStopId, 32'h0000_000f, 32'(at), "STOP_ID");
      expect_reg(at, RegStatus, 32'h0000_0001, 32'h1, "STATUS");
      expect_reg(at, RegErrStatus, '1, '0, "ERR_STATUS");
      expect_reg(at, RegErrMask, '1, '0, "ERR_MASK after reset");
      reg_write(at, RegErrMask, 32'h0000_0015);
      expect_reg(at, RegErrMask, 32'h0000_003f, 32'h0000_0015, "ERR_MASK");
      reg_write(at, RegErrMask, '0);
      apb_access(at, 1'b0, RegUnmapped, '0, data, error);
      if (!error || data != '0) begin
        env::fail($sformatf("stop %0d: unmapped read gives error %0d data %h", at, error, data));
      end
      apb_access(at, 1'b1, RegUnmapped, '1, data, error);
      if (!error) env::fail($sformatf("stop %0d: unmapped write gives no error", at));
    end

    // Counters: one miss, then one L2 hit
    reg_write(stop, RegCounterClear, 32'h7f);
    run(0, OP_LOAD, addr, result);
    run(0, OP_EVICT, addr, result);
    run(0, OP_LOAD, addr, result);
    quiesce();
    expect_reg(stop, RegCounters + 0, '1, 32'd1, "hit counter");
    expect_reg(stop, RegCounters + 4, '1, 32'd1, "miss counter");
    reg_write(stop, RegCounterClear, 32'h3);
    expect_reg(stop, RegCounters + 0, '1, 32'd0, "hit counter after clear");
    expect_reg(stop, RegCounters + 4, '1, 32'd0, "miss counter after clear");
  endtask

  task automatic check_error_capture(int unsigned stop, error_kind_e kind, line_addr_t addr);
    expect_reg(stop, RegErrStatus, '1, 32'(1) << kind, $sformatf("ERR_STATUS after %s", kind.name()
               ));
    expect_reg(stop, RegErrCapture, 32'h8000_000f, 32'h8000_0000 | 32'(kind), $sformatf(
               "ERR_CAPTURE after %s", kind.name()));
    expect_reg(stop, RegErrAddrLo, '1, addr[31:0], "ERR_ADDR_LO");
    expect_reg(stop, RegErrAddrHi, 32'h3, 32'(addr[33:32]), "ERR_ADDR_HI");
    for (int unsigned other = 0; other < Stops; other++) begin
      if (other != stop && stop_kind(other) == STOP_AGENT) begin
        expect_reg(other, RegErrStatus, '1, '0, "ERR_STATUS of a later stop");
      end
    end
    if (!irq_i[stop]) env::fail($sformatf("stop %0d: irq_o low with an error pending", stop));
    reg_write(stop, RegErrStatus, 32'(1) << kind);
    cycles(2);
    expect_reg(stop, RegErrStatus, '1, '0, "ERR_STATUS after clearing");
    if (irq_i[stop]) env::fail($sformatf("stop %0d: irq_o high after clearing", stop));
  endtask

  task automatic test_malformed();
    int unsigned mem = 32'(CFG.MEM_STOP_ID[0]);
    int unsigned taker = env::next_agent(mem, 0);
    line_addr_t  addr = env::line_homed(0, mem, 1000);
    ring_tok_t   tok;
    ring_data_t  data;
    irq_allowed = 1'b1;
    poison[addr] = 1'b1;
    touched[addr] = 1'b1;

    // Token count 0
    tok = '0;
    tok.addr = addr;
    tok.tokens = '0;
    tok.dest = stop_id_t'(taker);
    tok.fdest = stop_id_t'(taker);
    inject_tok_q[mem].push_back(tok);
    quiesce();
    check_error_capture(taker, ERR_TOKEN_COUNT, addr);

    // P on the token subring
    tok.tokens = 5'd1;
    tok.prio   = 1'b1;
    inject_tok_q[mem].push_back(tok);
    quiesce();
    check_error_capture(taker, ERR_PRIO_ON_TOKEN_RING, addr);

    // Data message above 16 tokens
    data = '0;
    data.addr = addr;
    data.tokens = 5'd20;
    data.dest = stop_id_t'(taker);
    data.fdest = stop_id_t'(taker);
    inject_data_q[mem].push_back(data);
    quiesce();
    check_error_capture(taker, ERR_TOKEN_COUNT, addr);

    // A masked error leaves irq_o low
    reg_write(taker, RegErrMask, 32'(1) << ERR_TOKEN_COUNT);
    tok.tokens = '0;
    tok.prio   = 1'b0;
    inject_tok_q[mem].push_back(tok);
    quiesce();
    expect_reg(taker, RegErrStatus, '1, 32'(1) << ERR_TOKEN_COUNT, "masked ERR_STATUS");
    if (irq_i[taker]) env::fail("irq_o high for a masked error");
    reg_write(taker, RegErrStatus, '1);
    reg_write(taker, RegErrMask, '0);
    cycles(4);
    irq_allowed = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Directed tests with several agents
  // ---------------------------------------------------------------------------
  task automatic need_agents(int unsigned count);
    if (agents < count) begin
      env::fail($sformatf("test %s needs %0d agents, this ring has %0d", test_name, count, agents));
      $fatal(1, "TEST FAILED: wrong ring");
    end
  endtask

  // Shared grant from memory, then an upgrade with one token in the L2
  task automatic test_upgrade();
    int unsigned owner = agent_stop(0);
    int unsigned reader = agent_stop(1);
    line_addr_t addr = env::line_at(0, 0, 17);
    result_t result;
    pred_t pred;
    need_agents(2);
    run(0, OP_LOAD, addr, result);
    void'(env::pred_read(owner, addr));
    run(1, OP_LOAD, addr, result);
    pred = env::pred_read(reader, addr);
    quiesce();
    env::expect_result(result, 1'b1, CORE_READ_SHARED, GRANT_SHARED, "shared read");
    env::check_pred(addr, "shared read");
    if (env::mon_hold(reader, addr) >= 16) begin
      env::fail("upgrade: the reader holds all tokens, the case needs fewer");
      return;
    end
    events.delete();
    pred = env::pred_write(reader, addr);
    run(1, OP_STORE, addr, result);
    quiesce();
    env::expect_result(result, 1'b1, CORE_UPGRADE, GRANT_UNIQUE, "upgrade");
    env::expect_requests(reader, addr, REQ_GETM, 1, "upgrade");
    env::expect_send(owner, addr, reader, EV_DATA, 15, 1'b1, "upgrade");
    env::check_pred(addr, "upgrade");
    if (l1_copies[addr][owner]) env::fail("upgrade: the old owner's L1 keeps a copy");
  endtask

  // Holder answers: a writer, then readers, then a second writer
  task automatic test_sharing();
    int unsigned first = agent_stop(0);
    int unsigned second = agent_stop(1);
    int unsigned third = agent_stop(agents > 2 ? 2 : 1);
    line_addr_t addr = env::line_at(0, 0, 33);
    result_t result;
    pred_t pred;
    need_agents(3);
    run(0, OP_STORE, addr, result);
    void'(env::pred_write(first, addr));
    quiesce();
    env::check_pred(addr, "first store");

    events.delete();
    pred = env::pred_read(second, addr);
    run(1, OP_LOAD, addr, result);
    quiesce();
    env::expect_result(result, 1'b1, CORE_READ_SHARED, GRANT_SHARED, "read from holder");
    env::expect_send(first, addr, second, EV_DATA, 1, 1'b0, "read from holder");
    env::check_pred(addr, "read from holder");

    events.delete();
    pred = env::pred_read(third, addr);
    run(2, OP_LOAD, addr, result);
    quiesce();
    env::expect_send(first, addr, third, EV_DATA, 1, 1'b0, "second read from holder");
    env::check_pred(addr, "second read from holder");

    events.delete();
    pred = env::pred_write(second, addr);
    run(1, OP_STORE, addr, result);
    quiesce();
    env::expect_result(result, 1'b1, CORE_UPGRADE, GRANT_UNIQUE, "second writer");
    env::expect_requests(second, addr, REQ_GETM, 1, "second writer");
    env::expect_send(first, addr, second, EV_DATA, 14, 1'b1, "second writer");
    env::expect_send(third, addr, second, EV_TOK, 1, 1'b0, "second writer");
    env::check_pred(addr, "second writer");

    events.delete();
    pred = env::pred_read(first, addr);
    run(0, OP_LOAD, addr, result);
    quiesce();
    env::expect_send(second, addr, first, EV_DATA, 1, 1'b0, "read back");
    env::check_pred(addr, "read back");
  endtask

  // Upgrade hit: the L1 holds a shared copy while the L2 has won back all 16 tokens
  task automatic test_upgrade_hit();
    int unsigned owner = agent_stop(0);
    line_addr_t addr = env::line_at(0, 0, 19);
    result_t result;
    need_agents(2);
    run(0, OP_LOAD, addr, result);
    run(1, OP_LOAD, addr, result);
    quiesce();

    // Agent 1 evicts its one token by filling the set; the return ends at the owner
    for (int unsigned way = 1; way <= CFG.WAYS; way++)
      run(1, OP_LOAD, env::same_set(addr, way), result);
    quiesce();
    if (env::mon_hold(owner, addr) != TokensPerLine || !env::has_l1_copy(owner, addr)) begin
      env::fail($sformatf(
                "upgrade hit: owner holds %0d tokens, L1 copy %0d; the case needs 16 and a copy",
                env::mon_hold(
                    owner, addr
                ),
                env::has_l1_copy(
                    owner, addr
                )
                ));
      env::dump_events(addr);
      return;
    end
    events.delete();
    run(0, OP_STORE, addr, result);
    env::expect_result(result, 1'b1, CORE_UPGRADE, GRANT_UNIQUE, "upgrade hit");
    if (result.has_data) env::fail("upgrade hit: answer carries data although the L1 has a copy");
    env::expect_hit_latency(result, "upgrade");
    quiesce();
    if (env::count_requests_any(addr) != 0) begin
      env::fail("upgrade hit: the upgrade went to the ring");
      env::dump_events(addr);
    end
  endtask

  // A writeback followed by another agent's read, at several offsets
  task automatic test_wb_then_snoop();
    result_t result;
    need_agents(2);
    for (int unsigned offset = 0; offset < 12; offset++) begin
      line_addr_t addr = env::line_at(offset % CFG.RING_COUNT, 0, 120 + offset);
      run(0, OP_STORE, addr, result);
      quiesce();
      void'(env::issue(0, OP_EVICT, addr));
      cycles(offset);
      void'(env::issue(1, OP_LOAD, addr));
      wait_all();
    end
  endtask

  // Reader sits between the memory stop and a writer (review finding O1)
  task automatic test_reader_between();
    int unsigned mem = 32'(CFG.MEM_STOP_ID[0]);
    int unsigned reader = env::next_agent(mem, 0);
    int unsigned writer = env::next_agent(reader, 0);
    int unsigned offsets[8] = '{0, 4, 12, 30, 55, 60, 64, 80};
    need_agents(2);
    for (int index = 0; index < 8; index++) begin
      line_addr_t addr = env::line_homed(0, mem, 200 + index);
      void'(env::issue(stop_agent(writer), OP_STORE, addr));
      cycles(offsets[index]);
      void'(env::issue(stop_agent(reader), OP_LOAD, addr));
      quiesce();
    end
  endtask

  // Two writers on opposite sides with the tokens spread (review finding O2)
  task automatic test_opposite_writers();
    need_agents(4);
    for (int unsigned round = 0; round < 8; round++) begin
      line_addr_t addr = env::line_at(round % CFG.RING_COUNT, round / 2 % 2, 300 + round);
      int unsigned owner = round % agents;
      int unsigned left = (owner + 1) % agents;
      int unsigned right = (owner + 1 + agents / 2) % agents;
      result_t result;
      run(owner, OP_STORE, addr, result);
      for (int unsigned agent = 0; agent < agents; agent++) begin
        if (agent != owner) run(agent, OP_LOAD, addr, result);
      end
      quiesce();
      void'(env::issue(left, OP_STORE, addr));
      cycles(round / 4);
      void'(env::issue(right, OP_STORE, addr));
      quiesce();
    end
  endtask

  // A victim holding P leaves while a request for its line goes by
  task automatic test_victim_crossing(bit stores_only);
    need_agents(2);
    for (int unsigned offset = 0; offset < 16; offset++) begin
      line_addr_t base = env::line_at(offset % CFG.RING_COUNT, 0, 400 + offset);
      result_t result;
      for (int unsigned way = 0; way < CFG.WAYS; way++) begin
        run(0, way % 2 != 0 ? OP_STORE : OP_LOAD, env::same_set(base, way), result);
      end
      quiesce();

      // The next line of the set pushes the oldest out while agent 1 asks for it
      void'(env::issue(0, OP_LOAD, env::same_set(base, CFG.WAYS)));
      cycles(offset);
      void'(env::issue(1, offset % 2 != 0 && !stores_only ? OP_LOAD : OP_STORE, base));
      quiesce();
    end
  endtask

  // A read arrives while the owner-to-be still collects tokens for a store
  task automatic test_read_during_collect();
    need_agents(4);
    for (int unsigned offset = 0; offset < 12; offset++) begin
      line_addr_t addr = env::line_at(offset % CFG.RING_COUNT, 1, 500 + offset);
      result_t result;
      run(0, OP_STORE, addr, result);
      for (int unsigned agent = 1; agent < agents; agent++) run(agent, OP_LOAD, addr, result);
      quiesce();
      void'(env::issue(1, OP_STORE, addr));
      cycles(offset);
      void'(env::issue(2, OP_LOAD, addr));
      void'(env::issue(0, OP_LOAD, addr));
      quiesce();
    end
  endtask

  // Tokens reach a writer before the data that goes with them
  task automatic test_tokens_before_data();
    need_agents(4);
    for (int unsigned round = 0; round < 4; round++) begin
      line_addr_t addr = env::line_at(round % CFG.RING_COUNT, 0, 600 + round);
      int unsigned owner = round % agents;
      int unsigned writer = (owner + agents - 1) % agents;
      result_t result;
      run(owner, OP_STORE, addr, result);
      for (int unsigned agent = 0; agent < agents; agent++) begin
        if (agent != owner) run(agent, OP_LOAD, addr, result);
      end
      quiesce();
      events.delete();
      void'(env::pred_write(agent_stop(writer), addr));
      run(writer, OP_STORE, addr, result);
      quiesce();
      env::check_pred(addr, "tokens before data");
    end
  endtask

  // Every MSHR of one agent busy while other agents keep snooping it
  task automatic test_mshr_full();
    need_agents(2);
    for (int unsigned index = 0; index < 4; index++) begin
      result_t result;
      run(0, OP_STORE, env::line_at(0, 0, 700 + index), result);
    end
    for (int unsigned index = 0; index < CFG.MSHRS + 8; index++) begin
      void'(env::issue(
          0,
          index % 3 == 0 ? OP_STORE : OP_LOAD,
          env::line_at(
              index % CFG.RING_COUNT, 1, 720 + index)
      ));
    end
    for (int unsigned round = 0; round < 24; round++) begin
      for (int unsigned agent = 1; agent < agents; agent++) begin
        line_addr_t addr = env::line_at(0, 0, 700 + (round + agent) % 4);
        void'(env::issue(agent, (round + agent) % 3 == 0 ? OP_STORE : OP_LOAD, addr));
      end
      cycles(1);
    end
    quiesce();
  endtask

  // A core request and a snoop for one line meet in the same cycles (review finding L2)
  task automatic test_hit_vs_snoop();
    need_agents(2);
    for (int unsigned offset = 0; offset < 24; offset++) begin
      line_addr_t addr = env::line_at(0, 0, 800 + offset);
      result_t result;
      run(0, OP_LOAD, addr, result);
      run(0, OP_EVICT, addr, result);
      quiesce();
      void'(env::issue(1, OP_STORE, addr));
      cycles(offset);
      void'(env::issue(0, OP_LOAD, addr));
      quiesce();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Counterexample tests of the protocol chapter, on the six-stop ring: agents
  // at stops 0, 1, 3 and 4, memory stops at 2 (home of PA[7] = 0) and 5
  // ---------------------------------------------------------------------------
  function automatic int unsigned agent_at(int unsigned stop);
    if (stop_kind(stop) != STOP_AGENT) begin
      env::fail($sformatf("test %s needs an agent at stop %0d", test_name, stop));
      return 0;
    end
    return 32'(stop_agent(stop));
  endfunction

  function automatic line_addr_t proto_line(int unsigned home, int unsigned index);
    return env::line_at(0, home, 3000 + 17 * index);
  endfunction

  task automatic own_line(int unsigned stop, line_addr_t addr, bit keep_l1);
    result_t result;
    run(agent_at(stop), OP_STORE, addr, result);
    if (!keep_l1) run(agent_at(stop), OP_EVICT, addr, result);
    quiesce();
  endtask

  task automatic fill_set(int unsigned stop, line_addr_t addr);
    for (int unsigned way = 1; way <= CFG.WAYS; way++) begin
      void'(env::issue(agent_at(stop), OP_LOAD, env::same_set(addr, way)));
    end
  endtask

  task automatic expect_writer(line_addr_t addr, int unsigned stop, string what);
    if (!ref_writer.exists(
            addr
        ) || ref_writer[addr] != stop || env::mon_hold(
            stop, addr
        ) != TokensPerLine) begin
      env::fail($sformatf(
                "%s: line %h last written by stop %0d and held %0d tokens there, expected stop %0d with 16",
                what,
                addr,
                ref_writer.exists(
                    addr
                ) ? ref_writer[addr] : 99,
                env::mon_hold(
                    stop, addr
                ),
                stop
                ));
      env::dump_events(addr);
    end
  endtask

  task automatic filler_start(bit full);
    for (int ring = 0; ring < 2; ring++) begin
      for (int home = 0; home < 2; home++) begin
        filler_line[ring][home] = env::line_at(ring, home, 4000);
        poison[filler_line[ring][home]] = 1'b1;
        touched[filler_line[ring][home]] = 1'b1;
      end
    end
    filler_free_every = full ? 0 : 4;
    filler_on = 1'b1;
    cycles(2 * Stops);
  endtask

  // Two writers; the nearer one takes the P answer meant for the other
  task automatic test_proto_two_stores(bit from_memory);
    need_agents(4);
    for (int unsigned offset = 0; offset < 3; offset++) begin
      line_addr_t addr = proto_line(from_memory ? 1 : 0, offset + (from_memory ? 8 : 0));
      events.delete();
      if (!from_memory) own_line(0, addr, 1'b1);
      void'(env::issue(agent_at(1), OP_STORE, addr));
      cycles(offset);
      void'(env::issue(agent_at(4), OP_STORE, addr));
      quiesce();
      if (offset == 0) expect_writer(addr, 4, "two stores");
    end
  endtask

  // A victim with P goes home ahead of a read from the stop behind it
  task automatic test_proto_p_return_overtaken();
    bit built = 1'b0;
    need_agents(4);
    for (int unsigned offset = 0; offset < 12; offset++) begin
      line_addr_t addr = proto_line(0, 20 + offset);
      own_line(4, addr, 1'b1);
      events.delete();
      fill_set(4, addr);
      cycles(offset);
      void'(env::issue(agent_at(3), OP_LOAD, addr));
      quiesce();
      foreach (events[index]) begin
        if (events[index].kind == EV_DATA && events[index].stop == 4 && events[index].addr == addr &&
            events[index].tokens == TokensPerLine && events[index].dest == home_stop(
                addr
            )) begin
          built = 1'b1;
        end
      end
    end
    if (!built) env::fail("p return overtaken: no victim with all 16 tokens went home");
  endtask

  // A store that recorded a reader hands on while the data slots are full.
  // The case is built when both late reads passed stop 0 before its
  // reads-only hand-on left; then every reader copies and stop 0 answers once.
  task automatic test_proto_delayed_hand_on();
    bit built = 1'b0;
    need_agents(4);
    for (int unsigned offset = 0; offset < 6; offset++) begin
      line_addr_t addr = proto_line(1, 40 + offset);
      int unsigned store_ticket;
      longint unsigned hand_on = 0;
      longint unsigned reads_passed = 0;
      int sends_after = 0;
      filler_start(1'b1);
      events.delete();
      store_ticket = env::issue(agent_at(0), OP_STORE, addr);
      cycles(4 + offset);
      void'(env::issue(agent_at(4), OP_LOAD, addr));
      wait_ticket(store_ticket);
      void'(env::issue(agent_at(1), OP_LOAD, addr));
      void'(env::issue(agent_at(3), OP_LOAD, addr));
      wait_all();
      filler_on = 1'b0;
      quiesce();
      foreach (events[index]) begin
        if (events[index].addr != addr) continue;
        if (events[index].kind == EV_REQ && events[index].stop != 0) begin
          longint unsigned passes = events[index].cycle + 64'(hops(0, events[index].stop, 0));
          if (events[index].stop != 4 && passes > reads_passed) reads_passed = passes;
        end
        if (events[index].kind == EV_DATA && events[index].stop == 0) begin
          if (hand_on == 0 && !events[index].prio && events[index].tokens > 1) begin
            hand_on = events[index].cycle;
          end
          sends_after++;
        end
      end
      if (hand_on != 0 && reads_passed != 0 && reads_passed < hand_on) begin
        built = 1'b1;
        for (int unsigned stop = 1; stop < Stops; stop++) begin
          if (stop_kind(stop) == STOP_AGENT && env::mon_hold(stop, addr) == 0) begin
            env::fail($sformatf("delayed hand-on: reader at stop %0d holds no token", stop));
            env::dump_events(addr);
          end
        end
        if (sends_after != 1) begin
          env::fail($sformatf(
                    "delayed hand-on: stop 0 sent %0d data messages, expected one", sends_after));
          env::dump_events(addr);
        end
      end
    end
    if (!built) env::fail("delayed hand-on: no offset held the hand-on until both reads passed");
  endtask

  // The P holder with two tokens evicts while two readers ask
  task automatic test_proto_few_token_reader();
    need_agents(4);
    for (int unsigned offset = 0; offset < 12; offset++) begin
      line_addr_t  addr = proto_line(1, 60 + offset);
      int unsigned store_ticket = env::issue(agent_at(0), OP_STORE, addr);
      cycles(3);
      void'(env::issue(agent_at(4), OP_LOAD, addr));
      wait_ticket(store_ticket);
      quiesce();
      fill_set(0, addr);
      cycles(offset);
      void'(env::issue(agent_at(1), OP_LOAD, addr));
      void'(env::issue(agent_at(3), OP_LOAD, addr));
      quiesce();
    end
  endtask

  // A reader upgrades at once while a second writer and a reader follow
  task automatic test_proto_writer_without_p();
    need_agents(4);
    for (int unsigned offset = 0; offset < 8; offset++) begin
      line_addr_t addr = proto_line(1, 80 + offset);
      void'(env::issue(agent_at(1), OP_LOAD, addr));
      cycles(3);
      void'(env::issue(agent_at(3), OP_LOAD, addr));
      void'(env::issue(agent_at(1), OP_STORE, addr));
      void'(env::issue(agent_at(3), OP_STORE, addr));
      cycles(60 + 2 * offset);
      void'(env::issue(agent_at(0), OP_LOAD, addr));
      quiesce();
    end
  endtask

  // A reads-only hand-on and a read that the queued P answer serves
  task automatic test_proto_no_copy_from_return();
    need_agents(4);
    for (int unsigned offset = 0; offset < 12; offset++) begin
      line_addr_t addr = proto_line(1, 100 + offset);
      void'(env::issue(agent_at(0), OP_STORE, addr));
      cycles(3);
      void'(env::issue(agent_at(3), OP_LOAD, addr));
      cycles(58 + offset);
      void'(env::issue(agent_at(1), OP_LOAD, addr));
      quiesce();
    end
  endtask

  // Two readers from memory, then a writer; a token forward must not revive a finished reader
  task automatic test_proto_token_forward_stale();
    need_agents(4);
    for (int unsigned offset = 0; offset < 12; offset++) begin
      line_addr_t addr = proto_line(1, 120 + offset);
      void'(env::issue(agent_at(0), OP_LOAD, addr));
      void'(env::issue(agent_at(1), OP_LOAD, addr));
      cycles(50 + 2 * offset);
      void'(env::issue(agent_at(3), OP_STORE, addr));
      quiesce();
    end
  endtask

  // A store right after a read with a recorded reader waits behind its own hand-on
  task automatic test_proto_request_behind_hand_on();
    need_agents(4);
    for (int unsigned offset = 0; offset < 6; offset++) begin
      line_addr_t addr = proto_line(1, 140 + offset);
      longint unsigned hand_on = 0;
      longint unsigned request = 0;
      filler_start(1'b1);
      events.delete();
      void'(env::issue(agent_at(0), OP_LOAD, addr));
      cycles(3);
      void'(env::issue(agent_at(3), OP_LOAD, addr));
      void'(env::issue(agent_at(0), OP_STORE, addr));
      cycles(60 + offset);
      void'(env::issue(agent_at(1), OP_LOAD, addr));
      wait_all();
      filler_on = 1'b0;
      quiesce();
      foreach (events[index]) begin
        if (events[index].addr == addr && events[index].stop == 0) begin
          if (events[index].kind == EV_DATA && hand_on == 0) hand_on = events[index].cycle;
          if (events[index].kind == EV_REQ && events[index].req_kind == REQ_GETM) begin
            request = events[index].cycle;
          end
        end
      end
      if (hand_on != 0 && request != 0 && request < hand_on) begin
        env::fail(
            $sformatf(
            "request behind hand-on: GETM in cycle %0d before the hand-on in %0d", request, hand_on
            ));
        env::dump_events(addr);
      end
    end
  endtask

  // A P answer passes a stop in the cycle that stop injects its GETS
  task automatic test_proto_take_in_inject_cycle();
    need_agents(4);
    for (int unsigned offset = 0; offset < 16; offset++) begin
      line_addr_t addr = proto_line(0, 160 + offset);
      void'(env::issue(agent_at(1), OP_LOAD, addr));
      cycles(54 + offset);
      void'(env::issue(agent_at(0), OP_LOAD, addr));
      quiesce();
    end
  endtask

  // A reader served by a passing P message misses again before its request is back
  task automatic test_proto_late_own_request();
    need_agents(4);
    for (int unsigned offset = 0; offset < 16; offset++) begin
      line_addr_t addr = proto_line(0, 180 + offset);
      void'(env::issue(agent_at(0), OP_LOAD, addr));
      cycles(54 + offset);
      void'(env::issue(agent_at(4), OP_LOAD, addr));
      void'(env::issue(agent_at(4), OP_EVICT, addr));
      void'(env::issue(agent_at(4), OP_LOAD, addr));
      quiesce();
    end
  endtask

  // Two GETM reach a holder in consecutive cycles
  task automatic test_snoop_back_to_back();
    need_agents(4);
    for (int unsigned offset = 0; offset < 8; offset++) begin
      line_addr_t addr = proto_line(0, 200 + offset);
      own_line(0, addr, 1'b0);
      void'(env::issue(agent_at(offset < 4 ? 1 : 3), OP_STORE, addr));
      cycles(offset % 4);
      void'(env::issue(agent_at(offset < 4 ? 3 : 1), OP_STORE, addr));
      quiesce();
    end
  endtask

  // A GETM passes while the fill of the line is on its way to the snoop copy
  task automatic test_snoop_fill_in_queue();
    need_agents(4);
    for (int unsigned offset = 0; offset < 20; offset++) begin
      line_addr_t addr = proto_line(0, 220 + offset);
      void'(env::issue(agent_at(0), OP_LOAD, addr));
      cycles(56 + offset);
      void'(env::issue(agent_at(1), OP_STORE, addr));
      quiesce();
    end
  endtask

  // The core misses on more lines of one set than it has ways, all at once
  task automatic test_core_fill_evict();
    need_agents(2);
    for (int unsigned round = 0; round < 4; round++) begin
      line_addr_t base = proto_line(round % 2, 240 + round);
      for (int unsigned way = 0; way < CFG.WAYS + 4; way++) begin
        void'(env::issue(agent_at(0), way % 3 == 0 ? OP_STORE : OP_LOAD, env::same_set(base, way)));
      end
      cycles(round * 5);
      void'(env::issue(agent_at(1), OP_STORE, base));
      quiesce();
    end
  endtask

  // A buffered return is looked up while the core evicts its line
  task automatic test_snoop_lookup_evict();
    need_agents(4);
    for (int unsigned offset = 0; offset < 16; offset++) begin
      line_addr_t addr = proto_line(0, 260 + offset);
      result_t result;
      own_line(0, addr, 1'b0);
      run(agent_at(1), OP_LOAD, addr, result);
      quiesce();
      fill_set(1, addr);
      cycles(offset);
      fill_set(0, addr);
      quiesce();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Measurements
  // ---------------------------------------------------------------------------
  function automatic void clear_snoop_latency();
    snoop_latency_count = 0;
    snoop_latency_max   = 0;
    foreach (snoop_latency_hist[index]) snoop_latency_hist[index] = 0;
  endfunction

  function automatic void report_snoop_latency(string label, int unsigned limit);
    string histogram = "";
    for (int index = 0; index < 64; index++) begin
      if (snoop_latency_hist[index] != 0) begin
        histogram = {histogram, $sformatf(" %0d:%0d", index, snoop_latency_hist[index])};
      end
    end
    $display("snoop answer latency, %s: %0d answers, max %0d cycles, histogram%s", label,
             snoop_latency_count, snoop_latency_max, histogram);
    if (snoop_latency_count == 0) env::fail($sformatf("%s: no snoop answer measured", label));
    if (snoop_latency_max > limit) begin
      env::fail($sformatf(
                "%s: snoop answer after %0d cycles, target %0d", label, snoop_latency_max, limit));
    end
  endfunction

  // A holder whose L1 has no copy answers reads under background load
  task automatic snoop_phase(bit loaded, int unsigned free_every, int unsigned limit,
                             int unsigned first, string label);
    int unsigned lines = 2 * (agents - 1);
    result_t result;
    for (int unsigned index = 0; index < lines; index++) begin
      line_addr_t addr = env::line_at(0, 0, first + index);
      run(0, OP_STORE, addr, result);
      run(0, OP_EVICT, addr, result);
    end
    quiesce();
    filler_free_every = free_every;
    filler_on = loaded;
    cycles(4 * Stops);
    clear_snoop_latency();
    for (int unsigned index = 0; index < lines; index++) begin
      run(1 + index % (agents - 1), OP_LOAD, env::line_at(0, 0, first + index), result);
    end
    report_snoop_latency(label, limit);
    filler_on = 1'b0;
    quiesce();
  endtask

  task automatic test_snoop_latency();
    need_agents(2);
    for (int ring = 0; ring < 2; ring++) begin
      for (int home = 0; home < 2; home++) begin
        filler_line[ring][home] = env::line_at(ring, home, 4000);
        poison[filler_line[ring][home]] = 1'b1;
        touched[filler_line[ring][home]] = 1'b1;
      end
    end
    snoop_phase(1'b0, 0, 6, 1000, "idle ring");
    snoop_phase(1'b1, 4, 6, 1100, "one slot in four free");
    snoop_phase(1'b1, 0, 2 * Stops, 1200, "full load");
  endtask

  // Hits under snoop load
  //
  // The other agents keep moving a pool of lines between them with stores, so
  // a GETM passes agent 0 nearly every cycle. In the first phase agent 0 holds
  // none of the pool and its snoop lookups find nothing. In the second it
  // reads the pool too, so passing GETMs take its tokens and write its snoop
  // copy (review finding B6). Only the first phase is held to the hit target.
  bit load_stop;

  task automatic snoop_load(int unsigned base, bit with_agent0);
    int unsigned turn = 0;
    while (!load_stop) begin
      if (open_tickets < 8 * agents) begin
        int unsigned agent = with_agent0 && turn % 4 == 3 ? 0 : 1 + env::urange(agents - 1);
        void'(env::issue(
          agent,
          agent == 0 ? OP_LOAD : OP_STORE,
          env::line_at(
            env::urange(CFG.RING_COUNT), env::urange(2), base + env::urange(16))
        ));
        turn++;
      end
      @(posedge clk_i);
    end
  endtask

  task automatic hit_phase(bit updates, int unsigned base, string label);
    int unsigned count = 0;
    int unsigned worst = 0;
    int unsigned sum = 0;
    result_t result;
    for (int unsigned index = 0; index < 8; index++) begin
      run(0, OP_STORE, env::line_at(index % CFG.RING_COUNT, 0, base + index), result);
      run(0, OP_EVICT, env::line_at(index % CFG.RING_COUNT, 0, base + index), result);
    end
    quiesce();
    load_stop = 1'b0;
    fork
      snoop_load(base + 64, updates);
    join_none
    cycles(200);
    for (int unsigned pass = 0; pass < 8; pass++) begin
      for (int unsigned index = 0; index < 8; index++) begin
        line_addr_t  addr = env::line_at(index % CFG.RING_COUNT, 0, base + index);
        int unsigned latency;
        run(0, OP_LOAD, addr, result);
        env::expect_result(result, 1'b1, CORE_READ_SHARED,
                           CFG.EXCLUSIVE_GRANT ? GRANT_UNIQUE : GRANT_SHARED, label);
        latency = int'(result.first_beat_cycle - result.accept_cycle);
        count++;
        sum += latency;
        if (latency > worst) worst = latency;
        if (!updates && latency != HitLatency) begin
          env::fail(
            $sformatf(
            "%s: first beat %0d cycles after acceptance, expected %0d", label, latency, HitLatency
            ));
        end
        run(0, OP_EVICT, addr, result);
      end
    end
    $display("hit latency %s: %0d hits, mean %0d.%02d cycles, max %0d cycles", label, count,
             sum / count, sum * 100 / count % 100, worst);
    load_stop = 1'b1;
    quiesce();
  endtask

  task automatic test_hit_under_snoop();
    need_agents(2);
    hit_phase(1'b0, 1800, "under GETMs that miss the snoop copy");
    hit_phase(1'b1, 2000, "under GETMs that take tokens from it");
  endtask

  // One stop leaves reset a cycle late, then every agent answers reads at full load
  //
  // Each round gives every agent one read to answer, so all holders want their
  // home slots at once. A stop that numbered its slots from its own release
  // would reserve a slot another stop owns and wait a revolution or more. The
  // bound is the 6-cycle answer of an idle ring plus the 2N - 1 cycles a ready
  // message may wait for its home slot.
  task automatic test_proto_slot_mark();
    int unsigned limit = 6 + 2 * Stops - 1;
    int unsigned rounds = agents - 1;
    int unsigned answers;
    result_t result;
    need_agents(2);
    if (late_stop < 0 || stop_kind(late_stop) != STOP_AGENT) begin
      env::fail("proto_slot_mark needs +late_stop= naming an agent's stop");
      return;
    end
    $display("stop %0d left reset one cycle after the others", late_stop);
    for (int unsigned round = 0; round < rounds; round++) begin
      for (int unsigned holder = 0; holder < agents; holder++) begin
        line_addr_t addr = env::line_at(
          round % CFG.RING_COUNT, holder % 2, 1400 + round * 16 + holder
        );
        run(holder, OP_STORE, addr, result);
        run(holder, OP_EVICT, addr, result);
      end
    end
    quiesce();
    filler_start(1'b1);
    clear_snoop_latency();
    snoop_latency_of.delete();
    for (int unsigned round = 0; round < rounds; round++) begin
      for (int unsigned holder = 0; holder < agents; holder++) begin
        void'(env::issue(
          (holder + 1 + round) % agents,
          OP_LOAD,
          env::line_at(
            round % CFG.RING_COUNT, holder % 2, 1400 + round * 16 + holder)
        ));
      end
      wait_all();
    end
    for (int unsigned round = 0; round < rounds; round++) begin
      for (int unsigned holder = 0; holder < agents; holder++) begin
        line_addr_t addr = env::line_at(
          round % CFG.RING_COUNT, holder % 2, 1400 + round * 16 + holder
        );
        if (!snoop_latency_of.exists(addr)) begin
          env::fail($sformatf(
                    "slot mark: stop %0d did not answer the read of %h", agent_stop(holder), addr));
        end else if (snoop_latency_of[addr] > limit) begin
          env::fail($sformatf(
                    "slot mark: stop %0d answered %h after %0d cycles, target %0d",
                    agent_stop(
                      holder
                    ),
                    addr,
                    snoop_latency_of[addr],
                    limit
                    ));
        end
      end
    end
    answers = snoop_latency_count;
    report_snoop_latency("full load, every agent answering", limit);
    if (answers != rounds * agents) begin
      env::fail($sformatf("slot mark: %0d answers measured, expected %0d", answers, rounds * agents
                ));
    end
    filler_on = 1'b0;
    quiesce();
  endtask

  // An answer that needs no probe does not wait behind one that does (review finding B4)
  task automatic test_probe_then_plain();
    int unsigned holder = agent_stop(0);
    need_agents(2);
    for (int unsigned offset = 0; offset < 4; offset++) begin
      line_addr_t probed = env::line_at(0, 0, 1300 + 2 * offset);
      line_addr_t plain = env::line_at(0, 0, 1301 + 2 * offset);
      result_t result;
      run(0, OP_LOAD, probed, result);
      run(0, OP_STORE, plain, result);
      run(0, OP_EVICT, plain, result);
      quiesce();
      snoop_latency_of.delete();
      void'(env::issue(1, OP_LOAD, probed));
      cycles(offset);
      void'(env::issue(1, OP_LOAD, plain));
      quiesce();
      if (!snoop_latency_of.exists(plain) || !snoop_latency_of.exists(probed)) begin
        env::fail($sformatf("probe then plain: stop %0d did not answer both reads", holder));
        env::dump_events(probed);
        env::dump_events(plain);
      end else begin
        $display("probe then plain, offset %0d: probed line answered after %0d, plain after %0d",
                 offset, snoop_latency_of[probed], snoop_latency_of[plain]);
        if (snoop_latency_of[plain] > 6) begin
          env::fail($sformatf(
                    "probe then plain: the plain answer took %0d cycles", snoop_latency_of[plain]));
        end
      end
    end
  endtask

  // Every agent stores to one line in the same cycle
  task automatic test_all_writers();
    line_addr_t addr = env::line_at(0, 0, 950);
    longint unsigned start;
    int unsigned elapsed;
    need_agents(2);
    events.delete();
    start = now;
    for (int unsigned agent = 0; agent < agents; agent++) void'(env::issue(agent, OP_STORE, addr));
    wait_all();
    elapsed = int'(last_store_cycle - start);
    $display("%0d writers to one line: last store %0d cycles after the first request", agents,
             elapsed);
    if (elapsed > 400)
      env::fail($sformatf("%0d writers took %0d cycles, target 400", agents, elapsed));
    for (int unsigned agent = 0; agent < agents; agent++) begin
      if (env::count_requests(agent_stop(agent), addr, REQ_GETM) != 1) begin
        env::fail($sformatf(
                  "agent at stop %0d sent %0d GETM, expected one",
                  agent_stop(
                      agent
                  ),
                  env::count_requests(
                      agent_stop(agent), addr, REQ_GETM
                  )
                  ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  int unsigned pool_sets;
  int unsigned pool_ways;

  function automatic line_addr_t random_line();
    int unsigned set = env::urange(pool_sets);
    int unsigned way = env::urange(pool_ways);
    longint unsigned sets = 64'(CFG.SETS);
    return line_addr_t'(64'(set) * 5 % sets + 64'(way) * sets + 64 * sets);
  endfunction

  bit traffic_stop;

  task automatic random_traffic(int unsigned operations, int unsigned depth);
    int unsigned issued = 0;
    while (issued < operations && !traffic_stop) begin
      int unsigned agent = env::urange(agents);
      if (cmd_q[agent].size() < depth) begin
        int unsigned pick = env::urange(100);
        op_e op = pick < 50 ? OP_LOAD : pick < 85 ? OP_STORE : OP_EVICT;
        void'(env::issue(agent, op, random_line()));
        issued++;
      end
      if (env::chance(40)) @(posedge clk_i);
    end
  endtask

  task automatic test_random(int unsigned operations, int unsigned backpressure);
    fixed_timing = 1'b0;
    env::set_backpressure(backpressure);
    pool_sets = agents > 1 ? 3 : 2;
    pool_ways = CFG.WAYS + 4;
    random_traffic(operations, 6);
    quiesce();
    $display("random: %0d loads checked, %0d stores, %0d L1 hits, %0d L2 requests, %0d probes",
             ref_loads, ref_stores, l1_hits, l2_requests, probes_seen);
  endtask

  // Reset asserted in the middle of random traffic, then traffic again
  task automatic test_reset_traffic();
    fixed_timing = 1'b0;
    env::set_backpressure(20);
    pool_sets = 2;
    pool_ways = CFG.WAYS + 2;
    for (int unsigned round = 0; round < 3; round++) begin
      traffic_stop = 1'b0;
      fork
        random_traffic(100000, 4);
      join_none
      cycles(200 + env::urange(400));
      traffic_stop = 1'b1;
      assert_reset(1 + env::urange(12));
      wait_ready();
    end
    traffic_stop = 1'b0;
    random_traffic(200, 4);
    quiesce();
  endtask

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  task automatic final_checks();
    fixed_timing = 1'b1;
    env::set_backpressure(0);
    quiesce();
    expect_quiet = 1'b1;
    cycles(4 * Stops);
    expect_quiet = 1'b0;
    for (int unsigned agent = 0; agent < agents; agent++) begin
      expect_reg(agent_stop(agent), RegErrStatus, '1, '0, "ERR_STATUS at the end");
    end
  endtask

  always @(posedge clk_i) begin
    if (rst_no && !irq_allowed && irq_i != '0) begin
      env::fail($sformatf("irq_o raised at stops %b", irq_i));
    end
  end

  // APB ready in reset and in the first cycle after it, from the first edge in reset on
  bit reset_armed = 1'b0;
  int unsigned edges_after_reset = 0;

  always @(posedge clk_i) begin
    if (reset_armed && (!rst_no || edges_after_reset < 2) &&
        (apb_pready_i & AgentMask[MaxStops-1:0]) != '0) begin
      env::fail($sformatf(
                "apb_pready_o high %s at stops %b",
                rst_no ? "in the first cycle after reset" : "during reset",
                apb_pready_i & AgentMask[MaxStops-1:0]
                ));
    end
    if (!rst_no) begin
      reset_armed = 1'b1;
      edges_after_reset = 0;
    end else if (edges_after_reset < 2) begin
      edges_after_reset++;
    end
  end

  // One process per test keeps each test's code apart in the build
  bit test_go;
  bit test_matched;
  bit test_ran;

  // ---------------------------------------------------------------------------
  // Several requests for one line from one L1
  // ---------------------------------------------------------------------------
  // A read merges into the agent's own read-unique while its MSHR still
  // collects the tokens, from three sharers or from memory. The read must be
  // answered after the store's grant and see the stored value.
  task automatic test_merge_into_store();
    int unsigned writer = agent_stop(0);
    int unsigned holder = agent_stop(1);
    int unsigned offsets[3] = '{0, 1, 4};
    need_agents(4);
    line_jobs = 2;
    for (int unsigned round = 0; round < 6; round++) begin
      bit from_memory = round >= 3;
      int unsigned offset = from_memory ? 10 * offsets[round%3] : offsets[round%3];
      line_addr_t addr = env::line_at(0, round % 2, 5000 + round);
      int unsigned stores_before;
      int unsigned store_ticket;
      int unsigned load_ticket;
      result_t result;
      result_t store_result;
      result_t load_result;
      pred_t read_pred;
      string what = $sformatf(
        "merge into store, %s, offset %0d", from_memory ? "memory" : "sharers", offset
      );

      // Sharers: P and 14 tokens at agent 1, one token each at agents 2 and 3
      if (!from_memory) begin
        run(1, OP_STORE, addr, result);
        void'(env::pred_write(holder, addr));
        for (int unsigned agent = 2; agent < 4; agent++) begin
          run(agent, OP_LOAD, addr, result);
          void'(env::pred_read(agent_stop(agent), addr));
        end
        quiesce();
        env::check_pred(addr, {what, ", before"});
      end

      events.delete();
      stores_before = env::ref_stores_of(addr);
      void'(env::pred_write(writer, addr));
      read_pred = env::pred_read(writer, addr);
      store_ticket = env::issue(0, OP_STORE, addr);
      cycles(offset);
      load_ticket = env::issue(0, OP_LOAD, addr);
      wait_ticket(store_ticket);
      wait_ticket(load_ticket);
      quiesce();
      store_result = results[store_ticket];
      load_result  = results[load_ticket];

      env::expect_result(store_result, 1'b1, CORE_READ_UNIQUE, GRANT_UNIQUE, {what, ", store"});
      env::expect_result(load_result, 1'b1, CORE_READ_SHARED, read_pred.grant, {what, ", read"});
      if (load_result.accept_cycle >= store_result.first_beat_cycle) begin
        env::fail($sformatf(
                  "%s: read accepted in cycle %0d, not before the store's answer in cycle %0d",
                  what,
                  load_result.accept_cycle,
                  store_result.first_beat_cycle
                  ));
      end
      if (load_result.first_beat_cycle <= store_result.first_beat_cycle) begin
        env::fail($sformatf(
                  "%s: read answered in cycle %0d, before the store's grant in %0d",
                  what,
                  load_result.first_beat_cycle,
                  store_result.first_beat_cycle
                  ));
      end
      if (env::ref_stores_of(
          addr
        ) != stores_before + 1 || ref_writer[addr] != writer ||
          load_result.data != ref_latest[addr]) begin
        env::fail($sformatf(
                  "%s: read saw %s, expected the store of stop %0d",
                  what,
                  env::describe_value(
                    addr, load_result.data
                  ),
                  writer
                  ));
      end
      env::expect_requests(writer, addr, REQ_GETM, 1, what);
      if (from_memory) begin
        env::expect_send(home_stop(addr), addr, writer, EV_DATA, 16, 1'b1, what);
      end else begin
        env::expect_send(holder, addr, writer, EV_DATA, 14, 1'b1, what);
        env::expect_send(agent_stop(2), addr, writer, EV_TOK, 1, 1'b0, what);
        env::expect_send(agent_stop(3), addr, writer, EV_TOK, 1, 1'b0, what);
      end
      env::check_pred(addr, what);
      $display("%s: store accepted %0d, answered %0d; read accepted %0d, answered %0d", what,
               store_result.accept_cycle, store_result.first_beat_cycle, load_result.accept_cycle,
               load_result.first_beat_cycle);
    end
    line_jobs = 1;
  endtask

  // MERGES requests fill one MSHR. A request for another line is still
  // accepted, and the line's next request is held until its miss has answered.
  task automatic test_merge_limit();
    int unsigned stop = agent_stop(0);
    int unsigned merges = CFG.MERGES;
    line_jobs = merges + 1;
    for (int unsigned round = 0; round < 4; round++) begin
      line_addr_t addr = env::line_at(round % 2, 1, 5100 + round);
      line_addr_t other = env::line_at(round % 2, 0, 5200 + round);
      int unsigned tickets[$];
      int unsigned other_ticket;
      int unsigned extra_ticket;
      result_t first;
      result_t other_result;
      result_t extra;
      pred_t read_pred;
      string what = $sformatf("merge limit, round %0d", round);

      events.delete();
      void'(env::pred_write(stop, addr));
      read_pred = env::pred_read(stop, addr);
      void'(env::pred_read(stop, other));
      for (int unsigned index = 0; index < merges; index++) begin
        tickets.push_back(env::issue(0, (index + round) % 2 == 0 ? OP_STORE : OP_LOAD, addr));
      end
      other_ticket = env::issue(0, OP_LOAD, other);
      extra_ticket = env::issue(0, OP_LOAD, addr);
      wait_all();
      quiesce();

      first = results[tickets[0]];
      other_result = results[other_ticket];
      extra = results[extra_ticket];
      foreach (tickets[index]) begin
        result_t result = results[tickets[index]];
        bit store = (index + round) % 2 == 0;
        env::expect_result(result, 1'b1, store ? CORE_READ_UNIQUE : CORE_READ_SHARED,
                           store ? GRANT_UNIQUE : read_pred.grant, $sformatf(
                           "%s, request %0d", what, index));
        if (result.accept_cycle >= first.first_beat_cycle) begin
          env::fail($sformatf(
                    "%s: request %0d accepted in cycle %0d, after the miss answered in %0d",
                    what,
                    index,
                    result.accept_cycle,
                    first.first_beat_cycle
                    ));
        end
      end
      if (other_result.accept_cycle >= first.first_beat_cycle) begin
        env::fail($sformatf(
                  "%s: the other line's request accepted in cycle %0d, after the miss answered in %0d",
                  what,
                  other_result.accept_cycle,
                  first.first_beat_cycle
                  ));
      end
      if (extra.offer_cycle >= first.first_beat_cycle) begin
        env::fail($sformatf(
                  "%s: request %0d offered in cycle %0d, after the miss answered in %0d",
                  what,
                  merges,
                  extra.offer_cycle,
                  first.first_beat_cycle
                  ));
      end else if (extra.accept_cycle < first.first_beat_cycle) begin
        env::fail($sformatf(
                  "%s: request %0d for a line with %0d merged requests accepted in cycle %0d, before the miss answered in %0d",
                  what,
                  merges,
                  merges,
                  extra.accept_cycle,
                  first.first_beat_cycle
                  ));
      end
      env::expect_result(extra, 1'b1, CORE_READ_SHARED, read_pred.grant, {what, ", held request"});
      if (round % 2 == 0) begin
        env::expect_requests(stop, addr, REQ_GETM, 1, what);
      end else if (env::count_requests(stop, addr, REQ_GETS) != 1) begin
        env::fail($sformatf(
                  "%s: %0d GETS for line %h, expected one",
                  what,
                  env::count_requests(
                    stop, addr, REQ_GETS
                  ),
                  addr
                  ));
        env::dump_events(addr);
      end
      env::check_pred(addr, what);
      env::check_pred(other, what);
      $display(
        "%s: miss answered %0d, other line accepted %0d, request %0d offered %0d and accepted %0d",
        what, first.first_beat_cycle, other_result.accept_cycle, merges, extra.offer_cycle,
        extra.accept_cycle);
    end
    line_jobs = 1;
  endtask

  // Random traffic with random backpressure on every L1 channel and random
  // probe answer delays. random_bp adds bursts of loads and stores to one line
  // from one L1, random_delay leaves them out.
  task automatic burst_traffic(int unsigned operations, int unsigned depth, bit bursts);
    int unsigned issued = 0;
    while (issued < operations) begin
      int unsigned agent = env::urange(agents);
      if (cmd_q[agent].size() < depth) begin
        if (bursts && env::chance(30)) begin
          line_addr_t  addr = random_line();
          int unsigned count = 2 + env::urange(CFG.MERGES + 1);
          for (int unsigned index = 0; index < count && issued < operations; index++) begin
            void'(env::issue(agent, env::chance(50) ? OP_LOAD : OP_STORE, addr));
            issued++;
          end
        end else begin
          int unsigned pick = env::urange(100);
          op_e op = pick < 50 ? OP_LOAD : pick < 85 ? OP_STORE : OP_EVICT;
          void'(env::issue(agent, op, random_line()));
          issued++;
        end
      end
      if (env::chance(40)) @(posedge clk_i);
    end
  endtask

  task automatic test_random_bp(int unsigned operations, bit bursts);
    string full_cover = $sformatf("request accepted behind %0d of its line", CFG.MERGES - 1);
    fixed_timing = 1'b0;
    knob_req_gap = 5 + env::urange(36);
    knob_wb_gap = 5 + env::urange(36);
    knob_rsp_stall = 5 + env::urange(36);
    knob_probe_stall = 5 + env::urange(36);
    knob_probe_rsp_gap = 5 + env::urange(36);
    knob_store_delay = 5 + env::urange(36);
    knob_probe_delay = 10 + env::urange(31);
    probe_delay_max = 8 + env::urange(41);
    line_jobs = bursts ? CFG.MERGES + 1 : 1;
    pool_sets = 3;
    pool_ways = CFG.WAYS + 4;
    $display(
      "%s: gaps request %0d%% writeback %0d%% probe answer %0d%%, stalls response %0d%% probe %0d%%, probe delay %0d%% up to %0d cycles",
      test_name, knob_req_gap, knob_wb_gap, knob_probe_rsp_gap, knob_rsp_stall, knob_probe_stall,
      knob_probe_delay, probe_delay_max);
    burst_traffic(operations, 8, bursts);
    quiesce();
    $display("%s: %0d loads checked, %0d stores, %0d L1 hits, %0d L2 requests, %0d probes",
             test_name, ref_loads, ref_stores, l1_hits, l2_requests, probes_seen);
    if (bursts && !cover_count.exists(full_cover)) begin
      env::fail($sformatf("random_bp: no line had %0d requests outstanding at once", CFG.MERGES));
    end
    line_jobs = 1;
  endtask

  initial begin
    wait (test_go);
    if (test_name == "merge_into_store") begin
      test_matched = 1'b1;
      test_merge_into_store();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "merge_limit") begin
      test_matched = 1'b1;
      test_merge_limit();
      test_ran = 1'b1;
    end
  end

  initial begin
    int unsigned operations;
    wait (test_go);
    if (test_name == "random_bp" || test_name == "random_delay") begin
      test_matched = 1'b1;
      if (!$value$plusargs("operations=%d", operations)) operations = 3000;
      test_random_bp(operations, test_name == "random_bp");
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "read_miss") begin
      test_matched = 1'b1;
      test_read_miss();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "write_miss") begin
      test_matched = 1'b1;
      test_write_miss();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hit_latency") begin
      test_matched = 1'b1;
      test_hit_latency();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "wb_order") begin
      test_matched = 1'b1;
      test_wb_order();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "evict_clean") begin
      test_matched = 1'b1;
      test_evict(1'b0);
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "evict_dirty") begin
      test_matched = 1'b1;
      test_evict(1'b1);
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "first_access") begin
      test_matched = 1'b1;
      test_first_access();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "regs") begin
      test_matched = 1'b1;
      test_regs();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "malformed") begin
      test_matched = 1'b1;
      test_malformed();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "upgrade") begin
      test_matched = 1'b1;
      test_upgrade();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "sharing") begin
      test_matched = 1'b1;
      test_sharing();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "wb_then_snoop") begin
      test_matched = 1'b1;
      test_wb_then_snoop();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "reader_between") begin
      test_matched = 1'b1;
      test_reader_between();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "opposite_writers") begin
      test_matched = 1'b1;
      test_opposite_writers();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "victim_crossing") begin
      test_matched = 1'b1;
      test_victim_crossing(1'b0);
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "read_during_collect") begin
      test_matched = 1'b1;
      test_read_during_collect();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "tokens_before_data") begin
      test_matched = 1'b1;
      test_tokens_before_data();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "mshr_full") begin
      test_matched = 1'b1;
      test_mshr_full();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hit_vs_snoop") begin
      test_matched = 1'b1;
      test_hit_vs_snoop();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "upgrade_hit") begin
      test_matched = 1'b1;
      test_upgrade_hit();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "probe_then_plain") begin
      test_matched = 1'b1;
      test_probe_then_plain();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "snoop_latency") begin
      test_matched = 1'b1;
      test_snoop_latency();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "all_writers") begin
      test_matched = 1'b1;
      test_all_writers();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "proto_two_stores") begin
      test_matched = 1'b1;
      test_proto_two_stores(1'b0);
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "proto_two_stores_memory") begin
      test_matched = 1'b1;
      test_proto_two_stores(1'b1);
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "proto_p_return_overtaken") begin
      test_matched = 1'b1;
      test_proto_p_return_overtaken();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "proto_delayed_hand_on") begin
      test_matched = 1'b1;
      test_proto_delayed_hand_on();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "proto_few_token_reader") begin
      test_matched = 1'b1;
      test_proto_few_token_reader();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "proto_writer_without_p") begin
      test_matched = 1'b1;
      test_proto_writer_without_p();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "proto_no_copy_from_return") begin
      test_matched = 1'b1;
      test_proto_no_copy_from_return();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "proto_token_forward_stale") begin
      test_matched = 1'b1;
      test_proto_token_forward_stale();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "proto_request_behind_hand_on") begin
      test_matched = 1'b1;
      test_proto_request_behind_hand_on();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "proto_take_in_inject_cycle") begin
      test_matched = 1'b1;
      test_proto_take_in_inject_cycle();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "proto_late_own_request") begin
      test_matched = 1'b1;
      test_proto_late_own_request();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "snoop_back_to_back") begin
      test_matched = 1'b1;
      test_snoop_back_to_back();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "snoop_fill_in_queue") begin
      test_matched = 1'b1;
      test_snoop_fill_in_queue();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "snoop_victim_race") begin
      test_matched = 1'b1;
      test_victim_crossing(1'b1);
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "core_fill_evict") begin
      test_matched = 1'b1;
      test_core_fill_evict();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "core_snoop_same_way") begin
      test_matched = 1'b1;
      test_hit_vs_snoop();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "snoop_lookup_evict") begin
      test_matched = 1'b1;
      test_snoop_lookup_evict();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hit_under_snoop") begin
      test_matched = 1'b1;
      test_hit_under_snoop();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "proto_slot_mark") begin
      test_matched = 1'b1;
      test_proto_slot_mark();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "random") begin
      test_matched = 1'b1;
      test_random(agents > 1 ? 3000 : 1500, 25);
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "reset_traffic") begin
      test_matched = 1'b1;
      test_reset_traffic();
      test_ran = 1'b1;
    end
  end

  initial begin
    rst_no = 1'b1;
    apb_psel_o = '0;
    apb_penable_o = 1'b0;
    apb_pwrite_o = 1'b0;
    apb_paddr_o = '0;
    apb_pwdata_o = '0;
    apb_start = 1'b0;
    apb_busy = 1'b0;
    test_go = 1'b0;
    test_matched = 1'b0;
    test_ran = 1'b0;
    irq_allowed = 1'b0;
    agents = num_agents();
    if (!$value$plusargs("test=%s", test_name)) test_name = "read_miss";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace_l1 = $test$plusargs("trace");
    if (!$value$plusargs("late_stop=%d", late_stop)) late_stop = -1;
    env::seed(seed);
    fixed_timing = 1'b1;
    env::set_backpressure(0);
    $display("test %s, seed %0d, %0d stops, %0d agents", test_name, seed, Stops, agents);

    // Reset falls just after time 0 so that every asynchronous reset acts in every simulator
    #1;
    rst_no = 1'b0;
    cycles(4);
    @(negedge clk_i);
    rst_no = 1'b1;
    wait_ready();

    test_go = 1'b1;
    cycles(1);
    if (!test_matched) begin
      env::fail($sformatf("unknown test %s", test_name));
      $fatal(1, "TEST FAILED: unknown test");
    end
    wait (test_ran);

    final_checks();
    env::report_cover();
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
  end

endmodule
