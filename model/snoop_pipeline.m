-- One agent's snoop pipeline and MSHR file, cycle by cycle, for one line

-- The rest of the ring is an environment that holds the other tokens, sends
-- this agent's outstanding request its tokens, and has one remote requestor
-- whose requests pass this stop. Next to the pipelined state we keep the
-- line's state as the message-level rules see it, where a request is decided
-- in the cycle it passes the stop, and every stage-1 decision must match it.

const
  TOKENS : 4;
  KEEP : 2;
  QDEPTH : 3;
  UDEPTH : 2;
  CHOICES : 192;

  -- rules the model forced
  FIX_BYPASS : true;
  FIX_HOLD_INJECT : true;

type
  count_t : 0..TOKENS;
  kind_t : enum { GETS, GETM, LOOKUP };
  mshr_kind_t : enum { MISS_GETS, MISS_GETM, MISS_COLLECT };
  mshr_state_t : enum { IDLE, ALLOC, OUT, DONE, SPENT };
  victim_state_t : enum { V_NONE, V_HELD };
  l1_t : enum { L1_NONE, L1_SHARED, L1_UNIQUE };
  op_t : enum { OP_LOAD, OP_STORE, OP_EVICT };
  dest_t : enum { TO_REMOTE, TO_HOME };
  choice_t : 0..CHOICES-1;
  qidx_t : 0..QDEPTH-1;
  qcount_t : 0..QDEPTH;
  uidx_t : 0..UDEPTH-1;
  ucount_t : 0..UDEPTH;

  line_t : record
    tokens : count_t;
    prio : boolean;
  end;

  answer_t : record
    rec : boolean;
    tokens : count_t;
    prio : boolean;
    data : boolean;
  end;

  stage_t : record
    valid : boolean;
    kind : kind_t;
    mshr_hit : boolean;
    victim_hit : boolean;
    buffer_hit : boolean;
    read : line_t;
    expect : answer_t;
  end;

  out_t : record
    dest : dest_t;
    tokens : count_t;
    prio : boolean;
    data : boolean;
    wait : 0..2;
    probe : boolean;
    victim : boolean;
  end;

  mshr_t : record
    state : mshr_state_t;
    kind : mshr_kind_t;
    tokens : count_t;
    prio : boolean;
    data : boolean;
    current : boolean;
    back : boolean;
    recorded : boolean;
    writer : boolean;
  end;

  victim_t : record
    state : victim_state_t;
    tokens : count_t;
    prio : boolean;
    pushed : boolean;
  end;

  core_t : record
    stage : 0..3;
    op : op_t;
    read : line_t;
  end;

var
  -- snoop pipeline, stage 0 is the stop's input register
  st : array [0..3] of stage_t;
  written : boolean;
  wvalue : line_t;
  wnow : boolean;

  -- tag copies and the update queues between them
  scopy : line_t;
  ccopy : line_t;
  cq : array [uidx_t] of line_t;
  cqn : ucount_t;
  sq : array [uidx_t] of line_t;
  sqn : ucount_t;
  l1 : l1_t;
  current : boolean;

  mshr : mshr_t;
  victim : victim_t;
  rbuf : count_t;
  looking : boolean;
  outq : array [qidx_t] of out_t;
  outn : qcount_t;
  core : core_t;
  probing : boolean;

  -- environment: the other tokens, our request on the ring, the remote
  -- requestor and what it is owed
  etokens : count_t;
  eprio : boolean;
  onring : boolean;
  remote : boolean;
  rkind : kind_t;
  rowed : 0..3;
  rgot : 0..3;

  -- the line as the message-level rules see it
  arch : line_t;

-- Helpers

function merged_snoop() : line_t;
var
  v : line_t;
begin
  v := scopy;
  for i : uidx_t do
    if i < cqn then
      v := cq[i];
    end;
  end;
  return v;
end;

function snoop_tokens() : count_t;
var
  v : line_t;
begin
  v := merged_snoop();
  return v.tokens;
end;

function snoop_prio() : boolean;
var
  v : line_t;
begin
  v := merged_snoop();
  return v.prio;
end;

function merged_core() : line_t;
var
  v : line_t;
begin
  v := ccopy;
  for i : uidx_t do
    if i < sqn then
      v := sq[i];
    end;
  end;
  return v;
end;

function busy() : boolean;
begin
  return st[0].valid | st[1].valid | st[2].valid | st[3].valid;
end;

