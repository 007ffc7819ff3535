// Core port: the L1 side of the agent.
// Requests run through the hit pipeline (tst_core_hit_pipe) and come back
// through the response path (tst_core_rsp), writebacks and probes have their
// own units, and this level shares the tag write port and the beat write port
// between them and sees that no probe overtakes a response of its line.
module tst_core_port #(
  parameter tst_pkg::tst_cfg_t CFG         = tst_pkg::TstCfgDefault,
  parameter type               core_req_t  = tst_pkg::core_req_t,
  parameter type               core_wb_t   = tst_pkg::core_wb_t,
  parameter type               core_rsp_t  = tst_pkg::core_rsp_t,
  parameter type               probe_t     = tst_pkg::probe_t,
  parameter type               probe_rsp_t = tst_pkg::probe_rsp_t
) (
  input logic clk_i,
  input logic rst_ni,
  input logic active_i,

  // L1
  input  logic       core_req_valid_i,
  output logic       core_req_ready_o,
  input  core_req_t  core_req_i,
  input  logic       core_wb_valid_i,
  output logic       core_wb_ready_o,
  input  core_wb_t   core_wb_i,
  output logic       core_rsp_valid_o,
  input  logic       core_rsp_ready_i,
  output core_rsp_t  core_rsp_o,
  output logic       probe_valid_o,
  input  logic       probe_ready_i,
  output probe_t     probe_o,
  input  logic       probe_rsp_valid_i,
  output logic       probe_rsp_ready_o,
  input  probe_rsp_t probe_rsp_i,

  // tag array, core copy
  output logic                                tag_rd_valid_o,
  output tst_pkg::line_addr_t                 tag_rd_addr_o,
  input  logic                                tag_rd_ready_i,
  input  tst_pkg::tag_way_t    [CFG.WAYS-1:0] tag_rd_ways_i,
  input  logic                 [CFG.WAYS-1:0] tag_rd_mru_i,
  output logic                                mru_valid_o,
  output tst_pkg::line_addr_t                 mru_addr_o,
  output tst_pkg::way_idx_t                   mru_way_o,
  output logic                                tag_upd_valid_o,
  output tst_pkg::tag_update_t                tag_upd_o,
  output logic                                tag_upd_stale_o,
  input  logic                                tag_upd_ready_i,
  input  tst_pkg::tag_fill_t                  tag_fill_i,

  // hazards
  input  tst_pkg::busy_line_t    [tst_pkg::MaxRings-1:0][tst_pkg::SnoopStages-1:0] busy_i,
  input  tst_pkg::queued_lines_t [tst_pkg::MaxRings-1:0]                           probing_i,
  input  tst_pkg::mshr_view_t    [        CFG.MSHRS-1:0]                           mshr_view_i,
  input  logic                   [        CFG.MSHRS-1:0]                           mshr_unique_i,
  output logic                   [        CFG.MSHRS-1:0]                           mshr_lost_o,
  input  tst_pkg::victim_view_t  [      CFG.VICTIMS-1:0]                           victim_view_i,

  // MSHR file
  output logic                 alloc_valid_o,
  output tst_pkg::mshr_alloc_t alloc_o,
  input  logic                 alloc_ready_i,
  output logic                 merge_valid_o,
  output tst_pkg::mshr_merge_t merge_o,
  input  logic                 merge_ready_i,
  input  logic                 mshr_rsp_valid_i,
  input  core_rsp_t            mshr_rsp_i,
  input  tst_pkg::line_addr_t  mshr_rsp_addr_i,
  output logic                 mshr_rsp_ready_o,

  // eviction
  output logic                 victim_valid_o,
  output tst_pkg::victim_req_t victim_o,
  input  logic                 victim_ready_i,

  // data array
  output logic                      data_rd_valid_o,
  output tst_pkg::data_line_ref_t   data_rd_o,
  input  logic                      data_rd_gnt_i,
  input  tst_pkg::line_data_t       data_rd_i,
  output logic                      beat_valid_o,
  output tst_pkg::data_beat_write_t beat_o,
  input  logic                      beat_ready_i,
  output logic                      forward_valid_o,
  output tst_pkg::data_beat_write_t forward_o,

  // probe service, indexed by tst_pkg::prober_e
  input  logic                   [tst_pkg::Probers-1:0] probe_req_valid_i,
  input  tst_pkg::probe_req_t    [tst_pkg::Probers-1:0] probe_req_i,
  output logic                   [tst_pkg::Probers-1:0] probe_req_ready_o,
  output tst_pkg::probe_done_t   [tst_pkg::Probers-1:0] probe_done_o,
  output tst_pkg::busy_line_t    [                 1:0] wb_stored_o,
  output tst_pkg::error_event_t                         error_o,
  output tst_pkg::event_pulses_t                        events_o
);

  import tst_pkg::*;

  localparam int unsigned ReqEntries = 4;
  localparam int unsigned HitEntries = 6;
  localparam int unsigned WbEntries = 2;
  localparam int unsigned CreditBits = $clog2(HitEntries + 1);

  logic wb_lookup_valid;
  line_addr_t wb_lookup_addr;
  logic wb_lookup_ready;
  logic wb_result_valid;

  logic aux_upd_valid;
  tag_update_t aux_upd;
  logic aux_upd_ready;
  logic aux_upd_stale;

  busy_line_t [WbEntries-1:0] wb_lines;
  busy_line_t [WbEntries-1:0] wb_settle;
  logic [WbEntries-1:0] wb_dirty;
  logic [WbEntries-1:0] wb_clear;
  logic wb_on_way;
  logic wb_hold;
  busy_line_t settle;
  busy_line_t probe_finished;
  busy_line_t [ProbeEntries-1:0] probe_lines;
  busy_line_t [ProbeEntries+Probers-1:0] probe_held;
  busy_line_t [ProbeEntries-1:0] probe_issued;
  busy_line_t [ProbeEntries-1:0] probe_asked;
  busy_line_t stage3_line;

  logic [CreditBits-1:0] hit_inflight;
  logic rsp_pending;
  logic hit_valid;
  core_rsp_t hit_rsp;
  line_addr_t hit_addr;

  line_addr_t [ProbeEntries-1:0] check_addr;
  logic [ProbeEntries-1:0] rsp_conflict;
  logic [ProbeEntries-1:0] wb_conflict;
  logic [ProbeEntries-1:0] probe_conflict;
  line_addr_t merge_addr;
  logic merge_match;
  logic claim;

  logic wb_beat_valid;
  data_beat_write_t wb_beat;
  logic wb_beat_ready;
  logic probe_beat_valid;
  data_beat_write_t probe_beat;
  logic probe_beat_ready;

  logic wb_upd_valid;
  tag_update_t wb_upd;
  logic wb_upd_ready;
  logic wb_upd_stale;
  logic probe_upd_valid;
  tag_update_t probe_upd;
  logic probe_upd_ready;
  logic probe_upd_stale;
  logic take_wb_upd;

  error_event_t wb_error;
  error_event_t probe_error;

  tst_core_hit_pipe #(
    .CFG          (CFG),
    .core_req_t   (core_req_t),
    .core_rsp_t   (core_rsp_t),
    .REQ_ENTRIES  (ReqEntries),
    .HIT_CREDITS  (HitEntries),
    .WB_ENTRIES   (WbEntries),
    .PROBE_ENTRIES(ProbeEntries + Probers)
  ) u_hit_pipe (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .active_i         (active_i),
    .core_req_valid_i (core_req_valid_i),
    .core_req_ready_o (core_req_ready_o),
    .core_req_i       (core_req_i),
    .wb_lookup_valid_i(wb_lookup_valid),
    .wb_lookup_addr_i (wb_lookup_addr),
    .wb_lookup_ready_o(wb_lookup_ready),
    .wb_result_valid_o(wb_result_valid),
    .tag_rd_valid_o   (tag_rd_valid_o),
    .tag_rd_addr_o    (tag_rd_addr_o),
    .tag_rd_ready_i   (tag_rd_ready_i),
    .tag_rd_ways_i    (tag_rd_ways_i),
    .tag_rd_mru_i     (tag_rd_mru_i),
    .mru_valid_o      (mru_valid_o),
    .mru_addr_o       (mru_addr_o),
    .mru_way_o        (mru_way_o),
    .tag_upd_valid_o  (tag_upd_valid_o),
    .tag_upd_o        (tag_upd_o),
    .tag_upd_stale_o  (tag_upd_stale_o),
    .tag_upd_ready_i  (tag_upd_ready_i),
    .fill_i           (tag_fill_i),
    .aux_upd_valid_i  (aux_upd_valid),
    .aux_upd_wb_i     (take_wb_upd),
    .aux_upd_i        (aux_upd),
    .aux_upd_stale_i  (aux_upd_stale),
    .aux_upd_ready_o  (aux_upd_ready),
    .busy_i           (busy_i),
    .probing_i        (probing_i),
    .mshr_view_i      (mshr_view_i),
    .victim_view_i    (victim_view_i),
    .wb_lines_i       (wb_lines),
    .wb_settle_i      (wb_settle),
    .wb_dirty_i       (wb_dirty),
    .wb_clear_i       (wb_clear),
    .wb_hold_i        (wb_hold),
    .probe_lines_i    (probe_held),
    .alloc_valid_o    (alloc_valid_o),
    .alloc_o          (alloc_o),
    .alloc_ready_i    (alloc_ready_i),
    .merge_valid_o    (merge_valid_o),
    .merge_o          (merge_o),
    .merge_ready_i    (merge_ready_i),
    .victim_valid_o   (victim_valid_o),
    .victim_o         (victim_o),
    .victim_ready_i   (victim_ready_i),
    .data_rd_valid_o  (data_rd_valid_o),
    .data_rd_o        (data_rd_o),
    .data_rd_gnt_i    (data_rd_gnt_i),
    .hit_inflight_i   (hit_inflight),
    .rsp_pending_i    (rsp_pending),
    .hit_valid_o      (hit_valid),
    .hit_rsp_o        (hit_rsp),
    .hit_addr_o       (hit_addr),
    .stage3_line_o    (stage3_line),
    .settle_o         (settle)
  );

  tst_core_rsp #(
    .CFG        (CFG),
    .core_rsp_t (core_rsp_t),
    .HIT_ENTRIES(HitEntries),
    .CHECKS     (ProbeEntries)
  ) u_rsp (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .hit_valid_i     (hit_valid),
    .hit_rsp_i       (hit_rsp),
    .hit_addr_i      (hit_addr),
    .data_rd_i       (data_rd_i),
    .mshr_rsp_valid_i(mshr_rsp_valid_i),
    .mshr_rsp_i      (mshr_rsp_i),
    .mshr_rsp_addr_i (mshr_rsp_addr_i),
    .mshr_rsp_ready_o(mshr_rsp_ready_o),
    .core_rsp_valid_o(core_rsp_valid_o),
    .core_rsp_ready_i(core_rsp_ready_i),
    .core_rsp_o      (core_rsp_o),
    .hit_inflight_o  (hit_inflight),
    .check_addr_i    (check_addr),
    .conflict_o      (rsp_conflict),
    .offer_addr_i    (core_req_i.addr),
    .offer_pending_o (rsp_pending),
    .wb_addr_i       (core_wb_i.addr),
    .wb_on_way_o     (wb_on_way),
    .hold_valid_i    (probe_valid_o),
    .hold_addr_i     (probe_o.addr)
  );

  tst_core_wb #(
    .CFG          (CFG),
    .core_wb_t    (core_wb_t),
    .WB_ENTRIES   (WbEntries),
    .PROBE_ENTRIES(ProbeEntries)
  ) u_wb (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .active_i           (active_i),
    .core_wb_valid_i    (core_wb_valid_i),
    .core_wb_ready_o    (core_wb_ready_o),
    .core_wb_i          (core_wb_i),
    .rsp_on_way_i       (wb_on_way),
    .probe_shown_valid_i(probe_valid_o),
    .probe_shown_addr_i (probe_o.addr),
    .probe_issued_i     (probe_issued),
    .probe_asked_i      (probe_asked),
    .probe_lines_i      (probe_lines),
    .probe_req_valid_i  (probe_req_valid_i),
    .probe_req_i        (probe_req_i),
    .busy_i             (busy_i),
    .victim_view_i      (victim_view_i),
    .mshr_view_i        (mshr_view_i),
    .mshr_unique_i      (mshr_unique_i),
    .probe_finished_i   (probe_finished),
    .mshr_lost_o        (mshr_lost_o),
    .req_hold_o         (wb_hold),
    .lookup_valid_o     (wb_lookup_valid),
    .lookup_addr_o      (wb_lookup_addr),
    .lookup_ready_i     (wb_lookup_ready),
    .result_valid_i     (wb_result_valid),
    .tag_rd_ways_i      (tag_rd_ways_i),
    .beat_valid_o       (wb_beat_valid),
    .beat_o             (wb_beat),
    .beat_ready_i       (wb_beat_ready),
    .upd_valid_o        (wb_upd_valid),
    .upd_o              (wb_upd),
    .upd_stale_o        (wb_upd_stale),
    .upd_ready_i        (wb_upd_ready),
    .fill_i             (tag_fill_i),
    .lines_o            (wb_lines),
    .settle_lines_o     (wb_settle),
    .settle_dirty_o     (wb_dirty),
    .settle_clear_o     (wb_clear),
    .stage3_line_i      (stage3_line),
    .settle_i           (settle),
    .check_addr_i       (check_addr),
    .conflict_o         (wb_conflict),
    .merge_addr_i       (merge_addr),
    .merge_match_o      (merge_match),
    .claim_i            (claim),
    .error_o            (wb_error)
  );

  tst_core_probe #(
    .CFG          (CFG),
    .probe_t      (probe_t),
    .probe_rsp_t  (probe_rsp_t),
    .PROBE_ENTRIES(ProbeEntries)
  ) u_probe (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .probe_req_valid_i(probe_req_valid_i),
    .probe_req_i      (probe_req_i),
    .victim_view_i    (victim_view_i),
    .probe_req_ready_o(probe_req_ready_o),
    .probe_done_o     (probe_done_o),
    .probe_valid_o    (probe_valid_o),
    .probe_ready_i    (probe_ready_i),
    .probe_o          (probe_o),
    .probe_rsp_valid_i(probe_rsp_valid_i),
    .probe_rsp_ready_o(probe_rsp_ready_o),
    .probe_rsp_i      (probe_rsp_i),
    .check_addr_o     (check_addr),
    .conflict_i       (probe_conflict),
    .merge_addr_o     (merge_addr),
    .merge_match_i    (merge_match),
    .claim_o          (claim),
    .beat_valid_o     (probe_beat_valid),
    .beat_o           (probe_beat),
    .beat_ready_i     (probe_beat_ready),
    .upd_valid_o      (probe_upd_valid),
    .upd_o            (probe_upd),
    .upd_stale_o      (probe_upd_stale),
    .upd_ready_i      (probe_upd_ready),
    .fill_i           (tag_fill_i),
    .lines_o          (probe_lines),
    .issued_o         (probe_issued),
    .asked_o          (probe_asked),
    .finished_o       (probe_finished),
    .error_o          (probe_error)
  );

  // A probe waits while a response or writeback of its line is on its way, or
  // while a hit of its line is in stage 3
  always_comb begin
    for (int i = 0; i < ProbeEntries; i++) begin
      probe_conflict[i] = rsp_conflict[i] || wb_conflict[i] ||
          (stage3_line.valid && stage3_line.addr == check_addr[i]);
    end
  end

  // A core access waits for every probe of its line, queued or still asked for
  always_comb begin
    probe_held[ProbeEntries-1:0] = probe_lines;
    for (int p = 0; p < Probers; p++) begin
      probe_held[ProbeEntries+p].valid = probe_req_valid_i[p];
      probe_held[ProbeEntries+p].addr  = probe_req_i[p].addr;
    end
  end

  // Beat writes: probe answers first, they hold up a snoop. A beat that was
  // shown keeps the port until it is taken.
  logic wb_beat_locked_q;
  logic take_wb_beat;

  assign take_wb_beat = wb_beat_locked_q || !probe_beat_valid;
  assign beat_valid_o = take_wb_beat ? wb_beat_valid : probe_beat_valid;
  assign beat_o = take_wb_beat ? wb_beat : probe_beat;
  assign probe_beat_ready = beat_ready_i && !take_wb_beat;
  assign wb_beat_ready = beat_ready_i && take_wb_beat;

  // A probe beat that waits for the port is also shown to snoop reads, because
  // a snoop engine may read the line once the answer is in
  assign forward_valid_o = probe_beat_valid;
  assign forward_o = probe_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_beat_locked_q <= 1'b0;
    end else begin
      wb_beat_locked_q <= take_wb_beat && wb_beat_valid && !wb_beat_ready;
    end
  end

  // Tag writes behind the hit pipeline's own: probes, then writebacks. A
  // writeback write that was shown keeps the port until it is taken.
  logic wb_upd_locked_q;

  assign take_wb_upd = wb_upd_locked_q || !probe_upd_valid;
  assign aux_upd_valid = take_wb_upd ? wb_upd_valid : probe_upd_valid;
  assign aux_upd = take_wb_upd ? wb_upd : probe_upd;
  assign aux_upd_stale = take_wb_upd ? wb_upd_stale : probe_upd_stale;
  assign probe_upd_ready = aux_upd_ready && !take_wb_upd;
  assign wb_upd_ready = aux_upd_ready && take_wb_upd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_upd_locked_q <= 1'b0;
    end else begin
      wb_upd_locked_q <= take_wb_upd && wb_upd_valid && !wb_upd_ready;
    end
  end

  // Lines a kept writeback made dirty this cycle: its own tag write, or a
  // request in stage 3 that took its last step over. The snoop engines mark
  // the messages with P of the line they still hold.
  always_comb begin
    wb_stored_o[0].valid = wb_upd_valid && wb_upd_ready && wb_upd.mask.dirty;
    wb_stored_o[0].addr  = wb_upd.addr;
    wb_stored_o[1].valid = 1'b0;
    wb_stored_o[1].addr  = settle.addr;
    for (int i = 0; i < WbEntries; i++) begin
      wb_stored_o[1].valid |= settle.valid && wb_settle[i].valid && wb_dirty[i] &&
          (wb_settle[i].addr == settle.addr);
    end
  end

  assign error_o = error_merge(probe_error, wb_error);

  always_comb begin
    events_o = '0;
    events_o.hit = hit_valid;
  end

`ifndef SYNTHESIS
  a_beat_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (beat_valid_o && !beat_ready_i) |=> (beat_valid_o && $stable(
      beat_o
  )))
  else $error("beat write changed before it was taken");
  a_update_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {probe_upd_valid && probe_upd_ready, wb_upd_valid && wb_upd_ready}
  ))
  else $error("two tag writes accepted at once");
`endif

endmodule
