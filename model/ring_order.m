-- RING-ORDER for one line: three agents, one memory stop, four tokens

-- We move every message one hop per tick, all subrings in lockstep, so a
-- request never overtakes a response and vice versa. Slot contention from
-- other lines is the nondeterministic choice of which stops inject in a tick.
-- Agent actions, the L1 access and the memory latency are separate rules that
-- can fire between any two ticks. A data copy is current or stale, which is
-- all a load check needs of its version number.

const
  AGENTS : 3;
  STOPS : 4;
  MEM : 3;
  TOKENS : 4;
  QDEPTH : 4;
  MASKS : 8;

  -- 0 is the full model; 2 to 5 replay the cases of the second review,
  -- 6 a victim that passes a stop in the cycle the stop sends its request,
  -- 7 a writer that passes a queued reads-only hand-on (four agents) and 8
  -- a read that passes a queued victim with P
  SCENARIO : 0;

  -- agent actions in one run of the full model, 0 for no limit, and the
  -- number of start states it begins from
  OPS : 3;
  STARTS : 10;

  -- tokens a reads-only hand-on keeps (P and one more)
  HANDON_KEEP : 2;

  -- amendments of the second review
  FIX_A1 : true;
  FIX_A2 : true;
  FIX_A3 : true;
  FIX_A4 : true;

  -- rules the model forced
  FIX_INJECT_TAKE : true;
  FIX_REQ_BEHIND_DATA : true;
  FIX_WRITER_TAKES_P : true;
  FIX_MERGE_DATA_ONLY : true;
  FIX_HANDON_SPEND : true;
  FIX_TURN_PRIO : true;
  FIX_COPY_RECORDED : true;

type
  stop_t : 0..STOPS-1;
  agent_t : 0..AGENTS-1;
  count_t : 0..TOKENS;
  kind_t : enum { GETS, GETM, COLLECT };
  sub_t : enum { TOK, DATA };
  cls_t : enum { ANSWER, HANDON, HOME };
  mshr_state_t : enum { IDLE, ALLOC, OUT, DONE, SPENT };
  qidx_t : 0..QDEPTH-1;
  qcount_t : 0..QDEPTH;
  mask_t : 0..MASKS-1;
  action_t : enum { LOAD, STORE, EVICT };

  req_t : record
    valid : boolean;
    kind : kind_t;
    src : stop_t;
  end;

  msg_t : record
    valid : boolean;
    count : count_t;
    prio : boolean;
    dirty : boolean;
    spend : boolean;
    fdest : stop_t;
    dest : stop_t;
    current : boolean;
  end;

  entry_t : record
    msg : msg_t;
    sub : sub_t;
    cls : cls_t;
    ready : boolean;
  end;

  queue_t : record
    n : qcount_t;
    e : array [qidx_t] of entry_t;
  end;

  line_t : record
    tokens : count_t;
    prio : boolean;
    dirty : boolean;
    current : boolean;
    leaving : boolean;
  end;

  mshr_t : record
    state : mshr_state_t;
    kind : kind_t;
    tokens : count_t;
    prio : boolean;
    dirty : boolean;
    data : boolean;
    current : boolean;
    back : boolean;
    recorded : boolean;
    fdest : stop_t;
    spend : boolean;
  end;

  buffer_t : record
    valid : boolean;
    sub : sub_t;
    msg : msg_t;
  end;

var
  reqring : array [stop_t] of req_t;
  tokring : array [stop_t] of msg_t;
  dataring : array [stop_t] of msg_t;
  queue : array [stop_t] of queue_t;
  line : array [agent_t] of line_t;
  mshr : array [agent_t] of mshr_t;
  rbuf : array [agent_t] of buffer_t;
  memall : boolean;
  memcurrent : boolean;
  used : array [agent_t] of boolean;
  ops : 0..OPS;

-- Helpers

function next(p : stop_t) : stop_t;
begin
  return (p + 1) % STOPS;
end;

function dist(a : stop_t; b : stop_t) : 0..STOPS-1;
begin
  return (b + STOPS - a) % STOPS;
