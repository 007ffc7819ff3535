// Unit testbench of tst_evict
module tb;
  import tst_pkg::*;

  localparam tst_cfg_t CFG = TstCfgDefault;
  localparam int unsigned Victims = CFG.VICTIMS;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  stop_id_t stop_id_i = 4'd3;

  always #5 clk_i = ~clk_i;

  logic victim_valid_i;
  victim_req_t victim_i;
  logic victim_ready_o;
  victim_view_t [Victims-1:0] view_o;
  victim_event_t [MaxRings-1:0] claim_i;
  victim_event_t [MaxRings-1:0] release_i;
  busy_line_t [MaxRings-1:0][SnoopStages-1:0] busy_i;
  logic probe_valid_o;
  probe_req_t probe_o;
  logic probe_ready_i;
  probe_done_t probe_done_i;
  logic capture_valid_o;
  victim_capture_t capture_o;
  logic capture_ready_i;
  victim_event_t capture_done_i;
  logic tag_upd_valid_o;
  tag_update_t tag_upd_o;
  logic tag_upd_ready_i;
  logic [MaxRings-1:0] out_valid_o;
  out_desc_t [MaxRings-1:0] out_o;
  logic [MaxRings-1:0] out_ready_i;
  logic collect_valid_o;
  mshr_alloc_t collect_o;
  logic collect_ready_i;
  logic [MaxRings-1:0] out_room;
  logic collect_room;
  logic [MaxRings-1:0] req_inject_valid_i;
  ring_req_t [MaxRings-1:0] req_inject_i;
  logic [MaxRings-1:0] req_inject_ready_i;
  error_event_t error_o;
  event_pulses_t events_o;

  tst_evict #(
    .CFG(CFG)
  ) dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .stop_id_i      (stop_id_i),
    .victim_valid_i (victim_valid_i),
    .victim_i       (victim_i),
    .victim_ready_o (victim_ready_o),
    .view_o         (view_o),
    .claim_i        (claim_i),
    .release_i      (release_i),
    .busy_i         (busy_i),
    .probe_valid_o  (probe_valid_o),
    .probe_o        (probe_o),
    .probe_ready_i  (probe_ready_i),
    .probe_done_i   (probe_done_i),
    .capture_valid_o(capture_valid_o),
    .capture_o      (capture_o),
    .capture_ready_i(capture_ready_i),
    .capture_done_i (capture_done_i),
    .tag_upd_valid_o(tag_upd_valid_o),
    .tag_upd_o      (tag_upd_o),
    .tag_upd_ready_i(tag_upd_ready_i),
    .out_valid_o    (out_valid_o),
    .out_o          (out_o),
    .out_ready_i    (out_ready_i),
    .collect_valid_o(collect_valid_o),
    .collect_o      (collect_o),
    .collect_ready_i(collect_ready_i),
    .req_inject_valid_i(req_inject_valid_i),
    .req_inject_i      (req_inject_i),
    .req_inject_ready_i(req_inject_ready_i),
    .error_o        (error_o),
    .events_o       (events_o)
  );

  // ---------------------------------------------------------------------------
  // Random numbers, test control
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

  string test_name;
  int unsigned seed;
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = 100000;

  int unsigned stall_probe = 0;
  int unsigned stall_capture = 0;
  int unsigned stall_tag = 0;
  int unsigned stall_out = 0;
  int unsigned stall_collect = 0;
  int unsigned stall_inject = 0;
  int unsigned collect_delay = 2;
  int unsigned rate_noise = 0;
  int unsigned probe_delay = 2;
  int unsigned capture_delay = 2;
  int unsigned rate_victim = 0;
  int unsigned rate_claim = 0;
  int unsigned rate_busy = 0;
  int unsigned rate_dirty = 50;

  task automatic fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------------
  // Reference model of every entry, written from the eviction rules
  // ---------------------------------------------------------------------------
  typedef struct {
    bit valid;
    line_addr_t addr;
    way_idx_t way;
    line_state_t state;
    longint unsigned taken;
    bit invalidated;
    bit probe_sent;
    bit probe_done;
    bit dirty;
    bit capture_sent;
    bit capture_done;
    bit handed;
    bit sent;
    bit claimed;
    int unsigned releases_due;
    bit released;
  } entry_model_t;

  entry_model_t model[Victims];

  int unsigned taken_count = 0;
  int unsigned home_data = 0;
  int unsigned home_tokens = 0;
  int unsigned collects = 0;
  int unsigned collects_sent = 0;
  int unsigned collects_dropped = 0;
  int unsigned claims = 0;
  int unsigned offers_dropped = 0;
  int unsigned freed = 0;

  function automatic bit model_prepared(int i);
    return model[i].invalidated && (!model[i].state.l1_present || model[i].probe_done) &&
        (!capture_needed(i) || model[i].capture_done);
  endfunction

  function automatic bit capture_needed(int i);
    return model[i].state.prio || model[i].dirty;
  endfunction

  function automatic int lowest_free();
    for (int i = 0; i < Victims; i++) if (!model[i].valid) return i;
    return -1;
  endfunction

  function automatic int entry_of(line_addr_t addr);
    for (int i = 0; i < Victims; i++) if (model[i].valid && model[i].addr == addr) return i;
    return -1;
  endfunction

  function automatic bit line_busy(line_addr_t addr);
    for (int r = 0; r < MaxRings; r++) begin
      for (int s = 0; s < SnoopStages; s++) begin
        if (busy_i[r][s].valid && busy_i[r][s].addr == addr) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Neighbour models
  // ---------------------------------------------------------------------------
  // The takers wait while the offered line is in the snoop pipeline, and take
  // and drop an offer whose entry a snoop claimed while it waited
  always_comb begin
    for (int r = 0; r < MaxRings; r++) begin
      bit busy;
      busy = 1'b0;
      for (int q = 0; q < MaxRings; q++) begin
        for (int s = 0; s < SnoopStages; s++) begin
          busy |= busy_i[q][s].valid && busy_i[q][s].addr == out_o[r].addr;
        end
      end
      out_ready_i[r] = !view_o[out_o[r].victim].unsent || (out_room[r] && !busy);
    end
  end

  always_comb begin
    bit busy;
    busy = 1'b0;
    for (int q = 0; q < MaxRings; q++) begin
      for (int s = 0; s < SnoopStages; s++) begin
        busy |= busy_i[q][s].valid && busy_i[q][s].addr == collect_o.addr;
      end
    end
    collect_ready_i = !view_o[collect_o.victim].unsent || (collect_room && !busy);
  end

  // Offers of the last cycle that were not taken
  bit [MaxRings-1:0] out_waiting;
  out_desc_t [MaxRings-1:0] out_waited;
  bit collect_waiting;
  mshr_alloc_t collect_waited;

  victim_req_t victim_queue[$];
  bit victim_shown;
  int probe_done_idx;
  int probes_passed = 0;

  typedef struct {
    int unsigned idx;
    int unsigned delay;
    bit dirty;
    probe_tag_t tag;
  } pending_done_t;

  pending_done_t probe_pending  [$];
  pending_done_t capture_pending[$];

  typedef struct {
    int unsigned idx;
    int unsigned delay;
    int unsigned ring;
  } release_t;

  release_t release_pending[$];

  // COLLECTs handed to the MSHR file and not yet injected
  typedef struct {
    int unsigned idx;
    line_addr_t addr;
    int unsigned delay;
  } collect_t;

  collect_t collect_pending[$];

  typedef struct {
    bit valid;
    line_addr_t addr;
    bit claim;
    int unsigned idx;
  } snoop_t;

  snoop_t snoop_pipe[MaxRings][SnoopStages];
  busy_line_t forced_busy;

  // ---------------------------------------------------------------------------
  // The cycle
  // ---------------------------------------------------------------------------
  int unsigned since_reset = 0;

  always @(posedge clk_i) begin
    since_reset <= rst_ni ? since_reset + 1 : 0;
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (victim_ready_o || probe_valid_o || capture_valid_o || tag_upd_valid_o ||
          (|out_valid_o) || collect_valid_o) begin
        fail("a valid or ready output is high in reset");
      end
      out_waiting = '0;
      collect_waiting = 1'b0;
    end else begin
      cycle_step();
    end
  end

  task automatic cycle_step();
    int i;
    bit [Victims-1:0] freeing;

    if (error_o.kinds != '0) fail($sformatf("unexpected error event, kinds %b", error_o.kinds));
    if (events_o.hit || events_o.miss || events_o.snoop_response || events_o.forward ||
        events_o.collect || events_o.ret) begin
      fail("event pulse other than eviction");
    end

    // View against the model (registered: it shows the state of the last edge)
    check_view();

    // Entries done as of the last edge free at this one
    for (int k = 0; k < Victims; k++) begin
      freeing[k] = model[k].valid && model_prepared(k) && (model[k].sent || model[k].claimed) &&
          model[k].releases_due == 0 && !waiting_offer(k);
    end

    // Taking a victim into the lowest free entry
    if (!victim_ready_o && lowest_free() >= 0 && since_reset > 1) begin
      fail("victim refused with an entry free");
    end
    if (victim_ready_o && lowest_free() < 0) fail("victim ready with every entry busy");
    if (victim_valid_i && victim_ready_o) begin
      i = lowest_free();
      if (i < 0) begin
        fail("victim taken with every entry busy");
      end else begin
        model[i] = '{
            valid: 1'b1,
            addr: victim_i.addr,
            way: victim_i.way,
            state: victim_i.state,
            taken: cycle,
            dirty: victim_i.state.dirty,
            default: 0
        };
        taken_count++;
      end
      if (!events_o.eviction) fail("eviction event missing");
      victim_shown = 1'b0;
    end else if (events_o.eviction) begin
      fail("eviction event without a victim");
    end

    // Tag invalidation
    if (tag_upd_valid_o && tag_upd_ready_i) begin
      i = entry_of(tag_upd_o.addr);
      if (i < 0 || model[i].invalidated || tag_upd_o.way != model[i].way) begin
        fail($sformatf("tag write for line %h that needs none", tag_upd_o.addr));
      end else begin
        if (tag_upd_o.mask != tag_mask_t
'{tokens: 1'b1, prio: 1'b1, default: 1'b0}
            || tag_upd_o.state.tokens != 0 || tag_upd_o.state.prio) begin
          fail("tag invalidation is not tokens 0 and prio 0 with the tag kept");
        end
        model[i].invalidated = 1'b1;
      end
    end

    // Back-invalidation
    if (probe_valid_o && probe_ready_i) begin
      i = entry_of(probe_o.addr);
      if (i < 0 || !model[i].state.l1_present || model[i].probe_sent ||
          probe_o.way != model[i].way || probe_o.kind != PROBE_INVALIDATE) begin
        fail($sformatf("probe for line %h that needs none", probe_o.addr));
      end else begin
        model[i].probe_sent = 1'b1;
        probe_pending.push_back('{
            idx: i,
            delay: probe_delay + rnd(4),
            dirty: chance(rate_dirty),
            tag: probe_o.tag
        });
      end
    end
    if (probe_done_i.valid) begin
      i = probe_done_idx;
      if (probe_done_i.tag != probe_tag_t'(i)) begin
        fail($sformatf("done pulse with tag %0d for a probe of victim %0d", probe_done_i.tag, i));
      end
      model[i].probe_done = 1'b1;
      if (probe_done_i.dirty) model[i].dirty = 1'b1;
    end

    // Capture
    if (capture_valid_o && capture_ready_i) begin
      i = int'(capture_o.victim);
      if (!model[i].valid || model[i].addr != capture_o.addr || model[i].way != capture_o.way ||
          model[i].capture_sent) begin
        fail("capture that is not wanted");
      end else if (!capture_needed(i)) begin
        fail("capture of a line without P or dirty data");
      end else if (model[i].state.l1_present && !model[i].probe_done) begin
        fail("capture before the L1 was back-invalidated");
      end
      model[i].capture_sent = 1'b1;
      capture_pending.push_back('{idx: i, delay: capture_delay + rnd(4), dirty: 0, tag: '0});
    end
    if (capture_done_i.valid) model[capture_done_i.idx].capture_done = 1'b1;

    // Offers are held until taken
    for (int r = 0; r < MaxRings; r++) begin
      if (out_waiting[r] && !(out_valid_o[r] && out_o[r] == out_waited[r])) begin
        fail($sformatf("home message for line %h withdrawn or changed on ring %0d",
                       out_waited[r].addr, r));
      end
      out_waiting[r] = out_valid_o[r] && !out_ready_i[r];
      out_waited[r]  = out_o[r];
    end
    if (collect_waiting && !(collect_valid_o && collect_o == collect_waited)) begin
      fail($sformatf("COLLECT for line %h withdrawn or changed", collect_waited.addr));
    end
    collect_waiting = collect_valid_o && !collect_ready_i;
    collect_waited  = collect_o;

    // Messages home and collects; an offer claimed while it waited is dropped
    for (int r = 0; r < MaxRings; r++) begin
      if (out_valid_o[r] && out_ready_i[r] && model[out_o[r].victim].claimed) begin
        check_drop(int'(out_o[r].victim), out_o[r].addr);
      end else if (out_valid_o[r] && out_ready_i[r]) begin
        i = int'(out_o[r].victim);
        check_send(i, r);
        if (out_o[r].addr != model[i].addr || out_o[r].way != model[i].way ||
            out_o[r].dest != line_home(
                CFG, model[i].addr
            ) || out_o[r].fdest != line_home(
                CFG, model[i].addr
            ) || out_o[r].store_pending || out_o[r].free_way) begin
          fail("home message with the wrong line, way or destination");
        end
        if (model[i].state.prio && model[i].state.tokens == 16) begin
          if (out_o[r].tokens != 16 || !out_o[r].prio || out_o[r].data_src != SRC_VICTIM ||
              out_o[r].dirty != model[i].dirty) begin
            fail("all-token victim not sent with P, its data and its dirty bit");
          end
          model[i].releases_due++;
          home_data++;
        end else if (!model[i].state.prio) begin
          if (out_o[r].tokens != model[i].state.tokens || out_o[r].prio || out_o[r].dirty ||
              out_o[r].data_src != SRC_NONE) begin
            fail("victim without P not sent as a bare token message");
          end
          home_tokens++;
        end else begin
          fail("victim with P and fewer than 16 tokens sent home");
        end
        model[i].sent = 1'b1;
        if (out_o[r].data_src == SRC_VICTIM) begin
          release_pending.push_back('{idx: i, delay: 3 + rnd(10), ring: r});
        end
      end
    end
    if (collect_valid_o && collect_ready_i && model[collect_o.victim].claimed) begin
      check_drop(int'(collect_o.victim), collect_o.addr);
    end else if (collect_valid_o && collect_ready_i) begin
      i = int'(collect_o.victim);
      check_send(i, int'(line_ring(CFG, model[i].addr)));
      if (collect_o.kind != ALLOC_COLLECT || collect_o.addr != model[i].addr ||
          collect_o.way != model[i].way || collect_o.state.tokens != model[i].state.tokens ||
          !collect_o.state.prio || collect_o.state.dirty != model[i].dirty) begin
        fail("collect with the wrong line or state");
      end
      if (!model[i].state.prio || model[i].state.tokens == 16) fail("collect for the wrong case");
      model[i].handed = 1'b1;
      model[i].releases_due++;
      collects++;
      collect_pending.push_back('{idx: i, addr: model[i].addr, delay: collect_delay + rnd(4)});
    end

    // A COLLECT injected by the stop; the MSHR releases the entry once it completes
    for (int r = 0; r < MaxRings; r++) begin
      if (req_inject_valid_i[r] && req_inject_ready_i[r] && req_inject_i[r].kind == REQ_COLLECT) begin
        i = entry_of(req_inject_i[r].addr);
        if (i < 0 || !model[i].handed || model[i].sent || model[i].claimed) begin
          fail($sformatf("COLLECT injected for line %h with no handed entry", req_inject_i[r].addr));
        end else begin
          model[i].sent = 1'b1;
          collects_sent++;
          for (int k = 0; k < collect_pending.size(); k++) begin
            if (collect_pending[k].idx == i) begin
              collect_pending.delete(k);
              break;
            end
          end
          release_pending.push_back('{idx: i, delay: 20 + rnd(40), ring: r});
        end
      end
    end

    // Releases and claims issued last cycle
    for (int r = 0; r < MaxRings; r++) begin
      if (release_i[r].valid) begin
        model[release_i[r].idx].released = 1'b1;
        model[release_i[r].idx].releases_due--;
      end
      if (claim_i[r].valid) begin
        i = int'(claim_i[r].idx);
        model[i].claimed = 1'b1;
        claims++;
        if (model[i].handed) begin
          // The MSHR drops a COLLECT that has nothing left to collect
          for (int k = 0; k < collect_pending.size(); k++) begin
            if (collect_pending[k].idx == i) begin
              collect_pending.delete(k);
              break;
            end
          end
          model[i].releases_due--;
          collects_dropped++;
        end
        model[i].releases_due++;
        release_pending.push_back('{idx: i, delay: 3 + rnd(10), ring: r});
      end
    end

    for (int k = 0; k < Victims; k++) begin
      if (freeing[k]) begin
        model[k].valid = 1'b0;
        freed++;
      end
    end

    drive_neighbours();
  endtask

  // Sent at most once, never claimed, prepared, and not in the snoop pipeline
  task automatic check_send(int i, int r);
    if (!model[i].valid || model[i].handed || model[i].sent || model[i].claimed) begin
      fail($sformatf("entry %0d sent twice or after a claim", i));
    end
    if (!model_prepared(i)) fail($sformatf("entry %0d sent before it was prepared", i));
    if (line_busy(model[i].addr)) fail($sformatf("entry %0d sent while its line is busy", i));
    if (int'(line_ring(CFG, model[i].addr)) != r) fail("message on the wrong ring");
  endtask

  // An entry stays while an offer of it waits to be taken
  function automatic bit waiting_offer(int i);
    for (int r = 0; r < MaxRings; r++) begin
      if (out_waiting[r] && int'(out_waited[r].victim) == i) return 1'b1;
    end
    return collect_waiting && int'(collect_waited.victim) == i;
  endfunction

  task automatic check_drop(int i, line_addr_t addr);
    if (!model[i].valid || model[i].addr != addr || model[i].handed || model[i].sent) begin
      fail($sformatf("entry %0d dropped after it was sent", i));
    end
    offers_dropped++;
  endtask

  task automatic check_view();
    for (int k = 0; k < Victims; k++) begin
      if (view_o[k].valid != model[k].valid) begin
        fail($sformatf(
             "view of entry %0d valid %0d, expected %0d", k, view_o[k].valid, model[k].valid));
        continue;
      end
      if (!model[k].valid) continue;
      if (view_o[k].addr != model[k].addr || view_o[k].way != model[k].way ||
          view_o[k].state.tokens != model[k].state.tokens ||
          view_o[k].state.prio != model[k].state.prio ||
          view_o[k].state.dirty != model[k].dirty) begin
        fail($sformatf("view of entry %0d shows the wrong line or state", k));
      end
      if (view_o[k].unsent != !(model[k].sent || model[k].claimed)) begin
        fail($sformatf("view of entry %0d unsent %0d", k, view_o[k].unsent));
      end
      if (view_o[k].prepared != model_prepared(k)) begin
        fail(
            $sformatf(
            "view of entry %0d prepared %0d, expected %0d", k, view_o[k].prepared, model_prepared(k)
            ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Driving the DUT's inputs for the next cycle
  // ---------------------------------------------------------------------------
  int unsigned next_line = 1;

  task automatic drive_neighbours();
    int i;
    int pick;
    victim_req_t request;

    // Victims from the core port, held until taken
    if (!victim_shown && rate_victim != 0 && chance(rate_victim)) begin
      victim_queue.push_back(random_victim());
    end
    if (!victim_shown && victim_queue.size() != 0) begin
      request = victim_queue.pop_front();
      victim_i <= request;
      victim_shown = 1'b1;
    end
    victim_valid_i <= victim_shown;

    // Probe answers in any order, each named by the tag of its probe
    probe_done_i <= '0;
    pick = -1;
    for (int k = 0; k < probe_pending.size(); k++) begin
      if (probe_pending[k].delay > 0) begin
        probe_pending[k].delay--;
      end else if (pick < 0 || chance(50)) begin
        pick = k;
      end
    end
    if (pick >= 0) begin
      probe_done_i <= '{
          valid: 1'b1,
          tag: probe_pending[pick].tag,
          had_copy: 1'b1,
          dirty: probe_pending[pick].dirty
      };
      probe_done_idx = int'(probe_pending[pick].idx);
      if (pick != 0) probes_passed++;
      probe_pending.delete(pick);
    end

    // Captures, answered in any order
    capture_done_i <= '0;
    for (int k = 0; k < capture_pending.size(); k++) begin
      if (capture_pending[k].delay > 0) begin
        capture_pending[k].delay--;
      end else begin
        capture_done_i <= '{valid: 1'b1, idx: victim_idx_t'(capture_pending[k].idx)};
        capture_pending.delete(k);
        break;
      end
    end

    // Releases wait for prepared, as the snoop engine's descriptors do
    release_i <= '0;
    for (int r = 0; r < MaxRings; r++) begin
      for (int k = 0; k < release_pending.size(); k++) begin
        i = int'(release_pending[k].idx);
        if (release_pending[k].ring != r) continue;
        if (release_pending[k].delay > 0) begin
          release_pending[k].delay--;
        end else if (model_prepared(i)) begin
          release_i[r] <= '{valid: 1'b1, idx: victim_idx_t'(i)};
          release_pending.delete(k);
          break;
        end
      end
    end

    snoop_model();
    inject_model();

    probe_ready_i   <= !chance(stall_probe);
    capture_ready_i <= !chance(stall_capture);
    tag_upd_ready_i <= !chance(stall_tag);
    out_room[0]     <= !chance(stall_out);
    out_room[1]     <= !chance(stall_out);
    collect_room    <= !chance(stall_collect);
  endtask

  function automatic victim_req_t random_victim();
    victim_req_t request;
    int unsigned kind;
    request.addr = line_addr_t'({next_line, 2'(rnd(4))});
    next_line++;
    request.way = way_idx_t'(rnd(8));
    request.state = '0;
    kind = rnd(3);
    if (kind == 0) begin
      request.state.tokens = 16;
      request.state.prio = 1'b1;
      request.state.dirty = chance(50);
      request.state.l1_present = chance(50);
      request.state.l1_unique = request.state.l1_present && chance(50);
    end else if (kind == 1) begin
      request.state.tokens = token_count_t'(1 + rnd(15));
      request.state.l1_present = chance(50);
    end else begin
      request.state.tokens = token_count_t'(1 + rnd(15));
      request.state.prio = 1'b1;
      request.state.dirty = chance(50);
      request.state.l1_present = chance(50);
    end
    return request;
  endfunction

  // Snoops: a line passes stages 0 to 3, and a claim is decided at stage 1
  // from the view as it stood when the request was at stage 0
  task automatic snoop_model();
    int i;
    for (int r = 0; r < MaxRings; r++) begin
      for (int s = SnoopStages - 1; s > 0; s--) snoop_pipe[r][s] = snoop_pipe[r][s-1];
      snoop_pipe[r][0].valid = 1'b0;
    end
    claim_i <= '0;
    for (int r = 0; r < MaxRings; r++) begin
      if (snoop_pipe[r][1].valid && snoop_pipe[r][1].claim) begin
        i = int'(snoop_pipe[r][1].idx);
        if (model[i].valid && !model[i].sent && !model[i].claimed && model[i].addr ==
            snoop_pipe[r][1].addr) begin
          claim_i[r] <= '{valid: 1'b1, idx: victim_idx_t'(i)};
        end
      end
    end
    if (rate_busy != 0 && chance(rate_busy)) begin
      i = rnd(Victims);
      if (model[i].valid) begin
        int r;
        r = int'(line_ring(CFG, model[i].addr));
        if (!snoop_pipe[r][0].valid) begin
          snoop_pipe[r][0] = '{
              valid: 1'b1,
              addr: model[i].addr,
              idx: i,
              claim: view_o[i].unsent && chance(rate_claim) && !claim_pending(i)
          };
        end
      end
    end
    for (int r = 0; r < MaxRings; r++) begin
      for (int s = 0; s < SnoopStages; s++) begin
        busy_i[r][s].valid <= snoop_pipe[r][s].valid;
        busy_i[r][s].addr  <= snoop_pipe[r][s].addr;
      end
    end
    if (forced_busy.valid) busy_i[int'(line_ring(CFG, forced_busy.addr))][3] <= forced_busy;
  endtask

  // The stop's request injections: due COLLECTs, offered while their line is
  // not busy, and unrelated requests, some for victim lines
  function automatic bit busy_next(line_addr_t addr);
    for (int r = 0; r < MaxRings; r++) begin
      for (int s = 0; s < SnoopStages; s++) begin
        if (snoop_pipe[r][s].valid && snoop_pipe[r][s].addr == addr) return 1'b1;
      end
    end
    return forced_busy.valid && forced_busy.addr == addr;
  endfunction

  task automatic inject_model();
    int r;
    bit [MaxRings-1:0] offered;
    offered = '0;
    req_inject_valid_i <= '0;
    req_inject_i <= '0;
    for (int k = 0; k < collect_pending.size(); k++) begin
      if (collect_pending[k].delay > 0) collect_pending[k].delay--;
    end
    for (int k = 0; k < collect_pending.size(); k++) begin
      r = int'(line_ring(CFG, collect_pending[k].addr));
      if (collect_pending[k].delay == 0 && !offered[r] && !busy_next(collect_pending[k].addr)) begin
        offered[r] = 1'b1;
        req_inject_valid_i[r] <= 1'b1;
        req_inject_i[r] <= '{
            valid: 1'b1,
            want: 1'b0,
            mark: 1'b0,
            addr: collect_pending[k].addr,
            kind: REQ_COLLECT,
            source: stop_id_i
        };
      end
    end
    for (r = 0; r < MaxRings; r++) begin
      if (!offered[r] && rate_noise != 0 && chance(rate_noise)) begin
        int i;
        line_addr_t addr;
        i = rnd(Victims);
        addr = line_addr_t'({rnd(4096), 1'(r)});
        if (model[i].valid && int'(line_ring(CFG, model[i].addr)) == r && chance(50)) begin
          addr = model[i].addr;
        end
        req_inject_valid_i[r] <= 1'b1;
        req_inject_i[r] <= '{
            valid: 1'b1,
            want: 1'b0,
            mark: 1'b0,
            addr: addr,
            kind: chance(50) ? REQ_GETS : REQ_GETM,
            source: stop_id_i
        };
      end
      req_inject_ready_i[r] <= !chance(stall_inject);
    end
  endtask

  function automatic bit claim_pending(int i);
    for (int r = 0; r < MaxRings; r++) begin
      for (int s = 0; s < SnoopStages; s++) begin
        if (snoop_pipe[r][s].valid && snoop_pipe[r][s].claim && snoop_pipe[r][s].idx == i) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed helpers
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk_i);
  endtask

  function automatic bit quiet();
    bit idle;
    idle = victim_queue.size() == 0 && !victim_shown;
    for (int k = 0; k < Victims; k++) if (model[k].valid) idle = 1'b0;
    return idle;
  endfunction

  task automatic wait_quiet(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!quiet()) begin
      @(posedge clk_i);
      waited++;
      if (waited > limit) begin
        for (int k = 0; k < Victims; k++) begin
          if (model[k].valid) $display("entry %0d %p", k, model[k]);
        end
        fail("evictions did not drain");
        return;
      end
    end
    wait_cycles(3);
  endtask

  function automatic victim_req_t make_victim(int line, int tokens, bit prio, bit dirty,
                                              bit l1_present);
    victim_req_t request;
    request.addr = line_addr_t'(line);
    request.way = way_idx_t'(line % 8);
    request.state = '0;
    request.state.tokens = token_count_t'(tokens);
    request.state.prio = prio;
    request.state.dirty = dirty;
    request.state.l1_present = l1_present;
    return request;
  endfunction

  // Claim an entry by sending a snoop through the pipeline
  task automatic snoop_claim(int i);
    int r;
    r = int'(line_ring(CFG, model[i].addr));
    @(posedge clk_i);
    snoop_pipe[r][0] = '{valid: 1'b1, addr: model[i].addr, idx: i, claim: 1'b1};
  endtask

  task automatic reset_dut();
    rst_ni <= 1'b0;
    @(posedge clk_i);
    for (int k = 0; k < Victims; k++) model[k].valid = 1'b0;
    victim_queue.delete();
    victim_shown = 1'b0;
    probe_pending.delete();
    capture_pending.delete();
    release_pending.delete();
    collect_pending.delete();
    req_inject_valid_i <= '0;
    for (int r = 0; r < MaxRings; r++) begin
      for (int s = 0; s < SnoopStages; s++) snoop_pipe[r][s].valid = 1'b0;
    end
    forced_busy = '0;
    victim_valid_i <= 1'b0;
    claim_i <= '0;
    release_i <= '0;
    busy_i <= '0;
    probe_done_i <= '0;
    capture_done_i <= '0;
    wait_cycles(3);
    rst_ni <= 1'b1;
    wait_cycles(2);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_three_cases();
    victim_queue.push_back(make_victim(32'h101, 16, 1'b1, 1'b1, 1'b1));
    victim_queue.push_back(make_victim(32'h102, 5, 1'b0, 1'b0, 1'b1));
    victim_queue.push_back(make_victim(32'h103, 9, 1'b1, 1'b0, 1'b0));
    victim_queue.push_back(make_victim(32'h104, 16, 1'b1, 1'b0, 1'b0));
    wait_quiet(500);
    if (home_data != 2 || home_tokens != 1 || collects != 1) begin
      fail($sformatf(
           "%0d data, %0d token and %0d collect messages", home_data, home_tokens, collects));
    end
  endtask

  task automatic test_claims();
    // Claimed before it is prepared: the probe is held back so the entry waits
    probe_delay = 40;
    victim_queue.push_back(make_victim(32'h201, 16, 1'b1, 1'b0, 1'b1));
    wait_cycles(8);
    snoop_claim(0);
    wait_cycles(10);
    if (!model[0].claimed || model_prepared(0)) fail("claim before prepared did not land");
    wait_quiet(500);
    probe_delay = 2;

    // Claimed after it is prepared, while the busy line holds its send
    forced_busy = '{valid: 1'b1, addr: 34'h202};
    victim_queue.push_back(make_victim(32'h202, 7, 1'b0, 1'b0, 1'b0));
    wait_cycles(30);
    if (!model_prepared(0) || model[0].sent) fail("busy line did not hold the prepared entry");
    snoop_claim(0);
    forced_busy = '0;
    wait_quiet(500);
    if (home_tokens != 0 || home_data != 0 || claims != 2) fail("claimed entries were also sent");

    // A claim of a P entry waits for its release
    forced_busy = '{valid: 1'b1, addr: 34'h203};
    victim_queue.push_back(make_victim(32'h203, 12, 1'b1, 1'b1, 1'b0));
    wait_cycles(12);
    snoop_claim(0);
    forced_busy = '0;
    wait_quiet(500);
    if (claims != 3) fail("third claim missing");
  endtask

  task automatic test_full_buffer();
    probe_delay = 60;
    for (int k = 0; k < Victims + 3; k++) begin
      victim_queue.push_back(make_victim(32'h300 + k, 16, 1'b1, 1'b0, 1'b1));
    end
    wait_cycles(40);
    if (victim_ready_o) fail("victim ready with the buffer full");
    if (taken_count != Victims)
      fail($sformatf("%0d victims taken, expected %0d", taken_count, Victims));
    probe_delay = 1;
    wait_quiet(3000);
    if (taken_count != Victims + 3) fail("not every victim was taken");
  endtask

  task automatic test_busy_hold();
    forced_busy = '{valid: 1'b1, addr: 34'h401};
    victim_queue.push_back(make_victim(32'h401, 16, 1'b1, 1'b0, 1'b0));
    victim_queue.push_back(make_victim(32'h402, 9, 1'b1, 1'b0, 1'b0));
    wait_cycles(50);
    if (model[0].sent) fail("victim sent while its line was busy");
    if (!model[1].sent) fail("an unrelated victim was held too");
    forced_busy = '{valid: 1'b1, addr: 34'h402};
    wait_quiet(500);
    forced_busy = '0;
  endtask

  // A request meets a victim k cycles after its COLLECT was handed to the MSHR
  // file, which injects it 4 cycles after the hand-off unless the line is busy.
  // Before the injection the entry answers and the COLLECT is dropped, after
  // it the entry is no longer shown.
  task automatic test_collect_window();
    int i;
    int unsigned claims_before;
    int unsigned sent_before;
    collect_delay = 4;
    for (int k = 0; k <= 8; k++) begin
      line_addr_t addr;
      addr = line_addr_t'(32'h500 + 32'(k) * 2);
      victim_queue.push_back(make_victim(int'(addr), 9, 1'b1, 1'(k % 2), 1'b0));
      i = -1;
      while (i < 0 || !model[i].handed) begin
        @(posedge clk_i);
        i = entry_of(addr);
      end
      claims_before = claims;
      sent_before = collects_sent;
      wait_cycles(k);
      if (!view_o[i].unsent && !model[i].sent) begin
        fail($sformatf("offset %0d: entry no longer shown before its COLLECT left", k));
      end
      snoop_claim(i);
      wait_quiet(500);
      if ((claims - claims_before) + (collects_sent - sent_before) != 1) begin
        fail($sformatf("offset %0d: %0d answers and %0d COLLECTs", k, claims - claims_before,
                       collects_sent - sent_before));
      end
    end
    if (collects != 9 || collects_sent + collects_dropped != 9 || collects_dropped != claims) begin
      fail($sformatf("%0d collects, %0d injected, %0d dropped, %0d claims", collects, collects_sent,
                     collects_dropped, claims));
    end
    if (collects_dropped == 0 || collects_sent == 0) begin
      fail("the sweep did not reach both sides of the injection");
    end
  endtask

  // Eight entries of every kind, with the outbound queue and the MSHR file
  // refusing them, so the buffer stays full. Two snoops then free two
  // entries, which take the two victims that waited, and everything drains.
  task automatic test_full_mixed();
    int i;
    stall_out = 100;
    stall_collect = 100;
    probe_delay = 6;
    victim_queue.push_back(make_victim(32'h601, 16, 1'b1, 1'b1, 1'b1));
    victim_queue.push_back(make_victim(32'h602, 16, 1'b1, 1'b0, 1'b0));
    victim_queue.push_back(make_victim(32'h603, 5, 1'b0, 1'b0, 1'b1));
    victim_queue.push_back(make_victim(32'h604, 3, 1'b0, 1'b0, 1'b0));
    victim_queue.push_back(make_victim(32'h605, 9, 1'b1, 1'b1, 1'b0));
    victim_queue.push_back(make_victim(32'h606, 12, 1'b1, 1'b0, 1'b1));
    victim_queue.push_back(make_victim(32'h607, 1, 1'b1, 1'b0, 1'b0));
    victim_queue.push_back(make_victim(32'h608, 15, 1'b0, 1'b0, 1'b1));
    victim_queue.push_back(make_victim(32'h609, 16, 1'b1, 1'b0, 1'b0));
    victim_queue.push_back(make_victim(32'h60a, 4, 1'b0, 1'b0, 1'b0));
    wait_cycles(80);
    if (taken_count != Victims || victim_ready_o || !victim_valid_i) begin
      fail($sformatf("%0d victims taken with the buffer full", taken_count));
    end
    for (int k = 0; k < Victims; k++) begin
      if (!model_prepared(k) || !view_o[k].unsent) fail($sformatf("entry %0d not held", k));
    end

    // A snoop for a victim without P and one for a COLLECT victim
    snoop_claim(entry_of(34'h604));
    snoop_claim(entry_of(34'h605));
    wait_cycles(40);
    if (taken_count != Victims + 2) begin
      fail($sformatf("%0d victims taken after two claims", taken_count));
    end

    stall_out = 0;
    stall_collect = 0;
    wait_quiet(1000);
    if (claims != 2 || home_data != 3 || home_tokens != 3 || collects != 2) begin
      fail($sformatf("%0d claims, %0d data, %0d token and %0d collect messages", claims,
                     home_data, home_tokens, collects));
    end
  endtask

  // A victim message or COLLECT that its taker refuses is still on offer when
  // a request for its line passes, as when an eviction with P crosses a
  // request. The offer stays up while the line is busy, the request takes the
  // victim, and the taker then drops the offer, so nothing is sent for it.
  task automatic test_offer_withdrawn();
    int i;
    line_addr_t addr;
    stall_out = 100;
    stall_collect = 100;
    for (int k = 0; k < 2; k++) begin
      addr = line_addr_t'(32'h701 + 32'(k));
      victim_queue.push_back(make_victim(int'(addr), k == 0 ? 16 : 9, 1'b1, 1'b1, 1'b0));
      i = -1;
      while (i < 0 || !(collect_valid_o || out_valid_o[line_ring(CFG, addr)])) begin
        @(posedge clk_i);
        i = entry_of(addr);
      end
      wait_cycles(3);
      snoop_claim(i);
      wait_cycles(8);
    end
    stall_out = 0;
    stall_collect = 0;
    wait_quiet(500);
    if (claims != 2 || collects != 0 || home_data != 0 || offers_dropped != 2) begin
      fail($sformatf("%0d claims, %0d COLLECTs, %0d data messages, %0d offers dropped", claims,
                     collects, home_data, offers_dropped));
    end
  endtask

  task automatic random_knobs();
    stall_probe = rnd(40);
    stall_capture = rnd(40);
    stall_tag = rnd(40);
    stall_out = rnd(50);
    stall_collect = rnd(50);
    stall_inject = rnd(50);
    collect_delay = rnd(12);
    rate_noise = rnd(30);
    probe_delay = 1 + rnd(6);
    capture_delay = 1 + rnd(6);
    rate_victim = 10 + rnd(50);
    rate_claim = 20 + rnd(50);
    rate_busy = 10 + rnd(50);
  endtask

  task automatic test_random(int unsigned length);
    random_knobs();
    wait_cycles(length);
    rate_victim = 0;
    rate_busy   = 0;
    wait_quiet(3000);
    if (taken_count < 100 || claims == 0 || collects == 0 || home_data == 0 || home_tokens == 0) begin
      fail("random run did not reach every case");
    end
  endtask

  task automatic test_reset_mid();
    random_knobs();
    wait_cycles(700);
    reset_dut();
    taken_count = 0;
    claims = 0;
    collects = 0;
    collects_sent = 0;
    collects_dropped = 0;
    home_data = 0;
    home_tokens = 0;
    test_random(2000);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ (64'(seed) * 64'hbf58_476d_1ce4_e5b9);
    void'(rnd(1));
    victim_i = '0;
    victim_valid_i = 1'b0;
    probe_ready_i = 1'b1;
    capture_ready_i = 1'b1;
    tag_upd_ready_i = 1'b1;
    out_room = '1;
    collect_room = 1'b1;
    req_inject_valid_i = '0;
    req_inject_i = '0;
    req_inject_ready_i = '1;
    forced_busy = '0;
    reset_dut();
    case (test_name)
      "three_cases": test_three_cases();
      "claims": test_claims();
      "full_buffer": test_full_buffer();
      "busy_hold": test_busy_hold();
      "collect_window": test_collect_window();
      "full_mixed": test_full_mixed();
      "offer_withdrawn": test_offer_withdrawn();
      "reset_mid": test_reset_mid();
      "random": test_random(10000);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("%s: %0d victims, %0d home with data, %0d home tokens, %0d collects (%0d injected, %0d dropped), %0d claims, %0d offers dropped",
             test_name, taken_count, home_data, home_tokens, collects, collects_sent,
             collects_dropped, claims, offers_dropped);
    $display("%s: %0d probes done ahead of an older one", test_name, probes_passed);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) $fatal(1, "watchdog: test still running after %0d cycles", cycle);
  end

endmodule
