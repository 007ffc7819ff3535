// Unit testbench of the snoop engine: one harness per ring, same test on both
module tb;

  import tst_pkg::*;

  localparam tst_cfg_t Cfg = TstCfgSmall;
  localparam int Rings = 2;
  // The 6-cycle target counts to the cycle the answer is on the ring, which is
  // the cycle after the engine hands it to the stop
  localparam int Target = 5;
  // The done pulse comes a cycle after the L1's answer, so an answer that
  // waited for it has one cycle less
  localparam int ProbeTarget = Target - 1;

  logic              clk;
  logic              rst_n;
  logic              stop;
  int                test;
  int                seed;
  int                cycles;
  int                resets;
  int                cycle;
  string             name;
  int                shortfall;

  logic  [Rings-1:0] drained;
  int                errors       [Rings];
  int                messages     [Rings];
  int                latency      [Rings];
  int                latency_probe[Rings];

  for (genvar r = 0; r < Rings; r++) begin : g_ring
    snoop_harness #(
      .CFG (Cfg),
      .RING(r)
    ) u_harness (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .test_i             (test),
      .stop_i             (stop),
      .drained_o          (drained[r]),
      .errors_o           (errors[r]),
      .messages_o         (messages[r]),
      .latency_max_o      (latency[r]),
      .latency_probe_max_o(latency_probe[r])
    );
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic int total_errors();
    int n;
    n = 0;
    for (int r = 0; r < Rings; r++) n += errors[r];
    return n;
  endfunction

  initial begin
    shortfall = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    case (name)
      "basic":        test = 0;
      "back_to_back": test = 1;
      "probe_bypass": test = 2;
      "latency":      test = 3;
      "pressure":     test = 4;
      "returns":      test = 5;
      "hand_on":      test = 6;
      "random":       test = 7;
      "open_burst":   test = 8;
      "overflow":     test = 9;
      "queued":       test = 10;
      "return_wait":  test = 11;
      "dirty_race":   test = 12;
      "victim_return": test = 13;
      "wb_race":      test = 14;
      default: begin
        $error("unknown test %s", name);
        $fatal(1);
      end
    endcase
    // A falling edge before the first clock, whatever the start state
    stop  = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Traffic, with resets in the middle of it
    for (int k = 0; k < resets; k++) begin
      repeat (cycles / (resets + 1) + (seed * 37 + k * 11) % 97) @(posedge clk);
      rst_n <= 1'b0;
      repeat (1 + (seed + k) % 3) @(posedge clk);
      rst_n <= 1'b1;
    end
    repeat (cycles) @(posedge clk);

    // Drain and check
    stop <= 1'b1;
    repeat (4) @(posedge clk);
    while (drained != '1) @(posedge clk);
    repeat (2) @(posedge clk);

    report(0, g_ring[0].u_harness.n_record, g_ring[0].u_harness.n_holder,
           g_ring[0].u_harness.n_claim, g_ring[0].u_harness.n_absorb,
           g_ring[0].u_harness.n_reinject, g_ring[0].u_harness.n_ret_take,
           g_ring[0].u_harness.n_merge_prio, g_ring[0].u_harness.n_merge_hand_on,
           g_ring[0].u_harness.n_turn, g_ring[0].u_harness.n_probe, g_ring[0].u_harness.n_unit_push,
           g_ring[0].u_harness.n_free, g_ring[0].u_harness.n_same_line, g_ring[0].u_harness.n_own,
           g_ring[0].u_harness.n_first_access, g_ring[0].u_harness.max_pending,
           g_ring[0].u_harness.max_open);
    report(1, g_ring[1].u_harness.n_record, g_ring[1].u_harness.n_holder,
           g_ring[1].u_harness.n_claim, g_ring[1].u_harness.n_absorb,
           g_ring[1].u_harness.n_reinject, g_ring[1].u_harness.n_ret_take,
           g_ring[1].u_harness.n_merge_prio, g_ring[1].u_harness.n_merge_hand_on,
           g_ring[1].u_harness.n_turn, g_ring[1].u_harness.n_probe, g_ring[1].u_harness.n_unit_push,
           g_ring[1].u_harness.n_free, g_ring[1].u_harness.n_same_line, g_ring[1].u_harness.n_own,
           g_ring[1].u_harness.n_first_access, g_ring[1].u_harness.max_pending,
           g_ring[1].u_harness.max_open);

    cover_line(0, "probe done out of order", g_ring[0].u_harness.n_probe_passed);
    cover_line(1, "probe done out of order", g_ring[1].u_harness.n_probe_passed);

    // The latency test needs slots taken before the line is read
    if (test == 3) begin
      need(0, "data messages sent a cycle early", g_ring[0].u_harness.n_late, 20);
      need(1, "data messages sent a cycle early", g_ring[1].u_harness.n_late, 20);
    end
    $display("data messages sent a cycle early: %0d and %0d", g_ring[0].u_harness.n_late,
             g_ring[1].u_harness.n_late);

    if (test == 10) begin
      for (int r = 0; r < Rings; r++) begin
        int store_marks;
        int prio_turns;
        store_marks = (r == 0) ? g_ring[0].u_harness.n_hand_on_store :
                                 g_ring[1].u_harness.n_hand_on_store;
        prio_turns = (r == 0) ? g_ring[0].u_harness.n_turn_prio : g_ring[1].u_harness.n_turn_prio;
        $display("ring %0d: %0d hand-ons marked store-pending, %0d victims with P turned round", r,
                 store_marks, prio_turns);
        need(r, "queued hand-ons marked store-pending by a write", store_marks, 10);
        need(r, "queued victims with P turned round", prio_turns, 10);
      end
    end

    // Every P message after a dirty answer must carry it, whether it was
    // queued at the answer or decided before the tags showed it
    if (test == 12) begin
      $display("P messages left dirty: %0d and %0d", g_ring[0].u_harness.n_prio_dirty,
               g_ring[1].u_harness.n_prio_dirty);
      $display("queued P messages marked by the answer: %0d and %0d",
               g_ring[0].u_harness.n_dirty_marked, g_ring[1].u_harness.n_dirty_marked);
      $display("P decided before the tags showed the answer: %0d and %0d",
               g_ring[0].u_harness.n_dirty_window, g_ring[1].u_harness.n_dirty_window);
      need(0, "dirty P messages", g_ring[0].u_harness.n_prio_dirty, 100);
      need(1, "dirty P messages", g_ring[1].u_harness.n_prio_dirty, 100);
      need(0, "queued P messages marked by the answer", g_ring[0].u_harness.n_dirty_marked, 20);
      need(1, "queued P messages marked by the answer", g_ring[1].u_harness.n_dirty_marked, 20);
      need(0, "P decided before the tags showed the answer", g_ring[0].u_harness.n_dirty_window, 10);
      need(1, "P decided before the tags showed the answer", g_ring[1].u_harness.n_dirty_window, 10);
    end
    // A writeback that lands after the decision reaches the queued message
    // through its open entry, one that lands in its stage-1 cycle too
    if (test == 14) begin
      for (int r = 0; r < Rings; r++) begin
        int landed;
        int marked;
        int window;
        int tags;
        landed = (r == 0) ? g_ring[0].u_harness.n_wb_landed : g_ring[1].u_harness.n_wb_landed;
        marked = (r == 0) ? g_ring[0].u_harness.n_wb_marked : g_ring[1].u_harness.n_wb_marked;
        window = (r == 0) ? g_ring[0].u_harness.n_wb_window : g_ring[1].u_harness.n_wb_window;
        tags = (r == 0) ? g_ring[0].u_harness.n_wb_tags : g_ring[1].u_harness.n_wb_tags;
        $display("ring %0d: %0d writebacks, %0d queued P messages marked, %0d P decided from a stale read, %0d after the tags showed it",
                 r, landed, marked, window, tags);
        need(r, "writebacks landed", landed, 200);
        need(r, "queued P messages marked by a writeback", marked, 50);
        need(r, "P decided from a read before the writeback", window, 3);
        need(r, "P decided after the tags showed the writeback", tags, 20);
      end
    end
    if (test == 13) begin
      $display("returns re-injected while a victim held the line: %0d and %0d",
               g_ring[0].u_harness.n_victim_return, g_ring[1].u_harness.n_victim_return);
      need(0, "returns re-injected while a victim held the line",
           g_ring[0].u_harness.n_victim_return, 100);
      need(1, "returns re-injected while a victim held the line",
           g_ring[1].u_harness.n_victim_return, 100);
    end

    if (test == 9) begin
      $display("merge overflows: %0d and %0d", g_ring[0].u_harness.n_overflow,
               g_ring[1].u_harness.n_overflow);
      need(0, "merge overflows", g_ring[0].u_harness.n_overflow, 10);
      need(1, "merge overflows", g_ring[1].u_harness.n_overflow, 10);
    end

    $display("longest wait of a return for its lookup: %0d and %0d cycles",
             g_ring[0].u_harness.max_ret_wait, g_ring[1].u_harness.max_ret_wait);
    if (test == 11) begin
      $display("requests held back for a reserved slot: %0d and %0d", g_ring[0].u_harness.n_kept,
               g_ring[1].u_harness.n_kept);
      need(0, "requests held back for a reserved slot", g_ring[0].u_harness.n_kept, 10);
      need(1, "requests held back for a reserved slot", g_ring[1].u_harness.n_kept, 10);
    end

    // Only the probe bypass test sends no data
    if (test != 2) begin
      need(0, "cycles with a queued data line", g_ring[0].u_harness.n_queued_group, 1);
      need(1, "cycles with a queued data line", g_ring[1].u_harness.n_queued_group, 1);
      need(0, "group epoch flips", g_ring[0].u_harness.n_flip, 1);
      need(1, "group epoch flips", g_ring[1].u_harness.n_flip, 1);
      need(0, "data messages left from the old epoch", g_ring[0].u_harness.n_left_old_epoch, 1);
      need(1, "data messages left from the old epoch", g_ring[1].u_harness.n_left_old_epoch, 1);
    end

    for (int r = 0; r < Rings; r++) begin
      if (r == 0) begin
        $display("ring 0: %0d victims claimed on offer, %0d evict pushes dropped",
                 g_ring[0].u_harness.n_claim_on_offer, g_ring[0].u_harness.n_dropped);
      end else begin
        $display("ring 1: %0d victims claimed on offer, %0d evict pushes dropped",
                 g_ring[1].u_harness.n_claim_on_offer, g_ring[1].u_harness.n_dropped);
      end
    end

    g_ring[0].u_harness.print_latency();
    g_ring[1].u_harness.print_latency();

    for (int r = 0; r < Rings; r++) begin
      $display(
        "ring %0d: %0d messages checked, request to injection max %0d cycles, probe answer to injection max %0d cycles",
        r, messages[r], latency[r], latency_probe[r]);
      if (messages[r] == 0) begin
        $error("ring %0d: no message was checked", r);
      end
      if ((test == 3 || test == 2) && latency[r] > Target) begin
        $error("ring %0d: snoop answer handed to the stop after %0d cycles, limit is %0d", r,
               latency[r], Target);
      end
      if (latency_probe[r] > ProbeTarget) begin
        $error("ring %0d: answer handed to the stop %0d cycles after its probe answer, limit is %0d",
               r, latency_probe[r], ProbeTarget);
      end
    end
    if (shortfall != 0 || total_errors() != 0 ||
        (test == 3 && (latency[0] > Target || latency[1] > Target)) ||
        latency_probe[0] > ProbeTarget || latency_probe[1] > ProbeTarget || messages[0] == 0 ||
        messages[1] == 0) begin
      $fatal(1, "TEST FAILED: %0d errors", total_errors());
    end
    $display("TEST PASSED");
    $finish;
  end

  // What a test must have exercised to count

  task automatic need(int ring, string what, int got, int least);
    if (got < least) begin
      $error("ring %0d: %s happened %0d times, the test needs %0d", ring, what, got, least);
      shortfall++;
    end
  endtask

  task automatic cover_line(int ring, string name, int count);
    if (count != 0) $display("cover ring %0d %s %0d", ring, name, count);
  endtask

  task automatic report(int ring, int n_record, int n_holder, int n_claim, int n_absorb,
                        int n_reinject, int n_ret_take, int n_merge_prio, int n_merge_hand_on,
                        int n_turn, int n_probe, int n_unit_push, int n_free, int n_same_line,
                        int n_own, int n_first_access, int max_pending, int max_open);
    // One line per cover point, as the other tests print them
    cover_line(ring, "record", n_record);
    cover_line(ring, "holder note", n_holder);
    cover_line(ring, "victim claim", n_claim);
    cover_line(ring, "return absorbed", n_absorb);
    cover_line(ring, "return re-injected", n_reinject);
    cover_line(ring, "return taken by a writer", n_ret_take);
    cover_line(ring, "P message extended", n_merge_prio);
    cover_line(ring, "hand-on extended", n_merge_hand_on);
    cover_line(ring, "queued message turned round", n_turn);
    cover_line(ring, "probe", n_probe);
    cover_line(ring, "unit push", n_unit_push);
    cover_line(ring, "way freed", n_free);
    cover_line(ring, "same line back to back", n_same_line);
    cover_line(ring, "own request ignored", n_own);
    cover_line(ring, "request in the first cycle after reset", n_first_access);
    $display("ring %0d: deepest outbound queue %0d, most open messages %0d", ring, max_pending,
             max_open);
    case (test)
      0: begin
        need(ring, "probes", n_probe, 10);
        need(ring, "way frees", n_free, 10);
      end
      1: need(ring, "back-to-back requests to one line", n_same_line, 500);
      2: need(ring, "probes", n_probe, 20);
      3: need(ring, "probes", n_probe, 20);
      4: need(ring, "queue depth", max_pending, 40);
      5: begin
        need(ring, "absorbed returns", n_absorb, 20);
        need(ring, "re-injected returns", n_reinject, 20);
        need(ring, "returns taken by a GETM", n_ret_take, 20);
        need(ring, "queued returns turned round", n_turn, 5);
      end
      6: need(ring, "hand-on extensions", n_merge_hand_on, 5);
      10: need(ring, "queued messages turned round", n_turn, 10);
      11: begin
        need(ring, "absorbed returns", n_absorb, 20);
        need(ring, "re-injected returns", n_reinject, 20);
      end
      9: begin
        need(ring, "absorbed returns", n_absorb, 20);
        need(ring, "returns taken by a GETM", n_ret_take, 20);
      end
      // The old table held 16 messages
      8: begin
        need(ring, "open messages queued at once", max_open, 17);
        need(ring, "P-message merges", n_merge_prio, 100);
      end
      // Checked at the end of the run
      12, 13, 14: ;
      default: begin
        need(ring, "records", n_record, 5);
        need(ring, "holder notes", n_holder, 5);
        need(ring, "victim claims", n_claim, 5);
        need(ring, "P-message merges", n_merge_prio, 2);
        need(ring, "queued messages turned round", n_turn, 2);
        need(ring, "unit pushes", n_unit_push, 10);
        need(ring, "own requests", n_own, 5);
      end
    endcase
    if (resets != 0) need(ring, "requests in the first cycle after reset", n_first_access, resets);
  endtask

  // Watchdog
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > 3 * cycles + 20000) begin
        $error("watchdog: test did not finish");
        $fatal(1, "TEST FAILED: watchdog");
      end
      if (total_errors() > 20) begin
        $fatal(1, "TEST FAILED: too many errors");
      end
    end
  end

endmodule
