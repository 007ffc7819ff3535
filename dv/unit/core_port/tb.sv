// Unit testbench of tst_core_port
module tb;
  import tst_pkg::*;

  localparam tst_cfg_t CFG = TstCfgSmall;
  localparam int unsigned Sets = CFG.SETS;
  localparam int unsigned Ways = CFG.WAYS;
  localparam int unsigned SetBits = $clog2(CFG.SETS);
  localparam int unsigned Mshrs = CFG.MSHRS;
  localparam int unsigned Victims = CFG.VICTIMS;
  localparam int unsigned Merges = CFG.MERGES;
  localparam int unsigned HitLatency = 8;
  localparam int unsigned MaxIds = 64;
  localparam int unsigned ReadHistory = 4;

  typedef logic [SetBits-1:0] set_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and the DUT
  // ---------------------------------------------------------------------------
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic active_i = 1'b0;

  always #5 clk_i = ~clk_i;

  logic core_req_valid_i;
  logic core_req_ready_o;
  core_req_t core_req_i;
  logic core_wb_valid_i;
  logic core_wb_ready_o;
  core_wb_t core_wb_i;
  logic core_rsp_valid_o;
  logic core_rsp_ready_i;
  core_rsp_t core_rsp_o;
  logic probe_valid_o;
  logic probe_ready_i;
  probe_t probe_o;
  logic probe_rsp_valid_i;
  logic probe_rsp_ready_o;
  probe_rsp_t probe_rsp_i;
  logic tag_rd_valid_o;
  line_addr_t tag_rd_addr_o;
  logic tag_rd_ready_i;
  tag_way_t [Ways-1:0] tag_rd_ways_i;
  logic [Ways-1:0] tag_rd_mru_i;
  logic mru_valid_o;
  line_addr_t mru_addr_o;
  way_idx_t mru_way_o;
  logic tag_upd_valid_o;
  tag_update_t tag_upd_o;
  logic tag_upd_ready_i;
  logic tag_upd_stale_o;
  tag_fill_t tag_fill_i;
  busy_line_t [MaxRings-1:0][SnoopStages-1:0] busy_i;
  queued_lines_t [MaxRings-1:0] probing_i;
  mshr_view_t [Mshrs-1:0] mshr_view_i;
  logic [Mshrs-1:0] mshr_unique_i;
  logic [Mshrs-1:0] mshr_lost_o;
  victim_view_t [Victims-1:0] victim_view_i;
  logic alloc_valid_o;
  mshr_alloc_t alloc_o;
  logic alloc_ready_i;
  logic merge_valid_o;
  mshr_merge_t merge_o;
  logic merge_ready_i;
  logic mshr_rsp_valid_i;
  core_rsp_t mshr_rsp_i;
  line_addr_t mshr_rsp_addr_i;
  logic mshr_rsp_ready_o;
  logic victim_valid_o;
  victim_req_t victim_o;
  logic victim_ready_i;
  logic data_rd_valid_o;
  data_line_ref_t data_rd_o;
  logic data_rd_gnt_i;
  line_data_t data_rd_i;
  logic beat_valid_o;
  data_beat_write_t beat_o;
  logic beat_ready_i;
  logic forward_valid_o;
  data_beat_write_t forward_o;
  logic [Probers-1:0] probe_req_valid_i;
  probe_req_t [Probers-1:0] probe_req_i;
  logic [Probers-1:0] probe_req_ready_o;
  probe_done_t [Probers-1:0] probe_done_o;
  error_event_t error_o;
  event_pulses_t events_o;

  logic gnt_allow;
  assign data_rd_gnt_i = data_rd_valid_o && gnt_allow;

  tst_core_port #(
    .CFG(CFG)
  ) dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .active_i         (active_i),
    .core_req_valid_i (core_req_valid_i),
    .core_req_ready_o (core_req_ready_o),
    .core_req_i       (core_req_i),
    .core_wb_valid_i  (core_wb_valid_i),
    .core_wb_ready_o  (core_wb_ready_o),
    .core_wb_i        (core_wb_i),
    .core_rsp_valid_o (core_rsp_valid_o),
    .core_rsp_ready_i (core_rsp_ready_i),
    .core_rsp_o       (core_rsp_o),
    .probe_valid_o    (probe_valid_o),
    .probe_ready_i    (probe_ready_i),
    .probe_o          (probe_o),
    .probe_rsp_valid_i(probe_rsp_valid_i),
    .probe_rsp_ready_o(probe_rsp_ready_o),
    .probe_rsp_i      (probe_rsp_i),
    .tag_rd_valid_o   (tag_rd_valid_o),
    .tag_rd_addr_o    (tag_rd_addr_o),
    .tag_rd_ready_i   (tag_rd_ready_i),
    .tag_rd_ways_i    (tag_rd_ways_i),
    .tag_rd_mru_i     (tag_rd_mru_i),
    .mru_valid_o      (mru_valid_o),
    .mru_addr_o       (mru_addr_o),
    .mru_way_o        (mru_way_o),
    .tag_upd_valid_o  (tag_upd_valid_o),
    .tag_upd_o        (tag_upd_o),
    .tag_upd_stale_o  (tag_upd_stale_o),
    .tag_upd_ready_i  (tag_upd_ready_i),
    .tag_fill_i       (tag_fill_i),
    .busy_i           (busy_i),
    .probing_i        (probing_i),
    .mshr_view_i      (mshr_view_i),
    .mshr_unique_i    (mshr_unique_i),
    .mshr_lost_o      (mshr_lost_o),
    .victim_view_i    (victim_view_i),
    .alloc_valid_o    (alloc_valid_o),
    .alloc_o          (alloc_o),
    .alloc_ready_i    (alloc_ready_i),
    .merge_valid_o    (merge_valid_o),
    .merge_o          (merge_o),
    .merge_ready_i    (merge_ready_i),
    .mshr_rsp_valid_i (mshr_rsp_valid_i),
    .mshr_rsp_i       (mshr_rsp_i),
    .mshr_rsp_addr_i  (mshr_rsp_addr_i),
    .mshr_rsp_ready_o (mshr_rsp_ready_o),
    .victim_valid_o   (victim_valid_o),
    .victim_o         (victim_o),
    .victim_ready_i   (victim_ready_i),
    .data_rd_valid_o  (data_rd_valid_o),
    .data_rd_o        (data_rd_o),
    .data_rd_gnt_i    (data_rd_gnt_i),
    .data_rd_i        (data_rd_i),
    .beat_valid_o     (beat_valid_o),
    .beat_o           (beat_o),
    .beat_ready_i     (beat_ready_i),
    .forward_valid_o  (forward_valid_o),
    .forward_o        (forward_o),
    .probe_req_valid_i(probe_req_valid_i),
    .probe_req_i      (probe_req_i),
    .probe_req_ready_o(probe_req_ready_o),
    .probe_done_o     (probe_done_o),
    .error_o          (error_o),
    .events_o         (events_o)
  );

  // ---------------------------------------------------------------------------
  // Random numbers: our own generator, so both simulators see one stream
  // ---------------------------------------------------------------------------
  longint unsigned rng_state;

  function automatic int unsigned rnd(int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (range == 0) ? 0 : int'(rng_state[47:16] % 32'(range));
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd(100) < percent;
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int i = 0; i < LineBits / 32; i++) begin
      value[i*32+:32] = rnd(32'hffff_ffff);
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Test control and knobs (percent)
  // ---------------------------------------------------------------------------
  string test_name;
  int unsigned seed;
  int unsigned errors = 0;
  bit trace = 1'b0;
  bit expect_errors = 1'b0;
  int unsigned errors_seen = 0;
  error_event_t last_error = '0;
  longint unsigned last_hit_cycle = 0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = 200000;

  int unsigned stall_tag_read = 0;
  int unsigned stall_tag_write = 0;
  int unsigned stall_grant = 0;
  int unsigned stall_beat = 0;
  int unsigned stall_alloc = 0;
  int unsigned stall_merge = 0;
  int unsigned stall_victim = 0;
  int unsigned stall_rsp = 0;
  bit hold_rsp = 1'b0;
  int unsigned stall_probe = 0;
  int unsigned stall_mshr_rsp = 0;
  int unsigned rate_req = 0;
  int unsigned rate_wb = 0;
  int unsigned rate_snoop = 0;
  int unsigned rate_store = 50;
  int unsigned rate_drop = 0;
  int unsigned mshr_delay_min = 12;
  int unsigned mshr_delay_span = 30;
  bit mshr_merge_allowed = 1'b1;
  bit wb_hold = 1'b0;

  // Beats that break the L1 rules, driven in place of the L1 model's own
  typedef enum int {
    BAD_NONE,
    BAD_ANY,
    BAD_FIRST,
    BAD_SECOND
  } bad_when_e;
  bad_when_e bad_rsp_when = BAD_NONE;
  probe_rsp_t bad_rsp;
  bit bad_rsp_shown = 1'b0;
  bad_when_e bad_wb_when = BAD_NONE;
  core_wb_t bad_wb;
  bit bad_wb_shown = 1'b0;
  bit mshr_probes = 1'b0;
  bit exact_latency = 1'b0;
  int unsigned pool_sets = 4;
  int unsigned pool_tags = 12;

  task automatic fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------------
  // Golden line values: the latest store of each line
  // ---------------------------------------------------------------------------
  line_data_t golden[line_addr_t];

  function automatic line_data_t golden_of(line_addr_t addr);
    line_data_t value;
    if (golden.exists(addr)) begin
      return golden[addr];
    end
    for (int i = 0; i < LineBits / 64; i++) begin
      value[i*64+:64] = {30'(addr), 2'(i), 32'hc0de_0000 + 32'(i)};
    end
    return value;
  endfunction

  function automatic set_t set_of(line_addr_t addr);
    return addr[SetBits-1:0];
  endfunction

  function automatic line_addr_t pool_line(int unsigned set_index, int unsigned tag_index);
    return line_addr_t'({tag_index + 1, set_t'(set_index)});
  endfunction

  function automatic line_addr_t random_pool_line();
    return pool_line(rnd(pool_sets), rnd(pool_tags));
  endfunction

  // ---------------------------------------------------------------------------
  // Tag and data stores
  // ---------------------------------------------------------------------------
  tag_way_t tag_mem[Sets][Ways];
  logic [Ways-1:0] mru_mem[Sets];
  line_data_t data_mem[Sets][Ways];

  typedef struct {
    bit              valid;
    line_addr_t      addr;
    tag_way_t        ways[Ways];
    logic [Ways-1:0] mru;
    logic [Ways-1:0] reserved;
  } read_record_t;

  read_record_t read_history[ReadHistory];

  function automatic int find_present(line_addr_t addr);
    for (int w = 0; w < Ways; w++) begin
      if (tag_mem[set_of(addr)][w].addr == addr && tag_mem[set_of(addr)][w].state.tokens != 0) begin
        return w;
      end
    end
    return -1;
  endfunction

  function automatic int find_l1_way(line_addr_t addr);
    for (int w = 0; w < Ways; w++) begin
      if (tag_mem[set_of(addr)][w].addr == addr && tag_mem[set_of(addr)][w].state.l1_present) begin
        return w;
      end
    end
    return -1;
  endfunction

  // Lines installed by the models are fills, shown to the DUT in the next cycle
  tag_fill_t fill_queue[$];
  int unsigned writes_dropped = 0;

  task automatic install_line(line_addr_t addr, int way, line_state_t state, line_data_t data);
    tag_fill_t fill;
    fill.valid = 1'b1;
    fill.addr = addr;
    fill.way = way_idx_t'(way);
    fill_queue.push_back(fill);
    tag_mem[set_of(addr)][way].addr = addr;
    tag_mem[set_of(addr)][way].state = state;
    data_mem[set_of(addr)][way] = data;
  endtask

  task automatic apply_tag_update(tag_update_t update);
    tag_way_t entry;
    entry = tag_mem[set_of(update.addr)][update.way];
    if (update.mask.tag) entry.addr = update.addr;
    if (update.mask.tokens) entry.state.tokens = update.state.tokens;
    if (update.mask.prio) entry.state.prio = update.state.prio;
    if (update.mask.dirty) entry.state.dirty = update.state.dirty;
    if (update.mask.l1_present) entry.state.l1_present = update.state.l1_present;
    if (update.mask.l1_unique) entry.state.l1_unique = update.state.l1_unique;
    tag_mem[set_of(update.addr)][update.way] = entry;
  endtask

  task automatic touch_mru(line_addr_t addr, way_idx_t way);
    logic [Ways-1:0] bits;
    bits = mru_mem[set_of(addr)] | (1 << way);
    if (&bits) bits = Ways'(1) << way;
    mru_mem[set_of(addr)] = bits;
  endtask

  // ---------------------------------------------------------------------------
  // MSHR file model
  // ---------------------------------------------------------------------------
  typedef struct {
    bit              valid;
    line_addr_t      addr;
    way_idx_t        way;
    alloc_kind_e     kind;
    bit              data_in_array;
    bit              has_victim;
    victim_idx_t     victim;
    int unsigned     delay;
    bit              installed;
    int unsigned     count;
    core_id_t        ids[Merges];
    core_req_kind_e  kinds[Merges];
    grant_e          grants[Merges];
    int unsigned     sent;
    int unsigned     beat;
    bit              probe_after;
    bit              probe_first;
    line_data_t      data;
    bit              probing;
    longint unsigned freed;
    bit              unique_l1;
    bit              granted;
    longint unsigned answered;
  } mshr_model_t;

  mshr_model_t mshr[Mshrs];

  function automatic int mshr_of(line_addr_t addr);
    for (int m = 0; m < Mshrs; m++) begin
      if (mshr[m].valid && mshr[m].addr == addr) return m;
    end
    return -1;
  endfunction

  function automatic bit mshr_mergeable(int m);
    return mshr_merge_allowed && mshr[m].valid && !mshr[m].installed && mshr[m].count < Merges;
  endfunction

  // ---------------------------------------------------------------------------
  // Evict unit model
  // ---------------------------------------------------------------------------
  typedef struct {
    bit          valid;
    line_addr_t  addr;
    way_idx_t    way;
    line_state_t state;
    int unsigned step;
    int unsigned delay;
    bit          probe_asked;
    bit          probe_done;
    bit          prepared;
  } victim_model_t;

  victim_model_t victim_model[Victims];

  function automatic int victim_of(line_addr_t addr);
    for (int v = 0; v < Victims; v++) begin
      if (victim_model[v].valid && victim_model[v].addr == addr) return v;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Probers: a queue per prober. Each probe gets a free tag when it is first
  // offered, and its done pulse names that tag.
  // ---------------------------------------------------------------------------
  typedef struct {
    probe_req_t  req;
    int unsigned prober;
    bit          done_leave;
    bit          named;
  } prober_item_t;

  prober_item_t prober_queue[Probers][$];
  prober_item_t prober_wait[Probers][$];
  prober_item_t issue_order[$];

  typedef struct {
    bit         had_copy;
    bit         dirty;
    line_data_t data;
    bit         wb_merge;
  } probe_answer_t;

  int unsigned probes_done = 0;
  int unsigned probes_passed = 0;
  int unsigned dones_passed[Probers];

  // A random tag that none of the prober's outstanding probes holds
  function automatic probe_tag_t free_tag(int unsigned prober);
    bit [2**ProbeTagBits-1:0] used;
    probe_tag_t tag;
    used = '0;
    for (int i = 0; i < prober_wait[prober].size(); i++) begin
      used[prober_wait[prober][i].req.tag] = 1'b1;
    end
    do tag = probe_tag_t'($urandom); while (used[tag]);
    return tag;
  endfunction

  // A snoop engine's done pulse comes in the cycle after the answer, and the
  // L1 bits follow within SnoopBitsCycles
  localparam int unsigned SnoopBitsCycles = 200;

  typedef struct {
    probe_req_t      req;
    longint unsigned due;
  } bits_due_t;

  bits_due_t snoop_bits_due[$];
  int unsigned snoop_dones = 0;

  task automatic ask_probe(int unsigned prober, line_addr_t addr, way_idx_t way, probe_kind_e kind,
                           bit leave);
    prober_item_t item;
    item.req.addr = addr;
    item.req.way = way;
    item.req.kind = kind;
    item.prober = prober;
    item.done_leave = leave;
    item.req.tag = '0;
    item.named = 1'b0;
    prober_queue[prober].push_back(item);
    if (trace)
      $display("%0d ask probe %0d line %h way %0d kind %0d", cycle, prober, addr, way, kind);
  endtask

  // ---------------------------------------------------------------------------
  // Snoop model: busy lines and token changes
  // ---------------------------------------------------------------------------
  typedef struct {
    bit         valid;
    line_addr_t addr;
    bit         getm;
  } snoop_t;

  snoop_t snoop_pipe[MaxRings][SnoopStages];
  busy_line_t forced_busy[MaxRings][SnoopStages];
  int leaving_delay[line_addr_t];

  function automatic bit line_busy_now(line_addr_t addr);
    for (int r = 0; r < MaxRings; r++) begin
      for (int s = 0; s < SnoopStages; s++) begin
        if (busy_i[r][s].valid && busy_i[r][s].addr == addr) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit snoop_on(line_addr_t addr);
    for (int r = 0; r < MaxRings; r++) begin
      for (int s = 0; s < SnoopStages; s++) begin
        if (snoop_pipe[r][s].valid && snoop_pipe[r][s].addr == addr) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // L1 model
  // ---------------------------------------------------------------------------
  typedef enum int {
    L1_INVALID,
    L1_SHARED,
    L1_UNIQUE
  } l1_state_e;

  typedef struct {
    l1_state_e   state;
    bit          dirty;
    line_data_t  data;
    int unsigned outstanding;
  } l1_line_t;

  l1_line_t l1[line_addr_t];

  typedef struct {
    bit              valid;
    core_req_kind_e  kind;
    line_addr_t      addr;
    longint unsigned accepted;
    bit              behind;
    bit              committed;
    bit              is_hit;
    grant_e          hit_grant;
    bit              hit_has_data;
    longint unsigned first_beat;
    int unsigned     beats;
    line_data_t      data;
    grant_e          grant;
    bit              has_data;
  } request_t;

  request_t requests[MaxIds];
  core_req_t pending_reqs[$];
  core_req_t req_shown;
  bit req_shown_valid;
  int unsigned responses = 0;
  int unsigned hits = 0;
  int unsigned allocs = 0;
  int unsigned merges = 0;
  int unsigned victims = 0;
  int unsigned writebacks_kept = 0;
  int unsigned writebacks_dropped = 0;

  function automatic l1_line_t l1_of(line_addr_t addr);
    l1_line_t line;
    if (l1.exists(addr)) return l1[addr];
    line.state = L1_INVALID;
    line.dirty = 1'b0;
    line.data = '0;
    line.outstanding = 0;
    return line;
  endfunction

  function automatic int free_id();
    for (int i = 0; i < MaxIds; i++) begin
      if (!requests[i].valid && !(req_shown_valid && int'(req_shown.id) == i)) return i;
    end
    return -1;
  endfunction

  // Uncommitted requests of a line, oldest first
  function automatic int oldest_uncommitted(line_addr_t addr);
    int best;
    best = -1;
    for (int i = 0; i < MaxIds; i++) begin
      if (requests[i].valid && !requests[i].committed && requests[i].addr == addr) begin
        if (best < 0 || requests[i].accepted < requests[best].accepted) best = i;
      end
    end
    return best;
  endfunction

  // Writeback in flight from the L1
  bit wb_active;
  bit wb_crossed;
  line_addr_t wb_addr;
  line_data_t wb_data;
  int unsigned wb_beat;
  bit wb_pending_l1[line_addr_t];

  typedef struct {
    line_addr_t addr;
    line_data_t data;
    bit         expect_keep;
    bit         may_merge;
  } wb_record_t;

  wb_record_t wb_records[$];
  bit wb_seen_line[line_addr_t];
  bit wb_drop_line[line_addr_t];
  // First beat of each line's latest writeback, and whether a response of the
  // line was on its way to the L1 then
  longint unsigned wb_first_beat[line_addr_t];
  bit wb_answered[line_addr_t];

  // Probes seen by the L1, answered in order
  typedef struct {
    probe_t          probe;
    probe_answer_t   answer;
    int unsigned     delay;
    int unsigned     beat;
    bit              broken;
    longint unsigned last_cycle;
  } l1_probe_t;

  l1_probe_t l1_probes[$];
  l1_probe_t answer_log_any[$];

  // Responses owed to the L1 (decided or handed to the core port, not yet taken)
  int unsigned owed[line_addr_t];

  function automatic int unsigned owed_of(line_addr_t addr);
    return owed.exists(addr) ? owed[addr] : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset of every model
  // ---------------------------------------------------------------------------
  task automatic reset_models();
    fill_queue.delete();
    for (int s = 0; s < Sets; s++) begin
      mru_mem[s] = '0;
      for (int w = 0; w < Ways; w++) begin
        tag_mem[s][w]  = '0;
        data_mem[s][w] = '0;
      end
    end
    for (int i = 0; i < ReadHistory; i++) read_history[i].valid = 1'b0;
    for (int m = 0; m < Mshrs; m++) mshr[m].valid = 1'b0;
    for (int v = 0; v < Victims; v++) victim_model[v].valid = 1'b0;
    for (int p = 0; p < Probers; p++) begin
      prober_queue[p].delete();
      prober_wait[p].delete();
    end
    issue_order.delete();
    snoop_bits_due.delete();
    for (int r = 0; r < MaxRings; r++) begin
      for (int s = 0; s < SnoopStages; s++) snoop_pipe[r][s].valid = 1'b0;
    end
    leaving_delay.delete();
    for (int r = 0; r < MaxRings; r++) begin
      for (int s = 0; s < SnoopStages; s++) forced_busy[r][s] = '0;
    end
    l1.delete();
    golden.delete();
    for (int i = 0; i < MaxIds; i++) requests[i].valid = 1'b0;
    pending_reqs.delete();
    wb_active = 1'b0;
    wb_pending_l1.delete();
    wb_records.delete();
    l1_probes.delete();
    owed.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Outputs while in reset
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (core_req_ready_o || core_wb_ready_o || core_rsp_valid_o || probe_valid_o ||
          probe_rsp_ready_o || tag_rd_valid_o || mru_valid_o || tag_upd_valid_o ||
          alloc_valid_o || merge_valid_o || mshr_rsp_ready_o || victim_valid_o ||
          data_rd_valid_o || beat_valid_o || (|probe_req_ready_o)) begin
        fail("a valid or ready output is high in reset");
      end
    end else if (!active_i && (core_req_ready_o || core_wb_ready_o)) begin
      fail("request or writeback ready during the tag walk");
    end
  end

  // ---------------------------------------------------------------------------
  // The cycle: check what the DUT did, then let every model move
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycle_step();
    end
  end

  bit offer_behind;

  task automatic cycle_step();
    bit req_fire;
    bit wb_fire;
    bit rsp_fire;
    bit probe_fire;
    bit probe_rsp_fire;
    bit read_fire;
    bit upd_fire;
    bit alloc_fire;
    bit merge_fire;
    bit victim_fire;
    bit mshr_rsp_fire;
    bit beat_fire;
    bit grant_fire;
    read_record_t record;

    req_fire = core_req_valid_i && core_req_ready_o;
    wb_fire = core_wb_valid_i && core_wb_ready_o;
    rsp_fire = core_rsp_valid_o && core_rsp_ready_i;
    probe_fire = probe_valid_o && probe_ready_i;
    probe_rsp_fire = probe_rsp_valid_i && probe_rsp_ready_o;
    read_fire = tag_rd_valid_o && tag_rd_ready_i;
    upd_fire = tag_upd_valid_o && tag_upd_ready_i;
    alloc_fire = alloc_valid_o && alloc_ready_i;
    merge_fire = merge_valid_o && merge_ready_i;
    victim_fire = victim_valid_o && victim_ready_i;
    mshr_rsp_fire = mshr_rsp_valid_i && mshr_rsp_ready_o;
    beat_fire = beat_valid_o && beat_ready_i;
    grant_fire = data_rd_valid_o && data_rd_gnt_i;

    if (trace)
      trace_cycle(req_fire, wb_fire, rsp_fire, probe_fire, probe_rsp_fire, upd_fire, alloc_fire,
                  merge_fire, victim_fire, mshr_rsp_fire, beat_fire);
    if (error_o.kinds != '0 && !expect_errors) begin
      fail($sformatf("unexpected error event, kinds %b", error_o.kinds));
    end
    if (error_o.kinds != '0) begin
      errors_seen++;
      last_error = error_o;
    end
    if (events_o.miss || events_o.snoop_response || events_o.forward || events_o.eviction ||
        events_o.collect || events_o.ret) begin
      fail("event pulse other than hit");
    end

    // Tag read: the data of this cycle goes out next cycle
    record.valid = read_fire;
    record.addr  = tag_rd_addr_o;
    for (int w = 0; w < Ways; w++) record.ways[w] = tag_mem[set_of(tag_rd_addr_o)][w];
    record.mru = mru_mem[set_of(tag_rd_addr_o)];
    record.reserved = reserved_ways(tag_rd_addr_o);
    for (int i = ReadHistory - 1; i > 0; i--) read_history[i] = read_history[i-1];
    read_history[0] = record;
    if (read_fire) begin
      for (int w = 0; w < Ways; w++) tag_rd_ways_i[w] <= record.ways[w];
      tag_rd_mru_i <= record.mru;
    end

    // Data read: sampled in the cycle after the grant, seen DataReadLatency after it
    data_read_model(grant_fire);

    // A request is behind one of its line that has not fully reached the L1
    if (req_fire) begin
      offer_behind = 1'b0;
      for (int i = 0; i < MaxIds; i++) begin
        if (requests[i].valid && requests[i].addr == core_req_i.addr) offer_behind = 1'b1;
      end
    end

    // Commits of the hit pipeline
    if (events_o.hit) check_hit(upd_fire, grant_fire);
    if (alloc_fire) check_alloc(victim_fire);
    if (victim_fire && !alloc_fire) fail("victim handed over without an MSHR allocation");
    if (merge_fire) check_merge();

    // Done pulses are checked against the stores before this cycle's writes
    prober_model();
    check_snoop_bits();

    // Beat writes, then tag writes
    if (beat_fire) begin
      data_mem[set_of(beat_o.addr)][beat_o.way][beat_o.beat*BeatBits+:BeatBits] = beat_o.data;
    end
    if (upd_fire) check_and_apply_update(events_o.hit);
    if (mru_valid_o) touch_mru(mru_addr_o, mru_way_o);

    // L1 side
    l1_responses(rsp_fire);
    l1_probe_side(probe_fire, probe_rsp_fire);
    l1_writebacks(wb_fire);
    l1_requests(req_fire);

    check_l1_bits();

    // Neighbours
    mshr_lost_model();
    mshr_model(alloc_fire, merge_fire, mshr_rsp_fire, victim_fire);
    evict_model(victim_fire);
    snoop_model();
    drive_probers();
    drive_stalls();
    tag_fill_i <= (fill_queue.size() != 0) ? fill_queue.pop_front() : '0;
  endtask

  task automatic trace_cycle(bit req_fire, bit wb_fire, bit rsp_fire, bit probe_fire,
                             bit probe_rsp_fire, bit upd_fire, bit alloc_fire, bit merge_fire,
                             bit victim_fire, bit mshr_rsp_fire, bit beat_fire);
    if (req_fire)
      $display(
          "%0d req id %0d kind %0d line %h", cycle, core_req_i.id, core_req_i.kind, core_req_i.addr
      );
    if (wb_fire) $display("%0d wb line %h last %0d", cycle, core_wb_i.addr, core_wb_i.last);
    if (rsp_fire)
      $display(
          "%0d rsp id %0d grant %0d data %0d last %0d d=%h",
          cycle,
          core_rsp_o.id,
          core_rsp_o.grant,
          core_rsp_o.has_data,
          core_rsp_o.last,
          core_rsp_o.data[31:0]
      );
    if (probe_fire) $display("%0d probe line %h kind %0d", cycle, probe_o.addr, probe_o.kind);
    if (probe_rsp_fire)
      $display(
          "%0d probe answer had %0d dirty %0d last %0d",
          cycle,
          probe_rsp_i.had_copy,
          probe_rsp_i.dirty,
          probe_rsp_i.last
      );
    if (upd_fire)
      $display(
          "%0d tag write line %h way %0d mask %b state %p",
          cycle,
          tag_upd_o.addr,
          tag_upd_o.way,
          tag_upd_o.mask,
          tag_upd_o.state
      );
    if (alloc_fire)
      $display(
          "%0d alloc line %h way %0d kind %0d id %0d",
          cycle,
          alloc_o.addr,
          alloc_o.way,
          alloc_o.kind,
          alloc_o.core_id
      );
    if (merge_fire) $display("%0d merge idx %0d id %0d", cycle, merge_o.idx, merge_o.core_id);
    if (victim_fire)
      $display(
          "%0d victim line %h way %0d state %p", cycle, victim_o.addr, victim_o.way, victim_o.state
      );
    if (mshr_rsp_fire)
      $display(
          "%0d mshr rsp id %0d line %h last %0d d=%h",
          cycle,
          mshr_rsp_i.id,
          mshr_rsp_addr_i,
          mshr_rsp_i.last,
          mshr_rsp_i.data[31:0]
      );
    if (beat_fire)
      $display("%0d beat line %h way %0d beat %0d", cycle, beat_o.addr, beat_o.way, beat_o.beat);
    if (events_o.hit) $display("%0d hit", cycle);
    for (int m = 0; m < Mshrs; m++) begin
      if (mshr[m].valid && !mshr[m].installed && mshr[m].delay == 0) begin
        $display("%0d mshr %0d line %h installs at way %0d", cycle, m, mshr[m].addr, mshr[m].way);
      end
    end
    if (data_rd_valid_o && data_rd_gnt_i)
      $display("%0d data read line %h way %0d", cycle, data_rd_o.addr, data_rd_o.way);
  endtask

  // Whatever the L1 holds, the tags must say so: L1-present on the line's way,
  // and L1-unique as well for a unique copy
  task automatic check_l1_bits();
    int way;
    foreach (l1[addr]) begin
      if (l1[addr].state == L1_INVALID) continue;
      way = find_l1_way(addr);
      if (way < 0) begin
        fail($sformatf("L1 holds line %h but no way has L1-present", addr));
      end else if (l1[addr].state == L1_UNIQUE && !tag_mem[set_of(addr)][way].state.l1_unique) begin
        fail($sformatf("L1 holds line %h unique but L1-unique is clear", addr));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reserved ways as the DUT's views show them this cycle
  // ---------------------------------------------------------------------------
  function automatic logic [Ways-1:0] reserved_ways(line_addr_t addr);
    logic [Ways-1:0] mask;
    mask = '0;
    for (int m = 0; m < Mshrs; m++) begin
      if (mshr_view_i[m].valid && set_of(mshr_view_i[m].addr) == set_of(addr)) begin
        mask[mshr_view_i[m].way] = 1'b1;
      end
    end
    for (int v = 0; v < Victims; v++) begin
      if (victim_view_i[v].valid && set_of(victim_view_i[v].addr) == set_of(addr)) begin
        mask[victim_view_i[v].way] = 1'b1;
      end
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Data array model
  // ---------------------------------------------------------------------------
  data_line_ref_t read_pipe[DataReadLatency];
  bit read_pipe_valid[DataReadLatency];

  task automatic data_read_model(bit grant_fire);
    for (int i = 0; i < DataReadLatency - 1; i++) begin
      read_pipe[i] = read_pipe[i+1];
      read_pipe_valid[i] = read_pipe_valid[i+1];
    end
    if (read_pipe_valid[0]) begin
      data_rd_i <= data_mem[set_of(read_pipe[0].addr)][read_pipe[0].way];
    end
    read_pipe[DataReadLatency-1] = data_rd_o;
    read_pipe_valid[DataReadLatency-1] = grant_fire;
  endtask

  // ---------------------------------------------------------------------------
  // Checks of the hit pipeline's decisions, against the stores as they are now
  // ---------------------------------------------------------------------------
  task automatic check_hit(bit upd_fire, bit grant_fire);
    int id;
    int way;
    tag_way_t entry;
    grant_e grant;
    bit has_data;
    if (!upd_fire || !tag_upd_o.mask.l1_present || !tag_upd_o.state.l1_present) begin
      fail("hit committed without setting L1-present");
      return;
    end
    id = oldest_uncommitted(tag_upd_o.addr);
    if (id < 0) begin
      fail($sformatf("hit for line %h with no request waiting", tag_upd_o.addr));
      return;
    end
    if (line_busy_now(tag_upd_o.addr)) fail("hit committed on a busy line");
    way = find_present(tag_upd_o.addr);
    if (way < 0 || way != int'(tag_upd_o.way)) begin
      fail($sformatf(
           "hit on line %h at way %0d, the line is at %0d", tag_upd_o.addr, tag_upd_o.way, way));
      return;
    end
    entry = tag_mem[set_of(tag_upd_o.addr)][way];
    if (entry.state.l1_unique && requests[id].behind) begin
      fail($sformatf(
           "hit on line %h, which an earlier answer may have made unique in the L1", tag_upd_o.addr
           ));
    end
    has_data = 1'b1;
    case (requests[id].kind)
      CORE_READ_SHARED: begin
        grant = (CFG.EXCLUSIVE_GRANT && entry.state.tokens == 16) ? GRANT_UNIQUE : GRANT_SHARED;
      end
      CORE_READ_UNIQUE: begin
        grant = GRANT_UNIQUE;
        if (entry.state.tokens != 16) fail("read-unique hit without all tokens");
      end
      default: begin
        grant = GRANT_UNIQUE;
        if (entry.state.tokens != 16) fail("upgrade hit without all tokens");
        // data whenever the L1 holds no copy, such as after a dropped writeback
        // whose clear of the L1 bits has not landed yet
        has_data = !entry.state.l1_present || l1_of(tag_upd_o.addr).state == L1_INVALID;
      end
    endcase
    if (tag_upd_o.state.l1_unique != (grant == GRANT_UNIQUE)) fail("hit wrote the wrong L1-unique");
    if (has_data && !(grant_fire && data_rd_o.addr == tag_upd_o.addr && data_rd_o.way == way)) begin
      fail("hit with data committed without its data read");
    end
    if (!mru_valid_o || mru_way_o != way_idx_t'(way)) fail("hit did not touch its MRU bit");
    // a hit over a kept writeback of its line sets dirty in the writeback's place
    if (tag_upd_o.mask.dirty) begin
      if (!tag_upd_o.state.dirty) fail("hit cleared dirty");
      check_wb_completion(tag_upd_o);
    end
    requests[id].committed = 1'b1;
    requests[id].is_hit = 1'b1;
    requests[id].hit_grant = grant;
    requests[id].hit_has_data = has_data;
    owed[tag_upd_o.addr] = owed_of(tag_upd_o.addr) + 1;
    last_hit_cycle = cycle;
    hits++;
  endtask

  // The victim choice on the snapshot the DUT read two cycles ago
  function automatic int expected_way(read_record_t record);
    logic [Ways-1:0] allowed;
    allowed = ~record.reserved;
    for (int w = 0; w < Ways; w++) begin
      if (record.ways[w].state.tokens == 0 &&
          (record.ways[w].state.prio || record.ways[w].state.l1_present)) begin
        allowed[w] = 1'b0;
      end
    end
    for (int w = 0; w < Ways; w++) begin
      if (allowed[w] && record.ways[w].state.tokens == 0 && !record.ways[w].state.prio) return w;
    end
    for (int w = 0; w < Ways; w++) begin
      if (allowed[w] && !record.mru[w]) return w;
    end
    for (int w = 0; w < Ways; w++) begin
      if (allowed[w]) return w;
    end
    return -1;
  endfunction

  task automatic check_alloc(bit victim_fire);
    int id;
    int way;
    int expect_way;
    read_record_t record;
    alloc_kind_e kind;
    line_addr_t addr;
    addr = alloc_o.addr;
    id   = int'(alloc_o.core_id);
    allocs++;
    if (!requests[id].valid || requests[id].committed || requests[id].addr != addr ||
        oldest_uncommitted(
            addr
        ) != id) begin
      fail($sformatf("allocation for id %0d line %h out of order", id, addr));
      return;
    end
    if (alloc_o.core_kind != requests[id].kind) fail("allocation carries the wrong kind");
    if (mshr_of(addr) >= 0) fail("allocation for a line that has an MSHR");
    if (victim_of(addr) >= 0) fail("allocation for a line held by the evict unit");
    if (line_busy_now(addr)) fail("allocation on a busy line");
    if (probe_pending(addr))
      fail($sformatf("allocation for line %h before its probe is done", addr));
    kind = (requests[id].kind == CORE_READ_SHARED) ? ALLOC_GETS : ALLOC_GETM;
    if (alloc_o.kind != kind) fail("allocation of the wrong kind");
    way = find_present(addr);
    if (way >= 0) begin
      if ((requests[id].kind == CORE_READ_SHARED || tag_mem[set_of(
              addr
          )][way].state.tokens == 16) && !tag_mem[set_of(
              addr
          )][way].state.l1_unique) begin
        fail("allocation for a line that hits");
      end
      if (int'(alloc_o.way) != way || !alloc_o.data_in_array || !alloc_state_ok(
              addr, way, alloc_o.state
          )) begin
        fail("allocation for a present line without its way and state");
      end
      if (victim_fire) fail("victim handed over for a present line");
    end else begin
      record = read_history[2];
      if (!record.valid || record.addr != addr) begin
        fail("no tag read two cycles before the allocation");
        return;
      end
      expect_way = expected_way(record);
      if (int'(alloc_o.way) != expect_way) begin
        fail($sformatf("victim way %0d, expected %0d", alloc_o.way, expect_way));
      end
      if (reserved_ways(addr) [alloc_o.way]) fail("allocated way is reserved");
      if (alloc_o.data_in_array) fail("data_in_array for an absent line");
      if (tag_mem[set_of(addr)][alloc_o.way].state.tokens != 0) begin
        if (!victim_fire) fail("valid victim not handed over");
        else begin
          if (victim_o.addr != tag_mem[set_of(
                  addr
              )][alloc_o.way].addr || victim_o.way != alloc_o.way ||
                  victim_o.state != tag_mem[set_of(
                  addr
              )][alloc_o.way].state) begin
            fail("victim handed over with the wrong line or state");
          end
          if (line_busy_now(victim_o.addr)) fail("victim handed over while busy");
          if (probe_pending(victim_o.addr)) begin
            fail($sformatf("victim %h handed over before its probe is done", victim_o.addr));
          end
          if (owed_of(victim_o.addr) != 0 && !victim_o.state.l1_present) begin
            fail("victim with a response in flight but L1-present clear");
          end
          victims++;
        end
      end else if (victim_fire) begin
        fail("victim handed over for an invalid way");
      end
    end
    if (!mru_valid_o || mru_way_o != alloc_o.way) fail("allocation did not touch its MRU bit");
    requests[id].committed = 1'b1;
  endtask

  // An allocation over a writeback of its line starts with the L1 copy gone,
  // and with dirty set when the writeback is kept
  function automatic bit alloc_state_ok(line_addr_t addr, int way, line_state_t state);
    line_state_t expected;
    int found;
    expected = tag_mem[set_of(addr)][way].state;
    found = -1;
    for (int i = 0; i < wb_records.size(); i++) begin
      if (wb_records[i].addr == addr) found = i;
    end
    if (found >= 0) begin
      expected.l1_present = 1'b0;
      expected.l1_unique = 1'b0;
      expected.dirty = 1'b1;
      if (state != expected) return 1'b0;
      if (data_mem[set_of(addr)][way] != wb_records[found].data) return 1'b0;
      wb_records.delete(found);
      writebacks_kept++;
      return 1'b1;
    end
    if (state == expected) return 1'b1;
    expected.l1_present = 1'b0;
    expected.l1_unique = 1'b0;
    return wb_drop_line.exists(addr) && state == expected;
  endfunction

  task automatic check_merge();
    int id;
    int m;
    id = int'(merge_o.core_id);
    m  = int'(merge_o.idx);
    merges++;
    if (!requests[id].valid || requests[id].committed || oldest_uncommitted(
            requests[id].addr
        ) != id) begin
      fail($sformatf("merge of id %0d out of order", id));
      return;
    end
    if (!mshr_view_i[m].valid || !mshr_view_i[m].mergeable ||
        mshr_view_i[m].addr != requests[id].addr) begin
      fail("merge into an MSHR that does not take it");
    end
    if (line_busy_now(requests[id].addr)) fail("merge on a busy line");
    if (probe_pending(requests[id].addr)) begin
      fail($sformatf("merge for line %h before its probe is done", requests[id].addr));
    end
    requests[id].committed = 1'b1;
  endtask

  task automatic check_and_apply_update(bit from_hit);
    tag_way_t entry;
    bit l1_only;
    l1_only = !tag_upd_o.mask.tag && (tag_upd_o.mask.l1_present || tag_upd_o.mask.l1_unique);
    if (l1_only && (tag_upd_stale_o || (tag_fill_i.valid && tag_fill_i.way == tag_upd_o.way &&
        set_of(
            tag_fill_i.addr
        ) == set_of(
            tag_upd_o.addr
        ) && tag_fill_i.addr != tag_upd_o.addr))) begin
      // the tag array drops an L1-bit write whose way was filled with another line
      writes_dropped++;
      return;
    end
    entry = tag_mem[set_of(tag_upd_o.addr)][tag_upd_o.way];
    if (entry.addr != tag_upd_o.addr && !tag_upd_o.mask.tag) begin
      fail($sformatf("tag write for line %h lands on way holding %h", tag_upd_o.addr, entry.addr));
    end
    if (!from_hit && tag_upd_o.mask.l1_present && tag_upd_o.mask.dirty &&
        tag_upd_o.state.dirty && !tag_upd_o.state.l1_present) begin
      // writeback completion: its data must already be in the array
      check_wb_completion(tag_upd_o);
    end
    apply_tag_update(tag_upd_o);
  endtask

  task automatic check_wb_completion(tag_update_t update);
    int found;
    found = -1;
    for (int i = 0; i < wb_records.size(); i++) begin
      if (wb_records[i].addr == update.addr) found = i;
    end
    if (found < 0) begin
      fail($sformatf("writeback completion for line %h with no writeback", update.addr));
      return;
    end
    if (data_mem[set_of(update.addr)][update.way] != wb_records[found].data) begin
      fail("L1-present cleared before the writeback data reached the array");
    end
    wb_records.delete(found);
    writebacks_kept++;
  endtask

  // ---------------------------------------------------------------------------
  // L1: responses
  // ---------------------------------------------------------------------------
  task automatic l1_responses(bit rsp_fire);
    int id;
    l1_line_t line;
    if (!rsp_fire) return;
    id = int'(core_rsp_o.id);
    if (!requests[id].valid) begin
      fail($sformatf("response for unknown id %0d", id));
      return;
    end
    if (requests[id].beats == 0) begin
      requests[id].first_beat = cycle;
      requests[id].grant = core_rsp_o.grant;
      requests[id].has_data = core_rsp_o.has_data;
      requests[id].data[BeatBits-1:0] = core_rsp_o.data;
    end else begin
      requests[id].data[LineBits-1:BeatBits] = core_rsp_o.data;
      if (core_rsp_o.grant != requests[id].grant) fail("grant changed between beats");
    end
    requests[id].beats++;
    if (core_rsp_o.last != (requests[id].beats == (requests[id].has_data ? 2 : 1))) begin
      fail("response beats out of sequence");
    end
    if (!core_rsp_o.last) return;

    // Whole response in: check it against the request and the golden line
    responses++;
    if (!requests[id].committed) fail("response before the request was committed");
    if (requests[id].kind != CORE_READ_SHARED && requests[id].grant != GRANT_UNIQUE) begin
      fail("write request granted shared");
    end
    if (requests[id].is_hit) begin
      if (requests[id].grant != requests[id].hit_grant ||
          requests[id].has_data != requests[id].hit_has_data) begin
        fail("hit response differs from the decision");
      end
      if (requests[id].first_beat - requests[id].accepted < HitLatency) begin
        fail($sformatf(
             "hit answered after %0d cycles", requests[id].first_beat - requests[id].accepted));
      end
      if (exact_latency && requests[id].first_beat - requests[id].accepted != HitLatency) begin
        fail($sformatf(
             "hit first beat after %0d cycles, expected %0d",
             requests[id].first_beat - requests[id].accepted,
             HitLatency
             ));
      end
    end
    line = l1_of(requests[id].addr);
    if (requests[id].has_data) begin
      if (requests[id].data != golden_of(requests[id].addr)) begin
        fail($sformatf("response data for line %h is stale", requests[id].addr));
      end
      line.data = requests[id].data;
    end else if (requests[id].kind != CORE_UPGRADE || line.state != L1_SHARED) begin
      fail("dataless grant without a shared copy to upgrade");
    end
    if (requests[id].grant == GRANT_UNIQUE) line.state = L1_UNIQUE;
    else if (line.state != L1_UNIQUE) line.state = L1_SHARED;
    line.outstanding--;
    if (line.state == L1_UNIQUE && line.outstanding == 0 && chance(rate_store)) begin
      line.data = random_line();
      line.dirty = 1'b1;
      golden[requests[id].addr] = line.data;
      if (trace) $display("%0d store line %h d=%h", cycle, requests[id].addr, line.data[31:0]);
    end
    l1[requests[id].addr] = line;
    owed[requests[id].addr] = owed_of(requests[id].addr) - 1;
    requests[id].valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // L1: probes, answered in order
  // ---------------------------------------------------------------------------
  task automatic l1_probe_side(bit probe_fire, bit probe_rsp_fire);
    l1_probe_t item;
    l1_line_t line;
    int found;

    // Probes of one line reach the L1 in the order they were taken, probes of
    // different lines in any order
    if (probe_fire) begin
      found = -1;
      for (int i = issue_order.size() - 1; i >= 0; i--) begin
        if (issue_order[i].req.addr == probe_o.addr) found = i;
      end
      if (found < 0) begin
        fail($sformatf("probe of line %h with nothing asked for it", probe_o.addr));
      end else begin
        if (issue_order[found].req.kind != probe_o.kind) begin
          fail($sformatf("probe of line %h out of order", probe_o.addr));
        end
        if (found != 0) probes_passed++;
        issue_order.delete(found);
      end
      if (owed_of(probe_o.addr) != 0) begin
        fail($sformatf("probe of line %h while a response is on its way", probe_o.addr));
      end
      item.probe = probe_o;
      item.delay = 1 + rnd(3);
      item.beat = 0;
      item.broken = 1'b0;
      line = l1_of(probe_o.addr);
      item.answer.wb_merge = 1'b0;
      if (wb_active && wb_addr == probe_o.addr) begin
        wb_crossed = 1'b1;
        item.answer.had_copy = 1'b1;
        item.answer.dirty = 1'b1;
        item.answer.data = wb_data;
      end else begin
        item.answer.had_copy = (line.state != L1_INVALID);
        item.answer.dirty = (line.state == L1_UNIQUE) && line.dirty;
        item.answer.data = line.data;
        if (probe_o.kind == PROBE_INVALIDATE) begin
          line.state = L1_INVALID;
        end else if (line.state == L1_UNIQUE) begin
          line.state = L1_SHARED;
        end
        line.dirty = 1'b0;
        if (l1.exists(probe_o.addr) || line.state != L1_INVALID) l1[probe_o.addr] = line;
      end
      l1_probes.push_back(item);
    end

    // A broken beat inside an answer ends it, and the L1 sends nothing more for it
    if (probe_rsp_fire && bad_rsp_shown) begin
      if (bad_rsp_when != BAD_ANY) begin
        l1_probes[0].broken = 1'b1;
        if (bad_rsp_when == BAD_FIRST) begin
          l1_probes[0].answer.had_copy = bad_rsp.had_copy;
          l1_probes[0].answer.dirty = bad_rsp.dirty;
        end
        l1_probes[0].last_cycle = cycle;
        answer_log_any.push_back(l1_probes[0]);
        void'(l1_probes.pop_front());
      end
      bad_rsp_shown = 1'b0;
      bad_rsp_when  = BAD_NONE;
    end else if (probe_rsp_fire) begin
      if (probe_rsp_i.last) begin
        l1_probes[0].last_cycle = cycle;
        answer_log_any.push_back(l1_probes[0]);
        void'(l1_probes.pop_front());
      end else begin
        l1_probes[0].beat = 1;
      end
    end

    // Drive the oldest answer, or a broken beat at the chosen point of it
    probe_rsp_valid_i <= 1'b0;
    if (bad_rsp_shown || bad_rsp_when == BAD_ANY ||
        (bad_rsp_when == BAD_FIRST && l1_probes.size() != 0 && l1_probes[0].beat == 0) ||
        (bad_rsp_when == BAD_SECOND && l1_probes.size() != 0 && l1_probes[0].beat == 1)) begin
      bad_rsp_shown = 1'b1;
      probe_rsp_valid_i <= 1'b1;
      probe_rsp_i <= bad_rsp;
    end else if (l1_probes.size() != 0) begin
      if (l1_probes[0].delay > 0) begin
        l1_probes[0].delay--;
      end else begin
        probe_rsp_valid_i <= 1'b1;
        probe_rsp_i.had_copy <= l1_probes[0].answer.had_copy;
        probe_rsp_i.dirty <= l1_probes[0].answer.dirty;
        probe_rsp_i.last <= !l1_probes[0].answer.dirty || l1_probes[0].beat == 1;
        probe_rsp_i.data <= l1_probes[0].answer.data[l1_probes[0].beat*BeatBits+:BeatBits];
      end
    end
    probe_ready_i <= !chance(stall_probe);
  endtask


  // ---------------------------------------------------------------------------
  // L1: writebacks
  // ---------------------------------------------------------------------------
  task automatic l1_writebacks(bit wb_fire);
    l1_line_t   line;
    line_addr_t candidate;
    wb_record_t record;
    // A broken beat replaces the model's; a broken second beat ends its writeback
    if (wb_fire && bad_wb_shown) begin
      if (bad_wb_when == BAD_SECOND) begin
        wb_active = 1'b0;
        wb_pending_l1.delete(wb_addr);
      end
      bad_wb_shown = 1'b0;
      bad_wb_when  = BAD_NONE;
      wb_fire      = 1'b0;
    end
    if (wb_fire) begin
      if (wb_beat == 0) begin
        wb_first_beat[wb_addr] = cycle;
        wb_answered[wb_addr] = owed_of(wb_addr) != 0 ||
            (mshr_rsp_valid_i && mshr_rsp_addr_i == wb_addr);
      end
      wb_beat++;
      if (wb_beat == 2) begin
        wb_active = 1'b0;
        record.addr = wb_addr;
        record.data = wb_data;
        record.expect_keep = !wb_crossed && find_l1_way(wb_addr) >= 0;
        record.may_merge = 1'b1;
        if (wb_crossed) begin
          // answered by the probe already, so dropped
          writebacks_dropped++;
          wb_drop_line[wb_addr] = 1'b1;
        end else if (record.expect_keep) begin
          wb_records.push_back(record);
          wb_seen_line[wb_addr] = 1'b1;
        end else begin
          writebacks_dropped++;
        end
        wb_pending_l1.delete(wb_addr);
      end
    end
    if (!wb_active && rate_wb != 0 && chance(rate_wb)) begin
      candidate = random_pool_line();
      line = l1_of(candidate);
      if (line.state == L1_UNIQUE && line.dirty && line.outstanding == 0) begin
        start_writeback(candidate);
      end else if (line.state != L1_INVALID && !line.dirty && line.outstanding == 0 && chance(
              rate_drop
          )) begin
        line.state = L1_INVALID;
        l1[candidate] = line;
      end
    end
    core_wb_valid_i <= wb_active && !wb_hold;
    core_wb_i.addr  <= wb_addr;
    core_wb_i.last  <= (wb_beat == 1);
    core_wb_i.data  <= wb_data[wb_beat*BeatBits+:BeatBits];
    if (bad_wb_shown || (bad_wb_when == BAD_FIRST && !wb_active) ||
        (bad_wb_when == BAD_SECOND && wb_active && wb_beat == 1)) begin
      bad_wb_shown = 1'b1;
      core_wb_valid_i <= 1'b1;
      core_wb_i <= bad_wb;
    end
  endtask

  task automatic start_writeback(line_addr_t addr);
    l1_line_t line;
    line = l1_of(addr);
    wb_active = 1'b1;
    wb_addr = addr;
    wb_data = line.data;
    wb_beat = 0;
    wb_crossed = 1'b0;
    wb_pending_l1[addr] = 1'b1;
    wb_drop_line.delete(addr);
    wb_first_beat.delete(addr);
    line.state = L1_INVALID;
    line.dirty = 1'b0;
    l1[addr] = line;
  endtask

  // ---------------------------------------------------------------------------
  // L1: requests
  // ---------------------------------------------------------------------------
  // A request counts as outstanding in the L1 from the cycle it is shown
  task automatic show_request(core_req_t request);
    l1_line_t line;
    line = l1_of(request.addr);
    line.outstanding++;
    l1[request.addr] = line;
    req_shown = request;
    req_shown_valid = 1'b1;
  endtask

  task automatic l1_requests(bit req_fire);
    int id;
    l1_line_t line;
    line_addr_t candidate;
    core_req_t request;
    if (req_fire) begin
      id = int'(req_shown.id);
      requests[id].valid = 1'b1;
      requests[id].kind = req_shown.kind;
      requests[id].addr = req_shown.addr;
      requests[id].accepted = cycle;
      requests[id].behind = offer_behind;
      requests[id].committed = 1'b0;
      requests[id].is_hit = 1'b0;
      requests[id].beats = 0;
      req_shown_valid = 1'b0;
    end
    if (!req_shown_valid && pending_reqs.size() != 0) begin
      request = pending_reqs[0];
      line = l1_of(request.addr);
      if (!(wb_active && wb_addr == request.addr) && line.outstanding < 2) begin
        id = free_id();
        if (id >= 0) begin
          void'(pending_reqs.pop_front());
          request.id = core_id_t'(id);
          show_request(request);
        end
      end
    end
    if (!req_shown_valid && rate_req != 0 && chance(rate_req)) begin
      candidate = random_pool_line();
      line = l1_of(candidate);
      id = free_id();
      if (id >= 0 && !(wb_active && wb_addr == candidate)) begin
        request.addr = candidate;
        request.id   = core_id_t'(id);
        if (line.outstanding == 0 && line.state == L1_SHARED) begin
          request.kind = CORE_UPGRADE;
          show_request(request);
        end else if (line.state == L1_INVALID && line.outstanding < 2) begin
          request.kind = chance(50) ? CORE_READ_SHARED : CORE_READ_UNIQUE;
          show_request(request);
        end
      end
    end
    core_req_valid_i <= req_shown_valid;
    core_req_i <= req_shown;
  endtask

  // ---------------------------------------------------------------------------
  // MSHR file model
  // ---------------------------------------------------------------------------
  int unsigned mshr_rsp_entry;
  bit mshr_rsp_busy;

  task automatic mshr_model(bit alloc_fire, bit merge_fire, bit rsp_fire, bit victim_fire);
    int m;
    line_state_t state;
    bit any_unique;

    if (alloc_fire) begin
      m = -1;
      for (int i = Mshrs - 1; i >= 0; i--) if (!mshr[i].valid && mshr[i].freed != cycle) m = i;
      if (m < 0) begin
        fail("allocation taken with no MSHR free");
      end else begin
        mshr[m].valid = 1'b1;
        mshr[m].addr = alloc_o.addr;
        mshr[m].way = alloc_o.way;
        mshr[m].kind = alloc_o.kind;
        mshr[m].data_in_array = alloc_o.data_in_array;
        mshr[m].has_victim = victim_fire;
        mshr[m].victim = alloc_o.victim;
        mshr[m].delay = mshr_delay_min + rnd(mshr_delay_span);
        mshr[m].installed = 1'b0;
        mshr[m].count = 1;
        mshr[m].ids[0] = alloc_o.core_id;
        mshr[m].kinds[0] = alloc_o.core_kind;
        mshr[m].sent = 0;
        mshr[m].beat = 0;
        mshr[m].probe_after = mshr_probes && chance(30);
        mshr[m].probing = 1'b0;
        mshr[m].unique_l1 = alloc_o.state.l1_unique;
        mshr[m].granted = 1'b0;
        mshr[m].answered = 0;
        // the L1 may hold the line unique, so the MSHR collects it before answering
        mshr[m].probe_first = alloc_o.data_in_array && alloc_o.state.l1_unique;
        if (mshr[m].probe_first) begin
          ask_probe(PROBER_MSHR, alloc_o.addr, alloc_o.way, PROBE_INVALIDATE, 1'b0);
        end
      end
    end

    if (merge_fire) begin
      m = int'(merge_o.idx);
      if (mshr[m].count < Merges) begin
        mshr[m].ids[mshr[m].count]   = merge_o.core_id;
        mshr[m].kinds[mshr[m].count] = merge_o.core_kind;
        mshr[m].count++;
      end else begin
        fail("merge beyond the MSHR's limit");
      end
    end

    // Response stream, one MSHR at a time
    if (rsp_fire) begin
      m = int'(mshr_rsp_entry);
      if (mshr[m].beat == 0) begin
        owed[mshr[m].addr] = owed_of(mshr[m].addr) + 1;
        mshr[m].beat = 1;
        mshr[m].answered = cycle;
      end else begin
        mshr[m].beat = 0;
        if (mshr[m].grants[mshr[m].sent] == GRANT_UNIQUE) mshr[m].unique_l1 = 1'b1;
        mshr[m].granted = 1'b1;
        mshr[m].sent++;
        if (mshr[m].sent == mshr[m].count) begin
          mshr_rsp_busy = 1'b0;
          if (mshr[m].probe_after) begin
            ask_probe(PROBER_MSHR, mshr[m].addr, mshr[m].way, chance(50
                      ) ? PROBE_DOWNGRADE : PROBE_INVALIDATE, 1'b1);
            mshr[m].probing = 1'b1;
          end else begin
            mshr[m].valid = 1'b0;
            mshr[m].freed = cycle;
          end
        end
      end
    end

    for (int i = 0; i < Mshrs; i++) begin
      if (mshr[i].valid && !mshr[i].installed && !mshr[i].probe_first) begin
        if (mshr[i].delay > 0) mshr[i].delay--;
        if (mshr[i].delay == 0 && !(mshr[i].has_victim && !victim_ready_for_fill(
                mshr[i].victim, mshr[i].addr
            ))) begin
          any_unique = mshr[i].kind == ALLOC_GETM;
          for (int k = 0; k < mshr[i].count; k++) begin
            if (mshr[i].kinds[k] != CORE_READ_SHARED) any_unique = 1'b1;
          end
          state = '0;
          if (any_unique || chance(50)) begin
            state.tokens = 16;
            state.prio   = 1'b1;
          end else begin
            state.tokens = token_count_t'(1 + rnd(15));
            state.prio   = chance(50);
          end
          state.l1_present = 1'b1;
          for (int k = 0; k < mshr[i].count; k++) begin
            if (mshr[i].kinds[k] != CORE_READ_SHARED ||
                (CFG.EXCLUSIVE_GRANT && state.tokens == 16)) begin
              mshr[i].grants[k] = GRANT_UNIQUE;
              state.l1_unique   = 1'b1;
            end else begin
              mshr[i].grants[k] = GRANT_SHARED;
            end
          end
          mshr[i].data = mshr[i].data_in_array ? data_mem[set_of(mshr[i].addr)][mshr[i].way] :
              golden_of(mshr[i].addr);
          install_line(mshr[i].addr, int'(mshr[i].way), state, mshr[i].data);
          mshr[i].installed = 1'b1;
        end
      end
    end

    if (!mshr_rsp_busy) begin
      for (int i = Mshrs - 1; i >= 0; i--) begin
        if (mshr[i].valid && mshr[i].installed && mshr[i].sent == 0 && mshr[i].beat == 0 &&
            !mshr[i].probing) begin
          mshr_rsp_entry = i;
          mshr_rsp_busy  = 1'b1;
        end
      end
    end

    // Drive the response and the views
    mshr_rsp_valid_i <= 1'b0;
    if (mshr_rsp_busy && !chance(stall_mshr_rsp)) begin
      m = int'(mshr_rsp_entry);
      mshr_rsp_valid_i <= 1'b1;
      mshr_rsp_addr_i <= mshr[m].addr;
      mshr_rsp_i.id <= mshr[m].ids[mshr[m].sent];
      mshr_rsp_i.grant <= mshr[m].grants[mshr[m].sent];
      mshr_rsp_i.has_data <= 1'b1;
      mshr_rsp_i.last <= (mshr[m].beat == 1);
      mshr_rsp_i.data <= mshr[m].data[mshr[m].beat*BeatBits+:BeatBits];
    end
    for (int i = 0; i < Mshrs; i++) begin
      mshr_view_i[i].valid <= mshr[i].valid;
      mshr_view_i[i].outstanding <= mshr[i].valid;
      mshr_view_i[i].addr <= mshr[i].addr;
      mshr_view_i[i].way <= mshr[i].way;
      unique case (mshr[i].kind)
        ALLOC_GETS: mshr_view_i[i].kind <= REQ_GETS;
        ALLOC_GETM: mshr_view_i[i].kind <= REQ_GETM;
        default: mshr_view_i[i].kind <= REQ_COLLECT;
      endcase
      mshr_view_i[i].take_all <= 1'b0;
      mshr_view_i[i].take_prio <= 1'b0;
      mshr_view_i[i].take_copy <= 1'b0;
      mshr_view_i[i].mergeable <= mshr_mergeable(i);
      mshr_view_i[i].full <= mshr[i].valid && mshr[i].kind != ALLOC_COLLECT &&
          mshr[i].count >= Merges;
      mshr_unique_i[i] <= mshr[i].valid && mshr[i].unique_l1;
    end
  endtask

  // A dropped writeback clears the L1 copy in the MSHR of its line, which
  // writes it into the tags with its fill, modelled here. The clear counts
  // from the writeback's first beat until the L1's next response for the
  // line, so it must reach the MSHR before the MSHR answers again, and not at
  // all when a response was already on its way at that beat.
  int unsigned mshr_clears = 0;

  function automatic bit mshr_probe_pending(line_addr_t addr);
    for (int i = 0; i < prober_queue[PROBER_MSHR].size(); i++) begin
      if (prober_queue[PROBER_MSHR][i].req.addr == addr) return 1'b1;
    end
    for (int i = 0; i < prober_wait[PROBER_MSHR].size(); i++) begin
      if (prober_wait[PROBER_MSHR][i].req.addr == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic mshr_lost_model();
    int way;
    line_addr_t addr;
    for (int m = 0; m < Mshrs; m++) begin
      if (!mshr_lost_o[m]) continue;
      if (!mshr_view_i[m].valid || !mshr[m].valid || mshr[m].kind == ALLOC_COLLECT) begin
        fail($sformatf("L1 copy cleared in MSHR %0d, which answers no L1", m));
        continue;
      end
      addr = mshr[m].addr;
      if (mshr[m].unique_l1 && !mshr_probe_pending(addr)) begin
        fail($sformatf("L1 copy of line %h cleared while unique", addr));
      end
      if (!wb_first_beat.exists(addr)) begin
        fail($sformatf("L1 copy of line %h cleared in MSHR %0d with no writeback", addr, m));
      end else if (wb_answered[addr]) begin
        fail($sformatf(
             "L1 copy of line %h cleared although a response was on its way at its writeback", addr
             ));
      end else if (mshr[m].answered > wb_first_beat[addr] && mshr[m].answered < cycle) begin
        fail($sformatf(
             "L1 copy of line %h cleared in MSHR %0d after it answered the L1 again", addr, m));
      end
      mshr_clears++;
      // the model writes the L1 bits of its answers with the fill
      if (mshr[m].granted || mshr[m].installed) continue;
      way = int'(mshr[m].way);
      if (tag_mem[set_of(addr)][way].addr == addr) begin
        tag_mem[set_of(addr)][way].state.l1_present = 1'b0;
        tag_mem[set_of(addr)][way].state.l1_unique  = 1'b0;
      end
    end
  endtask

  function automatic bit victim_ready_for_fill(victim_idx_t idx, line_addr_t addr);
    victim_ready_for_fill = !victim_model[idx].valid || victim_model[idx].prepared ||
        victim_model[idx].addr == addr;
  endfunction

  // ---------------------------------------------------------------------------
  // Evict unit model
  // ---------------------------------------------------------------------------
  task automatic evict_model(bit victim_fire);
    int v;
    if (victim_fire) begin
      v = -1;
      for (int i = Victims - 1; i >= 0; i--) if (!victim_model[i].valid) v = i;
      if (v < 0) begin
        fail("victim taken with no evict entry free");
      end else begin
        if (v != int'(alloc_o.victim)) fail("allocation names the wrong evict entry");
        victim_model[v].valid = 1'b1;
        victim_model[v].addr = victim_o.addr;
        victim_model[v].way = victim_o.way;
        victim_model[v].state = victim_o.state;
        victim_model[v].step = 0;
        victim_model[v].delay = 1 + rnd(3);
        victim_model[v].probe_asked = 1'b0;
        victim_model[v].probe_done = 1'b0;
        victim_model[v].prepared = 1'b0;
      end
    end
    for (int i = 0; i < Victims; i++) begin
      if (!victim_model[i].valid || (victim_fire && i == v)) continue;
      if (victim_model[i].delay > 0) begin
        victim_model[i].delay--;
        continue;
      end
      case (victim_model[i].step)
        0: begin
          tag_mem[set_of(victim_model[i].addr)][victim_model[i].way].state.tokens = '0;
          tag_mem[set_of(victim_model[i].addr)][victim_model[i].way].state.prio = 1'b0;
          victim_model[i].step = 1;
          if (victim_model[i].state.l1_present) begin
            ask_probe(PROBER_EVICT, victim_model[i].addr, victim_model[i].way, PROBE_INVALIDATE,
                      1'b0);
            victim_model[i].probe_asked = 1'b1;
          end
        end
        1: begin
          if (!victim_model[i].probe_asked || victim_model[i].probe_done) begin
            if (data_mem[set_of(
                    victim_model[i].addr
                )][victim_model[i].way] != golden_of(
                    victim_model[i].addr
                )) begin
              fail($sformatf("victim %h captured with stale data", victim_model[i].addr));
            end
            victim_model[i].prepared = 1'b1;
            victim_model[i].step = 2;
            victim_model[i].delay = rnd(6);
          end
        end
        default: begin
          victim_model[i].valid = 1'b0;
        end
      endcase
    end
    for (int i = 0; i < Victims; i++) begin
      victim_view_i[i].valid <= victim_model[i].valid;
      victim_view_i[i].unsent <= victim_model[i].valid;
      victim_view_i[i].prepared <= victim_model[i].prepared;
      victim_view_i[i].addr <= victim_model[i].addr;
      victim_view_i[i].way <= victim_model[i].way;
      victim_view_i[i].state <= victim_model[i].state;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Probers: ask, then match each done pulse to its probe by tag
  // ---------------------------------------------------------------------------
  task automatic prober_model();
    prober_item_t item;
    probe_answer_t answer;
    l1_probe_t logged;
    tag_way_t entry;
    int found;
    for (int p = 0; p < Probers; p++) begin
      if (probe_req_valid_i[p] && probe_req_ready_o[p]) begin
        item = prober_queue[p].pop_front();
        prober_wait[p].push_back(item);
        issue_order.push_back(item);
      end
      if (probe_done_o[p].valid) begin
        found = -1;
        for (int i = prober_wait[p].size() - 1; i >= 0; i--) begin
          if (prober_wait[p][i].req.tag == probe_done_o[p].tag) found = i;
        end
        if (found < 0) begin
          fail($sformatf(
               "done pulse for prober %0d tag %0d with nothing asked", p, probe_done_o[p].tag));
          continue;
        end
        item = prober_wait[p][found];
        for (int i = 0; i < found; i++) begin
          if (prober_wait[p][i].req.addr == item.req.addr) begin
            fail($sformatf(
                 "probe of line %h done ahead of an older probe of its line", item.req.addr));
          end
        end
        if (found != 0) dones_passed[p]++;
        prober_wait[p].delete(found);
        logged = find_answer(item.req.addr);
        if (logged.probe.addr != item.req.addr) begin
          fail("done pulse before the L1 answered");
        end else begin
          answer = logged.answer;
          if (probe_done_o[p].dirty != answer.dirty && !(probe_done_o[p].dirty && wb_seen(
                  item.req.addr
              ))) begin
            fail($sformatf(
                 "probe of line %h done with dirty %0d, L1 said %0d",
                 item.req.addr,
                 probe_done_o[p].dirty,
                 answer.dirty
                 ));
          end
          if (answer.had_copy && !probe_done_o[p].had_copy) fail("done pulse lost had_copy");
          if (probe_done_o[p].dirty && !answer.dirty) claim_writeback(item.req, p);
          entry = tag_mem[set_of(item.req.addr)][item.req.way];
          if (snoop_prober(p)) begin
            snoop_dones++;
            if (cycle != logged.last_cycle + 1) begin
              fail($sformatf(
                   "snoop probe of line %h done %0d cycles after the L1's last beat",
                   item.req.addr,
                   cycle - logged.last_cycle
                   ));
            end
            if (answer.dirty && !logged.broken && entry.addr == item.req.addr && forwarded_line(
                    item.req
                ) != answer.data) begin
              fail($sformatf(
                   "dirty probe data of line %h neither in the array nor forwarded", item.req.addr
                   ));
            end
            if (entry.addr == item.req.addr) begin
              snoop_bits_due.push_back('{req: item.req, due: cycle + SnoopBitsCycles});
            end
          end else if (p == int'(PROBER_MSHR) && entry.addr == item.req.addr) begin
            // the MSHR writes the L1 bits with its fill, modelled here
            if (mshr_of(item.req.addr) >= 0) begin
              mshr[mshr_of(item.req.addr)].unique_l1 = 1'b0;
              mshr[mshr_of(item.req.addr)].granted = 1'b0;
            end
            entry.state.l1_unique = 1'b0;
            if (item.req.kind == PROBE_INVALIDATE || !probe_done_o[p].had_copy) begin
              entry.state.l1_present = 1'b0;
            end
            if (probe_done_o[p].dirty) entry.state.dirty = 1'b1;
            tag_mem[set_of(item.req.addr)][item.req.way] = entry;
          end
          if (!snoop_prober(p) && l1_bits_left(item.req)) begin
            fail("L1 bits not cleared by the time of the done pulse");
          end
          // After a broken answer the line's data is undefined
          if (!snoop_prober(
                  p
              ) && answer.dirty && !logged.broken && entry.addr == item.req.addr && data_mem[set_of(
                  item.req.addr
              )][item.req.way] != answer.data) begin
            fail("dirty probe data not in the array by the done pulse");
          end
        end
        probes_done++;
        if (p == int'(PROBER_EVICT) && victim_of(item.req.addr) >= 0) begin
          victim_model[victim_of(item.req.addr)].probe_done = 1'b1;
        end
        if (p == int'(PROBER_MSHR) && mshr_of(item.req.addr) >= 0) begin
          if (mshr[mshr_of(item.req.addr)].probe_first) begin
            mshr[mshr_of(item.req.addr)].probe_first = 1'b0;
          end else begin
            mshr[mshr_of(item.req.addr)].freed = cycle;
            mshr[mshr_of(item.req.addr)].valid = 1'b0;
          end
        end
        if (item.done_leave && item.req.kind == PROBE_INVALIDATE && tag_mem[set_of(
                item.req.addr
            )][item.req.way].addr == item.req.addr) begin
          tag_mem[set_of(item.req.addr)][item.req.way].state.tokens = '0;
          tag_mem[set_of(item.req.addr)][item.req.way].state.prio   = 1'b0;
        end
      end
    end
  endtask

  // L1 bits that a snoop engine's probe still has to clear
  function automatic bit l1_bits_left(probe_req_t req);
    tag_way_t entry;
    entry = tag_mem[set_of(req.addr)][req.way];
    return entry.addr == req.addr && (entry.state.l1_unique ||
        (req.kind == PROBE_INVALIDATE && entry.state.l1_present));
  endfunction

  task automatic check_snoop_bits();
    for (int i = snoop_bits_due.size() - 1; i >= 0; i--) begin
      if (!l1_bits_left(snoop_bits_due[i].req)) begin
        snoop_bits_due.delete(i);
      end else if (cycle > snoop_bits_due[i].due) begin
        fail($sformatf(
             "L1 bits of line %h not cleared %0d cycles after the snoop's done pulse",
             snoop_bits_due[i].req.addr,
             SnoopBitsCycles
             ));
        snoop_bits_due.delete(i);
      end
    end
  endtask

  function automatic bit snoop_prober(int p);
    return p == int'(PROBER_SNOOP0) || p == int'(PROBER_SNOOP1);
  endfunction

  // The line a snoop read sees now: the array with a waiting probe beat laid over
  function automatic line_data_t forwarded_line(probe_req_t req);
    line_data_t line;
    line = data_mem[set_of(req.addr)][req.way];
    if (forward_valid_o && forward_o.addr == req.addr && forward_o.way == req.way) begin
      line[forward_o.beat*BeatBits+:BeatBits] = forward_o.data;
    end
    return line;
  endfunction
  // The snoop engines show the lines of the probes they still hold as group
  // bits, from the second cycle after the decision, which is stage 3
  queued_lines_t [MaxRings-1:0] probing_history[2];

  task automatic drive_probers();
    queued_lines_t [MaxRings-1:0] probing_now;
    probing_now = '0;
    for (int p = 0; p < Probers; p++) begin
      if (prober_queue[p].size() != 0 && !prober_queue[p][0].named) begin
        prober_queue[p][0].req.tag = free_tag(p);
        prober_queue[p][0].named = 1'b1;
      end
      probe_req_valid_i[p] <= prober_queue[p].size() != 0;
      if (prober_queue[p].size() != 0) probe_req_i[p] <= prober_queue[p][0].req;
    end
    for (int r = 0; r < MaxRings; r++) begin
      for (int i = 0; i < prober_queue[PROBER_SNOOP0+r].size(); i++) begin
        probing_now[r][queued_group(prober_queue[PROBER_SNOOP0+r][i].req.addr)] = 1'b1;
      end
    end
    probing_i <= probing_history[1];
    probing_history[1] = probing_history[0];
    probing_history[0] = probing_now;
  endtask

  // A writeback that a probe reported as dirty: its data must be in the array
  task automatic claim_writeback(probe_req_t req, int prober);
    int found;
    found = -1;
    for (int i = 0; i < wb_records.size(); i++) begin
      if (wb_records[i].addr == req.addr) found = i;
    end
    if (found < 0) return;
    if (data_mem[set_of(req.addr)][req.way] != wb_records[found].data) begin
      fail("probe reported a writeback as dirty before its data reached the array");
    end
    if (req.kind == PROBE_INVALIDATE || prober == int'(PROBER_MSHR)) begin
      wb_records.delete(found);
      writebacks_kept++;
    end
  endtask

  function automatic l1_probe_t find_answer(line_addr_t addr);
    l1_probe_t none;
    for (int i = 0; i < answer_log_any.size(); i++) begin
      if (answer_log_any[i].probe.addr == addr) begin
        none = answer_log_any[i];
        answer_log_any.delete(i);
        return none;
      end
    end
    none.probe.addr = ~addr;
    return none;
  endfunction


  // A snoop's probe of the line, asked for and not yet done
  function automatic bit probe_pending(line_addr_t addr);
    for (int p = PROBER_SNOOP0; p <= PROBER_SNOOP1; p++) begin
      for (int i = 0; i < prober_queue[p].size(); i++) begin
        if (prober_queue[p][i].req.addr == addr) return 1'b1;
      end
      for (int i = 0; i < prober_wait[p].size(); i++) begin
        if (prober_wait[p][i].req.addr == addr) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit wb_seen(line_addr_t addr);
    return wb_seen_line.exists(addr);
  endfunction

  // ---------------------------------------------------------------------------
  // Snoop model: a request passes stages 0 to 3 and changes tokens at stage 1
  // ---------------------------------------------------------------------------
  task automatic snoop_model();
    line_addr_t addr;
    int way;
    tag_way_t entry;
    int ring;
    for (int r = 0; r < MaxRings; r++) begin
      for (int s = SnoopStages - 1; s > 0; s--) snoop_pipe[r][s] = snoop_pipe[r][s-1];
      snoop_pipe[r][0].valid = 1'b0;
    end

    // Stage 1 decision on the line as the tags hold it now
    for (int r = 0; r < MaxRings; r++) begin
      if (!snoop_pipe[r][1].valid) continue;
      addr = snoop_pipe[r][1].addr;
      way  = find_present(addr);
      if (way < 0 || mshr_of(addr) >= 0 || victim_of(addr) >= 0) continue;
      entry = tag_mem[set_of(addr)][way];
      if (trace)
        $display(
            "%0d snoop line %h getm %0d state %p", cycle, addr, snoop_pipe[r][1].getm, entry.state
        );
      if (snoop_pipe[r][1].getm || (entry.state.prio && entry.state.tokens == 1)) begin
        if (entry.state.prio) begin
          entry.state.tokens  = '0;
          leaving_delay[addr] = 3 + int'(rnd(8));
        end else begin
          entry.state.tokens = '0;
        end
        if (entry.state.l1_present) begin
          ask_probe(r == 0 ? PROBER_SNOOP0 : PROBER_SNOOP1, addr, way_idx_t'(way), PROBE_INVALIDATE,
                    1'b0);
        end
      end else if (entry.state.prio) begin
        entry.state.tokens--;
        if (entry.state.l1_unique) begin
          ask_probe(r == 0 ? PROBER_SNOOP0 : PROBER_SNOOP1, addr, way_idx_t'(way), PROBE_DOWNGRADE,
                    1'b0);
        end
      end
      tag_mem[set_of(addr)][way] = entry;
    end

    // Leaving ways become invalid once their data has gone
    foreach (leaving_delay[line]) begin
      if (leaving_delay[line] > 0) begin
        leaving_delay[line]--;
      end else begin
        for (int w = 0; w < Ways; w++) begin
          if (tag_mem[set_of(
                  line
              )][w].addr == line && tag_mem[set_of(
                  line
              )][w].state.tokens == 0) begin
            tag_mem[set_of(line)][w].state.prio = 1'b0;
          end
        end
        leaving_delay.delete(line);
      end
    end

    // New snoop
    if (rate_snoop != 0 && chance(rate_snoop)) begin
      addr = random_pool_line();
      ring = int'(line_ring(CFG, addr));
      if (find_present(
              addr
          ) >= 0 && !snoop_on(
              addr
          ) && mshr_of(
              addr
          ) < 0 && victim_of(
              addr
          ) < 0) begin
        snoop_pipe[ring][0].valid = 1'b1;
        snoop_pipe[ring][0].addr  = addr;
        snoop_pipe[ring][0].getm  = chance(50);
      end
    end

    for (int r = 0; r < MaxRings; r++) begin
      for (int s = 0; s < SnoopStages; s++) begin
        if (forced_busy[r][s].valid) begin
          busy_i[r][s] <= forced_busy[r][s];
        end else begin
          busy_i[r][s].valid <= snoop_pipe[r][s].valid;
          busy_i[r][s].addr  <= snoop_pipe[r][s].addr;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Ready and grant stalls for the next cycle
  // ---------------------------------------------------------------------------
  task automatic drive_stalls();
    bit any_free;
    tag_rd_ready_i <= !chance(stall_tag_read);
    tag_upd_ready_i <= !chance(stall_tag_write);
    gnt_allow <= !chance(stall_grant);
    beat_ready_i <= !chance(stall_beat);
    core_rsp_ready_i <= !hold_rsp && !chance(stall_rsp);
    merge_ready_i <= !chance(stall_merge);
    any_free = 1'b0;
    for (int m = 0; m < Mshrs; m++) if (!mshr[m].valid) any_free = 1'b1;
    alloc_ready_i <= any_free && !chance(stall_alloc);
    any_free = 1'b0;
    for (int v = 0; v < Victims; v++) if (!victim_model[v].valid) any_free = 1'b1;
    victim_ready_i <= any_free && !chance(stall_victim);
  endtask

  // ---------------------------------------------------------------------------
  // Directed helpers
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk_i);
  endtask

  task automatic send_request(core_req_kind_e kind, line_addr_t addr);
    core_req_t request;
    request.id   = '0;
    request.kind = kind;
    request.addr = addr;
    pending_reqs.push_back(request);
  endtask

  function automatic bit quiet();
    bit idle;
    idle = pending_reqs.size() == 0 && !req_shown_valid && !wb_active && l1_probes.size() == 0 &&
        wb_records.size() == 0;
    for (int i = 0; i < MaxIds; i++) if (requests[i].valid) idle = 1'b0;
    for (int p = 0; p < Probers; p++) begin
      if (prober_queue[p].size() != 0 || prober_wait[p].size() != 0) idle = 1'b0;
    end
    for (int m = 0; m < Mshrs; m++) if (mshr[m].valid) idle = 1'b0;
    return idle;
  endfunction

  task automatic dump_state();
    $display("dut probe head %0d answer %0d issue %0d shown %0d entry %0d conflict %b",
             dut.u_probe.head_q, dut.u_probe.answer_q, dut.u_probe.issue_q, dut.u_probe.shown_q,
             dut.u_probe.shown_idx_q, dut.u_probe.conflict_i);
    for (int i = 0; i < 4; i++) begin
      $display("dut probe entry %0d valid %0d waiting %0d asked %0d line %h answered %0d", i,
               dut.u_probe.valid_q[i], dut.u_probe.waiting_q[i], dut.u_probe.asked_q[i],
               dut.u_probe.entry_q[i].addr, dut.u_probe.entry_q[i].answered);
    end
    for (int i = 0; i < 2; i++) begin
      $display("dut wb entry %0d %p", i, dut.u_wb.entry_q[i]);
    end
    $display("dut wb head %0d tail %0d lookup busy %0d upd %0d", dut.u_wb.head_q, dut.u_wb.tail_q,
             dut.u_wb.lookup_busy_q, dut.u_wb.upd_valid_o);
    $display("pending %0d shown %0d wb_active %0d l1_probes %0d wb_records %0d",
             pending_reqs.size(), req_shown_valid, wb_active, l1_probes.size(), wb_records.size());
    for (int i = 0; i < MaxIds; i++) begin
      if (requests[i].valid) begin
        $display("request id %0d line %h kind %0d committed %0d hit %0d beats %0d accepted %0d", i,
                 requests[i].addr, requests[i].kind, requests[i].committed, requests[i].is_hit,
                 requests[i].beats, requests[i].accepted);
      end
    end
    for (int p = 0; p < Probers; p++) begin
      $display("prober %0d queue %0d waiting %0d", p, prober_queue[p].size(),
               prober_wait[p].size());
    end
    for (int m = 0; m < Mshrs; m++) begin
      if (mshr[m].valid) begin
        $display("mshr %0d line %h installed %0d sent %0d count %0d victim %0d/%0d", m,
                 mshr[m].addr, mshr[m].installed, mshr[m].sent, mshr[m].count, mshr[m].has_victim,
                 mshr[m].victim);
      end
    end
    for (int i = 0; i < wb_records.size(); i++) begin
      $display("wb record line %h", wb_records[i].addr);
    end
    for (int v = 0; v < Victims; v++) begin
      if (victim_model[v].valid) begin
        $display("victim %0d line %h step %0d delay %0d probe %0d/%0d prepared %0d", v,
                 victim_model[v].addr, victim_model[v].step, victim_model[v].delay,
                 victim_model[v].probe_asked, victim_model[v].probe_done, victim_model[v].prepared);
      end
    end
  endtask

  task automatic wait_quiet(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!quiet()) begin
      @(posedge clk_i);
      waited++;
      if (waited > limit) begin
        dump_state();
        fail("traffic did not drain");
        return;
      end
    end
    wait_cycles(4);
  endtask

  // L1 holds a line as the tags say
  task automatic give_l1(line_addr_t addr, l1_state_e state, bit dirty, line_data_t data);
    l1_line_t line;
    line.state = state;
    line.dirty = dirty;
    line.data = data;
    line.outstanding = 0;
    l1[addr] = line;
  endtask

  function automatic line_state_t make_state(int tokens, bit prio, bit l1_present, bit l1_unique);
    line_state_t state;
    state = '0;
    state.tokens = token_count_t'(tokens);
    state.prio = prio;
    state.l1_present = l1_present;
    state.l1_unique = l1_unique;
    return state;
  endfunction

  // The models are cleared one edge later, once the cycle process sees the
  // reset, so no half-cleared model meets a live DUT
  task automatic reset_dut(int unsigned walk);
    rst_ni   <= 1'b0;
    active_i <= 1'b0;
    @(posedge clk_i);
    core_req_valid_i <= 1'b0;
    core_wb_valid_i <= 1'b0;
    probe_rsp_valid_i <= 1'b0;
    mshr_rsp_valid_i <= 1'b0;
    probe_req_valid_i <= '0;
    busy_i <= '0;
    probing_i <= '0;
    probing_history[0] = '0;
    probing_history[1] = '0;
    mshr_view_i <= '0;
    mshr_unique_i <= '0;
    victim_view_i <= '0;
    req_shown_valid = 1'b0;
    mshr_rsp_busy   = 1'b0;
    mshr_rsp_entry  = 0;
    for (int i = 0; i < DataReadLatency; i++) read_pipe_valid[i] = 1'b0;
    answer_log_any.delete();
    wb_seen_line.delete();
    wb_drop_line.delete();
    reset_models();
    wait_cycles(3);
    rst_ni <= 1'b1;
    wait_cycles(walk);
    active_i <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_hit_kinds();
    line_addr_t a;
    line_addr_t b;
    line_addr_t c;
    line_addr_t d;
    line_addr_t e;
    exact_latency = 1'b1;
    a = pool_line(1, 0);
    b = pool_line(1, 1);
    c = pool_line(2, 0);
    d = pool_line(3, 0);
    e = pool_line(3, 1);
    install_line(a, 2, make_state(3, 1'b0, 1'b0, 1'b0), golden_of(a));
    install_line(b, 5, make_state(16, 1'b1, 1'b0, 1'b0), golden_of(b));
    install_line(c, 0, make_state(16, 1'b1, 1'b0, 1'b0), golden_of(c));
    install_line(d, 7, make_state(16, 1'b1, 1'b1, 1'b0), golden_of(d));
    install_line(e, 1, make_state(16, 1'b1, 1'b0, 1'b0), golden_of(e));
    give_l1(d, L1_SHARED, 1'b0, golden_of(d));
    // The upgrade of e finds L1-present clear: a probe has taken the L1's copy
    give_l1(e, L1_INVALID, 1'b0, golden_of(e));
    send_request(CORE_READ_SHARED, a);
    wait_quiet(200);
    send_request(CORE_READ_SHARED, b);
    wait_quiet(200);
    send_request(CORE_READ_UNIQUE, c);
    wait_quiet(200);
    send_request(CORE_UPGRADE, d);
    wait_quiet(200);
    send_request(CORE_UPGRADE, e);
    wait_quiet(200);
    if (tag_mem[set_of(
            a
        )][2].state.l1_present != 1'b1 || tag_mem[set_of(
            a
        )][2].state.l1_unique) begin
      fail("shared hit left the wrong L1 bits");
    end
    if (!tag_mem[set_of(b)][5].state.l1_unique) fail("exclusive grant did not set L1-unique");
    if (!tag_mem[set_of(c)][0].state.l1_unique) fail("unique hit did not set L1-unique");
    if (!mru_mem[set_of(a)][2] || !mru_mem[set_of(c)][0]) fail("hits did not touch MRU bits");
    if (l1_of(
            a
        ).state != L1_SHARED || l1_of(
            b
        ).state != L1_UNIQUE || l1_of(
            d
        ).state != L1_UNIQUE || l1_of(
            e
        ).state != L1_UNIQUE) begin
      fail("L1 did not end with the granted states");
    end
    if (hits != 5) fail($sformatf("%0d hits, expected 5", hits));
  endtask

  task automatic test_miss_alloc();
    line_addr_t lines[Ways];
    line_addr_t fresh;
    line_addr_t partial;
    for (int w = 0; w < Ways; w++) begin
      lines[w] = pool_line(2, w);
      if (w != 6) install_line(lines[w], w, make_state(2, 1'b0, 1'b0, 1'b0), golden_of(lines[w]));
    end
    install_line(pool_line(2, 9), 6, make_state(0, 1'b1, 1'b0, 1'b0), '0);
    mru_mem[2] = 8'b0000_0011;
    mshr_delay_min = 40;
    mshr_delay_span = 1;

    // Leaving way 6 is skipped; no invalid way, so the first way with MRU clear (2)
    fresh = pool_line(2, 20);
    send_request(CORE_READ_SHARED, fresh);
    wait_cycles(20);
    if (allocs != 1 || victims != 1) fail("miss did not allocate with a victim");
    if (mshr_of(fresh) < 0 || mshr[mshr_of(fresh)].way != 2) fail("miss did not choose way 2");

    // Way 2 is now reserved by the MSHR, the next miss takes way 3
    send_request(CORE_READ_UNIQUE, pool_line(2, 21));
    wait_cycles(20);
    if (mshr_of(pool_line(2, 21)) < 0 || mshr[mshr_of(pool_line(2, 21))].way != 3) begin
      fail("second miss did not skip the reserved way");
    end

    // A present line with too few tokens upgrades in place
    partial = pool_line(3, 0);
    install_line(partial, 4, make_state(5, 1'b1, 1'b0, 1'b0), golden_of(partial));
    send_request(CORE_READ_UNIQUE, partial);
    wait_cycles(20);
    if (mshr_of(
            partial
        ) < 0 || mshr[mshr_of(
            partial
        )].way != 4 || !mshr[mshr_of(
            partial
        )].data_in_array || mshr[mshr_of(
            partial
        )].kind != ALLOC_GETM) begin
      fail("read-unique of a partly held line did not allocate GETM in place");
    end

    // An empty set takes its lowest invalid way without a victim
    send_request(CORE_READ_SHARED, pool_line(1, 4));
    wait_cycles(20);
    if (mshr_of(pool_line(1, 4)) < 0 || mshr[mshr_of(pool_line(1, 4))].way != 0) begin
      fail("miss into an empty set did not take way 0");
    end
    if (victims != 2) fail("victim count wrong after the invalid-way miss");
    wait_quiet(1000);
  endtask

  task automatic test_merge();
    line_addr_t a;
    rate_store = 0;
    a = pool_line(0, 3);
    mshr_delay_min = 60;
    mshr_delay_span = 1;
    send_request(CORE_READ_SHARED, a);
    send_request(CORE_READ_SHARED, a);
    wait_quiet(1000);
    if (allocs != 1 || merges != 1) fail($sformatf("%0d allocations, %0d merges", allocs, merges));

    // A line whose MSHR takes no merges waits until the MSHR is gone. The L1
    // then holds the line unique, so the read gets an MSHR that probes first.
    mshr_merge_allowed = 1'b0;
    a = pool_line(1, 3);
    send_request(CORE_READ_UNIQUE, a);
    send_request(CORE_READ_SHARED, a);
    wait_quiet(1000);
    if (allocs != 3 || merges != 1 || hits != 0) begin
      fail($sformatf("held request: %0d allocations, %0d merges, %0d hits", allocs, merges, hits));
    end
  endtask

  task automatic test_replay_busy();
    line_addr_t a;
    line_addr_t victim_line;
    longint unsigned start;
    exact_latency = 1'b0;
    a = pool_line(1, 0);
    install_line(a, 3, make_state(4, 1'b0, 1'b0, 1'b0), golden_of(a));

    // The line stays busy for 40 cycles: no commit until it clears
    forced_busy[0][2] = '{valid: 1'b1, addr: a};
    start = cycle;
    send_request(CORE_READ_SHARED, a);
    wait_cycles(40);
    if (hits != 0) fail("hit committed while its line was busy");
    forced_busy[0][2] = '0;
    wait_quiet(400);
    if (hits != 1 || last_hit_cycle < start + 40) fail("busy-line hit did not complete after");

    // The victim line busy: the miss waits
    for (int w = 0; w < Ways; w++) begin
      install_line(pool_line(2, w), w, make_state(1, 1'b0, 1'b0, 1'b0), golden_of(pool_line(2, w)));
    end
    mru_mem[2] = 8'b1111_1110;
    victim_line = pool_line(2, 0);
    forced_busy[1][0] = '{valid: 1'b1, addr: victim_line};
    send_request(CORE_READ_SHARED, pool_line(2, 30));
    wait_cycles(30);
    if (allocs != 0) fail("miss allocated while its victim line was busy");
    forced_busy[1][0] = '0;
    wait_quiet(1000);
    if (allocs != 1 || victims != 1) fail("miss with a busy victim never allocated");
  endtask

  task automatic test_replay_grant();
    line_addr_t a;
    a = pool_line(0, 0);
    install_line(a, 6, make_state(9, 1'b0, 1'b0, 1'b0), golden_of(a));
    stall_grant = 100;
    send_request(CORE_READ_SHARED, a);
    wait_cycles(30);
    if (hits != 0) fail("hit committed without a data grant");
    stall_grant = 0;
    wait_quiet(200);
    if (hits != 1) fail("hit never completed after the grant came");
    stall_grant = 60;
    rate_req = 0;
    for (int i = 0; i < 6; i++) begin
      install_line(pool_line(1, i), i, make_state(16, 1'b1, 1'b0, 1'b0), golden_of(pool_line(1, i)
                   ));
      send_request(CORE_READ_SHARED, pool_line(1, i));
    end
    wait_quiet(2000);
    if (hits != 7) fail($sformatf("%0d hits after grant refusals, expected 7", hits));
  endtask

  task automatic test_writeback();
    line_addr_t a;
    line_addr_t b;
    line_data_t value;
    a = pool_line(1, 2);
    b = pool_line(2, 2);
    value = random_line();
    install_line(a, 4, make_state(16, 1'b1, 1'b1, 1'b1), golden_of(a));
    give_l1(a, L1_UNIQUE, 1'b1, value);
    golden[a]  = value;
    stall_beat = 50;
    start_writeback(a);
    wait_quiet(200);
    if (data_mem[set_of(a)][4] != value) fail("writeback data not in the array");
    if (tag_mem[set_of(a)][4].state.l1_present || !tag_mem[set_of(a)][4].state.dirty) begin
      fail("writeback did not clear L1-present and set dirty");
    end
    if (writebacks_kept != 1) fail("writeback not completed");

    // L1-present already clear: the writeback is dropped
    install_line(b, 1, make_state(16, 1'b1, 1'b0, 1'b0), golden_of(b));
    give_l1(b, L1_UNIQUE, 1'b1, random_line());
    start_writeback(b);
    wait_quiet(200);
    if (data_mem[set_of(b)][1] != golden_of(b)) fail("dropped writeback reached the array");
    if (writebacks_dropped != 1 || beat_writes_to(b) != 0) fail("writeback was not dropped");
  endtask

  int unsigned beat_count[line_addr_t];

  always @(posedge clk_i) begin
    if (rst_ni && beat_valid_o && beat_ready_i) begin
      beat_count[beat_o.addr] = beat_writes_to(beat_o.addr) + 1;
    end
  end

  function automatic int unsigned beat_writes_to(line_addr_t addr);
    return beat_count.exists(addr) ? beat_count[addr] : 0;
  endfunction

  // The L1's writeback of a line arrives after the back-invalidation that
  // collected it, while the line's COLLECT is still in the MSHR file and its
  // old way already holds another line. The writeback must be dropped: the
  // COLLECT never gave the L1 a copy, and its way is not the line's any more.
  task automatic test_wb_after_collect();
    line_addr_t a;
    line_addr_t b;
    line_data_t stored;
    int unsigned done_before;
    int unsigned beats_before;
    int unsigned waited;
    int m;
    a = pool_line(5, 1);
    b = pool_line(5, 2);
    stored = random_line();
    install_line(a, 3, make_state(9, 1'b1, 1'b1, 1'b1), golden_of(a));
    give_l1(a, L1_UNIQUE, 1'b1, stored);
    golden[a] = stored;

    // The L1 evicts the line and its writeback waits in the L1
    wb_hold = 1'b1;
    start_writeback(a);

    // The L2 evicts it too: tokens leave the tags, the L1 answers from its buffer
    tag_mem[set_of(a)][3].state.tokens = '0;
    tag_mem[set_of(a)][3].state.prio = 1'b0;
    done_before = probes_done;
    ask_probe(PROBER_EVICT, a, 3, PROBE_INVALIDATE, 1'b0);
    waited = 0;
    while (probes_done == done_before && waited < 200) begin
      @(posedge clk_i);
      waited++;
    end
    if (data_mem[set_of(a)][3] != stored) fail("back-invalidation did not bring the dirty line");

    // The COLLECT keeps the old way, which another line fills
    m = -1;
    for (int i = Mshrs - 1; i >= 0; i--) if (!mshr[i].valid) m = i;
    mshr[m].valid = 1'b1;
    mshr[m].addr = a;
    mshr[m].way = 3;
    mshr[m].kind = ALLOC_COLLECT;
    mshr[m].data_in_array = 1'b0;
    mshr[m].has_victim = 1'b0;
    mshr[m].delay = 32'hffff_ffff;
    mshr[m].installed = 1'b0;
    mshr[m].count = Merges;
    mshr[m].sent = 0;
    mshr[m].beat = 0;
    mshr[m].probe_after = 1'b0;
    mshr[m].probe_first = 1'b0;
    mshr[m].probing = 1'b0;
    install_line(b, 3, make_state(16, 1'b1, 1'b1, 1'b1), golden_of(b));
    give_l1(b, L1_UNIQUE, 1'b0, golden_of(b));
    wait_cycles(4);

    // The late writeback, then the COLLECT completes
    beats_before = beat_writes_to(a);
    wb_hold = 1'b0;
    wait_cycles(40);
    mshr[m].valid = 1'b0;
    wait_quiet(300);
    if (beat_writes_to(a) != beats_before) fail("late writeback written into another line's way");
    if (data_mem[set_of(b)][3] != golden_of(b)) fail("another line's data overwritten");
    if (!tag_mem[set_of(b)][3].state.l1_present || !tag_mem[set_of(b)][3].state.l1_unique) begin
      fail("late writeback cleared another line's L1 bits");
    end
  endtask

  // A snoop's invalidate probe waits on a stopped probe channel while its line
  // leaves the L1 and its way is filled with another line. The probe's L1-bit
  // write must not land on the new line.
  task automatic test_probe_after_refill();
    line_addr_t a;
    line_addr_t b;
    int unsigned done_before;
    int unsigned waited;
    a = pool_line(6, 1);
    b = pool_line(6, 2);
    install_line(a, 2, make_state(16, 1'b1, 1'b1, 1'b0), golden_of(a));
    give_l1(a, L1_SHARED, 1'b0, golden_of(a));

    // The probe is queued but the channel is stopped
    stall_probe = 100;
    done_before = probes_done;
    ask_probe(PROBER_SNOOP0, a, 2, PROBE_INVALIDATE, 1'b0);
    wait_cycles(10);

    // The line leaves the L1 and the L2, and another line fills its way
    l1.delete(a);
    install_line(b, 2, make_state(16, 1'b1, 1'b1, 1'b1), golden_of(b));
    give_l1(b, L1_UNIQUE, 1'b0, golden_of(b));
    wait_cycles(4);

    // The probe goes out, finds no copy and completes
    stall_probe = 0;
    waited = 0;
    while (probes_done == done_before && waited < 300) begin
      @(posedge clk_i);
      waited++;
    end
    wait_quiet(300);
    if (probes_done == done_before) fail("probe never completed");
    if (tag_mem[set_of(
            b
        )][2].addr != b || !tag_mem[set_of(
            b
        )][2].state.l1_present || !tag_mem[set_of(
            b
        )][2].state.l1_unique) begin
      fail("stale probe cleared another line's L1 bits");
    end
  endtask

  // A snoop engine's probe reaches the port only after its way was handed to
  // the evict unit and refilled, while the victim entry still waits
  task automatic test_probe_after_hand_over();
    line_addr_t a;
    line_addr_t b;
    int unsigned done_before;
    int unsigned waited;
    a = pool_line(7, 1);
    b = pool_line(7, 2);
    install_line(a, 5, make_state(16, 1'b1, 1'b0, 1'b0), golden_of(a));
    victim_model[0].valid = 1'b1;
    victim_model[0].addr = a;
    victim_model[0].way = 5;
    victim_model[0].state = make_state(16, 1'b1, 1'b0, 1'b0);
    victim_model[0].step = 2;
    victim_model[0].delay = 400;
    victim_model[0].probe_asked = 1'b0;
    victim_model[0].probe_done = 1'b0;
    victim_model[0].prepared = 1'b1;
    wait_cycles(4);
    install_line(b, 5, make_state(16, 1'b1, 1'b1, 1'b1), golden_of(b));
    give_l1(b, L1_UNIQUE, 1'b0, golden_of(b));
    wait_cycles(4);

    done_before = probes_done;
    ask_probe(PROBER_SNOOP0, a, 5, PROBE_INVALIDATE, 1'b0);
    waited = 0;
    while (probes_done == done_before && waited < 300) begin
      @(posedge clk_i);
      waited++;
    end
    wait_quiet(300);
    if (probes_done == done_before) fail("probe never completed");
    if (tag_mem[set_of(
            b
        )][5].addr != b || !tag_mem[set_of(
            b
        )][5].state.l1_present || !tag_mem[set_of(
            b
        )][5].state.l1_unique) begin
      fail("probe of a handed-over way cleared another line's L1 bits");
    end
  endtask

  // The L1 holds a line unique and dirty, and a snoop's downgrade probe of it
  // waits in the snoop prober's queue behind five others while the probe
  // channel is stopped. A miss in the line's set then chooses its way as the
  // victim. The allocation must wait until that probe is done: handing the
  // line over earlier lets the fill of the way come before the probe, whose
  // L1-bit write then lands on the new line.
  task automatic test_probe_behind_queue();
    line_addr_t held;
    line_addr_t fresh;
    line_addr_t others[5];
    line_data_t stored;
    longint unsigned probe_done_cycle;
    int unsigned done_before;
    int unsigned waited;
    rate_store = 0;
    held = pool_line(4, 0);
    fresh = pool_line(4, 9);
    stored = random_line();
    for (int w = 1; w < Ways; w++) begin
      install_line(pool_line(4, w), w, make_state(2, 1'b0, 1'b0, 1'b0), golden_of(pool_line(4, w)));
    end
    install_line(held, 0, make_state(16, 1'b1, 1'b1, 1'b1), golden_of(held));
    give_l1(held, L1_UNIQUE, 1'b1, stored);
    golden[held] = stored;
    mru_mem[4] = 8'b1111_1110;
    for (int i = 0; i < 5; i++) begin
      others[i] = pool_line(i < 2 ? 2 * i : 2 * i + 2, 2 + i);
      install_line(others[i], 7, make_state(16, 1'b1, 1'b1, 1'b1), golden_of(others[i]));
      give_l1(others[i], L1_UNIQUE, 1'b0, golden_of(others[i]));
    end
    wait_cycles(4);

    // Snoops read every line: a token each, and a downgrade of the L1's copy
    stall_probe = 100;
    done_before = probes_done;
    for (int i = 0; i < 5; i++) begin
      tag_mem[set_of(others[i])][7].state.tokens = 15;
      ask_probe(PROBER_SNOOP0, others[i], 7, PROBE_DOWNGRADE, 1'b0);
    end
    tag_mem[set_of(held)][0].state.tokens = 15;
    ask_probe(PROBER_SNOOP0, held, 0, PROBE_DOWNGRADE, 1'b0);
    wait_cycles(10);

    // The miss whose victim is the probed line
    send_request(CORE_READ_SHARED, fresh);
    wait_cycles(60);
    if (allocs != 0) fail("miss allocated while its victim's probe waited in the prober's queue");

    // The channel runs again
    stall_probe = 0;
    probe_done_cycle = 0;
    waited = 0;
    while (probe_pending(
        held
    ) && waited < 500) begin
      @(posedge clk_i);
      waited++;
    end
    probe_done_cycle = cycle;
    wait_quiet(2000);
    if (probes_done - done_before < 6) fail("the snoops' probes did not all complete");
    if (allocs != 1 || victims != 1) begin
      fail($sformatf("%0d allocations and %0d victims, expected one each", allocs, victims));
    end
    if (mshr_of(fresh) >= 0 || tag_mem[set_of(fresh)][0].addr != fresh) begin
      fail("the miss did not fill the probed line's way");
    end
    if (l1_of(held).state != L1_INVALID) fail("the evicted line is still in the L1");
  endtask

  task automatic test_wb_order();
    line_addr_t a;
    line_data_t value;
    rate_store = 0;
    a = pool_line(3, 4);
    value = random_line();
    install_line(a, 2, make_state(16, 1'b1, 1'b1, 1'b1), golden_of(a));
    give_l1(a, L1_UNIQUE, 1'b1, value);
    golden[a]  = value;
    stall_beat = 70;
    start_writeback(a);
    send_request(CORE_READ_SHARED, a);
    wait_quiet(400);
    if (hits != 1) fail("read after the writeback did not hit");
    if (l1_of(a).data != value) fail("read after the writeback returned the old line");
  endtask

  // A hit of a line the L1 has just written back takes the usual 8 cycles,
  // whichever cycle after the writeback's last beat the request comes in, and
  // returns the written data
  task automatic test_hit_after_wb();
    line_addr_t a;
    line_data_t value;
    int unsigned hits_before;
    int unsigned waited;
    rate_store = 0;
    exact_latency = 1'b1;
    for (int gap = 0; gap < 7; gap++) begin
      a = pool_line(gap % 4, 3 + gap / 4);
      value = random_line();
      install_line(a, 1 + gap % 6, make_state(16, 1'b1, 1'b1, 1'b1), golden_of(a));
      give_l1(a, L1_UNIQUE, 1'b1, value);
      golden[a] = value;
      wait_cycles(4);
      hits_before = hits;
      start_writeback(a);
      waited = 0;
      while (wb_active && waited < 100) begin
        @(posedge clk_i);
        waited++;
      end
      wait_cycles(gap);
      send_request(gap % 2 == 0 ? CORE_READ_SHARED : CORE_READ_UNIQUE, a);
      wait_quiet(400);
      if (hits != hits_before + 1)
        fail($sformatf("read %0d cycles after the writeback missed", gap));
      if (l1_of(a).data != value) fail("read after the writeback returned the old line");
    end
    if (writebacks_kept != 7)
      fail($sformatf("%0d writebacks completed, expected 7", writebacks_kept));
  endtask

  // Two read-uniques of a line right after its writeback, while an older
  // writeback waits behind a snoop and keeps its entry at the buffer's head.
  // The first read hits and takes over the writeback's last step. The second
  // was offered before the first's answer, so it misses, and its MSHR must
  // count the L1's unique copy and collect it before answering.
  task automatic test_unique_after_wb();
    line_addr_t held;
    line_addr_t a;
    line_data_t value;
    int unsigned waited;
    int unsigned allocs_seen;
    int unsigned probes_of_line;
    rate_store = 0;
    held = pool_line(5, 1);
    a = pool_line(6, 3);
    install_line(held, 1, make_state(16, 1'b1, 1'b1, 1'b1), golden_of(held));
    give_l1(held, L1_UNIQUE, 1'b1, random_line());
    golden[held] = l1_of(held).data;
    value = random_line();
    install_line(a, 2, make_state(16, 1'b1, 1'b1, 1'b1), golden_of(a));
    give_l1(a, L1_UNIQUE, 1'b1, value);
    golden[a] = value;

    // The older writeback's tag write waits while the snoop holds its line
    forced_busy[line_ring(CFG, held)][2] = '{valid: 1'b1, addr: held};
    start_writeback(held);
    waited = 0;
    while (wb_active && waited < 100) begin
      @(posedge clk_i);
      waited++;
    end
    wait_cycles(6);
    start_writeback(a);
    waited = 0;
    while (wb_active && waited < 100) begin
      @(posedge clk_i);
      waited++;
    end
    send_request(CORE_READ_UNIQUE, a);
    send_request(CORE_READ_UNIQUE, a);

    // The second request's allocation, and the MSHR's probe of the line
    allocs_seen = 0;
    probes_of_line = 0;
    waited = 0;
    while (responses < 2 && waited < 300) begin
      @(negedge clk_i);
      waited++;
      if (alloc_valid_o && alloc_ready_i && alloc_o.addr == a) begin
        allocs_seen++;
        if (!alloc_o.state.l1_present || !alloc_o.state.l1_unique) begin
          fail("allocation after a unique grant does not count the L1's unique copy");
        end
      end
      if (probe_valid_o && probe_ready_i && probe_o.addr == a &&
          probe_o.kind == PROBE_INVALIDATE) begin
        probes_of_line++;
      end
    end
    forced_busy[line_ring(CFG, held)][2] = '0;
    wait_quiet(600);
    if (hits != 1 || allocs_seen != 1) begin
      fail($sformatf("%0d hits and %0d allocations of the line, expected 1 and 1", hits,
                     allocs_seen));
    end
    if (probes_of_line != 1) begin
      fail($sformatf("%0d invalidations of the line before the second answer, expected 1",
                     probes_of_line));
    end
    if (writebacks_kept != 2) begin
      fail($sformatf("%0d writebacks completed, expected 2", writebacks_kept));
    end
  endtask

  // The L1 moves its modified line into the writeback buffer and answers a
  // snoop's downgrade from there. The writeback that follows the answer is
  // dropped, and the line counts as not held by the L1 from then on.
  task automatic test_wb_crossed_snoop();
    line_addr_t a;
    line_data_t value;
    int unsigned done_before;
    int unsigned beats_before;
    int unsigned waited;
    rate_store = 0;
    a = pool_line(6, 2);
    value = random_line();
    install_line(a, 5, make_state(16, 1'b1, 1'b1, 1'b1), golden_of(a));
    give_l1(a, L1_UNIQUE, 1'b1, value);
    golden[a] = value;
    wb_hold = 1'b1;
    start_writeback(a);
    done_before = probes_done;
    ask_probe(PROBER_SNOOP0, a, 5, PROBE_DOWNGRADE, 1'b0);
    waited = 0;
    while (probes_done == done_before && waited < 200) begin
      @(posedge clk_i);
      waited++;
    end
    if (data_mem[set_of(a)][5] != value) fail("downgrade did not bring the dirty line");
    wait_cycles(10);
    beats_before = beat_writes_to(a);
    wb_hold = 1'b0;
    wait_quiet(300);
    if (writebacks_dropped != 1) fail("writeback after the probe answer was not dropped");
    if (beat_writes_to(a) != beats_before) fail("writeback after the probe answer was written");
    if (tag_mem[set_of(a)][5].state.l1_present || tag_mem[set_of(a)][5].state.l1_unique) begin
      fail("line still counts as held by the L1 after its dropped writeback");
    end
    if (data_mem[set_of(a)][5] != value) fail("line data changed");
  endtask

  // The same with an MSHR of the line. The L1 sends two read-uniques, the
  // first hits and the L1 stores, the second misses and its MSHR invalidates
  // the L1's copy first. The L1 has moved the line into its writeback buffer
  // and answers from there, and its writeback comes after the answer. It is
  // dropped, the MSHR is told that the L1 holds no copy, and nothing of it
  // lands after the MSHR's grant: the L1 bits stay set for the granted copy.
  task automatic test_wb_crossed_mshr();
    line_addr_t a;
    int unsigned beats_before;
    rate_store = 0;
    a = pool_line(7, 3);
    crossed_by_mshr(a, 2);

    // The writeback after the answer, while the MSHR still holds the line
    wait_cycles(6);
    beats_before = beat_writes_to(a);
    wb_hold = 1'b0;
    wait_quiet(500);
    if (writebacks_dropped != 1) fail("writeback after the probe answer was not dropped");
    if (mshr_clears != 1) fail("the MSHR was not told that the L1 holds no copy");
    if (beat_writes_to(a) != beats_before) fail("writeback after the probe answer was written");
    if (l1_of(a).state != L1_UNIQUE) fail("second read-unique not granted");
  endtask

  // Two read-uniques of a line: the first hits and the L1 stores, the second
  // misses and its MSHR invalidates the L1's copy first. The L1 has moved the
  // line into its writeback buffer and answers from there, and its writeback
  // is held back.
  task automatic crossed_by_mshr(line_addr_t a, int way);
    line_data_t value;
    int unsigned done_before;
    int unsigned waited;
    int unsigned allocs_before;
    l1_line_t line;
    install_line(a, way, make_state(16, 1'b1, 1'b0, 1'b0), golden_of(a));
    allocs_before = allocs;
    stall_probe = 100;
    send_request(CORE_READ_UNIQUE, a);
    send_request(CORE_READ_UNIQUE, a);
    waited = 0;
    while (l1_of(
        a
    ).state != L1_UNIQUE && waited < 200) begin
      @(posedge clk_i);
      waited++;
    end
    if (allocs != allocs_before + 1) fail("second read-unique did not go to an MSHR");
    value = random_line();
    line = l1_of(a);
    line.data = value;
    line.dirty = 1'b1;
    l1[a] = line;
    golden[a] = value;
    wb_hold = 1'b1;
    start_writeback(a);
    done_before = probes_done;
    stall_probe = 0;
    waited = 0;
    while (probes_done == done_before && waited < 200) begin
      @(posedge clk_i);
      waited++;
    end
    if (data_mem[set_of(a)][way] != value) fail("invalidate did not bring the dirty line");
  endtask

  task automatic wait_first_beat();
    int unsigned waited;
    waited = 0;
    while (wb_active && wb_beat == 0 && waited < 200) begin
      @(posedge clk_i);
      waited++;
    end
    if (waited >= 200) fail("writeback's first beat never taken");
  endtask

  // The dropped writeback's first beat comes while a snoop holds the line,
  // and the MSHR answers the L1 before the snoop has passed. The L1 copy
  // counts as gone from the first beat, so the MSHR must learn of it before
  // its answer and not afterwards, when it would take away the copy that
  // answer gave.
  task automatic test_wb_clear_before_answer();
    line_addr_t a;
    int m;
    int unsigned waited;
    rate_store = 0;
    a = pool_line(7, 3);
    crossed_by_mshr(a, 2);
    m = mshr_of(a);
    wait_cycles(6);
    forced_busy[0][2] = '{valid: 1'b1, addr: a};
    hold_rsp = 1'b1;
    wb_hold = 1'b0;
    waited = 0;
    while (m >= 0 && mshr[m].answered == 0 && waited < 300) begin
      @(posedge clk_i);
      waited++;
    end
    if (m < 0 || mshr[m].answered == 0) fail("the MSHR did not answer");
    wait_cycles(10);
    forced_busy[0][2] = '0;
    wait_cycles(20);
    hold_rsp = 1'b0;
    wait_quiet(500);
    if (writebacks_dropped != 1) fail("writeback after the probe answer was not dropped");
    if (mshr_clears != 1) fail("the MSHR was not told that the L1 holds no copy");
    if (l1_of(a).state != L1_UNIQUE) fail("second read-unique not granted");
  endtask

  // The MSHR's answer is on its way to the L1, which holds it back, when the
  // dropped writeback's first beat is taken. That answer is the L1's next
  // response for the line, so nothing of the writeback may clear the L1 bits
  // it grants, whether the MSHR is still there or has written its tags and
  // left by the writeback's last step.
  task automatic test_wb_clear_answer_on_way();
    line_addr_t a;
    int m;
    int unsigned waited;
    rate_store = 0;
    for (int variant = 0; variant < 4; variant++) begin
      a = pool_line(5, 2 + variant);
      crossed_by_mshr(a, 1 + variant);
      m = mshr_of(a);
      hold_rsp = 1'b1;
      waited = 0;
      while (m >= 0 && mshr[m].answered == 0 && waited < 300) begin
        @(posedge clk_i);
        waited++;
      end
      if (m < 0 || mshr[m].answered == 0) fail("the MSHR did not answer");
      wb_hold = 1'b0;
      wait_first_beat();
      wait_cycles(2 * variant);
      hold_rsp = 1'b0;
      wait_quiet(500);
      if (writebacks_dropped != variant + 1) fail("writeback after the probe answer was not dropped");
      if (l1_of(a).state != L1_UNIQUE) fail("second read-unique not granted");
      if (find_l1_way(a) < 0 || !tag_mem[set_of(a)][find_l1_way(a)].state.l1_unique) begin
        fail($sformatf("L1 bits of line %h cleared after the L1 was granted it", a));
      end
    end
    if (mshr_clears != 0) fail("an MSHR was told the L1 holds no copy");
  endtask

  // The L1 holds a line shared and sends two upgrades. The first is granted
  // unique and the L1 stores, the second waits for an MSHR. The L1 then moves
  // the line into its writeback buffer and answers a snoop's downgrade from
  // there, so the tags keep L1-present. The writeback is dropped, and its
  // clear of the L1 bits waits behind an older writeback whose line a snoop
  // holds. The second upgrade is answered after the dropped writeback's first
  // beat, when the L1 holds no copy, so it must carry data although the clear
  // has not landed.
  task automatic test_wb_clear_upgrade();
    line_addr_t a;
    line_addr_t older;
    line_data_t value;
    int unsigned waited;
    l1_line_t line;
    rate_store = 0;
    a = pool_line(3, 5);
    older = pool_line(2, 5);
    install_line(a, 2, make_state(16, 1'b1, 1'b1, 1'b0), golden_of(a));
    give_l1(a, L1_SHARED, 1'b0, golden_of(a));
    value = random_line();
    install_line(older, 3, make_state(16, 1'b1, 1'b1, 1'b1), golden_of(older));
    give_l1(older, L1_UNIQUE, 1'b1, value);
    golden[older] = value;
    wait_cycles(4);
    stall_alloc = 100;
    send_request(CORE_UPGRADE, a);
    send_request(CORE_UPGRADE, a);
    waited = 0;
    while (l1_of(
        a
    ).state != L1_UNIQUE && waited < 200) begin
      @(posedge clk_i);
      waited++;
    end
    if (l1_of(a).state != L1_UNIQUE) fail("first upgrade not granted");
    value = random_line();
    line = l1_of(a);
    line.data = value;
    line.dirty = 1'b1;
    l1[a] = line;
    golden[a] = value;

    // The older writeback, kept, with its last step held by a snoop
    forced_busy[0][2] = '{valid: 1'b1, addr: older};
    start_writeback(older);
    waited = 0;
    while (wb_active && waited < 200) begin
      @(posedge clk_i);
      waited++;
    end

    // The downgrade is answered from the writeback buffer, then the beats come
    wb_hold = 1'b1;
    start_writeback(a);
    ask_probe(PROBER_SNOOP0, a, 2, PROBE_DOWNGRADE, 1'b0);
    waited = 0;
    while (l1_probes.size() == 0 && waited < 200) begin
      @(posedge clk_i);
      waited++;
    end
    wb_hold = 1'b0;
    wait_first_beat();
    stall_alloc = 0;
    wait_cycles(60);
    forced_busy[0][2] = '0;
    wait_quiet(500);
    if (l1_of(a).state != L1_UNIQUE || l1_of(a).data != value) begin
      fail("second upgrade not granted with the stored line");
    end
    if (writebacks_dropped != 1 || writebacks_kept != 1) fail("expected one writeback kept, one dropped");
  endtask

  // Beats that break the L1 rules: each raises ERR_L1_PROTOCOL once and is
  // taken. A broken writeback is discarded, a broken probe answer completes
  // its probe, and an answer with no probe waiting changes nothing.
  task automatic expect_l1_error(string what, int unsigned seen_before, line_addr_t addr);
    if (errors_seen != seen_before + 1) begin
      fail($sformatf("%s: %0d error events, expected 1", what, errors_seen - seen_before));
    end else if (last_error.kinds != error_bit(ERR_L1_PROTOCOL) || last_error.addr != addr) begin
      fail($sformatf(
           "%s: error kinds %b at %h, expected %b at %h",
           what,
           last_error.kinds,
           last_error.addr,
           error_bit(
               ERR_L1_PROTOCOL
           ),
           addr
           ));
    end
  endtask

  task automatic wait_bad_taken(string what);
    int unsigned waited;
    waited = 0;
    while ((bad_rsp_when != BAD_NONE || bad_wb_when != BAD_NONE) && waited < 300) begin
      @(posedge clk_i);
      waited++;
    end
    if (waited >= 300) fail($sformatf("%s: broken beat never taken", what));
    wait_cycles(4);
  endtask

  task automatic test_l1_errors();
    line_addr_t a;
    line_addr_t b;
    line_addr_t c;
    line_data_t value;
    int unsigned seen_before;
    int unsigned done_before;
    a = pool_line(1, 3);
    b = pool_line(2, 3);
    c = pool_line(3, 3);
    expect_errors = 1'b1;

    // A probe answer with no probe waiting
    seen_before = errors_seen;
    bad_rsp = '{had_copy: 1'b1, dirty: 1'b0, last: 1'b1, data: '1};
    bad_rsp_when = BAD_ANY;
    wait_bad_taken("answer without a probe");
    expect_l1_error("answer without a probe", seen_before, '0);

    // A first beat with dirty equal to last is the whole answer, and the probe
    // completes on it; the line's data is undefined from then on
    install_line(a, 1, make_state(16, 1'b1, 1'b1, 1'b1), golden_of(a));
    value = random_line();
    give_l1(a, L1_UNIQUE, 1'b1, value);
    golden[a] = value;
    for (int k = 1; k >= 0; k--) begin
      seen_before = errors_seen;
      done_before = probes_done;
      bad_rsp = '{had_copy: 1'b1, dirty: k[0], last: k[0], data: '1};
      bad_rsp_when = BAD_FIRST;
      ask_probe(PROBER_SNOOP0, a, 1, PROBE_DOWNGRADE, 1'b0);
      wait_quiet(500);
      expect_l1_error($sformatf("first beat with dirty and last %0d", k), seen_before, a);
      if (probes_done != done_before + 1) fail("probe not completed by its broken answer");
    end

    // A second dirty beat without last ends the answer the same way
    install_line(b, 2, make_state(16, 1'b1, 1'b1, 1'b1), golden_of(b));
    value = random_line();
    give_l1(b, L1_UNIQUE, 1'b1, value);
    golden[b] = value;
    seen_before = errors_seen;
    done_before = probes_done;
    bad_rsp = '{had_copy: 1'b1, dirty: 1'b1, last: 1'b0, data: '1};
    bad_rsp_when = BAD_SECOND;
    ask_probe(PROBER_SNOOP1, b, 2, PROBE_INVALIDATE, 1'b0);
    wait_quiet(500);
    expect_l1_error("second dirty beat without last", seen_before, b);
    if (probes_done != done_before + 1) fail("probe not completed by its broken answer");

    // A first writeback beat with last set
    install_line(c, 3, make_state(16, 1'b1, 1'b1, 1'b1), golden_of(c));
    give_l1(c, L1_UNIQUE, 1'b1, random_line());
    seen_before = errors_seen;
    bad_wb = '{addr: c, last: 1'b1, data: '1};
    bad_wb_when = BAD_FIRST;
    wait_bad_taken("first writeback beat with last");
    expect_l1_error("first writeback beat with last", seen_before, c);
    if (beat_writes_to(c) != 0) fail("dropped writeback beat reached the array");

    // Second beats without last, or of another line: the writeback is discarded
    for (int k = 0; k < 2; k++) begin
      line_addr_t other;
      other = pool_line(3, 4);
      give_l1(c, L1_UNIQUE, 1'b1, random_line());
      seen_before = errors_seen;
      bad_wb = '{addr: (k == 0) ? c : other, last: (k != 0), data: '1};
      bad_wb_when = BAD_SECOND;
      start_writeback(c);
      wait_bad_taken("broken second writeback beat");
      wait_quiet(300);
      expect_l1_error("broken second writeback beat", seen_before, (k == 0) ? c : other);
      if (beat_writes_to(c) != 0 || data_mem[set_of(c)][3] != golden_of(c)) begin
        fail("broken writeback reached the array");
      end
      if (!tag_mem[set_of(c)][3].state.l1_present) fail("broken writeback cleared L1-present");
    end

    // Both channels work normally afterwards
    expect_errors = 1'b0;
    value = random_line();
    give_l1(c, L1_UNIQUE, 1'b1, value);
    golden[c] = value;
    start_writeback(c);
    wait_quiet(300);
    if (data_mem[set_of(c)][3] != value) fail("writeback after the errors not written");
    done_before = probes_done;
    ask_probe(PROBER_EVICT, a, 1, PROBE_INVALIDATE, 1'b0);
    wait_quiet(300);
    if (probes_done != done_before + 1) fail("probe after the errors not completed");
  endtask

  task automatic test_probe_service();
    line_addr_t lines [Probers];
    line_data_t value;
    for (int p = 0; p < Probers; p++) begin
      lines[p] = pool_line(p, 5);
      install_line(lines[p], p + 1, make_state(16, 1'b1, 1'b1, 1'b1), golden_of(lines[p]));
    end
    value = random_line();
    give_l1(lines[0], L1_UNIQUE, 1'b1, value);
    golden[lines[0]] = value;
    give_l1(lines[1], L1_UNIQUE, 1'b0, golden_of(lines[1]));
    give_l1(lines[3], L1_UNIQUE, 1'b1, random_line());
    golden[lines[3]] = l1[lines[3]].data;
    ask_probe(PROBER_SNOOP0, lines[0], 1, PROBE_INVALIDATE, 1'b0);
    ask_probe(PROBER_SNOOP1, lines[1], 2, PROBE_DOWNGRADE, 1'b0);
    ask_probe(PROBER_MSHR, lines[2], 3, PROBE_INVALIDATE, 1'b0);
    ask_probe(PROBER_EVICT, lines[3], 4, PROBE_DOWNGRADE, 1'b0);
    ask_probe(PROBER_SNOOP0, lines[2], 3, PROBE_DOWNGRADE, 1'b0);
    stall_probe = 40;
    stall_beat  = 40;
    wait_quiet(500);
    if (probes_done != 5) fail($sformatf("%0d probes done, expected 5", probes_done));
    if (data_mem[set_of(lines[0])][1] != value) fail("dirty probe data not written");
    if (!tag_mem[set_of(lines[3])][4].state.dirty) fail("dirty downgrade did not set dirty");
    if (!tag_mem[set_of(lines[1])][2].state.l1_present) fail("downgrade cleared L1-present");

    // A response of the line in flight holds the probe back
    rate_req = 0;
    install_line(pool_line(0, 7), 5, make_state(16, 1'b1, 1'b0, 1'b0), golden_of(pool_line(0, 7)));
    stall_rsp = 80;
    send_request(CORE_READ_UNIQUE, pool_line(0, 7));
    wait_cycles(12);
    ask_probe(PROBER_SNOOP0, pool_line(0, 7), 5, PROBE_INVALIDATE, 1'b0);
    wait_quiet(1000);
    if (l1_of(pool_line(0, 7)).state != L1_INVALID) fail("probe overtook the response");
  endtask

  // The L1 holds its response channel while a response of line A waits. A
  // probe of A must wait, but a later probe of another line, from another
  // prober or from the same one, must still reach the L1 and be done.
  task automatic test_probe_past_held();
    line_addr_t held;
    line_addr_t others[3];
    int unsigned done_before;
    held = pool_line(0, 7);
    install_line(held, 5, make_state(16, 1'b1, 1'b0, 1'b0), golden_of(held));
    for (int i = 0; i < 3; i++) begin
      others[i] = pool_line(i + 1, 7);
      install_line(others[i], i + 1, make_state(16, 1'b1, 1'b1, 1'b0), golden_of(others[i]));
      give_l1(others[i], L1_SHARED, 1'b0, golden_of(others[i]));
    end
    hold_rsp = 1'b1;
    send_request(CORE_READ_UNIQUE, held);
    wait_cycles(20);
    ask_probe(PROBER_SNOOP0, held, 5, PROBE_INVALIDATE, 1'b0);
    wait_cycles(2);
    done_before = probes_done;
    ask_probe(PROBER_SNOOP1, others[0], 1, PROBE_INVALIDATE, 1'b0);
    ask_probe(PROBER_EVICT, others[1], 2, PROBE_INVALIDATE, 1'b0);
    ask_probe(PROBER_SNOOP0, others[2], 3, PROBE_INVALIDATE, 1'b0);
    wait_cycles(150);
    if (probes_done != done_before + 3) begin
      fail($sformatf(
           "%0d of 3 probes of other lines done while a response of line %h was held",
           probes_done - done_before,
           held
           ));
    end
    for (int i = 0; i < 3; i++) begin
      if (l1_of(others[i]).state != L1_INVALID) begin
        fail($sformatf("line %h not probed while a response of line %h was held", others[i], held));
      end
    end

    hold_rsp = 1'b0;
    wait_quiet(1000);
    if (l1_of(held).state != L1_INVALID) fail("probe of the held line never reached the L1");
    if (probes_done != done_before + 4) fail("probe of the held line not done");
  endtask

  // Responses of lines A and B wait for the L1. The MSHR side probes A and
  // then C, the evict unit B and then D, so both must see C and D done first.
  task automatic test_probe_out_of_order();
    line_addr_t held[2];
    line_addr_t free_line[2];
    int unsigned prober[2];
    int unsigned done_before;
    int unsigned passed_before[2];
    prober = '{PROBER_MSHR, PROBER_EVICT};
    for (int i = 0; i < 2; i++) begin
      held[i] = pool_line(i, 6);
      free_line[i] = pool_line(i + 2, 6);
      install_line(held[i], 4 + i, make_state(16, 1'b1, 1'b0, 1'b0), golden_of(held[i]));
      install_line(free_line[i], 1 + i, make_state(16, 1'b1, 1'b1, 1'b0), golden_of(free_line[i]));
      give_l1(free_line[i], L1_SHARED, 1'b0, golden_of(free_line[i]));
      passed_before[i] = dones_passed[prober[i]];
    end
    hold_rsp = 1'b1;
    send_request(CORE_READ_SHARED, held[0]);
    send_request(CORE_READ_SHARED, held[1]);
    wait_cycles(20);
    done_before = probes_done;
    for (int i = 0; i < 2; i++) begin
      ask_probe(prober[i], held[i], way_idx_t'(4 + i), PROBE_INVALIDATE, 1'b0);
    end
    for (int i = 0; i < 2; i++) begin
      ask_probe(prober[i], free_line[i], way_idx_t'(1 + i), PROBE_INVALIDATE, 1'b0);
    end
    wait_cycles(150);
    if (probes_done != done_before + 2) begin
      fail($sformatf(
           "%0d of 2 probes of free lines done while responses were held", probes_done - done_before
           ));
    end
    for (int i = 0; i < 2; i++) begin
      if (l1_of(free_line[i]).state != L1_INVALID) begin
        fail($sformatf("line %h not probed while responses were held", free_line[i]));
      end
      if (dones_passed[prober[i]] != passed_before[i] + 1) begin
        fail($sformatf("prober %0d did not see its second probe done first", prober[i]));
      end
    end

    hold_rsp = 1'b0;
    wait_quiet(1000);
    for (int i = 0; i < 2; i++) begin
      if (l1_of(held[i]).state != L1_INVALID) begin
        fail($sformatf("probe of held line %h never reached the L1", held[i]));
      end
    end
    if (probes_done != done_before + 4) fail("probes of the held lines not done");
  endtask

  task automatic test_backpressure();
    for (int s = 0; s < 4; s++) begin
      for (int w = 0; w < 4; w++) begin
        install_line(pool_line(s, w), w, make_state(16, 1'b1, 1'b0, 1'b0), golden_of(pool_line(s, w)
                     ));
      end
    end
    stall_rsp = 100;
    for (int s = 0; s < 4; s++) begin
      for (int w = 0; w < 4; w++) send_request(CORE_READ_SHARED, pool_line(s, w));
    end
    wait_cycles(60);
    if (hits > 6) fail($sformatf("%0d hits decided with the response channel stopped", hits));
    if (core_req_ready_o) fail("requests still accepted with the output buffer full");
    stall_rsp = 70;
    wait_quiet(3000);
    if (hits != 16) fail($sformatf("%0d hits after backpressure, expected 16", hits));
  endtask

  task automatic random_knobs();
    stall_tag_read = rnd(20);
    stall_tag_write = rnd(20);
    stall_grant = rnd(20);
    stall_beat = rnd(30);
    stall_alloc = rnd(30);
    stall_merge = rnd(30);
    stall_victim = rnd(30);
    stall_rsp = rnd(40);
    stall_probe = rnd(30);
    stall_mshr_rsp = rnd(30);
    rate_req = 20 + rnd(60);
    rate_wb = 5 + rnd(20);
    rate_snoop = rnd(30);
    rate_drop = rnd(20);
    mshr_probes = 1'b1;
  endtask

  task automatic test_random(int unsigned length);
    random_knobs();
    wait_cycles(length);
    rate_req = 0;
    rate_wb = 0;
    rate_snoop = 0;
    wait_quiet(20000);
    if (hits == 0 || allocs == 0 || responses < 50) begin
      fail($sformatf(
           "random run too thin: %0d hits, %0d allocations, %0d responses", hits, allocs, responses
           ));
    end
  endtask

  task automatic test_reset_mid();
    random_knobs();
    wait_cycles(1500);
    // Reset with traffic in every unit, then again right away. No new traffic
    // starts during the walk, so that nothing is queued ahead of the first access.
    rate_req = 0;
    rate_wb = 0;
    rate_snoop = 0;
    reset_dut(20);
    hits = 0;
    allocs = 0;
    responses = 0;
    exact_latency = 1'b1;
    stall_rsp = 0;
    stall_tag_read = 0;
    stall_tag_write = 0;
    stall_grant = 0;
    install_line(pool_line(1, 1), 3, make_state(16, 1'b1, 1'b0, 1'b0), golden_of(pool_line(1, 1)));
    send_request(CORE_READ_SHARED, pool_line(1, 1));
    wait_quiet(200);
    if (hits != 1) fail("first access after reset did not hit");
    exact_latency = 1'b0;
    random_knobs();
    wait_cycles(1500);
    rate_req = 0;
    rate_wb = 0;
    rate_snoop = 0;
    wait_quiet(20000);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ (64'(seed) * 64'hbf58_476d_1ce4_e5b9);
    void'(rnd(1));
    for (int i = 0; i < DataReadLatency; i++) read_pipe_valid[i] = 1'b0;
    tag_rd_ready_i = 1'b1;
    tag_upd_ready_i = 1'b1;
    tag_fill_i = '0;
    gnt_allow = 1'b1;
    beat_ready_i = 1'b1;
    core_rsp_ready_i = 1'b1;
    merge_ready_i = 1'b1;
    alloc_ready_i = 1'b1;
    victim_ready_i = 1'b1;
    probe_ready_i = 1'b1;
    core_req_i = '0;
    core_wb_i = '0;
    probe_rsp_i = '0;
    mshr_rsp_i = '0;
    mshr_rsp_addr_i = '0;
    probe_req_i = '0;
    tag_rd_ways_i = '0;
    tag_rd_mru_i = '0;
    data_rd_i = '0;
    reset_dut(5);
    case (test_name)
      "hit_kinds": test_hit_kinds();
      "miss_alloc": test_miss_alloc();
      "merge": test_merge();
      "replay_busy": test_replay_busy();
      "replay_grant": test_replay_grant();
      "writeback": test_writeback();
      "wb_order": test_wb_order();
      "wb_after_collect": test_wb_after_collect();
      "hit_after_wb": test_hit_after_wb();
      "unique_after_wb": test_unique_after_wb();
      "wb_crossed_snoop": test_wb_crossed_snoop();
      "wb_crossed_mshr": test_wb_crossed_mshr();
      "wb_clear_before_answer": test_wb_clear_before_answer();
      "wb_clear_answer_on_way": test_wb_clear_answer_on_way();
      "wb_clear_upgrade": test_wb_clear_upgrade();
      "probe_after_refill": test_probe_after_refill();
      "probe_after_hand_over": test_probe_after_hand_over();
      "probe_behind_queue": test_probe_behind_queue();
      "probe_service": test_probe_service();
      "probe_past_held": test_probe_past_held();
      "probe_out_of_order": test_probe_out_of_order();
      "l1_errors": test_l1_errors();
      "backpressure": test_backpressure();
      "reset_mid": test_reset_mid();
      "random": test_random(20000);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("%s: %0d responses, %0d hits, %0d allocations, %0d merges, %0d victims, %0d probes",
             test_name, responses, hits, allocs, merges, victims, probes_done);
    $display("%s: %0d writebacks kept, %0d dropped", test_name, writebacks_kept,
             writebacks_dropped);
    $display("%s: %0d L1-bit writes dropped after a fill of their way", test_name, writes_dropped);
    $display("%s: %0d snoop probes done a cycle after the answer", test_name, snoop_dones);
    $display("%s: %0d probes sent ahead of older ones, done pulses out of order %p", test_name,
             probes_passed, dones_passed);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

  // Cycle count and watchdog
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) $fatal(1, "watchdog: test still running after %0d cycles", cycle);
  end

endmodule
