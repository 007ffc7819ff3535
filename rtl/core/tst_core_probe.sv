// Probe service for the snoop engines, the MSHR file and the evict unit.
// Probes are taken round robin into a few entries and sent to the L1 one at a
// time, the oldest first among those whose line has no response or writeback
// still on its way, so a probe held up by its line lets probes of other lines
// pass. Probes of one line keep their order. The L1 answers in issue order;
// dirty beats are written at the probe's way, the L1 bits are cleared or
// downgraded, and then the prober gets a done pulse with the probe's tag. A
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

  output tst_pkg::line_addr_t [PROBE_ENTRIES-1:0] check_addr_o,
  input  logic                [PROBE_ENTRIES-1:0] conflict_i,
  output tst_pkg::line_addr_t                     merge_addr_o,
  input  logic                                    merge_match_i,
  output logic                                    claim_o,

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
  output tst_pkg::busy_line_t                     finished_o,

  output tst_pkg::error_event_t error_o
);

  import tst_pkg::*;

  localparam int unsigned IdxBits = $clog2(PROBE_ENTRIES);
  localparam int unsigned SetBits = cfg_set_bits(CFG);
  localparam int unsigned ProberBits = $clog2(Probers);

  typedef logic [IdxBits:0] order_ptr_t;
  typedef logic [IdxBits-1:0] entry_idx_t;
  typedef logic [ProberBits-1:0] prober_idx_t;
  typedef logic [PROBE_ENTRIES-1:0] entry_mask_t;

  typedef struct packed {
    prober_idx_t prober;
    probe_tag_t  tag;
    line_addr_t  addr;
    way_idx_t    way;
    probe_kind_e kind;
    logic        answered;
    logic        had_copy;
    logic        dirty;
    logic        merged;
    logic        stale;
  } probe_entry_t;

  // Entries and their state. An entry waits until it is sent, is asked until
  // its answer is in, and stays until its L1 bits are written.
  logic ready_en_q;
  probe_entry_t [PROBE_ENTRIES-1:0] entry_q;
  entry_mask_t valid_q;
  entry_mask_t waiting_q;
  entry_mask_t asked_q;
  entry_mask_t [PROBE_ENTRIES-1:0] older_q;
  entry_mask_t [PROBE_ENTRIES-1:0] same_q;

  // Sent entries in the order the L1 answers them
  entry_idx_t [PROBE_ENTRIES-1:0] order_q;
  order_ptr_t head_q;
  order_ptr_t answer_q;
  order_ptr_t issue_q;

  prober_idx_t turn_q;
  logic shown_q;
  entry_idx_t shown_idx_q;
  logic second_beat_q;
  logic beat_valid_q;
  logic beat_last_q;
  entry_idx_t beat_entry_q;
  data_beat_write_t beat_q;
  probe_done_t [Probers-1:0] done_q;

  logic grant_found;
  prober_idx_t grant_idx;
  logic free_found;
  entry_idx_t free_idx;
  logic take;
  entry_mask_t take_same;
  entry_mask_t eligible;
  entry_mask_t pick;
  entry_idx_t pick_idx;
  logic sent;
  logic answer_pending;
  logic rsp_take;
  entry_idx_t head_idx;
  entry_idx_t answer_idx;
  probe_entry_t head;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the fields the answer needs are read
  probe_entry_t answer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic finish;
  logic merged;
  logic answer_final;
  logic answer_had_copy;
  logic answer_dirty;
  logic early_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
    end
  end

  // Round-robin intake into the lowest free entry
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

  always_comb begin
    free_found = 1'b0;
    free_idx   = '0;
    for (int i = PROBE_ENTRIES - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        free_found = 1'b1;
        free_idx   = entry_idx_t'(i);
      end
    end
  end

  assign take = ready_en_q && grant_found && free_found;

  always_comb begin
    probe_req_ready_o = '0;
    probe_req_ready_o[grant_idx] = take;
  end

  // Issue: the oldest waiting entry whose line is free and has no older
  // waiting probe. The choice is registered and then held until the L1 takes it.
  assign sent = shown_q && probe_ready_i;

  always_comb begin
    for (int i = 0; i < PROBE_ENTRIES; i++) begin
      check_addr_o[i] = entry_q[i].addr;
      eligible[i] = waiting_q[i] && !conflict_i[i] && (same_q[i] == '0);
    end
    for (int i = 0; i < PROBE_ENTRIES; i++) begin
      pick[i] = eligible[i] && ((older_q[i] & eligible) == '0);
    end
    pick_idx = '0;
    for (int i = 0; i < PROBE_ENTRIES; i++) begin
      if (pick[i]) begin
        pick_idx = pick_idx | entry_idx_t'(i);
      end
    end
    for (int i = 0; i < PROBE_ENTRIES; i++) begin
      take_same[i] = waiting_q[i] && !(sent && shown_idx_q == entry_idx_t'(i)) &&
          (entry_q[i].addr == probe_req_i[grant_idx].addr);
    end
  end

  assign probe_valid_o = shown_q;
  assign probe_o.addr = entry_q[shown_idx_q].addr;
  assign probe_o.kind = entry_q[shown_idx_q].kind;

  // Answers: dirty ones bring two beats, which go to the array one by one
  assign head_idx = order_q[head_q[IdxBits-1:0]];
  assign answer_idx = order_q[answer_q[IdxBits-1:0]];
  assign head = entry_q[head_idx];
  assign answer = entry_q[answer_idx];
  assign answer_pending = (answer_q != issue_q);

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
  busy_line_t finished_q;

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
  // the answer dirty, and an invalidation or an MSHR's probe claims it. Both
  // happen when the answer is in, because a snoop engine is told then. The
  // MSHR takes the data into its own tag write, and the L1 keeps no copy.
  assign merge_addr_o = answer.addr;
  assign answer_final = rsp_take && (second_beat_q ||
      (answer_pending && (!probe_rsp_i.dirty || probe_rsp_i.last)));
  assign answer_had_copy = (second_beat_q ? answer.had_copy : probe_rsp_i.had_copy) ||
      merge_match_i;
  assign answer_dirty = second_beat_q || probe_rsp_i.dirty || merge_match_i;
  assign early_done = snoop_prober(answer.prober);
  assign claim_o = answer_final && merge_match_i &&
      ((answer.kind == PROBE_INVALIDATE) || (answer.prober == prober_idx_t'(PROBER_MSHR)));

  // Completion in answer order: L1 bits, then the done pulse
  assign merged = head.merged;
  // An MSHR's probe writes no tag: the MSHR takes the answer into the tag
  // write of its fill, and its way may still hold the victim
  assign upd_valid_o = (head_q != issue_q) && head.answered &&
      (upd_shown_q || (!head.stale && (head.prober != prober_idx_t'(PROBER_MSHR))));
  assign upd_stale_o = head.stale;
  assign finish = (head_q != issue_q) && head.answered && (upd_valid_o ? upd_ready_i : 1'b1);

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
      valid_q <= '0;
      waiting_q <= '0;
      asked_q <= '0;
      older_q <= '0;
      same_q <= '0;
      order_q <= '0;
      head_q <= '0;
      answer_q <= '0;
      issue_q <= '0;
      turn_q <= '0;
      shown_q <= 1'b0;
      shown_idx_q <= '0;
      second_beat_q <= 1'b0;
      beat_valid_q <= 1'b0;
      beat_last_q <= 1'b0;
      beat_entry_q <= '0;
      beat_q <= '0;
      done_q <= '0;
      error_o <= '0;
      offer_stale_q <= '0;
      upd_shown_q <= 1'b0;
      finished_q <= '0;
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

      // Intake
      if (take) begin
        entry_q[free_idx] <= '{
            prober: grant_idx,
            tag: probe_req_i[grant_idx].tag,
            addr: probe_req_i[grant_idx].addr,
            way: probe_req_i[grant_idx].way,
            kind: probe_req_i[grant_idx].kind,
            answered: 1'b0,
            had_copy: 1'b0,
            dirty: 1'b0,
            merged: 1'b0,
            stale: offer_stale_q[grant_idx] || offer_refilled[grant_idx] || offer_moved[grant_idx]
        };
        valid_q[free_idx] <= 1'b1;
        waiting_q[free_idx] <= 1'b1;
        older_q[free_idx] <= waiting_q & ~(sent ? entry_mask_t'(1) << shown_idx_q : '0);
        same_q[free_idx] <= take_same;
        turn_q <= grant_idx + 1'b1;
      end

      // Issue
      if (shown_q) begin
        if (probe_ready_i) begin
          shown_q <= 1'b0;
          waiting_q[shown_idx_q] <= 1'b0;
          asked_q[shown_idx_q] <= 1'b1;
          order_q[issue_q[IdxBits-1:0]] <= shown_idx_q;
          issue_q <= issue_q + 1'b1;
          for (int i = 0; i < PROBE_ENTRIES; i++) begin
            older_q[i][shown_idx_q] <= 1'b0;
            same_q[i][shown_idx_q]  <= 1'b0;
          end
        end
      end else if (|pick) begin
        shown_q <= 1'b1;
        shown_idx_q <= pick_idx;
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
          entry_q[answer_idx].had_copy <= probe_rsp_i.had_copy;
          entry_q[answer_idx].dirty <= probe_rsp_i.dirty;
          if (probe_rsp_i.dirty) begin
            beat_valid_q <= 1'b1;
            beat_last_q <= probe_rsp_i.last;
            beat_entry_q <= answer_idx;
            beat_q <= '{addr: answer.addr, way: answer.way, beat: 1'b0, data: probe_rsp_i.data};
          end else begin
            entry_q[answer_idx].answered <= 1'b1;
          end
          if (!probe_rsp_i.dirty || probe_rsp_i.last) begin
            answer_q <= answer_q + 1'b1;
            asked_q[answer_idx] <= 1'b0;
          end else begin
            second_beat_q <= 1'b1;
          end
          if (probe_rsp_i.dirty == probe_rsp_i.last) begin
            error_o <= error_of(ERR_L1_PROTOCOL, answer.addr);
          end
        end else begin
          beat_valid_q <= 1'b1;
          beat_last_q <= 1'b1;
          beat_entry_q <= answer_idx;
          beat_q <= '{addr: answer.addr, way: answer.way, beat: 1'b1, data: probe_rsp_i.data};
          answer_q <= answer_q + 1'b1;
          asked_q[answer_idx] <= 1'b0;
          second_beat_q <= 1'b0;
          if (!probe_rsp_i.last) begin
            error_o <= error_of(ERR_L1_PROTOCOL, answer.addr);
          end
        end
      end

      if (answer_final) begin
        entry_q[answer_idx].merged <= merge_match_i;
      end
      if (answer_final && early_done) begin
        done_q[answer.prober] <= '{
            valid: 1'b1,
            tag: answer.tag,
            had_copy: answer_had_copy,
            dirty: answer_dirty
        };
      end

      // Completion frees the entry
      if (finish) begin
        head_q <= head_q + 1'b1;
        valid_q[head_idx] <= 1'b0;
      end
      if (finish && !snoop_prober(head.prober)) begin
        done_q[head.prober] <= '{
            valid: 1'b1,
            tag: head.tag,
            had_copy: head.had_copy || (merged && (head.prober != prober_idx_t'(PROBER_MSHR))),
            dirty: head.dirty || merged
        };
      end
      finished_q.valid <= finish && (head.prober == prober_idx_t'(PROBER_MSHR));
      finished_q.addr  <= head.addr;
    end
  end

  assign probe_done_o = done_q;

  // Lines held by the entries, those already sent to the L1, those still
  // waiting for the L1's answer, and the line of an MSHR probe whose done
  // pulse is on its way
  assign finished_o = finished_q;

  always_comb begin
    for (int i = 0; i < PROBE_ENTRIES; i++) begin
      lines_o[i].valid  = valid_q[i];
      lines_o[i].addr   = entry_q[i].addr;
      issued_o[i].valid = valid_q[i] && !waiting_q[i];
      issued_o[i].addr  = entry_q[i].addr;
      asked_o[i].valid  = asked_q[i];
      asked_o[i].addr   = entry_q[i].addr;
    end
  end

`ifndef SYNTHESIS
  // Probes each prober is owed a done pulse for, by tag, and the done pulses
  // each entry has given
  logic [Probers-1:0][2**ProbeTagBits-1:0] owed_q;
  entry_mask_t told_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      told_q <= '0;
    end else begin
      for (int p = 0; p < Probers; p++) begin
        if (probe_done_o[p].valid) begin
          owed_q[p][probe_done_o[p].tag] <= 1'b0;
        end
      end
      if (take) begin
        owed_q[grant_idx][probe_req_i[grant_idx].tag] <= 1'b1;
        told_q[free_idx] <= 1'b0;
      end
      if (answer_final && early_done) begin
        told_q[answer_idx] <= 1'b1;
      end
    end
  end

  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(probe_req_ready_o))
  else $error("two probers granted at once");
  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(order_ptr_t'(answer_q - head_q)) <= 32'(order_ptr_t'(issue_q - head_q)) &&
      32'(order_ptr_t'(issue_q - head_q)) <= PROBE_ENTRIES)
  else $error("probe order pointers out of order");
  a_tag_not_reused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take |-> !owed_q[grant_idx][probe_req_i[grant_idx].tag] ||
               (probe_done_o[grant_idx].valid &&
                probe_done_o[grant_idx].tag == probe_req_i[grant_idx].tag))
  else
    $error(
        "prober %0d reused tag %0d while its probe is outstanding",
        grant_idx,
        probe_req_i[grant_idx].tag
    );
  for (genvar p = 0; p < Probers; p++) begin : g_done_owed
    a_done_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        probe_done_o[p].valid |-> owed_q[p][probe_done_o[p].tag])
    else
      $error(
          "done pulse for prober %0d tag %0d that has no probe outstanding", p, probe_done_o[p].tag
      );
  end
  a_done_once_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer_final && early_done |-> !told_q[answer_idx])
  else $error("second done pulse for one probe");
  a_done_once_at_finish :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish |-> told_q[head_idx] == snoop_prober(
      head.prober
  ))
  else $error("probe of prober %0d leaves without exactly one done pulse", head.prober);
  function automatic logic older_of_line(entry_idx_t idx);
    logic found;
    found = 1'b0;
    for (int j = 0; j < PROBE_ENTRIES; j++) begin
      found |= waiting_q[j] && older_q[idx][j] && (entry_q[j].addr == entry_q[idx].addr);
    end
    return found;
  endfunction

  a_sent_in_line_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sent |-> waiting_q[shown_idx_q] && !older_of_line(
      shown_idx_q
  ))
  else $error("probe sent ahead of an older probe of its line");
  for (genvar i = 0; i < PROBE_ENTRIES; i++) begin : g_entry_state
    a_entry_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (waiting_q[i] || asked_q[i]) |-> valid_q[i] && !(waiting_q[i] && asked_q[i]))
    else $error("probe entry %0d in an impossible state", i);
    for (genvar j = 0; j < PROBE_ENTRIES; j++) begin : g_line_order
      a_line_order_kept :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          waiting_q[i] && waiting_q[j] && older_q[i][j] &&
          entry_q[i].addr == entry_q[j].addr |-> same_q[i][j])
      else $error("probe entry %0d may pass older entry %0d of its line", i, j);
    end
  end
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
