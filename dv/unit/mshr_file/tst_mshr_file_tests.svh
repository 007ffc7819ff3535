// Directed and random tests of the MSHR file, included in its environment

// ---------------------------------------------------------------------------
// Steps
// ---------------------------------------------------------------------------
task automatic wait_cond(string what, int l, int which);
  int i;
  for (i = 0; i < 3000; i++) begin
    bit done;
    unique case (which)
      0: done = e_valid[l] && e_idx[l] >= 0;
      1: done = e_valid[l] && e_out[l];
      2: done = e_valid[l] && e_back[l];
      3: done = !e_valid[l];
      default: done = 1'b1;
    endcase
    if (done) break;
    one_cycle();
  end
  if (i == 3000) fail($sformatf("line %0d never %s", l, what));
endtask

task automatic wait_mapped(int l);
  wait_cond("allocated", l, 0);
endtask

task automatic wait_out(int l);
  wait_cond("outstanding", l, 1);
endtask

// The stop decides from the view of the cycle before, so it may copy one
// cycle after the view first allows it
task automatic wait_back(int l);
  wait_cond("saw its request back", l, 2);
  one_cycle();
endtask

task automatic wait_gone(int l);
  wait_cond("freed", l, 3);
endtask

task automatic do_alloc(int l, core_req_kind_e kind, output core_id_t id);
  sc_alloc_line = l;
  sc_alloc_kind = kind;
  one_cycle();
  id = core_id_t'(next_core_id);
  wait_mapped(l);
endtask

task automatic do_merge(int l, core_req_kind_e kind, output core_id_t id);
  int merges_before;
  merges_before = n_merge;
  id = '0;
  for (int i = 0; i < 100 && n_merge == merges_before; i++) begin
    sc_merge_line = l;
    sc_merge_kind = kind;
    one_cycle();
    id = core_id_t'(next_core_id);
  end
  if (n_merge == merges_before) fail($sformatf("merge into line %0d never accepted", l));
endtask

task automatic do_collect(int l);
  sc_collect_line = l;
  one_cycle();
  wait_mapped(l);
endtask

function automatic mshr_take_t make_take(int l, int tokens, bit prio, bit dirty, bit has_data,
                                         bit copy, stop_id_t dest, stop_id_t fdest, bit store);
  mshr_take_t t;
  t = '0;
  t.valid = 1'b1;
  t.idx = mshr_idx_t'(e_idx[l]);
  t.copy = copy;
  t.has_data = has_data;
  t.tokens = token_count_t'(tokens);
  t.prio = prio;
  t.dirty = dirty;
  t.store_pending = store;
  t.fdest = fdest;
  t.dest = dest;
  t.data = has_data ? cur[l] : '0;
  return t;
endfunction

