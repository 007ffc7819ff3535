// Tag array bench for one build, checked against a golden array of line states
module tag_array_bench #(
  parameter tst_pkg::tst_cfg_t CFG = tst_pkg::TstCfgSmall,
  parameter string NAME = "small"
);

  import tst_pkg::*;

  localparam int unsigned Sets = CFG.SETS;
  localparam int unsigned Ways = CFG.WAYS;
  localparam int unsigned SetBits = cfg_set_bits(CFG);
  localparam int unsigned TagBits = cfg_tag_bits(CFG);
  localparam int unsigned Rings = MaxRings;
  localparam int unsigned Writers = 3;
  localparam int unsigned PoolSets = 8;
  localparam int unsigned PoolTags = 4;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned StarveCycles = 400;
  localparam int unsigned MaxErrors = 10;

  typedef logic [SetBits-1:0] set_t;
  typedef logic [TagBits-1:0] tag_t;

  // Clock and reset, running only when this build is picked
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
  logic                                     walk_done;
  logic                                     core_valid;
  line_addr_t                               core_addr;
  logic                                     core_ready;
  tag_way_t         [   Ways-1:0]           core_ways;
  logic             [   Ways-1:0]           core_mru;
  logic                                     mru_valid;
  line_addr_t                               mru_addr;
  way_idx_t                                 mru_way;
  logic             [Writers-1:0]           upd_valid;
  tag_update_t      [Writers-1:0]           upd;
  logic             [Writers-1:0]           upd_ready;
  logic             [Writers-1:0]           upd_stale;
  tag_fill_t                                fill;
  busy_line_t       [  Rings-1:0]           snoop_rd;
  tag_way_t         [  Rings-1:0][Ways-1:0] snoop_ways;
  snoop_tag_write_t [  Rings-1:0]           snoop_wr;

  tst_tag_array #(
    .CFG(CFG)
  ) dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .walk_done_o    (walk_done),
    .core_rd_valid_i(core_valid),
    .core_rd_addr_i (core_addr),
    .core_rd_ready_o(core_ready),
    .core_rd_ways_o (core_ways),
    .core_rd_mru_o  (core_mru),
    .mru_valid_i    (mru_valid),
    .mru_addr_i     (mru_addr),
    .mru_way_i      (mru_way),
    .upd_valid_i    (upd_valid),
    .upd_i          (upd),
    .upd_stale_i    (upd_stale),
    .upd_ready_o    (upd_ready),
    .fill_o         (fill),
    .snoop_rd_i     (snoop_rd),
    .snoop_rd_ways_o(snoop_ways),
    .snoop_wr_i     (snoop_wr)
  );

  // Golden state. The writes of a cycle land after those of earlier cycles, and
  // the core-side writes accepted in a cycle land in writer order before that
  // cycle's snoop writes. A snoop result shows the writes of earlier cycles only.
  tag_t                           gold_tag        [    Sets] [Ways];
  line_state_t                    gold_state      [    Sets] [Ways];
  logic             [   Ways-1:0] gold_mru        [    Sets];

  // Read results still to come
  logic                           core_read_prev;
  logic                           core_taken;
  logic             [Writers-1:0] upd_taken;
  set_t                           core_set_prev;
  tag_way_t                       core_expect     [    Ways];
  logic             [   Ways-1:0] mru_expect;
  logic             [  Rings-1:0] snoop_read_prev;
  line_addr_t                     snoop_addr_prev [   Rings];
  snoop_tag_write_t [  Rings-1:0] snoop_wr_prev;

  // Stimulus mix, in percent
  int unsigned                    pct_core;
  int unsigned                    pct_upd;
  int unsigned                    pct_snoop_rd;
  int unsigned                    pct_snoop_wr;
  int unsigned                    pct_mru;
  int unsigned                    pct_token_mask;
  bit                             stray_writes;
  int unsigned                    stray_sent;

  set_t                           pool_set        [PoolSets];
  tag_t                           pool_tag        [PoolTags];
  int unsigned                    errors;
  int unsigned                    cycle;
  int unsigned                    waiting         [ Writers];
  int unsigned                    passed          [ Writers];
  logic             [Writers-1:0] pending_bank;
  int unsigned                    checked_core;
  int unsigned                    checked_snoop;
  int unsigned                    same_cycle_hits;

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

  // A pool address; bank -1 takes any bank
  function automatic line_addr_t pick_addr(int bank);
    set_t set;
    tag_t tag;
    set = pool_set[$urandom_range(PoolSets-1)];
    if (bank >= 0) begin
      set[0] = bank[0];
    end
    tag = pool_tag[$urandom_range(PoolTags-1)];
    return {tag, set};
  endfunction

  function automatic int ring_bank(int unsigned ring);
    return (CFG.RING_COUNT == 2) ? int'(ring) : -1;
  endfunction

  function automatic tag_way_t gold_way(set_t set, int unsigned way);
    tag_way_t result;
    result.addr  = {gold_tag[set][way], set};
    result.state = gold_state[set][way];
    return result;
  endfunction

  function automatic line_state_t random_state();
    line_state_t state;
    state.tokens = token_count_t'($urandom_range(TokensPerLine));
    state.prio = 1'($urandom);
    state.dirty = 1'($urandom);
    state.l1_present = 1'($urandom);
    state.l1_unique = 1'($urandom);
    return state;
  endfunction

  function automatic tag_update_t random_update();
    tag_update_t update;
    update.addr = pick_addr(-1);
    update.way  = way_idx_t'($urandom_range(Ways - 1));
    update.mask = tag_mask_t'(6'($urandom));
    if (!chance(pct_token_mask)) begin
      update.mask.tokens = 1'b0;
      update.mask.prio   = 1'b0;
    end
    update.state = random_state();
    return update;
  endfunction

  // Golden writes
  function automatic tag_way_t apply_update(tag_way_t way, tag_update_t update);
    if (update.mask.tag) way.addr[LineAddrBits-1:SetBits] = update.addr[LineAddrBits-1:SetBits];
    if (update.mask.tokens) way.state.tokens = update.state.tokens;
    if (update.mask.prio) way.state.prio = update.state.prio;
    if (update.mask.dirty) way.state.dirty = update.state.dirty;
    if (update.mask.l1_present) way.state.l1_present = update.state.l1_present;
    if (update.mask.l1_unique) way.state.l1_unique = update.state.l1_unique;
    return way;
  endfunction

  function automatic void gold_update(tag_update_t update);
    set_t     set;
    tag_way_t way;
    set = set_of(update.addr);
    way = apply_update(gold_way(set, int'(update.way)), update);
    gold_tag[set][update.way] = way.addr[LineAddrBits-1:SetBits];
    gold_state[set][update.way] = way.state;
  endfunction

  function automatic void gold_snoop(snoop_tag_write_t write);
    set_t set;
    set = set_of(write.addr);
    gold_state[set][write.way].tokens = write.tokens;
    gold_state[set][write.way].prio = write.prio;
  endfunction

  function automatic void gold_touch(line_addr_t addr, way_idx_t way);
    logic [Ways-1:0] bits;
    bits = gold_mru[set_of(addr)];
    bits[way] = 1'b1;
    if (&bits) begin
      bits = '0;
      bits[way] = 1'b1;
    end
    gold_mru[set_of(addr)] = bits;
  endfunction

  function automatic void gold_clear();
    for (int unsigned set = 0; set < Sets; set++) begin
      gold_mru[set] = '0;
      for (int unsigned way = 0; way < Ways; way++) begin
        gold_tag[set][way]   = '0;
        gold_state[set][way] = '0;
      end
    end
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("[%s cycle %0d] %s", NAME, cycle, message);
    if (errors >= MaxErrors) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // Inputs idle; a pending handshake is dropped
  function automatic void idle_inputs();
    core_valid = 1'b0;
    core_addr = '0;
    mru_valid = 1'b0;
    mru_addr = '0;
    mru_way = '0;
    upd_valid = '0;
    upd = '0;
    snoop_rd = '0;
    snoop_wr = '0;
    core_read_prev = 1'b0;
    core_taken = 1'b0;
    upd_taken = '0;
    snoop_read_prev = '0;
    snoop_wr_prev = '0;
    for (int unsigned writer = 0; writer < Writers; writer++) begin
      waiting[writer] = 0;
      passed[writer]  = 0;
    end
    pending_bank = '0;
  endfunction

  // Each cycle is checked and retired at the falling edge, with the inputs that
  // were set 2 ns after the rising edge
  // Writes as the units make them: only the MSHR file (writer 1) writes the
  // tag and the evict unit (writer 2) no L1 bits. A core port write of L1
  // bits names the line its way holds now.
  logic [Writers-1:0] offer_held;
  logic [Writers-1:0] stale_seen;
  tag_fill_t          fill_prev;
  int unsigned        dropped_writes = 0;

  function automatic bit l1_only(tag_update_t update);
    return !update.mask.tag && (update.mask.l1_present || update.mask.l1_unique);
  endfunction

  function automatic bit refills(tag_fill_t fill_seen, tag_update_t update);
    return fill_seen.valid && fill_seen.way == update.way &&
        set_of(fill_seen.addr) == set_of(update.addr) && fill_seen.addr != update.addr;
  endfunction

  function automatic void legalize(int writer);
    set_t set;
    if (writer != 1) upd[writer].mask.tag = 1'b0;
    if (writer == 2) begin
      upd[writer].mask.l1_present = 1'b0;
      upd[writer].mask.l1_unique  = 1'b0;
    end
    if (l1_only(upd[writer])) begin
      set = set_of(upd[writer].addr);
      upd[writer].addr[LineAddrBits-1:SetBits] = gold_tag[set][upd[writer].way];
    end
  endfunction

  function automatic void check_cycle();
    logic [Writers-1:0] accepted;
    logic [Writers-1:0] dropped;
    tag_fill_t fill_now;
    bit core_accept;

    for (int writer = 0; writer < Writers; writer++) begin
      if (upd_valid[writer] && !offer_held[writer]) begin
        legalize(writer);
        stale_seen[writer] = 1'b0;
      end
    end

    cycle++;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "[%s] watchdog: no end after %0d cycles", NAME, WatchdogCycles);
    end

    // Ports stay shut until the walk is done
    if (!walk_done && (core_ready || (upd_ready != '0))) begin
      fail("a port accepted during reset or the walk");
    end

    // Core result of the last cycle's read
    if (core_read_prev) begin
      checked_core++;
      for (int unsigned way = 0; way < Ways; way++) begin
        if (core_ways[way] !== core_expect[way]) begin
          fail($sformatf(
               "core read set %0d way %0d: got %h, expected %h",
               core_set_prev,
               way,
               core_ways[way],
               core_expect[way]
               ));
        end
      end
      if (core_mru !== mru_expect) begin
        fail($sformatf(
             "core read set %0d MRU: got %b, expected %b", core_set_prev, core_mru, mru_expect));
      end
    end

    // This cycle's core-side writes, each writer registered on its own. A
    // writer's ready may be high without its request.
    accepted = upd_valid & upd_ready;

    // Snoop results of the last cycle's reads
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      if (snoop_read_prev[ring]) begin
        set_t set;
        set = set_of(snoop_addr_prev[ring]);
        checked_snoop++;
        for (int unsigned way = 0; way < Ways; way++) begin
          tag_way_t wanted;
          // Core-side writes accepted in the result cycle are not merged
          wanted = gold_way(set, way);
          for (int unsigned writer = 0; writer < Writers; writer++) begin
            if (accepted[writer] && (set_of(
                    upd[writer].addr
                ) == set) && (upd[writer].way == way_idx_t'(way))) begin
              same_cycle_hits++;
            end
          end
          if (snoop_ways[ring][way] !== wanted) begin
            fail($sformatf(
                 "ring %0d snoop read set %0d way %0d: got %h, expected %h",
                 ring,
                 set,
                 way,
                 snoop_ways[ring][way],
                 wanted
                 ));
          end
        end
      end
    end

    // A core lookup is never held up once the walk is done
    core_accept = core_valid && core_ready;
    if (walk_done && core_valid && !core_ready) begin
      fail("core lookup refused after the walk");
    end

    // Retire this cycle's writes in order. An L1-bit write is dropped when a
    // fill of its way with another line was taken while it waited, or in the
    // cycle before it was taken.
    fill_now = '0;
    for (int unsigned writer = 0; writer < Writers; writer++) begin
      dropped[writer] = l1_only(upd[writer]) && (upd_stale[writer] ||
                                                  refills(fill_prev, upd[writer]));
      if (accepted[writer] && dropped[writer]) begin
        dropped_writes++;
      end else if (accepted[writer]) begin
        gold_update(upd[writer]);
      end
      if (accepted[writer] && upd[writer].mask.tag) begin
        fill_now.valid = 1'b1;
        fill_now.addr  = upd[writer].addr;
        fill_now.way   = upd[writer].way;
      end
    end
    if (fill !== fill_prev) begin
      fail("fill output does not show the tag write taken in the last cycle");
    end
    for (int unsigned writer = 0; writer < Writers; writer++) begin
      offer_held[writer] = upd_valid[writer] && !accepted[writer];
      if (offer_held[writer] && l1_only(upd[writer])) begin
        stale_seen[writer] = stale_seen[writer] || refills(fill_prev, upd[writer]);
      end
    end
    fill_prev = fill_now;
    // The inputs of a ring left out of the build are ignored
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      if (snoop_wr[ring].valid && ring_on(ring)) begin
        gold_snoop(snoop_wr[ring]);
      end
      stray_sent += snoop_wr[ring].valid && !ring_on(ring);
    end
    if (mru_valid) begin
      gold_touch(mru_addr, mru_way);
    end

    // Reads of this cycle, answered in the next
    core_read_prev = core_accept;
    if (core_accept) begin
      core_set_prev = set_of(core_addr);
      for (int unsigned way = 0; way < Ways; way++) begin
        core_expect[way] = gold_way(core_set_prev, way);
      end
      mru_expect = gold_mru[core_set_prev];
    end
    core_taken = core_accept;
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      snoop_read_prev[ring] = snoop_rd[ring].valid;
      snoop_addr_prev[ring] = snoop_rd[ring].addr;
    end
    snoop_wr_prev = snoop_wr;

    // Handshake bookkeeping. A writer waits while its last write is still
    // registered. Writes go in age order, so while it waits each other writer
    // can put at most one write into the same bank, unless a snoop write in
    // that bank held an older token write and let younger ones pass it.
    for (int writer = 0; writer < Writers; writer++) begin
      upd_taken[writer] = accepted[writer];
      if (accepted[writer]) begin
        waiting[writer] = 0;
        passed[writer]  = 0;
      end else if (upd_valid[writer]) begin
        bit snooped;
        snooped = 1'b0;
        for (int unsigned ring = 0; ring < Rings; ring++) begin
          snooped |= snoop_wr_prev[ring].valid && ring_on(ring) &&
              (snoop_wr_prev[ring].addr[0] == pending_bank[writer]);
        end
        for (int other = 0; other < Writers; other++) begin
          if ((other != writer) && accepted[other] &&
              (upd[other].addr[0] == pending_bank[writer])) begin
            passed[writer]++;
          end
        end
        if (snooped) begin
          passed[writer] = 0;
        end else if (passed[writer] > Writers - 1) begin
          fail($sformatf("writer %0d passed over %0d times in a row", writer, passed[writer]));
        end
        waiting[writer]++;
        if (waiting[writer] > StarveCycles) begin
          fail($sformatf("writer %0d waited %0d cycles", writer, waiting[writer]));
          waiting[writer] = 0;
        end
      end
      if (accepted[writer]) begin
        pending_bank[writer] = upd[writer].addr[0];
      end
    end
  endfunction

  always @(negedge clk) begin
    if (active) begin
      check_cycle();
    end
  end

  // Requests accepted at the last edge are withdrawn before new inputs are set
  task automatic start_cycle();
    @(posedge clk);
    #2;
    if (core_taken) begin
      core_valid = 1'b0;
    end
    upd_valid  = upd_valid & ~upd_taken;
    upd_stale  = stale_seen & upd_valid & offer_held;
    core_taken = 1'b0;
    upd_taken  = '0;
  endtask

  task automatic finish_cycle();
    @(negedge clk);
    #1;
  endtask

  // A snoop write to a pool line
  function automatic snoop_tag_write_t random_snoop_write(int bank);
    snoop_tag_write_t write;
    write.valid = 1'b1;
    write.addr = pick_addr(bank);
    write.way = way_idx_t'($urandom_range(Ways - 1));
    write.tokens = token_count_t'($urandom_range(TokensPerLine));
    write.prio = 1'($urandom);
    return write;
  endfunction

  // Random inputs for one cycle; pending handshakes are held
  function automatic void random_inputs(bit allow_writes);
    if (!core_valid && chance(pct_core)) begin
      core_valid = 1'b1;
      core_addr  = pick_addr(-1);
    end
    for (int unsigned writer = 0; writer < Writers; writer++) begin
      if (!upd_valid[writer] && allow_writes && chance(pct_upd)) begin
        upd_valid[writer] = 1'b1;
        upd[writer] = random_update();
      end
    end
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      snoop_rd[ring] = '0;
      snoop_wr[ring] = '0;
      if (ring_on(ring) && chance(pct_snoop_rd)) begin
        snoop_rd[ring].valid = 1'b1;
        snoop_rd[ring].addr  = pick_addr(ring_bank(ring));
      end
      if (ring_on(ring) && allow_writes && chance(pct_snoop_wr)) begin
        snoop_wr[ring].valid = 1'b1;
        if (snoop_read_prev[ring] && chance(75)) begin
          snoop_wr[ring].addr = snoop_addr_prev[ring];
        end else begin
          snoop_wr[ring].addr = pick_addr(ring_bank(ring));
        end
        snoop_wr[ring].way = way_idx_t'($urandom_range(Ways - 1));
        snoop_wr[ring].tokens = token_count_t'($urandom_range(TokensPerLine));
        snoop_wr[ring].prio = 1'($urandom);
      end
      if (!ring_on(ring) && stray_writes && chance(pct_snoop_wr)) begin
        snoop_wr[ring] = random_snoop_write(-1);
      end
    end
    mru_valid = allow_writes && chance(pct_mru);
    mru_addr  = pick_addr(-1);
    mru_way   = way_idx_t'($urandom_range(Ways - 1));
  endfunction

  task automatic run_random(int unsigned cycles);
    repeat (cycles) begin
      start_cycle();
      random_inputs(1'b1);
      finish_cycle();
    end
  endtask

  // Reset in mid-cycle, then the walk. Requests wait at the shut ports from the
  // first cycle after reset and must all go in on the first cycle after the walk.
  task automatic reset_and_walk(int unsigned hold_cycles);
    int unsigned walk_cycles;
    start_cycle();
    #1;
    rst_n = 1'b0;
    idle_inputs();
    gold_clear();
    offer_held = '0;
    stale_seen = '0;
    upd_stale = '0;
    fill_prev = '0;
    finish_cycle();
    repeat (hold_cycles) begin
      start_cycle();
      finish_cycle();
      if (walk_done) begin
        fail("walk_done high in reset");
      end
    end

    start_cycle();
    #2;
    rst_n = 1'b1;
    core_valid = 1'b1;
    core_addr = pick_addr(0);
    upd_valid[0] = 1'b1;
    upd[0] = random_update();
    upd[0].addr[0] = 1'b1;
    finish_cycle();
    walk_cycles = 1;
    forever begin
      start_cycle();
      snoop_wr = '0;
      if (walk_done) break;
      // Stray writes on a ring left out of the build, also during the walk
      if (stray_writes) begin
        for (int unsigned ring = 0; ring < Rings; ring++) begin
          if (!ring_on(ring) && chance(60)) begin
            snoop_wr[ring] = random_snoop_write(-1);
          end
        end
      end
      finish_cycle();
      walk_cycles++;
      if (walk_cycles > Sets / 2 + 2) begin
        $fatal(1, "[%s] walk did not finish in %0d cycles", NAME, walk_cycles);
      end
    end
    if (walk_cycles < Sets / 2) begin
      fail($sformatf(
           "walk took %0d cycles, too few to clear %0d sets per bank", walk_cycles, Sets / 2));
    end

    for (int unsigned ring = 0; ring < Rings; ring++) begin
      if (ring_on(ring)) begin
        snoop_rd[ring].valid = 1'b1;
        snoop_rd[ring].addr = upd[0].addr;
        snoop_rd[ring].addr[0] = (CFG.RING_COUNT == 2) ? ring[0] : 1'b1;
      end
    end
    finish_cycle();
    if (!core_taken || !upd_taken[0]) begin
      fail("first access after the walk was not accepted");
    end
    start_cycle();
    snoop_rd = '0;
    finish_cycle();
  endtask

  // Drain, then read every set through both copies
  task automatic sweep();
    repeat (8) begin
      start_cycle();
      snoop_rd  = '0;
      snoop_wr  = '0;
      mru_valid = 1'b0;
      finish_cycle();
    end
    for (int unsigned writer = 0; writer < Writers; writer++) begin
      if (dut.request_q[writer].valid) begin
        fail($sformatf("writer %0d request still registered after draining", writer));
      end
    end
    for (int unsigned set = 0; set < Sets; set++) begin
      int unsigned ring;
      start_cycle();
      snoop_rd = '0;
      ring = (CFG.RING_COUNT == 2) ? set % 2 : 0;
      core_valid = 1'b1;
      core_addr = line_addr_t'(set);
      snoop_rd[ring].valid = 1'b1;
      snoop_rd[ring].addr = line_addr_t'(set);
      finish_cycle();
      if (!core_taken) begin
        fail("core lookup refused while idle");
      end
    end
    start_cycle();
    snoop_rd = '0;
    finish_cycle();
  endtask

  // Directed cases on one set of bank 0 and one of bank 1
  task automatic directed();
    line_addr_t line;
    int ring;
    ring = 0;
    line = pick_addr(0);

    // Core-side write in the same cycle as the snoop result, left out of it, then queued
    start_cycle();
    snoop_rd[ring].valid = 1'b1;
    snoop_rd[ring].addr  = line;
    finish_cycle();
    start_cycle();
    snoop_rd = '0;
    upd_valid[1] = 1'b1;
    upd[1] = random_update();
    upd[1].addr = line;
    upd[1].mask = '1;
    upd[1].way = 3'd1;
    snoop_rd[ring].valid = 1'b1;
    snoop_rd[ring].addr = line;
    finish_cycle();
    for (int unsigned cycles = 0; cycles < 4; cycles++) begin
      start_cycle();
      snoop_rd[ring].valid = 1'b1;
      snoop_rd[ring].addr  = line;
      finish_cycle();
    end

    // Snoop write, then a core lookup of the same set in the next cycle
    start_cycle();
    snoop_rd = '0;
    snoop_wr[ring].valid = 1'b1;
    snoop_wr[ring].addr = line;
    snoop_wr[ring].way = 3'd1;
    snoop_wr[ring].tokens = 5'd7;
    snoop_wr[ring].prio = 1'b1;
    core_valid = 1'b1;
    core_addr = line;
    finish_cycle();
    start_cycle();
    snoop_wr = '0;
    finish_cycle();
    start_cycle();
    finish_cycle();

    // Core-side token write racing snoop writes to the same way
    start_cycle();
    snoop_wr[ring].valid = 1'b1;
    snoop_wr[ring].addr = line;
    snoop_wr[ring].way = 3'd2;
    snoop_wr[ring].tokens = 5'd3;
    snoop_wr[ring].prio = 1'b0;
    upd_valid[2] = 1'b1;
    upd[2] = random_update();
    upd[2].addr = line;
    upd[2].way = 3'd2;
    upd[2].mask = '1;
    finish_cycle();
    start_cycle();
    snoop_wr[ring].tokens = 5'd9;
    snoop_rd[ring].valid  = 1'b1;
    snoop_rd[ring].addr   = line;
    finish_cycle();
    for (int unsigned cycles = 0; cycles < 6; cycles++) begin
      start_cycle();
      snoop_wr = '0;
      snoop_rd[ring].valid = 1'b1;
      snoop_rd[ring].addr = line;
      core_valid = 1'b1;
      core_addr = line;
      finish_cycle();
    end
    start_cycle();
    snoop_rd   = '0;
    core_valid = 1'b0;
    finish_cycle();

    // Each writer alone, twice in a row, goes in at once
    repeat (8) begin
      start_cycle();
      finish_cycle();
    end
    for (int unsigned writer = 0; writer < Writers; writer++) begin
      repeat (2) begin
        start_cycle();
        upd_valid[writer] = 1'b1;
        upd[writer] = random_update();
        finish_cycle();
        if (!upd_taken[writer]) begin
          fail($sformatf("writer %0d alone was not accepted at once", writer));
        end
      end
    end
    start_cycle();
    upd_valid = '0;
    finish_cycle();
  endtask

  // Snoop writes to bank 0 every cycle hold a registered token write off the
  // token port, while younger writes of other lines pass it
  task automatic token_storm();
    line_addr_t  held;
    line_addr_t  other;
    int unsigned held_cycles;
    int unsigned passes;
    held = pick_addr(0);
    other = pick_addr(0);
    other[1] = !held[1];
    held_cycles = 0;
    passes = 0;

    start_cycle();
    snoop_rd = '0;
    snoop_wr = '0;
    finish_cycle();
    start_cycle();
    upd_valid[0] = 1'b1;
    upd[0] = random_update();
    upd[0].addr = held;
    upd[0].way = 3'd0;
    upd[0].mask = '1;
    for (int unsigned cycles = 0; cycles < 40; cycles++) begin
      if (cycles > 0) begin
        start_cycle();
      end
      snoop_wr[0].valid = 1'b1;
      snoop_wr[0].addr = other;
      snoop_wr[0].way = 3'd0;
      snoop_wr[0].tokens = token_count_t'($urandom_range(TokensPerLine));
      snoop_wr[0].prio = 1'($urandom);
      snoop_rd[0].valid = 1'b1;
      snoop_rd[0].addr = (cycles % 2 == 0) ? held : other;
      for (int unsigned writer = 0; writer < Writers; writer++) begin
        if (!upd_valid[writer]) begin
          upd_valid[writer] = 1'b1;
          upd[writer] = random_update();
          upd[writer].addr = pick_addr(0);
          upd[writer].way = 3'(1 + $urandom_range(Ways - 2));
          upd[writer].mask.tokens = 1'b0;
          upd[writer].mask.prio = 1'b0;
        end
      end
      finish_cycle();
      held_cycles += (cycles > 1) && upd_valid[0] && !upd_taken[0];
      passes += (cycles > 1) && upd_taken[1];
    end
    start_cycle();
    snoop_wr = '0;
    snoop_rd = '0;
    finish_cycle();
    repeat (12) begin
      start_cycle();
      finish_cycle();
    end
    if (upd_valid != '0) begin
      fail("core-side writes still waiting after the storm");
    end
    if (held_cycles < 30) begin
      fail($sformatf("the storm held the token write for only %0d cycles", held_cycles));
    end
    if (passes < 2) begin
      fail($sformatf("younger writes passed the held token write only %0d times", passes));
    end
  endtask

  // Pseudo-LRU: touching every way leaves only the last one set
  task automatic mru_walk();
    line_addr_t line;
    line = pick_addr(-1);
    for (int unsigned way = 0; way < Ways; way++) begin
      start_cycle();
      mru_valid = 1'b1;
      mru_addr  = line;
      mru_way   = way_idx_t'(way);
      finish_cycle();
      start_cycle();
      mru_valid  = 1'b0;
      core_valid = 1'b1;
      core_addr  = line;
      finish_cycle();
      if (!core_taken) begin
        fail("MRU lookup was not accepted");
      end
      start_cycle();
      finish_cycle();
      if ((way < Ways - 1) && (core_mru != (Ways)'((1 << (way + 1)) - 1))) begin
        fail($sformatf("MRU after way %0d: %b", way, core_mru));
      end
      if ((way == Ways - 1) && (core_mru != (Ways)'(1 << way))) begin
        fail($sformatf("MRU after the last way: %b, expected only way %0d", core_mru, way));
      end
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
    checked_core = 0;
    checked_snoop = 0;
    same_cycle_hits = 0;
    stray_sent = 0;
    pct_core = 50;
    pct_upd = 25;
    pct_snoop_rd = 80;
    pct_snoop_wr = 40;
    pct_mru = 30;
    pct_token_mask = 50;
    for (int unsigned index = 0; index < PoolSets; index++) begin
      pool_set[index] = set_t'($urandom);
    end
    for (int unsigned index = 0; index < PoolTags; index++) begin
      pool_tag[index] = tag_t'($urandom);
    end

    stray_writes = test == "stray";
    reset_and_walk(3);

    case (test)
      "walk": begin
        run_random(50);
        reset_and_walk(1);
        run_random(50);
      end
      "directed": begin
        directed();
        token_storm();
        pct_snoop_wr = 0;
        run_random(200);
      end
      "mru": begin
        mru_walk();
        run_random(200);
      end
      "random": begin
        run_random(8000);
        pct_snoop_rd = 100;
        pct_snoop_wr = 90;
        pct_upd = 60;
        run_random(4000);
      end
      "stray": begin
        run_random(1500);
        reset_and_walk(2);
        run_random(1500);
      end
      "reset": begin
        for (int unsigned round = 0; round < 4; round++) begin
          run_random($urandom_range(300, 50));
          reset_and_walk($urandom_range(4, 1));
        end
        run_random(500);
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    sweep();

    if (stray_writes && (stray_sent == 0)) begin
      fail("no stray writes sent, the build has no ring left out");
    end
    if (checked_core == 0 || checked_snoop == 0) begin
      fail("no read results were checked");
    end
    $display(
        "[%s] %0d cycles, %0d core and %0d snoop results checked, %0d same-cycle writes left out",
        NAME, cycle, checked_core, checked_snoop, same_cycle_hits);
    $display("[%s] %0d L1-bit writes dropped after a fill of their way", NAME, dropped_writes);
    if (errors != 0) begin
      $fatal(1, "[%s] %0d errors", NAME, errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
