  // A miss whose victim still has a snoop's probe queued
  //
  // Agent 0 fills one set, its first way with a line its L1 keeps written,
  // and writes fourteen lines of other sets on the same ring. With every L1's
  // probe channel stopped, agent 1 reads the fourteen lines and then the first
  // one, so agent 0 queues a downgrade probe for each, the last behind all the
  // others. Agent 0 then writes a new line of the set, whose victim is the
  // first way. The miss must not take that way before the probe is done:
  // otherwise the new line can fill it first and the late probe clears the
  // new line's L1-unique bit, after which agent 1's read of the new line is
  // answered without collecting agent 0's store.
  task automatic test_queued_probe_victim();
    line_addr_t held = env::line_at(0, 1, 5000);
    line_addr_t fresh = env::same_set(held, 9);
    line_addr_t others[14];
    result_t result;
    longint unsigned start;
    longint unsigned probed = 0;
    longint unsigned asked;
    need_agents(2);
    for (int unsigned index = 0; index < 14; index++) begin
      others[index] = env::line_at(0, 0, 6000 + index);
    end

    // The set fills in way order, so the first way is the oldest
    run(0, OP_STORE, held, result);
    for (int unsigned way = 1; way < CFG.WAYS; way++) begin
      run(0, OP_LOAD, env::same_set(held, way), result);
    end
    foreach (others[index]) void'(env::issue(0, OP_STORE, others[index]));
    wait_all();
    quiesce();

    // Reads of agent 0's written lines, each answered after a downgrade
    fixed_timing = 1'b0;
    knob_probe_stall = 100;
    foreach (others[index]) void'(env::issue(1, OP_LOAD, others[index]));
    cycles(40);
    void'(env::issue(1, OP_LOAD, held));
    cycles(60);

    // The miss in the set, then the probe channels run again
    start = now;
    void'(env::issue(0, OP_STORE, fresh));
    cycles(400);
    knob_probe_stall = 0;
    fixed_timing = 1'b1;
    wait_all();
    quiesce();

    // The new line's request leaves only once the L1 has answered the snoop's
    // probe, the first of the two that the old line draws
    foreach (probe_answers[index]) begin
      if (probe_answers[index].stop == agent_stop(0) && probe_answers[index].addr == held &&
          probe_answers[index].cycle >= start && probed == 0) begin
        probed = probe_answers[index].cycle;
      end
    end
    asked = request_sent(agent_stop(0), fresh, REQ_GETM, start);
    if (probed == 0 || asked == 0) begin
      env::fail($sformatf("queued probe victim: %s", probed == 0 ?
                          "agent 0's L1 was not probed for the first line" :
                          "agent 0 sent no GETM for the new line"));
    end else if (asked < probed) begin
      env::fail($sformatf(
                "queued probe victim: GETM for %h left in cycle %0d, before the probe of its victim %h was answered in %0d",
                fresh, asked, held, probed));
    end

    // Agent 1 reads the new line and writes the old one
    run(1, OP_LOAD, fresh, result);
    run(1, OP_STORE, held, result);
    run(0, OP_LOAD, held, result);
    quiesce();
  endtask

  initial begin
    wait (test_go);
    if (test_name == "queued_probe_victim") begin
      test_matched = 1'b1;
      test_queued_probe_victim();
      test_ran = 1'b1;
    end
  end