function outstanding() : boolean;
begin
  return mshr.state = OUT | mshr.state = DONE;
end;

function return_queued() : boolean;
begin
  for i : qidx_t do
    if i < outn then
      if outq[i].dest = TO_HOME & !outq[i].prio & !outq[i].victim then
        return true;
      end;
    end;
  end;
  return false;
end;

function data_queued() : boolean;
begin
  for i : qidx_t do
    if i < outn then
      if outq[i].data then
        return true;
      end;
    end;
  end;
  return false;
end;

-- A core-side write lands in the core copy at once and reaches the snoop
-- copy through the queue
procedure cq_push(v : line_t);
begin
  if cqn = UDEPTH then
    error "core-side update queue overflow";
  end;
  cq[cqn] := v;
  cqn := cqn + 1;
  ccopy := v;
  for i : uidx_t do
    if i < sqn then
      sq[i] := v;
    end;
  end;
end;

procedure sq_push(v : line_t);
begin
  if sqn = UDEPTH then
    error "snoop update queue overflow";
  end;
  sq[sqn] := v;
  sqn := sqn + 1;
end;

procedure out_push(d : dest_t; t : count_t; p : boolean; dt : boolean;
                   pr : boolean; vic : boolean);
begin
  if t = 0 & !p then
    error "message without tokens";
  end;
  if outn = QDEPTH then
    error "outbound queue overflow";
  end;
  outq[outn].dest := d;
  outq[outn].tokens := t;
  outq[outn].prio := p;
  outq[outn].data := dt;
  outq[outn].wait := dt ? 2 : 1;
  outq[outn].probe := pr;
  outq[outn].victim := vic;
  outn := outn + 1;
end;

procedure out_pop();
begin
  for i : qidx_t do
    if i + 1 < outn then
      outq[i] := outq[i + 1];
    end;
  end;
  undefine outq[outn - 1];
  outn := outn - 1;
end;

function line_of(t : count_t; p : boolean) : line_t;
var
  v : line_t;
begin
  v.tokens := t;
  v.prio := p;
  return v;
end;

-- The holder answer of the request table
function holder_answer(k : kind_t; v : line_t) : answer_t;
var
  a : answer_t;
begin
  a.rec := false;
  a.tokens := 0;
  a.prio := false;
  a.data := false;
  if v.tokens >= 1 then
    if v.prio then
      if k = GETS & v.tokens >= 2 then
        a.tokens := 1;
        a.data := true;
      else
        a.tokens := v.tokens;
        a.prio := true;
        a.data := true;
      end;
    elsif k = GETM then
      a.tokens := v.tokens;
    end;
  end;
  return a;
end;

-- Decision from the MSHR, victim and buffer state and the line
function decide(k : kind_t; mh : boolean; vh : boolean; bh : boolean;
                v : line_t) : answer_t;
var
  a : answer_t;
begin
  a.rec := false;
  a.tokens := 0;
  a.prio := false;
  a.data := false;
  if mh then
    a.rec := true;
  elsif vh then
    if k = GETM | victim.prio then
      a.tokens := victim.tokens;
      a.prio := victim.prio;
      a.data := victim.prio;
    end;
  elsif bh & k = GETM then
    a.tokens := rbuf;
  else
    a := holder_answer(k, v);
  end;
  return a;
end;

function same(a : answer_t; b : answer_t) : boolean;
begin
  return a.rec = b.rec & a.tokens = b.tokens & a.prio = b.prio &
         a.data = b.data;
end;

function total() : 0..TOKENS * 12;
var
  s : 0..TOKENS * 12;
begin
  s := etokens + rbuf;
  if !outstanding() & mshr.state != SPENT then
    s := s + snoop_tokens();
  end;
  if outstanding() then
    s := s + mshr.tokens;
  end;
  if victim.state = V_HELD & !victim.pushed then
    s := s + victim.tokens;
  end;
  for i : qidx_t do
    if i < outn then
      s := s + outq[i].tokens;
    end;
  end;
  return s;
end;

function prios() : 0..12;
var
  s : 0..12;
begin
  s := 0;
  if eprio then s := s + 1; end;
  if !outstanding() & mshr.state != SPENT & snoop_prio() then
    s := s + 1;
  end;
  if outstanding() & mshr.prio then s := s + 1; end;
  if victim.state = V_HELD & !victim.pushed & victim.prio then s := s + 1; end;
  for i : qidx_t do
    if i < outn then
      if outq[i].prio then s := s + 1; end;
    end;
  end;
  return s;
