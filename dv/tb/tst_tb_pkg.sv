// Shared state of the top-level testbench
package tst_tb_pkg;

  import tst_pkg::*;

  localparam tst_cfg_t Cfg = tst_tb_cfg_pkg::Cfg;
  localparam int unsigned NumStops = Cfg.NUM_STOPS;
  localparam int unsigned MaxStops = 16;
  localparam logic [MaxStops-1:0] AgentMask = tst_tb_cfg_pkg::AgentMask;
  localparam int unsigned MemLatency = 60;
  localparam int unsigned WordsPerLine = LineBits / 64;
  localparam int unsigned HitLatency = 8;

  typedef logic [StopBits+LineAddrBits-1:0] key_t;

  // ---------------------------------------------------------------------------
  // Ring positions
  // ---------------------------------------------------------------------------
  typedef enum int {
    STOP_PASS,
    STOP_AGENT,
    STOP_MEM
  } stop_kind_e;

  function automatic stop_kind_e stop_kind(int unsigned stop);
    if (AgentMask[stop]) return STOP_AGENT;
    if (stop == int'(Cfg.MEM_STOP_ID[0]) || stop == int'(Cfg.MEM_STOP_ID[1])) return STOP_MEM;
    return STOP_PASS;
  endfunction

  function automatic int unsigned num_agents();
    int unsigned count = 0;
    for (int unsigned stop = 0; stop < NumStops; stop++) begin
      if (AgentMask[stop]) count++;
    end
    return count;
  endfunction

  function automatic int unsigned agent_stop(int unsigned agent);
    int unsigned count = 0;
    for (int unsigned stop = 0; stop < NumStops; stop++) begin
      if (AgentMask[stop]) begin
        if (count == agent) return stop;
        count++;
      end
    end
    return 0;
  endfunction

  function automatic int stop_agent(int unsigned stop);
    int count = 0;
    for (int unsigned index = 0; index < stop; index++) begin
      if (AgentMask[index]) count++;
    end
    return AgentMask[stop] ? count : -1;
  endfunction

  function automatic int unsigned home_stop(line_addr_t addr);
    return int'(line_home(Cfg, addr));
  endfunction

  function automatic int unsigned ring_of(line_addr_t addr);
    return int'(line_ring(Cfg, addr));
  endfunction

  // Hops from one stop to another on a line's ring
  function automatic int unsigned hops(int unsigned ring, int unsigned from, int unsigned to);
    return ring != 0 ? (from + NumStops - to) % NumStops : (to + NumStops - from) % NumStops;
  endfunction

  function automatic key_t key(int unsigned stop, line_addr_t addr);
    return {stop_id_t'(stop), addr};
  endfunction

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef struct {
    bit hit;
    ring_req_kind_e kind;
    int responder;
    int unsigned tokens;
    bit prio;
    grant_e grant;
  } pred_t;

  typedef enum int {
    EV_REQ,
    EV_TOK,
    EV_DATA,
    EV_TAKE
  } ev_kind_e;

  typedef struct {
    longint unsigned cycle;
    int unsigned ring;
    int unsigned stop;
    ev_kind_e kind;
    ring_req_kind_e req_kind;
    line_addr_t addr;
    int tokens;
    bit prio;
    bit dirty;
    bit store_pending;
    int unsigned dest;
    int unsigned fdest;
  } event_t;

  typedef struct {
    longint unsigned cycle;
    longint unsigned first_cycle;
    int unsigned stop;
    line_addr_t addr;
    probe_kind_e kind;
    bit had_copy;
    bit dirty;
  } probe_answer_t;

  typedef enum int {
    OP_LOAD,
    OP_STORE,
    OP_EVICT
  } op_e;

  typedef struct {
    int unsigned ticket;
    op_e op;
    line_addr_t addr;
  } cmd_t;

  typedef struct {
    bit done;
    bit aborted;
    bit l1_hit;
    bit sent;
    core_req_kind_e kind;
    grant_e grant;
    bit has_data;
    longint unsigned offer_cycle;
    longint unsigned accept_cycle;
    longint unsigned first_beat_cycle;
    longint unsigned taken_cycle;
    longint unsigned done_cycle;
    line_data_t data;
  } result_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  int unsigned errors;
  longint unsigned now;
  longint unsigned rng;

  // Reference model: per-line coherence order of stores and the latest value
  line_data_t ref_latest[line_addr_t];
  int unsigned ref_count[line_addr_t];
  int unsigned ref_position[int unsigned];
  int unsigned store_seq;
  bit [MaxStops-1:0] l1_copies[line_addr_t];
  int unsigned ref_loads;
  int unsigned ref_stores;
  longint unsigned last_store_cycle;
  int unsigned ref_writer[line_addr_t];

  // Token holdings seen by the ring monitor, and the ones the model predicts
  int mon_tokens[key_t];
  bit mon_prio_bit[key_t];
  int pred_tokens[key_t];
  bit pred_prio_bit[key_t];

  // Injections and takes seen by the ring monitor
  event_t events[$];

  // Probe answers of every L1, noted at the handshake of their last beat
  // with the cycle of their first
  probe_answer_t probe_answers[$];

  // L1 commands and their results
  cmd_t cmd_q[MaxStops][$];
  result_t results[int unsigned];
  int unsigned next_ticket;
  int unsigned open_tickets;
  bit touched[line_addr_t];
  bit poison[line_addr_t];

  // Lines whose data a broken L1 answer has left undefined until the next store
  bit data_undefined[line_addr_t];

  // Tokens and P bits planted on a line beyond its 16 and one P, counted when
  // a memory stop sends them. A stop may hold them until it drops them as its
  // error rules say, so the checks allow them, and the test takes them off
  // once it has seen the drop. Messages the memory stops send for a planted
  // line are not format checked.
  int unsigned extra_tokens[line_addr_t];
  int unsigned extra_prio[line_addr_t];
  bit planted[line_addr_t];

  // Planted messages as the memory stops send them, until the monitor sees them
  typedef struct {
    longint unsigned cycle;
    int unsigned stop;
    int unsigned ring;
    bit data;
    line_addr_t addr;
  } planted_send_t;

  planted_send_t planted_sends[$];

  // L1 timing knobs, percent of cycles
  int unsigned knob_req_gap;
  int unsigned knob_wb_gap;
  int unsigned knob_rsp_stall;
  int unsigned knob_probe_stall;
  int unsigned knob_probe_rsp_gap;
  int unsigned knob_store_delay;
  int unsigned wb_hold_cycles;
  int unsigned knob_probe_delay;
  int unsigned probe_delay_max;
  bit fixed_timing;
  bit trace_l1;

  // Cycles each L1 waits before it answers a probe, in either timing mode
  int unsigned probe_hold_cycles[MaxStops];

  // L1s that keep core_rsp_ready low, whatever the other knobs say
  bit [MaxStops-1:0] rsp_hold;

  // Commands the L1 model runs at once for one line; above one, its requests
  // for the line can merge into one MSHR
  int unsigned line_jobs = 1;

  // Writeback races of one L1. With l1_wb_on_probe the L1 moves a line it
  // holds written into its writeback buffer when a probe of that line is first
  // offered, and answers the probe from the buffer. probe_accept_hold keeps
  // probe_ready low for that many cycles after a probe is first offered. With
  // l1_evict_early an evict command ends once the line is in the buffer, so
  // later commands for the line queue while its beats go out, and the L1
  // offers no request until every writeback is done and l1_wb_req_gap cycles
  // have passed after the last beat was accepted (0 is the next cycle).
  // wb_last_beat_cycle notes that beat's cycle, wb_first_beat_cycle that of
  // the last first beat. l1_wb_start_hold delays the first beat of every
  // writeback by that many cycles after the line entered the buffer.
  bit [MaxStops-1:0] l1_wb_on_probe;
  int unsigned l1_wb_start_hold[MaxStops];
  int unsigned probe_accept_hold[MaxStops];
  bit [MaxStops-1:0] l1_evict_early;
  int unsigned l1_wb_req_gap[MaxStops];
  longint unsigned wb_last_beat_cycle[MaxStops];
  longint unsigned wb_first_beat_cycle[MaxStops];

  // Statistics
  longint unsigned first_ready_cycle[MaxStops];
  int unsigned probes_seen;
  int unsigned l1_hits;
  int unsigned l2_requests;
  int unsigned snoop_latency_count;
  int unsigned snoop_latency_max;
  int unsigned snoop_latency_hist[64];
  int unsigned snoop_latency_of[line_addr_t];

  // Messages a test places on the ring from a memory stop, and the memory's backlog
  ring_tok_t inject_tok_q[MaxStops][$];
  ring_data_t inject_data_q[MaxStops][$];
  int unsigned mem_backlog[MaxStops];

  // Background load on the data subrings: the memory stops send each other
  // lines of their own, homed at the receiver, with all 16 tokens, in every
  // slot whose number is not a multiple of filler_free_every
  bit filler_on;
  int unsigned filler_free_every;
  line_addr_t filler_line[2][2];

  // Random background load: each slot a memory stop may fill is loaded with
  // this chance in percent, drawn from the cycle so that every simulator
  // sees the same pattern; 0 keeps the fixed pattern above
  int unsigned filler_load_percent;

  // Slot use per ring and subring (0 requests, 1 tokens, 2 data), counted by
  // the ring monitor while slot_count_on is set. A reservation is a home slot
  // that comes back to its agent stop with the want bit set; it passes empty
  // when it also leaves that stop empty.
  bit slot_count_on;
  longint unsigned slot_cycles;
  longint unsigned slot_delivered[2][3];
  longint unsigned slot_reserved[2][3];
  longint unsigned slot_reserved_empty[2][3];

  // Memory stop whose background load also fills reserved slots, which holds
  // back the next stops' injections for as long as a test needs, or -1
  int hold_stop = -1;

  // Request load: while req_filler_on is set, each memory stop fills every free
  // request slot whose want bit is clear with a read of req_filler_line, and
  // removes its own requests when they come back, so nearly every slot carries
  // a request
  bit req_filler_on;
  line_addr_t req_filler_line[2];

  // Beats a test adds on one L1's writeback and probe-answer channels, each
  // held until accepted. Answer beats go at the point l1_extra_answer_slot
  // names, and l1_extra_answer_line notes the line of the probe they went with.
  typedef enum int {
    EXTRA_NO_PROBE,
    EXTRA_BEFORE_FIRST,
    EXTRA_BEFORE_SECOND
  } extra_slot_e;

  core_wb_t l1_extra_wb[MaxStops][$];
  probe_rsp_t l1_extra_answer[MaxStops][$];
  extra_slot_e l1_extra_answer_slot[MaxStops];
  line_addr_t l1_extra_answer_line[MaxStops];

  // Cover points: hits per named event
  int unsigned cover_count[string];

  // The test plan's cover points, also kept in the coverage data. The names
  // counted by count_cover map onto these; other names are counted only.
  typedef enum int {
    COVER_NONE,
    COVER_REQUEST_GETS,
    COVER_REQUEST_GETM,
    COVER_REQUEST_COLLECT,
    COVER_MEMORY_ANSWER,
    COVER_MEMORY_ANSWER_WIDENED,
    COVER_EVERYTHING_HANDED_ON,
    COVER_PRIO_AND_LINE_WITH_SOME_TOKENS,
    COVER_LINE_AND_TOKENS_WITHOUT_PRIO,
    COVER_TOKEN_ANSWER,
    COVER_ANSWER_WITH_STORE_PENDING,
    COVER_ANSWER_WITH_FDEST_BEYOND_DEST,
    COVER_VICTIM_HOME_WITH_ALL_TOKENS,
    COVER_TOKENS_HOME,
    COVER_COPY_TAKE,
    COVER_RETURN_FORMED,
    COVER_HOME_SLOT_RESERVED,
    COVER_PROBE_INVALIDATE,
    COVER_PROBE_DOWNGRADE,
    COVER_PROBE_ANSWERED_DIRTY,
    COVER_PROBE_ANSWERED_FROM_WRITEBACK,
    COVER_READ_SHARED_GRANTED_UNIQUE,
    COVER_READ_SHARED_GRANTED_SHARED,
    COVER_DATALESS_UPGRADE_GRANT,
    COVER_UPGRADE_ANSWERED_WITH_DATA,
    COVER_UPGRADE_COMPLETED_IN_L2,
    COVER_STORE_HIT_AFTER_EXCLUSIVE_GRANT,
    COVER_ALL_TOKENS_FROM_ANOTHER_AGENT,
    COVER_MERGED_READ_SHARED_OVER_ALL_TOKENS,
    COVER_VICTIM_BUFFER_FULL,
    COVER_REQUEST_MET_WAITING_VICTIM,
    COVER_COLLECT_OFFER_WAITED,
    COVER_COLLECT_OFFER_DROPPED,
    COVER_RETURN_OFFER_WAITED,
    COVER_RETURN_OFFER_DROPPED
  } cover_point_e;

  typedef enum int {
    PROBE_FOUND_NOTHING,
    PROBE_FOUND_CLEAN,
    PROBE_FOUND_DIRTY,
    PROBE_FOUND_WRITEBACK
  } probe_found_e;

  covergroup plan_cover_cg with function sample (cover_point_e point);
    plan: coverpoint point {
      bins request_gets = {COVER_REQUEST_GETS};
      bins request_getm = {COVER_REQUEST_GETM};
      bins request_collect = {COVER_REQUEST_COLLECT};
      bins memory_answer = {COVER_MEMORY_ANSWER};
      bins memory_answer_widened = {COVER_MEMORY_ANSWER_WIDENED};
      bins everything_handed_on = {COVER_EVERYTHING_HANDED_ON};
      bins prio_and_line_with_some_tokens = {COVER_PRIO_AND_LINE_WITH_SOME_TOKENS};
      bins line_and_tokens_without_prio = {COVER_LINE_AND_TOKENS_WITHOUT_PRIO};
      bins token_answer = {COVER_TOKEN_ANSWER};
      bins answer_with_store_pending = {COVER_ANSWER_WITH_STORE_PENDING};
      bins answer_with_fdest_beyond_dest = {COVER_ANSWER_WITH_FDEST_BEYOND_DEST};
      bins victim_home_with_all_tokens = {COVER_VICTIM_HOME_WITH_ALL_TOKENS};
      bins tokens_home = {COVER_TOKENS_HOME};
      bins copy_take = {COVER_COPY_TAKE};
      bins return_formed = {COVER_RETURN_FORMED};
      bins home_slot_reserved = {COVER_HOME_SLOT_RESERVED};
      bins probe_invalidate = {COVER_PROBE_INVALIDATE};
      bins probe_downgrade = {COVER_PROBE_DOWNGRADE};
      bins probe_answered_dirty = {COVER_PROBE_ANSWERED_DIRTY};
      bins probe_answered_from_writeback = {COVER_PROBE_ANSWERED_FROM_WRITEBACK};
      bins read_shared_granted_unique = {COVER_READ_SHARED_GRANTED_UNIQUE};
      bins read_shared_granted_shared = {COVER_READ_SHARED_GRANTED_SHARED};
      bins dataless_upgrade_grant = {COVER_DATALESS_UPGRADE_GRANT};
      bins upgrade_answered_with_data = {COVER_UPGRADE_ANSWERED_WITH_DATA};
      bins upgrade_completed_in_l2 = {COVER_UPGRADE_COMPLETED_IN_L2};
      bins store_hit_after_exclusive_grant = {COVER_STORE_HIT_AFTER_EXCLUSIVE_GRANT};
      bins all_tokens_from_another_agent = {COVER_ALL_TOKENS_FROM_ANOTHER_AGENT};
      bins merged_read_shared_over_all_tokens = {COVER_MERGED_READ_SHARED_OVER_ALL_TOKENS};
      bins victim_buffer_full = {COVER_VICTIM_BUFFER_FULL};
      bins request_met_waiting_victim = {COVER_REQUEST_MET_WAITING_VICTIM};
      bins collect_offer_waited = {COVER_COLLECT_OFFER_WAITED};
      bins collect_offer_dropped = {COVER_COLLECT_OFFER_DROPPED};
      bins return_offer_waited = {COVER_RETURN_OFFER_WAITED};
      bins return_offer_dropped = {COVER_RETURN_OFFER_DROPPED};
    }
  endgroup

  covergroup probe_cover_cg with function sample (probe_kind_e kind, probe_found_e found);
    probe_kind: coverpoint kind {
      bins invalidate = {PROBE_INVALIDATE};
      bins downgrade = {PROBE_DOWNGRADE};
    }
    probe_found: coverpoint found {
      bins nothing = {PROBE_FOUND_NOTHING};
      bins clean = {PROBE_FOUND_CLEAN};
      bins dirty = {PROBE_FOUND_DIRTY};
      bins writeback = {PROBE_FOUND_WRITEBACK};
    }
    kind_x_found: cross probe_kind, probe_found;
  endgroup

  function automatic cover_point_e plan_cover_point(string name);
    case (name)
      "request REQ_GETS": return COVER_REQUEST_GETS;
      "request REQ_GETM": return COVER_REQUEST_GETM;
      "request REQ_COLLECT": return COVER_REQUEST_COLLECT;
      "memory answer": return COVER_MEMORY_ANSWER;
      "memory answer widened by a later request": return COVER_MEMORY_ANSWER_WIDENED;
      "everything handed on": return COVER_EVERYTHING_HANDED_ON;
      "P and line handed on with some tokens": return COVER_PRIO_AND_LINE_WITH_SOME_TOKENS;
      "line and tokens without P": return COVER_LINE_AND_TOKENS_WITHOUT_PRIO;
      "token answer": return COVER_TOKEN_ANSWER;
      "answer with store-pending": return COVER_ANSWER_WITH_STORE_PENDING;
      "answer with fdest beyond dest": return COVER_ANSWER_WITH_FDEST_BEYOND_DEST;
      "victim home with all tokens": return COVER_VICTIM_HOME_WITH_ALL_TOKENS;
      "tokens home": return COVER_TOKENS_HOME;
      "copy take": return COVER_COPY_TAKE;
      "return formed": return COVER_RETURN_FORMED;
      "home slot reserved": return COVER_HOME_SLOT_RESERVED;
      "probe PROBE_INVALIDATE": return COVER_PROBE_INVALIDATE;
      "probe PROBE_DOWNGRADE": return COVER_PROBE_DOWNGRADE;
      "probe answered dirty": return COVER_PROBE_ANSWERED_DIRTY;
      "probe answered from the writeback buffer": return COVER_PROBE_ANSWERED_FROM_WRITEBACK;
      "read-shared granted unique": return COVER_READ_SHARED_GRANTED_UNIQUE;
      "read-shared granted shared": return COVER_READ_SHARED_GRANTED_SHARED;
      "dataless upgrade grant": return COVER_DATALESS_UPGRADE_GRANT;
      "upgrade answered with data": return COVER_UPGRADE_ANSWERED_WITH_DATA;
      "upgrade completed in the L2": return COVER_UPGRADE_COMPLETED_IN_L2;
      "store hit after an exclusive grant": return COVER_STORE_HIT_AFTER_EXCLUSIVE_GRANT;
      "all 16 tokens from another agent": return COVER_ALL_TOKENS_FROM_ANOTHER_AGENT;
      "merged read-shared over all 16 tokens": return COVER_MERGED_READ_SHARED_OVER_ALL_TOKENS;
      "victim buffer full": return COVER_VICTIM_BUFFER_FULL;
      "request met a waiting victim": return COVER_REQUEST_MET_WAITING_VICTIM;
      "evict COLLECT offer waited for a busy line": return COVER_COLLECT_OFFER_WAITED;
      "evict COLLECT offer dropped after a claim": return COVER_COLLECT_OFFER_DROPPED;
      "evict return offer waited for a busy line": return COVER_RETURN_OFFER_WAITED;
      "evict return offer dropped after a claim": return COVER_RETURN_OFFER_DROPPED;
      default: return COVER_NONE;
    endcase
  endfunction

  // Stop whose first reset is released one cycle after the others, or -1
  int late_stop = -1;

  // Ring activity and the drained-system check
  longint unsigned last_ring_activity;
  bit expect_quiet;

  // ---------------------------------------------------------------------------
  // Checks and models. Static methods keep one copy of each body in the build.
  // ---------------------------------------------------------------------------
  class env;

    static function void fail(string msg);
      errors++;
      $error("[%0d] %s", now, msg);
    endfunction

    static function void note_probe_answer(int unsigned stop, line_addr_t addr, probe_kind_e kind,
                                           bit had_copy, bit dirty, longint unsigned first_cycle);
      probe_answer_t answer;
      answer.cycle = now;
      answer.first_cycle = first_cycle;
      answer.stop = stop;
      answer.addr = addr;
      answer.kind = kind;
      answer.had_copy = had_copy;
      answer.dirty = dirty;
      probe_answers.push_back(answer);
    endfunction

    static plan_cover_cg plan_cover = new();
    static probe_cover_cg probe_cover = new();

    static function void count_cover(string name);
      cover_point_e point = plan_cover_point(name);
      cover_count[name] = cover_count.exists(name) ? cover_count[name] + 1 : 1;
      if (point != COVER_NONE) plan_cover.sample(point);
    endfunction

    static function void cover_probe(probe_kind_e kind, bit had_copy, bit dirty, bit writeback);
      probe_found_e found = !had_copy ? PROBE_FOUND_NOTHING :
          writeback ? PROBE_FOUND_WRITEBACK : dirty ? PROBE_FOUND_DIRTY : PROBE_FOUND_CLEAN;
      probe_cover.sample(kind, found);
    endfunction

    static function void report_cover();
      foreach (cover_count[name]) $display("cover %s %0d", name, cover_count[name]);
    endfunction

    // Random numbers, the same sequence in every simulator for one seed
    static function void seed(int unsigned value);
      rng = 64'h9e37_79b9_7f4a_7c15 ^ {32'h5bd1_e995, value};
    endfunction

    static function int unsigned rand32();
      rng ^= rng << 13;
      rng ^= rng >> 7;
      rng ^= rng << 17;
      return rng[31:0] ^ rng[63:32];
    endfunction

    static function int unsigned urange(int unsigned n);
      return (n == 0) ? 0 : rand32() % n;
    endfunction

    static function bit chance(int unsigned percent);
      return urange(100) < percent;
    endfunction

    // Every 64-bit word of a value names its position, the line and the store
    static function line_data_t line_value(line_addr_t addr, int unsigned seq);
      line_data_t value;
      for (int unsigned word = 0; word < WordsPerLine; word++) begin
        value[word*64+:64] = {4'(word), 28'(addr), seq};
      end
      return value;
    endfunction

    // -------------------------------------------------------------------------
    // Reference model
    // -------------------------------------------------------------------------
    static function line_data_t ref_value(line_addr_t addr);
      if (ref_latest.exists(addr)) return ref_latest[addr];
      return line_value(addr, 0);
    endfunction

    static function int unsigned ref_stores_of(line_addr_t addr);
      return ref_count.exists(addr) ? ref_count[addr] : 0;
    endfunction

    static function void l1_copy(int unsigned stop, line_addr_t addr, bit present);
      bit [MaxStops-1:0] copies = l1_copies.exists(addr) ? l1_copies[addr] : '0;
      copies[stop] = present;
      l1_copies[addr] = copies;
    endfunction

    static function bit has_l1_copy(int unsigned stop, line_addr_t addr);
      return l1_copies.exists(addr) && l1_copies[addr][stop];
    endfunction

    static function string describe_value(line_addr_t addr, line_data_t value);
      int unsigned seq = value[31:0];
      if (value != line_value(addr, seq)) return $sformatf("a corrupt value (seq field %0d)", seq);
      if (seq == 0) return "the initial value";
      if (!ref_position.exists(seq)) return $sformatf("store %0d, unknown to the model", seq);
      return $sformatf(
          "store %0d, number %0d of %0d in this line's order",
          seq,
          ref_position[seq] + 1,
          ref_stores_of(
              addr
          )
      );
    endfunction

    // All 16 tokens, and perhaps planted ones the stop has not dropped yet
    static function bit holds_all(int unsigned stop, line_addr_t addr);
      int held = mon_hold(stop, addr);
      int extra = extra_tokens.exists(addr) ? int'(extra_tokens[addr]) : 0;
      return held >= int'(TokensPerLine) && held <= int'(TokensPerLine) + extra;
    endfunction

    // Single writer: the agent holds all 16 tokens and no other L1 has a copy
    static function line_data_t ref_store(int unsigned stop, line_addr_t addr);
      bit [MaxStops-1:0] others;
      line_data_t value;
      if (!holds_all(stop, addr)) begin
        fail($sformatf(
             "store by stop %0d to line %h while it holds %0d tokens",
             stop,
             addr,
             mon_hold(
                 stop, addr
             )
             ));
      end
      others = l1_copies.exists(addr) ? l1_copies[addr] : '0;
      others[stop] = 1'b0;
      if (others != '0) begin
        fail($sformatf(
             "store by stop %0d to line %h while L1 copies remain at %b", stop, addr, others));
      end
      store_seq++;
      value = line_value(addr, store_seq);
      ref_position[store_seq] = ref_stores_of(addr);
      ref_count[addr] = ref_stores_of(addr) + 1;
      ref_latest[addr] = value;
      ref_writer[addr] = stop;
      data_undefined.delete(addr);
      ref_stores++;
      last_store_cycle = now;
      return value;
    endfunction

    // Every load sees the latest store in its line's order
    static function void ref_check_load(int unsigned stop, line_addr_t addr, line_data_t value,
                                        bit unique_copy, string how);
      int held = mon_hold(stop, addr);
      ref_loads++;
      if (held == 0 || (unique_copy && !holds_all(stop, addr))) begin
        fail($sformatf(
             "%s at stop %0d, line %h, while the agent holds %0d tokens", how, stop, addr, held));
      end
      if (value != ref_value(addr) && !data_undefined.exists(addr)) begin
        fail($sformatf(
             "%s at stop %0d, line %h: saw %s, expected %s",
             how,
             stop,
             addr,
             describe_value(
                 addr, value
             ),
             describe_value(
                 addr, ref_value(addr)
             )
             ));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Holdings seen by the monitor and predicted by the model
    // -------------------------------------------------------------------------
    static function int mon_hold(int unsigned stop, line_addr_t addr);
      key_t index = key(stop, addr);
      if (mon_tokens.exists(index)) return mon_tokens[index];
      return (stop_kind(stop) == STOP_MEM && home_stop(addr) == stop) ? int'(TokensPerLine) : 0;
    endfunction

    static function bit mon_prio(int unsigned stop, line_addr_t addr);
      key_t index = key(stop, addr);
      if (mon_prio_bit.exists(index)) return mon_prio_bit[index];
      return stop_kind(stop) == STOP_MEM && home_stop(addr) == stop;
    endfunction

    static function int pred_hold(int unsigned stop, line_addr_t addr);
      key_t index = key(stop, addr);
      if (pred_tokens.exists(index)) return pred_tokens[index];
      return (stop_kind(stop) == STOP_MEM && home_stop(addr) == stop) ? int'(TokensPerLine) : 0;
    endfunction

    static function bit pred_prio(int unsigned stop, line_addr_t addr);
      key_t index = key(stop, addr);
      if (pred_prio_bit.exists(index)) return pred_prio_bit[index];
      return stop_kind(stop) == STOP_MEM && home_stop(addr) == stop;
    endfunction

    static function void pred_set(int unsigned stop, line_addr_t addr, int tokens, bit prio);
      pred_tokens[key(stop, addr)]   = tokens;
      pred_prio_bit[key(stop, addr)] = prio;
    endfunction

    static function int pred_prio_holder(line_addr_t addr);
      for (int unsigned stop = 0; stop < NumStops; stop++) begin
        if (pred_prio(stop, addr)) return stop;
      end
      return -1;
    endfunction

    // A read-shared reaching the L2 of this stop, with no other request in flight
    static function pred_t pred_read(int unsigned stop, line_addr_t addr);
      pred_t result;
      int holder = pred_prio_holder(addr);
      int held = pred_hold(stop, addr);
      result.kind = REQ_GETS;
      result.responder = -1;
      result.tokens = 0;
      result.prio = 1'b0;
      result.hit = held > 0;
      if (!result.hit && holder >= 0) begin
        int holder_tokens = pred_hold(holder, addr);
        result.responder = holder;
        if (stop_kind(holder) == STOP_MEM || holder_tokens == 1) begin
          result.tokens = holder_tokens;
          result.prio   = 1'b1;
          pred_set(holder, addr, 0, 1'b0);
          pred_set(stop, addr, holder_tokens, 1'b1);
        end else begin
          result.tokens = 1;
          pred_set(holder, addr, holder_tokens - 1, 1'b1);
          pred_set(stop, addr, 1, 1'b0);
        end
      end
      held = pred_hold(stop, addr);
      result.grant = (held == TokensPerLine && Cfg.EXCLUSIVE_GRANT) ? GRANT_UNIQUE : GRANT_SHARED;
      return result;
    endfunction

    // A read-unique or upgrade reaching the L2 of this stop
    static function pred_t pred_write(int unsigned stop, line_addr_t addr);
      pred_t result;
      result.kind = REQ_GETM;
      result.responder = pred_prio_holder(addr);
      result.tokens = TokensPerLine - pred_hold(stop, addr);
      result.prio = !pred_prio(stop, addr);
      result.hit = pred_hold(stop, addr) == TokensPerLine;
      result.grant = GRANT_UNIQUE;
      for (int unsigned other = 0; other < NumStops; other++) begin
        if (other != stop) pred_set(other, addr, 0, 1'b0);
      end
      pred_set(stop, addr, TokensPerLine, 1'b1);
      return result;
    endfunction

    // The L2 of this stop evicts the line with no other request in flight. A
    // return without P ends at the first agent downstream that holds tokens.
    static function pred_t pred_evict(int unsigned stop, line_addr_t addr);
      pred_t result;
      int held = pred_hold(stop, addr);
      bit prio = pred_prio(stop, addr);
      int unsigned at = stop;
      result.hit = 1'b0;
      result.grant = GRANT_SHARED;
      result.tokens = held;
      result.prio = prio;
      result.kind = REQ_COLLECT;
      result.responder = -1;
      if (held == 0) return result;
      if (held == TokensPerLine || prio) begin
        for (int unsigned other = 0; other < NumStops; other++) pred_set(other, addr, 0, 1'b0);
        pred_set(home_stop(addr), addr, TokensPerLine, 1'b1);
        return result;
      end
      pred_set(stop, addr, 0, 1'b0);
      for (int unsigned step = 1; step < NumStops; step++) begin
        at = next_agent(at, ring_of(addr));
        if (pred_hold(at, addr) > 0) begin
          result.responder = at;
          pred_set(at, addr, pred_hold(at, addr) + held, pred_prio(at, addr));
          break;
        end
      end
      return result;
    endfunction

    static function void note_planted(int unsigned stop, int unsigned ring, bit data,
                                      line_addr_t addr);
      planted_send_t sent;
      if (!planted.exists(addr)) return;
      sent.cycle = now;
      sent.stop = stop;
      sent.ring = ring;
      sent.data = data;
      sent.addr = addr;
      planted_sends.push_back(sent);
    endfunction

    // A stop has dropped every planted token of a line, as the test has seen,
    // and holds what is left
    static function void drop_extra_tokens(int unsigned stop, line_addr_t addr, int left);
      int extra = extra_tokens.exists(addr) ? int'(extra_tokens[addr]) : 0;
      int held = mon_hold(stop, addr);
      if (held != left + extra) begin
        fail($sformatf(
             "stop %0d holds %0d tokens of line %h where it should have dropped %0d and kept %0d",
             stop,
             held,
             addr,
             extra,
             left
             ));
        return;
      end
      mon_tokens[key(stop, addr)] = left;
      extra_tokens.delete(addr);
    endfunction

    // -------------------------------------------------------------------------
    // Event log
    // -------------------------------------------------------------------------
    static function void log_event(int unsigned stop, int unsigned ring, ev_kind_e kind,
                                   line_addr_t addr, ring_req_kind_e req_kind, int tokens, bit prio,
                                   bit dirty, bit store_pending, int unsigned dest,
                                   int unsigned fdest);
      event_t record;
      record.cycle = now;
      record.ring = ring;
      record.stop = stop;
      record.kind = kind;
      record.req_kind = req_kind;
      record.addr = addr;
      record.tokens = tokens;
      record.prio = prio;
      record.dirty = dirty;
      record.store_pending = store_pending;
      record.dest = dest;
      record.fdest = fdest;
      events.push_back(record);
    endfunction

    static function string describe_event(event_t record);
      case (record.kind)
        EV_REQ:
        return $sformatf(
            "%0d: stop %0d ring %0d sends %s %h",
            record.cycle,
            record.stop,
            record.ring,
            record.req_kind.name(),
            record.addr
        );
        EV_TAKE:
        return $sformatf(
            "%0d: stop %0d takes %0d tokens%s of %h",
            record.cycle,
            record.stop,
            record.tokens,
            record.prio ? " with P" : "",
            record.addr
        );
        default:
        return $sformatf(
            "%0d: stop %0d ring %0d sends %s %h tokens %0d%s%s%s dest %0d fdest %0d",
            record.cycle,
            record.stop,
            record.ring,
            record.kind == EV_TOK ? "TOK" : "DATA",
            record.addr,
            record.tokens,
            record.prio ? " P" : "",
            record.dirty ? " dirty" : "",
            record.store_pending ? " sp" : "",
            record.dest,
            record.fdest
        );
      endcase
    endfunction

    static function void dump_events(line_addr_t addr);
      foreach (events[index]) begin
        if (events[index].addr == addr) $display("  %s", describe_event(events[index]));
      end
    endfunction

    static function int count_requests(int stop, line_addr_t addr, ring_req_kind_e kind);
      int count = 0;
      foreach (events[index]) begin
        if (events[index].kind == EV_REQ && (stop < 0 || events[index].stop == stop) &&
            events[index].addr == addr && events[index].req_kind == kind) begin
          count++;
        end
      end
      return count;
    endfunction

    static function int count_requests_any(line_addr_t addr);
      int count = 0;
      foreach (events[index]) begin
        if (events[index].kind == EV_REQ && events[index].addr == addr) count++;
      end
      return count;
    endfunction

    static function int count_sends(int unsigned stop, line_addr_t addr);
      int count = 0;
      foreach (events[index]) begin
        if (events[index].kind inside {EV_TOK, EV_DATA} && events[index].stop == stop &&
            events[index].addr == addr) begin
          count++;
        end
      end
      return count;
    endfunction

    // -------------------------------------------------------------------------
    // Expectations of the directed tests
    // -------------------------------------------------------------------------
    static function void check_pred(line_addr_t addr, string what);
      bit bad = 1'b0;
      for (int unsigned stop = 0; stop < NumStops; stop++) begin
        if (mon_hold(
                stop, addr
            ) != pred_hold(
                stop, addr
            ) || mon_prio(
                stop, addr
            ) != pred_prio(
                stop, addr
            )) begin
          bad = 1'b1;
        end
      end
      if (bad) begin
        fail($sformatf("%s: token holdings of line %h differ from the model", what, addr));
        for (int unsigned stop = 0; stop < NumStops; stop++) begin
          $display("  stop %0d: seen %0d%s, expected %0d%s", stop, mon_hold(stop, addr), mon_prio(
                   stop, addr) ? " with P" : "", pred_hold(stop, addr), pred_prio(stop, addr
                   ) ? " with P" : "");
        end
        dump_events(addr);
      end
    endfunction

    // Exactly one message from one stop to another with the given tokens
    static function void expect_send(int unsigned from, line_addr_t addr, int unsigned dest,
                                     ev_kind_e kind, int tokens, bit prio, string what);
      int found = 0;
      foreach (events[index]) begin
        if (events[index].kind == kind && events[index].stop == from &&
            events[index].addr == addr && events[index].dest == dest &&
            events[index].tokens == tokens && events[index].prio == prio) begin
          found++;
        end
      end
      if (found != 1) begin
        fail($sformatf(
             "%s: %0d %s messages from stop %0d to %0d with %0d tokens%s for line %h",
             what,
             found,
             kind == EV_TOK ? "token" : "data",
             from,
             dest,
             tokens,
             prio ? " and P" : "",
             addr
             ));
        dump_events(addr);
      end
    endfunction

    static function void expect_no_send(int unsigned from, line_addr_t addr, string what);
      if (count_sends(from, addr) != 0) begin
        fail($sformatf("%s: stop %0d sent a message for line %h", what, from, addr));
        dump_events(addr);
      end
    endfunction

    static function void expect_requests(int unsigned stop, line_addr_t addr, ring_req_kind_e kind,
                                         int count, string what);
      if (count_requests(stop, addr, kind) != count || count_requests_any(addr) != count) begin
        fail($sformatf(
             "%s: expected %0d %s from stop %0d for line %h and no other request",
             what,
             count,
             kind.name(),
             stop,
             addr
             ));
        dump_events(addr);
      end
    endfunction

    static function void expect_result(result_t result, bit sent, core_req_kind_e kind,
                                       grant_e grant, string what);
      if (result.aborted) fail($sformatf("%s: aborted", what));
      if (result.sent != sent) begin
        fail($sformatf("%s: %s", what, sent ? "no L2 request was sent" : "L2 request sent"));
      end
      if (sent && (result.kind != kind || result.grant != grant)) begin
        fail($sformatf(
             "%s: %s granted %s, expected %s granted %s",
             what,
             result.kind.name(),
             result.grant.name(),
             kind.name(),
             grant.name()
             ));
      end
    endfunction

    static function void expect_hit_latency(result_t result, string what);
      int unsigned latency = int'(result.first_beat_cycle - result.accept_cycle);
      $display("hit latency %s: %0d cycles", what, latency);
      if (latency != HitLatency) begin
        fail($sformatf(
             "%s: first beat %0d cycles after acceptance, expected %0d", what, latency, HitLatency
             ));
      end
    endfunction

    // An unknown bit under the mask fails, because != would let it pass
    static function void compare_reg(int unsigned stop, logic [11:0] offset, logic [31:0] data,
                                     logic [31:0] mask, logic [31:0] expected, string what);
      if ((data & mask) !== (expected & mask)) begin
        fail($sformatf(
             "stop %0d %s (offset %h): read %h, expected %h under mask %h",
             stop,
             what,
             offset,
             data,
             expected,
             mask
             ));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Lines used by the tests
    // -------------------------------------------------------------------------
    static function line_addr_t line_at(int unsigned ring, int unsigned home, int unsigned index);
      return line_addr_t'((longint'(index) << 2) | (longint'(home) << 1) |
                          (Cfg.RING_COUNT == 2 ? longint'(ring) : 0));
    endfunction

    // A line of the given ring whose home is the given memory stop
    static function line_addr_t line_homed(int unsigned ring, int unsigned mem_stop,
                                           int unsigned index);
      return line_at(ring, (int'(Cfg.MEM_STOP_ID[1]) == mem_stop) ? 1 : 0, index);
    endfunction

    static function line_addr_t same_set(line_addr_t base, int unsigned way);
      return line_addr_t'(longint'(base) + longint'(way) * longint'(Cfg.SETS));
    endfunction

    static function int unsigned next_agent(int unsigned stop, int unsigned ring);
      int unsigned at = stop;
      for (int unsigned step = 0; step < NumStops; step++) begin
        at = ring == 0 ? (at + 1) % NumStops : (at + NumStops - 1) % NumStops;
        if (stop_kind(at) == STOP_AGENT) return at;
      end
      return 0;
    endfunction

    // -------------------------------------------------------------------------
    // L1 commands
    // -------------------------------------------------------------------------
    static function int unsigned issue(int unsigned agent, op_e op, line_addr_t addr);
      result_t fresh;
      cmd_t cmd;
      fresh.done = 1'b0;
      fresh.aborted = 1'b0;
      fresh.l1_hit = 1'b0;
      fresh.sent = 1'b0;
      fresh.kind = CORE_READ_SHARED;
      fresh.grant = GRANT_SHARED;
      fresh.has_data = 1'b0;
      fresh.offer_cycle = 0;
      fresh.accept_cycle = 0;
      fresh.first_beat_cycle = 0;
      fresh.done_cycle = 0;
      fresh.data = '0;
      next_ticket++;
      results[next_ticket] = fresh;
      cmd.ticket = next_ticket;
      cmd.op = op;
      cmd.addr = addr;
      cmd_q[agent].push_back(cmd);
      touched[addr] = 1'b1;
      open_tickets++;
      return next_ticket;
    endfunction

    static function void finish_ticket(int unsigned ticket, bit aborted);
      if (!results[ticket].done) open_tickets--;
      results[ticket].done = 1'b1;
      results[ticket].aborted = aborted;
      results[ticket].done_cycle = now;
    endfunction

    static function void set_backpressure(int unsigned percent);
      knob_req_gap = percent;
      knob_wb_gap = percent;
      knob_rsp_stall = percent;
      knob_probe_stall = percent;
      knob_probe_rsp_gap = percent;
      knob_store_delay = percent;
    endfunction

    // Reset of every stop, the ring and the L1s together
    static function void reset_state();
      ref_latest.delete();
      ref_count.delete();
      ref_writer.delete();
      l1_copies.delete();
      mon_tokens.delete();
      mon_prio_bit.delete();
      pred_tokens.delete();
      pred_prio_bit.delete();
      events.delete();
      probe_answers.delete();
      extra_tokens.delete();
      extra_prio.delete();
      planted_sends.delete();
      data_undefined.delete();
      foreach (cmd_q[agent]) cmd_q[agent].delete();
      foreach (results[ticket]) begin
        if (!results[ticket].done) finish_ticket(ticket, 1'b1);
      end
    endfunction

  endclass

endpackage
