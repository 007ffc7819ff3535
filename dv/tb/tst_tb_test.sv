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
        end else if (!apb_write && $isunknown({apb_pslverr_i[apb_stop], apb_prdata_i[apb_stop]}))
        begin
          env::fail($sformatf(
                    "APB read of stop %0d offset %h returns unknown bits: %h, PSLVERR %b",
                    apb_stop,
                    apb_offset,
                    apb_prdata_i[apb_stop],
                    apb_pslverr_i[apb_stop]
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

  // Lines the background load carries, kept out of the checks
  function automatic void filler_lines();
    for (int ring = 0; ring < 2; ring++) begin
      for (int home = 0; home < 2; home++) begin
        filler_line[ring][home] = env::line_at(ring, home, 4000);
        poison[filler_line[ring][home]] = 1'b1;
        touched[filler_line[ring][home]] = 1'b1;
      end
    end
  endfunction

  task automatic filler_start(bit full);
    filler_lines();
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
                             int unsigned first, string label, int unsigned load_percent = 0);
    int unsigned lines = 2 * (agents - 1);
    result_t result;
    for (int unsigned index = 0; index < lines; index++) begin
      line_addr_t addr = env::line_at(0, 0, first + index);
      run(0, OP_STORE, addr, result);
      run(0, OP_EVICT, addr, result);
    end
    quiesce();
    filler_free_every = free_every;
    filler_load_percent = load_percent;
    filler_on = loaded;
    cycles(4 * Stops);
    clear_snoop_latency();
    for (int unsigned index = 0; index < lines; index++) begin
      run(1 + index % (agents - 1), OP_LOAD, env::line_at(0, 0, first + index), result);
    end
    report_snoop_latency(label, limit);
    filler_on = 1'b0;
    filler_load_percent = 0;
    quiesce();
  endtask

  task automatic test_snoop_latency();
    need_agents(2);
    filler_lines();
    snoop_phase(1'b0, 0, 6, 1000, "idle ring");
    snoop_phase(1'b1, 4, 6, 1100, "one slot in four free");
    snoop_phase(1'b1, 0, 2 * Stops, 1200, "full load");

    // Random load of 75% is reported and held only to the full-load bound
    snoop_phase(1'b1, 0, 2 * Stops, 1300, "random 75% load", 75);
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
  // Held slots, victim races, L1-present reuse, probe and hit measurements
  // ---------------------------------------------------------------------------
  localparam longint unsigned EventLimit = 2000;

  // First request of a kind for a line sent by a stop at or after a cycle, or 0
  function automatic longint unsigned request_sent(int unsigned stop, line_addr_t addr,
                                                   ring_req_kind_e kind, longint unsigned after);
    foreach (events[index]) begin
      if (events[index].kind == EV_REQ && events[index].stop == stop &&
          events[index].addr == addr && events[index].req_kind == kind &&
          events[index].cycle >= after) begin
        return events[index].cycle;
      end
    end
    return 0;
  endfunction

  // Cycle in which a request sent in the given cycle sits at a stop's input
  function automatic longint unsigned request_at(longint unsigned sent, line_addr_t addr,
                                                 int unsigned source, int unsigned stop);
    return sent + 64'(hops(ring_of(addr), source, stop)) - 1;
  endfunction

  // Token and data messages a stop sent for a line at or after a cycle; the first is returned.
  // Token messages to a memory stop are returns passed on from the return buffer and left out.
  function automatic int sends_since(int unsigned stop, line_addr_t addr, longint unsigned after,
                                     output event_t first);
    int count = 0;
    foreach (events[index]) begin
      if (events[index].kind inside {EV_TOK, EV_DATA} && events[index].stop == stop &&
          events[index].addr == addr && events[index].cycle >= after &&
          !(events[index].kind == EV_TOK && stop_kind(events[index].dest) == STOP_MEM)) begin
        if (count == 0) first = events[index];
        count++;
      end
    end
    return count;
  endfunction

  function automatic void predict_none(line_addr_t addr);
    for (int unsigned stop = 0; stop < Stops; stop++) env::pred_set(stop, addr, 0, 1'b0);
  endfunction

  function automatic string mean_text(int unsigned sum, int unsigned count);
    if (count == 0) return "-";
    return $sformatf("%0d.%02d", sum / count, sum * 100 / count % 100);
  endfunction

  // Like wait_all, with the line's ring log when an operation hangs
  task automatic wait_all_for(line_addr_t addr);
    longint unsigned start = now;
    while (open_tickets != 0) begin
      @(posedge clk_i);
      if (now - start > DrainLimit) begin
        env::fail($sformatf("%0d operations still open after %0d cycles, line %h:", open_tickets,
                            DrainLimit, addr));
        env::dump_events(addr);
        $fatal(1, "TEST FAILED: operations hang");
      end
    end
  endtask

  task automatic hold_release();
    hold_stop = -1;
    filler_on = 1'b0;
    filler_load_percent = 0;
  endtask

  // A reads-only hand-on held at its sender while two reads pass it
  //
  // Stop 0 reads a line from memory with stop 3's read recorded, so it hands
  // on data and 14 tokens to stop 3 and keeps P and one token. Memory stop 5,
  // upstream of stop 0, fills every data slot into stop 0, reserved or not,
  // so the hand-on waits in stop 0's queue while reads from stop 1 (short of
  // stop 3) and stop 4 (beyond it) pass. The request table makes stop 4 the
  // hand-on's dest and fdest, stops 1 and 3 copy from it and stop 4 takes
  // the rest.
  task automatic test_proto_delayed_hand_on();
    int unsigned sender = 0;
    int unsigned recorded = 3;
    int unsigned near = 1;
    int unsigned far = 4;
    line_addr_t addr = proto_line(1, 40);
    int unsigned mem = home_stop(addr);
    int unsigned ticket;
    longint unsigned start;
    longint unsigned granted;
    longint unsigned probed = 0;
    longint unsigned near_at = 0;
    longint unsigned far_at = 0;
    longint unsigned sent;
    event_t hand_on;
    int sends;
    need_agents(4);
    if ((sender + Stops - 1) % Stops != mem || ring_of(addr) != 0) begin
      env::fail("delayed hand-on: the home memory stop must feed stop 0 on ring 0");
      return;
    end

    // The line carries a store and is back at memory
    own_line(far, addr, 1'b0);
    fill_set(far, addr);
    quiesce();
    if (env::mon_hold(mem, addr) != TokensPerLine) begin
      env::fail("delayed hand-on: the stored line did not go back to memory");
      env::dump_events(addr);
      return;
    end

    filler_start(1'b1);
    hold_stop = int'(mem);
    start = now;
    ticket = env::issue(agent_at(sender), OP_LOAD, addr);
    cycles(4);
    void'(env::issue(agent_at(recorded), OP_LOAD, addr));
    wait_ticket(ticket);
    granted = now;

    // Long after the grant the hand-on is decided and can only be queued
    cycles(32);
    foreach (probe_answers[index]) begin
      if (probe_answers[index].stop == sender && probe_answers[index].addr == addr &&
          probe_answers[index].cycle >= start) begin
        probed = probe_answers[index].cycle;
      end
    end
    if (env::count_sends(sender, addr) != 0) begin
      env::fail("delayed hand-on: stop 0 sent its hand-on while its slots were held");
      env::dump_events(addr);
    end
    void'(env::issue(agent_at(near), OP_LOAD, addr));
    void'(env::issue(agent_at(far), OP_LOAD, addr));
    while ((near_at == 0 || far_at == 0 || now <= near_at + 4 || now <= far_at + 4) &&
           now - granted < EventLimit) begin
      @(posedge clk_i);
      sent = request_sent(near, addr, REQ_GETS, granted);
      if (sent != 0) near_at = request_at(sent, addr, near, sender);
      sent = request_sent(far, addr, REQ_GETS, granted);
      if (sent != 0) far_at = request_at(sent, addr, far, sender);
    end
    hold_release();
    wait_all();
    quiesce();

    // The case: one data message from stop 0, after both reads passed it
    sends = sends_since(sender, addr, start, hand_on);
    $display(
        "delayed hand-on: grant in %0d, probe answer in %0d, reads at stop 0 in %0d and %0d, %0d message(s) from stop 0, first in %0d",
        granted, probed, near_at, far_at, sends, sends != 0 ? hand_on.cycle : 0);
    if (near_at == 0 || far_at == 0) begin
      env::fail("delayed hand-on: a read did not reach the ring");
    end else if (sends != 1) begin
      env::fail($sformatf("delayed hand-on: stop 0 sent %0d messages, expected one hand-on",
                          sends));
    end else if (hand_on.cycle <= near_at || hand_on.cycle <= far_at) begin
      env::fail($sformatf(
                "delayed hand-on: the hand-on left in cycle %0d, before both reads had passed",
                hand_on.cycle));
    end else if (hand_on.kind != EV_DATA || hand_on.prio || hand_on.tokens != 14 ||
                 hand_on.dest != far || hand_on.fdest != far) begin
      env::fail($sformatf(
                "delayed hand-on: %s, expected data and 14 tokens without P, dest and fdest %0d",
                env::describe_event(hand_on), far));
    end else begin
      env::count_cover("queued hand-on extended");
    end
    if (sends != 0 && results[ticket].grant == GRANT_UNIQUE &&
        (probed == 0 || probed >= hand_on.cycle)) begin
      env::fail(
          "delayed hand-on: stop 0's L1 was granted unique and not probed before the hand-on");
    end

    // Request table and take rule 3: stops 1 and 3 copy, stop 4 takes the rest
    predict_none(addr);
    env::pred_set(sender, addr, 2, 1'b1);
    env::pred_set(near, addr, 1, 1'b0);
    env::pred_set(recorded, addr, 1, 1'b0);
    env::pred_set(far, addr, 12, 1'b0);
    env::check_pred(addr, "delayed hand-on");
    if (errors != 0) env::dump_events(addr);
  endtask

  // More queued answers with P at one stop than 16
  //
  // Stop 0 holds 24 lines whole. With its data slots held full, stops 1 and 3
  // store to 12 lines each, so stop 0 queues 24 answers with P, and stop 4
  // reads all 24, which extends the queued answers its 16 MSHRs reach.
  task automatic test_open_overflow();
    int unsigned holder = 0;
    int unsigned reader = 4;
    int unsigned lines = 24;
    int unsigned mem = (holder + Stops - 1) % Stops;
    line_addr_t addr[24];
    int unsigned storer[24];
    longint unsigned getm_at[24];
    longint unsigned gets_at[24];
    int unsigned store_ticket[24];
    int unsigned load_ticket[24];
    longint unsigned start;
    longint unsigned released;
    int queued = 0;
    int reads_passed = 0;
    int extended = 0;
    int extended_late = 0;
    result_t result;
    need_agents(4);
    if (stop_kind(mem) != STOP_MEM) begin
      env::fail("open overflow: a memory stop must feed stop 0");
      return;
    end
    for (int unsigned index = 0; index < lines; index++) begin
      addr[index] = env::line_at(0, index % 2, 5000 + index / 2);
      storer[index] = index < lines / 2 ? 1 : 3;
      run(agent_at(holder), OP_STORE, addr[index], result);
      run(agent_at(holder), OP_EVICT, addr[index], result);
    end
    quiesce();
    for (int unsigned index = 0; index < lines; index++) begin
      if (env::mon_hold(holder, addr[index]) != TokensPerLine) begin
        env::fail($sformatf("open overflow: stop 0 does not hold line %h whole", addr[index]));
        return;
      end
    end

    // Burst with stop 0's data slots held
    filler_start(1'b1);
    hold_stop = int'(mem);
    start = now;
    for (int unsigned index = 0; index < lines; index++) begin
      store_ticket[index] = env::issue(agent_at(storer[index]), OP_STORE, addr[index]);
    end
    cycles(8);
    for (int index = lines - 1; index >= 0; index--) begin
      load_ticket[index] = env::issue(agent_at(reader), OP_LOAD, addr[index]);
    end
    while (now - start < EventLimit) begin
      int getms = 0;
      int reads = 0;
      for (int unsigned index = 0; index < lines; index++) begin
        longint unsigned sent = request_sent(storer[index], addr[index], REQ_GETM, start);
        getm_at[index] = sent != 0 ? request_at(sent, addr[index], storer[index], holder) : 0;
        sent = request_sent(reader, addr[index], REQ_GETS, start);
        gets_at[index] = sent != 0 ? request_at(sent, addr[index], reader, holder) : 0;
        if (getm_at[index] != 0 && getm_at[index] + 4 < now) getms++;
        if (gets_at[index] != 0 && gets_at[index] + 4 < now) reads++;
      end
      if (getms == lines && reads >= 16) break;
      @(posedge clk_i);
    end

    // Answers decided and not yet sent
    for (int unsigned index = 0; index < lines; index++) begin
      event_t first;
      if (getm_at[index] != 0 && getm_at[index] + 4 < now &&
          sends_since(holder, addr[index], start, first) == 0) begin
        queued++;
      end
    end
    released = now;
    $display(
        "open overflow: %0d answers with P queued at stop 0 when its slots are released in cycle %0d",
        queued, released);
    hold_release();
    while (open_tickets != 0) begin
      @(posedge clk_i);
      if (now - released > DrainLimit) begin
        env::fail($sformatf("open overflow: %0d operations still open after %0d cycles",
                            open_tickets, DrainLimit));
        for (int unsigned index = 0; index < lines; index++) begin
          if (!results[store_ticket[index]].done || !results[load_ticket[index]].done) begin
            $display("line %h, store %s, load %s:", addr[index],
                     results[store_ticket[index]].done ? "done" : "open",
                     results[load_ticket[index]].done ? "done" : "open");
            env::dump_events(addr[index]);
          end
        end
        $fatal(1, "TEST FAILED: operations hang");
      end
    end
    quiesce();

    // Every read that passed a queued answer extended it and drew no answer of its own.
    // A read that reached stop 0 before the store is answered from the tags first.
    for (int unsigned index = 0; index < lines; index++) begin
      event_t answer;
      int sends = sends_since(holder, addr[index], start, answer);
      int rank = 0;
      for (int unsigned other = 0; other < lines; other++) begin
        if (getm_at[other] < getm_at[index]) rank++;
      end
      if (sends == 2 && gets_at[index] != 0 && gets_at[index] < getm_at[index] &&
          answer.kind == EV_DATA && !answer.prio && answer.tokens == 1 && answer.dest == reader) begin
        sends = sends_since(holder, addr[index], answer.cycle + 1, answer);
      end
      if (sends != 1 || answer.kind != EV_DATA || !answer.prio || answer.dest != storer[index]) begin
        env::fail($sformatf(
                  "open overflow: line %h: %0d messages from stop 0, expected one with P to stop %0d",
                  addr[index], sends, storer[index]));
        env::dump_events(addr[index]);
        continue;
      end
      if (gets_at[index] > getm_at[index] && gets_at[index] < answer.cycle) begin
        reads_passed++;
        if (answer.fdest != reader || !answer.store_pending) begin
          env::fail($sformatf(
                    "open overflow: line %h: the read passed the queued answer, which left as %s",
                    addr[index], env::describe_event(answer)));
          env::dump_events(addr[index]);
        end else begin
          extended++;
          if (rank >= 16) extended_late++;
        end
      end
    end
    $display(
        "open overflow: %0d reads passed queued answers, %0d extended them, %0d of those behind 16 others",
        reads_passed, extended, extended_late);
    if (queued <= 16) env::fail($sformatf("open overflow: only %0d answers were queued", queued));
    if (extended_late == 0) begin
      env::fail("open overflow: no read extended an answer queued behind 16 others");
    end
  endtask

  // A COLLECT victim answered before its COLLECT leaves
  //
  // Stop 0 holds P and 15 tokens of a line and stop 3 holds the last token.
  // Seven loads fill the rest of stop 0's set, and an eighth pushes the line
  // out as a COLLECT victim while stop 4 reads or writes it, 8 cycles before
  // to 24 cycles after that load. Each offset is sorted by what the ring
  // shows and held to the outcome of that order. The sweep runs three times:
  // with home stop 5, where a victim going home passes stop 4, then with a
  // shared L1 copy at stop 0, whose back-invalidation delays the COLLECT, and
  // last with home stop 2, where a victim going home does not pass stop 4.
  task automatic test_victim_collect_race();
    int unsigned holder = 0;
    int unsigned other = 3;
    int unsigned asker = 4;
    int windows = 0;
    int skipped = 0;
    string window_offsets = "";
    need_agents(4);
    for (int unsigned pass = 0; pass < 99; pass++) begin
      int offset = int'(pass % 33) - 8;
      bit l1_copy = pass / 33 == 1;
      for (int unsigned kind = 0; kind < 2; kind++) begin
        int unsigned round = 2 * pass + kind;
        line_addr_t addr = proto_line(pass < 66 ? 1 : 0, 300 + round);
        bit write = kind != 0;
        longint unsigned asked;
        longint unsigned finished = 0;
        result_t result;
        longint unsigned start;
        longint unsigned collect;
        event_t answer;
        int sends;
        string order;
        string kind_name;
        string copy_note;
        string copy_tag;
        bit built;

        // Stop 0 keeps P and 15 tokens, stop 3 one
        kind_name = "read";
        if (write) kind_name = "write";
        copy_note = "";
        copy_tag = "";
        if (l1_copy) begin
          copy_note = ", L1 copy";
          copy_tag  = "+L1";
        end
        own_line(holder, addr, l1_copy);
        run(agent_at(other), OP_LOAD, addr, result);
        for (int unsigned way = 1; way < CFG.WAYS; way++) begin
          void'(env::issue(agent_at(holder), OP_LOAD, env::same_set(addr, way)));
        end
        wait_all();
        quiesce();
        built = env::mon_hold(holder, addr) == 15 && env::mon_prio(holder, addr);
        if (!built) skipped++;

        start = now;
        if (offset < 0) begin
          void'(env::issue(agent_at(asker), write ? OP_STORE : OP_LOAD, addr));
          cycles(-offset);
          void'(env::issue(agent_at(holder), OP_LOAD, env::same_set(addr, CFG.WAYS)));
        end else begin
          void'(env::issue(agent_at(holder), OP_LOAD, env::same_set(addr, CFG.WAYS)));
          cycles(offset);
          void'(env::issue(agent_at(asker), write ? OP_STORE : OP_LOAD, addr));
        end
        wait_all_for(addr);
        quiesce();

        collect = request_sent(holder, addr, REQ_COLLECT, start);
        sends = sends_since(holder, addr, start, answer);
        asked = request_sent(asker, addr, write ? REQ_GETM : REQ_GETS, start);
        asked = asked != 0 ? request_at(asked, addr, asker, holder) : 0;
        foreach (events[index]) begin
          if (events[index].kind == EV_TAKE && events[index].stop == holder &&
              events[index].addr == addr && events[index].cycle >= start) begin
            finished = events[index].cycle;
          end
        end
        predict_none(addr);
        if (!built) begin
          order = "not built, the line left stop 0 before the last load";
        end else if (collect == 0 && sends == 1 && answer.kind == EV_DATA && answer.prio &&
            answer.tokens == 15 && answer.dest == asker) begin
          // The victim entry or, for a write, the tags sent everything to stop 4
          order = write ? "answered before any COLLECT" : "victim entry answered, COLLECT dropped";
          env::pred_set(asker, addr, write ? 16 : 15, 1'b1);
          if (!write) env::pred_set(other, addr, 1, 1'b0);
          if (!write) begin
            windows++;
            window_offsets = {
              window_offsets, $sformatf(" %0d%s/%0d", home_stop(addr), copy_tag, offset)
            };
            env::count_cover("COLLECT victim answered before it left");
          end
        end else if (collect != 0 && answer.kind == EV_DATA && answer.prio &&
                     answer.tokens == TokensPerLine && answer.dest == asker) begin
          // The COLLECT recorded the request and sent everything on completion
          order = "COLLECT left first";
          env::pred_set(asker, addr, 16, 1'b1);
        end else if (collect != 0 && answer.kind == EV_DATA && answer.prio &&
                     answer.tokens == TokensPerLine && answer.dest == home_stop(addr) &&
                     finished != 0 && asked > finished) begin
          // The request came after the COLLECT completed and stop 4 took the victim on its way
          order = "request after the COLLECT completed";
          env::pred_set(asker, addr, 16, 1'b1);
        end else if (!write && collect != 0 && answer.kind == EV_DATA && !answer.prio &&
                     answer.tokens == 1 && answer.dest == asker) begin
          // The tags answered the read, then the COLLECT took everything home
          order = "read answered from the tags";
          env::pred_set(home_stop(addr), addr, 16, 1'b1);
        end else begin
          order = "unexpected";
          env::fail($sformatf(
                    "victim collect race, offset %0d, %s, home %0d: %0d messages from stop 0, request at stop 0 in %0d, COLLECT sent in %0d",
                    offset, kind_name, home_stop(addr), sends, asked, collect));
          env::dump_events(addr);
        end
        $display("victim collect race, home %0d%s, offset %0d, %s: %s", home_stop(addr),
                 copy_note, offset, kind_name, order);
        if (built && order != "unexpected") begin
          env::check_pred(addr, $sformatf("victim collect race, %s", order));
        end

        // Stop 4 takes the other lines, so the next round finds stop 0's set empty
        for (int unsigned way = 1; way <= CFG.WAYS; way++) begin
          void'(env::issue(agent_at(asker), OP_STORE, env::same_set(addr, way)));
        end
        wait_all();
        quiesce();
      end
    end
    $display(
        "victim collect race: the read met the unsent victim entry at home/offset%s (%0d; +L1 with an L1 copy), %0d rounds not built",
        window_offsets, windows, skipped);
    if (windows == 0) begin
      env::fail("victim collect race: no offset met the victim entry before its COLLECT");
    end
  endtask

  // L1-present bits of ways reused at once
  //
  // Agent 0 fills one set with loads and stores, and after an offset misses
  // on eight more lines of the set, which evicts lines just granted, while
  // some of the stored lines are written back. Then another agent stores to
  // all sixteen lines: agent 0's L1 must see one probe for each line it holds
  // and none for the others. Agent 0 then reads every line back.
  function automatic bit stored(int unsigned way);
    return way < 8 ? way % 2 == 0 : way % 3 == 0;
  endfunction

  task automatic test_l1_bit_reuse();
    int unsigned owner = agent_stop(0);
    int unsigned rounds = 64;
    int unsigned empty_probes = 0;
    int unsigned probes = 0;
    need_agents(2);
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned writer = 1 + round % (agents - 1);
      int unsigned offset = round % 32;
      bit write_back = round / 32 % 2 == 0;
      line_addr_t base = line_addr_t'(64'h1_0000 + 64'(round) * 64'(CFG.SETS) * 16 +
                                      64'(round % CFG.SETS));
      line_addr_t addr[16];
      bit held[16];
      longint unsigned start;
      longint unsigned step;
      int unsigned count[16];
      for (int unsigned way = 0; way < 16; way++) begin
        addr[way] = env::same_set(base, way);
        count[way] = 0;
      end

      // Fill, then refill the ways of lines just granted
      start = now;
      for (int unsigned way = 0; way < 8; way++) begin
        void'(env::issue(0, stored(way) ? OP_STORE : OP_LOAD, addr[way]));
      end
      cycles(offset);
      for (int unsigned way = 8; way < 16; way++) begin
        void'(env::issue(0, stored(way) ? OP_STORE : OP_LOAD, addr[way]));
      end

      // Only written lines leave the L1 by themselves, through a writeback
      if (write_back) begin
        for (int unsigned way = 0; way < 16; way++) begin
          if (stored(way)) void'(env::issue(0, OP_EVICT, addr[way]));
        end
      end
      wait_all();
      quiesce();
      foreach (probe_answers[index]) begin
        if (probe_answers[index].stop == owner && probe_answers[index].cycle >= start &&
            !probe_answers[index].had_copy) begin
          empty_probes++;
          if (!write_back) begin
            env::fail($sformatf(
                      "L1 bit reuse, round %0d, offset %0d: agent 0's L1 probed for line %h, which it never held or had lost to a probe",
                      round, offset, probe_answers[index].addr));
          end
        end
      end

      // The writer takes every line
      for (int unsigned way = 0; way < 16; way++) held[way] = env::has_l1_copy(owner, addr[way]);
      step = now;
      for (int unsigned way = 0; way < 16; way++) void'(env::issue(writer, OP_STORE, addr[way]));
      wait_all();
      quiesce();
      foreach (probe_answers[index]) begin
        if (probe_answers[index].stop != owner || probe_answers[index].cycle < step) continue;
        probes++;
        for (int unsigned way = 0; way < 16; way++) begin
          if (probe_answers[index].addr == addr[way]) count[way]++;
        end
        if (!probe_answers[index].had_copy) begin
          env::fail($sformatf(
                    "L1 bit reuse, round %0d: agent 0's L1 probed for line %h, which it does not hold",
                    round, probe_answers[index].addr));
        end
      end
      for (int unsigned way = 0; way < 16; way++) begin
        if (count[way] != 32'(held[way])) begin
          env::fail($sformatf(
                    "L1 bit reuse, round %0d, offset %0d: line %h probed %0d times, its L1 copy %s",
                    round, offset, addr[way], count[way], held[way] ? "was held" : "was not held"));
        end
      end

      // Every line read back
      for (int unsigned way = 0; way < 16; way++) void'(env::issue(0, OP_LOAD, addr[way]));
      wait_all();
    end
    quiesce();
    $display(
        "L1 bit reuse: %0d rounds, %0d probes of held lines by the writers, %0d probes found no copy while lines were refilled",
        rounds, probes, empty_probes);
  endtask

  // Snoop answers that wait for an L1 probe
  //
  // Agent 0 holds lines its L1 keeps unique, every other one written, so each
  // read by another agent needs a downgrade probe first. The latency runs from
  // the handshake of the probe answer's last beat to the answer on agent 0's
  // ring output, both as the monitor and the L1 model sample them.
  task automatic probe_phase(int unsigned mode, int unsigned first, string label);
    int unsigned holder = agent_stop(0);
    int unsigned lines = 2 * (agents - 1);
    int unsigned hist[2][64];
    int unsigned count[2] = '{0, 0};
    int unsigned sum[2] = '{0, 0};
    int unsigned worst[2] = '{0, 0};
    int unsigned best[2] = '{0, 0};
    int unsigned first_worst = 0;
    longint unsigned start;
    result_t result;
    foreach (hist[dirty, index]) hist[dirty][index] = 0;
    for (int unsigned index = 0; index < lines; index++) begin
      run(0, index % 2 == 0 ? OP_STORE : OP_LOAD, env::line_at(0, 0, first + index), result);
    end
    quiesce();
    filler_free_every = mode == 1 ? 4 : 0;
    filler_load_percent = mode == 2 ? 75 : 0;
    filler_on = mode != 0;
    cycles(4 * Stops);
    start = now;
    for (int unsigned index = 0; index < lines; index++) begin
      run(1 + index % (agents - 1), OP_LOAD, env::line_at(0, 0, first + index), result);
    end
    hold_release();
    quiesce();
    for (int unsigned index = 0; index < lines; index++) begin
      line_addr_t addr = env::line_at(0, 0, first + index);
      int unsigned reader = agent_stop(1 + index % (agents - 1));
      probe_answer_t probe;
      bit probed = 1'b0;
      longint unsigned answered = 0;
      int unsigned latency;
      int unsigned dirty;
      foreach (probe_answers[entry]) begin
        if (probe_answers[entry].stop == holder && probe_answers[entry].addr == addr &&
            probe_answers[entry].cycle >= start) begin
          probe  = probe_answers[entry];
          probed = 1'b1;
        end
      end
      foreach (events[entry]) begin
        if (answered == 0 && events[entry].kind inside {EV_TOK, EV_DATA} &&
            events[entry].stop == holder && events[entry].addr == addr &&
            events[entry].dest == reader && events[entry].cycle >= start) begin
          answered = events[entry].cycle;
        end
      end
      if (!probed || answered == 0) begin
        env::fail($sformatf("%s: read of %h by stop %0d drew %s", label, addr, reader,
                            !probed ? "no probe of agent 0's L1" : "no answer from agent 0"));
        env::dump_events(addr);
        continue;
      end
      if (answered <= probe.cycle) begin
        env::fail($sformatf(
                  "%s: agent 0 answered the read of %h in cycle %0d, before its L1 in %0d", label,
                  addr, answered, probe.cycle));
        continue;
      end
      latency = int'(answered - probe.cycle);
      dirty = 32'(probe.dirty);
      if (latency > 6) begin
        $display("  %s: line %h, %s probe answer in %0d (first beat %0d), answer to stop %0d in %0d",
                 label, addr, probe.dirty ? "dirty" : "clean", probe.cycle, probe.first_cycle,
                 reader, answered);
      end
      hist[dirty][latency>63?63 : latency]++;
      if (count[dirty] == 0 || latency < best[dirty]) best[dirty] = latency;
      if (latency > worst[dirty]) worst[dirty] = latency;
      if (int'(answered - probe.first_cycle) > first_worst) begin
        first_worst = int'(answered - probe.first_cycle);
      end
      sum[dirty] += latency;
      count[dirty]++;
    end
    for (int dirty = 0; dirty < 2; dirty++) begin
      string histogram = "";
      for (int index = 0; index < 64; index++) begin
        if (hist[dirty][index] != 0) begin
          histogram = {histogram, $sformatf(" %0d:%0d", index, hist[dirty][index])};
        end
      end
      $display(
          "probe answer to ring, %s, %s probe answers: %0d, min %0d, mean %s, max %0d cycles, histogram%s",
          label, dirty != 0 ? "dirty" : "clean", count[dirty], best[dirty],
          mean_text(sum[dirty], count[dirty]), worst[dirty], histogram);
    end
    $display("probe answer to ring, %s: at most %0d cycles from the first beat of the probe answer",
             label, first_worst);
    if (count[0] + count[1] != lines) begin
      env::fail($sformatf("%s: %0d of %0d answers measured", label, count[0] + count[1], lines));
    end
    if (mode != 2 && (worst[0] > 6 || worst[1] > 6)) begin
      env::fail($sformatf("%s: an answer left %0d cycles after the probe answer, target 6", label,
                          worst[0] > worst[1] ? worst[0] : worst[1]));
    end
  endtask

  task automatic test_snoop_probe_latency();
    need_agents(2);
    filler_lines();
    probe_phase(0, 2100, "idle ring");
    probe_phase(1, 2200, "one slot in four free");
    probe_phase(2, 2300, "random 75% load, reported only");
  endtask

  // Hits while GETMs take tokens and read no data
  //
  // Agent 0 holds one token, without P, of each line of a pool the other
  // agents own, so a GETM for a pool line makes it send its token and write
  // its snoop copy, and no data is read. Meanwhile its L1 hits on eight lines
  // the L2 holds whole, one load at a time.
  bit stream_done;

  task automatic token_stream(line_addr_t pool[$], int unsigned shift);
    for (int unsigned index = 0; index < pool.size(); index++) begin
      void'(env::issue(1 + (index + shift) % (agents - 1), OP_STORE, pool[index]));
      cycles(4);
    end
    stream_done = 1'b1;
  endtask

  task automatic test_hit_under_token_snoops();
    int unsigned hitter = agent_stop(0);
    line_addr_t pool[$];
    line_addr_t hits[8];
    int unsigned count = 0;
    int unsigned late = 0;
    int unsigned sum = 0;
    int unsigned worst = 0;
    int unsigned overlapped = 0;
    int unsigned token_answers = 0;
    result_t result;
    need_agents(4);
    for (int unsigned index = 0; index < 96; index++) begin
      pool.push_back(line_addr_t'(64'h8000 + 64'(index)));
    end
    for (int unsigned index = 0; index < 8; index++) begin
      hits[index] = line_addr_t'(64'h9000 + 64'(index));
      run(0, OP_STORE, hits[index], result);
      run(0, OP_EVICT, hits[index], result);
    end
    foreach (pool[index]) void'(env::issue(1 + index % (agents - 1), OP_STORE, pool[index]));
    wait_all();

    for (int unsigned round = 0; round < 2; round++) begin
      longint unsigned start;

      // Agent 0 takes one token of every pool line
      foreach (pool[index]) void'(env::issue(0, OP_LOAD, pool[index]));
      wait_all();
      quiesce();
      foreach (pool[index]) begin
        if (env::mon_hold(hitter, pool[index]) != 1 || env::mon_prio(hitter, pool[index])) begin
          env::fail($sformatf("hit under token snoops: agent 0 holds %0d tokens of %h, expected 1",
                              env::mon_hold(hitter, pool[index]), pool[index]));
          return;
        end
      end

      // The stream of GETMs, and hits until it has passed
      start = now;
      stream_done = 1'b0;
      fork
        token_stream(pool, round + 1);
      join_none
      while (!stream_done || open_tickets != 0) begin
        for (int unsigned index = 0; index < 8; index++) begin
          int unsigned latency;
          bit met = 1'b0;
          run(0, OP_LOAD, hits[index], result);
          env::expect_result(result, 1'b1, CORE_READ_SHARED,
                             CFG.EXCLUSIVE_GRANT ? GRANT_UNIQUE : GRANT_SHARED,
                             "hit under token snoops");
          latency = int'(result.first_beat_cycle - result.accept_cycle);
          foreach (events[event_index]) begin
            if (events[event_index].kind == EV_TOK && events[event_index].stop == hitter &&
                stop_kind(events[event_index].dest) == STOP_AGENT &&
                events[event_index].cycle >= result.accept_cycle &&
                events[event_index].cycle <= result.first_beat_cycle + 2) begin
              met = 1'b1;
            end
          end
          count++;
          sum += latency;
          if (met) overlapped++;
          if (latency > worst) worst = latency;
          if (latency != HitLatency) begin
            late++;
            if (late <= 8) begin
              foreach (events[event_index]) begin
                if (events[event_index].kind == EV_REQ && events[event_index].stop != hitter &&
                    request_at(events[event_index].cycle, events[event_index].addr,
                               events[event_index].stop, hitter) + 4 >= result.accept_cycle &&
                    request_at(events[event_index].cycle, events[event_index].addr,
                               events[event_index].stop, hitter) <= result.first_beat_cycle) begin
                  $display("  %s, at agent 0 in %0d", env::describe_event(events[event_index]),
                           request_at(events[event_index].cycle, events[event_index].addr,
                                      events[event_index].stop, hitter));
                end
              end
              env::fail($sformatf(
                        "hit under token snoops: line %h, first beat %0d cycles after acceptance (cycle %0d), expected %0d",
                        hits[index], latency, result.accept_cycle, HitLatency));
            end
          end
          run(0, OP_EVICT, hits[index], result);
        end
      end
      foreach (events[index]) begin
        if (events[index].kind == EV_TOK && events[index].stop == hitter &&
            stop_kind(events[index].dest) == STOP_AGENT && events[index].cycle >= start) begin
          token_answers++;
        end
      end
      quiesce();
    end
    $display(
        "hit latency under token-only snoops: %0d hits, %0d with a token answer of agent 0 in flight, mean %s, max %0d cycles, %0d not 8; %0d token answers",
        count, overlapped, mean_text(sum, count), worst, late, token_answers);
    if (late > 8) begin
      env::fail($sformatf("hit under token snoops: %0d hits in all missed 8 cycles", late));
    end
    if (token_answers != 2 * pool.size()) begin
      env::fail($sformatf("hit under token snoops: %0d token answers from agent 0, expected %0d",
                          token_answers, 2 * pool.size()));
    end
    if (overlapped < 16) begin
      env::fail($sformatf("hit under token snoops: only %0d hits overlapped a token answer",
                          overlapped));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  int unsigned pool_sets;
  int unsigned pool_ways;
  int unsigned load_percent = 50;
  int unsigned store_percent = 35;
  int unsigned hot_percent = 0;
  int unsigned hot_lines = 2;

  function automatic line_addr_t pool_line(int unsigned set, int unsigned way);
    longint unsigned sets = 64'(CFG.SETS);
    return line_addr_t'(64'(set) * 5 % sets + 64'(way) * sets + 64 * sets);
  endfunction

  function automatic line_addr_t random_line();
    int unsigned set;
    int unsigned way;
    if (hot_percent != 0 && env::chance(hot_percent)) return pool_line(0, env::urange(hot_lines));
    set = env::urange(pool_sets);
    way = env::urange(pool_ways);
    return pool_line(set, way);
  endfunction

  function automatic op_e random_op();
    int unsigned pick = env::urange(100);
    if (pick < load_percent) return OP_LOAD;
    return pick < load_percent + store_percent ? OP_STORE : OP_EVICT;
  endfunction

  // Pool, mix and hot-line settings from the command line for soak runs. Left out, the
  // random tests draw exactly what they always did, so the listed seeds are unchanged.
  function automatic void random_overrides();
    bit given = 1'b0;
    given |= $value$plusargs("pool_sets=%d", pool_sets);
    given |= $value$plusargs("pool_ways=%d", pool_ways);
    given |= $value$plusargs("load_percent=%d", load_percent);
    given |= $value$plusargs("store_percent=%d", store_percent);
    given |= $value$plusargs("hot_percent=%d", hot_percent);
    given |= $value$plusargs("hot_lines=%d", hot_lines);
    if (pool_sets == 0 || pool_ways == 0 || hot_lines == 0 || load_percent + store_percent > 100)
    begin
      env::fail("random traffic: empty pool or a mix above 100%");
      pool_sets = 1;
      pool_ways = 1;
      hot_lines = 1;
    end
    if (given) begin
      $display(
          "random traffic: %0d sets x %0d ways, %0d%% loads, %0d%% stores, %0d%% on %0d hot lines",
          pool_sets, pool_ways, load_percent, store_percent, hot_percent, hot_lines);
    end
  endfunction

  bit traffic_stop;

  task automatic random_traffic(int unsigned operations, int unsigned depth);
    int unsigned issued = 0;
    while (issued < operations && !traffic_stop) begin
      int unsigned agent = env::urange(agents);
      if (cmd_q[agent].size() < depth) begin
        op_e op = random_op();
        void'(env::issue(agent, op, random_line()));
        issued++;
      end
      if (env::chance(40)) @(posedge clk_i);
    end
  endtask

  task automatic test_random(int unsigned operations, int unsigned backpressure);
    int unsigned percent = backpressure;
    void'($value$plusargs("backpressure=%d", percent));
    fixed_timing = 1'b0;
    env::set_backpressure(percent);
    pool_sets = agents > 1 ? 3 : 2;
    pool_ways = CFG.WAYS + 4;
    random_overrides();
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
          op_e op = random_op();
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
    random_overrides();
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
    wait (test_go);
    if (test_name == "open_overflow") begin
      test_matched = 1'b1;
      test_open_overflow();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "victim_collect_race") begin
      test_matched = 1'b1;
      test_victim_collect_race();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "l1_bit_reuse") begin
      test_matched = 1'b1;
      test_l1_bit_reuse();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "snoop_probe_latency") begin
      test_matched = 1'b1;
      test_snoop_probe_latency();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hit_under_token_snoops") begin
      test_matched = 1'b1;
      test_hit_under_token_snoops();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hold_behind_data") begin
      test_matched = 1'b1;
      test_hold_behind_data();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hold_bound") begin
      test_matched = 1'b1;
      test_hold_bound(1);
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hold_bound_two") begin
      test_matched = 1'b1;
      test_hold_bound(2);
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "hold_own_line") begin
      test_matched = 1'b1;
      test_hold_own_line();
      test_ran = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name == "slot_use") begin
      test_matched = 1'b1;
      test_slot_use();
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

  `include "tst_tb_tests_grant.svh"
  `include "tst_tb_tests_evict.svh"
  `include "tst_tb_tests_errors.svh"
  `include "tst_tb_tests_probe.svh"
  `include "tst_tb_tests_victim.svh"
  `include "tst_tb_tests_spec.svh"
  `include "tst_tb_tests_hold.svh"
  `include "tst_tb_tests_returns.svh"
  `include "tst_tb_tests_lost_stores.svh"
  `include "tst_tb_tests_wb_dirty.svh"
  `include "tst_tb_tests_random_wb.svh"
  `include "tst_tb_tests_wb_clear.svh"
  `include "tst_tb_tests_counters.svh"

endmodule
