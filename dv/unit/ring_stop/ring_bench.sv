// Ring of ring stops and behavioural memory stops, with stimulus, reference model and checks
module ring_bench #(
  parameter tst_pkg::tst_cfg_t CFG = tst_pkg::TstCfgSmall,
  parameter int unsigned RING = 1,
  parameter string NAME = "small"
) (
  input  logic        clk_i,
  output logic        done_o,
  output int unsigned errors_o
);

  import tst_pkg::*;

  localparam int N = int'(CFG.NUM_STOPS);
  localparam int M = int'(CFG.MSHRS);
  localparam int Bound = 2 * N - 1;
  localparam int LateStages = SnoopStages - 1;
  localparam int MaxPool = 32;
  localparam int SubReq = 0;
  localparam int SubTok = 1;
  localparam int SubData = 2;

  function automatic bit is_mem(int s);
    return (int'(CFG.MEM_STOP_ID[0]) == s) || (int'(CFG.MEM_STOP_ID[1]) == s);
  endfunction

  // Neighbours in travel direction
  function automatic int up(int s);
    return (RING == 0) ? (s + N - 1) % N : (s + 1) % N;
  endfunction

  function automatic int down(int s);
    return (RING == 0) ? (s + 1) % N : (s + N - 1) % N;
  endfunction

  function automatic int hops(int from, int to);
    return (RING == 0) ? (to - from + N) % N : (from - to + N) % N;
  endfunction

  // ---------------------------------------------------------------------------
  // Ring and stops
  // ---------------------------------------------------------------------------
  logic          [N-1:0] rst_n = '0;
  logic                  power_on;
  logic          [N-1:0] stop_rst_n;
  ring_req_t             link_req        [N];
  ring_tok_t             link_tok        [N];
  ring_data_t            link_data       [N];

  logic                  active          [N];
  logic                  room            [N];
  logic                  reserve_req     [N] = '{default: 1'b0};
  logic                  reserve_tok     [N] = '{default: 1'b0};
  logic                  reserve_data    [N] = '{default: 1'b0};
  mshr_view_t    [M-1:0] view            [N];
  busy_line_t            busy0           [N];
  busy_line_t            busy_late       [N] [LateStages];

  logic                  req_valid       [N];
  ring_req_t             req_msg         [N];
  logic                  req_ready       [N];
  logic                  tok_valid       [N];
  ring_tok_t             tok_msg         [N];
  logic                  tok_ready       [N];
  logic                  data_valid      [N];
  ring_data_t            data_msg        [N];
  // A data offer with the late flag: the line follows a cycle after the slot
  logic                  data_late       [N];
  line_data_t            data_payload    [N];
  line_data_t            late_line       [N];
  logic                  data_ready      [N];

  ring_req_t             snoop           [N];
  ring_tok_t             ret             [N];
  mshr_take_t            take_tok        [N];
  mshr_take_t            take_data       [N];
  req_back_t             back            [N];
  error_event_t          err             [N];
  event_pulses_t         ev              [N];
  ring_tok_t             mem_tok_removed [N];
  ring_data_t            mem_data_removed[N];

  // The stops see reset fall just after time 0, so that their asynchronous
  // reset acts before the first clock edge in every simulator
  initial begin
    power_on = 1'b1;
    #1;
    power_on = 1'b0;
  end

  assign stop_rst_n = rst_n | {N{power_on}};

  for (genvar s = 0; s < N; s++) begin : g_stop
    localparam int Up = (RING == 0) ? (s + N - 1) % N : (s + 1) % N;

    if (is_mem(s)) begin : g_mem
      tb_mem_stop #(
        .CFG(CFG)
      ) u_mem (
        .clk_i         (clk_i),
        .rst_ni        (stop_rst_n[s]),
        .stop_id_i     (stop_id_t'(s)),
        .ring_req_i    (link_req[Up]),
        .ring_req_o    (link_req[s]),
        .ring_tok_i    (link_tok[Up]),
        .ring_tok_o    (link_tok[s]),
        .ring_data_i   (link_data[Up]),
        .ring_data_o   (link_data[s]),
        .tok_valid_i   (tok_valid[s]),
        .tok_i         (tok_msg[s]),
        .tok_ready_o   (tok_ready[s]),
        .data_valid_i  (data_valid[s]),
        .data_i        (data_msg[s]),
        .data_ready_o  (data_ready[s]),
        .tok_removed_o (mem_tok_removed[s]),
        .data_removed_o(mem_data_removed[s])
      );
      assign snoop[s] = '0;
      assign ret[s] = '0;
      assign take_tok[s] = '0;
      assign take_data[s] = '0;
      assign back[s] = '0;
      assign err[s] = '0;
      assign ev[s] = '0;
      assign req_ready[s] = 1'b0;
      assign busy0[s] = '0;
    end else begin : g_agent
      tst_ring_stop #(
        .CFG (CFG),
        .RING(RING)
      ) u_dut (
        .clk_i              (clk_i),
        .rst_ni             (stop_rst_n[s]),
        .stop_id_i          (stop_id_t'(s)),
        .active_i           (active[s]),
        .ring_req_i         (link_req[Up]),
        .ring_req_o         (link_req[s]),
        .ring_tok_i         (link_tok[Up]),
        .ring_tok_o         (link_tok[s]),
        .ring_data_i        (link_data[Up]),
        .ring_data_o        (link_data[s]),
        .snoop_req_o        (snoop[s]),
        .busy_i             ({busy_late[s][2], busy_late[s][1], busy_late[s][0], busy0[s]}),
        .reserve_req_i      (reserve_req[s]),
        .reserve_tok_i      (reserve_tok[s]),
        .reserve_data_i     (reserve_data[s]),
        .ret_room_i         (room[s]),
        .ret_o              (ret[s]),
        .mshr_view_i        (view[s]),
        .take_tok_o         (take_tok[s]),
        .take_data_o        (take_data[s]),
        .req_back_o         (back[s]),
        .req_inject_valid_i (req_valid[s]),
        .req_inject_i       (req_msg[s]),
        .req_inject_ready_o (req_ready[s]),
        .tok_inject_valid_i (tok_valid[s]),
        .tok_inject_i       (tok_msg[s]),
        .tok_inject_ready_o (tok_ready[s]),
        .data_inject_valid_i(data_valid[s]),
        .data_inject_i      (data_msg[s]),
        .data_inject_late_i (data_late[s]),
        .data_payload_i     (data_payload[s]),
        .data_inject_ready_o(data_ready[s]),
        .error_o            (err[s]),
        .events_o           (ev[s])
      );
      // Stage 0 of the snoop pipeline is the request passing now
      assign busy0[s].valid = snoop[s].valid;
      assign busy0[s].addr = snoop[s].addr;
      assign mem_tok_removed[s] = '0;
      assign mem_data_removed[s] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Test control
  // ---------------------------------------------------------------------------
  // Loop bounds kept in variables so that the simulators do not unroll the
  // per-stop model into one copy per stop
  int                 stops = N;
  int                 entries = M;
  string              test_name;
  string              ring_name;
  bit                 selected;
  bit                 running;
  int                 cycle = 0;
  int unsigned        errors;
  logic        [63:0] rng;
  logic        [63:0] busy_rng;

  // Stimulus knobs
  int                 pool_size;
  line_addr_t         pool           [MaxPool];
  int                 p_req;
  int                 p_tok;
  int                 p_data;
  int                 p_room;
  int                 p_reserve;
  int                 p_reserve_req;
  // An agent stop that sends no requests, as one with only a return to look up
  int                 quiet_stop;
  int                 p_view;
  int                 p_mem;
  int                 p_bad;
  int                 p_busy_extra;
  bit                 full_load;
  bit                 keep_offering;
  int                 active_at      [      N];
  int                 reserved_run   [      N];
  int                 offer_start    [      N] [3];

  // Results
  int                 worst_wait     [      3];
  int                 worst_wait_stop[      3];
  int                 injected_count [      3];
  int                 removed_count  [      3];
  longint             tok_injected;
  longint             tok_removed;
  bit                 counting;
  int                 cov            [string];

  // Handshakes seen at the last falling edge, for the driver
  bit                 hs             [      N] [3];

  assign errors_o = errors;

  function automatic logic [63:0] next_rand();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng;
  endfunction

  function automatic int rand_below(int limit);
    logic [63:0] r;
    r = next_rand();
    return int'({1'b0, r[62:32]} % 32'(limit));
  endfunction

  function automatic bit chance(int percent);
    return rand_below(100) < percent;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("[%s] cycle %0d: %s", NAME, cycle, what);
    if (errors > 20) begin
      $fatal(1, "[%s] too many errors", NAME);
    end
  endtask

  task automatic hit(string name);
    if (cov.exists(name)) begin
      cov[name] = cov[name] + 1;
    end else begin
      cov[name] = 1;
    end
  endtask

  function automatic int seen(string name);
    return cov.exists(name) ? cov[name] : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Snoop pipeline stages 1 to 3: the passing request moves down one stage a
  // cycle; random tests also load other lines into the later stages
  // ---------------------------------------------------------------------------
  busy_line_t busy0_seen[N];

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    for (int s = 0; s < stops; s++) begin
      if (!rst_n[s]) begin
        for (int k = 0; k < LateStages; k++) begin
          busy_late[s][k] <= '0;
        end
      end else begin
        busy_late[s][0] <= busy0_seen[s];
        busy_late[s][1] <= busy_late[s][0];
        busy_late[s][2] <= busy_late[s][1];
        if (p_busy_extra > 0 && pool_size > 0) begin
          busy_rng = busy_rng ^ (busy_rng << 13);
          busy_rng = busy_rng ^ (busy_rng >> 7);
          busy_rng = busy_rng ^ (busy_rng << 17);
          if (int'({16'd0, busy_rng[15:0]} % 32'd100) < p_busy_extra) begin
            busy_late[s][int'(busy_rng[17:16])%LateStages] <= '{
                valid: 1'b1,
                addr: pool[int'(busy_rng[31:24])%pool_size]
            };
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model of one stop
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic         valid;
    line_addr_t   addr;
    token_count_t tokens;
    logic         prio;
    logic         store_pending;
    stop_id_t     fdest;
    stop_id_t     dest;
  } msg_view_t;

  typedef enum int {
    GO_NONE,
    GO_PASS,
    GO_TAKE,
    GO_COPY,
    GO_ERROR
  } verdict_e;

  typedef struct {
    verdict_e    kind;
    int          idx;
    error_kind_e error_kind;
    bit          made_return;
    bit          return_candidate;
    msg_view_t   after;
  } verdict_t;

  // Expected output registers for the next cycle
  ring_req_t  exp_req       [N];
  ring_tok_t  exp_tok       [N];
  ring_data_t exp_data      [N];
  bit         exp_set       [N];
  int         m_slot        [N] [3];
  // Takes leave through a register, so they are checked a cycle after the
  // decision; until then the stop's view of the requestor already has them
  mshr_take_t exp_take_tok  [N];
  mshr_take_t exp_take_data [N];
  mshr_view_t [M-1:0] seen_view [N];
  bit         m_aligned     [N] [3];
  int         m_placed      [N] [3];
  error_event_t exp_err     [N];
  int         req_sent_cycle[N] [$];
  line_addr_t req_sent_addr [N] [$];

  function automatic msg_view_t view_of_tok(ring_tok_t m);
    return
    '{
        valid: m.valid,
        addr: m.addr,
        tokens: m.tokens,
        prio: m.prio,
        store_pending: m.store_pending,
        fdest: m.fdest,
        dest: m.dest
    }
    ;
  endfunction

  function automatic msg_view_t view_of_data(ring_data_t m);
    return
    '{
        valid: m.valid,
        addr: m.addr,
        tokens: m.tokens,
        prio: m.prio,
        store_pending: m.store_pending,
        fdest: m.fdest,
        dest: m.dest
    }
    ;
  endfunction

  // Take, copy, return and error rules of one arriving message. A requestor is
  // an outstanding MSHR, or the MSHR whose request this stop injects in the
  // same cycle (inject and inject_addr). In the view, take_all marks a
  // requestor that holds P and take_prio one without P.
  function automatic verdict_t judge(int s, msg_view_t m, bit is_data, bit act, bit inject,
                                     line_addr_t inject_addr);
    verdict_t v;
    int       match;
    stop_id_t home;
    bit       at_fdest;
    bit       holds_p;
    bit       without_p;
    bit       reader;
    v.kind = GO_NONE;
    v.idx = 0;
    v.error_kind = ERR_TOKEN_COUNT;
    v.made_return = 0;
    v.return_candidate = 0;
    v.after = m;
    if (!m.valid) return v;
    v.kind = GO_PASS;
    if (!act) return v;

    if (!is_data && (m.tokens == 0 || m.tokens > 16)) begin
      v.kind = GO_ERROR;
      v.error_kind = ERR_TOKEN_COUNT;
      return v;
    end
    if (!is_data && m.prio) begin
      v.kind = GO_ERROR;
      v.error_kind = ERR_PRIO_ON_TOKEN_RING;
      return v;
    end
    if (is_data && (m.tokens == 0 || m.tokens > 16)) begin
      v.kind = GO_ERROR;
      v.error_kind = ERR_TOKEN_COUNT;
      return v;
    end

    match = -1;
    for (int e = 0; e < entries; e++) begin
      if (seen_view[s][e].valid && seen_view[s][e].addr == m.addr
          && (seen_view[s][e].outstanding || (inject && inject_addr == m.addr))) begin
        match = e;
      end
    end
    home = line_home(CFG, m.addr);
    at_fdest = (int'(m.fdest) == s) && (m.dest != home);
    holds_p = match >= 0 && seen_view[s][match].take_all;
    without_p = match >= 0 && seen_view[s][match].take_prio;
    reader = match >= 0 && seen_view[s][match].kind == REQ_GETS;

    // Rule 1: a requestor with P takes everything, returns included
    if (holds_p) begin
      v.kind = GO_TAKE;
      v.idx  = match;
      return v;
    end
    // Rules 2 and 3: without P, a data message with P whole, and a reader also
    // takes whole the data message whose dest and fdest both name this stop
    if (without_p && is_data && (m.prio || (reader && int'(m.dest) == s && int'(m.fdest) == s)))
    begin
      v.kind = GO_TAKE;
      v.idx  = match;
      return v;
    end
    // With P, a message at its fdest is an error whatever its dest names
    if (int'(m.fdest) == s && m.prio) begin
      v.kind = GO_ERROR;
      v.error_kind = ERR_PRIO_RETURN;
      return v;
    end
    if (match >= 0 && is_data && seen_view[s][match].take_copy && m.tokens >= 2
        && (!m.store_pending || seen_view[s][match].store_recorded) && m.dest != home) begin
      v.kind = GO_COPY;
      v.idx = match;
      v.after.tokens = m.tokens - 1;
    end
    if (at_fdest) begin
      v.made_return = 1;
      v.after.dest = home;
      v.after.fdest = home;
      v.after.store_pending = 0;
    end else if (v.kind == GO_PASS && m.dest == home && !m.prio) begin
      v.return_candidate = 1;
    end
    return v;
  endfunction

  function automatic bit busy_match(int s, line_addr_t addr);
    if (busy0[s].valid && busy0[s].addr == addr) return 1;
    for (int k = 0; k < LateStages; k++) begin
      if (busy_late[s][k].valid && busy_late[s][k].addr == addr) return 1;
    end
    return 0;
  endfunction

  task automatic expect_bit(int s, string what, bit got, bit want);
    if (got !== want) begin
      fail($sformatf("stop %0d %s is %0b, expected %0b", s, what, got, want));
    end
  endtask

  // A registered take applied to the view of the entry it names: P makes the
  // requestor take everything, and any data ends its copying
  function automatic mshr_view_t after_take(mshr_view_t v, int e, mshr_take_t tok,
                                            mshr_take_t data);
    bit got_prio;
    bit got_data;
    got_prio = (tok.valid && int'(tok.idx) == e && !tok.copy && tok.prio)
               || (data.valid && int'(data.idx) == e && !data.copy && data.prio);
    got_data = data.valid && int'(data.idx) == e;
    if (got_prio && (v.take_all || v.take_prio)) begin
      v.take_all  = 1'b1;
      v.take_prio = 1'b0;
    end
    if (got_prio || got_data) v.take_copy = 1'b0;
    return v;
  endfunction

  function automatic mshr_take_t expected_take(bit valid, int idx, bit copy, bit has_data,
                                               int tokens, bit prio, bit dirty, bit sp,
                                               stop_id_t fdest, stop_id_t dest,
                                               line_data_t data);
    mshr_take_t t;
    t = '0;
    t.valid = valid;
    t.idx = mshr_idx_t'(idx);
    t.copy = copy;
    t.has_data = has_data;
    t.tokens = token_count_t'(tokens);
    t.prio = prio;
    t.dirty = dirty;
    t.store_pending = sp;
    t.fdest = fdest;
    t.dest = dest;
    t.data = data;
    return t;
  endfunction

  task automatic check_take(int s, string what, mshr_take_t got, mshr_take_t want);
    bit         valid;
    int         idx;
    bit         copy;
    bit         has_data;
    int         tokens;
    bit         prio;
    bit         dirty;
    bit         sp;
    stop_id_t   fdest;
    stop_id_t   dest;
    line_data_t data;
    valid = want.valid;
    idx = int'(want.idx);
    copy = want.copy;
    has_data = want.has_data;
    tokens = int'(want.tokens);
    prio = want.prio;
    dirty = want.dirty;
    sp = want.store_pending;
    fdest = want.fdest;
    dest = want.dest;
    data = want.data;
    if (got.valid !== valid) begin
      fail($sformatf("stop %0d %s valid %0b, expected %0b", s, what, got.valid, valid));
    end else if (valid) begin
      if (int'(got.idx) != idx || got.copy !== copy || got.has_data !== has_data
          || int'(got.tokens) != tokens || got.prio !== prio || got.dirty !== dirty
          || got.store_pending !== sp || got.fdest !== fdest || got.dest !== dest
          || (has_data && got.data !== data)) begin
        fail($sformatf(
             {
               "stop %0d %s fields: idx %0d/%0d copy %0b/%0b data %0b/%0b tokens",
               " %0d/%0d prio %0b/%0b dirty %0b/%0b sp %0b/%0b fdest %0d/%0d dest",
               " %0d/%0d"
             },
             s,
             what,
             got.idx,
             idx,
             got.copy,
             copy,
             got.has_data,
             has_data,
             got.tokens,
             tokens,
             got.prio,
             prio,
             got.dirty,
             dirty,
             got.store_pending,
             sp,
             got.fdest,
             fdest,
             got.dest,
             dest
             ));
      end
    end
  endtask

  // Work out and check one agent stop for the current cycle
  task automatic model_agent(int s);
    ring_req_t  ri;
    ring_tok_t  ti;
    ring_data_t di;
    bit         act;
    int         idx       [3];
    bit         home      [3];
    bit         place     [3];
    bit         marks_in  [3];
    bit         wants_in  [3];
    bit         free_slot [3];
    bit         pending   [3];
    bit         fire      [3];
    bit         own;
    bit         hold;
    bit         reserve   [3];
    verdict_t   vt;
    verdict_t   vd;
    bit         data_ret;
    bit         tok_ret;
    ring_tok_t  exp_ret;
    ring_req_t  next_req;
    ring_tok_t  next_tok;
    ring_data_t next_data;

    ri = link_req[up(s)];
    ti = link_tok[up(s)];
    di = link_data[up(s)];
    act = active[s];
    for (int e = 0; e < M; e++) begin
      seen_view[s][e] = after_take(view[s][e], e, exp_take_tok[s], exp_take_data[s]);
    end
    marks_in = '{ri.mark, ti.mark, di.mark};
    wants_in = '{ri.want, ti.want, di.want};

    // Home slots asked for by the snoop pipeline, and by the return buffer on
    // the request subring
    reserve = '{reserve_req[s], reserve_tok[s], reserve_data[s]};

    // Slot numbering, counted from the marked slot
    for (int k = 0; k < 3; k++) begin
      idx[k]   = marks_in[k] ? 0 : m_slot[s][k];
      home[k]  = m_aligned[s][k] && idx[k] == s;
      place[k] = (s == 0) && !m_aligned[s][k] && m_slot[s][k] == 0;
    end

    // Requests
    own = act && ri.valid && int'(ri.source) == s;
    expect_bit(s, "req_back valid", back[s].valid, own);
    if (own && back[s].addr !== ri.addr) fail($sformatf("stop %0d req_back addr", s));
    expect_bit(s, "snoop valid", snoop[s].valid, act && ri.valid && !own);

    // A stop that keeps its request home slot reserved sees an arrival that
    // it does not snoop within 2N-1 cycles
    if (reserve[SubReq] && m_aligned[s][SubReq] && act && ri.valid && !own) begin
      reserved_run[s]++;
      if (reserved_run[s] > Bound) begin
        fail($sformatf("stop %0d: %0d requests snooped while its request slot was reserved",
                       s, reserved_run[s]));
      end
    end else begin
      if (reserved_run[s] != 0 && reserve[SubReq]) hit("reserved request slot came back");
      reserved_run[s] = 0;
    end
    if (snoop[s].valid && (snoop[s].addr !== ri.addr || snoop[s].kind !== ri.kind
                           || snoop[s].source !== ri.source)) begin
      fail($sformatf("stop %0d snoop fields", s));
    end
    // Slot bits stay with the slot and never reach the snoop pipeline
    if (snoop[s].valid && (snoop[s].want !== 1'b0 || snoop[s].mark !== 1'b0)) begin
      fail($sformatf("stop %0d snoop copy carries slot bits", s));
    end
    if (own) hit("request back");
    if (snoop[s].valid) hit("request snooped");

    free_slot[SubReq] = !ri.valid || own;
    pending[SubReq] = act && req_valid[s];
    hold = busy_match(s, req_msg[s].addr);
    fire[SubReq] = pending[SubReq] && !hold && m_aligned[s][SubReq] && free_slot[SubReq]
                   && (!wants_in[SubReq] || home[SubReq]);
    if (pending[SubReq] && hold) hit("request held by busy line");
    if (pending[SubReq] && hold && free_slot[SubReq] && m_aligned[s][SubReq] && !wants_in[SubReq])
      hit("request held with a free slot");

    // Token and data messages
    vt = judge(s, view_of_tok(ti), 0, act, fire[SubReq], req_msg[s].addr);
    vd = judge(s, view_of_data(di), 1, act, fire[SubReq], req_msg[s].addr);
    data_ret = vd.return_candidate && room[s];
    tok_ret = vt.return_candidate && room[s] && !data_ret;

    exp_take_tok[s] = expected_take(vt.kind == GO_TAKE, vt.idx, 0, 0, int'(ti.tokens), 0, 0,
                                    ti.store_pending, ti.fdest, ti.dest, '0);
    exp_take_data[s] = expected_take(vd.kind == GO_TAKE || vd.kind == GO_COPY, vd.idx,
                                     vd.kind == GO_COPY, 1, (vd.kind == GO_COPY) ? 1 : int'(di.tokens
                                     ), (vd.kind == GO_COPY) ? 1'b0 : di.prio,
                                     di.dirty, di.store_pending,
                                     di.fdest, di.dest, di.data);

    exp_ret = '0;
    if (data_ret) begin
      exp_ret = '{
          valid: 1'b1,
          want: 1'b0,
          mark: 1'b0,
          addr: di.addr,
          tokens: di.tokens,
          prio: 1'b0,
          store_pending: di.store_pending,
          fdest: di.fdest,
          dest: di.dest
      };
    end else if (tok_ret) begin
      exp_ret = ti;
      exp_ret.want = 1'b0;
      exp_ret.mark = 1'b0;
    end
    expect_bit(s, "ret valid", ret[s].valid, exp_ret.valid);
    if (exp_ret.valid && ret[s] !== exp_ret) begin
      fail($sformatf("stop %0d ret fields %p, expected %p", s, ret[s], exp_ret));
    end

    // Both subrings' errors leave together a cycle later, the address of the
    // lower kind and on equal kinds the token one
    exp_err[s] = '0;
    if (vt.kind == GO_ERROR) begin
      exp_err[s].kinds[vt.error_kind] = 1'b1;
      exp_err[s].addr = ti.addr;
    end
    if (vd.kind == GO_ERROR) begin
      exp_err[s].kinds[vd.error_kind] = 1'b1;
      if (vt.kind != GO_ERROR || vd.error_kind < vt.error_kind) exp_err[s].addr = di.addr;
    end
    if (vt.kind == GO_ERROR && vd.kind == GO_ERROR) begin
      hit(vt.error_kind == vd.error_kind ? "two errors of one kind" : "two errors of two kinds");
    end
    expect_bit(s, "events.ret", ev[s].ret, vt.made_return || vd.made_return);
    if (ev[s].hit || ev[s].miss || ev[s].snoop_response || ev[s].forward || ev[s].eviction
        || ev[s].collect) begin
      fail($sformatf("stop %0d drives an event other than ret", s));
    end

    free_slot[SubTok] = !ti.valid || vt.kind == GO_TAKE || vt.kind == GO_ERROR || tok_ret;
    free_slot[SubData] = !di.valid || vd.kind == GO_TAKE || vd.kind == GO_ERROR || data_ret;
    pending[SubTok] = act && tok_valid[s];
    pending[SubData] = act && data_valid[s];
    for (int k = SubTok; k <= SubData; k++) begin
      fire[k] = pending[k] && m_aligned[s][k] && free_slot[k] && (!wants_in[k] || home[k]);
    end

    expect_bit(s, "req ready", req_ready[s], fire[SubReq]);
    expect_bit(s, "tok ready", tok_ready[s], fire[SubTok]);
    expect_bit(s, "data ready", data_ready[s], fire[SubData]);

    // Coverage of the rules
    if (vt.kind == GO_TAKE) hit("token take");
    if (vd.kind == GO_TAKE && seen_view[s][vd.idx].take_all) hit("data take_all");
    if (vd.kind == GO_TAKE && !seen_view[s][vd.idx].take_all) hit("data take_prio");
    if (vd.kind == GO_TAKE && !seen_view[s][vd.idx].take_all && !di.prio) hit("reader takes own answer");
    if ((vt.kind == GO_TAKE && !seen_view[s][vt.idx].outstanding)
        || ((vd.kind == GO_TAKE || vd.kind == GO_COPY) && !seen_view[s][vd.idx].outstanding))
      hit("take in injection cycle");
    if (vd.kind != GO_TAKE && di.valid && act && !di.prio && int'(di.dest) == s
        && int'(di.fdest) == s) begin
      for (int e = 0; e < entries; e++) begin
        if (seen_view[s][e].valid && seen_view[s][e].outstanding && seen_view[s][e].addr == di.addr
            && seen_view[s][e].take_prio && seen_view[s][e].kind != REQ_GETS)
          hit("writer leaves answer without P");
      end
    end
    if (vd.kind == GO_PASS && di.valid && act && di.prio) begin
      for (int e = 0; e < entries; e++) begin
        if (seen_view[s][e].valid && !seen_view[s][e].outstanding && seen_view[s][e].addr == di.addr
            && seen_view[s][e].take_prio && !(fire[SubReq] && req_msg[s].addr == di.addr))
          hit("no take before injection");
      end
    end
    if (vd.kind == GO_COPY) hit("data copy");
    if (vd.kind == GO_COPY && di.store_pending) hit("store-pending copy after a recorded store");
    if (vd.kind == GO_PASS && di.valid && act && !vd.return_candidate && !vd.made_return
        && di.tokens >= 2 && di.store_pending && !di.prio) begin
      for (int e = 0; e < entries; e++) begin
        if (seen_view[s][e].valid && seen_view[s][e].outstanding && seen_view[s][e].addr == di.addr
            && seen_view[s][e].take_copy && !seen_view[s][e].take_all
            && !seen_view[s][e].store_recorded)
          hit("no store-pending copy without a recorded store");
      end
    end
    if (vd.kind == GO_PASS && di.valid && act && vd.return_candidate
        && di.tokens >= 2 && !di.store_pending) begin
      for (int e = 0; e < entries; e++) begin
        if (seen_view[s][e].valid && seen_view[s][e].outstanding && seen_view[s][e].addr == di.addr
            && seen_view[s][e].take_copy && !seen_view[s][e].take_all)
          hit("no copy from a return");
      end
    end
    if (vt.made_return) hit("token made return");
    if (vd.made_return) hit("data made return");
    if (tok_ret) hit("token return removed");
    if (data_ret) hit("data return removed");
    if (vt.return_candidate && !room[s]) hit("return without room");
    if (vt.return_candidate && data_ret) hit("token return lost arbitration");
    if (vd.kind == GO_PASS && di.valid && di.prio && di.dest == line_home(CFG, di.addr) && act)
      hit("P return passed");
    if (vt.kind == GO_ERROR) hit({"token error ", vt.error_kind.name()});
    if (vd.kind == GO_ERROR) hit({"data error ", vd.error_kind.name()});
    if (vt.kind == GO_ERROR && vd.kind == GO_ERROR) hit("two errors");
    for (int k = 0; k < 3; k++) begin
      if (fire[k] && wants_in[k]) hit("filled own wanted slot");
      if (home[k] && pending[k] && !fire[k]) hit("want set");
      if (k != SubReq && home[k] && reserve[k] && !pending[k]) hit("want set ahead of an answer");
      if (k == SubReq && home[k] && reserve[k] && !pending[k]) hit("request slot reserved");
      if (pending[k] && free_slot[k] && wants_in[k] && !home[k] && m_aligned[s][k])
        hit("skipped a wanted slot");
      if (place[k]) hit("mark placed");
      if (place[k] && !marks_in[k] && m_placed[s][k] > 0) hit("mark placed again");
      if (place[k] && !marks_in[k]) m_placed[s][k]++;
      if (pending[k] && !m_aligned[s][k]) hit("offer before alignment");
    end

    // Next output registers
    next_req = ri;
    if (fire[SubReq]) begin
      next_req = req_msg[s];
      next_req.source = stop_id_t'(s);
    end
    next_req.valid = fire[SubReq] || !free_slot[SubReq];
    next_req.want = home[SubReq] ? (pending[SubReq] && !fire[SubReq]) || reserve[SubReq]
        : wants_in[SubReq];
    next_req.mark = marks_in[SubReq] || place[SubReq];

    next_tok = ti;
    if (fire[SubTok]) begin
      next_tok = tok_msg[s];
    end else begin
      next_tok.tokens = vt.after.tokens;
      next_tok.dest = vt.after.dest;
      next_tok.fdest = vt.after.fdest;
      next_tok.store_pending = vt.after.store_pending;
    end
    next_tok.valid = fire[SubTok] || !free_slot[SubTok];
    next_tok.want = home[SubTok] ? (pending[SubTok] && !fire[SubTok]) || reserve[SubTok]
        : wants_in[SubTok];
    next_tok.mark = marks_in[SubTok] || place[SubTok];

    next_data = di;
    if (fire[SubData]) begin
      next_data = data_msg[s];
      if (data_late[s]) begin
        next_data.data = late_line[s];
        hit("data line a cycle late");
      end
    end else begin
      next_data.tokens = vd.after.tokens;
      next_data.dest = vd.after.dest;
      next_data.fdest = vd.after.fdest;
      next_data.store_pending = vd.after.store_pending;
    end
    next_data.valid = fire[SubData] || !free_slot[SubData];
    next_data.want = home[SubData] ? (pending[SubData] && !fire[SubData]) || reserve[SubData]
        : wants_in[SubData];
    next_data.mark = marks_in[SubData] || place[SubData];

    exp_req[s] = next_req;
    exp_tok[s] = next_tok;
    exp_data[s] = next_data;
    exp_set[s] = 1;

    // Counting
    for (int k = 0; k < 3; k++) begin
      if (fire[k]) begin
        injected_count[k]++;
        if (cycle - offer_start[s][k] > worst_wait[k]) begin
          worst_wait[k] = cycle - offer_start[s][k];
          worst_wait_stop[k] = s;
        end
      end
      hs[s][k] = fire[k];
    end
    if (fire[SubTok]) tok_injected += longint'(tok_msg[s].tokens);
    if (fire[SubData]) tok_injected += longint'(data_msg[s].tokens);
    if (own) removed_count[SubReq]++;
    if (vt.kind == GO_TAKE || vt.kind == GO_ERROR || tok_ret) begin
      removed_count[SubTok]++;
      tok_removed += longint'(ti.tokens);
    end
    if (vd.kind == GO_TAKE || vd.kind == GO_ERROR || data_ret) begin
      removed_count[SubData]++;
      tok_removed += longint'(di.tokens);
    end
    if (vd.kind == GO_COPY) tok_removed += 1;

    // Own requests come back after exactly one revolution
    if (fire[SubReq]) begin
      req_sent_cycle[s].push_back(cycle);
      req_sent_addr[s].push_back(req_msg[s].addr);
    end
    if (back[s].valid) begin
      if (req_sent_cycle[s].size() == 0) begin
        fail($sformatf("stop %0d got back a request it never sent", s));
      end else begin
        int         sent;
        line_addr_t addr;
        sent = req_sent_cycle[s].pop_front();
        addr = req_sent_addr[s].pop_front();
        if (cycle != sent + N || back[s].addr !== addr) begin
          fail($sformatf(
               "stop %0d request %h sent at %0d came back at %0d as %h",
               s,
               addr,
               sent,
               cycle,
               back[s].addr
               ));
        end
      end
    end

    // Slot counters
    for (int k = 0; k < 3; k++) begin
      m_slot[s][k] = (idx[k] + 1) % N;
      m_aligned[s][k] = m_aligned[s][k] || marks_in[k];
    end
  endtask

  task automatic model_reset(int s);
    for (int k = 0; k < 3; k++) begin
      m_slot[s][k] = 0;
      m_aligned[s][k] = 0;
      m_placed[s][k] = 0;
      hs[s][k] = 0;
    end
    exp_err[s] = '0;
    exp_set[s] = 0;
    exp_take_tok[s] = '0;
    exp_take_data[s] = '0;
    req_sent_cycle[s].delete();
    req_sent_addr[s].delete();
  endtask

  function automatic bit error_is(int s, error_kind_e kind, line_addr_t addr);
    return err[s].kinds == error_bit(kind) && err[s].addr == addr;
  endfunction

  // Output registers against last cycle's expectation
  task automatic check_links(int s);
    if (!rst_n[s]) begin
      if (link_req[s].valid || link_req[s].want || link_req[s].mark || link_tok[s].valid
          || link_tok[s].want || link_tok[s].mark || link_data[s].valid || link_data[s].want
          || link_data[s].mark) begin
        fail($sformatf("stop %0d drives the ring in reset", s));
      end
      if (!is_mem(
              s
          ) && (snoop[s].valid || ret[s].valid || take_tok[s].valid || take_data[s].valid || back[
                s].valid || err[s].kinds != '0 || req_ready[s] || tok_ready[s] || data_ready[s])) begin
        fail($sformatf("stop %0d has a valid output in reset", s));
      end
      return;
    end
    if (is_mem(s)) return;
    check_take(s, "take_tok", take_tok[s], exp_take_tok[s]);
    check_take(s, "take_data", take_data[s], exp_take_data[s]);
    if (err[s].kinds !== exp_err[s].kinds || (exp_err[s].kinds != '0 && err[s].addr !== exp_err[s].addr)) begin
      fail($sformatf("stop %0d error kinds %b at %h, expected %b at %h", s, err[s].kinds,
                     err[s].addr, exp_err[s].kinds, exp_err[s].addr));
    end
    if (!exp_set[s]) return;
    if (link_req[s].valid !== exp_req[s].valid || link_req[s].want !== exp_req[s].want
        || link_req[s].mark !== exp_req[s].mark
        || (exp_req[s].valid && link_req[s] !== exp_req[s])) begin
      fail($sformatf("stop %0d request register %p, expected %p", s, link_req[s], exp_req[s]));
    end
    if (link_tok[s].valid !== exp_tok[s].valid || link_tok[s].want !== exp_tok[s].want
        || link_tok[s].mark !== exp_tok[s].mark
        || (exp_tok[s].valid && link_tok[s] !== exp_tok[s])) begin
      fail($sformatf("stop %0d token register %p, expected %p", s, link_tok[s], exp_tok[s]));
    end
    if (link_data[s].valid !== exp_data[s].valid || link_data[s].want !== exp_data[s].want
        || link_data[s].mark !== exp_data[s].mark
        || (exp_data[s].valid && link_data[s] !== exp_data[s])) begin
      fail($sformatf(
           "stop %0d data register (valid %0b want %0b mark %0b addr %h tokens %0d)",
           s,
           link_data[s].valid,
           link_data[s].want,
           link_data[s].mark,
           link_data[s].addr,
           link_data[s].tokens
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checker: runs at the falling edge, when every input of the cycle is settled
  // ---------------------------------------------------------------------------
  bit all_out_of_reset;
  bit was_out_of_reset;

  always @(negedge clk_i) begin
    if (running) begin
      int     on_ring          [3];
      longint tokens_on;
      int     marks            [3];
      bit     everyone_aligned;

      all_out_of_reset = &rst_n;
      for (int s = 0; s < stops; s++) begin
        check_links(s);
      end

      // Messages and tokens on the ring against what went in and came out
      tokens_on = 0;
      marks = '{0, 0, 0};
      on_ring = '{0, 0, 0};
      for (int s = 0; s < stops; s++) begin
        on_ring[SubReq] += int'(link_req[s].valid);
        on_ring[SubTok] += int'(link_tok[s].valid);
        on_ring[SubData] += int'(link_data[s].valid);
        if (link_tok[s].valid) tokens_on += longint'(link_tok[s].tokens);
        if (link_data[s].valid) tokens_on += longint'(link_data[s].tokens);
        marks[SubReq] += int'(link_req[s].mark);
        marks[SubTok] += int'(link_tok[s].mark);
        marks[SubData] += int'(link_data[s].mark);
      end
      if (all_out_of_reset && was_out_of_reset && counting) begin
        for (int k = 0; k < 3; k++) begin
          if (injected_count[k] - removed_count[k] != on_ring[k]) begin
            fail($sformatf(
                 "subring %0d: %0d injected, %0d removed, %0d on the ring",
                 k,
                 injected_count[k],
                 removed_count[k],
                 on_ring[k]
                 ));
          end
        end
        if (tok_injected - tok_removed != tokens_on) begin
          fail($sformatf(
               "tokens: %0d injected, %0d removed, %0d on the ring",
               tok_injected,
               tok_removed,
               tokens_on
               ));
        end
      end else begin
        injected_count = '{on_ring[0], on_ring[1], on_ring[2]};
        removed_count = '{0, 0, 0};
        tok_injected = tokens_on;
        tok_removed = 0;
        counting = all_out_of_reset;
      end
      was_out_of_reset = all_out_of_reset;

      // One mark per subring, and exactly one once every stop is aligned
      everyone_aligned = 1;
      for (int s = 0; s < stops; s++) begin
        if (!is_mem(s) && !m_aligned[s][SubReq]) everyone_aligned = 0;
      end
      for (int k = 0; k < 3; k++) begin
        if (marks[k] > 1 || (everyone_aligned && all_out_of_reset && marks[k] != 1)) begin
          fail($sformatf("subring %0d carries %0d marks", k, marks[k]));
        end
      end

      // Stops
      for (int s = 0; s < stops; s++) begin
        if (!rst_n[s]) begin
          model_reset(s);
        end else if (is_mem(s)) begin
          hs[s][SubReq]  = 0;
          hs[s][SubTok]  = tok_ready[s];
          hs[s][SubData] = data_ready[s];
          if (tok_ready[s]) begin
            injected_count[SubTok]++;
            tok_injected += longint'(tok_msg[s].tokens);
          end
          if (data_ready[s]) begin
            injected_count[SubData]++;
            tok_injected += longint'(data_msg[s].tokens);
          end
          if (mem_tok_removed[s].valid) begin
            removed_count[SubTok]++;
            tok_removed += longint'(mem_tok_removed[s].tokens);
          end
          if (mem_data_removed[s].valid) begin
            removed_count[SubData]++;
            tok_removed += longint'(mem_data_removed[s].tokens);
            if (mem_data_removed[s].prio) hit("P return removed at home");
          end
        end else begin
          model_agent(s);
        end
        busy0_seen[s] = busy0[s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic stop_id_t random_agent();
    int s;
    do begin
      s = rand_below(N);
    end while (is_mem(
        s
    ));
    return stop_id_t'(s);
  endfunction

  function automatic line_data_t random_line();
    line_data_t d;
    for (int w = 0; w < LineBits / 64; w++) begin
      d[w*64+:64] = next_rand();
    end
    return d;
  endfunction

  function automatic line_addr_t make_line(bit home_bit);
    line_addr_t a;
    logic [63:0] r;
    r = next_rand();
    a = line_addr_t'(r);
    a[0] = (CFG.RING_COUNT == 2) ? RING[0] : 1'b0;
    a[1] = home_bit;
    return a;
  endfunction

  function automatic ring_req_t random_req(line_addr_t addr);
    ring_req_t m;
    m = ring_req_t'(next_rand());
    m.addr = addr;
    m.kind = ring_req_kind_e'(rand_below(3));
    return m;
  endfunction

  function automatic ring_tok_t random_tok(line_addr_t addr);
    ring_tok_t m;
    m = ring_tok_t'(next_rand());
    m.addr = addr;
    m.tokens = token_count_t'(1 + rand_below(16));
    m.prio = 1'b0;
    m.store_pending = chance(30);
    m.fdest = random_agent();
    m.dest = chance(25) ? line_home(CFG, addr) : stop_id_t'(rand_below(N));
    return m;
  endfunction

  function automatic ring_data_t random_data(line_addr_t addr);
    ring_data_t m;
    m = ring_data_t'(next_rand());
    m.addr = addr;
    m.tokens = token_count_t'(rand_below(17));
    m.prio = chance(30);
    m.dirty = chance(50);
    m.store_pending = chance(30);
    m.fdest = random_agent();
    m.dest = chance(25) ? line_home(CFG, addr) : stop_id_t'(rand_below(N));
    if (chance(15)) m.dest = m.fdest;
    m.data = random_line();
    return m;
  endfunction

  function automatic line_addr_t random_pool_line();
    return pool[rand_below(pool_size)];
  endfunction

  // A new MSHR view entry with a line no other valid entry of the stop uses
  function automatic mshr_view_t random_view_entry(int s, int e);
    mshr_view_t v;
    line_addr_t a;
    bit         clash;
    v = '0;
    v.valid = chance(70);
    if (!v.valid) return v;
    v.outstanding = chance(75);
    v.kind = ring_req_kind_e'(rand_below(3));
    case (rand_below(
        8
    ))
      0, 1: v.take_all = 1'b1;
      2, 3, 4: v.take_prio = 1'b1;
      5, 6: begin
        v.take_prio = 1'b1;
        v.take_copy = v.kind == REQ_GETS && v.outstanding;
        v.store_recorded = chance(50);
      end
      default: ;
    endcase
    for (int tries = 0; tries < 8; tries++) begin
      a = random_pool_line();
      clash = 0;
      for (int o = 0; o < entries; o++) begin
        if (o != e && view[s][o].valid && view[s][o].addr == a) clash = 1;
      end
      if (!clash) begin
        v.addr = a;
        return v;
      end
    end
    v.valid = 1'b0;
    return v;
  endfunction

  // Memory stop traffic: returns to itself, other messages, and malformed ones
  function automatic ring_tok_t mem_tok(int s);
    ring_tok_t  m;
    line_addr_t a;
    a = random_pool_line();
    m = random_tok(a);
    if (full_load) begin
      a[1] = (int'(CFG.MEM_STOP_ID[1]) == s);
      m.addr = a;
      m.dest = stop_id_t'(s);
      m.fdest = stop_id_t'(s);
    end else if (chance(p_bad)) begin
      case (rand_below(
          3
      ))
        0: m.tokens = '0;
        1: m.tokens = token_count_t'(17 + rand_below(15));
        default: m.prio = 1'b1;
      endcase
    end
    return m;
  endfunction

  function automatic ring_data_t mem_data(int s);
    ring_data_t m;
    line_addr_t a;
    a = random_pool_line();
    m = random_data(a);
    if (full_load) begin
      a[1] = (int'(CFG.MEM_STOP_ID[1]) == s);
      m.addr = a;
      m.prio = 1'b0;
      m.dest = stop_id_t'(s);
      m.fdest = stop_id_t'(s);
    end else if (chance(p_bad)) begin
      if (chance(50)) begin
        m.tokens = token_count_t'(17 + rand_below(15));
      end else begin
        m.tokens = '0;
      end
    end
    return m;
  endfunction

  // Full load: each agent has one line of its own that it takes whole, and
  // sends token and data messages to the line of another agent
  line_addr_t own_line[N];
  line_addr_t req_line[N] [4];

  function automatic stop_id_t other_agent(int s);
    int t;
    do begin
      t = rand_below(N);
    end while (is_mem(
        t
    ) || t == s);
    return stop_id_t'(t);
  endfunction

  // ---------------------------------------------------------------------------
  // Driver: the only process that writes the inputs of the stops. It runs at
  // the rising edge, either from the random knobs or from the values the
  // directed sequence leaves at the falling edge.
  // ---------------------------------------------------------------------------
  bit                 auto_drive;
  bit                 force_room;
  bit                 keep_offers;
  logic       [N-1:0] d_rst_n;
  logic               d_active    [N];
  logic               d_room      [N];
  mshr_view_t [M-1:0] d_view      [N];
  logic               d_valid     [N] [3];
  ring_req_t          d_req       [N];
  ring_tok_t          d_tok       [N];
  ring_data_t         d_data      [N];

  task automatic drive_random();
    for (int s = 0; s < stops; s++) begin
      // The line of a late data message in the cycle after its slot, and
      // anything else otherwise
      data_payload[s] <= (hs[s][SubData] && data_late[s]) ? late_line[s] : random_line();
      if (!rst_n[s]) begin
        active[s]       <= 1'b0;
        room[s]         <= 1'b0;
        reserve_req[s]  <= 1'b0;
        reserve_tok[s]  <= 1'b0;
        reserve_data[s] <= 1'b0;
        view[s]   <= '0;
        if (!keep_offers) begin
          req_valid[s]  <= 1'b0;
          tok_valid[s]  <= 1'b0;
          data_valid[s] <= 1'b0;
          data_late[s]  <= 1'b0;
        end
        continue;
      end
      active[s] <= (cycle >= active_at[s]);
      if (is_mem(s)) begin
        if ((hs[s][SubTok] || !tok_valid[s]) && keep_offering && all_out_of_reset) begin
          tok_valid[s] <= chance(p_mem);
          tok_msg[s]   <= mem_tok(s);
        end else if (hs[s][SubTok]) begin
          tok_valid[s] <= 1'b0;
        end
        data_late[s] <= 1'b0;
        if ((hs[s][SubData] || !data_valid[s]) && keep_offering && all_out_of_reset) begin
          data_valid[s] <= chance(p_mem);
          data_msg[s]   <= mem_data(s);
        end else if (hs[s][SubData]) begin
          data_valid[s] <= 1'b0;
        end
        continue;
      end

      room[s] <= force_room || chance(p_room);
      reserve_tok[s] <= chance(p_reserve);
      reserve_data[s] <= chance(p_reserve);

      // Like a waiting return, a request-slot reservation stays up until the
      // stop sees a cycle without a request to snoop
      if (reserve_req[s]) begin
        reserve_req[s] <= snoop[s].valid;
      end else begin
        reserve_req[s] <= chance(p_reserve_req);
      end

      if (hs[s][SubReq] || !req_valid[s]) begin
        if (keep_offering && chance(p_req) && s != quiet_stop) begin
          req_valid[s] <= 1'b1;
          req_msg[s]   <= random_req(full_load ? req_line[s][rand_below(4)] : random_pool_line());
          offer_start[s][SubReq] = cycle + 1;
        end else begin
          req_valid[s] <= 1'b0;
        end
      end
      if (hs[s][SubTok] || !tok_valid[s]) begin
        if (keep_offering && chance(p_tok)) begin
          ring_tok_t m;
          if (full_load) begin
            stop_id_t t;
            t = other_agent(s);
            m = random_tok(own_line[int'(t)]);
            m.fdest = t;
            m.dest = t;
          end else begin
            m = random_tok(random_pool_line());
          end
          tok_valid[s] <= 1'b1;
          tok_msg[s]   <= m;
          offer_start[s][SubTok] = cycle + 1;
        end else begin
          tok_valid[s] <= 1'b0;
        end
      end
      if (hs[s][SubData] || !data_valid[s]) begin
        if (keep_offering && chance(p_data)) begin
          ring_data_t m;
          if (full_load) begin
            stop_id_t t;
            t = other_agent(s);
            m = random_data(own_line[int'(t)]);
            m.prio = 1'b0;
            m.fdest = t;
            m.dest = t;
          end else begin
            m = random_data(random_pool_line());
          end
          // A late offer carries a wrong line, which must not reach the ring
          if (chance(50)) begin
            late_line[s] = m.data;
            m.data = ~m.data;
            data_late[s] <= 1'b1;
          end else begin
            data_late[s] <= 1'b0;
          end
          data_valid[s] <= 1'b1;
          data_msg[s]   <= m;
          offer_start[s][SubData] = cycle + 1;
        end else begin
          data_valid[s] <= 1'b0;
          data_late[s]  <= 1'b0;
        end
      end

      if (full_load) begin
        view[s] <= d_view[s];
      end else if (chance(p_view)) begin
        int e;
        e = rand_below(M);
        view[s][e] <= random_view_entry(s, e);
      end
    end
  endtask

  task automatic drive_directed();
    for (int s = 0; s < stops; s++) begin
      active[s] <= d_active[s];
      room[s]   <= d_room[s];
      view[s]   <= d_view[s];
      for (int k = 0; k < 3; k++) begin
        if (hs[s][k]) d_valid[s][k] = 1'b0;
      end
      req_valid[s] <= d_valid[s][SubReq];
      tok_valid[s] <= d_valid[s][SubTok];
      data_valid[s] <= d_valid[s][SubData];
      data_late[s] <= 1'b0;
      data_payload[s] <= '0;
      req_msg[s] <= d_req[s];
      tok_msg[s] <= d_tok[s];
      data_msg[s] <= d_data[s];
    end
  endtask

  always @(posedge clk_i) begin
    if (running) begin
      rst_n <= d_rst_n;
      if (auto_drive) begin
        drive_random();
      end else begin
        drive_directed();
      end
    end else begin
      rst_n <= '0;
      for (int s = 0; s < stops; s++) begin
        active[s] <= 1'b0;
        room[s] <= 1'b0;
        view[s] <= '0;
        req_valid[s] <= 1'b0;
        tok_valid[s] <= 1'b0;
        data_valid[s] <= 1'b0;
        data_late[s] <= 1'b0;
        data_payload[s] <= '0;
        req_msg[s] <= '0;
        tok_msg[s] <= '0;
        data_msg[s] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence helpers; the sequence itself only moves at falling edges
  // ---------------------------------------------------------------------------
  task automatic at_negedge();
    @(negedge clk_i);
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) at_negedge();
  endtask

  task automatic clear_directed();
    for (int s = 0; s < stops; s++) begin
      d_active[s] = 1'b0;
      d_room[s] = 1'b0;
      d_view[s] = '0;
      d_req[s] = '0;
      d_tok[s] = '0;
      d_data[s] = '0;
      for (int k = 0; k < 3; k++) d_valid[s][k] = 1'b0;
    end
  endtask

  // Whole ring in reset for some cycles; the driver keeps or drops the offers
  task automatic reset_ring(int cycles, bit keep = 0);
    keep_offers = keep;
    d_rst_n = '0;
    wait_cycles(cycles + 1);
    d_rst_n = '1;
    wait_cycles(1);
  endtask

  task automatic set_active_times(int earliest, int spread);
    for (int s = 0; s < stops; s++) begin
      active_at[s] = cycle + earliest + rand_below(spread);
    end
  endtask

  task automatic new_pool(int size);
    pool_size = size;
    for (int i = 0; i < size; i++) begin
      pool[i] = make_line(i[0]);
    end
  endtask

  // Offers stop, then the ring must empty: every message leaves somewhere
  task automatic drain(int limit);
    int waited;
    keep_offering = 0;
    force_room = 1;
    waited = 0;
    forever begin
      bit busy;
      at_negedge();
      busy = 0;
      for (int s = 0; s < stops; s++) begin
        if (link_req[s].valid || link_tok[s].valid || link_data[s].valid || req_valid[s]
            || tok_valid[s] || data_valid[s]) begin
          busy = 1;
        end
      end
      if (!busy) break;
      waited++;
      if (waited > limit) begin
        fail($sformatf("ring did not drain in %0d cycles", limit));
        break;
      end
    end
    force_room = 0;
  endtask

  function automatic bit ready_of(int s, int k);
    return (k == SubReq) ? req_ready[s] : (k == SubTok) ? tok_ready[s] : data_ready[s];
  endfunction

  // Offer the message left in d_req, d_tok or d_data; returns the cycle it went in
  task automatic send(int s, int k, output int sent);
    d_valid[s][k] = 1'b1;
    sent = -1;
    while (sent < 0) begin
      at_negedge();
      if (ready_of(s, k)) sent = cycle;
    end
    at_negedge();
  endtask

  task automatic wait_until(int target);
    while (cycle < target) at_negedge();
    if (cycle != target) fail($sformatf("directed step missed cycle %0d", target));
  endtask

  // Run cycles until the ring has been empty for two revolutions
  task automatic settle();
    int quiet;
    quiet = 0;
    while (quiet < 2 * N) begin
      bit busy;
      at_negedge();
      busy = 0;
      for (int s = 0; s < stops; s++) begin
        if (link_req[s].valid || link_tok[s].valid || link_data[s].valid) busy = 1;
      end
      quiet = busy ? 0 : quiet + 1;
    end
  endtask

  function automatic int first_agent_after(int s);
    int t;
    t = down(s);
    while (is_mem(t)) t = down(t);
    return t;
  endfunction

  function automatic mshr_view_t directed_entry(line_addr_t addr, bit all, bit prio, bit copy);
    mshr_view_t v;
    v = '0;
    v.valid = 1'b1;
    v.outstanding = 1'b1;
    v.addr = addr;
    v.kind = all ? REQ_GETM : REQ_GETS;
    v.take_all = all;
    v.take_prio = prio;
    v.take_copy = copy;
    return v;
  endfunction

  // Directed messages are one random message of each kind moved to another
  // line, which keeps the sequence small for the simulators
  ring_req_t  base_req;
  ring_tok_t  base_tok;
  ring_data_t base_data;

  function automatic ring_req_t on_line_req(line_addr_t addr);
    ring_req_t m;
    m = base_req;
    m.addr = addr;
    return m;
  endfunction

  function automatic ring_tok_t on_line_tok(line_addr_t addr);
    ring_tok_t m;
    m = base_tok;
    m.addr = addr;
    return m;
  endfunction

  function automatic ring_data_t on_line_data(line_addr_t addr);
    ring_data_t m;
    m = base_data;
    m.addr = addr;
    m.data = {base_data.data[LineBits-35:0], addr};
    return m;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed scenarios, each with its outcome worked out by hand
  // ---------------------------------------------------------------------------
  task automatic run_directed();
    int         a;
    int         b;
    int         c;
    int         first;
    int         mem;
    int         sent;
    line_addr_t line_a;
    line_addr_t line_b;

    // Agents in travel order after stop 0, the memory stop at line_a's home and
    // the first agent after it
    a = first_agent_after(0);
    b = first_agent_after(a);
    c = first_agent_after(b);
    line_a = make_line(1'b0);
    line_b = make_line(1'b1);
    mem = int'(line_home(CFG, line_a));
    first = first_agent_after(mem);
    base_req = random_req(line_a);
    base_tok = random_tok(line_a);
    base_data = random_data(line_a);
    new_pool(2);
    pool[0] = line_a;
    pool[1] = line_b;
    clear_directed();

    // Offers are held through reset and from the first cycle after it; no stop
    // may inject before the mark has reached it, and stop 0 drives the mark in
    // its first cycle after reset
    begin
      int release_cycle;
      int mark_at[N];
      int ready_at[N];
      d_rst_n = '0;
      for (int s = 0; s < stops; s++) begin
        if (!is_mem(s)) begin
          d_valid[s][SubReq] = 1'b1;
          d_req[s] = on_line_req(make_line(1'b0));
          d_valid[s][SubTok] = 1'b1;
          d_tok[s] = on_line_tok(line_b);
        end
      end
      wait_cycles(4);
      d_rst_n = '1;
      at_negedge();
      release_cycle = cycle;
      for (int s = 0; s < stops; s++) begin
        mark_at[s]  = -1;
        ready_at[s] = -1;
        d_active[s] = !is_mem(s);
      end
      repeat (3 * N) begin
        for (int s = 0; s < stops; s++) begin
          if (link_req[up(s)].mark && mark_at[s] < 0) mark_at[s] = cycle;
          if (req_ready[s] && ready_at[s] < 0) ready_at[s] = cycle;
        end
        at_negedge();
      end
      if (mark_at[down(0)] != release_cycle + 1) begin
        fail($sformatf(
             "mark left stop 0 at %0d, reset ended at %0d", mark_at[down(0)] - 1, release_cycle));
      end
      for (int s = 0; s < stops; s++) begin
        if (!is_mem(s) && (ready_at[s] <= mark_at[s] || mark_at[s] < 0)) begin
          fail($sformatf("stop %0d injected at %0d, mark seen at %0d", s, ready_at[s], mark_at[s]));
        end
      end
      settle();
    end

    // A request travels one revolution, is snooped by every other agent on the
    // way, and comes back to its source exactly N cycles after injection
    begin
      int got_back;
      int snooped  [N];
      got_back = -1;
      for (int s = 0; s < stops; s++) snooped[s] = -1;
      d_req[a] = on_line_req(line_a);
      d_valid[a][SubReq] = 1'b1;
      repeat (3 * N) begin
        at_negedge();
        for (int s = 0; s < stops; s++) begin
          if (!is_mem(s) && snoop[s].valid && snoop[s].addr == line_a) snooped[s] = cycle;
          if (!is_mem(s) && back[s].valid) got_back = (s == a) ? cycle : -2;
          if (s == a && req_ready[s]) sent = cycle;
        end
      end
      if (got_back != sent + N) begin
        fail($sformatf("request came back at %0d, sent %0d", got_back, sent));
      end
      for (int s = 0; s < stops; s++) begin
        if (!is_mem(s) && s != a && snooped[s] != sent + hops(a, s)) begin
          fail($sformatf("stop %0d snooped at %0d, expected %0d", s, snooped[s], sent + hops(a, s)
               ));
        end
      end
      hit("directed request revolution");
    end

    // A token message is taken whole by the outstanding MSHR at stop c
    d_view[c][5] = directed_entry(line_a, 1'b1, 1'b0, 1'b0);
    d_tok[a] = on_line_tok(line_a);
    d_tok[a].tokens = 5'd7;
    d_tok[a].fdest = stop_id_t'(c);
    d_tok[a].dest = stop_id_t'(c);
    send(a, SubTok, sent);
    wait_until(sent + hops(a, c) + 1);
    if (!(take_tok[c].valid && take_tok[c].idx == 4'd5 && take_tok[c].tokens == 5'd7)) begin
      fail("directed token take missing at its taker");
    end
    settle();
    d_view[c][5] = '0;

    // A data message gives one token and the line to a reader at b, goes on with
    // one token fewer, becomes a return at its fdest c and, with room at the
    // next agent, is removed into its return buffer
    d_view[b][2] = directed_entry(line_a, 1'b0, 1'b1, 1'b1);
    d_room[first_agent_after(c)] = 1'b1;
    d_data[a] = on_line_data(line_a);
    d_data[a].tokens = 5'd5;
    d_data[a].prio = 1'b0;
    d_data[a].store_pending = 1'b0;
    d_data[a].fdest = stop_id_t'(c);
    d_data[a].dest = stop_id_t'(b);
    send(a, SubData, sent);
    wait_until(sent + hops(a, b) + 1);
    if (!(take_data[b].valid && take_data[b].copy && take_data[b].tokens == 5'd1
          && take_data[b].idx == 4'd2 && take_data[b].data == d_data[a].data)) begin
      fail("directed copy missing");
    end
    wait_until(sent + hops(a, c));
    if (!ev[c].ret) fail("directed return conversion missing");
    at_negedge();
    if (take_data[c].valid) fail("converted return taken");
    if (!(link_data[c].valid && link_data[c].tokens == 5'd4
          && link_data[c].dest == stop_id_t'(mem))) begin
      fail("converted return has the wrong count or destination");
    end
    if (hops(c, first_agent_after(c)) < hops(c, mem)) begin
      wait_until(sent + hops(a, c) + hops(c, first_agent_after(c)));
      if (!(ret[first_agent_after(c)].valid && ret[first_agent_after(c)].tokens == 5'd4)) begin
        fail("directed return not removed into the buffer");
      end
    end
    settle();
    d_view[b][2] = '0;
    d_room[first_agent_after(c)] = 1'b0;

    // A GETS reader takes a P-carrying data message whole
    d_view[b][9] = directed_entry(line_b, 1'b0, 1'b1, 1'b0);
    d_data[a] = on_line_data(line_b);
    d_data[a].tokens = 5'd3;
    d_data[a].prio = 1'b1;
    d_data[a].fdest = stop_id_t'(c);
    d_data[a].dest = stop_id_t'(b);
    send(a, SubData, sent);
    wait_until(sent + hops(a, b) + 1);
    if (!(take_data[b].valid && !take_data[b].copy && take_data[b].prio
          && take_data[b].tokens == 5'd3 && take_data[b].idx == 4'd9)) begin
      fail("directed P take missing");
    end
    settle();
    d_view[b][9] = '0;

    // A reader takes its own data-and-one-token answer whole, and a writer
    // without P lets the same message become a return at its fdest
    for (int writer = 0; writer < 2; writer++) begin
      d_view[b][3] = directed_entry(line_b, 1'b0, 1'b1, 1'b0);
      if (writer != 0) d_view[b][3].kind = REQ_GETM;
      d_room[first_agent_after(b)] = 1'b1;
      d_data[a] = on_line_data(line_b);
      d_data[a].tokens = 5'd1;
      d_data[a].prio = 1'b0;
      d_data[a].dirty = 1'b0;
      d_data[a].store_pending = 1'b0;
      d_data[a].fdest = stop_id_t'(b);
      d_data[a].dest = stop_id_t'(b);
      send(a, SubData, sent);
      wait_until(sent + hops(a, b));
      if (ev[b].ret != (writer != 0)) fail("own answer made a return against the take rules");
      at_negedge();
      if (writer == 0) begin
        if (!(take_data[b].valid && !take_data[b].copy && take_data[b].tokens == 5'd1
              && take_data[b].idx == 4'd3)) begin
          fail("reader did not take its own answer whole");
        end
      end else if (take_data[b].valid) begin
        fail("writer without P took an answer without P");
      end
      settle();
      d_view[b][3] = '0;
      d_room[first_agent_after(b)] = 1'b0;
    end

    // A requestor takes from the cycle its request is injected, that cycle
    // included: a P victim on its way home meets a reader whose GETS goes out
    // in the arrival cycle, and in the second round one cycle after it
    begin
      int         sender;
      int         taker;
      int         home_stop;
      int         arrive;
      line_addr_t line_c;
      sender = first;
      taker = first_agent_after(sender);
      home_stop = down(taker);
      while (!is_mem(home_stop)) home_stop = down(home_stop);
      line_c = make_line(int'(CFG.MEM_STOP_ID[1]) == home_stop);
      for (int late = 0; late < 2; late++) begin
        d_view[taker][7] = directed_entry(line_c, 1'b0, 1'b1, 1'b0);
        d_view[taker][7].outstanding = 1'b0;
        d_req[taker] = on_line_req(line_c);
        d_data[sender] = on_line_data(line_c);
        d_data[sender].tokens = 5'd16;
        d_data[sender].prio = 1'b1;
        d_data[sender].dest = stop_id_t'(home_stop);
        d_data[sender].fdest = stop_id_t'(home_stop);
        d_valid[sender][SubData] = 1'b1;
        // The victim goes in next cycle; the request offer starts so that it
        // goes in when the victim arrives, or one cycle later
        arrive = cycle + 1 + hops(sender, taker);
        wait_until(arrive - 1 + late);
        d_valid[taker][SubReq] = 1'b1;
        wait_until(arrive);
        if (req_ready[taker] != (late == 0)) fail("request not injected in the planned cycle");
        at_negedge();
        if (late == 0) begin
          if (!(take_data[taker].valid && take_data[taker].prio
                && take_data[taker].tokens == 5'd16 && take_data[taker].idx == 4'd7)) begin
            fail("victim not taken in the injection cycle");
          end
        end else if (take_data[taker].valid) begin
          fail("victim taken before the request was injected");
        end
        settle();
        d_view[taker][7] = '0;
      end
    end

    // A P-carrying data message reaching its fdest untaken is an error
    d_data[a] = on_line_data(line_b);
    d_data[a].tokens = 5'd3;
    d_data[a].prio = 1'b1;
    d_data[a].fdest = stop_id_t'(b);
    d_data[a].dest = stop_id_t'(b);
    send(a, SubData, sent);
    wait_until(sent + hops(a, b));
    at_negedge();
    if (!error_is(b, ERR_PRIO_RETURN, line_b)) fail("directed P-return error missing");
    if (link_data[b].valid) fail("P-return message not removed");
    settle();

    // A P-carrying victim heading home passes agents with room and leaves at home
    for (int s = 0; s < stops; s++) d_room[s] = !is_mem(s);
    d_data[a] = on_line_data(line_a);
    d_data[a].tokens = 5'd16;
    d_data[a].prio = 1'b1;
    d_data[a].dest = stop_id_t'(mem);
    d_data[a].fdest = stop_id_t'(mem);
    d_valid[a][SubData] = 1'b1;
    begin
      bit removed;
      removed = 0;
      repeat (2 * N) begin
        at_negedge();
        for (int s = 0; s < stops; s++) begin
          if (!is_mem(s) && ret[s].valid) fail("P-carrying return went into a return buffer");
        end
        if (mem_data_removed[mem].valid && mem_data_removed[mem].prio) removed = 1;
      end
      if (!removed) fail("P-carrying return did not reach its home");
    end
    settle();

    // Token and data returns reaching one stop in the same cycle: only the data
    // one goes into the buffer, the token one goes on
    for (int s = 0; s < stops; s++) d_room[s] = 1'b0;
    d_room[b] = 1'b1;
    d_tok[a] = on_line_tok(line_a);
    d_tok[a].dest = line_home(CFG, line_a);
    d_tok[a].fdest = stop_id_t'(a);
    d_data[a] = on_line_data(line_a);
    d_data[a].prio = 1'b0;
    d_data[a].tokens = 5'd2;
    d_data[a].dest = line_home(CFG, line_a);
    d_data[a].fdest = stop_id_t'(a);
    d_valid[a][SubTok] = 1'b1;
    d_valid[a][SubData] = 1'b1;
    at_negedge();
    if (!(tok_ready[a] && data_ready[a])) fail("directed pair not injected together");
    sent = cycle;
    wait_until(sent + hops(a, b));
    if (!(ret[b].valid && ret[b].tokens == 5'd2 && ret[b].addr == line_a)) begin
      fail("data return not preferred for the buffer");
    end
    at_negedge();
    if (!(link_tok[b].valid && !link_data[b].valid)) fail("return pair not split as expected");
    settle();
    d_room[b] = 1'b0;

    // Malformed messages from a memory stop are removed by the first agent
    for (int kind = 0; kind < 3; kind++) begin
      d_tok[mem] = on_line_tok(line_a);
      case (kind)
        0: d_tok[mem].tokens = '0;
        1: d_tok[mem].tokens = 5'd20;
        default: d_tok[mem].prio = 1'b1;
      endcase
      send(mem, SubTok, sent);
      wait_until(sent + hops(mem, first));
      at_negedge();
      if (!error_is(first, (kind == 2) ? ERR_PRIO_ON_TOKEN_RING : ERR_TOKEN_COUNT, line_a)) begin
        fail($sformatf("malformed token message %0d not reported", kind));
      end
      if (link_tok[first].valid) fail("malformed token message not removed");
      settle();
    end
    d_data[mem] = on_line_data(line_b);
    d_data[mem].tokens = 5'd31;
    send(mem, SubData, sent);
    wait_until(sent + hops(mem, first));
    at_negedge();
    if (!error_is(first, ERR_TOKEN_COUNT, line_b)) fail("malformed data message not reported");
    settle();

    // A data message with count 0 is malformed with or without P, because the
    // count includes P
    for (int with_prio = 0; with_prio < 2; with_prio++) begin
      d_data[mem] = on_line_data(line_b);
      d_data[mem].tokens = '0;
      d_data[mem].prio = with_prio[0];
      d_data[mem].dest = stop_id_t'(first_agent_after(first));
      d_data[mem].fdest = stop_id_t'(first_agent_after(first));
      send(mem, SubData, sent);
      wait_until(sent + hops(mem, first));
      at_negedge();
      if (!error_is(first, ERR_TOKEN_COUNT, line_b)) begin
        fail($sformatf("data message with count 0 and P %0d not reported", with_prio));
      end
      if (link_data[first].valid) fail("data message with count 0 not removed");
      settle();
    end

    // P at its fdest is an error even when its dest names the home memory stop
    d_data[a] = on_line_data(line_b);
    d_data[a].tokens = 5'd4;
    d_data[a].prio = 1'b1;
    d_data[a].dest = line_home(CFG, line_b);
    d_data[a].fdest = stop_id_t'(b);
    send(a, SubData, sent);
    wait_until(sent + hops(a, b));
    at_negedge();
    if (!error_is(b, ERR_PRIO_RETURN, line_b)) fail("P at its fdest with a home dest not reported");
    if (link_data[b].valid) fail("P at its fdest with a home dest not removed");
    settle();

    // Both subrings malformed in one cycle: both removed and both kinds reported
    // together, with the address of the data message's lower kind
    d_tok[mem] = on_line_tok(line_a);
    d_tok[mem].prio = 1'b1;
    d_data[mem] = on_line_data(line_b);
    d_data[mem].tokens = 5'd25;
    d_valid[mem][SubTok] = 1'b1;
    d_valid[mem][SubData] = 1'b1;
    at_negedge();
    sent = cycle;
    if (!(tok_ready[mem] && data_ready[mem])) fail("malformed pair not injected together");
    wait_until(sent + hops(mem, first));
    at_negedge();
    if (!(err[first].kinds == (error_bit(ERR_PRIO_ON_TOKEN_RING) | error_bit(ERR_TOKEN_COUNT))
          && err[first].addr == line_b)) begin
      fail("double error not reported as one event of both kinds");
    end
    if (link_tok[first].valid || link_data[first].valid) fail("double error not removed");
    at_negedge();
    if (err[first].kinds != '0) fail("double error reported twice");
    settle();

    // Two errors of one kind take the token message's address
    d_tok[mem] = on_line_tok(line_a);
    d_tok[mem].tokens = '0;
    d_data[mem] = on_line_data(line_b);
    d_data[mem].tokens = '0;
    d_valid[mem][SubTok] = 1'b1;
    d_valid[mem][SubData] = 1'b1;
    at_negedge();
    sent = cycle;
    if (!(tok_ready[mem] && data_ready[mem])) fail("malformed pair of one kind not injected together");
    wait_until(sent + hops(mem, first));
    at_negedge();
    if (!error_is(first, ERR_TOKEN_COUNT, line_a)) fail("double error of one kind not at the token address");
    if (link_tok[first].valid || link_data[first].valid) fail("double error of one kind not removed");
    settle();

    // Local order: a request for a line that has just passed waits until the
    // line has left the four snoop stages; another line goes at the first free slot
    for (int other = 0; other < 2; other++) begin
      int ready_at;
      int passed_at;
      d_req[a] = on_line_req((other != 0) ? line_a : line_b);
      d_valid[a][SubReq] = 1'b1;
      sent = -1;
      while (sent < 0) begin
        at_negedge();
        if (req_ready[a]) sent = cycle;
      end
      passed_at = sent + hops(a, b);
      // An offer left at this falling edge is seen from the next cycle on
      wait_cycles(hops(a, b) - 1);
      d_req[b] = on_line_req(line_b);
      d_valid[b][SubReq] = 1'b1;
      ready_at = -1;
      repeat (2 * N) begin
        at_negedge();
        if (req_ready[b] && ready_at < 0) ready_at = cycle;
      end
      if (ready_at != passed_at + ((other != 0) ? 1 : SnoopStages)) begin
        fail($sformatf(
             "request for %s injected at %0d, line passed at %0d",
             (other != 0) ? "another line" : "the busy line",
             ready_at,
             passed_at
             ));
      end
      settle();
    end
    hit("directed done");
  endtask

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  initial begin
    int    seed;
    int    stagger_stop;
    int    stagger_cycles;
    string what;

    done_o = 1'b0;
    errors = 0;
    running = 0;
    counting = 0;
    was_out_of_reset = 0;
    full_load = 0;
    keep_offering = 1;
    keep_offers = 0;
    force_room = 0;
    auto_drive = 0;
    p_busy_extra = 0;
    p_reserve_req = 0;
    quiet_stop = -1;
    pool_size = 0;
    d_rst_n = '0;
    for (int k = 0; k < 3; k++) begin
      worst_wait[k] = 0;
      worst_wait_stop[k] = 0;
      injected_count[k] = 0;
      removed_count[k] = 0;
    end
    tok_injected = 0;
    tok_removed  = 0;
    for (int s = 0; s < stops; s++) begin
      model_reset(s);
      active_at[s] = 0;
      reserved_run[s] = 0;
      for (int k = 0; k < 3; k++) offer_start[s][k] = 0;
      busy0_seen[s] = '0;
    end
    clear_directed();

    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("ring=%s", ring_name)) ring_name = "small";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    selected = (ring_name == NAME);
    rng = 64'h9e37_79b9_7f4a_7c15 ^ (64'(seed) << 17) ^ 64'(NAME.len());
    busy_rng = rng ^ 64'h0123_4567_89ab_cdef;
    if (!selected) begin
      done_o = 1'b1;
    end else begin
      running = 1;
      wait_cycles(2);

      case (test_name)
        "directed": begin
          run_directed();
        end

        "random", "busy", "reset": begin
          new_pool((test_name == "busy") ? 3 : 12);
          p_req = 40;
          p_tok = 40;
          p_data = 40;
          p_room = 50;
          p_reserve = 15;
          p_reserve_req = 5;
          p_view = 30;
          p_mem = 20;
          p_bad = 10;
          p_busy_extra = (test_name == "busy") ? 20 : 5;
          auto_drive = 1;
          reset_ring(3);
          set_active_times(2, 3 * N);
          for (int round = 0; round < ((test_name == "reset") ? 6 : 1); round++) begin
            if (round > 0) begin
              // Whole ring reset in mid-traffic, with offers held through it
              reset_ring(1 + rand_below(6), 1'b1);
              set_active_times(2, 2 * N);
            end
            wait_cycles((test_name == "reset") ? 1500 + rand_below(1000) : 12000);
          end
          drain(40 * N);
        end

        "stagger": begin
          // The stop after stop 0 leaves reset late and drops the first mark
          new_pool(12);
          p_req = 30;
          p_tok = 30;
          p_data = 30;
          p_room = 50;
          p_view = 30;
          p_mem = 10;
          p_bad = 5;
          auto_drive = 1;
          for (int round = 0; round < 3; round++) begin
            stagger_stop = down(0);
            stagger_cycles = 1 + rand_below(2 * N);
            keep_offers = 0;
            d_rst_n = '0;
            wait_cycles(4);
            for (int s = 0; s < stops; s++) d_rst_n[s] = (s != stagger_stop);
            wait_cycles(stagger_cycles);
            d_rst_n[stagger_stop] = 1'b1;
            wait_cycles(1);
            set_active_times(2, 2 * N);
            wait_cycles(3 * N);
            for (int s = 0; s < stops; s++) begin
              if (!is_mem(
                      s
                  ) && !(m_aligned[s][SubReq] && m_aligned[s][SubTok] &&
                         m_aligned[s][SubData])) begin
                fail($sformatf("stop %0d not aligned after a staggered reset", s));
              end
            end
            wait_cycles(1500);
          end
          drain(40 * N);
        end

        "full_load": begin
          new_pool(4);
          full_load = 1;
          p_reserve_req = 20;
          for (int s = stops - 1; s >= 0; s--) begin
            if (!is_mem(s)) quiet_stop = s;
          end
          p_req = 100;
          p_tok = 100;
          p_data = 100;
          p_room = 0;
          p_view = 0;
          p_mem = 100;
          p_bad = 0;
          for (int s = 0; s < stops; s++) begin
            own_line[s] = make_line(s[0]);
            for (int k = 0; k < 4; k++) req_line[s][k] = make_line(k[0]);
            if (!is_mem(s)) d_view[s][s%M] = directed_entry(own_line[s], 1'b1, 1'b0, 1'b0);
          end
          auto_drive = 1;
          reset_ring(3);
          set_active_times(2, 1);
          // Offers are made before the stops are aligned, so the first waits are
          // not the bound; measure only once every stop is running
          wait_cycles(5 * N);
          for (int k = 0; k < 3; k++) worst_wait[k] = 0;
          wait_cycles(4000);
          for (int k = 0; k < 3; k++) begin
            $display("[%s] full load, %s: worst wait %0d cycles (stop %0d), bound %0d", NAME,
                     (k == 0) ? "requests" : (k == 1) ? "tokens" : "data", worst_wait[k],
                     worst_wait_stop[k], Bound);
            if (worst_wait[k] > Bound) begin
              fail($sformatf("subring %0d waited %0d cycles, bound %0d", k, worst_wait[k], Bound));
            end
          end
          drain(40 * N);
        end

        default: begin
          fail({"unknown test ", test_name});
        end
      endcase

      // Each test must have exercised what it claims
      begin
        string need[$];
        case (test_name)
          "directed":
          need = '{
              "directed request revolution",
              "token take",
              "data copy",
              "data take_prio",
              "reader takes own answer",
              "writer leaves answer without P",
              "take in injection cycle",
              "no take before injection",
              "data made return",
              "data return removed",
              "token return lost arbitration",
              "P return passed",
              "P return removed at home",
              "data error ERR_PRIO_RETURN",
              "token error ERR_TOKEN_COUNT",
              "token error ERR_PRIO_ON_TOKEN_RING",
              "data error ERR_TOKEN_COUNT",
              "two errors",
              "two errors of one kind",
              "two errors of two kinds",
              "request held by busy line",
              "request held with a free slot",
              "offer before alignment",
              "mark placed",
              "directed done"
          };
          "random", "busy", "reset":
          need = '{
              "data line a cycle late",
              "request back",
              "request snooped",
              "request held by busy line",
              "token take",
              "data take_all",
              "data take_prio",
              "data copy",
              "token made return",
              "data made return",
              "token return removed",
              "data return removed",
              "return without room",
              "token error ERR_TOKEN_COUNT",
              "token error ERR_PRIO_ON_TOKEN_RING",
              "data error ERR_TOKEN_COUNT",
              "data error ERR_PRIO_RETURN",
              "P return passed",
              "want set",
              "want set ahead of an answer",
              "request slot reserved",
              "reserved request slot came back",
              "filled own wanted slot",
              "skipped a wanted slot",
              "mark placed",
              "no copy from a return",
              "store-pending copy after a recorded store",
              "no store-pending copy without a recorded store",
              "reader takes own answer",
              "writer leaves answer without P",
              "take in injection cycle"
          };
          "stagger":
          need = '{"mark placed", "mark placed again", "request back", "token take", "data copy"};
          "full_load":
          need = '{
              "request back",
              "token take",
              "data take_all",
              "want set",
              "request slot reserved",
              "reserved request slot came back",
              "filled own wanted slot",
              "skipped a wanted slot"
          };
          default: need.delete();
        endcase
        foreach (need[i]) begin
          if (seen(need[i]) == 0) fail({"never exercised: ", need[i]});
        end
        what = "";
        foreach (cov[name]) what = {what, $sformatf(" %s=%0d", name, cov[name])};
        $display("[%s] %s coverage:%s", NAME, test_name, what);
        $display("[%s] messages injected %0d/%0d/%0d", NAME, injected_count[0], injected_count[1],
                 injected_count[2]);
      end
      running = 0;
      done_o  = 1'b1;
    end
  end

endmodule