end;

function further(p : stop_t; a : stop_t; b : stop_t) : stop_t;
begin
  if dist(p, b) > dist(p, a) then
    return b;
  end;
  return a;
end;

function bit(m : mask_t; i : agent_t) : boolean;
var
  x : mask_t;
begin
  x := m;
  for j : 1..AGENTS-1 do
    if j <= i then
      x := x / 2;
    end;
  end;
  return x % 2 = 1;
end;

function empty_msg() : msg_t;
var
  m : msg_t;
begin
  undefine m;
  m.valid := false;
  return m;
end;

function tok_msg(c : count_t; sp : boolean; f : stop_t; d : stop_t) : msg_t;
var
  m : msg_t;
begin
  undefine m;
  m.valid := true;
  m.count := c;
  m.prio := false;
  m.spend := sp;
  m.fdest := f;
  m.dest := d;
  return m;
end;

function data_msg(c : count_t; pr : boolean; dt : boolean; sp : boolean;
                  f : stop_t; d : stop_t; cur : boolean) : msg_t;
var
  m : msg_t;
begin
  m.valid := true;
  m.count := c;
  m.prio := pr;
  m.dirty := dt;
  m.spend := sp;
  m.fdest := f;
  m.dest := d;
  m.current := cur;
  return m;
end;

function holding(a : agent_t) : boolean;
begin
  return mshr[a].state = OUT | mshr[a].state = DONE;
end;

function tokens_outside(a : agent_t) : 0..TOKENS * 40;
var
  s : 0..TOKENS * 40;
begin
  s := 0;
  for p : stop_t do
    if tokring[p].valid then s := s + tokring[p].count; end;
    if dataring[p].valid then s := s + dataring[p].count; end;
    for i : qidx_t do
      if i < queue[p].n then s := s + queue[p].e[i].msg.count; end;
    end;
  end;
  for b : agent_t do
    if rbuf[b].valid then s := s + rbuf[b].msg.count; end;
    if b != a then
      s := s + line[b].tokens;
      if holding(b) then
        s := s + mshr[b].tokens;
      end;
    end;
  end;
  if memall then s := s + TOKENS; end;
  return s;
end;

function data_queued(p : stop_t) : boolean;
begin
  for i : qidx_t do
    if i < queue[p].n then
      if queue[p].e[i].sub = DATA then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure clear_line(a : agent_t);
begin
  undefine line[a];
  line[a].tokens := 0;
  line[a].prio := false;
  line[a].leaving := false;
end;

procedure clear_mshr(a : agent_t);
begin
  undefine mshr[a];
  mshr[a].state := IDLE;
end;

procedure push(p : stop_t; m : msg_t; s : sub_t; c : cls_t; r : boolean);
begin
  if m.count = 0 & !m.prio then
    error "message without tokens";
  end;
  if s = TOK & m.prio then
    error "priority token on the token subring";
  end;
  if queue[p].n = QDEPTH then
    error "outbound queue overflow";
  end;
  queue[p].e[queue[p].n].msg := m;
  queue[p].e[queue[p].n].sub := s;
  queue[p].e[queue[p].n].cls := c;
  queue[p].e[queue[p].n].ready := r;
  queue[p].n := queue[p].n + 1;
end;

procedure pop(p : stop_t);
begin
  for i : qidx_t do
    if i + 1 < queue[p].n then
      queue[p].e[i] := queue[p].e[i + 1];
    end;
  end;
  undefine queue[p].e[queue[p].n - 1];
  queue[p].n := queue[p].n - 1;
end;

-- Outstanding requestors record the source of every request that passes
procedure add_record(a : agent_t; s : stop_t; writer : boolean);
begin
  if s != a & s != MEM then
    if mshr[a].recorded then
      mshr[a].fdest := further(a, mshr[a].fdest, s);
    else
      mshr[a].recorded := true;
      mshr[a].fdest := s;
      mshr[a].spend := false;
    end;
    if writer then
      mshr[a].spend := true;
    end;
  end;
end;

