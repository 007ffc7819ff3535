// L1 bus-functional model of one agent. Workers take load, store and evict
// commands from the agent's queue, up to line_jobs at a time per line; one clocked process
// drives and samples the five L1 channels, answers probes in order and
// performs granted stores. Every load and store goes through the reference model.
module tst_tb_l1 #(
  parameter tst_pkg::tst_cfg_t CFG = tst_pkg::TstCfgDefault,
  parameter type core_req_t = tst_pkg::core_req_t,
  parameter type core_wb_t = tst_pkg::core_wb_t,
  parameter type core_rsp_t = tst_pkg::core_rsp_t,
  parameter type probe_t = tst_pkg::probe_t,
  parameter type probe_rsp_t = tst_pkg::probe_rsp_t,
  parameter int unsigned WORKERS = 4
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  tst_pkg::stop_id_t stop_id_i,
  output logic              core_req_valid_o,
  input  logic              core_req_ready_i,
  output core_req_t         core_req_o,
  output logic              core_wb_valid_o,
  input  logic              core_wb_ready_i,
  output core_wb_t          core_wb_o,
  input  logic              core_rsp_valid_i,
  output logic              core_rsp_ready_o,
  input  core_rsp_t         core_rsp_i,
  input  logic              probe_valid_i,
  output logic              probe_ready_o,
  input  probe_t            probe_i,
  output logic              probe_rsp_valid_o,
  input  logic              probe_rsp_ready_i,
  output probe_rsp_t        probe_rsp_o
);

  import tst_pkg::*;
  import tst_tb_pkg::*;

  localparam int unsigned Ids = 2 ** CoreIdBits;

  typedef enum logic [1:0] {
    L1_INVALID,
    L1_SHARED,
    L1_UNIQUE
  } l1_state_e;

  typedef struct {
    bit used;
    bit accepted;
    bit seen;
    bit done;
    bit l1_hit;
    line_addr_t addr;
    op_e op;
    core_req_kind_e kind;
    longint unsigned offer_cycle;
    longint unsigned accept_cycle;
    longint unsigned first_beat_cycle;
    longint unsigned taken_cycle;
    grant_e grant;
    bit has_data;
    int unsigned beats;
    line_data_t data;
  } entry_t;

  typedef struct {
    line_addr_t addr;
    probe_kind_e kind;
    longint unsigned ready_at;
  } probe_entry_t;

  typedef struct {
    line_addr_t addr;
    longint unsigned when;
  } store_entry_t;

  // A writeback in the buffer, with its own copy of the line, so that two
  // writebacks of one line keep apart
  typedef struct {
    line_addr_t addr;
    line_data_t data;
  } wb_entry_t;

  int unsigned stop;
  int unsigned agent;
  assign stop  = 32'(stop_id_i);
  assign agent = 32'(stop_agent(32'(stop_id_i)));

  // L1 contents
  l1_state_e state[line_addr_t];
  line_data_t contents[line_addr_t];
  bit modified[line_addr_t];
  int unsigned jobs[line_addr_t];
  bit evicting[line_addr_t];
  int unsigned access_pending[line_addr_t];
  int unsigned line_order[line_addr_t][$];
  bit rsp_open[line_addr_t];
  bit wb_answered[line_addr_t];

  // Channel state
  entry_t table_q[Ids];
  int unsigned req_q[$];
  wb_entry_t wb_q[$];
  probe_entry_t probe_q[$];
  store_entry_t store_q[$];
  int unsigned epoch;
  int unsigned running;
  bit wb_second_beat;
  longint unsigned wb_beat_time;
  bit probe_announced;
  bit rsp_in_beat;
  int unsigned rsp_current_id;
  bit offer_held;
  core_req_t held_req;
  probe_rsp_t answer_beats[2];
  int unsigned answer_count;
  int unsigned answer_index;
  longint unsigned answer_first_cycle;
  bit extra_answer_on;
  bit extra_wb_on;
  longint unsigned probe_first_cycle;
  longint unsigned wb_start[line_addr_t];

  function automatic l1_state_e state_of(line_addr_t addr);
    return state.exists(addr) ? state[addr] : L1_INVALID;
  endfunction

  function automatic void install(line_addr_t addr, l1_state_e new_state, line_data_t value);
    state[addr] = new_state;
    contents[addr] = value;
    modified[addr] = 1'b0;
    env::l1_copy(stop, addr, 1'b1);
  endfunction

  function automatic void drop(line_addr_t addr);
    state[addr] = L1_INVALID;
    modified[addr] = 1'b0;
    env::l1_copy(stop, addr, 1'b0);
  endfunction

  // Written line into the writeback buffer
  function automatic void move_to_writeback(line_addr_t addr);
    wb_entry_t entry;
    entry.addr = addr;
    entry.data = contents[addr];
    wb_start[addr] = now + 64'(l1_wb_start_hold[stop]);
    drop(addr);
    wb_q.push_back(entry);
  endfunction

  // A writeback of the line in the buffer, sending or not
  function automatic bit wb_held(line_addr_t addr);
    foreach (wb_q[i]) begin
      if (wb_q[i].addr == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The newest copy of the line in the buffer
  function automatic line_data_t wb_newest(line_addr_t addr);
    for (int i = wb_q.size() - 1; i >= 0; i--) begin
      if (wb_q[i].addr == addr) return wb_q[i].data;
    end
    return '0;
  endfunction

  // A writeback of the line that has not sent its first beat yet
  function automatic bit wb_waiting(line_addr_t addr);
    foreach (wb_q[i]) begin
      if (wb_q[i].addr == addr && (i != 0 || !wb_second_beat)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // No request for a line while its writeback is under way. With early
  // evictions a test can also hold every request until the writebacks are
  // done and the gap it asked for has passed.
  function automatic bit may_offer(line_addr_t addr);
    if (wb_held(addr)) return 1'b0;
    if (l1_evict_early[stop] && wb_q.size() != 0) return 1'b0;
    return now >= wb_last_beat_cycle[stop] + 64'(l1_wb_req_gap[stop]);
  endfunction

  function automatic void perform_store(line_addr_t addr);
    if (state_of(addr) != L1_UNIQUE) begin
      env::fail($sformatf("L1 %0d: store to line %h without a unique copy", stop, addr));
    end
    contents[addr] = env::ref_store(stop, addr);
    modified[addr] = 1'b1;
  endfunction

  function automatic void schedule_store(line_addr_t addr);
    store_entry_t entry;
    entry.addr = addr;
    entry.when = now + 1;
    if (!fixed_timing && env::chance(knob_store_delay)) entry.when += 64'(env::urange(4));
    access_pending[addr] = access_pending.exists(addr) ? access_pending[addr] + 1 : 1;
    store_q.push_back(entry);
  endfunction

  function automatic void store_done(int unsigned index);
    line_addr_t addr = store_q[index].addr;
    perform_store(addr);
    if (access_pending[addr] > 1) access_pending[addr]--;
    else access_pending.delete(addr);
    store_q.delete(index);
  endfunction

  // Stores of earlier grants of a line go before the next answer for it is installed
  function automatic void flush_stores(line_addr_t addr);
    for (int index = 0; index < store_q.size();) begin
      if (store_q[index].addr == addr) store_done(index);
      else index++;
    end
  endfunction

  // Access served by the copy the L1 holds now, without a request
  function automatic bit l1_serves(op_e op, line_addr_t addr);
    return op == OP_LOAD ? state_of(addr) != L1_INVALID : state_of(addr) == L1_UNIQUE;
  endfunction

  function automatic void serve_from_l1(op_e op, line_addr_t addr);
    if (op == OP_LOAD) begin
      env::ref_check_load(stop, addr, contents[addr], state_of(addr) == L1_UNIQUE, "L1 hit");
    end else begin
      perform_store(addr);
    end
    l1_hits++;
  endfunction

  function automatic core_req_kind_e kind_for(op_e op, line_addr_t addr);
    if (op == OP_LOAD) return CORE_READ_SHARED;
    return state_of(addr) == L1_SHARED ? CORE_UPGRADE : CORE_READ_UNIQUE;
  endfunction

  // Last beat of a grant: install the line and check what the load sees
  function automatic void complete(int unsigned id);
    entry_t entry = table_q[id];
    line_addr_t addr = entry.addr;
    flush_stores(addr);
    for (int index = 0; index < line_order[addr].size(); index++) begin
      if (line_order[addr][index] == id) begin
        line_order[addr].delete(index);
        break;
      end
    end
    case (entry.kind)
      CORE_READ_SHARED: begin
        if (!entry.has_data) begin
          env::fail($sformatf("L1 %0d: dataless answer to a read-shared, line %h", stop, addr));
        end
        if (entry.grant == GRANT_UNIQUE && !CFG.EXCLUSIVE_GRANT) begin
          env::fail($sformatf(
                    "L1 %0d: read-shared of line %h granted unique without the option", stop, addr
                    ));
        end
        install(addr, entry.grant == GRANT_UNIQUE ? L1_UNIQUE : L1_SHARED, entry.data);
        env::count_cover(
            entry.grant == GRANT_UNIQUE ? "read-shared granted unique" :
                   "read-shared granted shared");
        env::ref_check_load(stop, addr, entry.data, entry.grant == GRANT_UNIQUE, "data grant");
      end
      default: begin
        if (entry.grant != GRANT_UNIQUE) begin
          env::fail($sformatf("L1 %0d: %s of line %h granted shared", stop, entry.kind.name(), addr
                    ));
        end
        if (entry.has_data) begin
          if (entry.kind == CORE_UPGRADE && state_of(addr) != L1_INVALID) begin
            env::fail($sformatf("L1 %0d: upgrade of line %h answered with data while the L1 holds a %s copy",
                                stop, addr, state_of(addr) == L1_UNIQUE ? "unique" : "shared"));
          end
          install(addr, L1_UNIQUE, entry.data);
        end else if (entry.kind != CORE_UPGRADE) begin
          env::fail($sformatf("L1 %0d: dataless answer to a read-unique, line %h", stop, addr));
        end else if (state_of(addr) == L1_INVALID) begin
          env::fail($sformatf(
                    "L1 %0d: dataless upgrade of line %h after its copy was collected", stop, addr
                    ));
        end else begin
          state[addr] = L1_UNIQUE;
          env::count_cover("dataless upgrade grant");
        end
        if (entry.kind == CORE_UPGRADE && entry.has_data)
          env::count_cover("upgrade answered with data");
        env::ref_check_load(stop, addr, contents[addr], 1'b1, "unique grant");
        schedule_store(addr);
      end
    endcase
    table_q[id].done = 1'b1;
  endfunction

  // A writeback dropped because we answered a probe from the buffer must show
  // its first beat before we take another response for its line. The ready is
  // registered, so while such a beat is due we raise it only for a beat whose
  // line we already know: one that waits, or the second beat of a response.
  function automatic bit rsp_waits_for_writeback();
    if (wb_answered.size() == 0) return 1'b0;
    if (!core_rsp_valid_i || core_rsp_ready_o && core_rsp_i.last) return 1'b1;
    return wb_answered.exists(table_q[core_rsp_i.id].addr);
  endfunction

  // Responses to one line come in acceptance order
  function automatic void check_order(int unsigned id);
    line_addr_t addr = table_q[id].addr;
    if (!line_order.exists(addr) || line_order[addr].size() == 0 || line_order[addr][0] != id) begin
      env::fail($sformatf(
                "L1 %0d: response %0d for line %h out of acceptance order, expected %s",
                stop,
                id,
                addr,
                line_order.exists(
                  addr
                ) && line_order[addr].size() != 0 ? $sformatf(
                  "response %0d", line_order[addr][0]
                ) : "none"
                ));
    end
  endfunction

  // Probe answer, taken from the copy or from the writeback buffer
  function automatic void prepare_answer(probe_entry_t probe);
    line_addr_t addr = probe.addr;
    bit had_copy = 1'b0;
    bit dirty = 1'b0;
    line_data_t value = '0;
    bit had_copy_of_cache = state_of(addr) != L1_INVALID;
    env::count_cover({"probe ", probe.kind.name()});
    if (wb_held(addr) && state_of(addr) == L1_INVALID) begin
      env::count_cover("probe answered from the writeback buffer");
      if (wb_waiting(addr)) wb_answered[addr] = 1'b1;
      had_copy = 1'b1;
      dirty = 1'b1;
      value = wb_newest(addr);
    end else if (state_of(addr) != L1_INVALID) begin
      had_copy = 1'b1;
      dirty = modified[addr];
      value = contents[addr];
      if (probe.kind == PROBE_INVALIDATE) begin
        drop(addr);
      end else begin
        state[addr] = L1_SHARED;
        modified[addr] = 1'b0;
      end
    end
    if (dirty) env::count_cover("probe answered dirty");
    env::cover_probe(probe.kind, had_copy, dirty, wb_held(addr) && !had_copy_of_cache);
    answer_index = 0;
    answer_count = dirty ? 2 : 1;
    for (int beat = 0; beat < 2; beat++) begin
      answer_beats[beat] = '0;
      answer_beats[beat].had_copy = had_copy;
      answer_beats[beat].dirty = dirty;
      answer_beats[beat].last = !dirty || beat == 1;
      answer_beats[beat].data = dirty ? value[beat*BeatBits+:BeatBits] : '0;
    end
  endfunction

  // A beat a test added goes before the next beat of our own answer
  function automatic bit extra_answer_due();
    if (l1_extra_answer[stop].size() == 0) return 1'b0;
    case (l1_extra_answer_slot[stop])
      EXTRA_NO_PROBE: return answer_count == 0 && probe_q.size() == 0;
      EXTRA_BEFORE_FIRST: return answer_count != 0 && answer_index == 0;
      default: return answer_count == 2 && answer_index == 1;
    endcase
  endfunction

  function automatic void take_beat();
    int unsigned id = 32'(core_rsp_i.id);
    entry_t entry = table_q[id];
    if (!rsp_in_beat) begin
      check_order(id);
      table_q[id].taken_cycle = now;
      if (wb_answered.exists(entry.addr)) begin
        env::fail($sformatf(
                  "L1 %0d: response %0d for line %h taken before its writeback's first beat",
                  stop, id, entry.addr));
      end
    end
    if (rsp_in_beat && id != rsp_current_id) begin
      env::fail($sformatf(
                "L1 %0d: response %0d interleaved with response %0d", stop, id, rsp_current_id));
    end
    if (!core_rsp_i.has_data) begin
      if (!core_rsp_i.last || entry.beats != 0) begin
        env::fail($sformatf(
                  "L1 %0d: dataless beat of response %0d is not a lone last beat", stop, id));
      end
      table_q[id].has_data = 1'b0;
      table_q[id].grant = core_rsp_i.grant;
      rsp_in_beat = 1'b0;
      rsp_open.delete(entry.addr);
      complete(id);
      return;
    end
    if (entry.beats >= BeatsPerLine || core_rsp_i.last != (entry.beats == BeatsPerLine - 1)) begin
      env::fail(
          $sformatf(
          "L1 %0d: beat %0d of response %0d has last %0d", stop, entry.beats, id, core_rsp_i.last));
    end
    if (entry.beats != 0 && core_rsp_i.grant != entry.grant) begin
      env::fail($sformatf("L1 %0d: grant changes between beats of response %0d", stop, id));
    end
    table_q[id].data[(entry.beats%BeatsPerLine)*BeatBits+:BeatBits] = core_rsp_i.data;
    table_q[id].beats = entry.beats + 1;
    table_q[id].grant = core_rsp_i.grant;
    table_q[id].has_data = 1'b1;
    rsp_in_beat = !core_rsp_i.last;
    rsp_current_id = id;
    if (core_rsp_i.last) begin
      rsp_open.delete(entry.addr);
      complete(id);
    end
  endfunction

  // Handshake trace, with +trace
  always @(posedge clk_i) begin
    if (trace_l1 && rst_ni) begin
      if (core_req_valid_o && core_req_ready_i) begin
        $display("[%0d] L1 %0d: request %0d %s %h", now, stop, core_req_o.id,
                 core_req_o.kind.name(), core_req_o.addr);
      end
      if (core_rsp_valid_i && core_rsp_ready_o) begin
        $display("[%0d] L1 %0d: response %0d %s data %0d last %0d", now, stop, core_rsp_i.id,
                 core_rsp_i.grant.name(), core_rsp_i.has_data, core_rsp_i.last);
      end
      if (core_wb_valid_o && core_wb_ready_i) begin
        $display("[%0d] L1 %0d: writeback %h last %0d", now, stop, core_wb_o.addr, core_wb_o.last);
      end
      if (probe_valid_i && probe_ready_o) begin
        $display("[%0d] L1 %0d: probe %s %h", now, stop, probe_i.kind.name(), probe_i.addr);
      end
      if (probe_rsp_valid_o && probe_rsp_ready_i) begin
        $display("[%0d] L1 %0d: probe answer had %0d dirty %0d last %0d", now, stop,
                 probe_rsp_o.had_copy, probe_rsp_o.dirty, probe_rsp_o.last);
      end
    end
  end

  // Channels
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_req_valid_o <= 1'b0;
      core_req_o <= '0;
      core_wb_valid_o <= 1'b0;
      core_wb_o <= '0;
      core_rsp_ready_o <= 1'b0;
      probe_ready_o <= 1'b0;
      probe_rsp_valid_o <= 1'b0;
      probe_rsp_o <= '0;
      epoch++;
      running = 0;
      state.delete();
      contents.delete();
      modified.delete();
      jobs.delete();
      evicting.delete();
      access_pending.delete();
      line_order.delete();
      rsp_open.delete();
      wb_answered.delete();
      wb_start.delete();
      for (int id = 0; id < Ids; id++) table_q[id].used = 1'b0;
      req_q.delete();
      wb_q.delete();
      probe_q.delete();
      store_q.delete();
      wb_second_beat = 1'b0;
      probe_announced = 1'b0;
      rsp_in_beat = 1'b0;
      answer_count = 0;
      extra_answer_on = 1'b0;
      extra_wb_on = 1'b0;
      offer_held = 1'b0;
      first_ready_cycle[stop] = 0;
    end else begin
      bit req_busy;
      bit wb_busy;
      bit answer_busy;
      bit opened;
      bit rsp_ready;

      // Ready outputs of the L2 stay low in reset; note the first request slot after it
      if (core_req_ready_i && first_ready_cycle[stop] == 0) first_ready_cycle[stop] = now;

      // Own offers: the kind fits the copy held when valid rises, and the
      // request is held unchanged until taken
      if (offer_held) begin
        if (!core_req_valid_o || core_req_o != held_req) begin
          env::fail(
              $sformatf(
              "L1 %0d: request %0d withdrawn or changed before it was accepted", stop, held_req.id
              ));
        end
      end else if (core_req_valid_o) begin
        automatic l1_state_e held = state_of(core_req_o.addr);
        if (core_req_o.kind == CORE_UPGRADE ? held != L1_SHARED : held != L1_INVALID) begin
          env::fail($sformatf(
                    "L1 %0d: offers %s %0d for line %h while it holds the line %s",
                    stop,
                    core_req_o.kind.name(),
                    core_req_o.id,
                    core_req_o.addr,
                    held.name()
                    ));
        end
      end
      offer_held = core_req_valid_o && !core_req_ready_i;
      held_req   = core_req_o;

      // Requests
      req_busy   = core_req_valid_o;
      if (core_req_valid_o && core_req_ready_i) begin
        automatic int unsigned id = req_q.pop_front();
        automatic line_addr_t  addr = table_q[id].addr;
        if (line_order.exists(addr) && line_order[addr].size() != 0) begin
          env::count_cover($sformatf(
                           "request accepted behind %0d of its line", line_order[addr].size()));
        end
        line_order[addr].push_back(id);
        table_q[id].accepted = 1'b1;
        table_q[id].accept_cycle = now;
        l2_requests++;
        req_busy = 1'b0;
      end

      // Responses: a first beat opens its line, the last closes it
      opened = 1'b0;
      if (core_rsp_valid_i && table_q[core_rsp_i.id].used && !table_q[core_rsp_i.id].seen) begin
        table_q[core_rsp_i.id].seen = 1'b1;
        table_q[core_rsp_i.id].first_beat_cycle = now;
        opened = 1'b1;
      end
      if (core_rsp_valid_i && core_rsp_ready_o) begin
        if (!table_q[core_rsp_i.id].used || !table_q[core_rsp_i.id].accepted) begin
          env::fail($sformatf(
                    "L1 %0d: response with id %0d that has no request", stop, core_rsp_i.id));
        end else begin
          take_beat();
        end
      end

      // Probes: never while a response for the line is open. A response
      // whose first beat shows in this cycle and is not taken counts as open.
      if (opened && !table_q[core_rsp_i.id].done) rsp_open[table_q[core_rsp_i.id].addr] = 1'b1;
      if (probe_valid_i && !probe_announced) begin
        probe_announced = 1'b1;
        probe_first_cycle = now;
        probes_seen++;
        if (l1_wb_on_probe[stop] && !rsp_open.exists(probe_i.addr)) begin
          flush_stores(probe_i.addr);
          if (state_of(probe_i.addr) == L1_UNIQUE && modified[probe_i.addr]) begin
            move_to_writeback(probe_i.addr);
            env::count_cover("line moved to the writeback buffer by a probe");
          end
        end
        if (rsp_open.exists(probe_i.addr)) begin
          env::fail($sformatf(
                    "L1 %0d: probe for line %h while its response is open", stop, probe_i.addr));
        end
      end
      if (probe_valid_i && probe_ready_o) begin
        probe_entry_t probe;
        probe.addr = probe_i.addr;
        probe.kind = probe_i.kind;
        probe.ready_at = now + 64'(probe_hold_cycles[stop]);
        if (!fixed_timing && knob_probe_delay != 0 && env::chance(knob_probe_delay))
          probe.ready_at += 64'(env::urange(probe_delay_max + 1));
        probe_q.push_back(probe);
        probe_announced = 1'b0;
      end
      rsp_ready = (fixed_timing || !env::chance(knob_rsp_stall)) && !rsp_hold[stop];
      probe_ready_o <= (fixed_timing || !env::chance(knob_probe_stall)) &&
          (probe_accept_hold[stop] == 0 ||
           probe_announced && now + 1 >= probe_first_cycle + 64'(probe_accept_hold[stop]));

      // Granted stores, performed before any probe of their line is answered
      for (int index = store_q.size() - 1; index >= 0; index--) begin
        if (store_q[index].when <= now) store_done(index);
      end

      // Probe answers, in probe order
      answer_busy = probe_rsp_valid_o;
      if (probe_rsp_valid_o && probe_rsp_ready_i && extra_answer_on) begin
        void'(l1_extra_answer[stop].pop_front());
        extra_answer_on = 1'b0;
        answer_busy = 1'b0;
      end else if (probe_rsp_valid_o && probe_rsp_ready_i) begin
        if (answer_index == 0) answer_first_cycle = now;
        answer_index++;
        answer_busy = 1'b0;
        if (answer_index == answer_count) begin
          env::note_probe_answer(stop, probe_q[0].addr, probe_q[0].kind, answer_beats[0].had_copy,
                                 answer_beats[0].dirty, answer_first_cycle);
          answer_count = 0;
          void'(probe_q.pop_front());
        end
      end
      if (!answer_busy) begin
        if (answer_count == 0 && probe_q.size() != 0 && probe_q[0].ready_at <= now &&
            !access_pending.exists(
                probe_q[0].addr
            ) && (fixed_timing || !env::chance(
                knob_probe_rsp_gap
            ))) begin
          prepare_answer(probe_q[0]);
        end
        if (extra_answer_due()) begin
          // A broken answer leaves the probed line's data undefined
          if (answer_count != 0) begin
            l1_extra_answer_line[stop] = probe_q[0].addr;
            data_undefined[probe_q[0].addr] = 1'b1;
          end
          probe_rsp_valid_o <= 1'b1;
          probe_rsp_o <= l1_extra_answer[stop][0];
          extra_answer_on = 1'b1;
        end else if (answer_count != 0 && (fixed_timing || !env::chance(knob_probe_rsp_gap))) begin
          probe_rsp_valid_o <= 1'b1;
          probe_rsp_o <= answer_beats[answer_index];
        end else begin
          probe_rsp_valid_o <= 1'b0;
        end
      end

      // Writebacks, two beats each
      wb_busy = core_wb_valid_o;
      if (core_wb_valid_o && core_wb_ready_i) begin
        wb_busy = 1'b0;
        if (extra_wb_on) begin
          void'(l1_extra_wb[stop].pop_front());
          extra_wb_on = 1'b0;
        end else if (wb_second_beat) begin
          wb_last_beat_cycle[stop] = now;
          wb_second_beat = 1'b0;
          void'(wb_q.pop_front());
        end else begin
          wb_first_beat_cycle[stop] = now;
          wb_second_beat = 1'b1;
          wb_beat_time   = now + 64'(wb_hold_cycles);
          if (!wb_waiting(wb_q[0].addr)) wb_answered.delete(wb_q[0].addr);
        end
      end
      if (!wb_busy) begin
        if (l1_extra_wb[stop].size() != 0 && !wb_second_beat) begin
          core_wb_valid_o <= 1'b1;
          core_wb_o <= l1_extra_wb[stop][0];
          extra_wb_on = 1'b1;
        end else if (wb_q.size() != 0 && (!wb_second_beat || now >= wb_beat_time) &&
            (wb_second_beat || !wb_start.exists(wb_q[0].addr) || now >= wb_start[wb_q[0].addr]) &&
            (fixed_timing || !env::chance(
                knob_wb_gap
            ))) begin
          core_wb_t beat;
          beat = '0;
          beat.addr = wb_q[0].addr;
          beat.last = wb_second_beat;
          beat.data = wb_q[0].data[(wb_second_beat?BeatBits : 0)+:BeatBits];
          core_wb_valid_o <= 1'b1;
          core_wb_o <= beat;
        end else begin
          core_wb_valid_o <= 1'b0;
        end
      end

      core_rsp_ready_o <= rsp_ready && !rsp_waits_for_writeback();

      // Next request. We take its kind from the copy as this cycle leaves it,
      // and queued accesses that the copy can serve complete here without one.
      if (!req_busy) begin
        while (req_q.size() != 0 && l1_serves(
            table_q[req_q[0]].op, table_q[req_q[0]].addr
        )) begin
          automatic int unsigned id = req_q.pop_front();
          serve_from_l1(table_q[id].op, table_q[id].addr);
          table_q[id].l1_hit = 1'b1;
          table_q[id].done   = 1'b1;
          env::count_cover("queued access served by the L1");
        end
        if (req_q.size() != 0 && may_offer(table_q[req_q[0]].addr) &&
            (fixed_timing || !env::chance(knob_req_gap))) begin
          automatic int unsigned id = req_q[0];
          core_req_t req;
          req = '0;
          req.id = core_id_t'(id);
          req.kind = kind_for(table_q[id].op, table_q[id].addr);
          req.addr = table_q[id].addr;
          table_q[id].kind = req.kind;
          table_q[id].offer_cycle = now + 1;
          if (line_order.exists(req.addr) && line_order[req.addr].size() != 0) begin
            env::count_cover("request offered while its line has one open");
          end
          core_req_valid_o <= 1'b1;
          core_req_o <= req;
        end else begin
          core_req_valid_o <= 1'b0;
        end
      end
    end
  end

  // Ready outputs in reset and just after it
  //
  // The check skips the sample taken at the first clock edge in reset. A flop
  // whose reset net started low saw no falling edge, so before that edge it
  // still holds its random start value in simulation. From that edge on it is
  // strict, and the walk keeps the request and writeback channels closed in
  // the first cycle after release.
  bit reset_armed = 1'b0;
  int unsigned edges_after_reset = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (reset_armed && (core_req_ready_i || core_wb_ready_i || probe_rsp_ready_i)) begin
        env::fail($sformatf("agent at stop %0d: ready output high during reset", stop));
      end
      reset_armed = 1'b1;
      edges_after_reset = 0;
    end else if (reset_armed && edges_after_reset < 2) begin
      if (core_req_ready_i || core_wb_ready_i) begin
        env::fail($sformatf(
                  "agent at stop %0d: ready output high in the first cycle after reset", stop));
      end
      edges_after_reset++;
    end
  end

  // ---------------------------------------------------------------------------
  // Workers
  // ---------------------------------------------------------------------------
  task automatic wait_cycle(int unsigned my_epoch, output bit aborted);
    @(posedge clk_i);
    aborted = epoch != my_epoch || !rst_ni;
  endtask

  task automatic send(int unsigned ticket, op_e op, line_addr_t addr, int unsigned my_epoch,
                      output bit served, output bit aborted);
    int id = -1;
    served  = 1'b0;
    aborted = 1'b0;
    while (id < 0) begin
      for (int candidate = 0; candidate < Ids; candidate++) begin
        if (!table_q[candidate].used) begin
          id = candidate;
          break;
        end
      end
      if (id < 0) begin
        wait_cycle(my_epoch, aborted);
        if (aborted) return;
      end
    end
    table_q[id].used = 1'b1;
    table_q[id].accepted = 1'b0;
    table_q[id].seen = 1'b0;
    table_q[id].done = 1'b0;
    table_q[id].l1_hit = 1'b0;
    table_q[id].addr = addr;
    table_q[id].op = op;
    table_q[id].kind = CORE_READ_SHARED;
    table_q[id].offer_cycle = 0;
    table_q[id].beats = 0;
    table_q[id].has_data = 1'b0;
    req_q.push_back(id);
    while (!table_q[id].done) begin
      wait_cycle(my_epoch, aborted);
      if (aborted) return;
    end
    if (table_q[id].l1_hit) begin
      served = 1'b1;
      results[ticket].l1_hit = 1'b1;
      table_q[id].used = 1'b0;
      return;
    end
    results[ticket].sent = 1'b1;
    results[ticket].kind = table_q[id].kind;
    results[ticket].grant = table_q[id].grant;
    results[ticket].has_data = table_q[id].has_data;
    results[ticket].data = table_q[id].data;
    results[ticket].offer_cycle = table_q[id].offer_cycle;
    results[ticket].accept_cycle = table_q[id].accept_cycle;
    results[ticket].first_beat_cycle = table_q[id].first_beat_cycle;
    results[ticket].taken_cycle = table_q[id].taken_cycle;
    table_q[id].used = 1'b0;
  endtask

  task automatic execute(cmd_t cmd, int unsigned my_epoch);
    bit aborted = 1'b0;
    bit served = 1'b0;
    line_addr_t addr = cmd.addr;
    case (cmd.op)
      OP_LOAD, OP_STORE: begin
        if (l1_serves(cmd.op, addr)) begin
          serve_from_l1(cmd.op, addr);
          results[cmd.ticket].l1_hit = 1'b1;
        end else begin
          send(cmd.ticket, cmd.op, addr, my_epoch, served, aborted);
          while (cmd.op == OP_STORE && !aborted && !served && access_pending.exists(
              addr
          )) begin
            wait_cycle(my_epoch, aborted);
          end
        end
      end
      default: begin
        if (state_of(addr) == L1_UNIQUE && modified[addr]) begin
          move_to_writeback(addr);
          while (!aborted && !l1_evict_early[stop] && wb_held(addr)) begin
            wait_cycle(my_epoch, aborted);
          end
        end else if (state_of(addr) != L1_INVALID) begin
          drop(addr);
        end
      end
    endcase
    if (!aborted) env::finish_ticket(cmd.ticket, 1'b0);
  endtask

  // Dispatch: one job per command, WORKERS in all. Loads and stores of one
  // line run together up to line_jobs, an eviction runs alone.
  function automatic bit may_start(cmd_t cmd);
    if (cmd.op == OP_EVICT) return !jobs.exists(cmd.addr);
    return !evicting.exists(cmd.addr) && (!jobs.exists(cmd.addr) || jobs[cmd.addr] < line_jobs);
  endfunction

  initial begin
    running = 0;
    forever begin
      @(posedge clk_i);
      while (rst_ni && running < WORKERS && cmd_q[agent].size() != 0 && may_start(
          cmd_q[agent][0]
      )) begin
        automatic cmd_t next = cmd_q[agent].pop_front();
        jobs[next.addr] = jobs.exists(next.addr) ? jobs[next.addr] + 1 : 1;
        if (next.op == OP_EVICT) evicting[next.addr] = 1'b1;
        running++;
        fork
          automatic cmd_t job = next;
          automatic int unsigned job_epoch = epoch;
          begin
            execute(job, job_epoch);
            if (epoch == job_epoch) begin
              if (jobs[job.addr] > 1) jobs[job.addr]--;
              else jobs.delete(job.addr);
              evicting.delete(job.addr);
              running--;
            end
          end
        join_none
      end
    end
  end

endmodule
