// Outbound queue of one ring: takes one descriptor a cycle, the pipeline's
// first and the MSHR file's or the evict unit's in the cycles it leaves free,
// and keeps them in decision order in a RAM until the issue window has room.
// A descriptor that finds the RAM empty goes straight to the window. The queue
// also counts, in flops, the data messages queued or in the window per line
// group and epoch, so the MSHR file can hold local requests behind them, and
// the L1 probes per group that the core port cannot see yet, so it can hold
// misses.
module tst_snoop_outq #(
  parameter  tst_pkg::tst_cfg_t CFG      = tst_pkg::TstCfgDefault,
  parameter  type               desc_t   = tst_snoop_pkg::snoop_desc_t,
  localparam int unsigned       Depth    = CFG.RSP_QUEUE_DEPTH,
  localparam int unsigned       PtrBits  = $clog2(Depth),
  localparam int unsigned       PoolBits = tst_snoop_pkg::PoolIdxBits + 1,
  localparam int unsigned       OpenBits = tst_snoop_pkg::OpenIdxBits + 1
) (
  input  logic                                                    clk_i,
  input  logic                                                    rst_ni,
  input  logic                                                    active_i,
  // pushes
  input  logic                                                    pipe_push_valid_i,
  input  desc_t                                                   pipe_push_i,
  input  logic                                                    mshr_out_valid_i,
  input  tst_pkg::out_desc_t                                      mshr_out_i,
  output logic                                                    mshr_out_ready_o,
  input  logic                                                    evict_out_valid_i,
  input  tst_pkg::out_desc_t                                      evict_out_i,
  output logic                                                    evict_out_ready_o,
  output tst_pkg::victim_event_t                                  victim_pushed_o,
  input  tst_pkg::busy_line_t    [      tst_pkg::SnoopStages-1:0] busy_i,
  // open-message table
  input  logic                                                    open_free_valid_i,
  input  logic                   [tst_snoop_pkg::OpenIdxBits-1:0] open_free_idx_i,
  input  logic                   [                  OpenBits-1:0] open_free_count_i,
  output logic                                                    push_valid_o,
  output desc_t                                                   push_o,
  // issue window
  input  logic                   [                  PoolBits-1:0] pool_free_i,
  input  logic                   [                  PoolBits-1:0] pool_count_i,
  output logic                                                    insert_valid_o,
  output desc_t                                                   insert_o,
  // data messages injected, and the groups' counts for the MSHR file
  input  logic                                                    data_left_i,
  input  tst_pkg::line_addr_t                                     data_left_addr_i,
  input  logic                                                    data_left_epoch_i,
  output tst_pkg::queued_view_t                                   queued_o,
  output tst_pkg::queued_push_t                                   queued_push_o,
  input  tst_pkg::queued_lines_t                                  flip_i,
  // probes taken by the core port, and the lines whose probe it has not taken
  input  logic                                                    probe_left_i,
  input  tst_pkg::line_addr_t                                     probe_left_addr_i,
  output tst_pkg::queued_lines_t                                  probing_o
);

  import tst_pkg::*;

  localparam int unsigned CountBits = PtrBits + 1;
  localparam int unsigned Width = $bits(desc_t);

  logic [  PtrBits-1:0] wr_ptr_q;
  logic [  PtrBits-1:0] rd_ptr_q;
  logic [CountBits-1:0] count_q;
  logic                 rd_pending_q;
  logic                 rr_evict_q;

  // Occupancy counts the RAM, the read in flight and the window
  logic [  CountBits:0] total;
  logic                 room;

  assign total = (CountBits + 1)'(count_q) + (CountBits + 1)'(rd_pending_q) +
                 (CountBits + 1)'(pool_count_i);
  assign room = total < (CountBits + 1)'(Depth);

  // Messages that passing requests may still join
  /* verilator lint_off UNUSEDSIGNAL */
  // Only a few fields of the descriptor decide
  function automatic logic mergeable(out_desc_t d);
    return d.prio || ((d.data_src != SRC_NONE) && (d.tokens >= token_count_t'(2)) &&
                      !d.store_pending);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The MSHR file pushes hand-ons and forwards, the evict unit victim messages;
  // every victim message can still be changed by a passing request. Every
  // message that reads the victim buffer releases its entry, a COLLECT's
  // hand-on from the MSHR file included, because the evict unit waits for a
  // release exactly then.
  function automatic desc_t from_unit(out_desc_t d, logic victim, logic open_valid,
                                      logic [tst_snoop_pkg::OpenIdxBits-1:0] open_idx);
    desc_t r;
    r                = '0;
    r.desc           = d;
    r.victim_wait    = (d.data_src == SRC_VICTIM);
    r.victim_release = d.data_src == SRC_VICTIM;
    r.turn           = victim && !d.prio;
    r.open_valid     = open_valid && (victim || mergeable(d));
    r.open_idx       = open_idx;
    return r;
  endfunction

  function automatic logic line_busy(tst_pkg::busy_line_t [SnoopStages-1:0] busy, line_addr_t addr);
    logic hit;
    hit = 1'b0;
    for (int s = 0; s < SnoopStages; s++) begin
      hit = hit || (busy[s].valid && (busy[s].addr == addr));
    end
    return hit;
  endfunction

  // MSHR and evict pushes share the cycles the pipeline leaves free, and wait
  // while their line is in the pipeline (local order). The MSHR file raises a
  // push only for a line outside the pipeline, so only the evict unit's held
  // offers are compared here. That keeps the busy compare off the MSHR file's
  // path from its arbiter through this ready and back.
  logic open_room;
  logic evict_busy;
  logic mshr_ok;
  logic evict_ok;
  logic mshr_grant;
  logic evict_grant;

  assign open_room  = open_free_count_i > OpenBits'(tst_snoop_pkg::OpenReserve);
  assign evict_busy = line_busy(busy_i, evict_out_i.addr);
  assign mshr_ok    = !mergeable(mshr_out_i) || open_room;
  assign evict_ok   = open_room && !evict_busy;

  always_comb begin
    mshr_out_ready_o  = 1'b0;
    evict_out_ready_o = 1'b0;
    if (active_i && !pipe_push_valid_i && room) begin
      mshr_out_ready_o  = mshr_ok && !(evict_out_valid_i && evict_ok && rr_evict_q);
      evict_out_ready_o = evict_ok && !(mshr_out_valid_i && mshr_ok && !rr_evict_q);
    end
    mshr_grant  = mshr_out_valid_i && mshr_out_ready_o;
    evict_grant = evict_out_valid_i && evict_out_ready_o;
  end

  assign victim_pushed_o.valid = evict_grant;
  assign victim_pushed_o.idx   = evict_out_i.victim;

  // Every push takes its group's current epoch
  queued_lines_t epoch_q;

  always_comb begin
    push_valid_o = pipe_push_valid_i || mshr_grant || evict_grant;
    if (pipe_push_valid_i) begin
      push_o = pipe_push_i;
    end else if (mshr_grant) begin
      push_o = from_unit(mshr_out_i, 1'b0, open_free_valid_i, open_free_idx_i);
    end else begin
      push_o = from_unit(evict_out_i, 1'b1, open_free_valid_i, open_free_idx_i);
    end
    push_o.epoch = epoch_q[queued_group(push_o.desc.addr)];
  end

  // RAM or straight to the window
  logic  bypass;
  logic  ram_write;
  logic  ram_read;
  desc_t ram_rdata;

  assign bypass    = push_valid_o && (count_q == '0) && !rd_pending_q && (pool_free_i != '0);
  assign ram_write = push_valid_o && !bypass;

  always_comb begin
    insert_valid_o = rd_pending_q || bypass;
    insert_o       = rd_pending_q ? ram_rdata : push_o;
  end

  // One read in flight, started only when the window will have a slot for it
  assign ram_read = (count_q != '0) &&
                    ((PoolBits + 1)'(pool_free_i) > (PoolBits + 1)'(insert_valid_o));

  // The RAM is left alone while reset is asserted, whatever the pointers hold
  // before the first clock edge
  tst_ram_1r1w #(
    .DEPTH(Depth),
    .WIDTH(Width)
  ) u_ram (
    .clk_i  (clk_i),
    .re_i   (ram_read && rst_ni),
    .raddr_i(rd_ptr_q),
    .rdata_o(ram_rdata),
    .we_i   (ram_write && rst_ni),
    .waddr_i(wr_ptr_q),
    .wdata_i(push_o),
    .wmask_i('1)
  );

  function automatic logic [PtrBits-1:0] next_ptr(logic [PtrBits-1:0] ptr);
    return (ptr == PtrBits'(Depth - 1)) ? '0 : ptr + PtrBits'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      count_q      <= '0;
      rd_pending_q <= 1'b0;
      rr_evict_q   <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (ram_read) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      count_q      <= count_q + CountBits'(ram_write) - CountBits'(ram_read);
      rd_pending_q <= ram_read;
      if (mshr_grant) begin
        rr_evict_q <= 1'b1;
      end else if (evict_grant) begin
        rr_evict_q <= 1'b0;
      end
    end
  end

  // Queued data messages per line group and epoch. A count includes a message
  // from the cycle after its push until the cycle after it left, so every
  // flag the MSHR file reads is a flop and the request injection stays off the
  // push path. An epoch flips on request only while the other one is empty,
  // so the old epoch holds exactly the messages pushed up to the flip.
  localparam int unsigned HeldBits = $clog2(Depth + 1);

  logic          [QueuedGroups-1:0][1:0][HeldBits-1:0] held_q;
  logic          [QueuedGroups-1:0][1:0][HeldBits-1:0] held_d;
  queued_lines_t                                       epoch_d;
  queued_lines_t                                       queued_q;
  queued_lines_t [1:0]                                 empty_q;
  queued_left_t                                        left_q;
  logic                                                data_push;
  queued_group_t                                       push_group;
  queued_group_t                                       left_group;

  assign data_push  = push_valid_o && (push_o.desc.data_src != SRC_NONE);
  assign push_group = queued_group(push_o.desc.addr);
  assign left_group = queued_group(data_left_addr_i);

  always_comb begin
    for (int g = 0; g < QueuedGroups; g++) begin
      held_d[g]  = held_q[g];
      epoch_d[g] = epoch_q[g] ^ (flip_i[g] && empty_q[!epoch_q[g]][g]);
      for (int e = 0; e < 2; e++) begin
        if (data_push && push_group == queued_group_t'(g) && epoch_q[g] == 1'(e)) begin
          held_d[g][e] = held_d[g][e] + HeldBits'(1);
        end
        if (data_left_i && left_group == queued_group_t'(g) && data_left_epoch_i == 1'(e)) begin
          held_d[g][e] = held_d[g][e] - HeldBits'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= '0;
      epoch_q  <= '0;
      queued_q <= '0;
      empty_q  <= '1;
      left_q   <= '0;
    end else begin
      held_q  <= held_d;
      epoch_q <= epoch_d;
      for (int g = 0; g < QueuedGroups; g++) begin
        queued_q[g]   <= held_d[g] != '0;
        empty_q[0][g] <= held_d[g][0] == '0;
        empty_q[1][g] <= held_d[g][1] == '0;
      end
      left_q.valid <= data_left_i;
      left_q.addr  <= data_left_addr_i;
      left_q.epoch <= data_left_epoch_i;
    end
  end

  assign queued_o.queued = queued_q;
  assign queued_o.epoch  = epoch_q;
  assign queued_o.empty  = empty_q;
  assign queued_o.left   = left_q;

  // Data pushes from the pipeline and the evict unit. The MSHR file knows its
  // own pushes, and no entry pushes for a line while another waits to inject.
  assign queued_push_o.valid = (pipe_push_valid_i && pipe_push_i.desc.data_src != SRC_NONE) ||
      (evict_grant && evict_out_i.data_src != SRC_NONE);
  assign queued_push_o.addr = pipe_push_valid_i ? pipe_push_i.desc.addr : evict_out_i.addr;

  // Probes per line group, from the decision until the core port's probe
  // service takes them. Both events are registered first, so a group bit is
  // set from the second cycle after the decision, while the line is still in
  // stage 3, and stays set until the service's own queue shows the probe.
  logic                                           probe_push_q;
  queued_group_t                                  probe_push_group_q;
  logic                                           probe_left_q;
  queued_group_t                                  probe_left_group_q;
  logic          [QueuedGroups-1:0][HeldBits-1:0] probes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_push_q       <= 1'b0;
      probe_push_group_q <= '0;
      probe_left_q       <= 1'b0;
      probe_left_group_q <= '0;
      probes_q           <= '0;
    end else begin
      probe_push_q       <= pipe_push_valid_i && pipe_push_i.probe;
      probe_push_group_q <= queued_group(pipe_push_i.desc.addr);
      probe_left_q       <= probe_left_i;
      probe_left_group_q <= queued_group(probe_left_addr_i);
      for (int g = 0; g < QueuedGroups; g++) begin
        probes_q[g] <= probes_q[g] +
            HeldBits'(probe_push_q && (probe_push_group_q == queued_group_t'(g))) -
            HeldBits'(probe_left_q && (probe_left_group_q == queued_group_t'(g)));
      end
    end
  end

  always_comb begin
    for (int g = 0; g < QueuedGroups; g++) begin
      probing_o[g] = probes_q[g] != '0;
    end
  end

`ifndef SYNTHESIS
  logic left_group_held;
  logic push_group_full;
  logic mshr_busy;
  always_comb begin
    mshr_busy       = line_busy(busy_i, mshr_out_i.addr);
    left_group_held = held_q[left_group][data_left_epoch_i] != '0;
    push_group_full = held_q[push_group][push_o.epoch] == HeldBits'(Depth);
  end

  a_data_left_was_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_left_i |-> left_group_held)
  else
    $error(
        "tst_snoop_outq: data message for line %h left without being counted in epoch %0d",
        data_left_addr_i,
        data_left_epoch_i
    );

  a_queued_push_unit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    queued_push_o.valid == (data_push && !mshr_grant) &&
        (!queued_push_o.valid || queued_push_o.addr == push_o.desc.addr))
  else $error("tst_snoop_outq: data push for line %h reported wrongly", push_o.desc.addr);

  a_data_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_push |-> !push_group_full)
  else $error("tst_snoop_outq: queued data count of line %h overflows", push_o.desc.addr);

  a_probe_left_was_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    probe_left_q |-> probes_q[probe_left_group_q] != '0 ||
                     (probe_push_q && probe_push_group_q == probe_left_group_q))
  else $error("tst_snoop_outq: probe of group %0d taken uncounted", probe_left_group_q);

  a_probe_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    probe_push_q |-> probes_q[probe_push_group_q] != HeldBits'(Depth))
  else $error("tst_snoop_outq: probe count of group %0d overflows", probe_push_group_q);

  a_queue_within_protocol_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) total <= (CountBits + 1)'(Depth))
  else $error("tst_snoop_outq: %0d descriptors queued, bound is %0d", total, Depth);

  a_pipeline_push_finds_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pipe_push_valid_i |-> count_q < CountBits'(Depth))
  else $error("tst_snoop_outq: pipeline push into a full queue");

  a_mshr_push_line_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_grant |-> !mshr_busy)
  else $error("tst_snoop_outq: MSHR push for line %h in the snoop pipeline", mshr_out_i.addr);

  a_evict_push_line_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evict_grant |-> !evict_busy)
  else $error("tst_snoop_outq: evict push for line %h in the snoop pipeline", evict_out_i.addr);

  a_mshr_push_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mshr_out_valid_i && !mshr_out_ready_o |=> mshr_out_valid_i && $stable(
      mshr_out_i
  ))
  else $error("tst_snoop_outq: MSHR push withdrawn before it was taken");

  a_unit_push_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_valid_o |-> push_o.desc.tokens != '0 && push_o.desc.tokens <= 5'd16 &&
                     (!push_o.desc.prio || push_o.desc.data_src != SRC_NONE))
  else $error("tst_snoop_outq: malformed descriptor for line %h", push_o.desc.addr);

  // Every push is a whole descriptor from one source, and the window gets the
  // descriptors exactly once and in push order. The shadow queue holds what
  // was pushed and not yet inserted.
  localparam int unsigned ShadowBits = $clog2(Depth + 1);

  desc_t                  shadow_q    [Depth+1];
  logic  [CountBits+1:0] shadow_count_q;
  logic  [ShadowBits-1:0] shadow_head_q;
  logic  [ShadowBits-1:0] shadow_tail_q;
  desc_t                  shadow_next;

  function automatic logic [ShadowBits-1:0] shadow_step(logic [ShadowBits-1:0] ptr);
    return (32'(ptr) == Depth) ? '0 : ptr + 1'b1;
  endfunction

  assign shadow_next = (shadow_count_q != '0) ? shadow_q[shadow_head_q] : push_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_count_q <= '0;
      shadow_head_q  <= '0;
      shadow_tail_q  <= '0;
    end else begin
      if (push_valid_o) begin
        shadow_q[shadow_tail_q] <= push_o;
        shadow_tail_q <= shadow_step(shadow_tail_q);
      end
      if (insert_valid_o) begin
        shadow_head_q <= shadow_step(shadow_head_q);
      end
      shadow_count_q <= shadow_count_q + (CountBits + 2)'(push_valid_o) -
          (CountBits + 2)'(insert_valid_o);
    end
  end

  function automatic desc_t desc_with_epoch(desc_t d, logic epoch);
    desc_t r;
    r       = d;
    r.epoch = epoch;
    return r;
  endfunction

  a_one_push_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(pipe_push_valid_i) + 32'(mshr_grant) + 32'(evict_grant) <= 1)
  else $error("tst_snoop_outq: two pushes granted in one cycle");

  a_push_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!mshr_grant || push_o.desc == mshr_out_i) && (!evict_grant || push_o.desc == evict_out_i) &&
        (!pipe_push_valid_i || push_o == desc_with_epoch(
      pipe_push_i, push_o.epoch
  )))
  else $error("tst_snoop_outq: pushed descriptor differs from the one granted");

  a_insert_pushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    insert_valid_o |-> (shadow_count_q != '0 || push_valid_o) && pool_free_i != '0)
  else $error("tst_snoop_outq: insert with nothing pushed or no window room");

  a_insert_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) insert_valid_o |-> insert_o == shadow_next)
  else $error("tst_snoop_outq: descriptor for line %h inserted out of order", insert_o.desc.addr);

  a_count_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_ptr_q == rd_ptr_q) == ((count_q == '0) || (count_q == CountBits'(Depth))))
  else $error("tst_snoop_outq: pointers and count disagree");
`endif

endmodule
