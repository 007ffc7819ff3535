// Stop, snoop engine, core port, L1 and data array around one MSHR file, with
// a model of every line that checks the file's outputs against the protocol
module tst_mshr_file_env #(
  parameter tst_pkg::tst_cfg_t CFG = tst_pkg::TstCfgDefault
) (
  input logic enable_i
);

  import tst_pkg::*;

  localparam int Entries = int'(CFG.MSHRS);
  localparam int Merges = int'(CFG.MERGES);
  localparam int Rings = int'(CFG.RING_COUNT);
  localparam int Stops = int'(CFG.NUM_STOPS);
  localparam int NumLines = 28;
  localparam int WatchdogCycles = 300_000;
  localparam int StuckCycles = 4000;
  localparam int AllTokens = 16;
  localparam int KeptTokens = 2;

  // ---------------------------------------------------------------------------
  // Clock, reset and the file
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  initial begin
    wait (enable_i);
    forever #5 clk = ~clk;
  end

  stop_id_t stop_id;
  mshr_view_t [Entries-1:0] view;
  // The core port reads these; this bench sends no clear
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Entries-1:0] entry_l1_unique;
  /* verilator lint_on UNUSEDSIGNAL */
  logic alloc_valid;
  mshr_alloc_t alloc;
  logic alloc_ready;
  logic merge_valid;
  mshr_merge_t merge;
  logic merge_ready;
  logic rsp_valid;
  core_rsp_t rsp;
  line_addr_t rsp_addr;
  logic rsp_ready;
  logic collect_valid;
  mshr_alloc_t collect;
  logic collect_ready;
  victim_view_t [CFG.VICTIMS-1:0] victim_view;
  mshr_take_t [MaxRings-1:0] take_tok;
  mshr_take_t [MaxRings-1:0] take_data;
  req_back_t [MaxRings-1:0] req_back;
  mshr_record_t [MaxRings-1:0] record;
  mshr_holder_t [MaxRings-1:0] holder;
  busy_line_t [MaxRings-1:0][SnoopStages-1:0] busy;
  logic [MaxRings-1:0] inject_valid;
  ring_req_t [MaxRings-1:0] inject;
  logic [MaxRings-1:0] inject_ready;
  logic [MaxRings-1:0] out_valid;
  out_desc_t [MaxRings-1:0] out;
  logic [MaxRings-1:0] out_ready;
  logic probe_valid;
  probe_req_t probe;
  logic probe_ready;
  probe_done_t probe_done;
  logic tag_valid;
  tag_update_t tag;
  logic tag_ready;
  logic fill_valid;
  data_fill_t fill;
  logic fill_ready;
  logic load_valid;
  data_line_ref_t load;
  logic load_ready;
  logic load_data_valid;
  line_data_t load_data;
  error_event_t error;
  event_pulses_t events;
  queued_view_t [MaxRings-1:0] qview;
  queued_push_t [MaxRings-1:0] qpush;
  queued_lines_t [MaxRings-1:0] qflip;

  // The evict entry behind an offered COLLECT is shown unsent, as no snoop
  // here claims a victim
  always_comb begin
    victim_view = '0;
    for (int v = 0; v < int'(CFG.VICTIMS); v++) begin
      if (collect_valid && int'(collect.victim) == v) begin
        victim_view[v].valid = 1'b1;
        victim_view[v].unsent = 1'b1;
        victim_view[v].prepared = 1'b1;
        victim_view[v].addr = collect.addr;
        victim_view[v].way = collect.way;
        victim_view[v].state = collect.state;
      end
    end
  end

  tst_mshr_file #(
    .CFG(CFG)
  ) u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .stop_id_i         (stop_id),
    .view_o            (view),
    .l1_unique_o       (entry_l1_unique),
    .l1_lost_i         ('0),
    .alloc_valid_i     (alloc_valid),
    .alloc_i           (alloc),
    .alloc_ready_o     (alloc_ready),
    .merge_valid_i     (merge_valid),
    .merge_i           (merge),
    .merge_ready_o     (merge_ready),
    .rsp_valid_o       (rsp_valid),
    .rsp_o             (rsp),
    .rsp_addr_o        (rsp_addr),
    .rsp_ready_i       (rsp_ready),
    .collect_valid_i   (collect_valid),
    .collect_i         (collect),
    .collect_ready_o   (collect_ready),
    .take_tok_i        (take_tok),
    .take_data_i       (take_data),
    .req_back_i        (req_back),
    .record_i          (record),
    .holder_i          (holder),
    .busy_i            (busy),
    .queued_i          (qview),
    .queued_push_i     (qpush),
    .flip_o            (qflip),
    .victim_view_i     (victim_view),
    .req_inject_valid_o(inject_valid),
    .req_inject_o      (inject),
    .req_inject_ready_i(inject_ready),
    .out_valid_o       (out_valid),
    .out_o             (out),
    .out_ready_i       (out_ready),
    .probe_valid_o     (probe_valid),
    .probe_o           (probe),
    .probe_ready_i     (probe_ready),
    .probe_done_i      (probe_done),
    .tag_upd_valid_o   (tag_valid),
    .tag_upd_o         (tag),
    .tag_upd_ready_i   (tag_ready),
    .fill_valid_o      (fill_valid),
    .fill_o            (fill),
    .fill_ready_i      (fill_ready),
    .load_valid_o      (load_valid),
    .load_o            (load),
    .load_ready_i      (load_ready),
    .load_data_valid_i (load_data_valid),
    .load_data_i       (load_data),
    .error_o           (error),
    .events_o          (events)
  );

  // ---------------------------------------------------------------------------
  // Test knobs
  // ---------------------------------------------------------------------------
  int unsigned cycle;
  int          errors_seen;
  int          checks;
  bit          random_on;  // random traffic on
  bit          draining;  // no new work, the world completes every entry
  bit          expect_errors;  // error test: the model is not applied
  bit          ring_broken;  // a wrong message was taken: the model runs, conservation is off
  bit          hold_inject;  // the stop finds no free slot
  bit          hold_rsp;  // the L1 does not take responses
  int          p_alloc;  // percent per cycle
  int          p_merge;
  int          p_collect;
  int          p_request;
  int          p_take;
  int          p_ready;
  int          p_inject;
  int          p_store;
  int          p_qpush;  // data pushes of the stand-in outbound queue
  int          p_qleft;

  // Counters of what was exercised
  int          n_alloc;
  int          n_merge;
  int          n_collect;
  int          n_rsp;
  int          n_handon;
  int          n_forward;
  int          n_probe;
  int          n_fill;
  int          n_load;
  int          n_record;
  int          n_holder;
  int          n_take;
  int          n_copy;
  int          n_rearm;
  int          n_reprobe;
  int          n_abandon;
  int          n_qpush;
  int          n_qflip;
  int          n_inject_past_group;
  int          n_held_own;

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  int trace_line;

  task automatic note(int l, string msg);
    if (trace_line == l || trace_line == NumLines) $display("[%0d] line %0d: %s", cycle, l, msg);
  endtask

  task automatic fail(string msg);
    $error("[%0d] %s", cycle, msg);
    errors_seen++;
  endtask

  // Stand-in outbound queue: the data messages of each ring in push order
  // with their group epochs
  typedef struct {
    line_addr_t addr;
    bit         epoch;
    int         ring;
  } qmsg_t;

  qmsg_t         oq          [$];
  queued_lines_t oq_epoch    [MaxRings];
  queued_left_t  oq_left     [MaxRings];
  int            oq_leave    [MaxRings];
  bit            q_stream;  // a data push of the stream group every cycle
  bit            q_stream_leave;  // and the oldest message of the ring leaves
  int            q_stream_line;  // the env line whose group the stream uses
  line_addr_t    q_stream_keep;  // a line whose messages the stream leaves queued
  int            q_stream_next;
  bit            sc_qpush_own;  // script: push a message of the stream line itself
  bit            sc_qleave_kept;  // script: the kept line's oldest message leaves
  bit            q_flush;  // the oldest message of each ring leaves every cycle

  // ---------------------------------------------------------------------------
  // Line universe and the model
  // ---------------------------------------------------------------------------
  typedef struct packed {
    core_id_t       id;
    core_req_kind_e kind;
  } creq_t;

  typedef enum int {
    K_GETS    = 0,
    K_GETM    = 1,
    K_COLLECT = 2
  } kind_e;

  line_addr_t  l_addr         [NumLines];
  way_idx_t    l_way          [NumLines];
  int          l_ring         [NumLines];

  // Everything outside this agent: tokens, P and dirty of the line
  int          w_tokens       [NumLines];
  bit          w_prio         [NumLines];
  bit          w_dirty        [NumLines];
  line_data_t  cur            [NumLines];  // the newest value of the line

  // Tags, data array and L1
  int          c_tokens       [NumLines];
  bit          c_prio         [NumLines];
  bit          c_dirty        [NumLines];
  line_data_t  arr            [NumLines];
  bit          l1_present     [NumLines];
  bit          l1_unique      [NumLines];
  bit          l1_dirty       [NumLines];

  // Entry model, one per line
  bit          e_valid        [NumLines];
  int          e_idx          [NumLines];
  bit          e_out          [NumLines];
  kind_e       e_kind         [NumLines];
  int          e_tokens       [NumLines];
  bit          e_prio         [NumLines];
  bit          e_dirty        [NumLines];
  bit          e_has_data     [NumLines];
  bit          e_need_fill    [NumLines];
  line_data_t  e_data         [NumLines];
  stop_id_t    e_fdest        [NumLines];
  bit          e_store        [NumLines];
  bit          e_back         [NumLines];
  bit          e_complete     [NumLines];
  creq_t       e_queue        [NumLines]                                  [$];
  int          e_accepted     [NumLines];
  int          e_victim       [NumLines];
  int          e_since        [NumLines];
  int          e_fwd_due      [NumLines];
  bit          e_probe_wait   [NumLines];
  bit          in_flight      [NumLines];
  bit          alloc_pending  [NumLines];
  bit          collect_pending[NumLines];

  // Response in progress
  bit          rsp_active;
  int          rsp_line;
  core_rsp_t   rsp_first;
  int          rsp_beat;

  // Probe in progress and answers owed
  bit          probe_active;
  probe_req_t  probe_first;
  int          probe_q_line   [       $];
  probe_kind_e probe_q_kind   [       $];
  int          probe_q_due    [       $];
  probe_tag_t  probe_q_tag    [       $];
  int          probe_pick;
  int          n_probe_passed;

  // Line loads owed
  int          load_line;
  int          load_due;

  // Own requests coming back
  int          back_q_ring    [       $];
  line_addr_t  back_q_addr    [       $];
  int          back_q_due     [       $];

  // Scripted expectations of directed tests
  int          exp_push_line  [       $];
  int          exp_push_tokens[       $];
  int          exp_push_prio  [       $];
  stop_id_t    exp_push_dest  [       $];
  int          exp_push_store [       $];
  int          exp_rsp_line   [       $];
  core_id_t    exp_rsp_id     [       $];
  grant_e      exp_rsp_grant  [       $];
  int          exp_rsp_data   [       $];
  int          exp_tag_line   [       $];
  int          exp_tag_tokens [       $];
  int          exp_tag_prio   [       $];

  function automatic int line_of(line_addr_t addr);
    for (int l = 0; l < NumLines; l++) begin
      if (l_addr[l] == addr) return l;
    end
    return -1;
  endfunction

  function automatic int line_of_idx(int idx);
    for (int l = 0; l < NumLines; l++) begin
      if (e_valid[l] && e_idx[l] == idx) return l;
    end
    return -1;
  endfunction

  function automatic stop_id_t further(int l, stop_id_t a, stop_id_t b);
    logic ring;
    ring = l_ring[l][0];
    return (ring_distance(ring, stop_id, b) > ring_distance(ring, stop_id, a)) ? b : a;
  endfunction

  function automatic bit is_beyond(int l, stop_id_t s);
    return ring_distance(l_ring[l][0], stop_id, s) != 0;
  endfunction

  // Another agent; memory stops issue no requests
  function automatic stop_id_t other_stop();
    stop_id_t s;
    do begin
      s = stop_id_t'($urandom % Stops);
    end while (s == stop_id || s == CFG.MEM_STOP_ID[0] || s == CFG.MEM_STOP_ID[1]);
    return s;
  endfunction

  function automatic line_data_t new_value();
    line_data_t v;
    for (int w = 0; w < LineBits / 32; w++) begin
      v[w*32+:32] = $urandom;
    end
    return v;
  endfunction

  function automatic bit line_busy(int l);
    for (int s = 0; s < SnoopStages; s++) begin
      if (busy[l_ring[l]][s].valid && busy[l_ring[l]][s].addr == l_addr[l]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit head_blocked(int l);
    if (e_queue[l].size() == 0) return 1'b0;
    return e_queue[l][0].kind != CORE_READ_SHARED && e_tokens[l] != AllTokens;
  endfunction

  // The entry has answered what it can and now owes its hand-on
  function automatic bit in_tail(int l);
    return e_valid[l] && e_out[l] && e_complete[l] && (e_queue[l].size() == 0 || head_blocked(l));
  endfunction

  // What a completed entry keeps, by the hand-on table
  function automatic int kept_tokens(int l);
    bit rec_any;
    rec_any = e_fdest[l] != stop_id;
    if (!rec_any) return e_tokens[l];
    if (e_store[l]) return 0;
    if (e_prio[l] && e_tokens[l] == AllTokens) return KeptTokens;
    if (e_prio[l]) return 0;
    return e_tokens[l];
  endfunction

  // The next answer waits until a probe has collected a unique L1 copy
  function automatic bit answer_waits(int l);
    return e_valid[l] && e_out[l] && e_complete[l] && e_queue[l].size() != 0 && !head_blocked(l) &&
        l1_unique[l];
  endfunction

  function automatic bit forward_due(int l);
    return e_valid[l] && e_out[l] && !e_complete[l] && e_kind[l] != K_GETS && !e_prio[l] &&
        e_store[l] && e_tokens[l] > 0;
  endfunction

  function automatic grant_e expected_grant(int l, core_req_kind_e kind);
    if (kind != CORE_READ_SHARED) return GRANT_UNIQUE;
    if (CFG.EXCLUSIVE_GRANT && e_tokens[l] == AllTokens && e_fdest[l] == stop_id) begin
      return GRANT_UNIQUE;
    end
    return GRANT_SHARED;
  endfunction

  task automatic reset_world();
    seen_prev = '0;
    for (int l = 0; l < NumLines; l++) begin
      w_tokens[l] = AllTokens;
      w_prio[l] = 1'b1;
      w_dirty[l] = 1'b0;
      cur[l] = new_value();
      c_tokens[l] = 0;
      c_prio[l] = 1'b0;
      c_dirty[l] = 1'b0;
      arr[l] = '0;
      l1_present[l] = 1'b0;
      l1_unique[l] = 1'b0;
      l1_dirty[l] = 1'b0;
      e_valid[l] = 1'b0;
      e_idx[l] = -1;
      e_out[l] = 1'b0;
      e_queue[l].delete();
      e_probe_wait[l] = 1'b0;
      in_flight[l] = 1'b0;
      alloc_pending[l] = 1'b0;
      collect_pending[l] = 1'b0;
    end
    rsp_active   = 1'b0;
    probe_active = 1'b0;
    probe_q_line.delete();
    probe_q_kind.delete();
    probe_q_due.delete();
    probe_q_tag.delete();
    probe_pick = -1;
    load_line = -1;
    back_q_ring.delete();
    back_q_addr.delete();
    back_q_due.delete();
    oq.delete();
    oq_epoch = '{default: '0};
    oq_left = '{default: '0};
    qpush = '0;
    oq_leave = '{default: -1};
  endtask

  task automatic init_lines();
    for (int l = 0; l < NumLines; l++) begin
      bit fresh;
      do begin
        l_addr[l] = {$urandom, $urandom} & {LineAddrBits{1'b1}};
        l_addr[l][0] = (Rings == 2) ? l[0] : $urandom;
        fresh = 1'b1;
        for (int k = 0; k < l; k++) begin
          if (l_addr[k] == l_addr[l]) fresh = 1'b0;
        end
      end while (!fresh);
      l_way[l]  = way_idx_t'($urandom);
      l_ring[l] = int'(line_ring(CFG, l_addr[l]));
    end
  endtask

  // Conservation of the 16 tokens and of P, per line
  task automatic check_conservation();
    for (int l = 0; l < NumLines; l++) begin
      int held;
      int prios;
      held  = (e_valid[l] && e_out[l]) ? e_tokens[l] : c_tokens[l];
      prios = ((e_valid[l] && e_out[l]) ? int'(e_prio[l]) : int'(c_prio[l])) + int'(w_prio[l]);
      if (held + w_tokens[l] != AllTokens || prios != 1) begin
        fail($sformatf("line %0d: %0d tokens held, %0d outside, %0d P", l, held, w_tokens[l], prios
             ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stand-in outbound queue: the registered view the file reads, and the
  // stream of a directed test
  // ---------------------------------------------------------------------------
  function automatic bit oq_holds(int r, queued_group_t g, int e);
    foreach (oq[k]) begin
      if (oq[k].ring == r && queued_group(
              oq[k].addr
          ) == g && (e < 0 || int'(oq[k].epoch) == e)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit oq_holds_line(line_addr_t addr);
    foreach (oq[k]) begin
      if (oq[k].addr == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A line of the stream group that is none of the env's lines
  function automatic line_addr_t stream_addr(int l);
    line_addr_t a;
    do begin
      a = l_addr[l];
      a[LineAddrBits-1:QueuedGroupBits+1] = a[LineAddrBits-1:QueuedGroupBits+1] ^
          (LineAddrBits - QueuedGroupBits - 1)'(q_stream_next + 1);
      q_stream_next++;
    end while (line_of(
        a
    ) >= 0);
    return a;
  endfunction

  // The oldest message of the ring, or of its line, that may leave
  function automatic int oq_oldest(int r, line_addr_t only, bit use_only, line_addr_t keep,
                                   bit use_keep);
    foreach (oq[k]) begin
      if (oq[k].ring == r && (!use_only || oq[k].addr == only) &&
          !(use_keep && oq[k].addr == keep)) begin
        return k;
      end
    end
    return -1;
  endfunction

  task automatic drive_queue();
    for (int r = 0; r < MaxRings; r++) begin
      qview[r] = '0;
      qview[r].epoch = oq_epoch[r];
      qview[r].left = oq_left[r];
      for (int g = 0; g < QueuedGroups; g++) begin
        qview[r].queued[g] = oq_holds(r, queued_group_t'(g), -1);
        qview[r].empty[0][g] = !oq_holds(r, queued_group_t'(g), 0);
        qview[r].empty[1][g] = !oq_holds(r, queued_group_t'(g), 1);
      end

      // This cycle's push and departure
      qpush[r] = '0;
      oq_leave[r] = -1;
      if (r >= Rings) continue;
      if (q_stream && l_ring[q_stream_line] == r) begin
        qpush[r].valid = 1'b1;
        qpush[r].addr = sc_qpush_own ? l_addr[q_stream_line] : stream_addr(q_stream_line);
        if (sc_qleave_kept) begin
          oq_leave[r] = oq_oldest(r, q_stream_keep, 1'b1, '0, 1'b0);
        end else if (q_stream_leave) begin
          oq_leave[r] = oq_oldest(r, '0, 1'b0, q_stream_keep, 1'b1);
        end
      end else if (random_on && !draining) begin
        if (chance(p_qpush) && oq.size() < int'(CFG.RSP_QUEUE_DEPTH) / 2) begin
          int l;
          do begin
            l = int'($urandom % NumLines);
          end while (l_ring[l] != r);
          qpush[r].valid = 1'b1;
          qpush[r].addr = chance(20) ? l_addr[l] : stream_addr(l);
        end
        // Any line's oldest message may leave
        if (chance(p_qleft)) begin
          int ring_msgs[$];
          foreach (oq[k]) begin
            if (oq[k].ring == r) ring_msgs.push_back(k);
          end
          if (ring_msgs.size() != 0) begin
            int k;
            k = ring_msgs[$urandom%ring_msgs.size()];
            oq_leave[r] = oq_oldest(r, oq[k].addr, 1'b1, '0, 1'b0);
          end
        end
      end else if (draining || q_flush) begin
        oq_leave[r] = oq_oldest(r, '0, 1'b0, '0, 1'b0);
      end
    end
    sc_qpush_own = 1'b0;
    sc_qleave_kept = 1'b0;
  endtask

  // No request is offered while a data message of its line is queued
  task automatic check_queue();
    for (int r = 0; r < MaxRings; r++) begin
      if (inject_valid[r]) begin
        checks++;
        if (oq_holds_line(inject[r].addr)) begin
          fail($sformatf(
               "request for line %0d offered on ring %0d behind a data message of its line",
               line_of(
                   inject[r].addr
               ),
               r
               ));
        end else if (inject_ready[r] && oq_holds(r, queued_group(inject[r].addr), -1)) begin
          n_inject_past_group++;
        end
      end
    end
  endtask

  // Flips with the other epoch empty at the start of the cycle, after this
  // cycle's pushes took the old epoch
  task automatic queue_events();
    queued_lines_t flip_now[MaxRings];
    int leave[MaxRings];
    for (int r = 0; r < MaxRings; r++) begin
      flip_now[r] = '0;
      for (int g = 0; g < QueuedGroups; g++) begin
        flip_now[r][g] = qflip[r][g] && qview[r].empty[!oq_epoch[r][g]][g];
      end
      leave[r] = oq_leave[r];
    end
    for (int r = MaxRings - 1; r >= 0; r--) begin
      oq_left[r] = '0;
      if (leave[r] >= 0) begin
        oq_left[r] = '{valid: 1'b1, addr: oq[leave[r]].addr, epoch: oq[leave[r]].epoch};
      end
    end
    // Remove from the back so that the other ring's index still holds
    if (leave[0] >= 0 && leave[1] >= 0 && leave[0] < leave[1]) begin
      oq.delete(leave[1]);
      oq.delete(leave[0]);
    end else begin
      if (leave[0] >= 0) oq.delete(leave[0]);
      if (leave[1] >= 0) oq.delete(leave[1]);
    end
    for (int r = 0; r < MaxRings; r++) begin
      line_addr_t addr;
      bit pushed;
      pushed = 1'b0;
      if (qpush[r].valid) begin
        pushed = 1'b1;
        addr = qpush[r].addr;
        n_qpush++;
      end else if (out_valid[r] && out_ready[r] && out[r].data_src != SRC_NONE) begin
        pushed = 1'b1;
        addr = out[r].addr;
      end
      if (pushed) begin
        oq.push_back('{addr: addr, epoch: oq_epoch[r][queued_group(addr)], ring: r});
      end
      for (int l = 0; l < NumLines; l++) begin
        if (e_valid[l] && !e_out[l] && l_ring[l] == r && oq_holds_line(l_addr[l])) n_held_own++;
      end
      n_qflip += $countones(flip_now[r]);
      oq_epoch[r] ^= flip_now[r];
    end
  endtask

  // ---------------------------------------------------------------------------
  // Inputs of one cycle
  // ---------------------------------------------------------------------------
  busy_line_t [MaxRings-1:0][SnoopStages-1:0] pipe;
  int pipe_line[MaxRings][SnoopStages];
  ring_req_kind_e pipe_kind[MaxRings][SnoopStages];
  stop_id_t pipe_source[MaxRings][SnoopStages];
  bit pipe_record[MaxRings][SnoopStages];
  bit pipe_holder[MaxRings][SnoopStages];
  line_state_t pipe_state[MaxRings][SnoopStages];

  // Scripted actions for the next cycle
  int sc_tok_line[MaxRings];
  mshr_take_t sc_tok[MaxRings];
  int sc_data_line[MaxRings];
  mshr_take_t sc_data[MaxRings];
  int sc_req_line[MaxRings];
  ring_req_kind_e sc_req_kind[MaxRings];
  stop_id_t sc_req_source[MaxRings];
  int sc_alloc_line;
  core_req_kind_e sc_alloc_kind;
  int sc_merge_line;
  core_req_kind_e sc_merge_kind;
  int sc_collect_line;

  int alloc_line;
  int collect_line;
  bit alloc_taken;
  bit collect_taken;
  int merge_line;
  int tok_line[MaxRings];
  int data_line[MaxRings];
  int next_core_id;

  task automatic clear_script();
    for (int r = 0; r < MaxRings; r++) begin
      sc_tok_line[r]  = -1;
      sc_data_line[r] = -1;
      sc_req_line[r]  = -1;
    end
    sc_alloc_line   = -1;
    sc_merge_line   = -1;
    sc_collect_line = -1;
  endtask

  // The payload the core port would send for a miss or upgrade of line l
  function automatic mshr_alloc_t alloc_payload(int l, core_req_kind_e kind);
    mshr_alloc_t a;
    a = '0;
    a.kind = (kind == CORE_READ_SHARED) ? ALLOC_GETS : ALLOC_GETM;
    a.addr = l_addr[l];
    a.way = l_way[l];
    a.core_id = core_id_t'(next_core_id);
    a.core_kind = kind;
    a.data_in_array = c_tokens[l] != 0;
    a.state.tokens = token_count_t'(c_tokens[l]);
    a.state.prio = c_prio[l];
    a.state.dirty = c_dirty[l];
    a.state.l1_present = l1_present[l];
    a.state.l1_unique = l1_unique[l];
    return a;
  endfunction

  function automatic bit line_free_for_core(int l);
    return !e_valid[l] && !alloc_pending[l] && !collect_pending[l] && !line_busy(l) &&
        !in_flight[l];
  endfunction

  // The stop decides a take from last cycle's view with last cycle's takes
  // applied, and the file gets the take in the cycle after. P makes the
  // requestor take everything, and data ends its copying.
  mshr_view_t [Entries-1:0] seen_prev;

  task automatic note_seen_view();
    for (int i = 0; i < Entries; i++) begin
      mshr_view_t v;
      bit got_prio;
      bit got_data;
      v = view[i];
      got_prio = 1'b0;
      got_data = 1'b0;
      for (int r = 0; r < MaxRings; r++) begin
        if (take_tok[r].valid && int'(take_tok[r].idx) == i && !take_tok[r].copy &&
            take_tok[r].prio) begin
          got_prio = 1'b1;
        end
        if (take_data[r].valid && int'(take_data[r].idx) == i) begin
          got_data = 1'b1;
          if (!take_data[r].copy && take_data[r].prio) got_prio = 1'b1;
        end
      end
      if (got_prio && (v.take_all || v.take_prio)) begin
        v.take_all  = 1'b1;
        v.take_prio = 1'b0;
      end
      if (got_prio || got_data) v.take_copy = 1'b0;
      seen_prev[i] = v;
    end
  endtask

  // A message the stop takes for line l on the token subring
  function automatic bit world_token_take(int l, bit finish, output mshr_take_t t);
    int free_tokens;
    mshr_view_t v;
    t = '0;
    if (e_idx[l] < 0) return 1'b0;
    v = seen_prev[e_idx[l]];
    free_tokens = w_tokens[l] - int'(w_prio[l]);
    if (!(v.valid && v.outstanding && v.take_all) || free_tokens < 1) return 1'b0;
    t.valid = 1'b1;
    t.idx = mshr_idx_t'(e_idx[l]);
    t.tokens = token_count_t'(finish ? free_tokens : 1 + ($urandom % free_tokens));
    randomize_fields(l, finish, t);
    if (!finish && chance(15)) begin
      // a return on its way home
      t.dest = line_home(CFG, l_addr[l]);
      t.fdest = t.dest;
      t.store_pending = 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void randomize_fields(int l, bit finish, inout mshr_take_t t);
    t.dest = chance(60) || finish ? stop_id : other_stop();
    t.fdest = chance(50) || finish ? t.dest : other_stop();
    t.fdest = further(l, t.dest, t.fdest);
    t.store_pending = !finish && chance(30) && is_beyond(l, t.fdest);
  endfunction

  // A message the stop takes for line l on the data subring
  function automatic bit world_data_take(int l, bit finish, int tok_used, output mshr_take_t t);
    int free_tokens;
    int all_tokens;
    mshr_view_t v;
    t = '0;
    if (e_idx[l] < 0) return 1'b0;
    v = seen_prev[e_idx[l]];
    if (!(v.valid && v.outstanding)) return 1'b0;
    free_tokens = w_tokens[l] - int'(w_prio[l]) - tok_used;
    all_tokens = w_tokens[l] - tok_used;
    t.idx = mshr_idx_t'(e_idx[l]);
    t.has_data = 1'b1;
    t.data = cur[l];
    if (v.take_copy && free_tokens >= 2 && !finish && chance(60)) begin
      t.valid  = 1'b1;
      t.copy   = 1'b1;
      t.tokens = 1;
      t.dest   = other_stop();
      t.fdest  = t.dest;
      return 1'b1;
    end
    if ((v.take_all || v.take_prio) && w_prio[l] && (finish || chance(50))) begin
      t.valid  = 1'b1;
      t.prio   = 1'b1;
      t.dirty  = w_dirty[l];
      t.tokens = token_count_t'((finish || chance(50)) ? all_tokens : 1 + ($urandom % all_tokens));
      randomize_fields(l, finish, t);
      return 1'b1;
    end
    if (v.take_all && free_tokens >= 1 && chance(30)) begin
      t.valid  = 1'b1;
      t.tokens = token_count_t'(1 + ($urandom % free_tokens));
      t.dest   = stop_id;
      t.fdest  = chance(50) ? stop_id : other_stop();
      t.fdest  = further(l, t.dest, t.fdest);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // What the snoop engine does to a held line when a request passes
  task automatic snoop_held(int l, ring_req_kind_e kind, ref int tokens, ref bit prio,
                            ref bit dirty);
    int give;
    bit give_prio;
    if (tokens == 0) return;
    give = 0;
    give_prio = 1'b0;
    if (kind == REQ_GETS) begin
      if (prio && tokens >= 2) begin
        give = 1;
      end else if (prio) begin
        give = 1;
        give_prio = 1'b1;
      end
    end else begin
      give = tokens;
      give_prio = prio;
    end
    if (give == 0) return;
    // the L1 is probed before tokens leave; its dirty line lands in the array
    if (give == tokens || l1_unique[l]) begin
      if (l1_dirty[l]) begin
        arr[l] = l1_dirty[l] ? cur[l] : arr[l];
        dirty  = 1'b1;
      end
      l1_dirty[l]  = 1'b0;
      l1_unique[l] = 1'b0;
      if (give == tokens) l1_present[l] = 1'b0;
    end
    tokens = tokens - give;
    w_tokens[l] += give;
    if (give_prio) begin
      w_prio[l] = 1'b1;
      w_dirty[l] = dirty;
      prio = 1'b0;
      dirty = 1'b0;
    end
  endtask

  task automatic drive_inputs();
    // A remote writer changes a line nobody here holds
    if (random_on && chance(5)) begin
      int l;
      l = int'($urandom % NumLines);
      if (w_tokens[l] == AllTokens) begin
        cur[l] = new_value();
        note(l, $sformatf("remote store %h", cur[l][31:0]));
        w_dirty[l] = 1'b1;
      end
    end

    // The L1 stores to lines it holds unique, also while more answers are owed
    if (random_on && chance(p_store)) begin
      int l;
      l = int'($urandom % NumLines);
      if (l1_unique[l] && !(rsp_active && rsp_line == l)) begin
        cur[l] = new_value();
        l1_dirty[l] = 1'b1;
        note(l, $sformatf("L1 store %h", cur[l][31:0]));
      end
    end

    // Ring, snoop pipeline
    for (int r = 0; r < MaxRings; r++) begin
      for (int s = SnoopStages - 1; s > 0; s--) begin
        pipe[r][s] = pipe[r][s-1];
        pipe_line[r][s] = pipe_line[r][s-1];
        pipe_kind[r][s] = pipe_kind[r][s-1];
        pipe_source[r][s] = pipe_source[r][s-1];
        pipe_record[r][s] = pipe_record[r][s-1];
        pipe_holder[r][s] = pipe_holder[r][s-1];
        pipe_state[r][s] = pipe_state[r][s-1];
      end
      pipe[r][0] = '0;
      pipe_line[r][0] = -1;
      pipe_record[r][0] = 1'b0;
      pipe_holder[r][0] = 1'b0;
      if (r < Rings) begin
        int l;
        l = sc_req_line[r];
        if (l < 0 && random_on && !draining && chance(p_request)) begin
          l = int'($urandom % NumLines);
          // most requests go to lines that have an entry
          for (int k = 0; k < 4 && !e_valid[l] && chance(70); k++) begin
            l = int'($urandom % NumLines);
          end
          if (l_ring[l] != r || alloc_pending[l] || collect_pending[l]) l = -1;
          if (l >= 0) begin
            sc_req_kind[r]   = ring_req_kind_e'($urandom % 3);
            sc_req_source[r] = other_stop();
          end
        end
        if (l >= 0) begin
          pipe[r][0].valid  = 1'b1;
          pipe[r][0].addr   = l_addr[l];
          pipe_line[r][0]   = l;
          pipe_kind[r][0]   = sc_req_kind[r];
          pipe_source[r][0] = sc_req_source[r];
          // Stage 0 decision from the view of this cycle
          if (e_valid[l] && e_idx[l] >= 0 && view[e_idx[l]].outstanding) begin
            pipe_record[r][0] = 1'b1;
          end else if (e_valid[l] && e_idx[l] >= 0 && view[e_idx[l]].valid &&
                       (c_tokens[l] != 0 || e_kind[l] == K_COLLECT)) begin
            note(l, $sformatf("snooped while waiting, view %p", view[e_idx[l]]));
            if (e_kind[l] == K_COLLECT) begin
              // a victim that holds P answers every request with everything
              w_tokens[l] += e_tokens[l];
              w_prio[l] = w_prio[l] || e_prio[l];
              w_dirty[l] = e_dirty[l];
              e_tokens[l] = 0;
              e_prio[l] = 1'b0;
              e_dirty[l] = 1'b0;
              pipe_state[r][0] = '0;
            end else begin
              int tokens;
              bit prio;
              bit dirty;
              tokens = c_tokens[l];
              prio   = c_prio[l];
              dirty  = c_dirty[l];
              snoop_held(l, sc_req_kind[r], tokens, prio, dirty);
              c_tokens[l] = tokens;
              c_prio[l] = prio;
              c_dirty[l] = dirty;
              pipe_state[r][0] = '0;
              pipe_state[r][0].tokens = token_count_t'(tokens);
              pipe_state[r][0].prio = prio;
              pipe_state[r][0].dirty = dirty;
              pipe_state[r][0].l1_present = l1_present[l];
              pipe_state[r][0].l1_unique = l1_unique[l];
            end
            pipe_holder[r][0] = 1'b1;
          end else if (!e_valid[l] && c_tokens[l] != 0) begin
            int tokens;
            bit prio;
            bit dirty;
            tokens = c_tokens[l];
            prio   = c_prio[l];
            dirty  = c_dirty[l];
            snoop_held(l, sc_req_kind[r], tokens, prio, dirty);
            c_tokens[l] = tokens;
            c_prio[l]   = prio;
            c_dirty[l]  = dirty;
          end
        end
      end
    end
    busy   = pipe;

    // Records and holder notes leave at stage 1
    record = '0;
    holder = '0;
    for (int r = 0; r < Rings; r++) begin
      int l;
      l = pipe_line[r][1];
      if (l >= 0 && pipe_record[r][1]) begin
        record[r].valid = 1'b1;
        record[r].idx = mshr_idx_t'(e_idx[l]);
        record[r].source = pipe_source[r][1];
        record[r].write = pipe_kind[r][1] != REQ_GETS;
      end
      if (l >= 0 && pipe_holder[r][1]) begin
        holder[r].valid = 1'b1;
        holder[r].idx   = mshr_idx_t'(e_idx[l]);
        holder[r].state = pipe_state[r][1];
      end
    end

    // Own requests back after one revolution
    req_back = '0;
    for (int i = 0; i < back_q_due.size(); i++) begin
      if (back_q_due[i] == int'(cycle)) begin
        req_back[back_q_ring[i]].valid = 1'b1;
        req_back[back_q_ring[i]].addr  = back_q_addr[i];
      end
    end

    // Takes, from the view of this cycle
    take_tok  = '0;
    take_data = '0;
    for (int r = 0; r < Rings; r++) begin
      int used;
      mshr_take_t t;
      tok_line[r] = -1;
      data_line[r] = -1;
      used = 0;
      if (sc_tok_line[r] >= 0) begin
        take_tok[r] = sc_tok[r];
        tok_line[r] = sc_tok_line[r];
      end else if ((random_on || draining) && chance(draining ? 60 : p_take)) begin
        int l;
        l = int'($urandom % NumLines);
        if (l_ring[l] == r && e_valid[l] && world_token_take(
                l, draining || e_since[l] > 200, t
            )) begin
          take_tok[r] = t;
          tok_line[r] = l;
        end
      end
      if (tok_line[r] >= 0 && !take_tok[r].copy) used = int'(take_tok[r].tokens);
      if (sc_data_line[r] >= 0) begin
        take_data[r] = sc_data[r];
        data_line[r] = sc_data_line[r];
      end else if ((random_on || draining) && chance(draining ? 60 : p_take)) begin
        int l;
        l = (tok_line[r] >= 0 && chance(30)) ? tok_line[r] : int'($urandom % NumLines);
        if (l_ring[l] == r && e_valid[l] && world_data_take(
                l, draining || e_since[l] > 200, (l == tok_line[r]) ? used : 0, t
            )) begin
          take_data[r] = t;
          data_line[r] = l;
        end
      end
    end

    // Core port: allocation, merge; a request taken last cycle is dropped now
    if (alloc_taken) alloc_valid = 1'b0;
    if (collect_taken) collect_valid = 1'b0;
    alloc_taken   = 1'b0;
    collect_taken = 1'b0;
    if (!alloc_valid) begin
      int l;
      core_req_kind_e kind;
      l = sc_alloc_line;
      kind = sc_alloc_kind;
      if (l < 0 && random_on && !draining && chance(p_alloc)) begin
        l = int'($urandom % NumLines);
        if (!line_free_for_core(
                l
            ) || c_tokens[l] == AllTokens || (c_tokens[l] == 0 && c_prio[l])) begin
          l = -1;
        end else if (c_tokens[l] == 0) begin
          kind = chance(50) ? CORE_READ_SHARED : CORE_READ_UNIQUE;
        end else begin
          kind = l1_present[l] ? CORE_UPGRADE : CORE_READ_UNIQUE;
        end
      end
      if (l >= 0) begin
        alloc_valid = 1'b1;
        alloc_line = l;
        alloc_pending[l] = 1'b1;
        next_core_id++;
        alloc = alloc_payload(l, kind);
      end
    end else begin
      // the core port re-reads the tags while it waits
      alloc = alloc_payload(alloc_line, alloc.core_kind);
      alloc.core_id = core_id_t'(next_core_id);
    end

    merge_valid = 1'b0;
    merge_line  = sc_merge_line;
    if (merge_line < 0 && random_on && !draining && chance(p_merge)) begin
      int l;
      l = int'($urandom % NumLines);
      if (e_valid[l] && e_idx[l] >= 0 && view[e_idx[l]].mergeable) begin
        merge_line = l;
        sc_merge_kind = core_req_kind_e'($urandom % 3);
      end
    end
    if (merge_line >= 0) begin
      merge_valid = 1'b1;
      next_core_id++;
      merge.idx = mshr_idx_t'(e_idx[merge_line]);
      merge.core_id = core_id_t'(next_core_id);
      merge.core_kind = sc_merge_kind;
    end

    // Eviction of a line that holds P but not every token
    if (!collect_valid) begin
      int l;
      l = sc_collect_line;
      if (l < 0 && random_on && !draining && chance(p_collect)) begin
        l = int'($urandom % NumLines);
        if (!line_free_for_core(
                l
            ) || !c_prio[l] || c_tokens[l] == AllTokens || c_tokens[l] == 0) begin
          l = -1;
        end
      end
      if (l >= 0) begin
        collect_valid = 1'b1;
        collect_line = l;
        collect_pending[l] = 1'b1;
        // the L1 is invalidated and the line captured before the hand-over
        if (l1_dirty[l]) begin
          c_dirty[l] = 1'b1;
        end
        l1_present[l] = 1'b0;
        l1_unique[l] = 1'b0;
        l1_dirty[l] = 1'b0;
        collect = '0;
        collect.kind = ALLOC_COLLECT;
        collect.addr = l_addr[l];
        collect.way = l_way[l];
        collect.state.tokens = token_count_t'(c_tokens[l]);
        collect.state.prio = 1'b1;
        collect.state.dirty = c_dirty[l];
        collect.victim = victim_idx_t'($urandom);
      end
    end

    // A line with every token leaves for its memory stop without an MSHR
    if (random_on && !draining && chance(2)) begin
      int l;
      l = int'($urandom % NumLines);
      if (line_free_for_core(l) && c_tokens[l] == AllTokens) begin
        w_tokens[l] = AllTokens;
        w_prio[l] = 1'b1;
        w_dirty[l] = c_dirty[l] || l1_dirty[l];
        c_tokens[l] = 0;
        c_prio[l] = 1'b0;
        c_dirty[l] = 1'b0;
        l1_present[l] = 1'b0;
        l1_unique[l] = 1'b0;
        l1_dirty[l] = 1'b0;
      end
    end

    // Probe answers, the dirty line written to the array first. Probes of
    // different lines are done in any order, those of one line in order.
    probe_done = '0;
    probe_pick = -1;
    for (int k = 0; k < probe_q_due.size(); k++) begin
      bit line_first;
      line_first = 1'b1;
      for (int j = 0; j < k; j++) begin
        if (probe_q_line[j] == probe_q_line[k]) line_first = 1'b0;
      end
      if (line_first && probe_q_due[k] <= int'(cycle) && (probe_pick < 0 || $urandom % 2 == 1))
        probe_pick = k;
    end
    if (probe_pick >= 0) begin
      int l;
      l = probe_q_line[probe_pick];
      probe_done.valid = 1'b1;
      probe_done.tag = probe_q_tag[probe_pick];
      probe_done.had_copy = l1_present[l];
      probe_done.dirty = l1_dirty[l];
    end

    // Line load data
    load_data_valid = 1'b0;
    load_data = '0;
    if (load_line >= 0 && load_due == int'(cycle)) begin
      load_data_valid = 1'b1;
      load_data = arr[load_line];
    end

    // Readies, independent of the valids
    rsp_ready   = chance(p_ready) && !hold_rsp;
    probe_ready = chance(p_ready);
    tag_ready   = chance(p_ready);
    fill_ready  = chance(p_ready);
    load_ready  = chance(p_ready);
    for (int r = 0; r < MaxRings; r++) begin
      inject_ready[r] = chance(p_inject) && !hold_inject;
      out_ready[r] = chance(p_ready);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks of the file's outputs against the model, before this cycle's events
  // ---------------------------------------------------------------------------
  task automatic check_view();
    for (int l = 0; l < NumLines; l++) begin
      mshr_view_t v;
      bit tail;
      bit held_note;
      bit gets;
      bit exp_all;
      bit exp_prio;
      bit exp_copy;
      if (!e_valid[l] || e_idx[l] < 0) continue;
      v = view[e_idx[l]];
      tail = in_tail(l);
      gets = e_kind[l] == K_GETS;
      // an entry waiting to inject shows the flags of its injection cycle
      exp_all = e_prio[l];
      exp_prio = !e_prio[l];
      exp_copy = e_out[l] && exp_prio && gets && e_back[l] && !e_has_data[l];
      // a holder note may still be on its way while the line is busy
      held_note = !e_out[l] && line_busy(l);
      checks++;
      if (!v.valid || v.outstanding != e_out[l] || v.addr != l_addr[l] || v.way != l_way[l] ||
          v.kind != ring_req_kind_e'(e_kind[l])) begin
        fail($sformatf("line %0d entry %0d: view %p", l, e_idx[l], v));
      end
      // a finishing entry may already have stopped taking
      if (!held_note && !(tail && !v.take_all && !v.take_prio && !v.take_copy) &&
          (v.take_all != exp_all || v.take_prio != exp_prio || v.take_copy != exp_copy)) begin
        fail($sformatf(
             "line %0d: take flags %b%b%b, model %b%b%b",
             l,
             v.take_all,
             v.take_prio,
             v.take_copy,
             exp_all,
             exp_prio,
             exp_copy
             ));
      end
      // a reader that recorded a store may copy from a store-pending message
      if (!held_note && e_out[l] && v.store_recorded != e_store[l]) begin
        fail($sformatf("line %0d: store recorded %b, model %b", l, v.store_recorded, e_store[l]));
      end
      if (e_kind[l] == K_COLLECT || e_accepted[l] >= Merges) begin
        if (v.mergeable) fail($sformatf("line %0d: mergeable past its limit", l));
      end else if (!e_complete[l] && !v.mergeable) begin
        fail($sformatf("line %0d: not mergeable while collecting", l));
      end
    end
    for (int i = 0; i < Entries; i++) begin
      if (view[i].valid && line_of_idx(i) < 0) begin
        int l;
        l = line_of(view[i].addr);
        if (l < 0 || !e_valid[l] || e_idx[l] >= 0) begin
          fail($sformatf("entry %0d valid with no model entry", i));
        end
      end
    end
  endtask

  task automatic check_outputs();
    // Requests
    for (int r = 0; r < MaxRings; r++) begin
      if (inject_valid[r]) begin
        int l;
        l = line_of(inject[r].addr);
        checks++;
        if (r >= Rings || l < 0 || !e_valid[l] || e_out[l] || line_busy(
                l
            ) || in_flight[l] || inject[r].kind != ring_req_kind_e'(e_kind[l]) ||
                inject[r].source != stop_id || l_ring[l] != r) begin
          fail($sformatf("request offered on ring %0d: %p", r, inject[r]));
        end
      end
      if (out_valid[r]) begin
        int l;
        l = line_of(out[r].addr);
        if (l < 0 || !e_valid[l] || line_busy(l) || l_ring[l] != r) begin
          fail($sformatf("push offered on ring %0d for line %0d", r, l));
        end
      end
    end

    // Response: first offer decides the grant
    if (rsp_valid) begin
      int l;
      l = line_of(rsp_addr);
      checks++;
      if (!rsp_active) begin
        if (l < 0 || !e_valid[l] || !e_complete[l] || e_queue[l].size() == 0) begin
          fail($sformatf("response for line %0d that owes none", l));
        end else begin
          creq_t head;
          bit data;
          head = e_queue[l][0];
          data = head.kind != CORE_UPGRADE || !l1_present[l];
          if (rsp.id != head.id || rsp.grant != expected_grant(
                  l, head.kind
              ) || rsp.has_data != data || e_probe_wait[l] || head_blocked(
                  l
              ) || l1_unique[l]) begin
            fail($sformatf(
                 "line %0d response id %0d grant %0d data %0d, expected %0d %0d %0d",
                 l,
                 rsp.id,
                 rsp.grant,
                 rsp.has_data,
                 head.id,
                 expected_grant(
                     l, head.kind
                 ),
                 data
                 ));
          end
        end
        rsp_active = 1'b1;
        rsp_line   = l;
        rsp_first  = rsp;
        rsp_beat   = 0;
      end else if (l != rsp_line || rsp.id != rsp_first.id || rsp.grant != rsp_first.grant ||
                   rsp.has_data != rsp_first.has_data) begin
        fail("response changed in flight");
      end
      if (l >= 0) begin
        if (rsp.has_data && rsp.data != cur[l][rsp_beat*BeatBits+:BeatBits]) begin
          fail($sformatf("line %0d beat %0d data", l, rsp_beat));
        end
        if (rsp.last != (!rsp.has_data || rsp_beat == 1)) begin
          fail("response last flag");
        end
      end
    end

    // Probe: first offer must be needed
    if (probe_valid) begin
      int l;
      l = line_of(probe.addr);
      checks++;
      if (!probe_active) begin
        bit ok;
        ok = 1'b0;
        if (l >= 0 && e_valid[l] && !e_probe_wait[l] && probe.way == l_way[l]) begin
          if (forward_due(l) && l1_present[l]) begin
            ok = probe.kind == PROBE_INVALIDATE;
          end else if (answer_waits(l)) begin
            ok = !e_need_fill[l] && !(rsp_active && rsp_line == l) &&
                probe.kind == PROBE_INVALIDATE;
          end else if (in_tail(l) && !e_need_fill[l] && !(rsp_active && rsp_line == l)) begin
            if (kept_tokens(l) == 0) begin
              ok = l1_present[l] && probe.kind == PROBE_INVALIDATE;
            end else if (kept_tokens(l) < AllTokens) begin
              ok = l1_unique[l] && probe.kind == PROBE_DOWNGRADE;
            end
          end
        end
        if (!ok) fail($sformatf("probe %p not needed by line %0d", probe, l));
        probe_active = 1'b1;
        probe_first  = probe;
      end else if (probe != probe_first) begin
        fail("probe changed in flight");
      end
    end

    // Fill and load
    if (fill_valid) begin
      int l;
      l = line_of(fill.addr);
      checks++;
      if (l < 0 || !e_valid[l] || fill.way != l_way[l] || fill.data != e_data[l]) begin
        fail($sformatf("fill for line %0d", l));
      end
    end
    if (load_valid) begin
      int l;
      l = line_of(load.addr);
      checks++;
      if (l < 0 || !e_valid[l] || !e_complete[l] || e_need_fill[l] || load.way != l_way[l] ||
          arr[l] != cur[l] || e_tokens[l] == 0) begin
        fail($sformatf("line load for line %0d", l));
      end
    end

    // Errors only where a test provokes them
    if (error.kinds != '0 && !expect_errors && !ring_broken) begin
      fail($sformatf("error event %p", error));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Events of one cycle, in the order the file applies them
  // ---------------------------------------------------------------------------
  task automatic push_checked(int r);
    int l;
    out_desc_t d;
    out_desc_t e;
    d = out[r];
    l = line_of(d.addr);
    e = '0;
    e.addr = d.addr;
    if (l < 0 || !e_valid[l]) begin
      fail("push for an unknown line");
      return;
    end
    if (e_kind[l] == K_COLLECT && e_complete[l]) begin
      e.dest = (e_fdest[l] != stop_id) ? e_fdest[l] : line_home(CFG, l_addr[l]);
      e.fdest = e.dest;
      e.tokens = token_count_t'(e_tokens[l]);
      e.prio = e_prio[l];
      e.dirty = e_dirty[l];
      e.store_pending = e_store[l];
      e.data_src = SRC_VICTIM;
      e.way = l_way[l];
      e.victim = victim_idx_t'(e_victim[l]);
      if (e_tokens[l] != AllTokens) fail("collect handed on without every token");
      w_tokens[l] += e_tokens[l];
      w_prio[l]  = 1'b1;
      w_dirty[l] = e_dirty[l];
      e_valid[l] = 1'b0;
      n_handon++;
    end else begin
      // passive forward
      note(l, $sformatf("forward %0d tokens", e_tokens[l]));
      if (!forward_due(l) || l1_present[l]) fail($sformatf("line %0d forwarded without cause", l));
      e.dest = e_fdest[l];
      e.fdest = e_fdest[l];
      e.tokens = token_count_t'(e_tokens[l]);
      e.store_pending = 1'b1;
      e.data_src = SRC_NONE;
      e.way = l_way[l];
      e.victim = d.victim;
      w_tokens[l] += e_tokens[l];
      e_tokens[l] = 0;
      e_has_data[l] = 1'b0;
      e_need_fill[l] = 1'b0;
      e_fwd_due[l] = 0;
      n_forward++;
    end
    e.victim = d.victim;
    checks++;
    if (d != e) fail($sformatf("line %0d push %p, expected %p", l, d, e));
    if (exp_push_line.size() > 0 && exp_push_line[0] == l) begin
      if (int'(d.tokens) != exp_push_tokens[0] || int'(d.prio) != exp_push_prio[0] ||
          d.dest != exp_push_dest[0] || int'(d.store_pending) != exp_push_store[0]) begin
        fail($sformatf(
             "line %0d push %p, script wants %0d tokens P %0d to %0d sp %0d",
             l,
             d,
             exp_push_tokens[0],
             exp_push_prio[0],
             exp_push_dest[0],
             exp_push_store[0]
             ));
      end
      void'(exp_push_line.pop_front());
      void'(exp_push_tokens.pop_front());
      void'(exp_push_prio.pop_front());
      void'(exp_push_dest.pop_front());
      void'(exp_push_store.pop_front());
    end
  endtask

  // Hand-on of a GETS or GETM: tag write with or without a push
  task automatic handon_checked(int push_ring);
    int l;
    int kept;
    bit rec_any;
    bit send;
    out_desc_t e;
    line_state_t st;
    l = line_of(tag.addr);
    checks++;
    if (l < 0 || !e_valid[l] || !in_tail(
            l
        ) || e_need_fill[l] || e_probe_wait[l] || e_kind[l] == K_COLLECT) begin
      fail($sformatf("hand-on of line %0d before it is due", l));
      return;
    end
    rec_any = e_fdest[l] != stop_id;
    kept = kept_tokens(l);
    send = kept != e_tokens[l];
    if ((kept == 0 && l1_present[l]) || (kept < AllTokens && l1_unique[l])) begin
      fail($sformatf("line %0d handed on with the L1 holding more than %0d tokens allow", l, kept));
    end
    e = '0;
    if (send) begin
      e.addr = l_addr[l];
      e.dest = e_fdest[l];
      e.fdest = e_fdest[l];
      e.tokens = token_count_t'(e_tokens[l] - kept);
      e.prio = e_prio[l] && kept == 0;
      e.dirty = e_dirty[l] && kept == 0;
      e.store_pending = e_store[l];
      e.data_src = e_prio[l] ? SRC_ARRAY : SRC_NONE;
      e.way = l_way[l];
      e.free_way = e_prio[l] && kept == 0;
    end
    // the array must hold the line unless a unique L1 keeps a newer copy
    if ((kept != 0 || (send && e_prio[l])) && arr[l] != cur[l] &&
        !(kept == AllTokens && l1_unique[l] && l1_dirty[l])) begin
      fail($sformatf("line %0d handed on with a stale array", l));
    end
    if ((push_ring >= 0) != send) begin
      fail($sformatf("line %0d hand-on push %0d, model sends %0d", l, push_ring >= 0, send));
    end else if (send) begin
      e.victim = out[push_ring].victim;
      if (out[push_ring] != e)
        fail($sformatf("line %0d push %p, expected %p", l, out[push_ring], e));
    end
    st = '0;
    st.tokens = token_count_t'(kept);
    st.prio = e_prio[l];
    st.dirty = e_dirty[l] && kept != 0;
    st.l1_present = l1_present[l];
    st.l1_unique = l1_unique[l];
    if (tag.way != l_way[l] || tag.mask != '1 || tag.state != st) begin
      fail($sformatf("line %0d tag write %p, expected %p", l, tag.state, st));
    end
    if (exp_tag_line.size() > 0 && exp_tag_line[0] == l) begin
      if (int'(tag.state.tokens) != exp_tag_tokens[0] || int'(tag.state.prio) != exp_tag_prio[0]) begin
        fail($sformatf(
             "line %0d tag %p, script wants %0d tokens P %0d",
             l,
             tag.state,
             exp_tag_tokens[0],
             exp_tag_prio[0]
             ));
      end
      void'(exp_tag_line.pop_front());
      void'(exp_tag_tokens.pop_front());
      void'(exp_tag_prio.pop_front());
    end
    if (send && exp_push_line.size() > 0 && exp_push_line[0] == l) begin
      if (int'(e.tokens) != exp_push_tokens[0] || int'(e.prio) != exp_push_prio[0] ||
          e.dest != exp_push_dest[0] || int'(e.store_pending) != exp_push_store[0]) begin
        fail($sformatf(
             "line %0d hand-on %p, script wants %0d tokens P %0d to %0d sp %0d",
             l,
             e,
             exp_push_tokens[0],
             exp_push_prio[0],
             exp_push_dest[0],
             exp_push_store[0]
             ));
      end
      void'(exp_push_line.pop_front());
      void'(exp_push_tokens.pop_front());
      void'(exp_push_prio.pop_front());
      void'(exp_push_dest.pop_front());
      void'(exp_push_store.pop_front());
    end

    note(l, $sformatf("hand-on kept %0d push %0d tag %p", kept, send, tag.state));
    // The line's state now lives in the tags
    w_tokens[l] += e_tokens[l] - kept;
    if (e_prio[l] && kept == 0) begin
      w_prio[l]  = 1'b1;
      w_dirty[l] = e_dirty[l];
    end
    c_tokens[l] = kept;
    c_prio[l]   = e_prio[l] && kept != 0;
    c_dirty[l]  = e_dirty[l] && kept != 0;
    n_handon++;
    if (e_queue[l].size() != 0) begin
      // a queued write goes on as a GETM from the kept state
      e_kind[l] = K_GETM;
      e_out[l] = 1'b0;
      e_complete[l] = 1'b0;
      e_tokens[l] = kept;
      e_prio[l] = c_prio[l];
      e_dirty[l] = c_dirty[l];
      e_has_data[l] = kept != 0;
      e_need_fill[l] = 1'b0;
      e_fdest[l] = stop_id;
      e_store[l] = 1'b0;
      e_back[l] = 1'b0;
      e_since[l] = 0;
      n_rearm++;
    end else begin
      e_valid[l] = 1'b0;
    end
  endtask

  task automatic apply_take(int l, mshr_take_t t, ref bit gained);
    if (l < 0 || !e_valid[l] || !e_out[l]) begin
      fail("take for a line with no outstanding entry");
      return;
    end
    note(l, $sformatf(
         "take copy %0d data %0d tokens %0d P %0d dirty %0d sp %0d fdest %0d dest %0d value %h",
         t.copy,
         t.has_data,
         t.tokens,
         t.prio,
         t.dirty,
         t.store_pending,
         t.fdest,
         t.dest,
         t.data[31:0]
         ));
    n_take++;
    if (t.copy) begin
      n_copy++;
      e_tokens[l] += 1;
      w_tokens[l] -= 1;
    end else begin
      e_tokens[l] += int'(t.tokens);
      w_tokens[l] -= int'(t.tokens);
      if (t.prio) begin
        if (!e_prio[l]) begin
          gained = 1'b1;
          e_fdest[l] = stop_id;
          e_store[l] = 1'b0;
        end
        e_prio[l]  = 1'b1;
        w_prio[l]  = 1'b0;
        e_dirty[l] = e_dirty[l] || t.dirty;
        w_dirty[l] = 1'b0;
      end
    end
    // A wrong message past 16 tokens leaves the miss at 16
    if (e_tokens[l] > AllTokens) e_tokens[l] = AllTokens;
    if (t.has_data && e_kind[l] != K_COLLECT) begin
      e_has_data[l] = 1'b1;
      e_need_fill[l] = e_need_fill[l] || arr[l] != t.data;
      e_data[l] = t.data;
    end
  endtask

  // Only whole data messages bring requestors, and a dest or fdest at the
  // memory stop names none
  task automatic merge_fields(int l, mshr_take_t t);
    if (t.copy || !t.has_data) return;
    if (t.dest != line_home(CFG, l_addr[l])) e_fdest[l] = further(l, e_fdest[l], t.dest);
    if (t.fdest != line_home(CFG, l_addr[l])) e_fdest[l] = further(l, e_fdest[l], t.fdest);
    if (t.store_pending && e_fdest[l] != stop_id) e_store[l] = 1'b1;
  endtask

  task automatic apply_events();
    bit tag_fire;
    bit [MaxRings-1:0] out_fire;
    int tag_line;

    // Outbound side first: it uses the state before this cycle's takes
    tag_fire = tag_valid && tag_ready;
    tag_line = tag_fire ? line_of(tag.addr) : -1;
    for (int r = 0; r < MaxRings; r++) begin
      out_fire[r] = out_valid[r] && out_ready[r];
    end
    if (tag_fire) begin
      int push_ring;
      push_ring = -1;
      for (int r = 0; r < MaxRings; r++) begin
        if (out_fire[r] && out[r].addr == tag.addr) push_ring = r;
      end
      handon_checked(push_ring);
    end
    for (int r = 0; r < MaxRings; r++) begin
      if (out_fire[r] && !(tag_fire && out[r].addr == tag.addr)) begin
        push_checked(r);
      end
    end

    // Own request injected
    for (int r = 0; r < MaxRings; r++) begin
      if (inject_valid[r] && inject_ready[r]) begin
        int l;
        l = line_of(inject[r].addr);
        if (l >= 0) begin
          // the tokens held in the tags move into the entry
          e_out[l] = 1'b1;
          note(l, "injected");
          e_back[l] = 1'b0;
          e_since[l] = 0;
          in_flight[l] = 1'b1;
          back_q_ring.push_back(r);
          back_q_addr.push_back(l_addr[l]);
          back_q_due.push_back(int'(cycle) + Stops);
          if (e_kind[l] != K_COLLECT) begin
            c_tokens[l] = 0;
            c_prio[l]   = 1'b0;
            c_dirty[l]  = 1'b0;
          end
        end
      end
    end

    // Own request back
    for (int i = back_q_due.size() - 1; i >= 0; i--) begin
      if (back_q_due[i] == int'(cycle)) begin
        int l;
        l = line_of(back_q_addr[i]);
        in_flight[l] = 1'b0;
        if (e_valid[l] && e_out[l]) e_back[l] = 1'b1;
        back_q_ring.delete(i);
        back_q_addr.delete(i);
        back_q_due.delete(i);
      end
    end

    // Response beats
    if (rsp_valid && rsp_ready) begin
      int l;
      l = rsp_line;
      note(l, $sformatf(
           "response beat id %0d grant %0d data %0d last %0d",
           rsp.id,
           rsp.grant,
           rsp.has_data,
           rsp.last
           ));
      if (rsp.last) begin
        rsp_active = 1'b0;
        if (l >= 0 && e_valid[l] && e_queue[l].size() > 0) begin
          if (exp_rsp_line.size() > 0 && exp_rsp_line[0] == l) begin
            if (rsp_first.id != exp_rsp_id[0] || rsp_first.grant != exp_rsp_grant[0] ||
                int'(rsp_first.has_data) != exp_rsp_data[0]) begin
              fail($sformatf(
                   "line %0d response %0d %0d %0d, script wants %0d %0d %0d",
                   l,
                   rsp_first.id,
                   rsp_first.grant,
                   rsp_first.has_data,
                   exp_rsp_id[0],
                   exp_rsp_grant[0],
                   exp_rsp_data[0]
                   ));
            end
            void'(exp_rsp_line.pop_front());
            void'(exp_rsp_id.pop_front());
            void'(exp_rsp_grant.pop_front());
            void'(exp_rsp_data.pop_front());
          end
          void'(e_queue[l].pop_front());
          l1_present[l] = 1'b1;
          l1_unique[l]  = l1_unique[l] || rsp_first.grant == GRANT_UNIQUE;
          n_rsp++;
        end
      end else begin
        rsp_beat = 1;
      end
    end

    // Probe sent and answered
    if (probe_valid && probe_ready) begin
      int l;
      l = line_of(probe.addr);
      if (l >= 0 && answer_waits(l)) n_reprobe++;
      probe_active = 1'b0;
      probe_q_line.push_back(l);
      probe_q_kind.push_back(probe.kind);
      probe_q_due.push_back(int'(cycle) + 1 + int'($urandom % 5));
      probe_q_tag.push_back(probe.tag);
      if (l >= 0) e_probe_wait[l] = 1'b1;
      note(l, $sformatf("probe %0d", probe.kind));
      n_probe++;
    end
    if (probe_done.valid) begin
      int l;
      l = probe_q_line[probe_pick];
      note(l, $sformatf("probe done had %0d dirty %0d", l1_present[l], l1_dirty[l]));
      if (l1_dirty[l]) begin
        arr[l] = cur[l];
        if (e_valid[l]) e_dirty[l] = 1'b1;
      end
      l1_dirty[l]  = 1'b0;
      l1_unique[l] = 1'b0;
      if (probe_q_kind[probe_pick] == PROBE_INVALIDATE) l1_present[l] = 1'b0;
      e_probe_wait[l] = 1'b0;
      if (probe_pick != 0) n_probe_passed++;
      probe_q_line.delete(probe_pick);
      probe_q_kind.delete(probe_pick);
      probe_q_due.delete(probe_pick);
      probe_q_tag.delete(probe_pick);
    end

    // Fill and load
    if (fill_valid && fill_ready) begin
      int l;
      l = line_of(fill.addr);
      arr[l] = fill.data;
      note(l, $sformatf("fill %h", fill.data[31:0]));
      e_need_fill[l] = 1'b0;
      n_fill++;
    end
    if (load_valid && load_ready) begin
      load_line = line_of(load.addr);
      note(load_line, $sformatf("load, array %h", arr[load_line][31:0]));
      load_due = int'(cycle) + 2 + int'($urandom % 3);
      n_load++;
    end
    if (load_data_valid) begin
      load_line = -1;
    end

    // Takes, records and holder notes of this cycle
    for (int r = 0; r < Rings; r++) begin
      bit gained_tok;
      bit gained_data;
      int l;
      gained_tok  = 1'b0;
      gained_data = 1'b0;
      if (tok_line[r] >= 0 && take_tok[r].valid && !expect_errors) begin
        apply_take(tok_line[r], take_tok[r], gained_tok);
      end
      if (data_line[r] >= 0 && take_data[r].valid && !expect_errors) begin
        apply_take(data_line[r], take_data[r], gained_data);
      end
      if (tok_line[r] >= 0 && take_tok[r].valid && !expect_errors) begin
        merge_fields(tok_line[r], take_tok[r]);
      end
      if (data_line[r] >= 0 && take_data[r].valid && !expect_errors) begin
        merge_fields(data_line[r], take_data[r]);
      end
      // A take comes a cycle after its message, so a record beside it was made
      // in the cycle P was taken: it is kept, after the message's requestors
      l = pipe_line[r][1];
      if (l >= 0 && pipe_record[r][1] && !expect_errors) begin
        n_record++;
        note(l, $sformatf("record %0d from %0d", pipe_kind[r][1], pipe_source[r][1]));
        e_fdest[l] = further(l, e_fdest[l], pipe_source[r][1]);
        if (pipe_kind[r][1] != REQ_GETS) e_store[l] = 1'b1;
      end
      if (l >= 0 && pipe_holder[r][1] && e_valid[l] && !e_out[l]) begin
        n_holder++;
        note(l, $sformatf("holder note %p", pipe_state[r][1]));
        e_tokens[l] = int'(pipe_state[r][1].tokens);
        e_prio[l]   = pipe_state[r][1].prio;
        e_dirty[l]  = pipe_state[r][1].dirty;
        if (e_tokens[l] == 0) e_has_data[l] = 1'b0;
      end
    end

    // A collect left with nothing frees once no request for its line is in flight
    for (int l = 0; l < NumLines; l++) begin
      if (e_valid[l] && !e_out[l] && e_kind[l] == K_COLLECT && e_tokens[l] == 0 &&
          e_idx[l] >= 0 && !line_busy(
              l
          )) begin
        note(l, "collect abandoned");
        e_valid[l] = 1'b0;
        n_abandon++;
      end
    end

    // Completion
    for (int l = 0; l < NumLines; l++) begin
      if (e_valid[l] && e_out[l] && !e_complete[l]) begin
        unique case (e_kind[l])
          K_GETS:  e_complete[l] = e_has_data[l] && e_tokens[l] > 0;
          K_GETM:  e_complete[l] = e_has_data[l] && e_tokens[l] == AllTokens;
          default: e_complete[l] = e_tokens[l] == AllTokens;
        endcase
      end
    end

    // Allocation, collect, merge
    if (alloc_valid && alloc_ready) begin
      int l;
      l = alloc_line;
      alloc_taken = 1'b1;
      alloc_pending[l] = 1'b0;
      e_valid[l] = 1'b1;
      e_idx[l] = -1;
      e_out[l] = 1'b0;
      e_kind[l] = (alloc.kind == ALLOC_GETS) ? K_GETS : K_GETM;
      e_tokens[l] = c_tokens[l];
      e_prio[l] = c_prio[l];
      e_dirty[l] = c_dirty[l];
      e_has_data[l] = c_tokens[l] != 0;
      e_need_fill[l] = 1'b0;
      e_fdest[l] = stop_id;
      e_store[l] = 1'b0;
      e_back[l] = 1'b0;
      e_complete[l] = 1'b0;
      e_queue[l].delete();
      e_queue[l].push_back('{id: alloc.core_id, kind: alloc.core_kind});
      e_accepted[l] = 1;
      // a line held with what the request needs sends no request, and its
      // tokens move into the entry at once
      if (c_tokens[l] != 0 && (alloc.kind == ALLOC_GETS || c_tokens[l] == AllTokens)) begin
        e_out[l] = 1'b1;
        e_complete[l] = 1'b1;
        c_tokens[l] = 0;
        c_prio[l] = 1'b0;
        c_dirty[l] = 1'b0;
      end
      e_since[l] = 0;
      note(l, $sformatf("alloc %p", alloc));
      e_fwd_due[l] = 0;
      e_probe_wait[l] = 1'b0;
      n_alloc++;
    end
    if (collect_valid && collect_ready) begin
      int l;
      l = collect_line;
      collect_taken = 1'b1;
      collect_pending[l] = 1'b0;
      e_valid[l] = 1'b1;
      e_idx[l] = -1;
      e_out[l] = 1'b0;
      e_kind[l] = K_COLLECT;
      e_tokens[l] = c_tokens[l];
      e_prio[l] = 1'b1;
      e_dirty[l] = c_dirty[l];
      e_has_data[l] = 1'b1;
      e_need_fill[l] = 1'b0;
      e_fdest[l] = stop_id;
      e_store[l] = 1'b0;
      e_back[l] = 1'b0;
      e_complete[l] = 1'b0;
      e_queue[l].delete();
      e_accepted[l] = Merges;
      e_victim[l]   = int'(collect.victim);
      note(l, $sformatf("collect %p", collect.state));
      e_since[l] = 0;
      e_fwd_due[l] = 0;
      e_probe_wait[l] = 1'b0;
      // the victim's tokens sit with the evict unit from now on
      c_tokens[l] = 0;
      c_prio[l] = 1'b0;
      c_dirty[l] = 1'b0;
      n_collect++;
    end
    if (merge_valid && merge_ready) begin
      int l;
      l = merge_line;
      e_queue[l].push_back('{id: merge.core_id, kind: merge.core_kind});
      note(l, $sformatf("merge id %0d kind %0d", merge.core_id, merge.core_kind));
      e_accepted[l]++;
      n_merge++;
    end
  endtask

  // COLLECT entries hold their tokens outside the tags: count them with the entry
  task automatic check_conservation_all();
    for (int l = 0; l < NumLines; l++) begin
      int held;
      int prios;
      if (e_valid[l] && (e_out[l] || e_kind[l] == K_COLLECT)) begin
        held  = e_tokens[l];
        prios = int'(e_prio[l]);
      end else begin
        held  = c_tokens[l];
        prios = int'(c_prio[l]);
      end
      if (held + w_tokens[l] != AllTokens || prios + int'(w_prio[l]) != 1) begin
        fail($sformatf(
             "line %0d: %0d tokens held, %0d outside, P here %0d outside %0d",
             l,
             held,
             w_tokens[l],
             prios,
             w_prio[l]
             ));
      end
    end
  endtask

  // Learn each new entry's index from the view
  task automatic map_entries();
    for (int l = 0; l < NumLines; l++) begin
      if (e_valid[l] && e_idx[l] < 0) begin
        for (int i = 0; i < Entries; i++) begin
          if (view[i].valid && view[i].addr == l_addr[l]) e_idx[l] = i;
        end
        if (e_idx[l] < 0) fail($sformatf("line %0d allocated but not in the view", l));
      end
    end
  endtask

  // Liveness: a due forward and an entry's whole life are bounded
  task automatic check_progress();
    for (int l = 0; l < NumLines; l++) begin
      if (!e_valid[l]) continue;
      e_since[l]++;
      if (e_since[l] > StuckCycles) begin
        fail($sformatf("line %0d entry stuck for %0d cycles", l, e_since[l]));
        e_since[l] = 0;
      end
      if (forward_due(l)) begin
        e_fwd_due[l]++;
        if (e_fwd_due[l] > 200) begin
          fail($sformatf("line %0d owes a forward for %0d cycles", l, e_fwd_due[l]));
          e_fwd_due[l] = 0;
        end
      end else begin
        e_fwd_due[l] = 0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // The cycle loop
  // ---------------------------------------------------------------------------
  bit   in_reset;

  // Every cycle's work runs in this one process; tests wait for it
  event cycle_done;

  always @(negedge clk) begin
    if (!in_reset) begin
      cycle++;
      map_entries();
      drive_inputs();
      drive_queue();
      note_seen_view();
      clear_script();
      #1;
      if (!expect_errors) begin
        check_view();
        check_outputs();
        check_queue();
      end
      queue_events();
      apply_events();
      if (!expect_errors && !ring_broken) check_conservation_all();
      check_progress();
      ->cycle_done;
    end
  end

  task automatic one_cycle();
    @(cycle_done);
  endtask

  initial begin
    in_reset = 1'b1;
    forever begin
      @(posedge clk);
      if (cycle > WatchdogCycles) begin
        $fatal(1, "watchdog: %0d cycles", cycle);
      end
    end
  end

  task automatic clear_inputs();
    alloc_valid = 1'b0;
    alloc_taken = 1'b0;
    collect_taken = 1'b0;
    alloc = '0;
    merge_valid = 1'b0;
    merge = '0;
    collect_valid = 1'b0;
    collect = '0;
    take_tok = '0;
    take_data = '0;
    req_back = '0;
    record = '0;
    holder = '0;
    busy = '0;
    pipe = '0;
    for (int r = 0; r < MaxRings; r++) begin
      for (int s = 0; s < SnoopStages; s++) begin
        pipe_line[r][s]   = -1;
        pipe_record[r][s] = 1'b0;
        pipe_holder[r][s] = 1'b0;
      end
    end
    inject_ready = '0;
    out_ready = '0;
    probe_ready = 1'b0;
    probe_done = '0;
    tag_ready = 1'b0;
    fill_ready = 1'b0;
    load_ready = 1'b0;
    load_data_valid = 1'b0;
    load_data = '0;
    rsp_ready = 1'b0;
    clear_script();
  endtask

  // Reset: every ready low and every valid low while it is held
  task automatic do_reset(int cycles);
    in_reset = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    clear_inputs();
    reset_world();
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      cycle++;
      alloc_valid   = 1'b1;
      collect_valid = 1'b1;
      #1;
      if (alloc_ready || collect_ready || merge_ready || rsp_valid || probe_valid || tag_valid ||
          fill_valid || load_valid || |inject_valid || |out_valid) begin
        fail("a port is active in reset");
      end
      for (int e = 0; e < Entries; e++) begin
        if (view[e].valid) fail("view valid in reset");
      end
      alloc_valid   = 1'b0;
      collect_valid = 1'b0;
    end
    rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  task automatic run_cycles(int n);
    for (int i = 0; i < n; i++) begin
      one_cycle();
    end
  endtask

  function automatic bit all_idle();
    for (int l = 0; l < NumLines; l++) begin
      if (e_valid[l] || alloc_pending[l] || collect_pending[l] || in_flight[l]) return 1'b0;
    end
    return !rsp_active && probe_q_due.size() == 0 && !alloc_valid && !collect_valid;
  endfunction

  // Stop new work and let the world complete every entry
  task automatic drain();
    int waited;
    draining = 1'b1;
    waited   = 0;
    while (!all_idle() && waited < 20000) begin
      one_cycle();
      waited++;
    end
    if (!all_idle()) fail("entries left after draining");
    draining = 1'b0;
    one_cycle();
    for (int i = 0; i < Entries; i++) begin
      if (view[i].valid) fail($sformatf("entry %0d still valid after draining", i));
    end
  endtask

  task automatic set_random(int level);
    random_on = 1'b1;
    p_alloc = 20;
    p_merge = 10;
    p_collect = 4;
    p_request = 10 + 5 * level;
    p_take = 20;
    p_ready = 70;
    p_inject = (level == 0) ? 70 : 25;
    p_store = 10;
    p_qpush = 25;
    p_qleft = 40;
  endtask

  task automatic quiet();
    random_on = 1'b0;
    p_ready = 100;
    p_inject = 100;
    p_request = 0;
    p_take = 0;
  endtask

  `include "tst_mshr_file_tests.svh"

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    string test;
    wait (enable_i);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("trace=%d", trace_line)) trace_line = -1;
    void'($urandom(seed));
    cycle = 0;
    errors_seen = 0;
    checks = 0;
    next_core_id = 0;
    random_on = 1'b0;
    draining = 1'b0;
    expect_errors = 1'b0;
    ring_broken = 1'b0;
    hold_inject = 1'b0;
    hold_rsp = 1'b0;
    q_stream = 1'b0;
    q_stream_leave = 1'b0;
    q_stream_line = 0;
    q_stream_keep = '0;
    q_stream_next = 0;
    sc_qpush_own = 1'b0;
    sc_qleave_kept = 1'b0;
    q_flush = 1'b0;
    p_qpush = 0;
    p_qleft = 0;
    p_ready = 100;
    p_inject = 100;
    do begin
      stop_id = stop_id_t'($urandom % Stops);
    end while (stop_id == CFG.MEM_STOP_ID[0] || stop_id == CFG.MEM_STOP_ID[1]);
    init_lines();
    $display("mshr_file test %s seed %0d stop %0d rings %0d entries %0d", test, seed, stop_id,
             Rings, Entries);
    clear_inputs();
    do_reset(3);

    case (test)
      "gets":    test_gets();
      "getm":    test_getm();
      "upgrade": test_upgrade();
      "merge":   test_merge();
      "collect": test_collect();
      "handon":  test_handon();
      "errors":  test_errors();
      "error_masks": test_error_masks();
      "full":    test_full();
      "reset":   test_reset();
      "random":  test_random();
      "hold":    test_hold();
      default:   $fatal(1, "unknown test %s", test);
    endcase

    $display("%0d cycles, %0d checks: %0d allocs %0d merges %0d collects %0d responses", cycle,
             checks, n_alloc, n_merge, n_collect, n_rsp);
    $display("  %0d takes (%0d copies) %0d records %0d holder notes %0d forwards %0d hand-ons",
             n_take, n_copy, n_record, n_holder, n_forward, n_handon);
    $display("  %0d probes (%0d before an answer) %0d fills %0d loads %0d re-armed %0d abandoned",
             n_probe, n_reprobe, n_fill, n_load, n_rearm, n_abandon);
    $display("  %0d probes done ahead of an older one", n_probe_passed);
    $display("  %0d data pushes of the stand-in queue, %0d epoch flips", n_qpush, n_qflip);
    $display("  %0d requests past other data of their group, %0d entry cycles behind own data",
             n_inject_past_group, n_held_own);
    if (checks == 0) begin
      fail("nothing was checked");
    end
    if (exp_push_line.size() != 0 || exp_rsp_line.size() != 0 || exp_tag_line.size() != 0) begin
      fail($sformatf(
           "%0d pushes, %0d responses and %0d tag writes the script expected never came",
           exp_push_line.size(),
           exp_rsp_line.size(),
           exp_tag_line.size()
           ));
    end
    if (errors_seen == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d errors", errors_seen);
    end
  end

endmodule