procedure drop_records(a : agent_t);
begin
  mshr[a].recorded := false;
  undefine mshr[a].fdest;
  mshr[a].spend := false;
end;

-- Take rule 4: merge dest, fdest and store-pending of a whole message; a
-- dest or fdest naming the memory stop is no requestor
procedure merge_record(a : agent_t; m : msg_t);
begin
  add_record(a, m.dest, false);
  add_record(a, m.fdest, false);
  if m.spend & mshr[a].recorded then
    mshr[a].spend := true;
  end;
end;

procedure take_whole(a : agent_t; m : msg_t; s : sub_t);
begin
  if mshr[a].tokens + m.count > TOKENS then
    error "merge above all tokens";
  end;
  mshr[a].tokens := mshr[a].tokens + m.count;
  if m.prio then
    mshr[a].prio := true;
    mshr[a].dirty := m.dirty;
  elsif !mshr[a].prio then
    mshr[a].dirty := false;
  end;
  if s = DATA then
    mshr[a].data := true;
    mshr[a].current := m.current;
  end;
  if s = DATA | !FIX_MERGE_DATA_ONLY then
    merge_record(a, m);
  end;
end;

procedure check_complete(a : agent_t);
begin
  if mshr[a].state = OUT then
    switch mshr[a].kind
    case GETS:
      if mshr[a].data & mshr[a].tokens >= 1 then mshr[a].state := DONE; end;
    case GETM:
      if mshr[a].data & mshr[a].tokens = TOKENS then mshr[a].state := DONE; end;
    case COLLECT:
      if mshr[a].tokens = TOKENS then mshr[a].state := DONE; end;
    end;
  end;
end;

-- Take rule 2: a writer without P passes on every token it holds once it
-- has recorded a store
procedure passive_forward(a : agent_t);
begin
  if mshr[a].state = OUT & mshr[a].kind != GETS & !mshr[a].prio &
     mshr[a].recorded & mshr[a].spend & mshr[a].tokens > 0 then
    cover "a writer without P forwards its tokens" true;
    push(a, tok_msg(mshr[a].tokens, true, mshr[a].fdest, mshr[a].fdest),
         TOK, ANSWER, true);
    mshr[a].tokens := 0;
    mshr[a].data := false;
    undefine mshr[a].current;
  end;
end;

-- A queued P-carrying answer collects the requests that pass its sender, and
-- a reads-only hand-on the readers when there is none. A writer marks every
-- queued hand-on store-pending. Victims and returns with P are not answers
-- until they are turned round.
function extend_queued(p : stop_t; s : stop_t; k : kind_t) : boolean;
var
  done : boolean;
begin
  done := false;
  for i : qidx_t do
    if FIX_HANDON_SPEND & k != GETS & i < queue[p].n then
      if queue[p].e[i].cls = HANDON then
        cover "a writer marks a queued hand-on store-pending" true;
        queue[p].e[i].msg.spend := true;
      end;
    end;
  end;
  for i : qidx_t do
    if !done & i < queue[p].n then
      if FIX_A1 & queue[p].e[i].msg.prio &
         (queue[p].e[i].cls != HOME | !FIX_TURN_PRIO) then
        cover "a queued P message is extended" true;
        queue[p].e[i].msg.fdest := further(p, queue[p].e[i].msg.fdest, s);
        if k != GETS then
          queue[p].e[i].msg.spend := true;
        end;
        done := true;
      end;
    end;
  end;
  for i : qidx_t do
    if !done & i < queue[p].n then
      if FIX_A3 & k = GETS & queue[p].e[i].cls = HANDON then
        cover "a queued hand-on is extended" true;
        queue[p].e[i].msg.fdest := further(p, queue[p].e[i].msg.fdest, s);
        queue[p].e[i].msg.dest := queue[p].e[i].msg.fdest;
        done := true;
      end;
    end;
  end;
  return done;
end;

-- Holder answers from the victim, the return buffer and the cache
procedure answer(a : agent_t; s : stop_t; k : kind_t);
var
  m : msg_t;