task automatic send_tok(int l, int tokens, stop_id_t fdest = stop_id, bit store = 1'b0);
  sc_tok_line[l_ring[l]] = l;
  sc_tok[l_ring[l]] = make_take(l, tokens, 1'b0, 1'b0, 1'b0, 1'b0, stop_id, fdest, store);
  one_cycle();
endtask

task automatic send_data(int l, int tokens, bit prio, stop_id_t fdest = stop_id, bit store = 1'b0);
  sc_data_line[l_ring[l]] = l;
  sc_data[l_ring[l]] =
      make_take(l, tokens, prio, prio && w_dirty[l], 1'b1, 1'b0, stop_id, fdest, store);
  one_cycle();
endtask

task automatic send_copy(int l, stop_id_t fdest);
  sc_data_line[l_ring[l]] = l;
  sc_data[l_ring[l]] = make_take(l, 1, 1'b0, 1'b0, 1'b1, 1'b1, fdest, fdest, 1'b0);
  one_cycle();
endtask

task automatic send_req(int l, ring_req_kind_e kind, stop_id_t source);
  sc_req_line[l_ring[l]]   = l;
  sc_req_kind[l_ring[l]]   = kind;
  sc_req_source[l_ring[l]] = source;
  one_cycle();
endtask

task automatic expect_push(int l, int tokens, bit prio, stop_id_t dest, bit store);
  exp_push_line.push_back(l);
  exp_push_tokens.push_back(tokens);
  exp_push_prio.push_back(int'(prio));
  exp_push_dest.push_back(dest);
  exp_push_store.push_back(int'(store));
endtask

task automatic expect_rsp(int l, core_id_t id, grant_e grant, bit data);
  exp_rsp_line.push_back(l);
  exp_rsp_id.push_back(id);
  exp_rsp_grant.push_back(grant);
  exp_rsp_data.push_back(int'(data));
endtask

task automatic expect_tag(int l, int tokens, bit prio);
  exp_tag_line.push_back(l);
  exp_tag_tokens.push_back(tokens);
  exp_tag_prio.push_back(int'(prio));
endtask

function automatic grant_e read_grant_alone();
  return CFG.EXCLUSIVE_GRANT ? GRANT_UNIQUE : GRANT_SHARED;
endfunction

// A stop the line's messages reach after this one, and one further on
function automatic stop_id_t stop_at(int l, int hops);
  stop_id_t s;
  int h;
  h = hops;
  do begin
    s = l_ring[l] == 0 ? stop_id_t'((32'(stop_id) + h) % Stops) :
          stop_id_t'((32'(stop_id) + Stops - (h % Stops)) % Stops);
    h++;
  end while (s == stop_id || s == CFG.MEM_STOP_ID[0] || s == CFG.MEM_STOP_ID[1]);
  return s;
endfunction

// A return on its way to the memory stop, taken by an entry that takes everything
task automatic send_return(int l, int tokens);
  sc_tok_line[l_ring[l]] = l;
  sc_tok[l_ring[l]] = make_take(l, tokens, 1'b0, 1'b0, 1'b0, 1'b0, line_home(CFG, l_addr[l]),
                                line_home(CFG, l_addr[l]), 1'b0);
  one_cycle();
endtask

// Leaves line l in the tags with one token and a shared L1 copy
task automatic make_shared_copy(int l);
  core_id_t id;
  do_alloc(l, CORE_READ_SHARED, id);
  wait_out(l);
  wait_back(l);
  expect_rsp(l, id, GRANT_SHARED, 1'b1);
  expect_tag(l, 1, 1'b0);
  send_copy(l, stop_at(l, 3));
  wait_gone(l);
endtask

// Leaves line l in the tags with P and the given tokens
task automatic make_prio_holder(int l, int tokens);
  core_id_t id;
  do_alloc(l, CORE_READ_SHARED, id);
  wait_out(l);
  expect_tag(l, tokens, 1'b1);
  send_data(l, tokens, 1'b1);
  wait_gone(l);
endtask

// ---------------------------------------------------------------------------
// Reads
// ---------------------------------------------------------------------------
task automatic test_gets();
  core_id_t id;
  int l;
  stop_id_t x;
  quiet();

  // Memory answers with every token and nothing was recorded
  l = 0;
  do_alloc(l, CORE_READ_SHARED, id);
  wait_out(l);
  expect_rsp(l, id, read_grant_alone(), 1'b1);
  expect_tag(l, 16, 1'b1);
  send_data(l, 16, 1'b1);
  wait_gone(l);

  // A copy and one token, only once the own request is back
  l = 1;
  do_alloc(l, CORE_READ_SHARED, id);
  wait_out(l);
  if (view[e_idx[l]].take_copy) fail("take_copy before the request came back");
  wait_back(l);
  one_cycle();
  if (!view[e_idx[l]].take_copy) fail("no take_copy after the request came back");
  expect_rsp(l, id, GRANT_SHARED, 1'b1);
  expect_tag(l, 1, 1'b0);
  send_copy(l, stop_at(l, 4));
  wait_gone(l);

  // P with five tokens, then a reader records: P, the tokens and the line go on
  l = 2;
  x = stop_at(l, 5);
  do_alloc(l, CORE_READ_SHARED, id);
  wait_out(l);
  hold_rsp = 1'b1;
  send_data(l, 5, 1'b1);
  send_req(l, REQ_GETS, x);
  run_cycles(3);
  expect_rsp(l, id, GRANT_SHARED, 1'b1);
  expect_push(l, 5, 1'b1, x, 1'b0);
  expect_tag(l, 0, 1'b1);
  hold_rsp = 1'b0;
  wait_gone(l);

  // A writer recorded before P arrives is dropped when P is taken
  l = 3;
  x = stop_at(l, 2);
  do_alloc(l, CORE_READ_SHARED, id);
  wait_out(l);
  send_req(l, REQ_GETM, x);
  run_cycles(2);
  expect_rsp(l, id, read_grant_alone(), 1'b1);
  expect_tag(l, 16, 1'b1);
  send_data(l, 16, 1'b1);
  wait_gone(l);

  // A message that passes in the cycle the request is injected is taken, and
  // its take reaches the file in the cycle after
  l = 24;
  hold_inject = 1'b1;
  do_alloc(l, CORE_READ_SHARED, id);
  run_cycles(2);
  hold_inject = 1'b0;
  wait_out(l);
  expect_rsp(l, id, read_grant_alone(), 1'b1);
  expect_tag(l, 16, 1'b1);
  send_data(l, 16, 1'b1);
  wait_gone(l);

  // The taken message names a writer further on: everything goes to it (rule 4)
  l = 4;
  x = stop_at(l, 6);
  do_alloc(l, CORE_READ_SHARED, id);
  wait_out(l);
  expect_rsp(l, id, GRANT_SHARED, 1'b1);
  expect_push(l, 16, 1'b1, x, 1'b1);
  expect_tag(l, 0, 1'b1);
  send_data(l, 16, 1'b1, x, 1'b1);
  wait_gone(l);
  run_cycles(20);
endtask

// ---------------------------------------------------------------------------
// Writes
// ---------------------------------------------------------------------------
task automatic test_getm();
  core_id_t id;
  int l;
  stop_id_t x;
  quiet();

  // A writer without P lets token messages pass; with P it takes tokens, a return
  // (whose fields name no requestor) and a data message in one cycle
  l = 5;
  do_alloc(l, CORE_READ_UNIQUE, id);
  wait_out(l);
  run_cycles(1);
  if (view[e_idx[l]].take_all || !view[e_idx[l]].take_prio) fail("writer without P takes all");
  send_data(l, 4, 1'b1);
  send_return(l, 3);
  expect_rsp(l, id, GRANT_UNIQUE, 1'b1);
  expect_tag(l, 16, 1'b1);
  sc_data_line[l_ring[l]] = l;
  sc_data[l_ring[l]] = make_take(l, 4, 1'b0, 1'b0, 1'b1, 1'b0, stop_id, stop_id, 1'b0);
  send_tok(l, 5);
  wait_gone(l);

  // A writer recorded before P arrives is dropped when P is taken
  l = 6;
  x = stop_at(l, 3);
  do_alloc(l, CORE_READ_UNIQUE, id);
  wait_out(l);
  send_req(l, REQ_GETM, x);
  run_cycles(2);
  expect_rsp(l, id, GRANT_UNIQUE, 1'b1);
  expect_tag(l, 16, 1'b1);
  send_data(l, 16, 1'b1);
  wait_gone(l);

  // The P message names a reader further on: P and one more token stay
  l = 7;
  x = stop_at(l, 4);
  do_alloc(l, CORE_READ_UNIQUE, id);
  wait_out(l);
  expect_rsp(l, id, GRANT_UNIQUE, 1'b1);
  expect_push(l, 16 - KeptTokens, 1'b0, x, 1'b0);
  expect_tag(l, KeptTokens, 1'b1);
  send_data(l, 16, 1'b1, x, 1'b0);
  wait_gone(l);

  // A writer recorded after completion gets everything once the L1 is invalidated
  l = 8;
  x = stop_at(l, 2);
  do_alloc(l, CORE_READ_UNIQUE, id);
  wait_out(l);
  hold_rsp = 1'b1;
  send_data(l, 16, 1'b1);
  send_req(l, REQ_GETM, x);
  run_cycles(3);
  expect_rsp(l, id, GRANT_UNIQUE, 1'b1);
  expect_push(l, 16, 1'b1, x, 1'b1);
  expect_tag(l, 0, 1'b1);
  hold_rsp = 1'b0;
  wait_gone(l);

  // A P message whose dest names the home stop but whose fdest names a writer
  // further on: only the dest is ignored, so everything goes on to that writer
  l = 9;
  x = stop_at(l, 4);
  do_alloc(l, CORE_READ_UNIQUE, id);
  wait_out(l);
  expect_rsp(l, id, GRANT_UNIQUE, 1'b1);
  expect_push(l, 16, 1'b1, x, 1'b1);
  expect_tag(l, 0, 1'b1);
  sc_data_line[l_ring[l]] = l;
  sc_data[l_ring[l]] = make_take(l, 16, 1'b1, w_dirty[l], 1'b1, 1'b0, line_home(CFG, l_addr[l]), x,
                                 1'b1);
  one_cycle();
  wait_gone(l);
  run_cycles(20);
endtask

// ---------------------------------------------------------------------------
// Upgrades of a line held with fewer than 16 tokens
// ---------------------------------------------------------------------------
task automatic test_upgrade();
  core_id_t id;
  core_id_t id2;
  int l;
  stop_id_t x;
  quiet();

  // The L1 keeps its copy: one dataless beat
  l = 9;
  make_shared_copy(l);
  do_alloc(l, CORE_UPGRADE, id);
  wait_out(l);
  expect_rsp(l, id, GRANT_UNIQUE, 1'b0);
  expect_tag(l, 16, 1'b1);
  send_data(l, 5, 1'b1);
  send_tok(l, 10);
  wait_gone(l);

  // A writer is recorded: the L1 is invalidated before the cached token moves on,
  // so the answer carries data
  l = 10;
  x = stop_at(l, 6);
  make_shared_copy(l);
  do_alloc(l, CORE_UPGRADE, id);
  wait_out(l);
  expect_push(l, 1, 1'b0, x, 1'b1);
  send_req(l, REQ_GETM, x);
  run_cycles(12);
  if (l1_present[l]) fail("L1 copy kept while its token left");
  expect_rsp(l, id, GRANT_UNIQUE, 1'b1);
  expect_tag(l, 16, 1'b1);
  send_data(l, 16, 1'b1);
  wait_gone(l);

  // A snoop takes the cached token before the request leaves (holder note)
  l = 11;
  x = stop_at(l, 1);
  make_shared_copy(l);
  hold_inject = 1'b1;
  do_alloc(l, CORE_UPGRADE, id);
  send_req(l, REQ_GETM, x);
  run_cycles(4);
  hold_inject = 1'b0;
  wait_out(l);
  expect_rsp(l, id, GRANT_UNIQUE, 1'b1);
  expect_tag(l, 16, 1'b1);
  send_data(l, 16, 1'b1);
  wait_gone(l);

  // An upgrade of a line held with P and a merged write: the write's data is
  // loaded from the array, since only tokens came from the ring
  l = 12;
  make_prio_holder(l, 9);
  do_alloc(l, CORE_UPGRADE, id);
  do_merge(l, CORE_READ_UNIQUE, id2);
  wait_out(l);
  expect_rsp(l, id, GRANT_UNIQUE, 1'b0);
  expect_rsp(l, id2, GRANT_UNIQUE, 1'b1);
  expect_tag(l, 16, 1'b1);
  send_tok(l, 7);
  wait_gone(l);
  if (n_load == 0) fail("no line load");
  run_cycles(20);
endtask

// ---------------------------------------------------------------------------
// Merged requests
// ---------------------------------------------------------------------------
task automatic test_merge();
  core_id_t id;
  core_id_t id2;
  core_id_t ids[4];
  int l;
  int probes_before;
  quiet();

  // A read merges into an entry still collecting every token for a store
  l = 13;
  do_alloc(l, CORE_READ_UNIQUE, id);
  wait_out(l);
  send_data(l, 13, 1'b1);
  do_merge(l, CORE_READ_SHARED, id2);
  expect_rsp(l, id, GRANT_UNIQUE, 1'b1);
  expect_rsp(l, id2, read_grant_alone(), 1'b1);
  expect_tag(l, 16, 1'b1);
  send_tok(l, 3);
  wait_gone(l);

  // A write merges into a read: the read completes with a copy, then the entry
  // goes on as a GETM for all 16 tokens
  l = 14;
  do_alloc(l, CORE_READ_SHARED, id);
  do_merge(l, CORE_READ_UNIQUE, id2);
  wait_out(l);
  wait_back(l);
  expect_rsp(l, id, GRANT_SHARED, 1'b1);
  expect_tag(l, 1, 1'b0);
  expect_rsp(l, id2, GRANT_UNIQUE, 1'b1);
  expect_tag(l, 16, 1'b1);
  send_copy(l, stop_at(l, 2));
  for (int i = 0; i < 200 && !(e_valid[l] && e_kind[l] == K_GETM && e_out[l]); i++) begin
    one_cycle();
  end
  if (!(e_valid[l] && e_kind[l] == K_GETM && e_out[l])) fail("no GETM after the merged write");
  send_data(l, 1, 1'b1);
  send_tok(l, 14);
  wait_gone(l);

  // Merges up to the limit, answered in order
  l = 15;
  do_alloc(l, CORE_READ_SHARED, ids[0]);
  for (int i = 1; i < Merges; i++) begin
    do_merge(l, CORE_READ_SHARED, ids[i]);
  end
  run_cycles(2);
  if (view[e_idx[l]].mergeable) fail("mergeable past the limit");
  wait_out(l);
  for (int i = 0; i < Merges; i++) begin
    expect_rsp(l, ids[i], read_grant_alone(), 1'b1);
  end
  send_data(l, 16, 1'b1);
  wait_gone(l);

  // After a unique grant the L1 stores, and a read merged behind the grant is
  // answered with that store once a probe has brought it back
  l = 16;
  do_alloc(l, CORE_READ_UNIQUE, id);
  do_merge(l, CORE_READ_SHARED, id2);
  wait_out(l);
  hold_rsp = 1'b1;
  send_data(l, 16, 1'b1);
  run_cycles(2);
  expect_rsp(l, id, GRANT_UNIQUE, 1'b1);
  expect_rsp(l, id2, read_grant_alone(), 1'b1);
  expect_tag(l, 16, 1'b1);
  hold_rsp = 1'b0;
  for (int i = 0; i < 100 && e_queue[l].size() == 2; i++) one_cycle();
  cur[l] = new_value();
  l1_dirty[l] = 1'b1;
  probes_before = n_reprobe;
  wait_gone(l);
  if (n_reprobe != probes_before + 1) fail("merged read answered without a probe after the grant");

  // A later request for a line held with every token while the L1 may hold
  // it unique sends nothing on the ring and probes before it answers
  l = 17;
  do_alloc(l, CORE_READ_UNIQUE, id);
  wait_out(l);
  expect_rsp(l, id, GRANT_UNIQUE, 1'b1);
  expect_tag(l, 16, 1'b1);
  send_data(l, 16, 1'b1);
  wait_gone(l);
  cur[l] = new_value();
  l1_dirty[l] = 1'b1;
  probes_before = n_reprobe;
  do_alloc(l, CORE_READ_SHARED, id2);
  expect_rsp(l, id2, read_grant_alone(), 1'b1);
  expect_tag(l, 16, 1'b1);
  wait_gone(l);
  if (n_reprobe != probes_before + 1) fail("held line answered without a probe");
  run_cycles(20);
endtask

// ---------------------------------------------------------------------------
// Victims with P collecting their tokens
// ---------------------------------------------------------------------------
task automatic test_collect();
  int l;
  stop_id_t x;
  quiet();

  // Nothing recorded: everything home
  l = 16;
  make_prio_holder(l, 10);
  do_collect(l);
  wait_out(l);
  expect_push(l, 16, 1'b1, line_home(CFG, l_addr[l]), 1'b0);
  send_tok(l, 6);
  wait_gone(l);

  // A writer recorded: everything to it
  l = 17;
  x = stop_at(l, 3);
  make_prio_holder(l, 10);
  do_collect(l);
  wait_out(l);
  send_req(l, REQ_GETM, x);
  run_cycles(2);
  expect_push(l, 16, 1'b1, x, 1'b1);
  send_tok(l, 6);
  wait_gone(l);

  // The victim answers a request before the collect leaves: nothing left to collect
  l = 18;
  make_prio_holder(l, 10);
  hold_inject = 1'b1;
  do_collect(l);
  send_req(l, REQ_GETS, stop_at(l, 1));
  run_cycles(4);
  if (e_valid[l]) fail("collect with nothing to collect kept its entry");
  hold_inject = 1'b0;
  run_cycles(20);
  if (n_abandon != 1) fail("collect not abandoned");
endtask

// ---------------------------------------------------------------------------
// Hand-on after completion
// ---------------------------------------------------------------------------
task automatic test_handon();
  core_id_t id;
  int l;
  stop_id_t x;
  quiet();

  // All 16 tokens and a reader: P and one more token stay
  l = 19;
  x = stop_at(l, 4);
  do_alloc(l, CORE_READ_SHARED, id);
  wait_out(l);
  hold_rsp = 1'b1;
  send_data(l, 16, 1'b1);
  send_req(l, REQ_GETS, x);
  run_cycles(3);
  expect_push(l, 16 - KeptTokens, 1'b0, x, 1'b0);
  expect_tag(l, KeptTokens, 1'b1);
  hold_rsp = 1'b0;
  wait_gone(l);

  // A copy and a reader recorded: everything stays
  l = 20;
  x = stop_at(l, 2);
  do_alloc(l, CORE_READ_SHARED, id);
  wait_out(l);
  wait_back(l);
  hold_rsp = 1'b1;
  send_copy(l, stop_at(l, 5));
  send_req(l, REQ_GETS, x);
  run_cycles(3);
  expect_rsp(l, id, GRANT_SHARED, 1'b1);
  expect_tag(l, 1, 1'b0);
  hold_rsp = 1'b0;
  wait_gone(l);

  // A copy and a writer recorded: the token goes on, the L1 copy goes
  l = 21;
  x = stop_at(l, 2);
  do_alloc(l, CORE_READ_SHARED, id);
  wait_out(l);
  wait_back(l);
  hold_rsp = 1'b1;
  send_copy(l, stop_at(l, 5));
  send_req(l, REQ_GETM, x);
  run_cycles(3);
  expect_rsp(l, id, GRANT_SHARED, 1'b1);
  expect_push(l, 1, 1'b0, x, 1'b1);
  expect_tag(l, 0, 1'b0);
  hold_rsp = 1'b0;
  wait_gone(l);
  if (l1_present[l]) fail("L1 copy kept with no token left");

  // Exclusive grant, then a reader: the L1 is downgraded first
  l = 22;
  x = stop_at(l, 3);
  do_alloc(l, CORE_READ_SHARED, id);
  wait_out(l);
  expect_rsp(l, id, read_grant_alone(), 1'b1);
  send_data(l, 16, 1'b1);
  run_cycles(1);
  send_req(l, REQ_GETS, x);
  expect_push(l, 16 - KeptTokens, 1'b0, x, 1'b0);
  expect_tag(l, KeptTokens, 1'b1);
  wait_gone(l);
  run_cycles(20);
endtask

// ---------------------------------------------------------------------------
// Errors
// ---------------------------------------------------------------------------
int err_count;
error_kinds_t err_kinds;
line_addr_t err_addr;

task automatic watch_error(int cycles);
  err_count = 0;
  for (int i = 0; i < cycles; i++) begin
    one_cycle();
    if (error.kinds != '0) begin
      err_count++;
      err_kinds = error.kinds;
      err_addr  = error.addr;
    end
  end
endtask

// One event with exactly these kinds and the address of line l
task automatic expect_errors_of(string what, error_kinds_t kinds, int l);
  watch_error(3);
  checks++;
  if (err_count != 1) begin
    fail($sformatf("%s: %0d error events, expected one", what, err_count));
  end else if (err_kinds != kinds || err_addr != l_addr[l]) begin
    fail($sformatf("%s: kinds %b at %h, expected %b at %h", what, err_kinds, err_addr, kinds,
                   l_addr[l]));
  end
endtask

task automatic expect_error(string what, error_kind_e kind, int l);
  expect_errors_of(what, error_bit(kind), l);
endtask

// First line from first_line on that uses the ring
task automatic line_on_ring(int ring, int first_line, output int line);
  line = -1;
  for (int l = NumLines - 1; l >= first_line; l--) begin
    if (l_ring[l] == ring) line = l;
  end
  if (line < 0) $fatal(1, "no line on ring %0d from line %0d", ring, first_line);
endtask

// Errors of several takes in one cycle: every kind in one event, the address
// of the lowest kind and on a tie of the first take, ring 0 token first
task automatic test_error_masks();
  core_id_t id;
  int x;
  int y;
  int z;
  quiet();
  expect_errors = 1'b1;

  // A second P on ring 0 beside an overflow on the other ring
  line_on_ring(0, 20, x);
  line_on_ring(Rings - 1, x + 1, y);
  do_alloc(x, CORE_READ_UNIQUE, id);
  do_alloc(y, CORE_READ_UNIQUE, id);
  wait_out(x);
  wait_out(y);
  send_data(x, 5, 1'b1);
  send_data(y, 10, 1'b1);
  sc_data_line[l_ring[x]] = x;
  sc_data[l_ring[x]] = make_take(x, 3, 1'b1, 1'b0, 1'b1, 1'b0, stop_id, stop_id, 1'b0);
  sc_tok_line[l_ring[y]] = y;
  sc_tok[l_ring[y]] = make_take(y, 10, 1'b0, 1'b0, 1'b0, 1'b0, stop_id, stop_id, 1'b0);
  expect_errors_of("second P beside an overflow",
                   error_bit(ERR_MERGE_OVERFLOW) | error_bit(ERR_UNEXPECTED_MESSAGE), y);
  do_reset(2);

  // Overflows on both rings, the ring 0 data take before the ring 1 token take.
  // With one ring both takes are on ring 0 and the token take goes first.
  line_on_ring(0, 20, x);
  line_on_ring(Rings - 1, x + 1, y);
  do_alloc(x, CORE_READ_UNIQUE, id);
  do_alloc(y, CORE_READ_UNIQUE, id);
  wait_out(x);
  wait_out(y);
  send_data(x, 10, 1'b1);
  send_data(y, 10, 1'b1);
  sc_data_line[l_ring[x]] = x;
  sc_data[l_ring[x]] = make_take(x, 10, 1'b0, 1'b0, 1'b1, 1'b0, stop_id, stop_id, 1'b0);
  sc_tok_line[l_ring[y]] = y;
  sc_tok[l_ring[y]] = make_take(y, 10, 1'b0, 1'b0, 1'b0, 1'b0, stop_id, stop_id, 1'b0);
  expect_errors_of("overflows on two rings", error_bit(ERR_MERGE_OVERFLOW), (Rings > 1) ? x : y);
  do_reset(2);

  // Overflows on one ring, the token take before the data take
  line_on_ring(Rings - 1, 20, x);
  line_on_ring(Rings - 1, x + 1, z);
  do_alloc(x, CORE_READ_UNIQUE, id);
  do_alloc(z, CORE_READ_UNIQUE, id);
  wait_out(x);
  wait_out(z);
  send_data(x, 10, 1'b1);
  send_data(z, 10, 1'b1);
  sc_data_line[l_ring[x]] = x;
  sc_data[l_ring[x]] = make_take(x, 10, 1'b0, 1'b0, 1'b1, 1'b0, stop_id, stop_id, 1'b0);
  sc_tok_line[l_ring[z]] = z;
  sc_tok[l_ring[z]] = make_take(z, 10, 1'b0, 1'b0, 1'b0, 1'b0, stop_id, stop_id, 1'b0);
  expect_errors_of("overflows on one ring", error_bit(ERR_MERGE_OVERFLOW), z);
  do_reset(2);

  expect_errors = 1'b0;
  run_cycles(20);
endtask

task automatic test_errors();
  core_id_t id;
  int l;
  quiet();

  // A take for an entry that is not outstanding
  l = 23;
  hold_inject = 1'b1;
  do_alloc(l, CORE_READ_SHARED, id);
  expect_errors = 1'b1;
  send_tok(l, 1);
  expect_error("take before the request left", ERR_UNEXPECTED_MESSAGE, l);
  hold_inject   = 1'b0;
  expect_errors = 1'b0;
  do_reset(2);

  // More than 16 tokens
  l = 24;
  do_alloc(l, CORE_READ_UNIQUE, id);
  wait_out(l);
  send_data(l, 10, 1'b1);
  expect_errors = 1'b1;
  sc_tok_line[l_ring[l]] = l;
  sc_tok[l_ring[l]] = make_take(l, 10, 1'b0, 1'b0, 1'b0, 1'b0, stop_id, stop_id, 1'b0);
  expect_error("merge above 16 tokens", ERR_MERGE_OVERFLOW, l);
  expect_errors = 1'b0;
  do_reset(2);

  // A second P
  l = 25;
  do_alloc(l, CORE_READ_UNIQUE, id);
  wait_out(l);
  send_data(l, 5, 1'b1);
  expect_errors = 1'b1;
  sc_data_line[l_ring[l]] = l;
  sc_data[l_ring[l]] = make_take(l, 5, 1'b1, 1'b0, 1'b1, 1'b0, stop_id, stop_id, 1'b0);
  expect_error("a second P", ERR_UNEXPECTED_MESSAGE, l);
  expect_errors = 1'b0;
  do_reset(2);

  // A copy before the own request came back
  l = 26;
  do_alloc(l, CORE_READ_SHARED, id);
  wait_out(l);
  expect_errors = 1'b1;
  sc_data_line[l_ring[l]] = l;
  sc_data[l_ring[l]] = make_take(l, 1, 1'b0, 1'b0, 1'b1, 1'b1, stop_id, stop_id, 1'b0);
  expect_error("copy before the request came back", ERR_UNEXPECTED_MESSAGE, l);
  expect_errors = 1'b0;
  do_reset(2);

  // The cases below run with the model on: the miss goes on as the error
  // kinds say, and only the token count is no longer conserved

  // Past 16 tokens the miss keeps 16 and completes
  l = 23;
  do_alloc(l, CORE_READ_UNIQUE, id);
  wait_out(l);
  ring_broken = 1'b1;
  expect_rsp(l, id, GRANT_UNIQUE, 1'b1);
  expect_tag(l, 16, 1'b1);
  send_data(l, 10, 1'b1);
  sc_tok_line[l_ring[l]] = l;
  sc_tok[l_ring[l]] = make_take(l, 10, 1'b0, 1'b0, 1'b0, 1'b0, stop_id, stop_id, 1'b0);
  expect_error("merge above 16 tokens, going on", ERR_MERGE_OVERFLOW, l);
  wait_gone(l);
  do_reset(2);
  ring_broken = 1'b0;

  // A second P is taken with its tokens, and the miss completes on the sum
  l = 24;
  do_alloc(l, CORE_READ_UNIQUE, id);
  wait_out(l);
  ring_broken = 1'b1;
  expect_rsp(l, id, GRANT_UNIQUE, 1'b1);
  expect_tag(l, 16, 1'b1);
  send_data(l, 5, 1'b1);
  sc_data_line[l_ring[l]] = l;
  sc_data[l_ring[l]] = make_take(l, 3, 1'b1, 1'b1, 1'b1, 1'b0, stop_id, stop_id, 1'b0);
  expect_error("a second P, going on", ERR_UNEXPECTED_MESSAGE, l);
  send_tok(l, 8);
  wait_gone(l);
  do_reset(2);
  ring_broken = 1'b0;

  // A second P past 16 tokens: both kinds are reported in one event
  l = 21;
  do_alloc(l, CORE_READ_UNIQUE, id);
  wait_out(l);
  ring_broken = 1'b1;
  expect_rsp(l, id, GRANT_UNIQUE, 1'b1);
  expect_tag(l, 16, 1'b1);
  send_data(l, 10, 1'b1);
  sc_data_line[l_ring[l]] = l;
  sc_data[l_ring[l]] = make_take(l, 10, 1'b1, 1'b0, 1'b1, 1'b0, stop_id, stop_id, 1'b0);
  expect_errors_of("second P past 16 tokens",
                   error_bit(ERR_MERGE_OVERFLOW) | error_bit(ERR_UNEXPECTED_MESSAGE), l);
  wait_gone(l);
  do_reset(2);
  ring_broken = 1'b0;

  // A reader takes its own answer that is dirty without P: taken, kept clean
  l = 25;
  do_alloc(l, CORE_READ_SHARED, id);
  wait_out(l);
  ring_broken = 1'b1;
  expect_rsp(l, id, GRANT_SHARED, 1'b1);
  expect_tag(l, 2, 1'b0);
  sc_data_line[l_ring[l]] = l;
  sc_data[l_ring[l]] = make_take(l, 2, 1'b0, 1'b1, 1'b1, 1'b0, stop_id, stop_id, 1'b0);
  expect_error("dirty answer without P", ERR_UNEXPECTED_MESSAGE, l);
  wait_gone(l);
  do_reset(2);
  ring_broken = 1'b0;

  // The same for a copy
  l = 26;
  do_alloc(l, CORE_READ_SHARED, id);
  wait_out(l);
  wait_back(l);
  ring_broken = 1'b1;
  expect_rsp(l, id, GRANT_SHARED, 1'b1);
  expect_tag(l, 1, 1'b0);
  sc_data_line[l_ring[l]] = l;
  sc_data[l_ring[l]] = make_take(l, 1, 1'b0, 1'b1, 1'b1, 1'b1, stop_at(l, 3), stop_at(l, 3), 1'b0);
  expect_error("dirty copy without P", ERR_UNEXPECTED_MESSAGE, l);
  wait_gone(l);
  do_reset(2);
  ring_broken = 1'b0;

  // A writer that holds P takes a dirty message without P: its dirty bit is dropped
  l = 22;
  do_alloc(l, CORE_READ_UNIQUE, id);
  wait_out(l);
  ring_broken = 1'b1;
  expect_rsp(l, id, GRANT_UNIQUE, 1'b1);
  expect_tag(l, 16, 1'b1);
  send_data(l, 6, 1'b1);
  sc_data_line[l_ring[l]] = l;
  sc_data[l_ring[l]] = make_take(l, 10, 1'b0, 1'b1, 1'b1, 1'b0, stop_id, stop_id, 1'b0);
  expect_error("dirty data without P to a holder of P", ERR_UNEXPECTED_MESSAGE, l);
  wait_gone(l);
  if (c_dirty[l]) fail("dirty bit of a message without P kept");
  do_reset(2);
  ring_broken = 1'b0;

  // And the file works normally afterwards
  l = 27;
  do_alloc(l, CORE_READ_SHARED, id);
  wait_out(l);
  expect_rsp(l, id, read_grant_alone(), 1'b1);
  send_data(l, 16, 1'b1);
  wait_gone(l);
  run_cycles(20);
endtask

// ---------------------------------------------------------------------------
// Every entry busy while takes and requests arrive every cycle
// ---------------------------------------------------------------------------
task automatic test_full();
  core_id_t id;
  int full_cycles;
  quiet();
  p_ready = 80;
  for (int l = 0; l < Entries; l++) begin
    do_alloc(l, CORE_READ_UNIQUE, id);
  end
  for (int l = 0; l < Entries; l++) begin
    wait_out(l);
  end
  for (int l = 0; l < Entries; l++) begin
    send_data(l, 1, 1'b1);
  end
  full_cycles = 0;
  for (int i = 0; i < 600; i++) begin
    for (int r = 0; r < Rings; r++) begin
      int l;
      do begin
        l = int'($urandom % Entries);
      end while (l_ring[l] != r);
      sc_req_line[r]   = l;
      sc_req_kind[r]   = ring_req_kind_e'($urandom % 3);
      sc_req_source[r] = other_stop();
      do begin
        l = int'($urandom % Entries);
      end while (l_ring[l] != r);
      // two tokens stay outside, so no entry completes
      if (view[e_idx[l]].take_all && w_tokens[l] > 2) begin
        sc_tok_line[r] = l;
        sc_tok[r] = make_take(l, 1, 1'b0, 1'b0, 1'b0, 1'b0, stop_id, stop_id, 1'b0);
      end
    end
    one_cycle();
    if (alloc_ready || collect_ready) fail("ready with every entry in use");
    full_cycles++;
  end
  checks += full_cycles;
  drain();
  run_cycles(20);
endtask

// ---------------------------------------------------------------------------
// Reset in mid-traffic, and work in the first cycle after it
// ---------------------------------------------------------------------------
task automatic test_reset();
  set_random(1);
  for (int k = 0; k < 4; k++) begin
    int l;
    run_cycles(300 + int'($urandom % 1200));
    do_reset(1 + int'($urandom % 4));
    l = int'($urandom % NumLines);
    sc_alloc_line = l;
    sc_alloc_kind = CORE_READ_SHARED;
    one_cycle();
    run_cycles(2);
    checks++;
    if (!e_valid[l]) fail("allocation right after reset not taken");
  end
  run_cycles(1500);
  drain();
  run_cycles(20);
endtask

task automatic test_random();
  int level;
  int length;
  level = int'($urandom % 3);
  if (!$value$plusargs("cycles=%d", length)) length = 12000;
  set_random(level);
  if (level == 2) p_ready = 40;
  run_cycles(length);
  drain();
  run_cycles(20);
endtask

// A request held behind queued data. The stand-in queue holds data messages
// of the request's line group, and a stream pushes one more every cycle while
// the oldest leaves, so the group is never empty. The request waits only for
// the messages queued before it, and for messages of its own line queued
// before or while it waits.
task automatic wait_offered(int l, int limit, output int waited);
  waited = 0;
  while (!(e_valid[l] && e_out[l]) && waited < limit) begin
    one_cycle();
    waited++;
  end
endtask

task automatic hold_miss(int l, output core_id_t id);
  sc_alloc_line = l;
  sc_alloc_kind = CORE_READ_SHARED;
  one_cycle();
  id = core_id_t'(next_core_id);
endtask

task automatic hold_complete(int l, core_id_t id);
  expect_rsp(l, id, read_grant_alone(), 1'b1);
  expect_tag(l, 16, 1'b1);
  send_data(l, 16, 1'b1);
  wait_gone(l);
endtask

// The request is held while its line's message is queued and leaves soon after
task automatic hold_own(int l, int ahead);
  int waited;
  run_cycles(3 * ahead + 20);
  if (e_out[l]) fail($sformatf("line %0d: request left ahead of its own line's data", l));
  sc_qleave_kept = 1'b1;
  one_cycle();
  wait_offered(l, 20, waited);
  if (!e_out[l]) begin
    fail($sformatf("line %0d: request still held after its line's data left", l));
  end else if (waited > 4) begin
    fail($sformatf("line %0d: request left %0d cycles after its line's data", l, waited));
  end
endtask

task automatic test_hold();
  core_id_t id;
  int l;
  int waited;
  int ahead;
  quiet();

  // Six messages of the group ahead of the miss, then the stream
  l = 0;
  ahead = 6;
  q_stream_line = l;
  q_stream_keep = l_addr[l];
  q_stream = 1'b1;
  run_cycles(ahead);
  q_stream_leave = 1'b1;
  hold_miss(l, id);
  wait_offered(l, 3 * ahead + 20, waited);
  if (!e_out[l]) fail($sformatf("line %0d: request held for %0d cycles behind a stream", l, waited));
  else if (waited > ahead + 8) fail($sformatf("line %0d: request held for %0d cycles", l, waited));
  if (!oq_holds(l_ring[l], queued_group(l_addr[l]), -1)) fail("the stream's group ran empty");
  $display("hold: request of line %0d left %0d cycles after its miss, behind %0d messages", l,
           waited, ahead);
  hold_complete(l, id);

  // A message of the line itself pushed while the request waits
  l = 2;
  q_stream_line = l;
  q_stream_keep = l_addr[l];
  run_cycles(ahead);
  hold_miss(l, id);
  run_cycles(2);
  sc_qpush_own = 1'b1;
  hold_own(l, ahead);
  hold_complete(l, id);

  // And one queued before the miss
  l = 4;
  q_stream_line = l;
  q_stream_keep = l_addr[l];
  sc_qpush_own = 1'b1;
  run_cycles(ahead);
  hold_miss(l, id);
  hold_own(l, ahead);
  hold_complete(l, id);

  // The stream stops and the queue drains
  q_stream = 1'b0;
  q_stream_leave = 1'b0;
  q_flush = 1'b1;
  while (oq.size() != 0) one_cycle();
  q_flush = 1'b0;
  drain();
  run_cycles(4);
endtask
