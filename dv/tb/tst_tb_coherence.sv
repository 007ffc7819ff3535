// Coherence rules of one agent, checked at its L1 ports and ring links
module tst_tb_coherence #(
  parameter tst_pkg::tst_cfg_t CFG = tst_pkg::TstCfgDefault,
  parameter type core_req_t = tst_pkg::core_req_t,
  parameter type core_wb_t = tst_pkg::core_wb_t,
  parameter type core_rsp_t = tst_pkg::core_rsp_t,
  parameter type probe_t = tst_pkg::probe_t,
  parameter type probe_rsp_t = tst_pkg::probe_rsp_t,
  parameter type ring_data_t = tst_pkg::ring_data_t
) (
  input logic                    clk_i,
  input logic                    rst_ni,
  input tst_pkg::stop_id_t       stop_id_i,
  input logic                    core_req_valid_i,
  input logic                    core_req_ready_i,
  input core_req_t               core_req_i,
  input logic                    core_wb_valid_i,
  input logic                    core_wb_ready_i,
  input core_wb_t                core_wb_i,
  input logic                    core_rsp_valid_i,
  input logic                    core_rsp_ready_i,
  input core_rsp_t               core_rsp_i,
  input logic                    probe_valid_i,
  input logic                    probe_ready_i,
  input probe_t                  probe_i,
  input logic                    probe_rsp_valid_i,
  input logic                    probe_rsp_ready_i,
  input probe_rsp_t              probe_rsp_i,
  input ring_data_t        [1:0] data_link_i      [CFG.NUM_STOPS]
);

  import tst_pkg::*;
  import tst_tb_pkg::*;

  localparam int unsigned Stops = CFG.NUM_STOPS;
  localparam int unsigned Rings = CFG.RING_COUNT;
  localparam int unsigned Ids = 2 ** CoreIdBits;

  // What the L1 may hold as the L2 can tell from its ports. Silent drops of
  // clean copies do not show, so this is an upper bound of the L1's copy.
  typedef enum int {
    MAY_NONE,
    MAY_SHARED,
    MAY_UNIQUE
  } may_hold_e;

  typedef struct {
    line_addr_t addr;
    probe_kind_e kind;
  } probe_entry_t;

  int unsigned stop;
  assign stop = 32'(stop_id_i);

  may_hold_e may_hold[line_addr_t];
  bit reported[line_addr_t];
  line_addr_t id_addr[Ids];
  core_req_kind_e id_kind[Ids];
  longint unsigned id_offer[Ids];
  longint unsigned unique_cycle[line_addr_t];
  bit offer_open;
  probe_entry_t probe_q[$];
  bit rsp_in_beat;
  bit answer_in_beat;
  bit answer_had_copy;
  bit wb_in_beat;
  bit blind;

  // Memory contents as the home stops take lines back, and the data messages
  // this stop sent in the cycle. Those are checked at the falling edge, once
  // the L1 model's store of the cycle is in the reference model.
  line_data_t memory[line_addr_t];
  ring_data_t [1:0] link_prev[Stops];
  ring_data_t sent[$];

  function automatic may_hold_e held(line_addr_t addr);
    return may_hold.exists(addr) ? may_hold[addr] : MAY_NONE;
  endfunction

  function automatic void set_held(line_addr_t addr, may_hold_e value);
    if (value != held(addr)) reported.delete(addr);
    if (value == MAY_NONE) may_hold.delete(addr);
    else may_hold[addr] = value;
  endfunction

  function automatic bit exempt(line_addr_t addr);
    return poison.exists(addr) || planted.exists(addr) || data_undefined.exists(addr);
  endfunction

  function automatic line_data_t memory_value(line_addr_t addr);
    return memory.exists(addr) ? memory[addr] : env::line_value(addr, 0);
  endfunction

  function automatic int unsigned upstream(int unsigned at, int unsigned ring);
    return ring == 0 ? (at + Stops - 1) % Stops : (at + 1) % Stops;
  endfunction

  // A message that left this stop as it came in, perhaps one token lighter or
  // turned round at its fdest as a return, was not sent here
  function automatic bit passed_on(ring_data_t in_msg, ring_data_t out_msg);
    return in_msg.valid && out_msg.valid && in_msg.addr == out_msg.addr &&
        in_msg.prio == out_msg.prio && in_msg.data == out_msg.data &&
        (out_msg.tokens == in_msg.tokens || out_msg.tokens + 1 == in_msg.tokens) &&
        (in_msg.fdest == out_msg.fdest ||
         32'(in_msg.fdest) == stop && 32'(out_msg.dest) == home_stop(in_msg.addr));
  endfunction

  // Port events of one cycle
  function automatic void watch_ports();
    if (core_req_valid_i && !offer_open) id_offer[core_req_i.id] = now;
    offer_open = core_req_valid_i && !core_req_ready_i;
    if (core_req_valid_i && core_req_ready_i) begin
      id_addr[core_req_i.id] = core_req_i.addr;
      id_kind[core_req_i.id] = core_req_i.kind;
    end

    if (probe_valid_i && probe_ready_i) begin
      probe_entry_t entry;
      entry.addr = probe_i.addr;
      entry.kind = probe_i.kind;
      probe_q.push_back(entry);
    end

    // A downgrade answer never raises what the L1 may hold, because the
    // answer can come from the writeback buffer of a line already given up
    if (probe_rsp_valid_i && probe_rsp_ready_i && probe_q.size() != 0) begin
      if (!answer_in_beat) answer_had_copy = probe_rsp_i.had_copy;
      answer_in_beat = !probe_rsp_i.last;
      if (probe_rsp_i.last) begin
        probe_entry_t entry = probe_q.pop_front();
        if (entry.kind == PROBE_INVALIDATE || !answer_had_copy) set_held(entry.addr, MAY_NONE);
        else if (held(entry.addr) == MAY_UNIQUE) set_held(entry.addr, MAY_SHARED);
      end
    end

    if (core_wb_valid_i && core_wb_ready_i) begin
      if (!wb_in_beat) set_held(core_wb_i.addr, MAY_NONE);
      wb_in_beat = !core_wb_i.last;
    end

    if (core_rsp_valid_i && core_rsp_ready_i) begin
      line_addr_t addr = id_addr[core_rsp_i.id];
      if (!rsp_in_beat && !blind && !exempt(addr)) check_answer(addr, 32'(core_rsp_i.id), core_rsp_i.has_data);
      rsp_in_beat = !core_rsp_i.last;
      if (core_rsp_i.last) begin
        set_held(addr, core_rsp_i.grant == GRANT_UNIQUE ? MAY_UNIQUE : MAY_SHARED);
        if (core_rsp_i.grant == GRANT_UNIQUE) unique_cycle[addr] = now;
      end
    end
  endfunction

  // A request offered before a unique grant of its line was taken is answered
  // after a probe has taken the copy back. An upgrade carries data exactly
  // when the line counts as not held by the L1.
  function automatic void check_answer(line_addr_t addr, int unsigned id, bit has_data);
    if (held(addr) == MAY_UNIQUE && unique_cycle.exists(addr) && id_offer[id] <= unique_cycle[addr])
    begin
      env::fail($sformatf(
                "stop %0d: %s %0d of line %h, offered in cycle %0d, answered without a probe after the unique grant taken in cycle %0d",
                stop, id_kind[id].name(), id, addr, id_offer[id], unique_cycle[addr]));
    end else if (id_kind[id] == CORE_UPGRADE && held(addr) == MAY_SHARED && has_data) begin
      env::fail($sformatf(
                "stop %0d: upgrade %0d of line %h answered with data while the L1 holds its shared copy",
                stop, id, addr));
    end else if (id_kind[id] == CORE_UPGRADE && held(addr) == MAY_NONE && !has_data) begin
      env::fail($sformatf(
                "stop %0d: upgrade %0d of line %h answered without data while the L1 holds no copy",
                stop, id, addr));
    end
  endfunction

  // Lines taken home by the memory stops, and the data messages this stop sent
  function automatic void watch_links();
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      ring_data_t in_msg = link_prev[upstream(stop, ring)][ring];
      ring_data_t out_msg = data_link_i[stop][ring];
      if (out_msg.valid && !passed_on(in_msg, out_msg)) sent.push_back(out_msg);
    end
    for (int unsigned at = 0; at < Stops; at++) begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        ring_data_t msg = data_link_i[upstream(at, ring)][ring];
        if (stop_kind(at) == STOP_MEM && msg.valid && 32'(msg.dest) == at &&
            32'(msg.fdest) == at && home_stop(msg.addr) == at &&
            msg.tokens == 5'(TokensPerLine)) begin
          memory[msg.addr] = msg.data;
        end
      end
    end
    for (int unsigned at = 0; at < Stops; at++) link_prev[at] = data_link_i[at];
  endfunction

  // A message carries the line as it is when it leaves. With P it is dirty
  // unless memory holds that line.
  function automatic void check_sent(ring_data_t msg);
    if (exempt(msg.addr)) return;
    if (msg.data != env::ref_value(msg.addr)) begin
      env::fail($sformatf(
                "stop %0d sends line %h with %s, latest is %s",
                stop,
                msg.addr,
                env::describe_value(msg.addr, msg.data),
                env::describe_value(msg.addr, env::ref_value(msg.addr))
                ));
      env::dump_events(msg.addr);
    end else if (msg.prio && !msg.dirty && msg.data != memory_value(msg.addr)) begin
      env::fail($sformatf(
                "stop %0d sends line %h with P clean to stop %0d while memory holds %s, not %s",
                stop,
                msg.addr,
                msg.dest,
                env::describe_value(msg.addr, memory_value(msg.addr)),
                env::describe_value(msg.addr, msg.data)
                ));
      env::dump_events(msg.addr);
    end
  endfunction

  // Probe rules: every token stays while the L1 may hold the line unique, and
  // one stays while it may hold a copy
  function automatic void check_tokens();
    foreach (may_hold[addr]) begin
      may_hold_e level = may_hold[addr];
      int tokens;
      if (exempt(addr) || reported.exists(addr)) continue;
      tokens = env::mon_hold(stop, addr);
      if (level == MAY_UNIQUE && !env::holds_all(stop, addr)) begin
        env::fail($sformatf(
                  "stop %0d holds %0d tokens of line %h while its L1 may hold it unique, without a downgrade probe",
                  stop, tokens, addr));
        reported[addr] = 1'b1;
        env::dump_events(addr);
      end else if (tokens <= 0) begin
        env::fail($sformatf(
                  "stop %0d gave up every token of line %h while its L1 may hold it %s, without an invalidate probe",
                  stop, addr, level == MAY_UNIQUE ? "unique" : "shared"));
        reported[addr] = 1'b1;
        env::dump_events(addr);
      end
    end
  endfunction

  // Test-made beats on the L1 channels put the port view out of step for good
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      may_hold.delete();
      reported.delete();
      probe_q.delete();
      unique_cycle.delete();
      memory.delete();
      sent.delete();
      link_prev = '{default: '0};
      offer_open = 1'b0;
      rsp_in_beat = 1'b0;
      answer_in_beat = 1'b0;
      wb_in_beat = 1'b0;
      blind = 1'b0;
    end else begin
      if (l1_extra_answer[stop].size() != 0 || l1_extra_wb[stop].size() != 0) blind = 1'b1;
      watch_ports();
      watch_links();
    end
  end

  always @(negedge clk_i) begin
    if (rst_ni) begin
      foreach (sent[index]) check_sent(sent[index]);
      if (!blind) check_tokens();
    end
    sent.delete();
  end

endmodule