begin
  -- unsent victims and queued returns
  for i : qidx_t do
    if i < queue[a].n then
      if queue[a].e[i].cls = HOME &
         (k != GETS | queue[a].e[i].msg.prio) then
        cover "a queued victim or return is turned round" true;
        queue[a].e[i].msg.dest := s;
        queue[a].e[i].msg.fdest := s;
        queue[a].e[i].msg.spend := (k != GETS);
        queue[a].e[i].cls := ANSWER;
      end;
    end;
  end;

  -- buffered return
  if rbuf[a].valid & k != GETS then
    m := rbuf[a].msg;
    m.dest := s;
    m.fdest := s;
    m.spend := true;
    push(a, m, rbuf[a].sub, ANSWER, true);
    undefine rbuf[a];
    rbuf[a].valid := false;
  end;

  -- cache
  if line[a].tokens >= 1 then
    if line[a].leaving then
      push(a, data_msg(line[a].tokens, true, line[a].dirty, k != GETS, s, s,
                       line[a].current), DATA, ANSWER, true);
      clear_line(a);
      clear_mshr(a);
    elsif line[a].prio then
      if k = GETS & line[a].tokens >= 2 then
        push(a, data_msg(1, false, false, false, s, s, line[a].current),
             DATA, ANSWER, true);
        line[a].tokens := line[a].tokens - 1;
      else
        push(a, data_msg(line[a].tokens, true, line[a].dirty, k != GETS, s, s,
                         line[a].current), DATA, ANSWER, true);
        clear_line(a);
      end;
    elsif k != GETS then
      push(a, tok_msg(line[a].tokens, true, s, s), TOK, ANSWER, true);
      clear_line(a);
    end;
  end;
end;

-- Memory stop: all or none, answer after a latency
procedure mem_snoop(s : stop_t; k : kind_t);
begin
  if !extend_queued(MEM, s, k) & memall then
    push(MEM, data_msg(TOKENS, true, false, k != GETS, s, s, memcurrent),
         DATA, ANSWER, false);
    memall := false;
  end;
end;

procedure mem_arrive(var m : msg_t);
begin
  if m.valid & m.dest = MEM & m.count = TOKENS then
    if !m.prio then
      error "all tokens without P";
    end;
    if memall then
      error "return to a memory that holds the line";
    end;
    if m.dirty then
      memcurrent := m.current;
    elsif !memcurrent then
      error "clean return to stale memory";
    end;
    memall := true;
    m := empty_msg();
  end;
end;

-- Take rules and returns for one arriving token or data message at an agent
-- whose requestor state was latched at the start of the cycle
procedure agent_decide(a : agent_t; m : msg_t; s : sub_t; requestor : boolean;
                       var whole : boolean; var copy : boolean);
begin
  whole := false;
  copy := false;
  if m.valid & requestor then
    if mshr[a].prio then
      whole := true;
    elsif mshr[a].kind != GETS then
      whole := !FIX_WRITER_TAKES_P | m.prio;
    elsif s = DATA & (m.prio | (m.dest = a & m.fdest = a)) then
      whole := true;
    elsif s = DATA & m.count >= 2 & mshr[a].back & !mshr[a].data &
          m.dest != MEM &
          (!m.spend | (FIX_COPY_RECORDED & mshr[a].recorded & mshr[a].spend)) then
      copy := true;
    end;
  end;
end;

procedure agent_pass(a : agent_t; var m : msg_t; s : sub_t; room : boolean);
begin
  if m.valid then
    if m.dest = MEM then
      if room & !rbuf[a].valid & (!m.prio | !FIX_A2) then
        rbuf[a].valid := true;
        rbuf[a].sub := s;
        rbuf[a].msg := m;
        m := empty_msg();
      end;
    elsif m.fdest = a then
      if m.prio then
        error "P-carrying message reaches fdest untaken";
      end;
      m.dest := MEM;
      m.fdest := MEM;
      m.spend := false;
    end;
  end;
end;

-- Return buffer lookup, made in a cycle with no request
procedure lookup(a : agent_t);
var
  m : msg_t;