end;

-- Stage 1: tag compare, decision, state write, descriptor, probe
procedure stage1();
var
  v : line_t;
  a : answer_t;
  n : line_t;
  leaves : boolean;
begin
  v := st[1].read;
  if FIX_BYPASS & written then
    v := wvalue;
  end;
  if st[1].victim_hit & victim.state != V_HELD then
    error "victim hit on an entry already sent";
  end;
  a := decide(st[1].kind, st[1].mshr_hit, st[1].victim_hit, st[1].buffer_hit, v);
  if !same(a, st[1].expect) then
    error "stage-1 decision differs from the decision of the passing cycle";
  end;

  if a.rec then
    if !outstanding() then
      error "record for an MSHR that has already handed on";
    end;
    mshr.recorded := true;
    mshr.writer := mshr.writer | st[1].kind = GETM;
  elsif st[1].victim_hit then
    if a.tokens > 0 then
      if victim.pushed then
        -- the queued victim message is turned round to the requestor
        for i : qidx_t do
          if i < outn then
            if outq[i].victim then
              outq[i].dest := TO_REMOTE;
              outq[i].victim := false;
            end;
          end;
        end;
      else
        out_push(TO_REMOTE, a.tokens, a.prio, a.data, false, false);
      end;
      undefine victim;
      victim.state := V_NONE;
      if mshr.state = ALLOC & mshr.kind = MISS_COLLECT then
        undefine mshr;
        mshr.state := IDLE;
      end;
    end;
  elsif st[1].buffer_hit & a.tokens > 0 then
    out_push(TO_REMOTE, a.tokens, false, false, false, false);
    rbuf := 0;
  elsif a.tokens > 0 then
    n := line_of(v.tokens - a.tokens, v.prio & !a.prio);
    leaves := l1 != L1_NONE & (st[1].kind = GETM | a.prio | l1 = L1_UNIQUE);
    out_push(TO_REMOTE, a.tokens, a.prio, a.data, leaves, false);
    if leaves then
      probing := true;
      l1 := (st[1].kind = GETS & n.tokens >= 1) ? L1_SHARED : L1_NONE;
    end;
    scopy := n;
    sq_push(n);
    for i : uidx_t do
      if i < cqn then
        cq[i] := n;
      end;
    end;
    wnow := true;
    wvalue := n;
  end;
  if a.tokens > 0 | a.prio then
    rowed := rowed + 1;
  end;
end;

-- Stage 0: the request passes; latch the compares, issue the read, and
-- decide it by the message-level rules for the reference
procedure stage0(k : kind_t);
var
  a : answer_t;
begin
  st[0].valid := true;
  st[0].kind := k;
  st[0].mshr_hit := outstanding();
  st[0].victim_hit := victim.state = V_HELD;
  st[0].buffer_hit := rbuf > 0 & !looking;
  st[0].read := merged_snoop();
  cover "a request meets a fill or eviction on its way to the snoop copy"
    cqn > 0 & !outstanding();
  cover "a request meets a victim entry" victim.state = V_HELD;
  a := decide(k, outstanding(), victim.state = V_HELD, rbuf > 0 & !looking,
              arch);
  st[0].expect := a;
  if !a.rec & !st[0].victim_hit & !st[0].buffer_hit then
    arch := line_of(arch.tokens - a.tokens, arch.prio & !a.prio);
  end;
end;

-- A buffered return is looked up through the pipeline in a cycle with no
-- request, so it is a busy line like a request
function absorbs(mh : boolean; vh : boolean; v : line_t) : boolean;
begin
  return !mh & !vh & v.tokens >= 1;
end;

procedure lookup0();
begin
  st[0].valid := true;
  st[0].kind := LOOKUP;
  st[0].mshr_hit := outstanding() | mshr.state = SPENT;
  st[0].victim_hit := victim.state = V_HELD;
  st[0].buffer_hit := false;
  st[0].read := merged_snoop();
  st[0].expect.rec := false;
  st[0].expect.prio := false;
  st[0].expect.data := false;
  if absorbs(st[0].mshr_hit, st[0].victim_hit, arch) then
    st[0].expect.tokens := rbuf;
    arch := line_of(arch.tokens + rbuf, arch.prio);
  else
    st[0].expect.tokens := 0;
  end;
  looking := true;
end;

procedure lookup1();
var
  v : line_t;
  n : line_t;
