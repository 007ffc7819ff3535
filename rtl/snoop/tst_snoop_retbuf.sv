// Return buffer of one ring. A return removed by the stop waits here until a
// cycle without a request looks it up; an entry whose return goes back on the
// ring stays taken until that message has left, which bounds the returns in
// the outbound queue by the buffer size. A return that has waited a revolution
// makes the stop reserve its home slot on the request subring, which then
// reaches the stop without a request of another stop and so gives the lookup
// its cycle however full the subring is.
module tst_snoop_retbuf #(
  parameter  tst_pkg::tst_cfg_t CFG            = tst_pkg::TstCfgDefault,
  parameter  type               ring_tok_t     = tst_pkg::ring_tok_t,
  parameter  type               return_entry_t = tst_snoop_pkg::return_entry_t,
  localparam int unsigned       Entries        = CFG.RETURN_ENTRIES,
  localparam int unsigned       IdxBits        = tst_snoop_pkg::RetIdxBits,
  localparam int unsigned       ReserveAfter   = CFG.NUM_STOPS,
  localparam int unsigned       AgeBits        = $clog2(ReserveAfter + 1)
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        active_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // A return goes home in the end, so its destinations and slot bits are not kept
  input  ring_tok_t                   ret_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                        ret_room_o,
  output return_entry_t [Entries-1:0] entries_o,
  output logic                        head_valid_o,
  output logic          [IdxBits-1:0] head_idx_o,
  input  logic                        lookup_valid_i,
  input  logic          [IdxBits-1:0] lookup_idx_i,
  input  logic                        queue_valid_i,
  input  logic          [IdxBits-1:0] queue_idx_i,
  input  logic          [Entries-1:0] take_i,
  input  logic                        left_valid_i,
  input  logic          [IdxBits-1:0] left_idx_i,
  output logic                        reserve_req_o
);

  return_entry_t [Entries-1:0]              entry_q;
  logic          [Entries-1:0][Entries-1:0] older_q;
  logic          [Entries-1:0][AgeBits-1:0] age_q;
  logic                                     room_q;

  logic          [Entries-1:0]              valid;
  logic          [Entries-1:0]              release_now;
  logic          [Entries-1:0]              free_slot;
  logic          [Entries-1:0]              insert;
  logic          [Entries-1:0]              valid_next;
  logic          [Entries-1:0]              candidate;
  logic          [Entries-1:0]              head;
  logic          [Entries-1:0]              overdue;
  logic          [  IdxBits:0]              count_next;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      valid[i]       = entry_q[i].valid;
      release_now[i] = take_i[i] || (left_valid_i && (left_idx_i == IdxBits'(i)));
    end
  end

  // Lowest free slot takes the arriving return
  always_comb begin
    free_slot = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!valid[i]) begin
        free_slot    = '0;
        free_slot[i] = 1'b1;
      end
    end
    insert = ret_i.valid ? free_slot : '0;
  end

  // Oldest entry neither in the pipeline nor queued for re-injection
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      candidate[i] = valid[i] && !entry_q[i].looking && !entry_q[i].queued;
    end
    head       = '0;
    head_idx_o = '0;
    for (int i = 0; i < Entries; i++) begin
      if (candidate[i] && ((older_q[i] & candidate) == '0)) begin
        head[i]    = 1'b1;
        head_idx_o = IdxBits'(i);
      end
    end
    head_valid_o = |head;
  end

  // Request home-slot reservation for returns that waited a revolution, except
  // the one that is looked up in this cycle
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      overdue[i] = candidate[i] && (age_q[i] == AgeBits'(ReserveAfter));
    end
    reserve_req_o = active_i && ((overdue & ~(lookup_valid_i ? head : '0)) != '0);
  end

  always_comb begin
    valid_next = (valid & ~release_now) | insert;
    count_next = '0;
    for (int i = 0; i < Entries; i++) begin
      count_next = count_next + (IdxBits + 1)'(valid_next[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      older_q <= '0;
      age_q   <= '0;
      room_q  <= 1'b0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (insert[i]) begin
          age_q[i] <= '0;
        end else if (candidate[i] && !overdue[i]) begin
          age_q[i] <= age_q[i] + AgeBits'(1);
        end
        if (insert[i]) begin
          entry_q[i].valid   <= 1'b1;
          entry_q[i].looking <= 1'b0;
          entry_q[i].queued  <= 1'b0;
          entry_q[i].addr    <= ret_i.addr;
          entry_q[i].tokens  <= ret_i.tokens;
          older_q[i]         <= valid & ~release_now;
        end else if (release_now[i]) begin
          entry_q[i] <= '0;
        end else begin
          if (lookup_valid_i && (lookup_idx_i == IdxBits'(i))) begin
            entry_q[i].looking <= 1'b1;
          end
          if (queue_valid_i && (queue_idx_i == IdxBits'(i))) begin
            entry_q[i].looking <= 1'b0;
            entry_q[i].queued  <= 1'b1;
          end
        end
        for (int j = 0; j < Entries; j++) begin
          if (release_now[j] && !insert[i]) begin
            older_q[i][j] <= 1'b0;
          end
        end
      end
      room_q <= active_i && (count_next < (IdxBits + 1)'(Entries));
    end
  end

  assign entries_o  = entry_q;
  assign ret_room_o = room_q;

`ifndef SYNTHESIS
  a_entries_fit_index :
  assert property (@(posedge clk_i) Entries <= tst_snoop_pkg::MaxReturns)
  else
    $error("tst_snoop_retbuf: %0d return entries, at most %0d", Entries, tst_snoop_pkg::MaxReturns);

  a_return_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret_i.valid |-> room_q)
  else $error("tst_snoop_retbuf: return arrived without room");

  a_return_without_prio :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ret_i.valid |-> !ret_i.prio && ret_i.tokens != '0 && ret_i.tokens <= 5'd16)
  else $error("tst_snoop_retbuf: malformed return %0d tokens prio %0b", ret_i.tokens, ret_i.prio);

  logic lookup_waiting;
  always_comb begin
    lookup_waiting = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      lookup_waiting = lookup_waiting || (candidate[i] && (lookup_idx_i == IdxBits'(i)));
    end
  end

  a_lookup_of_waiting_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i |-> lookup_waiting)
  else $error("tst_snoop_retbuf: lookup of an entry that is not waiting");

  a_queue_after_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_valid_i |-> entry_q[queue_idx_i].valid && entry_q[queue_idx_i].looking)
  else $error("tst_snoop_retbuf: re-injection of an entry that was not looked up");

  logic [Entries-1:0] waiting;
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      waiting[i] = valid[i] && !entry_q[i].queued;
    end
  end

  a_take_of_waiting_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (take_i & ~waiting) == '0)
  else $error("tst_snoop_retbuf: take of an empty or queued entry");

  a_left_of_queued_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    left_valid_i |-> entry_q[left_idx_i].valid && entry_q[left_idx_i].queued)
  else $error("tst_snoop_retbuf: re-injected return left for an entry that was not queued");

  // Entry state: waiting, looked up or queued, one at a time
  logic [Entries-1:0] state_clash;
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      state_clash[i] = (entry_q[i].looking && entry_q[i].queued) ||
                       (!entry_q[i].valid && (entry_q[i].looking || entry_q[i].queued));
    end
  end

  a_entry_state_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_clash == '0)
  else $error("tst_snoop_retbuf: return entry state clash %b", $sampled(state_clash));

  // Lookup bound: a revolution before the reservation, 2N - 1 cycles until the
  // reserved slot arrives empty, and a revolution for each older entry. It
  // holds wherever the ring honours the reservation.
  localparam int unsigned LookupBound = (Entries + 2) * CFG.NUM_STOPS;
  localparam int unsigned WaitBits = $clog2(LookupBound + 1);

  logic [Entries-1:0][WaitBits-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (insert[i]) begin
          wait_q[i] <= '0;
        end else if (candidate[i] && active_i && wait_q[i] != WaitBits'(LookupBound)) begin
          wait_q[i] <= wait_q[i] + WaitBits'(1);
        end
      end
    end
  end

  for (genvar i = 0; i < Entries; i++) begin : g_lookup_bound
    a_lookup_within_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      candidate[i] |-> wait_q[i] < WaitBits'(LookupBound))
    else
      $error(
          "tst_snoop_retbuf: return %0d waited %0d cycles for its lookup, bound %0d",
          i,
          wait_q[i],
          LookupBound
      );
  end
`endif

endmodule
