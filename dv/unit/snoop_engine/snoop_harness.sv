// Snoop engine of one ring with its neighbours modelled and a reference model
// of the request table. The harness plays the ring stop, the tag and data
// arrays, the MSHR file, the evict unit and the core port, predicts every
// record, holder note, claim, tag write, probe and message from the
// specification, and checks the engine against it cycle by cycle.
module snoop_harness #(
  parameter tst_pkg::tst_cfg_t CFG = tst_pkg::TstCfgSmall,
  parameter int unsigned RING = 0
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  int   test_i,
  input  logic stop_i,
  output logic drained_o,
  output int   errors_o,
  output int   messages_o,
  output int   latency_max_o,
  output int   latency_probe_max_o
);

  import tst_pkg::*;

  // Test selection, shared with the top
  localparam int TestBasic = 0;
  localparam int TestBackToBack = 1;
  localparam int TestProbeBypass = 2;
  localparam int TestLatency = 3;
  localparam int TestPressure = 4;
  localparam int TestReturns = 5;
  localparam int TestHandOn = 6;
  localparam int TestRandom = 7;
  localparam int TestOpenBurst = 8;
  localparam int TestOverflow = 9;
  localparam int TestQueued = 10;
  localparam int TestReturnWait = 11;
  localparam int TestDirtyRace = 12;
  localparam int TestVictimReturn = 13;
  localparam int TestWbRace = 14;

  localparam int unsigned Lines = 48;
  localparam int unsigned Sets = CFG.SETS;
  localparam int unsigned Ways = CFG.WAYS;
  localparam int unsigned Mshrs = CFG.MSHRS;
  localparam int unsigned Victims = CFG.VICTIMS;
  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned MaxMsgs = 4096;
  localparam stop_id_t StopId = 4'd1;
  localparam int unsigned WalkCycles = 6;
  // Messages that passing requests extend, queued at once. The burst test goes
  // up to the protocol bound the engine's table is sized to, minus the requests
  // still in flight, and the others stay well below it.
  localparam int OpenBound = int'(tst_snoop_pkg::open_table_size(CFG));
  localparam int PrioLimit = 10;
  localparam int BurstLimit = OpenBound - 4;
  localparam int QueueLimit = 56;
  // The queued test closes the ring for most of each round
  localparam int QueuedRound = 300;
  localparam int QueuedOpen = 220;
  // Protocol chapter, Returns: a buffered return is looked up within
  // (RETURN_ENTRIES + 2) x N cycles of its arrival
  localparam int ReturnBound = (int'(CFG.RETURN_ENTRIES) + 2) * int'(CFG.NUM_STOPS);

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------
  logic                               active;
  ring_req_t                          snoop_req;
  busy_line_t       [SnoopStages-1:0] busy;
  ring_tok_t                          ret;
  logic                               ret_room;
  logic                               reserve_req;
  logic                               tok_valid;
  ring_tok_t                          tok;
  logic                               tok_ready;
  logic                               data_valid;
  ring_data_t                         data_msg;
  logic                               data_late;
  line_data_t                         data_payload;
  logic                               data_ready;
  queued_view_t                       queued;
  queued_push_t                       queued_push;
  queued_lines_t                      flip;
  busy_line_t                         tag_rd;
  tag_way_t         [       Ways-1:0] tag_ways;
  snoop_tag_write_t                   tag_wr;
  data_snoop_read_t                   data_rd;
  line_data_t                         data_line;
  mshr_view_t       [      Mshrs-1:0] mshr_view;
  mshr_record_t                       mshr_record;
  mshr_holder_t                       mshr_holder;
  logic                               mshr_out_valid;
  out_desc_t                          mshr_out;
  logic                               mshr_out_ready;
  victim_view_t     [    Victims-1:0] victim_view;
  victim_event_t                      victim_claim;
  victim_event_t                      victim_release;
  logic                               evict_out_valid;
  out_desc_t                          evict_out;
  logic                               evict_out_ready;
  logic                               probe_valid;
  probe_req_t                         probe;
  logic                               probe_ready;
  probe_done_t                        probe_done;
  busy_line_t       [            1:0] wb_stored;
  error_event_t                       error;
  event_pulses_t                      events;

  // The MSHR file raises a push only while its line is outside the snoop
  // pipeline, and the queue leaves that check to it. The stand-in's pending
  // push is therefore shown only in such cycles.
  logic mshr_line_busy;
  logic mshr_offer;

  always_comb begin
    mshr_line_busy = 1'b0;
    for (int s = 0; s < SnoopStages; s++) begin
      mshr_line_busy |= busy[s].valid && busy[s].addr == mshr_out.addr;
    end
  end

  assign mshr_offer = mshr_out_valid && !mshr_line_busy;

  tst_snoop_engine #(
    .CFG (CFG),
    .RING(RING)
  ) u_dut (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .stop_id_i          (StopId),
    .active_i           (active),
    .snoop_req_i        (snoop_req),
    .busy_o             (busy),
    .ret_i              (ret),
    .ret_room_o         (ret_room),
    .tok_inject_valid_o (tok_valid),
    .tok_inject_o       (tok),
    .tok_inject_ready_i (tok_ready),
    .data_inject_valid_o(data_valid),
    .data_inject_o      (data_msg),
    .data_inject_late_o (data_late),
    .data_payload_o     (data_payload),
    .data_inject_ready_i(data_ready),
    .queued_o           (queued),
    .queued_push_o      (queued_push),
    .flip_i             (flip),
    .reserve_req_o      (reserve_req),
    .tag_rd_o           (tag_rd),
    .tag_rd_ways_i      (tag_ways),
    .tag_wr_o           (tag_wr),
    .data_rd_o          (data_rd),
    .data_rd_i          (data_line),
    .mshr_view_i        (mshr_view),
    .mshr_record_o      (mshr_record),
    .mshr_holder_o      (mshr_holder),
    .mshr_out_valid_i   (mshr_offer),
    .mshr_out_i         (mshr_out),
    .mshr_out_ready_o   (mshr_out_ready),
    .victim_view_i      (victim_view),
    .victim_claim_o     (victim_claim),
    .victim_release_o   (victim_release),
    .evict_out_valid_i  (evict_out_valid),
    .evict_out_i        (evict_out),
    .evict_out_ready_o  (evict_out_ready),
    .probe_valid_o      (probe_valid),
    .probe_o            (probe),
    .probe_ready_i      (probe_ready),
    .probe_done_i       (probe_done),
    .wb_stored_i        (wb_stored),
    .error_o            (error),
    .events_o           (events)
  );

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  typedef struct {
    line_addr_t addr;
    int         set;
    int         way;
    logic       present;
    int         tokens;
    logic       prio;
    logic       dirty;
    logic       l1p;
    logic       l1u;
    int         version;
    logic       push_pending;
    logic       l1_writable;
    // A dirty L1 answer made the line dirty here and its P has not left since
    logic       answer_dirty;
    // So did an L1 writeback, whose tag write lands in wb_cycle. Stage-0 reads
    // of earlier cycles still see the L1 bits from before it.
    logic       wb_dirty;
    int         wb_cycle;
    logic       l1p_before;
    logic       l1u_before;
  } line_t;

  typedef struct {
    int line;
    logic is_data;
    logic epoch;
    int dest;
    int fdest;
    int tokens;
    logic prio;
    logic dirty;
    logic sp;
    logic from_victim;
    int victim;
    line_data_t victim_data;
    logic free_way;
    logic release_victim;
    logic release_port;
    logic mergeable;
    logic probe;
    logic probe_down;
    logic probe_done;
    int probe_cycle;
    logic victim_wait;
    int arrival;
    logic answer;
    logic alone;
    logic alone_at_answer;
    logic turn;
    logic turned;
    int ret_id;
  } msg_t;

  typedef struct {
    int   id;
    int   line;
    int   tokens;
    logic looking;
    logic queued;
    int   arrival;
    logic late;
  } ret_t;

  typedef struct {
    logic valid;
    logic outstanding;
    int   line;
    int   timer;
  } mshr_t;

  typedef struct {
    logic       valid;
    logic       unsent;
    logic       prepared;
    logic       claimed;
    logic       pushed;
    int         line;
    int         tokens;
    logic       prio;
    logic       dirty;
    int         timer;
    line_data_t data;
  } victim_t;

  typedef struct {
    logic valid;
    logic lookup;
    int line;
    int kind;
    int source;
    int ret_id;
    int cycle;
    mshr_view_t [Mshrs-1:0] mview;
    victim_view_t [Victims-1:0] vview;
  } op_t;

  line_t            lines                [          Lines];
  msg_t             msgs                 [        MaxMsgs];
  int               next_msg;
  int               line_q               [          Lines] [   $];
  int               probe_q              [              $];
  ret_t             rets                 [              $];
  int               next_ret_id;
  mshr_t            mshrs                [          Mshrs];
  victim_t          victims              [        Victims];
  int               free_q_addr          [              $];
  int               free_q_way           [              $];
  int               free_q_cycle         [              $];
  int               release_expect;
  int               release_expect_cycle;
  int               quiet_free           [$];
  op_t              s0_op;
  op_t              s1_op;
  int               cycle;
  int               errors;
  int               msg_count;
  int               lat_max;
  int               lat_probe_max;
  int               active_count;
  int               lat_hist             [             16];
  logic             trace;
  int               ret_line;
  int               ret_tokens;

  // What the run exercised
  int               n_record;
  int               n_holder;
  int               n_claim;
  int               n_absorb;
  int               n_overflow;
  int               n_reinject;
  int               n_ret_take;
  int               n_kept;
  int               max_ret_wait;
  // The want bit of this stop's home slot on the request subring
  logic             req_home_kept;
  int               n_merge_prio;
  int               n_merge_hand_on;
  int               n_turn;
  int               n_turn_prio;
  int               n_hand_on_store;
  int               n_claim_on_offer;
  int               n_dropped;
  int               n_probe;
  int               n_unit_push;
  int               n_probe_passed;
  int               answer_pick;
  int               n_free;
  int               n_same_line;
  int               n_own;
  int               n_first_access;
  int               n_queued_group;
  // Group epochs: the model's, the flips due at the end of the cycle, the
  // data push the queue should report and the departure it reported
  queued_lines_t    epoch_model;
  queued_lines_t    flip_due;
  logic [31:0]      flip_rng;
  logic             unit_from_mshr;
  logic             push_expect;
  int               push_expect_line;
  queued_left_t     left_expect;
  int               n_flip;
  int               n_left_old_epoch;
  int               n_late;
  logic             late_due;
  line_data_t       late_want;
  int               late_line;
  int               max_pending;
  int               max_open;
  int               last_req_line;
  logic             was_empty;
  logic             claimed              [        Victims];
  int               l1_line_q            [              $];
  logic             l1_down_q            [              $];
  logic             l1_dirty_q           [              $];
  int               l1_due_q             [              $];
  int               inval_line_q         [              $];
  int               inval_due_q          [              $];
  int               n_dirty_marked;
  int               n_dirty_window;
  int               n_prio_dirty;
  int               n_victim_return;
  // The writeback of the round's line: when it may be shown, how long the
  // tag port then holds it, and the request driven for the next cycle
  int               wb_line;
  int               wb_show_at;
  int               wb_hold;
  int               wb_land_at;
  logic             wb_shown;
  int               drive_line;
  int               drive_cycle;
  int               n_wb_landed;
  int               n_wb_marked;
  int               n_wb_window;
  int               n_wb_tags;
  int               dir_step;
  int               dir_line;
  int               queued_sent;
  int               next_slot;
  int               sched_cycle          [              $];
  int               sched_line           [              $];
  int               sched_kind           [              $];

  // Expected side effects of the decision made this cycle
  logic             exp_tag_valid;
  snoop_tag_write_t exp_tag;
  mshr_record_t     exp_record;
  mshr_holder_t     exp_holder;
  victim_event_t    exp_claim;
  logic             exp_answer;
  logic             exp_push;
  error_event_t     exp_error;
  error_event_t     exp_error_q = '0;

  // Driven inputs
  logic             ret_want;
  ring_tok_t        ret_msg;
  tag_way_t         tag_mem              [           Sets] [Ways];
  line_data_t       data_pipe            [DataReadLatency];
  int               probe_answer_q       [              $];
  int               probe_due_q          [              $];
  probe_tag_t       probe_tag_q          [              $];
  logic             probe_hold;
  int               probe_delay_max;
  int               rate_req;
  int               rate_ready;
  int               phase;

  assign ret = ret_want && ret_room ? ret_msg : '0;

  // Stimulus draws from its own generator, so both simulators see one sequence
  logic [31:0] rng_q;

  function automatic int rnd(int lo, int hi);
    logic [31:0] x;
    x = rng_q;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    rng_q = x;
    return (hi <= lo) ? lo : lo + int'(x % 32'(hi - lo + 1));
  endfunction

  function automatic queued_group_t group_of(int line);
    return queued_group(lines[line].addr);
  endfunction

  // No data message of the group queued in the epoch
  function automatic logic epoch_empty(queued_group_t group, logic epoch);
    for (int i = 0; i < Lines; i++) begin
      if (group_of(i) == group) begin
        for (int k = 0; k < line_q[i].size(); k++) begin
          if (msgs[line_q[i][k]].is_data && msgs[line_q[i][k]].epoch == epoch) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Line groups with a data message queued, from the model's queues
  function automatic queued_lines_t queued_model();
    queued_lines_t q;
    q = '0;
    for (int i = 0; i < Lines; i++) begin
      for (int k = 0; k < line_q[i].size(); k++) begin
        if (msgs[line_q[i][k]].is_data) q[lines[i].addr[QueuedGroupBits:1]] = 1'b1;
      end
    end
    return q;
  endfunction

  // A push whose victim the view shows claimed is taken and not queued
  function automatic bit evict_live();
    return victim_view[evict_out.victim].unsent;
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("[ring %0d cycle %0d] %s", RING, cycle, what);
  endfunction

  // Content of a line in the data array
  function automatic line_data_t line_content(int line, int version);
    line_data_t d;
    for (int k = 0; k < 16; k++) begin
      d[k*32+:32] = 32'(lines[line].addr) * 32'd2654435761 + 32'(version) * 32'd40503 +
                    32'(k) * 32'd97 + 32'(RING);
    end
    return d;
  endfunction

  function automatic int find_line(line_addr_t addr);
    for (int i = 0; i < Lines; i++) begin
      if (lines[i].addr == addr) return i;
    end
    return -1;
  endfunction

  function automatic int reach(int to);
    return (RING == 1) ? int'(4'(StopId - 4'(to))) : int'(4'(4'(to) - StopId));
  endfunction

  function automatic int home(int line);
    return int'(CFG.MEM_STOP_ID[lines[line].addr[1]]);
  endfunction

  function automatic logic line_busy(int line);
    for (int s = 0; s < SnoopStages; s++) begin
      if (busy[s].valid && busy[s].addr == lines[line].addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Lines the harness may change behind the engine's back
  function automatic logic line_quiet(int line);
    if (line_busy(line) || line_q[line].size() != 0 || lines[line].push_pending) return 1'b0;
    if (tag_wr.valid && tag_wr.addr == lines[line].addr) return 1'b0;
    if (s0_op.valid && s0_op.line == line) return 1'b0;
    for (int i = 0; i < free_q_addr.size(); i++) begin
      if (free_q_addr[i] == line) return 1'b0;
    end
    for (int m = 0; m < Mshrs; m++) begin
      if (mshrs[m].valid && mshrs[m].line == line) return 1'b0;
    end
    for (int v = 0; v < Victims; v++) begin
      if (victims[v].valid && victims[v].line == line) return 1'b0;
    end
    for (int r = 0; r < rets.size(); r++) begin
      if (rets[r].line == line) return 1'b0;
    end
    if (ret_line == line) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int tokens_here(int line);
    int t;
    t = lines[line].present ? lines[line].tokens : 0;
    for (int r = 0; r < rets.size(); r++) begin
      if (rets[r].line == line) t += rets[r].tokens;
    end
    for (int v = 0; v < Victims; v++) begin
      if (victims[v].valid && victims[v].line == line) t += victims[v].tokens;
    end
    if (ret_line == line) t += ret_tokens;
    return t;
  endfunction

  // Core-side install of a line in its own way
  task automatic install(int line, int tokens, logic prio, logic dirty, logic l1p, logic l1u);
    lines[line].present     = (tokens != 0) || prio;
    lines[line].tokens      = tokens;
    lines[line].prio        = prio;
    lines[line].dirty       = dirty || (prio && lines[line].answer_dirty);
    lines[line].l1p         = l1p;
    lines[line].l1u         = l1u;
    lines[line].l1_writable = l1u;
    tag_mem[lines[line].set][lines[line].way].addr             <= lines[line].addr;
    tag_mem[lines[line].set][lines[line].way].state.tokens     <= 5'(tokens);
    tag_mem[lines[line].set][lines[line].way].state.prio       <= prio;
    tag_mem[lines[line].set][lines[line].way].state.dirty      <= lines[line].dirty;
    tag_mem[lines[line].set][lines[line].way].state.l1_present <= l1p;
    tag_mem[lines[line].set][lines[line].way].state.l1_unique  <= l1u;
  endtask

  task automatic install_random(int line);
    int   t;
    logic p;
    logic l1p;
    p = 1'(rnd(0, 1));
    t = p ? ((rnd(0, 3) == 0) ? 16 : rnd(1, 16)) : rnd(1, 8);
    if (t + tokens_here(line) > 16) t = 16 - tokens_here(line);
    if (t <= 0) return;
    l1p = 1'(rnd(0, 2) != 0);
    install(line, t, p, p && 1'(rnd(0, 1)), l1p, l1p && p && t == 16);
  endtask

  // ---------------------------------------------------------------------------
  // Reference decision, from the request table
  // ---------------------------------------------------------------------------
  function automatic int new_msg(int line, int dest, int fdest, int tokens, logic prio, logic dirty,
                                 logic sp, logic is_data);
    int id;
    id               = next_msg;
    next_msg         = (next_msg + 1) % MaxMsgs;
    msgs[id]         = '{default: 0};
    msgs[id].line    = line;
    msgs[id].dest    = dest;
    msgs[id].fdest   = fdest;
    msgs[id].tokens  = tokens;
    msgs[id].prio    = prio;
    msgs[id].dirty   = dirty;
    msgs[id].sp      = sp;
    msgs[id].is_data = is_data;
    msgs[id].arrival = cycle;
    msgs[id].ret_id  = -1;
    return id;
  endfunction

  // A victim or return names the home stop until a request turns it round
  function automatic logic going_home(int id);
    return msgs[id].dest == home(msgs[id].line);
  endfunction

  // A queued answer with P for the line, if any
  function automatic int prio_msg(int line);
    for (int i = 0; i < line_q[line].size(); i++) begin
      if (msgs[line_q[line][i]].prio && !going_home(line_q[line][i])) return line_q[line][i];
    end
    return -1;
  endfunction

  // A queued reads-only hand-on for the line, if any
  function automatic int hand_on_msg(int line);
    for (int i = 0; i < line_q[line].size(); i++) begin
      if (msgs[line_q[line][i]].mergeable && !msgs[line_q[line][i]].prio) return line_q[line][i];
    end
    return -1;
  endfunction

  task automatic queue_msg(int id);
    int n;
    msgs[id].epoch = epoch_model[group_of(msgs[id].line)];
    if (msgs[id].is_data && !unit_from_mshr) begin
      if (push_expect) fail("two data pushes in one cycle");
      push_expect      = 1'b1;
      push_expect_line = msgs[id].line;
    end
    line_q[msgs[id].line].push_back(id);
    if (msgs[id].probe) begin
      probe_q.push_back(id);
      n_probe++;
    end
    n = pending_msgs(1'b0);
    if (n > max_pending) max_pending = n;
    if (pending_msgs(1'b1) > max_open) max_open = pending_msgs(1'b1);
    msgs[id].alone = n == 1;
  endtask

  task automatic show_line(int line);
    $display("[ring %0d cycle %0d] line %0d present %0b tokens %0d P %0b here %0d rets %0d", RING,
             cycle, line, lines[line].present, lines[line].tokens, lines[line].prio, tokens_here(
             line), rets.size());
  endtask

  // More than 16 tokens in one place only follows a wrong return: 16 are kept
  // and the merge overflow is reported
  function automatic int capped(int line, int tokens);
    if (tokens <= 16) return tokens;
    exp_error = error_of(ERR_MERGE_OVERFLOW, lines[line].addr);
    n_overflow++;
    return 16;
  endfunction

  task automatic decide(op_t op);
    int   line;
    int   m_out;
    int   m_alloc;
    int   v;
    int   open;
    logic w;
    int   id;
    int   ret_tokens;
    logic changed;
    logic l1p_seen;
    logic l1u_seen;
    line = op.line;
    l1p_seen = (op.cycle < lines[line].wb_cycle) ? lines[line].l1p_before : lines[line].l1p;
    l1u_seen = (op.cycle < lines[line].wb_cycle) ? lines[line].l1u_before : lines[line].l1u;
    m_out = -1;
    m_alloc = -1;
    for (int i = 0; i < Mshrs; i++) begin
      if (op.mview[i].valid && op.mview[i].addr == lines[line].addr) begin
        if (op.mview[i].outstanding) m_out = i;
        else m_alloc = i;
      end
    end
    v = -1;
    for (int i = 0; i < Victims; i++) begin
      if (op.vview[i].valid && op.vview[i].unsent && op.vview[i].addr == lines[line].addr &&
          !claimed[i])
        v = i;
    end
    changed = 1'b0;
    if (trace) begin
      $display("[ring %0d cycle %0d] decide lookup %0b kind %0d line %0d", RING, cycle, op.lookup,
               op.kind, line);
      show_line(line);
    end

    if (op.lookup) begin
      int idx;
      idx = -1;
      for (int r = 0; r < rets.size(); r++) begin
        if (rets[r].id == op.ret_id) idx = r;
      end
      if (idx < 0) return;
      if (m_out < 0 && lines[line].present && lines[line].tokens != 0) begin
        lines[line].tokens = capped(line, lines[line].tokens + rets[idx].tokens);
        exp_tag_valid = 1'b1;
        exp_tag = '{
          valid: 1'b1,
          addr: lines[line].addr,
          way: 3'(lines[line].way),
          tokens: 5'(lines[line].tokens),
          prio: lines[line].prio
        };
        changed = 1'b1;
        n_absorb++;
      end else begin
        n_reinject++;
        for (int i = 0; i < Victims; i++) begin
          if (victims[i].valid && victims[i].line == line) n_victim_return++;
        end
        id = new_msg(line, home(line), home(line), rets[idx].tokens, 1'b0, 1'b0, 1'b0, 1'b0);
        msgs[id].turn = 1'b1;
        msgs[id].ret_id = rets[idx].id;
        queue_msg(id);
        exp_push = 1'b1;
        rets[idx].queued = 1'b1;
        rets[idx].looking = 1'b0;
        return;
      end
      rets.delete(idx);
    end else begin
      w = op.kind != 0;
      // A writer leaves the queued hand-on store-pending, whatever answers it
      open = hand_on_msg(line);
      if (open >= 0 && w) begin
        msgs[open].sp = 1'b1;
        n_hand_on_store++;
      end
      // A queued answer with P takes the request and ends the search
      open = prio_msg(line);
      if (open >= 0) begin
        if (reach(op.source) > reach(msgs[open].fdest)) msgs[open].fdest = op.source;
        if (w) msgs[open].sp = 1'b1;
        n_merge_prio++;
        return;
      end
      // So does a reads-only hand-on for a reader, which it now reaches too
      open = hand_on_msg(line);
      if (open >= 0 && !w) begin
        if (reach(op.source) > reach(msgs[open].fdest)) msgs[open].fdest = op.source;
        msgs[open].dest = msgs[open].fdest;
        n_merge_hand_on++;
        return;
      end
      if (m_out >= 0) begin
        exp_record = '{valid: 1'b1, idx: 4'(m_out), source: 4'(op.source), write: w};
        n_record++;
        return;
      end
      // Victim messages and returns already queued turn round to a writer,
      // and to a reader when they carry P
      for (int i = 0; i < line_q[line].size(); i++) begin
        int q;
        q = line_q[line][i];
        if (going_home(q) && (w || msgs[q].prio)) begin
          msgs[q].dest   = op.source;
          msgs[q].fdest  = op.source;
          msgs[q].sp     = w;
          msgs[q].turned = 1'b1;
          n_turn++;
          if (msgs[q].prio) n_turn_prio++;
        end
      end
      id = -1;
      if (!w) begin
        if (v >= 0 && victims[v].prio) begin
          id = new_msg(line, op.source, op.source, victims[v].tokens, 1'b1, victims[v].dirty, 1'b0,
                       1'b1);
        end else if (lines[line].present && lines[line].tokens != 0 && lines[line].prio) begin
          if (lines[line].tokens >= 2) begin
            id = new_msg(line, op.source, op.source, 1, 1'b0, 1'b0, 1'b0, 1'b1);
            lines[line].tokens -= 1;
            msgs[id].probe = l1u_seen;
            msgs[id].probe_down = 1'b1;
          end else begin
            id = new_msg(line, op.source, op.source, 1, 1'b1, lines[line].dirty, 1'b0, 1'b1);
            lines[line].tokens = 0;
            msgs[id].free_way = 1'b1;
            msgs[id].probe = l1p_seen;
          end
          changed = 1'b1;
        end
      end else begin
        ret_tokens = 0;
        for (int r = rets.size() - 1; r >= 0; r--) begin
          if (rets[r].line == line && !rets[r].queued) begin
            ret_tokens += rets[r].tokens;
            rets.delete(r);
            n_ret_take++;
          end
        end
        if (v >= 0) begin
          id = new_msg(
            line,
            op.source,
            op.source,
            capped(line, victims[v].tokens + ret_tokens),
            victims[v].prio,
            victims[v].prio && victims[v].dirty,
            1'b1,
            victims[v].prio
          );
        end else if (lines[line].present && lines[line].tokens != 0) begin
          id = new_msg(
            line,
            op.source,
            op.source,
            capped(line, lines[line].tokens + ret_tokens),
            lines[line].prio,
            lines[line].prio && lines[line].dirty,
            1'b1,
            lines[line].prio
          );
          msgs[id].free_way = lines[line].prio;
          msgs[id].probe = l1p_seen;
          lines[line].tokens = 0;
          changed = 1'b1;
        end else if (ret_tokens != 0) begin
          id = new_msg(line, op.source, op.source, capped(line, ret_tokens), 1'b0, 1'b0, 1'b1,
                       1'b0);
        end
      end
      if (id >= 0 && v >= 0 && (w || victims[v].prio)) begin
        msgs[id].from_victim    = victims[v].prio;
        msgs[id].victim         = v;
        msgs[id].victim_data    = victims[v].data;
        msgs[id].release_victim = 1'b1;
        msgs[id].release_port   = 1'b1;
        msgs[id].victim_wait    = 1'b1;
        claimed[v]              = 1'b1;
        victims[v].claimed      = 1'b1;
        exp_claim               = '{valid: 1'b1, idx: 3'(v)};
        if (trace) $display("[ring %0d cycle %0d] claim victim %0d line %0d", RING, cycle, v, line);
        n_claim++;
        // The evict unit keeps its push for the entry on offer, and the
        // engine drops it once the view shows the claim
        if (evict_out_valid && int'(evict_out.victim) == v) begin
          n_claim_on_offer++;
        end
      end
      if (id >= 0 && msgs[id].prio && msgs[id].dirty && !msgs[id].from_victim &&
          !tag_mem[lines[line].set][lines[line].way].state.dirty) begin
        n_dirty_window++;
      end
      // The engine's stage 1 sees the tag read of the last cycle
      if (id >= 0 && msgs[id].prio && lines[line].wb_dirty) begin
        if (tag_ways[lines[line].way].state.dirty) n_wb_tags++;
        else n_wb_window++;
      end
      if (id >= 0) begin
        msgs[id].mergeable = msgs[id].prio;
        msgs[id].answer    = 1'b1;
        msgs[id].arrival   = op.cycle;
        queue_msg(id);
        exp_push   = 1'b1;
        exp_answer = 1'b1;
      end
      if (changed) begin
        if (!lines[line].present || (lines[line].tokens == 0 && !lines[line].prio)) begin
          lines[line].present = 1'b0;
        end
        exp_tag_valid = 1'b1;
        exp_tag = '{
          valid: 1'b1,
          addr: lines[line].addr,
          way: 3'(lines[line].way),
          tokens: 5'(lines[line].tokens),
          prio: lines[line].prio
        };
      end
      if (m_alloc >= 0 && (changed || exp_claim.valid)) begin
        n_holder++;
        exp_holder.valid = 1'b1;
        exp_holder.idx   = 4'(m_alloc);
        exp_holder.state = '0;
        if (changed) begin
          exp_holder.state.tokens = 5'(lines[line].tokens);
          exp_holder.state.prio   = lines[line].prio;
        end
      end
    end
    if (op.lookup && changed && m_alloc >= 0) begin
      n_holder++;
      exp_holder.valid = 1'b1;
      exp_holder.idx = 4'(m_alloc);
      exp_holder.state = '0;
      exp_holder.state.tokens = 5'(lines[line].tokens);
      exp_holder.state.prio = lines[line].prio;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks of what left the engine this cycle
  // ---------------------------------------------------------------------------
  task automatic check_injection(logic is_data, ring_data_t m, op_t stage0, op_t stage1);
    int line;
    int id;
    line = find_line(m.addr);
    if (line < 0) begin
      fail($sformatf("message for unknown line %h", m.addr));
      return;
    end
    if (line_q[line].size() == 0) begin
      fail($sformatf("unexpected message for line %0d", line));
      return;
    end
    id = line_q[line][0];
    if (is_data) begin
      left_expect = '{valid: 1'b1, addr: m.addr, epoch: msgs[id].epoch};
      if (msgs[id].epoch != epoch_model[group_of(line)]) n_left_old_epoch++;
    end
    if (msgs[id].is_data != is_data) begin
      fail($sformatf(
           "line %0d: %s message where %s expected",
           line,
           is_data ? "data" : "token",
           msgs[id].is_data ? "data" : "token"
           ));
      return;
    end
    if (int'(m.dest) != msgs[id].dest || int'(m.fdest) != msgs[id].fdest ||
        int'(m.tokens) != msgs[id].tokens || m.store_pending != msgs[id].sp ||
        (is_data && (m.prio != msgs[id].prio || m.dirty != msgs[id].dirty))) begin
      fail($sformatf(
           {
             "line %0d: got dest %0d fdest %0d tokens %0d P %0b dirty %0b sp %0b, ",
             "expected dest %0d fdest %0d tokens %0d P %0b dirty %0b sp %0b"
           },
           line,
           m.dest,
           m.fdest,
           m.tokens,
           m.prio,
           m.dirty,
           m.store_pending,
           msgs[id].dest,
           msgs[id].fdest,
           msgs[id].tokens,
           msgs[id].prio,
           msgs[id].dirty,
           msgs[id].sp
           ));
    end
    if (is_data && msgs[id].prio && msgs[id].dirty) n_prio_dirty++;
    if (is_data && msgs[id].prio) begin
      lines[line].answer_dirty = 1'b0;
      lines[line].wb_dirty = 1'b0;
    end
    if (is_data) begin
      line_data_t want;
      want = msgs[id].from_victim ? msgs[id].victim_data : line_content(line, lines[line].version);
      // A message sent a cycle early brings its line in the next cycle
      if (data_late) begin
        late_due  = 1'b1;
        late_want = want;
        late_line = line;
        n_late++;
      end else if (m.data != want) begin
        fail($sformatf(
             "line %0d: wrong data (victim %0b version %0d)",
             line,
             msgs[id].from_victim,
             lines[line].version
             ));
      end
    end
    if (msgs[id].probe && !msgs[id].probe_done) begin
      fail($sformatf("line %0d: tokens left before the L1 probe was answered", line));
    end
    if (msgs[id].victim_wait && !victims[msgs[id].victim].prepared) begin
      fail($sformatf("line %0d: victim message before the entry was prepared", line));
    end
    // A request in stage 0 or 1 may still change any queued message of its line
    if ((stage0.valid && !stage0.lookup && stage0.line == line) ||
        (stage1.valid && !stage1.lookup && stage1.line == line)) begin
      fail($sformatf("line %0d: message injected while a request for it is in stage 0 or 1", line));
    end
    if (msgs[id].free_way) begin
      free_q_addr.push_back(line);
      free_q_way.push_back(lines[line].way);
      free_q_cycle.push_back(cycle);
    end
    if (msgs[id].release_victim && !msgs[id].release_port) begin
      quiet_free.push_back(msgs[id].victim);
    end else if (msgs[id].release_victim) begin
      if (release_expect >= 0) fail("two victim releases due in one cycle");
      release_expect = msgs[id].victim;
      release_expect_cycle = cycle + 1;
    end
    if (trace && msgs[id].probe) begin
      $display("[ring %0d cycle %0d] line %0d left %0d cycles after its probe answer", RING, cycle,
               line, cycle - msgs[id].probe_cycle);
    end
    // The targets are for an answer that has the ring stop to itself
    if (msgs[id].probe && cycle - msgs[id].probe_cycle > lat_probe_max &&
        ((test_i == TestLatency && msgs[id].alone_at_answer) || test_i == TestProbeBypass)) begin
      lat_probe_max = cycle - msgs[id].probe_cycle;
    end
    if (msgs[id].answer && !msgs[id].probe && !msgs[id].victim_wait &&
        (msgs[id].alone || test_i != TestLatency)) begin
      int lat;
      lat = cycle - msgs[id].arrival;
      if (trace) begin
        $display("[ring %0d cycle %0d] line %0d %s answer after %0d cycles", RING, cycle, line,
                 is_data ? "data" : "token", lat);
      end
      if (lat > lat_max) lat_max = lat;
      lat_hist[(lat>15)?15 : lat]++;
    end
    if (msgs[id].ret_id >= 0) begin
      int hit;
      hit = -1;
      for (int r = 0; r < rets.size(); r++) begin
        if (rets[r].id == msgs[id].ret_id) hit = r;
      end
      if (hit < 0) fail("re-injected return without its buffer entry");
      else rets.delete(hit);
    end
    msg_count++;
    line_q[line].delete(0);
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------
  function automatic op_t empty_op();
    op_t op;
    op.valid  = 1'b0;
    op.lookup = 1'b0;
    op.line   = 0;
    op.kind   = 0;
    op.source = 0;
    op.ret_id = 0;
    op.cycle  = 0;
    op.mview  = '0;
    op.vview  = '0;
    return op;
  endfunction

  task automatic reset_model();
    late_due   = 1'b0;
    epoch_model = '0;
    flip_due = '0;
    flip_rng = 32'h1234_5679 + 32'(RING);
    unit_from_mshr = 1'b0;
    push_expect = 1'b0;
    left_expect = '0;
    next_msg   = 0;
    ret_line   = -1;
    ret_tokens = 0;
    req_home_kept = 1'b0;
    probe_q.delete();
    rets.delete();
    free_q_addr.delete();
    free_q_way.delete();
    free_q_cycle.delete();
    probe_answer_q.delete();
    probe_due_q.delete();
    probe_tag_q.delete();
    for (int i = 0; i < Lines; i++) begin
      line_q[i].delete();
      lines[i].push_pending = 1'b0;
      lines[i].answer_dirty = 1'b0;
      lines[i].wb_dirty = 1'b0;
      lines[i].wb_cycle = 0;
    end
    wb_line = -1;
    wb_shown = 1'b0;
    drive_cycle = -1;
    for (int m = 0; m < Mshrs; m++) mshrs[m] = '{default: 0};
    for (int v = 0; v < Victims; v++) begin
      victims[v] = '{default: 0};
      claimed[v] = 1'b0;
    end
    release_expect = -1;
    quiet_free.delete();
    s0_op = empty_op();
    s1_op = empty_op();
    l1_line_q.delete();
    l1_down_q.delete();
    l1_dirty_q.delete();
    l1_due_q.delete();
    inval_line_q.delete();
    inval_due_q.delete();
    sched_cycle.delete();
    sched_line.delete();
    sched_kind.delete();
  endtask

  initial begin
    int s;
    if (!$value$plusargs("seed=%d", s)) s = 1;
    rng_q = 32'h9e37_79b9 ^ (32'(s) * 32'd2654435761) ^ (32'(RING) << 16);
    if (rng_q == '0) rng_q = 32'd1;
    phase = rnd(0, 3);
    trace = $test$plusargs("trace");
    errors = 0;
    cycle = 0;
    msg_count = 0;
    lat_max = 0;
    lat_probe_max = 0;
    for (int k = 0; k < 16; k++) lat_hist[k] = 0;
    for (int i = 0; i < Lines; i++) begin
      lines[i] = '{default: 0};
      lines[i].set = ((i % (Sets / 2)) * 2) + RING;
      lines[i].way = i / (Sets / 2);
      lines[i].addr = {30'(rnd(0, 32'h3fff_ffff)), SetBits'(lines[i].set)};
    end
    for (int st = 0; st < Sets; st++) begin
      for (int w = 0; w < Ways; w++) tag_mem[st][w] = '0;
    end
    reset_model();
  end

  assign errors_o            = errors;
  assign messages_o          = msg_count;
  assign latency_max_o       = lat_max;
  assign latency_probe_max_o = lat_probe_max;

  // Tag array: one-cycle read, a write is seen by reads of later cycles
  always @(posedge clk_i) begin
    for (int w = 0; w < Ways; w++) begin
      tag_ways[w] <= tag_mem[tag_rd.addr[SetBits-1:0]][w];
    end
  end

  // Data array: every snoop read answered DataReadLatency cycles later
  always @(posedge clk_i) begin
    line_data_t d;
    d = '0;
    if (data_rd.valid) begin
      if (data_rd.src == SRC_VICTIM) begin
        d = victims[data_rd.victim].data;
      end else begin
        int line;
        line = find_line(data_rd.addr);
        if (line < 0 || int'(data_rd.way) != lines[line].way) begin
          fail($sformatf(
               "data read of line %h way %0d is not where the line lives", data_rd.addr, data_rd.way
               ));
        end else begin
          d = line_content(line, lines[line].version);
          if (trace)
            $display("[ring %0d] data read line %0d version %0d", RING, line, lines[line].version);
        end
      end
    end
    data_pipe[0] <= d;
    for (int k = 1; k < DataReadLatency; k++) data_pipe[k] <= data_pipe[k-1];
  end
  assign data_line = data_pipe[DataReadLatency-1];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active          <= 1'b0;
      active_count    <= 0;
      snoop_req       <= '0;
      ret_want        <= 1'b0;
      ret_msg         <= '0;
      tok_ready       <= 1'b0;
      data_ready      <= 1'b0;
      mshr_view       <= '0;
      mshr_out_valid  <= 1'b0;
      mshr_out        <= '0;
      victim_view     <= '0;
      evict_out_valid <= 1'b0;
      evict_out       <= '0;
      probe_ready     <= 1'b0;
      probe_done      <= '0;
      wb_stored       <= '0;
      drained_o       <= 1'b0;
      flip            <= '0;
      reset_model();
    end else begin
      op_t next_op;
      cycle++;

      // The line of a data message sent early in the last cycle
      if (late_due && data_payload !== late_want) begin
        fail($sformatf("line %0d: wrong line a cycle after its early message", late_line));
      end
      late_due = 1'b0;

      // Queued data lines as of the last cycle's pushes and injections
      if (queued.queued !== queued_model()) begin
        fail($sformatf("queued data lines %h, expected %h", queued.queued, queued_model()));
      end
      for (int g = 0; g < QueuedGroups; g++) begin
        if (queued.queued[g]) n_queued_group++;
      end

      // Epochs and their counts as of the last cycle, and the last cycle's
      // departure. A flip asked for in this cycle happens at its end when the
      // other epoch is empty now.
      if (queued.epoch !== epoch_model) begin
        fail($sformatf("group epochs %h, expected %h", queued.epoch, epoch_model));
      end
      for (int g = 0; g < QueuedGroups; g++) begin
        for (int e = 0; e < 2; e++) begin
          logic want;
          want = epoch_empty(queued_group_t'(g), 1'(e));
          if (queued.empty[e][g] !== want) begin
            fail($sformatf("group %0d epoch %0d empty %0b, expected %0b", g, e, queued.empty[e][g],
                           want));
          end
        end
        flip_due[g] = flip[g] && epoch_empty(queued_group_t'(g), !epoch_model[g]);
      end
      if (queued.left.valid !== left_expect.valid ||
          (left_expect.valid && queued.left !== left_expect)) begin
        fail($sformatf("departure %p, expected %p", queued.left, left_expect));
      end
      left_expect = '0;
      push_expect = 1'b0;
      flip_rng = flip_rng ^ (flip_rng << 13);
      flip_rng = flip_rng ^ (flip_rng >> 17);
      flip_rng = flip_rng ^ (flip_rng << 5);
      flip <= queued_lines_t'(flip_rng) & queued_lines_t'(flip_rng >> 7);

      // Snoop writes land in the tag array model at this edge
      if (tag_wr.valid) begin
        tag_mem[tag_wr.addr[SetBits-1:0]][tag_wr.way].state.tokens <= tag_wr.tokens;
        tag_mem[tag_wr.addr[SetBits-1:0]][tag_wr.way].state.prio   <= tag_wr.prio;
      end

      // Stage-0 op of this cycle, chosen from the state at its start
      next_op = empty_op();
      if (snoop_req.valid && active && snoop_req.source != StopId) begin
        next_op.valid  = 1'b1;
        next_op.line   = find_line(snoop_req.addr);
        next_op.kind   = int'(snoop_req.kind);
        next_op.source = int'(snoop_req.source);
      end else if (active) begin
        for (int r = rets.size() - 1; r >= 0; r--) begin
          if (!rets[r].looking && !rets[r].queued) begin
            next_op.valid  = 1'b1;
            next_op.lookup = 1'b1;
            next_op.line   = rets[r].line;
            next_op.ret_id = rets[r].id;
          end
        end
      end
      if (snoop_req.valid && snoop_req.source == StopId) n_own++;
      if (next_op.valid && !next_op.lookup) begin
        if (next_op.line == last_req_line) n_same_line++;
        last_req_line = next_op.line;
        if (active_count == WalkCycles + 1) n_first_access++;
      end else begin
        last_req_line = -1;
      end
      next_op.cycle = cycle;
      next_op.mview = mshr_view;
      next_op.vview = victim_view;
      // Request subring: the home slot comes back without another stop's
      // request a revolution after it passed reserved
      if (cycle % int'(CFG.NUM_STOPS) == int'(StopId)) begin
        if (req_home_kept && snoop_req.valid && snoop_req.source != StopId) begin
          fail("reserved request home slot came back with a request");
        end
        req_home_kept = reserve_req;
      end

      if (next_op.valid != busy[0].valid ||
          (next_op.valid && busy[0].addr != lines[next_op.line].addr)) begin
        fail($sformatf(
             "stage 0 holds %0b %h, expected %0b line %0d",
             busy[0].valid,
             busy[0].addr,
             next_op.valid,
             next_op.line
             ));
      end

      if (trace) begin
        $display(
          "[ring %0d cycle %0d] s0 %0b %h push %0b rd %0b tokv %0b tokr %0b datav %0b datar %0b ret %0b/%0d/%0d %0b/%0d/%0d take %b ret_in %0b/%0d/%0d",
          RING, cycle, busy[0].valid, busy[0].addr, u_dut.pipe_push_valid, data_rd.valid,
          tok_valid, tok_ready, data_valid, data_ready, u_dut.ret_entries[0].valid, find_line(
          u_dut.ret_entries[0].addr), u_dut.ret_entries[0].tokens, u_dut.ret_entries[1].valid,
          find_line(u_dut.ret_entries[1].addr), u_dut.ret_entries[1].tokens, u_dut.ret_take,
          ret.valid, find_line(ret.addr), ret.tokens);
        if (u_dut.push_valid) begin
          $display("    push line %0d prio %0b turn %0b mshr %0b evict %0b open %0b/%0d",
                   find_line(u_dut.push.desc.addr), u_dut.push.desc.prio, u_dut.push.turn,
                   mshr_offer && mshr_out_ready, evict_out_valid && evict_out_ready,
                   u_dut.push.open_valid, u_dut.push.open_idx);
        end
        $display("    s1 %0b lookup %0b give %0d st %0d ret_sum %0d absorb %0d hit %b",
                 u_dut.u_pipe.s1_valid, u_dut.u_pipe.s1_lookup, u_dut.u_pipe.give_tokens,
                 u_dut.u_pipe.st.tokens, u_dut.u_pipe.ret_sum, u_dut.u_pipe.absorb_sum,
                 u_dut.u_pipe.way_hit);
      end

      // Victim releases, one cycle after the message left. Every answer that
      // claimed an entry and every evict message that reads the victim buffer
      // raises the release, the evict unit frees the rest
      while (quiet_free.size() != 0) begin
        victims[quiet_free.pop_front()].valid = 1'b0;
      end
      if (release_expect >= 0 && release_expect_cycle == cycle) begin
        if (!victim_release.valid || int'(victim_release.idx) != release_expect) begin
          fail($sformatf("victim release %p, expected %0d", victim_release, release_expect));
        end else begin
          victims[release_expect].valid = 1'b0;

        end
        release_expect = -1;
      end else if (victim_release.valid) begin
        fail("unexpected victim release");
      end

      // Messages injected this cycle
      if (tok_valid && tok_ready) begin
        ring_data_t m;
        m = '0;
        m.addr = tok.addr;
        m.tokens = tok.tokens;
        m.store_pending = tok.store_pending;
        m.fdest = tok.fdest;
        m.dest = tok.dest;
        if (tok.prio) fail("P on the token subring");
        check_injection(1'b0, m, next_op, s0_op);
      end
      if (data_valid && data_ready) begin
        check_injection(1'b1, data_msg, next_op, s0_op);
      end

      // Decision of the op in stage 1
      exp_tag_valid = 1'b0;
      exp_tag       = '0;
      exp_record    = '0;
      exp_holder    = '0;
      exp_claim     = '0;
      exp_answer    = 1'b0;
      exp_push      = 1'b0;
      exp_error     = '0;
      s1_op         = s0_op;
      if (s1_op.valid) decide(s1_op);

      if (exp_tag_valid) begin
        if (tag_wr != exp_tag) begin
          fail($sformatf("tag write %p, expected %p", tag_wr, exp_tag));
        end
      end else if (tag_wr.valid) begin
        int hit;
        hit = -1;
        for (int i = 0; i < free_q_addr.size(); i++) begin
          if (hit < 0 && lines[free_q_addr[i]].addr == tag_wr.addr &&
              free_q_way[i] == int'(tag_wr.way))
            hit = i;
        end
        if (hit < 0 || tag_wr.tokens != 0 || tag_wr.prio != 0) begin
          fail($sformatf("unexpected tag write %p", tag_wr));
        end else begin
          n_free++;
          lines[free_q_addr[hit]].present = 1'b0;
          lines[free_q_addr[hit]].prio = 1'b0;
          free_q_addr.delete(hit);
          free_q_way.delete(hit);
          free_q_cycle.delete(hit);
        end
      end
      if (free_q_cycle.size() != 0 && cycle - free_q_cycle[0] > 40) begin
        fail("way not freed within 40 cycles of its message");
        free_q_cycle[0] = cycle;
      end
      if (mshr_record.valid !== exp_record.valid ||
          (exp_record.valid && mshr_record !== exp_record)) begin
        fail($sformatf("record %p, expected %p", mshr_record, exp_record));
      end
      if (mshr_holder.valid !== exp_holder.valid ||
          (exp_holder.valid && (mshr_holder.idx != exp_holder.idx ||
                                mshr_holder.state.tokens != exp_holder.state.tokens ||
                                mshr_holder.state.prio != exp_holder.state.prio))) begin
        fail($sformatf("holder note %p, expected %p", mshr_holder, exp_holder));
      end
      if (victim_claim.valid !== exp_claim.valid ||
          (exp_claim.valid && victim_claim !== exp_claim)) begin
        fail($sformatf("claim %p, expected %p", victim_claim, exp_claim));
      end
      if (events.snoop_response !== exp_answer) fail("snoop_response event mismatch");
      if (events.ret !== ret.valid) fail("ret event mismatch");
      // The engine reports a cycle after stage 1
      if (error.kinds !== exp_error_q.kinds || (exp_error_q.kinds != '0 && error !== exp_error_q)) begin
        fail($sformatf("error %p, expected %p", error, exp_error_q));
      end
      exp_error_q = exp_error;
      if (exp_push && (mshr_out_ready || (evict_out_ready && evict_live()))) begin
        fail("unit push offered in a cycle the pipeline pushes");
      end


      // Unit pushes accepted this cycle
      if (mshr_offer && mshr_out_ready) begin
        int line;
        int id;
        line = find_line(mshr_out.addr);
        if (line_busy(line)) fail("MSHR push taken for a busy line");
        id = new_msg(
          line,
          int'(mshr_out.dest),
          int'(mshr_out.fdest),
          int'(mshr_out.tokens),
          mshr_out.prio,
          mshr_out.dirty,
          mshr_out.store_pending,
          mshr_out.data_src != SRC_NONE
        );
        msgs[id].free_way = mshr_out.free_way;
        msgs[id].mergeable = mshr_out.prio ||
                             (mshr_out.data_src != SRC_NONE && mshr_out.tokens >= 2 &&
                              !mshr_out.store_pending);
        unit_from_mshr = 1'b1;
        queue_msg(id);
        unit_from_mshr = 1'b0;
        n_unit_push++;
        // The MSHR keeps P and one token after a reads-only hand-on
        if (mshr_out.prio) install(line, 0, 1'b1, mshr_out.dirty, 1'b0, 1'b0);
        else install(line, 1, 1'b1, 1'b0, 1'b0, 1'b0);
        lines[line].present = 1'b1;
        lines[line].push_pending = 1'b0;
        mshr_out_valid <= 1'b0;
      end
      if (evict_out_valid && evict_out_ready && !evict_live()) begin
        int line;
        line = find_line(evict_out.addr);
        if (!victims[evict_out.victim].claimed) fail("evict push dropped for an unclaimed victim");
        if (trace)
          $display("[ring %0d cycle %0d] evict push dropped victim %0d", RING, cycle,
                   evict_out.victim);
        victims[evict_out.victim].pushed = 1'b0;
        lines[line].push_pending = 1'b0;
        evict_out_valid <= 1'b0;
        n_dropped++;
      end else if (evict_out_valid && evict_out_ready) begin
        int line;
        int id;
        int v;
        line = find_line(evict_out.addr);
        v = int'(evict_out.victim);
        if (line_busy(line)) fail("evict push taken for a busy line");
        id = new_msg(
          line,
          int'(evict_out.dest),
          int'(evict_out.fdest),
          int'(evict_out.tokens),
          evict_out.prio,
          evict_out.dirty,
          1'b0,
          evict_out.prio
        );
        // The entry is answered from until its message has left the stop
        msgs[id].mergeable = evict_out.prio;
        msgs[id].turn = !evict_out.prio;
        msgs[id].victim = v;
        msgs[id].release_victim = 1'b1;
        msgs[id].release_port = evict_out.data_src == SRC_VICTIM;
        if (evict_out.prio) begin
          msgs[id].from_victim = 1'b1;
          msgs[id].victim_data = victims[v].data;
          msgs[id].victim_wait = 1'b1;
        end
        victims[v].unsent = 1'b0;
        claimed[v] = 1'b1;
        if (trace)
          $display("[ring %0d cycle %0d] evict push victim %0d line %0d", RING, cycle, v, line);
        queue_msg(id);
        n_unit_push++;
        lines[line].push_pending = 1'b0;
        evict_out_valid <= 1'b0;
      end

      // The queue reports data pushes of the pipeline and the evict unit, and
      // the epochs flip once every push of the cycle has taken its epoch
      if (queued_push.valid !== push_expect ||
          (push_expect && queued_push.addr !== lines[push_expect_line].addr)) begin
        fail($sformatf("data push %p, expected %0b line %0d", queued_push, push_expect,
                       push_expect_line));
      end
      for (int g = 0; g < QueuedGroups; g++) begin
        if (flip_due[g]) begin
          epoch_model[g] = !epoch_model[g];
          n_flip++;
        end
      end

      // Probes
      if (probe_valid && probe_ready) begin
        if (probe_q.size() == 0) begin
          fail("probe with none expected");
        end else begin
          int id;
          id = probe_q.pop_front();
          if (probe.addr != lines[msgs[id].line].addr ||
              int'(probe.way) != lines[msgs[id].line].way ||
              probe.kind != (msgs[id].probe_down ? PROBE_DOWNGRADE : PROBE_INVALIDATE)) begin
            fail($sformatf("probe %p for line %0d", probe, msgs[id].line));
          end
          probe_answer_q.push_back(id);
          probe_due_q.push_back(cycle + rnd(1, probe_delay_max));
          probe_tag_q.push_back(probe.tag);
        end
      end
      probe_done <= '0;
      // Answers of different lines come back in any order, those of one line
      // in the order asked
      answer_pick = -1;
      if (!probe_hold) begin
        for (int k = 0; k < probe_answer_q.size(); k++) begin
          bit line_first;
          line_first = 1'b1;
          for (int j = 0; j < k; j++) begin
            if (msgs[probe_answer_q[j]].line == msgs[probe_answer_q[k]].line) line_first = 1'b0;
          end
          if (line_first && probe_due_q[k] <= cycle && (answer_pick < 0 || rnd(0, 1) == 1)) begin
            answer_pick = k;
          end
        end
      end
      if (answer_pick >= 0) begin
        int   id;
        logic dirty;
        probe_tag_t tag;
        id = probe_answer_q[answer_pick];
        tag = probe_tag_q[answer_pick];
        if (answer_pick != 0) n_probe_passed++;
        probe_answer_q.delete(answer_pick);
        probe_due_q.delete(answer_pick);
        probe_tag_q.delete(answer_pick);
        // Only an L1 that still holds the line unique can answer dirty
        dirty = lines[msgs[id].line].l1_writable && (1'(rnd(0, 1)) || test_i == TestDirtyRace);
        lines[msgs[id].line].l1_writable = 1'b0;
        if (trace)
          $display(
            "[ring %0d cycle %0d] probe answer line %0d dirty %0b",
            RING,
            cycle,
            msgs[id].line,
            dirty
          );
        // The stored line is dirty here from now on, and a message with P
        // carries the dirty bit as it is when it leaves
        if (dirty) begin
          lines[msgs[id].line].version++;
          lines[msgs[id].line].dirty = 1'b1;
          lines[msgs[id].line].answer_dirty = 1'b1;
          for (int k = 0; k < line_q[msgs[id].line].size(); k++) begin
            int q;
            q = line_q[msgs[id].line][k];
            if (msgs[q].prio && !msgs[q].dirty && q != id) n_dirty_marked++;
            if (msgs[q].prio) msgs[q].dirty = 1'b1;
          end
        end
        msgs[id].probe_done = 1'b1;
        msgs[id].probe_cycle = cycle + 1;
        msgs[id].alone_at_answer = pending_msgs(1'b0) == 1;
        l1_line_q.push_back(msgs[id].line);
        l1_down_q.push_back(msgs[id].probe_down);
        l1_dirty_q.push_back(dirty && msgs[id].probe_down);
        l1_due_q.push_back(cycle + rnd(0, l1_delay_max()));
        probe_done <= '{valid: 1'b1, tag: tag, had_copy: 1'b1, dirty: dirty};
      end

      // Returns taken into the buffer
      if (ret.valid) begin
        rets.push_back('{id: next_ret_id, line: find_line(ret.addr), tokens: int'(ret.tokens),
                       looking: 1'b0, queued: 1'b0, arrival: cycle, late: 1'b0});
        next_ret_id++;
        ret_want <= 1'b0;
        ret_line = -1;
      end

      // Stage 0 moves on
      if (next_op.lookup) begin
        for (int r = 0; r < rets.size(); r++) begin
          if (rets[r].id == next_op.ret_id) begin
            rets[r].looking = 1'b1;
            if (cycle - rets[r].arrival > max_ret_wait) max_ret_wait = cycle - rets[r].arrival;
          end
        end
      end
      foreach (rets[r]) begin
        if (!rets[r].looking && !rets[r].queued && !rets[r].late &&
            cycle - rets[r].arrival >= ReturnBound) begin
          fail($sformatf("return of line %0d not looked up %0d cycles after its arrival",
                         rets[r].line, cycle - rets[r].arrival));
          rets[r].late = 1'b1;
        end
      end
      s0_op = next_op;

      // Evict unit: a claimed entry stops being unsent
      for (int v = 0; v < Victims; v++) begin
        if (victims[v].valid && victims[v].claimed) victims[v].unsent = 1'b0;
        if (!victims[v].valid) claimed[v] = claimed[v] && victim_view[v].valid;
        if (!victim_view[v].unsent) claimed[v] = 1'b0;
      end

      // Walk after reset
      if (active_count <= WalkCycles + 1) active_count <= active_count + 1;
      if (!active) begin
        if (active_count == WalkCycles) begin
          active <= 1'b1;
          for (int i = 0; i < Lines; i++) begin
            if (rnd(0, 3) != 0) install_random(i);
            else install(i, 0, 1'b0, 1'b0, 1'b0, 1'b0);
          end
        end
      end

      stimulus();
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic int pick_source();
    int s;
    do begin
      s = rnd(0, CFG.NUM_STOPS - 1);
    end while (s == int'(StopId) || s == int'(CFG.MEM_STOP_ID[0]) || s == int'(CFG.MEM_STOP_ID[1]));
    return s;
  endfunction

  function automatic int pick_line();
    int l;
    for (int tries = 0; tries < 8; tries++) begin
      l = rnd(0, Lines - 1);
      if (!lines[l].push_pending) return l;
    end
    return -1;
  endfunction

  function automatic int pending_msgs(logic prio_only);
    int n;
    n = 0;
    for (int i = 0; i < Lines; i++) begin
      for (int k = 0; k < line_q[i].size(); k++) begin
        // Each of these holds an entry of the engine's open-message table
        if (!prio_only || msgs[line_q[i][k]].mergeable || msgs[line_q[i][k]].turn) n++;
      end
    end
    return n;
  endfunction

  task automatic drive_request(int line, int kind, int source);
    if (line < 0) return;
    if (req_home_kept && (cycle + 1) % int'(CFG.NUM_STOPS) == int'(StopId) &&
        source != int'(StopId)) begin
      n_kept++;
      return;
    end
    drive_line       = line;
    drive_cycle      = cycle;
    snoop_req        <= '0;
    snoop_req.valid  <= 1'b1;
    snoop_req.addr   <= lines[line].addr;
    snoop_req.kind   <= ring_req_kind_e'(kind);
    snoop_req.source <= 4'(source);
  endtask

  task automatic schedule(int at, int line, int kind);
    sched_cycle.push_back(at);
    sched_line.push_back(line);
    sched_kind.push_back(kind);
  endtask

  task automatic stimulus();
    snoop_req <= '0;

    // Ring slots and the L1
    case (test_i)
      TestLatency: begin
        tok_ready  <= stop_i || ((cycle + 1) % 4) == phase;
        data_ready <= stop_i || ((cycle + 1) % 4) == phase;
      end
      TestProbeBypass: begin
        tok_ready  <= 1'b1;
        data_ready <= 1'b1;
      end
      TestPressure: begin
        tok_ready  <= stop_i || ((cycle % 700) > 450 && 1'(rnd(0, 1)));
        data_ready <= stop_i || ((cycle % 700) > 450 && 1'(rnd(0, 1)));
      end
      TestOpenBurst: begin
        tok_ready  <= stop_i || ((cycle % 400) >= 300 && 1'(rnd(0, 1)));
        data_ready <= stop_i || ((cycle % 400) >= 300 && 1'(rnd(0, 1)));
      end
      TestQueued: begin
        tok_ready  <= stop_i || ((cycle % QueuedRound) >= QueuedOpen && 1'(rnd(0, 1)));
        data_ready <= stop_i || ((cycle % QueuedRound) >= QueuedOpen && 1'(rnd(0, 1)));
      end
      default: begin
        tok_ready  <= stop_i || (rnd(0, 99) < rate_ready);
        data_ready <= stop_i || (rnd(0, 99) < rate_ready);
      end
    endcase
    // The writeback test holds the probe queue until its writeback has landed
    probe_ready <= (stop_i || (test_i == TestLatency) || (test_i == TestProbeBypass) || 1'(rnd(
      0, 3
    ) != 0)) && (probe_answer_q.size() + l1_line_q.size() < int'(ProbeEntries)) &&
        !(test_i == TestWbRace && wb_line >= 0);
    wb_stored <= '0;
    probe_hold <= !stop_i && (test_i == TestProbeBypass) && (cycle % 40) < 25;

    // L1 bits the core port writes after a probe, in answer order, and the
    // dirty bit of a dirty downgrade. The probe service holds no more than
    // ProbeEntries probes from their take to this write.
    if (l1_line_q.size() != 0 && l1_due_q[0] <= cycle && !line_busy(l1_line_q[0]) &&
        !(s0_op.valid && s0_op.line == l1_line_q[0])) begin
      int line;
      line = l1_line_q.pop_front();
      lines[line].l1u = 1'b0;
      tag_mem[lines[line].set][lines[line].way].state.l1_unique <= 1'b0;
      if (!l1_down_q.pop_front()) begin
        lines[line].l1p = 1'b0;
        tag_mem[lines[line].set][lines[line].way].state.l1_present <= 1'b0;
      end
      if (l1_dirty_q.pop_front()) begin
        tag_mem[lines[line].set][lines[line].way].state.dirty <= 1'b1;
      end
      void'(l1_due_q.pop_front());
    end

    // The evict unit's tag write, some cycles after it took the victim
    for (int i = inval_line_q.size() - 1; i >= 0; i--) begin
      if (inval_due_q[i] <= cycle) begin
        int line;
        line = inval_line_q[i];
        tag_mem[lines[line].set][lines[line].way].state <= '0;
        inval_line_q.delete(i);
        inval_due_q.delete(i);
      end
    end

    if (stop_i) begin
      writeback(1'b1);
      drain();
      return;
    end
    if (!active) begin
      // A request in the first cycle after the walk
      if (active_count == WalkCycles) drive_request(rnd(0, Lines - 1), rnd(0, 2), pick_source());
      return;
    end

    // Scheduled requests first
    if (sched_cycle.size() != 0 && sched_cycle[0] <= cycle + 1) begin
      void'(sched_cycle.pop_front());
      drive_request(sched_line.pop_front(), sched_kind.pop_front(), pick_source());
    end else begin
      case (test_i)
        TestBasic:       stim_basic();
        TestBackToBack:  stim_random(95, 1'b1);
        TestProbeBypass: stim_probe_bypass();
        TestLatency:     stim_latency();
        TestPressure:    stim_random(70, 1'b0);
        TestReturns:     stim_random(30, 1'b0);
        TestOverflow:    stim_random(30, 1'b0);
        TestReturnWait:  stim_every_cycle();
        TestHandOn:      stim_random(50, 1'b0);
        TestOpenBurst:   stim_open_burst();
        TestQueued:      stim_queued();
        TestDirtyRace:   stim_dirty_race();
        TestVictimReturn: stim_victim_return();
        TestWbRace:      stim_wb_race();
        default:         stim_random(rate_req, 1'b0);
      endcase
    end
    writeback(1'b0);
    neighbours();
  endtask

  // Everything out, then the tag copy must agree with the model
  task automatic drain();
    logic empty;
    empty = free_q_addr.size() == 0 && probe_q.size() == 0 && probe_answer_q.size() == 0 &&
            !mshr_out_valid && !evict_out_valid && rets.size() == 0 && !s0_op.valid &&
            l1_line_q.size() == 0 && inval_line_q.size() == 0 && !ret.valid && !ret_want;
    for (int i = 0; i < Lines; i++) empty = empty && line_q[i].size() == 0;
    for (int v = 0; v < Victims; v++) begin
      if (victims[v].valid && victims[v].claimed && !victims[v].prepared) begin
        victims[v].prepared = 1'b1;
        victim_view[v].prepared <= 1'b1;
      end
    end
    // One quiet cycle first, so the last tag write has landed
    if (empty && was_empty && !drained_o) begin
      for (int i = 0; i < Lines; i++) begin
        tag_way_t tw;
        tw = tag_mem[lines[i].set][lines[i].way];
        if (lines[i].present &&
            (tw.addr != lines[i].addr || int'(tw.state.tokens) != lines[i].tokens ||
             tw.state.prio != lines[i].prio)) begin
          fail($sformatf(
               "line %0d: tag copy %p disagrees with the model (%0d tokens, P %0b)",
               i,
               tw,
               lines[i].tokens,
               lines[i].prio
               ));
        end
      end
    end
    drained_o <= empty && was_empty;
    was_empty = empty;
  endtask

  // MSHR file, evict unit, core fills and returns in the background
  task automatic neighbours();
    int   line;
    logic quiet_test;
    logic full;
    quiet_test = (test_i == TestLatency) || (test_i == TestProbeBypass) || (test_i == TestBasic) ||
                 (test_i == TestQueued) || (test_i == TestDirtyRace) ||
                 (test_i == TestVictimReturn) || (test_i == TestWbRace);
    // Keep within the protocol bound and the open-message table
    full = pending_msgs(1'b0) > QueueLimit || pending_msgs(1'b1) >= prio_limit();

    // MSHR entries: allocated, outstanding, then done
    for (int m = 0; m < Mshrs; m++) begin
      if (mshrs[m].valid) begin
        mshrs[m].timer--;
        if (mshrs[m].timer <= 0 && !line_busy(
            mshrs[m].line
          ) && !(s0_op.valid && s0_op.line == mshrs[m].line)) begin
          if (!mshrs[m].outstanding) begin
            mshrs[m].outstanding = 1'b1;
            mshrs[m].timer = rnd(5, 40);
            mshr_view[m].outstanding <= 1'b1;
          end else begin
            mshrs[m].valid = 1'b0;
            mshr_view[m] <= '0;
            if (!mshr_out_valid && !full && rnd(
                0, 2
              ) != 0 && tokens_here(
                mshrs[m].line
              ) == 0 && !lines[mshrs[m].line].present && line_q[mshrs[m].line].size() == 0) begin
              unit_push(mshrs[m].line, (test_i == TestHandOn) || rnd(0, 1) == 0);
            end
          end
        end
      end else if (!quiet_test && rnd(0, 199) < 2) begin
        line = pick_line();
        if (line >= 0 && line_quiet(line)) begin
          mshrs[m] = '{valid: 1'b1, outstanding: 1'b0, line: line, timer: rnd(2, 30)};
          mshr_view[m] <= '{
            valid: 1'b1,
            outstanding: 1'b0,
            addr: lines[line].addr,
            way: 3'(lines[line].way),
            kind: REQ_GETM,
            default: 0
          };
        end
      end
    end

    // Victims: taken from the tag, prepared later, sent unless claimed first
    for (int v = 0; v < Victims; v++) begin
      if (victims[v].valid) begin
        victims[v].timer--;
        if (!victims[v].prepared && victims[v].timer <= 0) begin
          victims[v].prepared = 1'b1;
          victim_view[v].prepared <= 1'b1;
          victims[v].timer = rnd(5, 60);
        end else if (victims[v].prepared && victims[v].unsent && !victims[v].claimed &&
                     !victims[v].pushed &&
                     victims[v].timer <= 0 && !evict_out_valid && !full &&
                     !line_busy(
            victims[v].line
          ) && !(s0_op.valid && s0_op.line == victims[v].line) &&
            (!victims[v].prio || victims[v].tokens == 16)) begin
          victims[v].pushed = 1'b1;
          lines[victims[v].line].push_pending = 1'b1;
          evict_out_valid <= 1'b1;
          evict_out <= '{
            addr: lines[victims[v].line].addr,
            dest: 4'(home(victims[v].line)),
            fdest: 4'(home(victims[v].line)),
            tokens: 5'(victims[v].tokens),
            prio: victims[v].prio,
            dirty: victims[v].dirty,
            data_src: victims[v].prio ? SRC_VICTIM : SRC_NONE,
            victim: 3'(v),
            default: 0
          };
        end
        // The view sometimes shows a claim or a push a cycle late
        if (victims[v].unsent || rnd(0, 2) != 0) victim_view[v].unsent <= victims[v].unsent;
      end else if (victim_view[v].valid) begin
        victim_view[v] <= '0;
      end else if (!quiet_test && rnd(0, 199) < 2) begin
        line = pick_line();
        if (line >= 0 && line_quiet(line) && lines[line].present && lines[line].tokens != 0) begin
          take_victim(v, line);
        end
      end
    end

    // Returns from the ring
    if (!ret_want && !quiet_test && !full && rnd(
        0, 99
      ) < ((test_i == TestReturns || test_i == TestOverflow || test_i == TestReturnWait) ? 30 :
           (test_i == TestPressure) ? 15 : 4)) begin
      line = pick_line();
      if (line >= 0 && (tokens_here(line) < 16 || test_i == TestOverflow)) begin
        // The overflow test also sends returns the line has no room for
        ret_tokens = (test_i == TestOverflow) ? rnd(1, 16) : rnd(1, 16 - tokens_here(line));
        ret_line   = line;
        ret_want <= 1'b1;
        ret_msg <= '{
          valid: 1'b1,
          addr: lines[line].addr,
          tokens: 5'(ret_tokens),
          fdest: 4'(home(line)),
          dest: 4'(home(line)),
          default: 0
        };
      end
    end

    // Core fills of lines that left
    if (!quiet_test && !full && rnd(0, 99) < ((test_i == TestPressure) ? 25 : 6)) begin
      line = pick_line();
      if (line >= 0 && line_quiet(line) && !lines[line].present) install_random(line);
    end
  endtask

  // The evict unit takes the line's tokens at once and writes its way invalid
  // in the tags a few cycles later, before the entry is prepared
  task automatic take_victim(int v, int line);
    int delay;
    delay = rnd(1, 4);
    victims[v] = '{
      valid: 1'b1,
      unsent: 1'b1,
      prepared: 1'b0,
      claimed: 1'b0,
      pushed: 1'b0,
      line: line,
      tokens: lines[line].tokens,
      prio: lines[line].prio,
      dirty: lines[line].dirty,
      timer: delay + rnd(0, 20),
      data: line_content(line, lines[line].version)
    };
    victim_view[v] <= '{
      valid: 1'b1,
      unsent: 1'b1,
      prepared: 1'b0,
      addr: lines[line].addr,
      way: 3'(lines[line].way),
      state: '{
        tokens: 5'(lines[line].tokens),
        prio: lines[line].prio,
        dirty: lines[line].dirty,
        default: 0
      }
    };
    lines[line].present     = 1'b0;
    lines[line].tokens      = 0;
    lines[line].prio        = 1'b0;
    lines[line].dirty       = 1'b0;
    lines[line].l1p         = 1'b0;
    lines[line].l1u         = 1'b0;
    lines[line].l1_writable = 1'b0;
    inval_line_q.push_back(line);
    inval_due_q.push_back(cycle + delay);
  endtask

  // A completing MSHR: a reads-only hand-on, or everything onwards, home when
  // a COLLECT recorded nobody
  task automatic unit_push(int line, logic hand_on);
    logic home_bound;
    home_bound = !hand_on && rnd(0, 3) == 0;
    lines[line].push_pending = 1'b1;
    mshr_out_valid <= 1'b1;
    mshr_out <= '{
      addr: lines[line].addr,
      dest: home_bound ? 4'(home(line)) : 4'(pick_source()),
      fdest: home_bound ? 4'(home(line)) : 4'(pick_source()),
      tokens: home_bound ? 5'(16) : hand_on ? 5'(rnd(2, 8)) : 5'(rnd(1, 16)),
      prio: !hand_on,
      dirty: !hand_on && 1'(rnd(0, 1)),
      store_pending: !hand_on && !home_bound && 1'(rnd(0, 1)),
      data_src: SRC_ARRAY,
      way: 3'(lines[line].way),
      free_way: !hand_on,
      default: 0
    };
    if (hand_on) dir_line = line;
  endtask

  // Would this request draw the priority token out of this agent?
  function automatic logic draws_prio(int line, int kind);
    for (int v = 0; v < Victims; v++) begin
      if (victims[v].valid && victims[v].unsent && victims[v].line == line && victims[v].prio)
        return 1'b1;
    end
    if (!lines[line].present || lines[line].tokens == 0 || !lines[line].prio) return 1'b0;
    return kind != 0 || lines[line].tokens == 1;
  endfunction

  task automatic stim_random(int rate, logic same_line);
    int line;
    int kind;
    if (same_line && (cycle % 16) == 0) dir_line = pick_line();
    if (rnd(0, 99) >= rate) return;
    line = (same_line || (test_i == TestHandOn && rnd(0, 1) == 0)) ? dir_line : pick_line();
    if (line < 0 || lines[line].push_pending) return;
    kind = (test_i == TestHandOn && rnd(0, 3) != 0) ? 0 : rnd(0, 2);
    if (pending_msgs(1'b1) >= prio_limit() + 2 && draws_prio(line, kind)) return;
    drive_request(line, kind, (rnd(0, 31) == 0) ? int'(StopId) : pick_source());
  endtask

  // A read of another agent in every cycle, so that only the cycles the ring
  // leaves free can look up a return
  task automatic stim_every_cycle();
    int start;
    int line;
    start = rnd(0, Lines - 1);
    for (int k = 0; k < Lines; k++) begin
      line = (start + k) % Lines;
      if (!lines[line].push_pending && !(pending_msgs(1'b1) >= prio_limit() && draws_prio(line, 0)))
      begin
        drive_request(line, 0, pick_source());
        return;
      end
    end
    fail("no line for this cycle's request");
  endtask

  // Cycles the core port may take to write the L1 bits after an answer
  function automatic int l1_delay_max();
    case (test_i)
      TestLatency, TestProbeBypass: return 0;
      TestDirtyRace: return 8;
      default: return 3;
    endcase
  endfunction

  function automatic int prio_limit();
    return (test_i == TestOpenBurst) ? BurstLimit : PrioLimit;
  endfunction

  // With the ring closed, draw P out of many lines at once and extend the
  // queued messages with more requests, then let them all go
  task automatic stim_open_burst();
    int line;
    int kind;
    if ((cycle % 400) == 0) begin
      for (int i = 0; i < Lines; i++) begin
        if (line_quiet(i) && tokens_here(i) == 0) install(i, rnd(2, 16), 1'b1, 1'(rnd(0, 1)), 1'b0, 1'b0);
      end
      return;
    end
    if ((cycle % 400) >= 280 || rnd(0, 99) >= 80) return;
    line = pick_line();
    if (line < 0 || pending_msgs(1'b0) >= QueueLimit) return;
    kind = rnd(0, 2);
    if (prio_msg(line) < 0) begin
      if (!draws_prio(line, 1) || pending_msgs(1'b1) >= BurstLimit) return;
      kind = 1;
    end
    drive_request(line, kind, pick_source());
  endtask

  // With the ring closed, queue a reads-only hand-on or a victim with all 16
  // tokens, then send requests for its line while it waits: a write and reads
  // for the hand-on, a read and a write for the victim
  task automatic stim_queued();
    int line;
    int v;
    if ((cycle % QueuedRound) == 0) begin
      queued_sent = 0;
      line = pick_line();
      if (line < 0 || !line_quiet(line) || line_q[line].size() != 0 || mshr_out_valid) return;
      dir_line = line;
      dir_step++;
      if (dir_step % 2 == 0) begin
        install(line, 0, 1'b0, 1'b0, 1'b0, 1'b0);
        unit_push(line, 1'b1);
      end else begin
        v = -1;
        for (int i = 0; i < Victims; i++) begin
          if (!victims[i].valid && !victim_view[i].valid) v = i;
        end
        if (v < 0) return;
        install(line, 16, 1'b1, 1'(rnd(0, 1)), 1'b0, 1'b0);
        take_victim(v, line);
      end
      return;
    end
    if ((cycle % QueuedRound) >= QueuedOpen - 20 || queued_sent >= 3) return;
    if (line_q[dir_line].size() == 0 || s0_op.valid || rnd(0, 3) != 0) return;
    if (dir_step % 2 == 0) begin
      drive_request(dir_line, (queued_sent == 0) ? rnd(1, 2) : 0, pick_source());
    end else begin
      drive_request(dir_line, (queued_sent == 0) ? 0 : rnd(1, 2), pick_source());
    end
    queued_sent++;
  endtask

  // Every row of the request table in turn, on quiet lines, one request at a time
  task automatic stim_basic();
    int line;
    int kind;
    if (cycle < next_slot) return;
    next_slot = cycle + 12;
    line = dir_step % Lines;
    kind = (dir_step / Lines) % 3;
    if (!line_quiet(line)) return;
    case ((dir_step / 3) % 6)
      0: install(line, 5, 1'b1, 1'b1, 1'b0, 1'b0);
      1: install(line, 1, 1'b1, 1'b0, 1'b1, 1'b0);
      2: install(line, 4, 1'b0, 1'b0, 1'b1, 1'b0);
      3: install(line, 16, 1'b1, 1'b1, 1'b1, 1'b1);
      4: install(line, 0, 1'b0, 1'b0, 1'b0, 1'b0);
      default: install(line, 7, 1'b1, 1'b0, 1'b1, 1'b0);
    endcase
    // A second request for the same line a few cycles later
    drive_request(line, kind, pick_source());
    if (dir_step % 2 == 0) schedule(cycle + 3, line, (kind + 1) % 3);
    dir_step++;
  endtask

  // A GETS that downgrades a stored line in the L1, which answers dirty, and a
  // GETM 1 to 24 cycles later that draws P: before the answer, while the tags
  // do not show it yet, or after
  task automatic stim_dirty_race();
    int line;
    int round;
    if ((cycle % 48) != 0) return;
    round = cycle / 48;
    line  = round % Lines;
    if (!line_quiet(line) || tokens_here(line) != 0 || lines[line].present) return;
    install(line, 16, 1'b1, 1'b0, 1'b1, 1'b1);
    drive_request(line, 0, pick_source());
    schedule(cycle + 1 + (round % 24), line, 1);
  endtask

  // A line with P and 15 tokens goes to a victim entry, and a one-token return
  // of the line arrives while the tags still show the 15. A GETS then draws
  // the victim's P.
  task automatic stim_victim_return();
    int line;
    int round;
    int v;
    round = cycle / 40;
    line  = round % Lines;
    case (cycle % 40)
      0: if (line_quiet(line) && tokens_here(line) == 0 && !lines[line].present) begin
        install(line, 15, 1'b1, 1'(round % 2), 1'b0, 1'b0);
      end
      2: begin
        v = -1;
        for (int i = Victims - 1; i >= 0; i--) begin
          if (!victims[i].valid && !victim_view[i].valid) v = i;
        end
        if (v >= 0 && !ret_want && line_quiet(line) && lines[line].present &&
            lines[line].tokens == 15) begin
          take_victim(v, line);
          ret_tokens = 1;
          ret_line   = line;
          ret_want <= 1'b1;
          ret_msg <= '{
            valid: 1'b1,
            addr: lines[line].addr,
            tokens: 5'd1,
            fdest: 4'(home(line)),
            dest: 4'(home(line)),
            default: 0
          };
        end
      end
      30: if (!lines[line].push_pending) drive_request(line, 0, pick_source());
      default: ;
    endcase
  endtask

  // A line the L1 holds unique and has stored to, with all 16 tokens here. A
  // GETM draws P while the probe of another line heads the probe queue and
  // the L1 takes no probe, and the L1's writeback of the line lands before,
  // around or after the decision. Every other block of rounds a GETS takes a
  // copy first. Requests avoid the cycles of this stop's home slot, which may
  // be reserved.
  function automatic int open_cycle(int at);
    return (at % int'(CFG.NUM_STOPS) == int'(StopId)) ? at + 1 : at;
  endfunction

  task automatic stim_wb_race();
    int round;
    int line;
    int block;
    int getm_at;
    if ((cycle % 64) != 0) return;
    round = cycle / 64;
    line  = 2 * (round % (Lines / 2));
    block = line + 1;
    if (wb_line >= 0 || sched_cycle.size() != 0 || !line_quiet(line) || !line_quiet(block)) begin
      return;
    end
    install(line, 16, 1'b1, 1'b0, 1'b1, 1'b1);
    install(block, 3, 1'b0, 1'b0, 1'b1, 1'b0);
    schedule(open_cycle(cycle + 1), block, 1);
    if ((round / 68) % 2 == 0) begin
      getm_at = open_cycle(cycle + 4);
    end else begin
      schedule(open_cycle(cycle + 4), line, 0);
      getm_at = open_cycle(cycle + 7);
    end
    schedule(getm_at, line, 1);
    wb_line    = line;
    wb_shown   = 1'b0;
    wb_show_at = getm_at + (round % 17) - 4;
    wb_hold    = (round / 17) % 4;
  endtask

  // The core port's last step of the writeback, landing in the next cycle. It
  // is shown only while the line is outside the snoop stages and no probe of
  // it is offered or in the probe service, and the tag port may then hold it
  // for a few cycles while snoops of the line go on. The tag write sets dirty
  // and clears the L1 bits, and the array holds the stored line from then on.
  task automatic writeback(logic now);
    int line;
    logic probed;
    if (wb_line < 0) return;
    line = wb_line;
    probed = probe_valid && probe.addr == lines[line].addr;
    foreach (probe_answer_q[k]) probed |= msgs[probe_answer_q[k]].line == line;
    foreach (l1_line_q[k]) probed |= l1_line_q[k] == line;
    if (!wb_shown && (now || (cycle + 1 >= wb_show_at && !line_busy(line) &&
        !(drive_cycle == cycle && drive_line == line) && !probed))) begin
      wb_shown   = 1'b1;
      wb_land_at = now ? cycle + 1 : cycle + 1 + wb_hold;
    end
    if (!wb_shown && cycle > wb_show_at + 200) begin
      fail($sformatf("writeback of line %0d never shown", line));
      wb_line = -1;
      return;
    end
    if (!wb_shown || (cycle + 1 < wb_land_at && !now)) return;

    wb_stored[rnd(0, 1)] <= '{valid: 1'b1, addr: lines[line].addr};
    tag_mem[lines[line].set][lines[line].way].state.dirty      <= 1'b1;
    tag_mem[lines[line].set][lines[line].way].state.l1_present <= 1'b0;
    tag_mem[lines[line].set][lines[line].way].state.l1_unique  <= 1'b0;
    lines[line].l1p_before  = lines[line].l1p;
    lines[line].l1u_before  = lines[line].l1u;
    lines[line].wb_cycle    = cycle + 1;
    lines[line].l1p         = 1'b0;
    lines[line].l1u         = 1'b0;
    lines[line].l1_writable = 1'b0;
    lines[line].version++;
    lines[line].dirty       = 1'b1;
    lines[line].wb_dirty    = 1'b1;
    // Messages with P of the line still queued leave with the store
    for (int k = 0; k < line_q[line].size(); k++) begin
      int q;
      q = line_q[line][k];
      if (msgs[q].prio && !msgs[q].dirty) n_wb_marked++;
      if (msgs[q].prio) msgs[q].dirty = 1'b1;
    end
    if (trace) $display("[ring %0d cycle %0d] writeback of line %0d lands", RING, cycle + 1, line);
    n_wb_landed++;
    wb_line  = -1;
    wb_shown = 1'b0;
  endtask

  // A snoop that needs the L1, then one that does not; the second must not wait
  task automatic stim_probe_bypass();
    int a;
    int b;
    if ((cycle % 40) != 2) return;
    a = (cycle / 40) % (Lines / 2);
    b = a + Lines / 2;
    if (!line_quiet(a) || !line_quiet(b)) return;
    install(a, 3, 1'b0, 1'b0, 1'b1, 1'b0);
    install(b, 2, 1'b0, 1'b0, 1'b0, 1'b0);
    drive_request(a, 1, pick_source());
    schedule(cycle + 2, b, 1);
  endtask

  // One snoop every few cycles against an empty queue, one slot in four free
  task automatic stim_latency();
    int line;
    int kind;
    if ((cycle % 11) != 0) return;
    line = (cycle / 11) % Lines;
    // Each case four times in a row, so it meets every slot phase
    kind = ((cycle / 11) / 4) % 6;
    if (!line_quiet(line) || pending_msgs(1'b0) != 0 || probe_answer_q.size() != 0) return;
    // Four answers without the L1, then two that wait for it
    case (kind)
      0: install(line, 6, 1'b1, 1'b0, 1'b0, 1'b0);
      1: install(line, 3, 1'b0, 1'b0, 1'b0, 1'b0);
      2: install(line, 1, 1'b1, 1'b1, 1'b0, 1'b0);
      3: install(line, 9, 1'b1, 1'b0, 1'b0, 1'b0);
      4: install(line, 16, 1'b1, 1'b1, 1'b1, 1'b1);
      default: install(line, 5, 1'b1, 1'b0, 1'b1, 1'b0);
    endcase
    drive_request(line, (kind % 2 == 1) ? 1 : 0, pick_source());
  endtask

  task automatic print_latency();
    string line;
    line = "";
    for (int k = 0; k < 16; k++) begin
      if (lat_hist[k] != 0) line = {line, $sformatf(" %0d:%0d", k, lat_hist[k])};
    end
    $display("ring %0d: request to injection, cycles:count%s", RING, line);
  endtask

  initial begin
    n_record = 0;
    n_holder = 0;
    n_claim = 0;
    n_absorb = 0;
    n_overflow = 0;
    n_reinject = 0;
    n_ret_take = 0;
    n_kept = 0;
    max_ret_wait = 0;
    n_merge_prio = 0;
    n_merge_hand_on = 0;
    n_turn = 0;
    n_turn_prio = 0;
    n_hand_on_store = 0;
    n_claim_on_offer = 0;
    n_dropped = 0;
    n_probe = 0;
    n_unit_push = 0;
    n_probe_passed = 0;
    n_free = 0;
    n_same_line = 0;
    n_own = 0;
    n_first_access = 0;
    n_dirty_marked = 0;
    n_dirty_window = 0;
    n_prio_dirty = 0;
    n_victim_return = 0;
    n_wb_landed = 0;
    n_wb_marked = 0;
    n_wb_window = 0;
    n_wb_tags = 0;
    n_queued_group = 0;
    n_flip = 0;
    n_left_old_epoch = 0;
    n_late = 0;
    late_due = 1'b0;
    max_pending = 0;
    max_open = 0;
    last_req_line = -1;
    was_empty = 1'b0;
    dir_step = 0;
    dir_line = 0;
    queued_sent = 0;
    next_slot = 0;

    next_ret_id = 0;
    probe_delay_max = 6;
    rate_req = 60;
    rate_ready = 60;
  end

endmodule
