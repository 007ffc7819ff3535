  // ---------------------------------------------------------------------------
  // Random L1 writebacks crossing probes and responses
  // ---------------------------------------------------------------------------
  // Most lines are written and many are evicted soon after, so the L1 keeps
  // writebacks going while other agents take the same lines. Each L1 may move
  // a written line into its writeback buffer when a probe of it shows up, hold
  // probe_ready low for a while after a probe is offered (so the probe service
  // fills), and delay a writeback's first beat. Upgrade bursts load a line and
  // then store to it several times at once, so several upgrades of one line
  // are outstanding. +move_percent and +probe_hold_percent give the chance of
  // the first two per L1 (60 and 40 unless given). The checks are those of the
  // reference model, the ring monitor and tst_tb_coherence.
  int unsigned wb_bursts_open;

  task automatic upgrade_burst(int unsigned agent, line_addr_t addr, int unsigned stores);
    int unsigned load = env::issue(agent, OP_LOAD, addr);
    wb_bursts_open++;
    fork
      begin
        while (!results[load].done) @(posedge clk_i);
        repeat (stores) void'(env::issue(agent, OP_STORE, addr));
        wb_bursts_open--;
      end
    join_none
  endtask

  task automatic wb_traffic(int unsigned operations, int unsigned depth);
    int unsigned issued = 0;
    while (issued < operations) begin
      int unsigned agent = env::urange(agents);
      if (cmd_q[agent].size() < depth) begin
        int unsigned pick = env::urange(100);
        line_addr_t addr = random_line();
        if (pick < 15) begin
          int unsigned stores = 2 + env::urange(CFG.MERGES);
          upgrade_burst(agent, addr, stores);
          issued += 1 + stores;
        end else if (pick < 30) begin
          void'(env::issue(agent, OP_STORE, addr));
          void'(env::issue(agent, OP_EVICT, addr));
          issued += 2;
          if (env::chance(50)) begin
            void'(env::issue(agent, env::chance(50) ? OP_LOAD : OP_STORE, addr));
            issued++;
          end
        end else begin
          void'(env::issue(agent, random_op(), addr));
          issued++;
        end
      end
      if (env::chance(40)) @(posedge clk_i);
    end
    while (wb_bursts_open != 0) @(posedge clk_i);
  endtask

  task automatic test_random_wb(int unsigned operations);
    string setup = "";
    int unsigned move_percent = 60;
    int unsigned probe_hold_percent = 40;
    void'($value$plusargs("move_percent=%d", move_percent));
    void'($value$plusargs("probe_hold_percent=%d", probe_hold_percent));
    fixed_timing = 1'b0;
    knob_req_gap = 5 + env::urange(21);
    knob_wb_gap = 5 + env::urange(36);
    knob_rsp_stall = 10 + env::urange(51);
    knob_probe_stall = 10 + env::urange(61);
    knob_probe_rsp_gap = 5 + env::urange(26);
    knob_store_delay = 5 + env::urange(36);
    knob_probe_delay = env::urange(31);
    probe_delay_max = 4 + env::urange(27);
    line_jobs = CFG.MERGES + 1;
    pool_sets = 2 + env::urange(2);
    pool_ways = CFG.WAYS + 2 + env::urange(7);
    load_percent = 30;
    store_percent = 45;
    for (int unsigned agent = 0; agent < agents; agent++) begin
      int unsigned stop = agent_stop(agent);
      l1_wb_on_probe[stop] = env::chance(move_percent);
      l1_wb_start_hold[stop] = env::chance(50) ? env::urange(13) : 0;
      probe_accept_hold[stop] = env::chance(probe_hold_percent) ? 4 + env::urange(31) : 0;
      setup = {setup, $sformatf(" stop %0d: move %0d, first beat +%0d, probe hold %0d;", stop,
                                l1_wb_on_probe[stop], l1_wb_start_hold[stop],
                                probe_accept_hold[stop])};
    end
    random_overrides();
    $display(
        "random_wb: gaps request %0d%% writeback %0d%% probe answer %0d%%, stalls response %0d%% probe %0d%%, probe delay %0d%% up to %0d cycles, pool %0d x %0d;%s",
        knob_req_gap, knob_wb_gap, knob_probe_rsp_gap, knob_rsp_stall, knob_probe_stall,
        knob_probe_delay, probe_delay_max, pool_sets, pool_ways, setup);
    wb_traffic(operations, 8);
    quiesce();
    for (int unsigned agent = 0; agent < agents; agent++) begin
      int unsigned stop = agent_stop(agent);
      l1_wb_on_probe[stop] = 1'b0;
      l1_wb_start_hold[stop] = 0;
      probe_accept_hold[stop] = 0;
    end
    line_jobs = 1;
    $display("random_wb: %0d loads checked, %0d stores, %0d L1 hits, %0d L2 requests, %0d probes",
             ref_loads, ref_stores, l1_hits, l2_requests, probes_seen);
  endtask

  initial begin
    int unsigned operations;
    wait (test_go);
    if (test_name == "random_wb") begin
      test_matched = 1'b1;
      if (!$value$plusargs("operations=%d", operations)) operations = 3000;
      test_random_wb(operations);
      test_ran = 1'b1;
    end
  end