begin
  v := st[1].read;
  if FIX_BYPASS & written then
    v := wvalue;
  end;
  if absorbs(st[1].mshr_hit, st[1].victim_hit, v) then
    if st[1].expect.tokens != rbuf then
      error "stage-1 decision differs from the decision of the passing cycle";
    end;
    n := line_of(v.tokens + rbuf, v.prio);
    scopy := n;
    sq_push(n);
    for i : uidx_t do
      if i < cqn then
        cq[i] := n;
      end;
    end;
    wnow := true;
    wvalue := n;
  else
    if st[1].expect.tokens != 0 then
      error "stage-1 decision differs from the decision of the passing cycle";
    end;
    out_push(TO_HOME, rbuf, false, false, false, false);
  end;
  rbuf := 0;
  looking := false;
end;

-- Take a message from the environment in its arrival cycle
procedure take(t : count_t; p : boolean);
begin
  if mshr.tokens + t > TOKENS then
    error "merge above all tokens";
  end;
  mshr.tokens := mshr.tokens + t;
  if p then
    mshr.prio := true;
    mshr.data := true;
    mshr.current := true;
  end;
  etokens := etokens - t;
  eprio := eprio & !p;
end;

procedure complete_check();
begin
  if mshr.state = OUT then
    if (mshr.kind = MISS_GETS & mshr.data & mshr.tokens >= 1) |
       (mshr.kind != MISS_GETS & mshr.tokens = TOKENS & mshr.data) then
      mshr.state := DONE;
    end;
  end;
end;

-- L1 access and hand-on of a completed MSHR
procedure hand_on();
var
  t : count_t;
  keep : line_t;
begin
  t := mshr.tokens;
  if mshr.kind = MISS_GETS then
    if !mshr.current then
      error "load returns a stale copy";
    end;
    l1 := (t = TOKENS & !mshr.recorded) ? L1_UNIQUE : L1_SHARED;
  elsif mshr.kind = MISS_GETM then
    if t != TOKENS then
      error "store without all tokens";
    end;
    l1 := L1_UNIQUE;
    mshr.current := true;
    current := true;
  end;

  keep := line_of(t, mshr.prio);
  if mshr.recorded & mshr.writer then
    if l1 != L1_NONE then
      l1 := L1_NONE;
    end;
    out_push(TO_REMOTE, t, mshr.prio, mshr.prio, false, false);
    keep := line_of(0, false);
    rowed := rowed + 1;
  elsif mshr.recorded & mshr.prio then
    if t < TOKENS then
      out_push(TO_REMOTE, t, true, true, false, false);
      keep := line_of(0, false);
      l1 := L1_NONE;
    else
      out_push(TO_REMOTE, t - KEEP, false, true, false, false);
      keep := line_of(KEEP, true);
      if l1 = L1_UNIQUE then
        l1 := L1_SHARED;
      end;
    end;
    rowed := rowed + 1;
  elsif mshr.kind = MISS_COLLECT then
    out_push(TO_HOME, t, true, true, false, false);
    keep := line_of(0, false);
  end;

  cq_push(keep);
  arch := keep;
  if keep.tokens >= 1 then
    current := mshr.current;
  end;
  if mshr.back then
    undefine mshr;
    mshr.state := IDLE;
  else
    undefine mshr;
    mshr.state := SPENT;
  end;
end;

-- Core pipeline stage 2: hazard check, then hit, miss or eviction
procedure core_stage2();
var
  v : line_t;
begin
  v := core.read;
  switch core.op
  case OP_LOAD:
    if v.tokens >= 1 & !outstanding() then
      if !current then
        error "load hit returns a stale copy";
      end;
      l1 := v.tokens = TOKENS ? L1_UNIQUE : L1_SHARED;
      core.stage := 0;
    elsif mshr.state = IDLE & v.tokens = 0 then
      mshr.state := ALLOC;
      mshr.kind := MISS_GETS;
      core.stage := 0;
    else
      core.stage := 0;
    end;
  case OP_STORE:
    if v.tokens = TOKENS & !outstanding() & mshr.state != ALLOC then
      if etokens != 0 then
        error "store while another holds tokens";
      end;
      l1 := L1_UNIQUE;
      current := true;
      core.stage := 0;
    elsif mshr.state = IDLE then
      mshr.state := ALLOC;
      mshr.kind := MISS_GETM;
      core.stage := 0;
    else
      core.stage := 0;
    end;
  case OP_EVICT:
    if v.tokens >= 1 & mshr.state = IDLE & victim.state = V_NONE then
      victim.state := V_HELD;
      victim.tokens := v.tokens;
      victim.prio := v.prio;
      victim.pushed := false;
      if v.prio & v.tokens < TOKENS then
        mshr.state := ALLOC;
        mshr.kind := MISS_COLLECT;
      end;
      cq_push(line_of(0, false));
      arch := line_of(0, false);
      if l1 != L1_NONE then
        probing := true;
        l1 := L1_NONE;
      end;
    end;
    core.stage := 0;
  end;
