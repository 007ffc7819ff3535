// L1 writebacks: a two-line buffer, a tag lookup that starts with the first
// beat, two beat writes into the data array, and then the tag write that
// clears the L1 bits and sets dirty. We write a writeback only while the L1
// holds its line unique by our account, in the tags or in the MSHR that holds
// the line. Any other writeback crossed a probe answer and is dropped, because
// the L1 answered from its writeback buffer and holds no copy. Its clear of
// the L1 bits reaches an MSHR of the line in the cycle after the first beat
// and the tags at the entry's last step, unless a response of the line was
// already on its way to the L1, which then holds that response's copy. A
// request of the line in stage 3 may take over the last step of a writeback,
// so a hit right after one is not held up.
module tst_core_wb #(
  parameter tst_pkg::tst_cfg_t CFG           = tst_pkg::TstCfgDefault,
  parameter type               core_wb_t     = tst_pkg::core_wb_t,
  parameter int unsigned       WB_ENTRIES    = 2,
  parameter int unsigned       PROBE_ENTRIES = 4
) (
  input logic clk_i,
  input logic rst_ni,
  input logic active_i,

  input  logic     core_wb_valid_i,
  output logic     core_wb_ready_o,
  input  core_wb_t core_wb_i,
  input  logic     rsp_on_way_i,

  input logic probe_shown_valid_i,
  input tst_pkg::line_addr_t probe_shown_addr_i,
  input tst_pkg::busy_line_t [PROBE_ENTRIES-1:0] probe_issued_i,
  input tst_pkg::busy_line_t [PROBE_ENTRIES-1:0] probe_asked_i,
  input tst_pkg::busy_line_t [PROBE_ENTRIES-1:0] probe_lines_i,
  input logic [tst_pkg::Probers-1:0] probe_req_valid_i,
  input tst_pkg::probe_req_t [tst_pkg::Probers-1:0] probe_req_i,
  input tst_pkg::busy_line_t [tst_pkg::MaxRings-1:0][tst_pkg::SnoopStages-1:0] busy_i,
  input tst_pkg::victim_view_t [CFG.VICTIMS-1:0] victim_view_i,
  input tst_pkg::mshr_view_t [CFG.MSHRS-1:0] mshr_view_i,
  input logic [CFG.MSHRS-1:0] mshr_unique_i,
  input tst_pkg::busy_line_t probe_finished_i,
  output logic [CFG.MSHRS-1:0] mshr_lost_o,
  output logic req_hold_o,

  output logic                               lookup_valid_o,
  output tst_pkg::line_addr_t                lookup_addr_o,
  input  logic                               lookup_ready_i,
  input  logic                               result_valid_i,
  input  tst_pkg::tag_way_t   [CFG.WAYS-1:0] tag_rd_ways_i,

  output logic                      beat_valid_o,
  output tst_pkg::data_beat_write_t beat_o,
  input  logic                      beat_ready_i,

  output logic                 upd_valid_o,
  output tst_pkg::tag_update_t upd_o,
  output logic                 upd_stale_o,
  input  logic                 upd_ready_i,
  input  tst_pkg::tag_fill_t   fill_i,

  output tst_pkg::busy_line_t [   WB_ENTRIES-1:0] lines_o,
  output tst_pkg::busy_line_t [   WB_ENTRIES-1:0] settle_lines_o,
  output logic                [   WB_ENTRIES-1:0] settle_dirty_o,
  output logic                [   WB_ENTRIES-1:0] settle_clear_o,
  input  tst_pkg::busy_line_t                     stage3_line_i,
  input  tst_pkg::busy_line_t                     settle_i,
  input  tst_pkg::line_addr_t [PROBE_ENTRIES-1:0] check_addr_i,
  output logic                [PROBE_ENTRIES-1:0] conflict_o,
  input  tst_pkg::line_addr_t                     merge_addr_i,
  output logic                                    merge_match_o,
  input  logic                                    claim_i,

  output tst_pkg::error_event_t error_o
);

  import tst_pkg::*;

  localparam int unsigned Ways = CFG.WAYS;
  localparam int unsigned SetBits = cfg_set_bits(CFG);
  localparam int unsigned PtrBits = $clog2(WB_ENTRIES);

  typedef logic [PtrBits:0] wb_ptr_t;
  typedef logic [PtrBits-1:0] wb_idx_t;

  // An entry is decided by its first beat (crossed, by_mshr) or by its lookup
  // (keep). Clear means the L1 bits still count the L1's copy. Done means its
  // last step is over: the tag write, the clear of the L1 bits, or a take-over
  // by a probe or a request.
  typedef struct packed {
    logic                    valid;
    line_addr_t              addr;
    logic                    complete;
    logic                    crossed;
    logic                    by_mshr;
    logic                    clear;
    way_idx_t                mshr_way;
    logic                    looked;
    logic                    keep;
    logic                    owned;
    way_idx_t                way;
    logic                    stale;
    logic [BeatsPerLine-1:0] written;
    logic                    done;
  } wb_entry_t;

  logic ready_en_q;
  wb_entry_t [WB_ENTRIES-1:0] entry_q;
  beat_data_t [WB_ENTRIES-1:0][BeatsPerLine-1:0] data_q;
  wb_ptr_t head_q;
  wb_ptr_t tail_q;
  logic expect_last_q;
  logic lookup_busy_q;
  logic lookup_void_q;
  wb_idx_t lookup_idx_q;
  logic last_beat_q;

  wb_ptr_t count;
  wb_idx_t fill_idx;
  logic accept;
  logic discard;
  logic first_blocked;
  logic crossing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
    end
  end

  logic [WB_ENTRIES-1:0] dropped;

  always_comb begin
    for (int i = 0; i < WB_ENTRIES; i++) begin
      dropped[i] = entry_q[i].crossed || (entry_q[i].looked && !entry_q[i].keep);
    end
  end

  // Beat intake. A first beat waits while a probe of its line is on the
  // channel or waits for its answer. The L1 answers with this data only if
  // the line is still in its writeback buffer when it answers, so taking the
  // beats earlier could leave a clean answer and a dropped writeback.
  logic probe_asked;

  always_comb begin
    probe_asked = 1'b0;
    for (int i = 0; i < PROBE_ENTRIES; i++) begin
      probe_asked |= probe_asked_i[i].valid && (probe_asked_i[i].addr == core_wb_i.addr);
    end
  end

  assign count = tail_q - head_q;
  assign fill_idx = expect_last_q ? wb_idx_t'(tail_q - 1'b1) : tail_q[PtrBits-1:0];
  // It also waits while a request of its line is in stage 3, so that nothing
  // of the line is answered or allocated in the cycle the writeback arrives
  assign first_blocked = probe_asked ||
      (probe_shown_valid_i && (probe_shown_addr_i == core_wb_i.addr)) ||
      (stage3_line_i.valid && (stage3_line_i.addr == core_wb_i.addr));
  assign core_wb_ready_o = ready_en_q && active_i &&
      (expect_last_q || (32'(count) < WB_ENTRIES && !first_blocked));
  assign accept = core_wb_valid_i && core_wb_ready_o;
  assign discard = accept && expect_last_q &&
      !(core_wb_i.last && core_wb_i.addr == entry_q[fill_idx].addr);

  // A request accepted right after a last beat would reach stage 3 before
  // the beats are in the array, so the cycle after that beat takes none
  assign req_hold_o = last_beat_q;

  // The first beat decides against the probes, MSHRs and responses of its
  // line. A probe answered and not yet finished, or an MSHR probe whose done
  // pulse has not reached its entry, has not cleared the L1-unique bit yet.
  // The L1 takes a response that is on its way after this beat, so the
  // writeback is older than that response and its clear is void.
  logic offer_mshr;
  logic offer_unique;
  way_idx_t offer_way;
  logic [CFG.MSHRS-1:0] offer_match;

  always_comb begin
    crossing = probe_finished_i.valid && (probe_finished_i.addr == core_wb_i.addr);
    for (int i = 0; i < PROBE_ENTRIES; i++) begin
      crossing |= probe_issued_i[i].valid && (probe_issued_i[i].addr == core_wb_i.addr);
    end
    offer_mshr   = 1'b0;
    offer_unique = 1'b0;
    offer_way    = '0;
    for (int m = 0; m < CFG.MSHRS; m++) begin
      offer_match[m] = mshr_view_i[m].valid && mshr_view_i[m].kind != REQ_COLLECT &&
          mshr_view_i[m].addr == core_wb_i.addr;
      if (offer_match[m]) begin
        offer_mshr   = 1'b1;
        offer_unique = mshr_unique_i[m];
        offer_way    = mshr_view_i[m].way;
      end
    end
  end

  // Lookup of the oldest entry not yet looked up, from its first beat on
  logic lookup_found;
  wb_idx_t lookup_idx;

  always_comb begin
    lookup_found = 1'b0;
    lookup_idx   = '0;
    for (int i = WB_ENTRIES - 1; i >= 0; i--) begin
      wb_idx_t idx;
      idx = wb_idx_t'(head_q + wb_ptr_t'(i));
      if (32'(i) < 32'(count) && !entry_q[idx].looked) begin
        lookup_found = 1'b1;
        lookup_idx   = idx;
      end
    end
  end

  assign lookup_valid_o = lookup_found && !lookup_busy_q;
  assign lookup_addr_o  = entry_q[lookup_idx].addr;

  // The tags tell the L1 bits unless an MSHR held the line at the first beat.
  // A COLLECT never answers the L1, and its way may already hold another line,
  // so it keeps no writeback.
  logic [Ways-1:0] way_owned;
  logic result_owned;
  logic result_unique;
  way_idx_t result_way;

  always_comb begin
    result_owned  = 1'b0;
    result_unique = 1'b0;
    result_way    = '0;
    for (int w = 0; w < Ways; w++) begin
      way_owned[w] = tag_rd_ways_i[w].addr == entry_q[lookup_idx_q].addr &&
          tag_rd_ways_i[w].state.l1_present;
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      if (way_owned[w]) begin
        result_owned  = 1'b1;
        result_unique = tag_rd_ways_i[w].state.l1_unique;
        result_way    = way_idx_t'(w);
      end
    end
  end

  // Lines an MSHR still holds. Its fill may not be in the array yet, so the
  // first beat waits until the MSHR is gone or the line is probed. An MSHR
  // probes only after its fill, and every probe of the line waits for our
  // beats, so holding them then would deadlock.
  logic [WB_ENTRIES-1:0] mshr_hold;
  logic [WB_ENTRIES-1:0] line_probed;

  always_comb begin
    for (int i = 0; i < WB_ENTRIES; i++) begin
      mshr_hold[i]   = 1'b0;
      line_probed[i] = 1'b0;
      for (int m = 0; m < CFG.MSHRS; m++) begin
        mshr_hold[i] |= mshr_view_i[m].valid && mshr_view_i[m].addr == entry_q[i].addr;
      end
      for (int p = 0; p < Probers; p++) begin
        line_probed[i] |= probe_req_valid_i[p] && probe_req_i[p].addr == entry_q[i].addr;
      end
      for (int p = 0; p < PROBE_ENTRIES; p++) begin
        line_probed[i] |= probe_lines_i[p].valid && probe_lines_i[p].addr == entry_q[i].addr;
      end
    end
  end

  // Beat writes, oldest kept entry first. An offered beat stays locked until
  // it is taken, because an older entry can become eligible in the meantime.
  logic beat_found;
  wb_idx_t beat_idx;
  logic beat_second;
  logic beat_lock_q;
  wb_idx_t beat_lock_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_lock_q     <= 1'b0;
      beat_lock_idx_q <= '0;
    end else begin
      beat_lock_q     <= beat_valid_o && !beat_ready_i;
      beat_lock_idx_q <= beat_idx;
    end
  end

  always_comb begin
    beat_found = beat_lock_q;
    beat_idx   = beat_lock_idx_q;
    for (int i = WB_ENTRIES - 1; i >= 0; i--) begin
      wb_idx_t idx;
      idx = wb_idx_t'(head_q + wb_ptr_t'(i));
      if (!beat_lock_q && 32'(i) < 32'(count) && entry_q[idx].looked && entry_q[idx].keep &&
          !entry_q[idx].stale && !entry_q[idx].done && !(&entry_q[idx].written) &&
          (!entry_q[idx].written[0] || entry_q[idx].complete) &&
          ((|entry_q[idx].written) || !mshr_hold[idx] || line_probed[idx])) begin
        beat_found = 1'b1;
        beat_idx   = idx;
      end
    end
  end

  assign beat_second  = entry_q[beat_idx].written[0];
  assign beat_valid_o = beat_found;
  assign beat_o.addr  = entry_q[beat_idx].addr;
  assign beat_o.way   = entry_q[beat_idx].way;
  assign beat_o.beat  = beat_second;
  assign beat_o.data  = data_q[beat_idx][beat_second];

  // Clear of a dropped entry's L1 bits in the MSHR that held its line at the
  // first beat, in the next cycle. The MSHR answers nothing in that cycle, so
  // its next answer already finds the L1 copy gone. An MSHR that left at the
  // first beat wrote its tags then, and the clear goes to the tags instead.
  logic [CFG.MSHRS-1:0] lost_q;
  wb_idx_t lost_idx_q;
  logic [CFG.MSHRS-1:0] mshr_here;

  always_comb begin
    for (int m = 0; m < CFG.MSHRS; m++) begin
      mshr_here[m] = mshr_view_i[m].valid;
    end
  end

  assign mshr_lost_o = lost_q & mshr_here;

  // Last step, oldest entry first. A kept entry clears the L1 bits and sets
  // dirty once both beats are in the array. A dropped one clears the L1 bits
  // in the tags if they show them set and no MSHR has taken the clear.
  // Neither happens while a snoop, a probe or the evict unit has the line,
  // because their probe must report this data as dirty and the tag array
  // orders no core-side write against a snoop of the same line. A kept entry
  // also waits for the MSHR of its line to leave, and every entry waits while
  // a request of the line is in stage 3, which takes the step over when it
  // commits. An invalidate probe that answers with the written data takes a
  // kept entry over too.
  logic done_found;
  wb_idx_t done_idx;
  logic done_blocked;
  logic done_write;
  logic upd_shown_q;
  wb_idx_t upd_idx_q;

  always_comb begin
    done_found = upd_shown_q;
    done_idx   = upd_idx_q;
    for (int i = WB_ENTRIES - 1; i >= 0; i--) begin
      wb_idx_t idx;
      idx = wb_idx_t'(head_q + wb_ptr_t'(i));
      if (!upd_shown_q && 32'(i) < 32'(count) && entry_q[idx].looked && !entry_q[idx].done &&
          (!entry_q[idx].keep || (&entry_q[idx].written))) begin
        done_found = 1'b1;
        done_idx   = idx;
      end
    end
  end

  always_comb begin
    line_addr_t addr;
    addr = entry_q[done_idx].addr;
    done_blocked = 1'b0;
    for (int r = 0; r < MaxRings; r++) begin
      for (int s = 0; s < SnoopStages; s++) begin
        done_blocked |= busy_i[r][s].valid && busy_i[r][s].addr == addr;
      end
    end
    for (int p = 0; p < Probers; p++) begin
      done_blocked |= probe_req_valid_i[p] && probe_req_i[p].addr == addr;
    end
    for (int i = 0; i < PROBE_ENTRIES; i++) begin
      done_blocked |= probe_lines_i[i].valid && probe_lines_i[i].addr == addr;
    end
    for (int v = 0; v < CFG.VICTIMS; v++) begin
      done_blocked |= victim_view_i[v].valid && victim_view_i[v].addr == addr;
    end
    done_blocked |= entry_q[done_idx].keep && mshr_hold[done_idx];
    done_blocked |= stage3_line_i.valid && stage3_line_i.addr == addr;
  end

  assign done_write = entry_q[done_idx].keep ||
      (entry_q[done_idx].clear && entry_q[done_idx].owned && !entry_q[done_idx].stale);

  // Once shown, the write stays until the tag array takes it
  assign upd_valid_o = upd_shown_q || (done_found && !done_blocked && done_write);
  assign upd_stale_o = entry_q[done_idx].stale;

  // A kept entry whose way is filled with another line is finished without
  // its tag write, unless that write is already shown
  logic [WB_ENTRIES-1:0] refilled;

  always_comb begin
    for (int i = 0; i < WB_ENTRIES; i++) begin
      refilled[i] = fill_i.valid && entry_q[i].valid && entry_q[i].looked &&
          (entry_q[i].keep || entry_q[i].owned) && fill_i.way == entry_q[i].way &&
          fill_i.addr[SetBits-1:0] == entry_q[i].addr[SetBits-1:0] &&
          fill_i.addr != entry_q[i].addr;
    end
  end

  always_comb begin
    upd_o = '0;
    upd_o.addr = entry_q[done_idx].addr;
    upd_o.way = entry_q[done_idx].way;
    upd_o.mask.l1_present = 1'b1;
    upd_o.mask.l1_unique = 1'b1;
    upd_o.mask.dirty = entry_q[done_idx].keep;
    upd_o.state.dirty = 1'b1;
  end

  // Entries whose last step a request in stage 3 may take over: decided, with
  // its beats in the array, and no tag write shown
  always_comb begin
    for (int i = 0; i < WB_ENTRIES; i++) begin
      settle_lines_o[i].valid = entry_q[i].valid && (entry_q[i].done ||
          (entry_q[i].looked && (!entry_q[i].keep || (&entry_q[i].written)) &&
           !(upd_shown_q && upd_idx_q == wb_idx_t'(i))));
      settle_lines_o[i].addr = entry_q[i].addr;
      settle_dirty_o[i] = entry_q[i].keep && !entry_q[i].done;
      settle_clear_o[i] = entry_q[i].clear && !entry_q[i].done;
    end
  end

  // Entry state
  logic pop;

  assign pop = (count != 0) && entry_q[head_q[PtrBits-1:0]].complete &&
      entry_q[head_q[PtrBits-1:0]].done && !(beat_valid_o && beat_idx == head_q[PtrBits-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      expect_last_q <= 1'b0;
      lookup_busy_q <= 1'b0;
      lookup_void_q <= 1'b0;
      lookup_idx_q <= '0;
      upd_shown_q <= 1'b0;
      upd_idx_q <= '0;
      last_beat_q <= 1'b0;
      lost_q <= '0;
      lost_idx_q <= '0;
      error_o <= '0;
    end else begin
      error_o <= '0;
      last_beat_q <= accept && expect_last_q;
      lost_q <= '0;
      lost_idx_q <= fill_idx;
      if (|mshr_lost_o) begin
        entry_q[lost_idx_q].clear <= 1'b0;
      end

      // Stale entries first, so a new writeback taken into a freed entry wins
      for (int i = 0; i < WB_ENTRIES; i++) begin
        if (refilled[i]) begin
          entry_q[i].stale <= 1'b1;
        end
        if ((refilled[i] || entry_q[i].stale) && !(upd_valid_o && done_idx == wb_idx_t'(i))) begin
          entry_q[i].done <= 1'b1;
        end
      end

      if (pop) begin
        entry_q[head_q[PtrBits-1:0]].valid <= 1'b0;
        head_q <= head_q + 1'b1;
      end

      if (lookup_valid_o && lookup_ready_i) begin
        lookup_busy_q <= 1'b1;
        lookup_void_q <= 1'b0;
        lookup_idx_q  <= lookup_idx;
      end
      if (result_valid_i) begin
        lookup_busy_q <= 1'b0;
        if (!lookup_void_q) begin
          entry_q[lookup_idx_q].looked <= 1'b1;
          entry_q[lookup_idx_q].keep <= !entry_q[lookup_idx_q].crossed &&
              (entry_q[lookup_idx_q].by_mshr || (result_owned && result_unique));
          entry_q[lookup_idx_q].owned <= result_owned;
          entry_q[lookup_idx_q].way <= entry_q[lookup_idx_q].by_mshr ?
              entry_q[lookup_idx_q].mshr_way : result_way;
        end
      end

      if (accept) begin
        if (!expect_last_q) begin
          if (core_wb_i.last) begin
            error_o <= error_of(ERR_L1_PROTOCOL, core_wb_i.addr);
          end else begin
            entry_q[fill_idx] <= '0;
            entry_q[fill_idx].valid <= 1'b1;
            entry_q[fill_idx].addr <= core_wb_i.addr;
            entry_q[fill_idx].crossed <= crossing || (offer_mshr && !offer_unique) || rsp_on_way_i;
            entry_q[fill_idx].by_mshr <= !crossing && !rsp_on_way_i && offer_mshr && offer_unique;
            entry_q[fill_idx].clear <= !rsp_on_way_i;
            entry_q[fill_idx].mshr_way <= offer_way;
            if ((crossing || !offer_unique) && !rsp_on_way_i) begin
              lost_q <= offer_match;
            end
            tail_q <= tail_q + 1'b1;
            expect_last_q <= 1'b1;
          end
        end else begin
          expect_last_q <= 1'b0;
          if (!discard) begin
            entry_q[fill_idx].complete <= 1'b1;
          end else begin
            error_o <= error_of(ERR_L1_PROTOCOL, core_wb_i.addr);
            entry_q[fill_idx].valid <= 1'b0;
            tail_q <= tail_q - 1'b1;
            // its lookup result, still to come, belongs to no entry
            if (lookup_busy_q && lookup_idx_q == fill_idx && !result_valid_i) begin
              lookup_void_q <= 1'b1;
            end
          end
        end
      end

      if (beat_valid_o && beat_ready_i) begin
        entry_q[beat_idx].written[beat_second] <= 1'b1;
      end

      upd_shown_q <= upd_valid_o && !upd_ready_i;
      upd_idx_q   <= done_idx;
      if (upd_valid_o && upd_ready_i) begin
        entry_q[done_idx].done <= 1'b1;
      end
      if (done_found && !upd_shown_q && !done_blocked && !done_write) begin
        entry_q[done_idx].done <= 1'b1;
      end

      for (int i = 0; i < WB_ENTRIES; i++) begin
        // A claimed writeback needs no tag write, unless it is already shown
        if (claim_i && entry_q[i].valid && entry_q[i].keep && (&entry_q[i].written) &&
            entry_q[i].addr == merge_addr_i && !(upd_shown_q && upd_idx_q == wb_idx_t'(i))) begin
          entry_q[i].done <= 1'b1;
        end
        // A request that commits in stage 3 has written the step's bits itself
        if (settle_i.valid && settle_lines_o[i].valid && entry_q[i].addr == settle_i.addr) begin
          entry_q[i].done <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      data_q[fill_idx][expect_last_q] <= core_wb_i.data;
    end
  end

  // Views for the request pipeline and the probe service
  always_comb begin
    for (int i = 0; i < WB_ENTRIES; i++) begin
      lines_o[i].valid = entry_q[i].valid;
      lines_o[i].addr  = entry_q[i].addr;
    end
  end

  always_comb begin
    for (int c = 0; c < PROBE_ENTRIES; c++) begin
      conflict_o[c] = accept && (core_wb_i.addr == check_addr_i[c]);
    end
    merge_match_o = 1'b0;
    for (int i = 0; i < WB_ENTRIES; i++) begin
      for (int c = 0; c < PROBE_ENTRIES; c++) begin
        conflict_o[c] |= entry_q[i].valid && !dropped[i] &&
            !(&entry_q[i].written) && entry_q[i].addr == check_addr_i[c];
      end
      merge_match_o |= entry_q[i].valid && entry_q[i].keep && (&entry_q[i].written) &&
          !entry_q[i].done && entry_q[i].addr == merge_addr_i;
    end
  end

`ifndef SYNTHESIS
  a_not_ready_inactive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active_i |-> !core_wb_ready_o)
  else $error("core_wb_ready_o high during the tag walk");
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count) <= WB_ENTRIES)
  else $error("writeback buffer overflow");
  a_one_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_i |-> lookup_busy_q)
  else $error("writeback lookup result without a lookup");
  a_one_owner_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_i |-> $onehot0(way_owned))
  else $error("two ways hold the L1's copy of one line");
  a_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (beat_valid_o && !beat_ready_i) |=> (beat_valid_o && $stable(
      beat_o
  )))
  else $error("writeback beat changed before it was accepted");
  a_update_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (upd_valid_o && !upd_ready_i) |=> (upd_valid_o && $stable(
      upd_o
  )))
  else $error("writeback tag write changed before it was taken");
  a_no_beat_under_open_probe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept && !expect_last_q |-> !probe_asked)
  else $error("writeback taken while a probe of its line waits for the L1's answer");
  a_update_after_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      upd_valid_o && entry_q[done_idx].keep |-> (&entry_q[done_idx].written))
  else $error("L1 bits cleared before the writeback data is in the array");
  a_dropped_writes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_o |-> entry_q[beat_idx].keep && !entry_q[beat_idx].crossed)
  else $error("data of a dropped writeback written into the array");
  a_lost_one_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(mshr_lost_o))
  else $error("L1 bits of one line cleared in two MSHRs");
  a_lost_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|mshr_lost_o) |-> entry_q[lost_idx_q].valid && entry_q[lost_idx_q].crossed &&
      entry_q[lost_idx_q].clear)
  else $error("L1 bits cleared in an MSHR for a writeback that is not dropped");
  a_kept_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      upd_valid_o && entry_q[done_idx].keep |-> entry_q[done_idx].clear)
  else $error("kept writeback with its L1 bits already cleared");
  a_no_step_under_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (upd_valid_o && !upd_shown_q) |->
      !(stage3_line_i.valid && stage3_line_i.addr == entry_q[done_idx].addr))
  else $error("writeback step started while a request of its line is in stage 3");
  // A kept writeback's beats land before any later grant of its line: an
  // MSHR of the line answers the L1 only after a probe, which waits for them
  logic beat_after_grant;

  always_comb begin
    beat_after_grant = 1'b0;
    for (int m = 0; m < CFG.MSHRS; m++) begin
      beat_after_grant |= mshr_view_i[m].valid && mshr_view_i[m].kind != REQ_COLLECT &&
          mshr_view_i[m].addr == beat_o.addr && !mshr_unique_i[m];
    end
  end

  a_beat_before_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_o && beat_ready_i |-> !beat_after_grant || line_probed[beat_idx])
  else $error("writeback beat of line %h after the L1 lost its unique copy", beat_o.addr);
  for (genvar i = 0; i < WB_ENTRIES; i++) begin : g_settle
    a_settle_decided :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        settle_i.valid && entry_q[i].valid && entry_q[i].addr == settle_i.addr |->
        settle_lines_o[i].valid)
    else $error("request committed over an undecided writeback of line %h", settle_i.addr);
  end
`endif

endmodule
