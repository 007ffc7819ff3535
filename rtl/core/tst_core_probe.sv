// Probe service for the snoop engines, the MSHR file and the evict unit.
// Requests are taken round robin into one queue and go out to the L1 in
// queue order, each only once no response for its line is on its way to the
// L1 and no writeback of the line is still short of the array. Answers come
// back in the same order; dirty beats are written at the probe's way, the L1
// bits are cleared or downgraded, and then the prober gets its done pulse. A
// snoop engine gets its pulse in the cycle after the answer instead, because
// the data array lays a beat that still waits for its write over its reads.
module tst_core_probe #(
  // Kept for a uniform parameter list; no field is read here
  /* verilator lint_off UNUSEDPARAM */
  parameter tst_pkg::tst_cfg_t CFG           = tst_pkg::TstCfgDefault,
  /* verilator lint_on UNUSEDPARAM */
  parameter type               probe_t       = tst_pkg::probe_t,
  parameter type               probe_rsp_t   = tst_pkg::probe_rsp_t,
  parameter int unsigned       PROBE_ENTRIES = 4
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic                  [tst_pkg::Probers-1:0] probe_req_valid_i,
  input  tst_pkg::probe_req_t   [tst_pkg::Probers-1:0] probe_req_i,
  output logic                  [tst_pkg::Probers-1:0] probe_req_ready_o,
  output tst_pkg::probe_done_t  [tst_pkg::Probers-1:0] probe_done_o,
  input  tst_pkg::victim_view_t [     CFG.VICTIMS-1:0] victim_view_i,

  output logic   probe_valid_o,
  input  logic   probe_ready_i,
  output probe_t probe_o,

  input  logic       probe_rsp_valid_i,
  output logic       probe_rsp_ready_o,
  input  probe_rsp_t probe_rsp_i,

  output tst_pkg::line_addr_t check_addr_o,
  input  logic                conflict_i,
  output tst_pkg::line_addr_t merge_addr_o,
  input  logic                merge_match_i,
  output logic                claim_o,

  output logic                      beat_valid_o,
  output tst_pkg::data_beat_write_t beat_o,
  input  logic                      beat_ready_i,

  output logic                 upd_valid_o,
  output tst_pkg::tag_update_t upd_o,
  output logic                 upd_stale_o,
  input  logic                 upd_ready_i,
  input  tst_pkg::tag_fill_t   fill_i,

  output tst_pkg::busy_line_t [PROBE_ENTRIES-1:0] lines_o,
  output tst_pkg::busy_line_t [PROBE_ENTRIES-1:0] issued_o,
  output tst_pkg::busy_line_t [PROBE_ENTRIES-1:0] asked_o,

  output tst_pkg::error_event_t error_o
);

  import tst_pkg::*;

  localparam int unsigned PtrBits = $clog2(PROBE_ENTRIES);
  localparam int unsigned SetBits = cfg_set_bits(CFG);
  localparam int unsigned ProberBits = $clog2(Probers);

  typedef logic [PtrBits:0] probe_ptr_t;
  typedef logic [PtrBits-1:0] probe_idx_t;
  typedef logic [ProberBits-1:0] prober_idx_t;

  typedef struct packed {
    prober_idx_t prober;
    line_addr_t  addr;
    way_idx_t    way;
    probe_kind_e kind;
    logic        answered;
    logic        had_copy;
    logic        dirty;
    logic        merged;
    logic        stale;
  } probe_entry_t;

  logic ready_en_q;
  probe_entry_t [PROBE_ENTRIES-1:0] entry_q;
  probe_ptr_t head_q;
  probe_ptr_t answer_q;
  probe_ptr_t issue_q;
  probe_ptr_t tail_q;
  prober_idx_t turn_q;
  logic shown_q;
  logic second_beat_q;
  logic beat_valid_q;
  logic beat_last_q;
  probe_idx_t beat_entry_q;
  data_beat_write_t beat_q;
  probe_done_t [Probers-1:0] done_q;

  probe_ptr_t count;
  logic grant_found;
  prober_idx_t grant_idx;
  logic take;
  logic issue_pending;
  logic answer_pending;
  logic rsp_take;
  probe_entry_t head;
  line_addr_t issue_addr;
  probe_kind_e issue_kind;
  line_addr_t answer_addr;
  way_idx_t answer_way;
  logic finish;
  logic merged;
  logic answer_final;
  logic answer_had_copy;
  logic answer_dirty;
  logic early_done;

  function automatic logic in_window(probe_ptr_t first, probe_ptr_t last, probe_idx_t idx);
    probe_ptr_t offset;
    offset = {1'b0, idx} - first;
    offset[PtrBits] = 1'b0;
    return 32'(offset) < 32'(probe_ptr_t'(last - first));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
    end
  end

  // Round-robin intake
  assign count = tail_q - head_q;

  always_comb begin
    grant_found = 1'b0;
    grant_idx   = '0;
    for (int i = Probers - 1; i >= 0; i--) begin
      prober_idx_t candidate;
      candidate = turn_q + prober_idx_t'(i);
      if (probe_req_valid_i[candidate]) begin
        grant_found = 1'b1;
        grant_idx   = candidate;
      end
    end
  end

  assign take = ready_en_q && grant_found && (32'(count) < PROBE_ENTRIES);

  always_comb begin
    probe_req_ready_o = '0;
    probe_req_ready_o[grant_idx] = take;
  end

  // Issue in queue order, one probe on the channel at a time
  assign head = entry_q[head_q[PtrBits-1:0]];
  assign issue_addr = entry_q[issue_q[PtrBits-1:0]].addr;
  assign issue_kind = entry_q[issue_q[PtrBits-1:0]].kind;
  assign answer_addr = entry_q[answer_q[PtrBits-1:0]].addr;
  assign answer_way = entry_q[answer_q[PtrBits-1:0]].way;
  assign issue_pending = (issue_q != tail_q);
  assign answer_pending = (answer_q != issue_q);
  assign check_addr_o = issue_addr;

  assign probe_valid_o = shown_q;
  assign probe_o.addr = issue_addr;
  assign probe_o.kind = issue_kind;

  // Answers: dirty ones bring two beats, which go to the array one by one
  assign probe_rsp_ready_o = ready_en_q && !beat_valid_q;
  assign rsp_take = probe_rsp_valid_i && probe_rsp_ready_o;
  assign beat_valid_o = beat_valid_q;
  assign beat_o = beat_q;

  // Probes whose way was filled with another line while they waited, asked
  // for or queued. Their L1-bit write is dropped, or marked stale if shown.
  logic [Probers-1:0] offer_stale_q;
  logic [Probers-1:0] offer_refilled;
  logic [Probers-1:0] offer_moved;
  logic [PROBE_ENTRIES-1:0] refilled;
  logic upd_shown_q;

  function automatic logic snoop_prober(prober_idx_t prober);
    return (prober == prober_idx_t'(PROBER_SNOOP0)) || (prober == prober_idx_t'(PROBER_SNOOP1));
  endfunction

  function automatic logic refills(tag_fill_t fill, line_addr_t addr, way_idx_t way);
    return fill.valid && (fill.way == way) && (fill.addr[SetBits-1:0] == addr[SetBits-1:0]) &&
        (fill.addr != addr);
  endfunction

  // A snoop engine's probe can wait in its outbound queue while the way is
  // handed to the evict unit and refilled. A victim message of the line leaves
  // after the snoop's answer, so the entry still shows the move at the take.
  function automatic logic handed_over(line_addr_t addr, way_idx_t way);
    logic found;
    found = 1'b0;
    for (int v = 0; v < CFG.VICTIMS; v++) begin
      found |= victim_view_i[v].valid && (victim_view_i[v].addr == addr) &&
          (victim_view_i[v].way == way);
    end
    return found;
  endfunction

  always_comb begin
    for (int p = 0; p < Probers; p++) begin
      offer_refilled[p] = refills(fill_i, probe_req_i[p].addr, probe_req_i[p].way);
      offer_moved[p] = snoop_prober(prober_idx_t'(p)) &&
          handed_over(probe_req_i[p].addr, probe_req_i[p].way);
    end
    for (int i = 0; i < PROBE_ENTRIES; i++) begin
      refilled[i] = refills(fill_i, entry_q[i].addr, entry_q[i].way);
    end
  end

  // A writeback of the line that is in the array but not yet in the tags makes
  // the answer dirty, and an invalidation claims it. Both happen when the answer
  // is in, because a snoop engine is told then.
  assign merge_addr_o = answer_addr;
  assign answer_final = rsp_take && (second_beat_q ||
      (answer_pending && (!probe_rsp_i.dirty || probe_rsp_i.last)));
  assign answer_had_copy = (second_beat_q ? entry_q[answer_q[PtrBits-1:0]].had_copy :
      probe_rsp_i.had_copy) || merge_match_i;
  assign answer_dirty = second_beat_q || probe_rsp_i.dirty || merge_match_i;
  assign early_done = snoop_prober(entry_q[answer_q[PtrBits-1:0]].prober);
  assign claim_o = answer_final && merge_match_i &&
      (entry_q[answer_q[PtrBits-1:0]].kind == PROBE_INVALIDATE);

  // Completion of the oldest entry: L1 bits, then the done pulse
  assign merged = head.merged;
  // An MSHR's probe writes no tag: the MSHR takes the answer into the tag
  // write of its fill, and its way may still hold the victim
  assign upd_valid_o = (count != 0) && head.answered &&
      (upd_shown_q || (!head.stale && (head.prober != prober_idx_t'(PROBER_MSHR))));
  assign upd_stale_o = head.stale;
  assign finish = (count != 0) && head.answered && (upd_valid_o ? upd_ready_i : 1'b1);

  always_comb begin
    upd_o = '0;
    upd_o.addr = head.addr;
    upd_o.way = head.way;
    upd_o.mask.l1_unique = 1'b1;
    upd_o.mask.l1_present = (head.kind == PROBE_INVALIDATE);
    upd_o.mask.dirty = (head.kind == PROBE_DOWNGRADE) && (head.dirty || merged);
    upd_o.state.dirty = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      head_q <= '0;
      answer_q <= '0;
      issue_q <= '0;
      tail_q <= '0;
      turn_q <= '0;
      shown_q <= 1'b0;
      second_beat_q <= 1'b0;
      beat_valid_q <= 1'b0;
      beat_last_q <= 1'b0;
      beat_entry_q <= '0;
      beat_q <= '0;
      done_q <= '0;
      error_o <= '0;
      offer_stale_q <= '0;
      upd_shown_q <= 1'b0;
    end else begin
      error_o <= '0;
      done_q  <= '0;

      upd_shown_q <= upd_valid_o && !upd_ready_i;
      for (int i = 0; i < PROBE_ENTRIES; i++) begin
        if (refilled[i]) begin
          entry_q[i].stale <= 1'b1;
        end
      end
      for (int p = 0; p < Probers; p++) begin
        if (probe_req_valid_i[p]) begin
          offer_stale_q[p] <= offer_stale_q[p] || offer_refilled[p];
        end
        if (probe_req_ready_o[p]) begin
          offer_stale_q[p] <= 1'b0;
        end
      end

      if (take) begin
        entry_q[tail_q[PtrBits-1:0]] <= '{
            prober: grant_idx,
            addr: probe_req_i[grant_idx].addr,
            way: probe_req_i[grant_idx].way,
            kind: probe_req_i[grant_idx].kind,
            answered: 1'b0,
            had_copy: 1'b0,
            dirty: 1'b0,
            merged: 1'b0,
            stale: offer_stale_q[grant_idx] || offer_refilled[grant_idx] || offer_moved[grant_idx]
        };
        tail_q <= tail_q + 1'b1;
        turn_q <= grant_idx + 1'b1;
      end

      if (shown_q) begin
        if (probe_ready_i) begin
          shown_q <= 1'b0;
          issue_q <= issue_q + 1'b1;
        end
      end else if (issue_pending && !conflict_i) begin
        shown_q <= 1'b1;
      end

      // An answer counts once its last beat is in the array
      if (beat_valid_q && beat_ready_i) begin
        beat_valid_q <= 1'b0;
        if (beat_last_q) begin
          entry_q[beat_entry_q].answered <= 1'b1;
        end
      end

      if (rsp_take) begin
        if (!second_beat_q && !answer_pending) begin
          error_o <= error_of(ERR_L1_PROTOCOL, '0);
        end else if (!second_beat_q) begin
          entry_q[answer_q[PtrBits-1:0]].had_copy <= probe_rsp_i.had_copy;
          entry_q[answer_q[PtrBits-1:0]].dirty <= probe_rsp_i.dirty;
          if (probe_rsp_i.dirty) begin
            beat_valid_q <= 1'b1;
            beat_last_q <= probe_rsp_i.last;
            beat_entry_q <= answer_q[PtrBits-1:0];
            beat_q <= '{addr: answer_addr, way: answer_way, beat: 1'b0, data: probe_rsp_i.data};
          end else begin
            entry_q[answer_q[PtrBits-1:0]].answered <= 1'b1;
          end
          if (!probe_rsp_i.dirty || probe_rsp_i.last) begin
            answer_q <= answer_q + 1'b1;
          end else begin
            second_beat_q <= 1'b1;
          end
          if (probe_rsp_i.dirty == probe_rsp_i.last) begin
            error_o <= error_of(ERR_L1_PROTOCOL, answer_addr);
          end
        end else begin
          beat_valid_q <= 1'b1;
          beat_last_q <= 1'b1;
          beat_entry_q <= answer_q[PtrBits-1:0];
          beat_q <= '{addr: answer_addr, way: answer_way, beat: 1'b1, data: probe_rsp_i.data};
          answer_q <= answer_q + 1'b1;
          second_beat_q <= 1'b0;
          if (!probe_rsp_i.last) begin
            error_o <= error_of(ERR_L1_PROTOCOL, answer_addr);
          end
        end
      end

      if (answer_final) begin
        entry_q[answer_q[PtrBits-1:0]].merged <= merge_match_i;
      end
      if (answer_final && early_done) begin
        done_q[entry_q[answer_q[PtrBits-1:0]].prober] <= '{
            valid: 1'b1,
            had_copy: answer_had_copy,
            dirty: answer_dirty
        };
      end

      if (finish) begin
        head_q <= head_q + 1'b1;
      end
      if (finish && !snoop_prober(head.prober)) begin
        done_q[head.prober] <= '{
            valid: 1'b1,
            had_copy: head.had_copy || merged,
            dirty: head.dirty || merged
        };
      end
    end
  end

  assign probe_done_o = done_q;

  // Lines held by the queue, those already sent to the L1, and those still
  // waiting for the L1's answer
  always_comb begin
    for (int i = 0; i < PROBE_ENTRIES; i++) begin
      lines_o[i].valid  = in_window(head_q, tail_q, probe_idx_t'(i));
      lines_o[i].addr   = entry_q[i].addr;
      issued_o[i].valid = in_window(head_q, issue_q, probe_idx_t'(i));
      issued_o[i].addr  = entry_q[i].addr;
      asked_o[i].valid  = in_window(answer_q, issue_q, probe_idx_t'(i));
      asked_o[i].addr   = entry_q[i].addr;
    end
  end

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(probe_req_ready_o))
  else $error("two probers granted at once");
  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(probe_ptr_t'(answer_q - head_q)) <= 32'(probe_ptr_t'(issue_q - head_q)) &&
      32'(probe_ptr_t'(issue_q - head_q)) <= 32'(count) && 32'(count) <= PROBE_ENTRIES)
  else $error("probe queue pointers out of order");
  a_probe_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (probe_valid_o && !probe_ready_i) |=> (probe_valid_o && $stable(
      probe_o
  )))
  else $error("probe changed before it was accepted");
  a_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (beat_valid_o && !beat_ready_i) |=> (beat_valid_o && $stable(
      beat_o
  )))
  else $error("probe beat changed before it was accepted");
  a_update_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (upd_valid_o && !upd_ready_i) |=> (upd_valid_o && $stable(
      upd_o
  )))
  else $error("probe tag write changed before it was taken");
  a_update_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_valid_o |-> head.answered)
  else $error("L1 bits written before the probe was answered");
`endif

endmodule