end;

-- One clock cycle. The choice picks this cycle's inputs: a remote request,
-- a message from the environment, a core access, a free ring slot, and
-- whether our own request returns, the L1 answers its probe and the MSHR
-- finishes its L1 access.
ruleset c : choice_t do
  rule "cycle"
    -- remote request: 0 none, 1 GETS, 2 GETM
    (c % 3 = 0 | (!remote & !st[0].valid)) &
    -- message: 0 none, 1 one token, 2 P, data and every token, 3 a return
    ((c / 3) % 4 = 0 |
     ((c / 3) % 4 = 1 & mshr.state = OUT & mshr.prio & etokens >= 1 &
      (etokens >= 2 | !eprio)) |
     ((c / 3) % 4 = 2 & mshr.state = OUT & eprio) |
     ((c / 3) % 4 = 3 & etokens >= 1 & (etokens >= 2 | !eprio))) &
    -- core access: 0 none, 1 load, 2 store, 3 evict
    ((c / 12) % 4 = 0 | core.stage = 0)
  ==>
  var
    was_out : boolean;
    slot : boolean;
    event : boolean;
    m : 0..3;
    rq : 0..2;
    op : 0..3;
    room : boolean;
  begin
    rq := c % 3;
    m := (c / 3) % 4;
    op := (c / 12) % 4;
    slot := (c / 48) % 2 = 1;
    event := (c / 96) % 2 = 1;
    room := rbuf = 0 & !return_queued();

    -- stage 0 reads the state at the start of the cycle
    st[3] := st[2];
    st[2] := st[1];
    st[1] := st[0];
    undefine st[0];
    st[0].valid := false;
    if rq != 0 then
      remote := true;
      rkind := rq = 1 ? GETS : GETM;
      rowed := 0;
      rgot := 0;
      stage0(rkind);
    elsif rbuf > 0 & !looking & !(st[1].valid & st[1].buffer_hit) &
          outn < QDEPTH then
      lookup0();
    end;
    if core.stage = 1 then
      core.read := merged_core();
    end;

    -- stage 1, with the write of the cycle before bypassed
    wnow := false;
    if st[1].valid then
      if st[1].kind = LOOKUP then
        lookup1();
      else
        stage1();
      end;
    end;
    written := wnow;
    if !written then
      undefine wvalue;
    end;

    -- queued updates: snoop writes go first to each copy
    if sqn > 0 then
      ccopy := sq[0];
      sq[0] := sq[1];
      undefine sq[UDEPTH - 1];
      sqn := sqn - 1;
    end;
    if cqn > 0 & !written then
      scopy := cq[0];
      cq[0] := cq[1];
      undefine cq[UDEPTH - 1];
      cqn := cqn - 1;
    end;

    -- our own request comes back
    if event & onring then
      onring := false;
      if mshr.state = SPENT then
        undefine mshr;
        mshr.state := IDLE;
      elsif outstanding() then
        mshr.back := true;
      end;
    end;

    -- a message from the environment, taken in its arrival cycle
    was_out := mshr.state = OUT;
    if m = 1 then
      take(1, false);
    elsif m = 2 then
      take(etokens, true);
    elsif m = 3 & room then
      rbuf := 1;
      etokens := etokens - 1;
    end;
    complete_check();
    cover "a take completes the MSHR while a request is in stage 0"
      was_out & mshr.state = DONE & st[0].valid & st[0].kind != LOOKUP;

    -- probe answer
    if event & probing then
      probing := false;
      for i : qidx_t do
        if i < outn then
          outq[i].probe := false;
        end;
      end;
    end;

    -- core pipeline; a busy line sends the access round again
    if core.stage = 2 then
      cover "core and snoop in stage 2 on the same line" st[2].valid;
      if busy() then
        core.stage := 1;
      else
        core_stage2();
      end;
    elsif core.stage = 1 then
      core.stage := 2;
    end;
    if op != 0 & core.stage = 0 then
      core.stage := 1;
      core.op := op = 1 ? OP_LOAD : (op = 2 ? OP_STORE : OP_EVICT);
    end;

    -- local pushes and injection wait while the line is in the pipeline
    cover "our request waits for a request in stage 0"
      st[0].valid & st[0].kind != LOOKUP & mshr.state = ALLOC & slot &
      !onring & !data_queued();
    if !busy() then
      if mshr.state = DONE & event then
        hand_on();
      elsif victim.state = V_HELD & !victim.pushed &
            !(mshr.state = ALLOC & mshr.kind = MISS_COLLECT) &
            outn < QDEPTH then
        out_push(TO_HOME, victim.tokens, victim.prio, victim.prio, probing,
                 true);
        victim.pushed := true;
      elsif mshr.state = ALLOC & slot & !onring & !data_queued() then
        if mshr.kind = MISS_COLLECT then
          mshr.tokens := victim.tokens;
          mshr.prio := victim.prio;
          mshr.data := true;
          mshr.current := current;
          undefine victim;
          victim.state := V_NONE;
        else
          mshr.tokens := snoop_tokens();
          mshr.prio := snoop_prio();
          mshr.data := snoop_tokens() >= 1;
          mshr.current := current;
          arch := line_of(0, false);
          cq_push(line_of(0, false));
        end;
        mshr.state := OUT;
        mshr.back := false;
        mshr.recorded := false;
        mshr.writer := false;
        onring := true;
      end;
    end;

    -- outbound injection in decision order
    for i : qidx_t do
      if i < outn then
        if outq[i].wait > 0 then
          outq[i].wait := outq[i].wait - 1;
        end;
      end;
    end;
    if slot & outn > 0 & (!FIX_HOLD_INJECT | !(st[0].valid | st[1].valid)) then
      if outq[0].wait = 0 & !outq[0].probe then
        etokens := etokens + outq[0].tokens;
        eprio := eprio | outq[0].prio;
        if outq[0].dest = TO_REMOTE then
          rgot := rgot + 1;
        end;
        if outq[0].victim then
          undefine victim;
          victim.state := V_NONE;
        end;
        out_pop();
      end;
    end;
  end;