begin
  m := rbuf[a].msg;
  if holding(a) & mshr[a].prio then
    take_whole(a, m, rbuf[a].sub);
  elsif !holding(a) & line[a].tokens >= 1 & !line[a].leaving then
    cover "a holder absorbs a return" true;
    line[a].tokens := line[a].tokens + m.count;
    if m.prio then
      line[a].prio := true;
      line[a].dirty := m.dirty;
    end;
  else
    push(a, m, rbuf[a].sub, HOME, true);
  end;
  undefine rbuf[a];
  rbuf[a].valid := false;
end;

-- Invariant helpers

function total_tokens() : 0..TOKENS * 40;
var
  s : 0..TOKENS * 40;
begin
  s := tokens_outside(0) + line[0].tokens;
  if holding(0) then
    s := s + mshr[0].tokens;
  end;
  return s;
end;

function prio_count() : 0..40;
var
  s : 0..40;
begin
  s := 0;
  for p : stop_t do
    if tokring[p].valid & tokring[p].prio then s := s + 1; end;
    if dataring[p].valid & dataring[p].prio then s := s + 1; end;
    for i : qidx_t do
      if i < queue[p].n then
        if queue[p].e[i].msg.prio then s := s + 1; end;
      end;
    end;
  end;
  for a : agent_t do
    if rbuf[a].valid & rbuf[a].msg.prio then s := s + 1; end;
    if line[a].prio then s := s + 1; end;
    if holding(a) then
      if mshr[a].prio then s := s + 1; end;
    end;
  end;
  if memall then s := s + 1; end;
  return s;
end;

function tokens_off_memory() : 0..TOKENS * 40;
begin
  return total_tokens() - (memall ? TOKENS : 0);
end;

function quiet() : boolean;
begin
  for p : stop_t do
    if reqring[p].valid | tokring[p].valid | dataring[p].valid |
       queue[p].n > 0 then
      return false;
    end;
  end;
  for a : agent_t do
    if rbuf[a].valid | mshr[a].state != IDLE then
      return false;
    end;
  end;
  return true;
end;

-- Ring tick

-- a stop may inject only what it has
function mask_ok(m : mask_t) : boolean;
begin
  for p : agent_t do
    if bit(m, p) then
      if queue[p].n = 0 then
        return false;
      elsif !queue[p].e[0].ready then
        return false;
      end;
    end;
  end;
  return true;
end;

