// Data array bench for one build, checked against a golden memory
module data_array_bench #(
  parameter tst_pkg::tst_cfg_t CFG = tst_pkg::TstCfgSmall,
  parameter string NAME = "small"
);

  import tst_pkg::*;

  localparam int unsigned Sets = CFG.SETS;
  localparam int unsigned Ways = CFG.WAYS;
  localparam int unsigned Victims = CFG.VICTIMS;
  localparam int unsigned SetBits = cfg_set_bits(CFG);
  localparam int unsigned Rings = MaxRings;
  localparam int unsigned Banks = 4;
  localparam int unsigned PoolSets = 8;
  localparam int unsigned Latency = DataReadLatency;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned MaxErrors = 10;

  // Low-priority ports, in the order the bench counts them
  localparam int unsigned Fill = 0;
  localparam int unsigned Beat = 1;
  localparam int unsigned Capture = 2;
  localparam int unsigned Load = 3;
  localparam int unsigned Ports = 4;

  typedef logic [SetBits-1:0] set_t;

  typedef struct packed {
    logic       valid;
    logic [1:0] known;
    line_data_t data;
  } expected_read_t;

  // Clock, running only when this build is picked
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  bit   active = 1'b0;

  initial begin
    string picked;
    if (!$value$plusargs("cfg=%s", picked)) begin
      picked = "small";
    end
    active = picked == NAME;
    if (active) begin
      forever #5 clk = ~clk;
    end
  end

  // Device under test
  data_snoop_read_t [Rings-1:0] snoop_rd;
  line_data_t       [Rings-1:0] snoop_data;
  logic                         core_valid;
  data_line_ref_t               core_rd;
  logic                         core_gnt;
  line_data_t                   core_data;
  logic                         fill_valid;
  data_fill_t                   fill;
  logic                         fill_ready;
  logic                         load_valid;
  data_line_ref_t               load;
  logic                         load_ready;
  logic                         load_data_valid;
  line_data_t                   load_data;
  logic                         beat_valid;
  data_beat_write_t             beat;
  logic                         beat_ready;
  logic                         forward_valid;
  logic                         capture_valid;
  victim_capture_t              capture;
  logic                         capture_ready;
  victim_event_t                capture_done;

  tst_data_array #(
    .CFG(CFG)
  ) dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .snoop_rd_i       (snoop_rd),
    .snoop_rd_data_o  (snoop_data),
    .core_rd_valid_i  (core_valid),
    .core_rd_i        (core_rd),
    .core_rd_gnt_o    (core_gnt),
    .core_rd_data_o   (core_data),
    .fill_valid_i     (fill_valid),
    .fill_i           (fill),
    .fill_ready_o     (fill_ready),
    .load_valid_i     (load_valid),
    .load_i           (load),
    .load_ready_o     (load_ready),
    .load_data_valid_o(load_data_valid),
    .load_data_o      (load_data),
    .beat_valid_i     (beat_valid),
    .beat_i           (beat),
    .beat_ready_o     (beat_ready),
    .forward_valid_i  (forward_valid),
    .forward_i        (beat),
    .capture_valid_i  (capture_valid),
    .capture_i        (capture),
    .capture_ready_o  (capture_ready),
    .capture_done_o   (capture_done)
  );

  // Golden memory, known per 256-bit half. Writes land in their grant cycle and
  // reads see the memory of their grant cycle. Nothing is known after a reset.
  line_data_t                 gold_line            [    Sets] [   Ways];
  logic           [      1:0] gold_known           [    Sets] [   Ways];
  line_data_t                 gold_victim          [ Victims];
  bit                         victim_known         [ Victims];
  int unsigned                victim_inflight      [ Victims];
  line_data_t                 capture_line         [ Victims];

  // Reads in flight, index 0 from the last cycle, 1 from the one before
  expected_read_t             snoop_pipe           [   Rings] [Latency];
  expected_read_t             core_pipe            [ Latency];
  expected_read_t             load_pipe            [ Latency];
  logic                       capture_pipe         [ Latency];
  victim_idx_t                capture_idx_pipe     [ Latency];

  // Stimulus mix, in percent
  int unsigned                pct_snoop;
  int unsigned                pct_victim_src;
  int unsigned                pct_core;
  int unsigned                pct_port             [   Ports];

  set_t                       pool_set             [PoolSets];
  int unsigned                errors;
  int unsigned                cycle;
  int unsigned                open_cycles;
  int unsigned                waited_grants        [   Ports];
  logic           [Ports-1:0] taken;
  int unsigned                checked_reads;
  int unsigned                checked_victim_reads;
  int unsigned                forwarded_reads;
  int unsigned                conflicts;

  // Helpers
  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic logic ring_on(int unsigned ring);
    return ring < CFG.RING_COUNT;
  endfunction

  function automatic set_t set_of(line_addr_t addr);
    return addr[SetBits-1:0];
  endfunction

  function automatic logic [1:0] bank_of(line_addr_t addr);
    return addr[1:0];
  endfunction

  // A pool address; ring -1 takes any line
  function automatic line_addr_t pick_addr(int ring);
    set_t set;
    line_addr_t addr;
    set = pool_set[$urandom_range(PoolSets-1)];
    if ((ring >= 0) && (CFG.RING_COUNT == 2)) begin
      set[0] = ring[0];
    end
    addr = line_addr_t'({$urandom, $urandom});
    addr[SetBits-1:0] = set;
    return addr;
  endfunction

  function automatic line_data_t random_line();
    line_data_t line;
    for (int unsigned word = 0; word < LineBits / 32; word++) begin
      line[word*32+:32] = $urandom;
    end
    return line;
  endfunction

  function automatic expected_read_t gold_read(line_addr_t addr, way_idx_t way);
    expected_read_t read;
    read.valid = 1'b1;
    read.known = gold_known[set_of(addr)][way];
    read.data  = gold_line[set_of(addr)][way];
    return read;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("[%s cycle %0d] %s", NAME, cycle, message);
    if (errors >= MaxErrors) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void compare(string what, expected_read_t wanted, line_data_t got);
    for (int unsigned half = 0; half < BeatsPerLine; half++) begin
      if (wanted.known[half] &&
          (got[half*BeatBits+:BeatBits] !== wanted.data[half*BeatBits+:BeatBits])) begin
        fail($sformatf(
             "%s half %0d: got %h, expected %h",
             what,
             half,
             got[half*BeatBits+:BeatBits],
             wanted.data[half*BeatBits+:BeatBits]
             ));
      end
    end
  endfunction

  function automatic void forget_all();
    for (int unsigned set = 0; set < Sets; set++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        gold_known[set][way] = 2'b00;
      end
    end
    for (int unsigned index = 0; index < Victims; index++) begin
      victim_known[index] = 1'b0;
      victim_inflight[index] = 0;
    end
  endfunction

  function automatic void idle_inputs();
    snoop_rd = '0;
    core_valid = 1'b0;
    core_rd = '0;
    fill_valid = 1'b0;
    fill = '0;
    load_valid = 1'b0;
    load = '0;
    beat_valid = 1'b0;
    beat = '0;
    forward_valid = 1'b0;
    capture_valid = 1'b0;
    capture = '0;
    taken = '0;
    for (int unsigned stage = 0; stage < Latency; stage++) begin
      core_pipe[stage] = '0;
      load_pipe[stage] = '0;
      capture_pipe[stage] = 1'b0;
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        snoop_pipe[ring][stage] = '0;
      end
    end
    for (int unsigned port = 0; port < Ports; port++) begin
      waited_grants[port] = 0;
    end
  endfunction

  // Each cycle is checked and retired at the falling edge
  function automatic void check_cycle();
    logic [Ports-1:0] valid;
    logic [Ports-1:0] ready;
    logic [1:0] bank[Ports];
    logic [Banks-1:0] snoop_bank;
    logic [Banks-1:0] busy;

    cycle++;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "[%s] watchdog: no end after %0d cycles", NAME, WatchdogCycles);
    end
    if (rst_n) begin
      open_cycles++;
    end

    valid = {load_valid, capture_valid, beat_valid, fill_valid};
    ready = {load_ready, capture_ready, beat_ready, fill_ready};
    bank[Fill] = bank_of(fill.addr);
    bank[Beat] = bank_of(beat.addr);
    bank[Capture] = bank_of(capture.addr);
    bank[Load] = bank_of(load.addr);

    // Nothing goes in while in reset or in the first cycle after it
    if ((open_cycles < 2) && (core_gnt || (ready != '0))) begin
      fail("a port accepted in reset or in the first cycle after it");
    end

    // Reads due now
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      if (snoop_pipe[ring][Latency-1].valid) begin
        checked_reads++;
        compare($sformatf("ring %0d snoop read", ring), snoop_pipe[ring][Latency-1],
                snoop_data[ring]);
      end
    end
    if (core_pipe[Latency-1].valid) begin
      checked_reads++;
      compare("core read", core_pipe[Latency-1], core_data);
    end
    if (load_data_valid !== load_pipe[Latency-1].valid) begin
      fail($sformatf("load data valid %b, expected %b", load_data_valid, load_pipe[Latency-1].valid
           ));
    end else if (load_data_valid) begin
      checked_reads++;
      compare("load", load_pipe[Latency-1], load_data);
    end
    if (capture_done.valid !== capture_pipe[Latency-1]) begin
      fail($sformatf("capture done %b, expected %b", capture_done.valid, capture_pipe[Latency-1]));
    end else if (capture_done.valid) begin
      if (capture_done.idx !== capture_idx_pipe[Latency-1]) begin
        fail($sformatf(
             "capture done for entry %0d, expected %0d",
             capture_done.idx,
             capture_idx_pipe[Latency-1]
             ));
      end
      victim_inflight[capture_done.idx]--;
      if (victim_inflight[capture_done.idx] == 0) begin
        gold_victim[capture_done.idx]  = capture_line[capture_done.idx];
        victim_known[capture_done.idx] = 1'b1;
      end
    end

    for (int stage = Latency - 1; stage > 0; stage--) begin
      core_pipe[stage] = core_pipe[stage-1];
      load_pipe[stage] = load_pipe[stage-1];
      capture_pipe[stage] = capture_pipe[stage-1];
      capture_idx_pipe[stage] = capture_idx_pipe[stage-1];
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        snoop_pipe[ring][stage] = snoop_pipe[ring][stage-1];
      end
    end

    // Bank priority: snoop reads, then the core read, then one other port
    snoop_bank = '0;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      if (snoop_rd[ring].valid && (snoop_rd[ring].src == SRC_ARRAY)) begin
        if (snoop_bank[bank_of(snoop_rd[ring].addr)]) begin
          fail("bench drove two snoop reads into one bank");
        end
        snoop_bank[bank_of(snoop_rd[ring].addr)] = 1'b1;
      end
    end
    if (open_cycles >= 2) begin
      if (core_valid && snoop_bank[bank_of(core_rd.addr)]) begin
        conflicts++;
      end
      if (core_gnt !== (core_valid && !snoop_bank[bank_of(core_rd.addr)])) begin
        fail($sformatf(
             "core grant %b with valid %b and snoop conflict %b",
             core_gnt,
             core_valid,
             snoop_bank[bank_of(
                 core_rd.addr
             )]
             ));
      end
    end
    busy = snoop_bank;
    if (core_gnt) begin
      busy[bank_of(core_rd.addr)] = 1'b1;
    end
    for (int unsigned port = 0; port < Ports; port++) begin
      if (ready[port] && !valid[port]) begin
        fail($sformatf("port %0d ready without a request", port));
      end
      if (ready[port] && busy[bank[port]]) begin
        fail($sformatf("port %0d granted bank %0d, which was taken", port, bank[port]));
      end
      if (ready[port]) begin
        busy[bank[port]] = 1'b1;
      end
    end
    for (int unsigned port = 0; port < Ports; port++) begin
      if ((open_cycles >= 2) && valid[port] && !busy[bank[port]]) begin
        fail($sformatf("port %0d refused with bank %0d idle", port, bank[port]));
      end
      if (valid[port] && !ready[port]) begin
        for (int unsigned other = 0; other < Ports; other++) begin
          if (ready[other] && (bank[other] == bank[port])) begin
            waited_grants[port]++;
          end
        end
        if (waited_grants[port] > Ports - 1) begin
          fail($sformatf("port %0d passed over %0d times", port, waited_grants[port]));
        end
      end else begin
        waited_grants[port] = 0;
      end
    end

    // Reads granted now, seen against the memory before this cycle's writes
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      snoop_pipe[ring][0] = '0;
      if (snoop_rd[ring].valid && (snoop_rd[ring].src == SRC_ARRAY)) begin
        snoop_pipe[ring][0] = gold_read(snoop_rd[ring].addr, snoop_rd[ring].way);
        // A waiting probe beat is read as if it were written
        if (forward_valid && beat_valid && (beat.addr == snoop_rd[ring].addr) &&
            (beat.way == snoop_rd[ring].way)) begin
          snoop_pipe[ring][0].data[beat.beat*BeatBits+:BeatBits] = beat.data;
          snoop_pipe[ring][0].known[beat.beat] = 1'b1;
          forwarded_reads++;
        end
      end
      if (snoop_rd[ring].valid && (snoop_rd[ring].src == SRC_VICTIM)) begin
        snoop_pipe[ring][0].valid = 1'b1;
        snoop_pipe[ring][0].known = {2{victim_known[snoop_rd[ring].victim]}};
        snoop_pipe[ring][0].data  = gold_victim[snoop_rd[ring].victim];
        checked_victim_reads += victim_known[snoop_rd[ring].victim];
      end
    end
    core_pipe[0] = '0;
    if (core_gnt) begin
      core_pipe[0] = gold_read(core_rd.addr, core_rd.way);
    end
    load_pipe[0] = '0;
    if (load_ready) begin
      load_pipe[0] = gold_read(load.addr, load.way);
    end
    capture_pipe[0] = capture_ready;
    capture_idx_pipe[0] = capture.victim;
    if (capture_ready) begin
      expected_read_t line;
      line = gold_read(capture.addr, capture.way);
      victim_known[capture.victim] = 1'b0;
      victim_inflight[capture.victim]++;
      capture_line[capture.victim] = line.data;
      if (line.known != 2'b11) begin
        fail("bench captured a line it does not know");
      end
    end

    // Writes
    if (fill_ready) begin
      gold_line[set_of(fill.addr)][fill.way]  = fill.data;
      gold_known[set_of(fill.addr)][fill.way] = 2'b11;
    end
    if (beat_ready) begin
      gold_line[set_of(beat.addr)][beat.way][beat.beat*BeatBits+:BeatBits] = beat.data;
      gold_known[set_of(beat.addr)][beat.way][beat.beat] = 1'b1;
    end

    taken = ready;
  endfunction

  always @(negedge clk) begin
    if (active) begin
      check_cycle();
    end
  end

  // Accepted requests are withdrawn after the edge, before new inputs are set
  task automatic start_cycle();
    @(posedge clk);
    #2;
    fill_valid = fill_valid && !taken[Fill];
    beat_valid = beat_valid && !taken[Beat];
    forward_valid = forward_valid && beat_valid;
    capture_valid = capture_valid && !taken[Capture];
    load_valid = load_valid && !taken[Load];
    taken = '0;
  endtask

  task automatic finish_cycle();
    @(negedge clk);
    #1;
  endtask

  // Random inputs for one cycle; pending handshakes are held
  function automatic void random_inputs();
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      snoop_rd[ring] = '0;
      if (ring_on(ring) && chance(pct_snoop)) begin
        snoop_rd[ring].valid = 1'b1;
        snoop_rd[ring].addr = pick_addr(ring);
        snoop_rd[ring].way = way_idx_t'($urandom_range(Ways - 1));
        snoop_rd[ring].victim = victim_idx_t'($urandom_range(Victims - 1));
        snoop_rd[ring].src = chance(pct_victim_src) ? SRC_VICTIM : SRC_ARRAY;
        if (chance(5)) begin
          snoop_rd[ring].src = SRC_NONE;
        end
      end
    end
    if ((CFG.RING_COUNT == 1) && snoop_rd[0].valid) begin
      snoop_rd[1] = '0;
    end

    // Some snoop reads meet the probe beat that waits at the port
    if (forward_valid && chance(30)) begin
      int unsigned ring;
      ring = (CFG.RING_COUNT == 2) ? int'(beat.addr[0]) : 0;
      snoop_rd[ring] = '0;
      snoop_rd[ring].valid = 1'b1;
      snoop_rd[ring].src = SRC_ARRAY;
      snoop_rd[ring].addr = beat.addr;
      snoop_rd[ring].way = beat.way;
    end

    core_valid   = chance(pct_core);
    core_rd.addr = pick_addr(-1);
    core_rd.way  = way_idx_t'($urandom_range(Ways - 1));

    if (!fill_valid && chance(pct_port[Fill])) begin
      fill_valid = 1'b1;
      fill.addr  = pick_addr(-1);
      fill.way   = way_idx_t'($urandom_range(Ways - 1));
      fill.data  = random_line();
    end
    if (!beat_valid && chance(pct_port[Beat])) begin
      beat_valid = 1'b1;
      beat.addr  = pick_addr(-1);
      beat.way   = way_idx_t'($urandom_range(Ways - 1));
      beat.beat  = 1'($urandom);
      beat.data  = beat_data_t'(random_line());
      forward_valid = chance(50);
    end
    if (!load_valid && chance(pct_port[Load])) begin
      load_valid = 1'b1;
      load.addr  = pick_addr(-1);
      load.way   = way_idx_t'($urandom_range(Ways - 1));
    end
    if (!capture_valid && chance(pct_port[Capture])) begin
      // Capture only lines the bench knows whole
      for (int unsigned tries = 0; tries < 4; tries++) begin
        line_addr_t addr;
        way_idx_t   way;
        addr = pick_addr(-1);
        way  = way_idx_t'($urandom_range(Ways - 1));
        if ((gold_known[set_of(addr)][way] == 2'b11) && !capture_valid) begin
          capture_valid = 1'b1;
          capture.addr = addr;
          capture.way = way;
          capture.victim = victim_idx_t'($urandom_range(Victims - 1));
        end
      end
    end
  endfunction

  task automatic run_random(int unsigned cycles);
    repeat (cycles) begin
      start_cycle();
      random_inputs();
      finish_cycle();
    end
  endtask

  // Reset in mid-cycle; requests wait at the ports from the first cycle after it
  task automatic reset_in_traffic(int unsigned hold_cycles);
    start_cycle();
    #1;
    rst_n = 1'b0;
    open_cycles = 0;
    idle_inputs();
    forget_all();
    finish_cycle();
    repeat (hold_cycles) begin
      start_cycle();
      finish_cycle();
    end
    start_cycle();
    #2;
    rst_n = 1'b1;
    fill_valid = 1'b1;
    fill.addr = pick_addr(-1);
    fill.way = 3'd0;
    fill.data = random_line();
    core_valid = 1'b1;
    core_rd.addr = fill.addr;
    core_rd.way = 3'd1;
    core_rd.addr[1:0] = fill.addr[1:0] + 2'd1;
    finish_cycle();
    start_cycle();
    finish_cycle();
    if (!taken[Fill]) begin
      fail("fill not accepted in the second cycle after reset");
    end
  endtask

  // Fill a known line into every way of the pool sets
  task automatic preload();
    start_cycle();
    core_valid = 1'b0;
    finish_cycle();
    for (int unsigned index = 0; index < PoolSets; index++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        start_cycle();
        fill_valid = 1'b1;
        fill.addr  = line_addr_t'(pool_set[index]);
        fill.way   = way_idx_t'(way);
        fill.data  = random_line();
        finish_cycle();
        if (!taken[Fill]) begin
          fail("fill to an idle array refused");
        end
      end
    end
    start_cycle();
    finish_cycle();
  endtask

  // Directed cases on bank 0 and bank 1
  task automatic directed();
    line_addr_t line;
    line = line_addr_t'(pool_set[0]);
    line[1:0] = 2'd0;

    // Beat write, then core read, snoop read and load of that line
    start_cycle();
    beat_valid = 1'b1;
    beat.addr  = line;
    beat.way   = 3'd2;
    beat.beat  = 1'b1;
    beat.data  = beat_data_t'(random_line());
    finish_cycle();
    start_cycle();
    core_valid   = 1'b1;
    core_rd.addr = line;
    core_rd.way  = 3'd2;
    finish_cycle();
    start_cycle();
    core_valid = 1'b0;
    snoop_rd[0].valid = 1'b1;
    snoop_rd[0].src = SRC_ARRAY;
    snoop_rd[0].addr = line;
    snoop_rd[0].way = 3'd2;
    load_valid = 1'b1;
    load.addr = line;
    load.way = 3'd2;
    finish_cycle();
    if (taken[Load]) begin
      fail("load granted over a snoop read of its bank");
    end
    start_cycle();
    snoop_rd = '0;
    finish_cycle();
    if (!taken[Load]) begin
      fail("load refused with its bank idle");
    end

    // Snoop, core read, fill, beat, capture and load meet in one bank
    start_cycle();
    snoop_rd[0].valid = 1'b1;
    snoop_rd[0].src = SRC_ARRAY;
    snoop_rd[0].addr = line;
    snoop_rd[0].way = 3'd1;
    core_valid = 1'b1;
    core_rd.addr = line;
    core_rd.way = 3'd1;
    fill_valid = 1'b1;
    fill.addr = line;
    fill.way = 3'd1;
    fill.data = random_line();
    beat_valid = 1'b1;
    beat.addr = line;
    beat.way = 3'd3;
    beat.beat = 1'b0;
    beat.data = beat_data_t'(random_line());
    capture_valid = 1'b1;
    capture.addr = line;
    capture.way = 3'd1;
    capture.victim = 3'd5;
    load_valid = 1'b1;
    load.addr = line;
    load.way = 3'd3;
    finish_cycle();
    if (core_gnt || (taken != '0)) begin
      fail("a port went in beside a snoop read of its bank");
    end
    start_cycle();
    snoop_rd = '0;
    finish_cycle();
    if (taken != '0) begin
      fail("a low-priority port went in beside the core read");
    end
    start_cycle();
    core_valid = 1'b0;
    finish_cycle();
    for (int unsigned cycles = 0; cycles < 5; cycles++) begin
      start_cycle();
      finish_cycle();
    end
    if (fill_valid || beat_valid || capture_valid || load_valid) begin
      fail("round robin left a port waiting on an idle bank");
    end

    // Victim read in the cycle the capture is done, and after
    for (int unsigned cycles = 0; cycles < 3; cycles++) begin
      start_cycle();
      snoop_rd[1].valid = CFG.RING_COUNT == 2;
      snoop_rd[1].src = SRC_VICTIM;
      snoop_rd[1].addr = 34'd1;
      snoop_rd[1].victim = 3'd5;
      snoop_rd[0].valid = 1'b1;
      snoop_rd[0].src = SRC_VICTIM;
      snoop_rd[0].addr = line;
      snoop_rd[0].victim = 3'd5;
      finish_cycle();
    end
    start_cycle();
    snoop_rd = '0;
    finish_cycle();
    if (!victim_known[5]) begin
      fail("capture did not complete");
    end
  endtask

  initial begin
    string test;
    int unsigned seed;
    wait (active);
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("[%s] test %s seed %0d", NAME, test, seed);

    errors = 0;
    cycle = 0;
    open_cycles = 0;
    checked_reads = 0;
    checked_victim_reads = 0;
    forwarded_reads = 0;
    conflicts = 0;
    pct_snoop = 40;
    pct_victim_src = 25;
    pct_core = 40;
    pct_port[Fill] = 20;
    pct_port[Beat] = 20;
    pct_port[Capture] = 15;
    pct_port[Load] = 15;
    for (int unsigned index = 0; index < PoolSets; index++) begin
      pool_set[index] = set_t'($urandom);
    end
    idle_inputs();
    forget_all();

    reset_in_traffic(2);
    preload();

    case (test)
      "directed": begin
        directed();
        run_random(300);
      end
      "random": begin
        run_random(15000);
        pct_snoop = 90;
        pct_core  = 80;
        run_random(5000);
      end
      "reset": begin
        for (int unsigned round = 0; round < 4; round++) begin
          run_random($urandom_range(300, 20));
          reset_in_traffic($urandom_range(3, 1));
          preload();
        end
        run_random(300);
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    // Let held requests and reads in flight finish
    pct_snoop = 0;
    pct_core  = 0;
    for (int unsigned port = 0; port < Ports; port++) begin
      pct_port[port] = 0;
    end
    run_random(12);
    if (fill_valid || beat_valid || capture_valid || load_valid) begin
      fail("requests still waiting at the end");
    end

    if (checked_reads == 0 || checked_victim_reads == 0) begin
      fail("no reads were checked");
    end
    if (test == "random" && forwarded_reads == 0) begin
      fail("no snoop read met a waiting probe beat");
    end
    $display(
        "[%s] %0d cycles, %0d reads and %0d victim reads checked, %0d with a probe beat laid over, %0d core conflicts",
        NAME, cycle, checked_reads, checked_victim_reads, forwarded_reads, conflicts);
    if (errors != 0) begin
      $fatal(1, "[%s] %0d errors", NAME, errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