end;

rule "remote done"
  remote & !busy() & rgot = rowed &
  !(outstanding() & mshr.recorded)
==>
begin
  remote := false;
  undefine rkind;
  rowed := 0;
  rgot := 0;
end;

rule "environment store"
  etokens = TOKENS
==>
begin
  current := false;
end;

startstate
begin
  for i : 0..3 do
    undefine st[i];
    st[i].valid := false;
  end;
  written := false;
  wnow := false;
  undefine wvalue;
  scopy := line_of(0, false);
  ccopy := line_of(0, false);
  undefine cq;
  cqn := 0;
  undefine sq;
  sqn := 0;
  l1 := L1_NONE;
  current := false;
  undefine mshr;
  mshr.state := IDLE;
  undefine victim;
  victim.state := V_NONE;
  rbuf := 0;
  looking := false;
  undefine outq;
  outn := 0;
  core.stage := 0;
  undefine core.op;
  undefine core.read;
  probing := false;
  etokens := TOKENS;
  eprio := true;
  onring := false;
  remote := false;
  undefine rkind;
  rowed := 0;
  rgot := 0;
  arch := line_of(0, false);
end;

-- Properties

invariant "token conservation"
  total() = TOKENS & prios() = 1;

invariant "tags match the message-level state when the pipeline is empty"
  (!busy() & cqn = 0 & !outstanding() & mshr.state != SPENT &
   victim.state = V_NONE) -> (scopy = arch);

invariant "the L1 holds only what the agent may grant"
  (l1 = L1_UNIQUE -> (probing | (!outstanding() & snoop_tokens() = TOKENS) |
                      outstanding())) &
  (l1 = L1_SHARED -> (probing | snoop_tokens() >= 1 | outstanding() |
                      mshr.state = ALLOC | victim.state = V_HELD));

invariant "a copy with a token is current"
  (!outstanding() & mshr.state != SPENT & snoop_tokens() >= 1) -> current;

invariant "no requestor gets more answers than it is owed"
  rgot <= rowed;

liveness "our request completes"
  mshr.state = IDLE;

liveness "the remote requestor gets its answer"
  !remote;