ruleset mask : mask_t do
  rule "tick"
    mask_ok(mask) &
    ((exists p : stop_t do
        reqring[p].valid | tokring[p].valid | dataring[p].valid
      endexists) |
     (queue[MEM].n > 0 & queue[MEM].e[0].ready) |
     (exists a : agent_t do rbuf[a].valid endexists) |
     (exists a : agent_t do mshr[a].state = ALLOC endexists) | mask != 0)
  ==>
  var
    nreq : array [stop_t] of req_t;
    ntok : array [stop_t] of msg_t;
    ndata : array [stop_t] of msg_t;
    tm : msg_t;
    dm : msg_t;
    rq : req_t;
    room : boolean;
    requestor : boolean;
    rec : boolean;
    twhole : boolean;
    tcopy : boolean;
    dwhole : boolean;
    dcopy : boolean;
    inj : boolean;
    q : stop_t;
  begin
    for p : stop_t do
      undefine nreq[p];
      nreq[p].valid := false;
      ntok[p] := empty_msg();
      ndata[p] := empty_msg();
    end;

    for p : stop_t do
      q := next(p);
      rq := reqring[p];
      tm := tokring[p];
      dm := dataring[p];

      if p = MEM then
        -- memory stop
        if rq.valid then
          mem_snoop(rq.src, rq.kind);
          nreq[q] := rq;
        end;
        mem_arrive(tm);
        mem_arrive(dm);
        ntok[q] := tm;
        ndata[q] := dm;
      else
        room := !rbuf[p].valid;
        requestor := mshr[p].state = OUT | mshr[p].state = DONE;
        rec := false;

        -- request: forward, then snoop with this cycle's state
        if rq.valid then
          if rq.src = p then
            if mshr[p].state = SPENT then
              clear_mshr(p);
            elsif requestor then
              mshr[p].back := true;
            end;
          else
            nreq[q] := rq;
            if !extend_queued(p, rq.src, rq.kind) then
              if requestor then
                rec := true;
              else
                answer(p, rq.src, rq.kind);
              end;
            end;
          end;
        end;

        -- local request injection
        inj := mshr[p].state = ALLOC & !nreq[q].valid;
        if inj & FIX_REQ_BEHIND_DATA & data_queued(p) then
          inj := false;
        end;
        if inj then
          nreq[q].valid := true;
          nreq[q].kind := mshr[p].kind;
          nreq[q].src := p;
          mshr[p].state := OUT;
          mshr[p].tokens := line[p].tokens;
          mshr[p].prio := line[p].prio;
          mshr[p].data := line[p].tokens >= 1;
          if line[p].tokens >= 1 then
            mshr[p].dirty := line[p].dirty;
            mshr[p].current := line[p].current;
          end;
          mshr[p].back := false;
          mshr[p].recorded := false;
          mshr[p].spend := false;
          clear_line(p);
          if FIX_INJECT_TAKE then
            requestor := true;
          end;
        end;

        -- take decisions on the state latched at the start of the cycle
        agent_decide(p, tm, TOK, requestor, twhole, tcopy);
        agent_decide(p, dm, DATA, requestor, dwhole, dcopy);
        if FIX_A1 & dwhole & dm.prio & !mshr[p].prio then
          cover "records dropped when P is taken" mshr[p].recorded;
          drop_records(p);
        end;
        cover "a requestor takes a victim on its way home"
          dwhole & dm.dest = MEM & dm.prio;
        cover "a reader copies from a hand-on" dcopy;
        cover "a message is taken in the cycle its request leaves"
          inj & (twhole | dwhole);
        if twhole then
          take_whole(p, tm, TOK);
          tm := empty_msg();
        end;
        if dwhole then
          take_whole(p, dm, DATA);
          dm := empty_msg();
        end;
        if dcopy then
          mshr[p].tokens := mshr[p].tokens + 1;
          mshr[p].data := true;
          mshr[p].current := dm.current;
          mshr[p].dirty := false;
          dm.count := dm.count - 1;
        end;
        agent_pass(p, tm, TOK, room);
        agent_pass(p, dm, DATA, room);
        ntok[q] := tm;
        ndata[q] := dm;

        -- records of this cycle survive a take of P in this cycle
        if rec then
          add_record(p, rq.src, rq.kind != GETS);
        end;

        if !room & !rq.valid then
          lookup(p);
        end;
      end;

      -- outbound injection, in decision order
      if (p = MEM | bit(mask, p)) & queue[p].n > 0 then
        if queue[p].e[0].ready then
          if queue[p].e[0].sub = TOK & !ntok[q].valid then
            ntok[q] := queue[p].e[0].msg;
            pop(p);
          elsif queue[p].e[0].sub = DATA & !ndata[q].valid then
            ndata[q] := queue[p].e[0].msg;
            pop(p);
          end;
        end;
      end;
    end;

    reqring := nreq;
    tokring := ntok;
    dataring := ndata;

    for a : agent_t do
      check_complete(a);
      passive_forward(a);
    end;
  end;
end;

-- Agent actions

-- A scenario lets each named agent do its one action once
function may(a : agent_t; x : action_t) : boolean;
begin
  switch SCENARIO
  case 0:
    return OPS = 0 | ops < OPS;
  case 2:
    return !used[a] & x = STORE & a != 0;
  case 3:
    return !used[a] & ((a = 1 & x = EVICT) | (a = 0 & x = LOAD));
  case 4:
    return !used[a] & ((a = 0 & x = STORE) | (a != 0 & x = LOAD));
  case 5:
    return !used[a] & ((a = 0 & x = EVICT) | (a != 0 & x = LOAD));
  case 6:
    return !used[a] & ((a = 1 & x = EVICT) | (a = 2 & x = LOAD));
  case 7:
    return !used[a] & ((a = 1 & x = STORE) | (a != 1 & x = LOAD));
  case 8:
    return !used[a] & ((a = 1 & x = EVICT) | (a != 1 & x = LOAD));
  else
    return false;
  end;
end;

procedure use(a : agent_t);
begin
  if SCENARIO != 0 then
    used[a] := true;
  elsif OPS != 0 then
    ops := ops + 1;
  end;
end;

ruleset a : agent_t do

  rule "store hit"
    mshr[a].state = IDLE & line[a].tokens = TOKENS & may(a, STORE)
  ==>
  begin
    use(a);
    if tokens_outside(a) != 0 then
      error "store while another holds tokens";
    end;
    for b : agent_t do
      if b != a & line[b].tokens >= 1 then line[b].current := false; end;
    end;
    line[a].current := true;
    line[a].dirty := true;
    memcurrent := false;
  end;

  rule "load miss"
    mshr[a].state = IDLE & line[a].tokens = 0 & may(a, LOAD)
  ==>
  begin
    use(a);
    mshr[a].state := ALLOC;
    mshr[a].kind := GETS;
  end;

  rule "store miss"
    mshr[a].state = IDLE & line[a].tokens < TOKENS & may(a, STORE)
  ==>
  begin
    use(a);
    mshr[a].state := ALLOC;
    mshr[a].kind := GETM;
  end;

  rule "evict"
    mshr[a].state = IDLE & line[a].tokens >= 1 & !line[a].leaving &
    queue[a].n < QDEPTH & may(a, EVICT)
  ==>
  begin
    use(a);
    if line[a].tokens = TOKENS then
      push(a, data_msg(TOKENS, true, line[a].dirty, false, MEM, MEM,
                       line[a].current), DATA, HOME, true);
      clear_line(a);
    elsif !line[a].prio then
      push(a, tok_msg(line[a].tokens, false, MEM, MEM), TOK, HOME, true);
      clear_line(a);
    else
      line[a].leaving := true;
      mshr[a].state := ALLOC;
      mshr[a].kind := COLLECT;
    end;
  end;

  -- L1 access, then hand-on by what was recorded
  rule "complete"
    mshr[a].state = DONE
  ==>
  var
    t : count_t;
  begin
    t := mshr[a].tokens;
    switch mshr[a].kind
    case GETS:
      if !mshr[a].current then
        error "load returns a stale copy";
      end;
    case GETM:
      if t != TOKENS | tokens_outside(a) != 0 then
        error "store while another holds tokens";
      end;
      for b : agent_t do
        if line[b].tokens >= 1 then line[b].current := false; end;
      end;
      mshr[a].current := true;
      mshr[a].dirty := true;
      memcurrent := false;
    case COLLECT:
    end;

    clear_line(a);
    cover "a COLLECT completes" mshr[a].kind = COLLECT;
    if mshr[a].kind = COLLECT & !mshr[a].recorded then
      push(a, data_msg(t, true, mshr[a].dirty, false, MEM, MEM,
                       mshr[a].current), DATA, HOME, true);
    elsif mshr[a].kind = COLLECT | (mshr[a].recorded & mshr[a].spend) then
      if mshr[a].prio then
        push(a, data_msg(t, true, mshr[a].dirty, mshr[a].spend, mshr[a].fdest,
                         mshr[a].fdest, mshr[a].current), DATA, ANSWER, true);
      elsif t > 0 then
        push(a, tok_msg(t, true, mshr[a].fdest, mshr[a].fdest), TOK, ANSWER,
             true);
      end;
    elsif mshr[a].recorded & mshr[a].prio then
      cover "a reader hands P on" t < TOKENS;
      if t = 1 | (FIX_A4 & t < TOKENS) then
        push(a, data_msg(t, true, mshr[a].dirty, false, mshr[a].fdest,
                         mshr[a].fdest, mshr[a].current), DATA, ANSWER, true);
      else
        push(a, data_msg(t - HANDON_KEEP, false, false, false, mshr[a].fdest,
                         mshr[a].fdest, mshr[a].current), DATA, HANDON, true);
        line[a].tokens := HANDON_KEEP;
        line[a].prio := true;
        line[a].dirty := mshr[a].dirty;
        line[a].current := mshr[a].current;
      end;
    else
      line[a].tokens := t;
      line[a].prio := mshr[a].prio;
      if t >= 1 then
        line[a].dirty := mshr[a].dirty;
        line[a].current := mshr[a].current;
      end;
    end;
    if !mshr[a].back then
      undefine mshr[a];
      mshr[a].state := SPENT;
    else
      clear_mshr(a);
    end;
  end;

end;

-- a settled line is not a deadlock
rule "settled"
  quiet()
==>
begin
end;

rule "memory latency"
  queue[MEM].n > 0 & !queue[MEM].e[0].ready
==>
begin
  queue[MEM].e[0].ready := true;
end;

-- Start states of the full model: memory owns the line; one agent owns it;
-- one agent holds P and one more token and the others one each; or one agent
-- holds P alone and the agent two stops on holds the rest
procedure give(a : agent_t; t : count_t; p : boolean);
begin
  line[a].tokens := t;
  line[a].prio := p;
  if t >= 1 then
    line[a].dirty := p;
    line[a].current := true;
  end;
end;

ruleset start : 0..STARTS-1 do
  startstate
  begin
    for p : stop_t do
      undefine reqring[p];
      reqring[p].valid := false;
      tokring[p] := empty_msg();
      dataring[p] := empty_msg();
      undefine queue[p];
      queue[p].n := 0;
    end;
    for a : agent_t do
      clear_line(a);
      clear_mshr(a);
      undefine rbuf[a];
      rbuf[a].valid := false;
    end;
    memall := true;
    memcurrent := true;
    ops := 0;
    for a : agent_t do
      if SCENARIO = 0 then
        undefine used[a];
      else
        used[a] := false;
      end;
    end;

    if SCENARIO = 0 & start >= 1 then
      memall := false;
      memcurrent := false;
      for a : agent_t do
        if start <= AGENTS then
          if a = start - 1 then
            give(a, TOKENS, true);
          end;
        elsif start <= 2 * AGENTS then
          if a = start - AGENTS - 1 then
            give(a, TOKENS - AGENTS + 1, true);
          else
            give(a, 1, false);
          end;
        elsif a = start - 2 * AGENTS - 1 then
          give(a, 1, true);
        elsif a = (start - 2 * AGENTS + 1) % AGENTS then
          give(a, TOKENS - 1, false);
        end;
      end;
    end;

    -- scenario start: agent 0 or 1 owns the line, or agent 0 holds P and
    -- one more token while a queued return carries the other two
    if SCENARIO >= 2 & SCENARIO != 4 & SCENARIO != 7 then
      memall := false;
      memcurrent := false;
      give((SCENARIO = 3 | SCENARIO = 6 | SCENARIO = 8) ? 1 : 0, SCENARIO = 5 ? 2 : TOKENS,
           true);
    end;
    if SCENARIO = 5 then
      push(2, tok_msg(2, false, MEM, MEM), TOK, HOME, true);
    end;
  end;
end;

-- Properties

invariant "token conservation"
  total_tokens() = TOKENS & prio_count() = 1;

invariant "memory holds all or none"
  memall -> tokens_off_memory() = 0;

invariant "memory current while it holds the line"
  memall -> memcurrent;

invariant "every copy with a token is current"
  forall a : agent_t do
    (line[a].tokens >= 1 -> line[a].current) &
    ((mshr[a].state = OUT | mshr[a].state = DONE) ->
       ((mshr[a].data & mshr[a].tokens >= 1) -> mshr[a].current))
  end &
  forall p : stop_t do
    (dataring[p].valid & dataring[p].count >= 1 -> dataring[p].current)
  end;

-- From every state a state with no request, message or return left is
-- reachable, so every request can complete
liveness "every request completes and the line settles"
  quiet();
