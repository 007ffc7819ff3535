// Thisted-L2C agent: the private L2 of one core and its stop on the ring.
// The ring stop and the snoop engine are built once per ring, the other units
// once. Every token and data message leaves through the snoop engine's
// outbound queue of its ring; the units meet only through the channels of the
// shared package.
module tst_l2c #(
  parameter tst_pkg::tst_cfg_t CFG         = tst_pkg::TstCfgDefault,
  parameter type               core_req_t  = tst_pkg::core_req_t,
  parameter type               core_wb_t   = tst_pkg::core_wb_t,
  parameter type               core_rsp_t  = tst_pkg::core_rsp_t,
  parameter type               probe_t     = tst_pkg::probe_t,
  parameter type               probe_rsp_t = tst_pkg::probe_rsp_t,
  parameter type               ring_req_t  = tst_pkg::ring_req_t,
  parameter type               ring_tok_t  = tst_pkg::ring_tok_t,
  parameter type               ring_data_t = tst_pkg::ring_data_t
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  tst_pkg::stop_id_t        stop_id_i,
  // L1 miss interface
  input  logic                     core_req_valid_i,
  output logic                     core_req_ready_o,
  input  core_req_t                core_req_i,
  input  logic                     core_wb_valid_i,
  output logic                     core_wb_ready_o,
  input  core_wb_t                 core_wb_i,
  output logic                     core_rsp_valid_o,
  input  logic                     core_rsp_ready_i,
  output core_rsp_t                core_rsp_o,
  output logic                     probe_valid_o,
  input  logic                     probe_ready_i,
  output probe_t                   probe_o,
  input  logic                     probe_rsp_valid_i,
  output logic                     probe_rsp_ready_o,
  input  probe_rsp_t               probe_rsp_i,
  // Rings, index = ring number
  input  ring_req_t         [ 1:0] ring_req_i,
  output ring_req_t         [ 1:0] ring_req_o,
  input  ring_tok_t         [ 1:0] ring_tok_i,
  output ring_tok_t         [ 1:0] ring_tok_o,
  input  ring_data_t        [ 1:0] ring_data_i,
  output ring_data_t        [ 1:0] ring_data_o,
  // Registers
  input  logic                     apb_psel_i,
  input  logic                     apb_penable_i,
  input  logic                     apb_pwrite_i,
  input  logic              [11:0] apb_paddr_i,
  input  logic              [31:0] apb_pwdata_i,
  output logic              [31:0] apb_prdata_o,
  output logic                     apb_pready_o,
  output logic                     apb_pslverr_o,
  output logic                     irq_o
);

  import tst_pkg::*;

  localparam int unsigned Rings = CFG.RING_COUNT;

  // Reset
  logic rst_n;
  logic active;

  tst_sync_reset #(
    .STAGES(2)
  ) u_sync_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // Channels
  busy_line_t  [MaxRings-1:0][SnoopStages-1:0] busy;
  queued_view_t  [MaxRings-1:0]                queued;
  queued_push_t  [MaxRings-1:0]                queued_push;
  queued_lines_t [MaxRings-1:0]                queued_flip;
  queued_lines_t [MaxRings-1:0]                probing;
  mshr_view_t  [CFG.MSHRS-1:0]                 mshr_view;
  logic        [CFG.MSHRS-1:0]                 mshr_unique;
  logic        [CFG.MSHRS-1:0]                 mshr_lost;
  victim_view_t [CFG.VICTIMS-1:0]              victim_view;

  ring_req_t   [MaxRings-1:0] snoop_req;
  ring_tok_t   [MaxRings-1:0] ret;
  logic        [MaxRings-1:0] ret_room;
  mshr_take_t  [MaxRings-1:0] take_tok;
  mshr_take_t  [MaxRings-1:0] take_data;
  req_back_t   [MaxRings-1:0] req_back;
  mshr_record_t [MaxRings-1:0] mshr_record;
  mshr_holder_t [MaxRings-1:0] mshr_holder;

  logic        [MaxRings-1:0] req_inject_valid;
  ring_req_t   [MaxRings-1:0] req_inject;
  logic        [MaxRings-1:0] req_inject_ready;
  logic        [MaxRings-1:0] tok_inject_valid;
  ring_tok_t   [MaxRings-1:0] tok_inject;
  logic        [MaxRings-1:0] tok_inject_ready;
  logic        [MaxRings-1:0] data_inject_valid;
  ring_data_t  [MaxRings-1:0] data_inject;
  logic        [MaxRings-1:0] data_inject_ready;
  logic        [MaxRings-1:0] data_inject_late;
  line_data_t  [MaxRings-1:0] data_payload;

  logic        [MaxRings-1:0] mshr_out_valid;
  out_desc_t   [MaxRings-1:0] mshr_out;
  logic        [MaxRings-1:0] mshr_out_ready;
  logic        [MaxRings-1:0] evict_out_valid;
  out_desc_t   [MaxRings-1:0] evict_out;
  logic        [MaxRings-1:0] evict_out_ready;

  victim_event_t [MaxRings-1:0] victim_claim;
  victim_event_t [MaxRings-1:0] victim_release;

  busy_line_t       [MaxRings-1:0]               snoop_tag_rd;
  tag_way_t         [MaxRings-1:0][CFG.WAYS-1:0] snoop_tag_ways;
  snoop_tag_write_t [MaxRings-1:0]               snoop_tag_wr;
  data_snoop_read_t [MaxRings-1:0]               snoop_data_rd;
  line_data_t       [MaxRings-1:0]               snoop_data;

  logic        [Probers-1:0] probe_req_valid;
  probe_req_t  [Probers-1:0] probe_req;
  logic        [Probers-1:0] probe_req_ready;
  probe_done_t [Probers-1:0] probe_done;
  busy_line_t  [        1:0] wb_stored;

  logic                       core_tag_rd_valid;
  line_addr_t                 core_tag_rd_addr;
  logic                       core_tag_rd_ready;
  tag_way_t    [CFG.WAYS-1:0] core_tag_ways;
  logic        [CFG.WAYS-1:0] core_tag_mru;
  logic                       mru_valid;
  line_addr_t                 mru_addr;
  way_idx_t                   mru_way;
  logic        [2:0]          tag_upd_valid;
  tag_update_t [2:0]          tag_upd;
  logic        [2:0]          tag_upd_ready;
  logic        [2:0]          tag_upd_stale;
  tag_fill_t                  tag_fill;

  // Only the core port holds L1-bit writes
  assign tag_upd_stale[2:1] = '0;

  logic           core_data_rd_valid;
  data_line_ref_t core_data_rd;
  logic           core_data_rd_gnt;
  line_data_t     core_data;
  logic           beat_valid;
  data_beat_write_t beat;
  logic           beat_ready;
  logic           forward_valid;
  data_beat_write_t forward;
  logic           fill_valid;
  data_fill_t     fill;
  logic           fill_ready;
  logic           load_valid;
  data_line_ref_t load;
  logic           load_ready;
  logic           load_data_valid;
  line_data_t     load_data;
  logic           capture_valid;
  victim_capture_t capture;
  logic           capture_ready;
  victim_event_t  capture_done;

  logic        alloc_valid;
  mshr_alloc_t alloc;
  logic        alloc_ready;
  logic        merge_valid;
  mshr_merge_t merge;
  logic        merge_ready;
  logic        mshr_rsp_valid;
  core_rsp_t   mshr_rsp;
  line_addr_t  mshr_rsp_addr;
  logic        mshr_rsp_ready;
  logic        collect_valid;
  mshr_alloc_t collect;
  logic        collect_ready;
  logic        victim_valid;
  victim_req_t victim;
  logic        victim_ready;

  // Errors and events: one slot per unit instance
  localparam int unsigned Reporters = 2 * MaxRings + 3;
  error_event_t  [Reporters-1:0] errors;
  event_pulses_t [Reporters-1:0] events;

  // Ring stops and snoop engines
  for (genvar r = 0; r < MaxRings; r++) begin : g_ring
    if (r < Rings) begin : g_present
      logic reserve_req;
      logic reserve_tok;
      logic reserve_data;

      tst_ring_stop #(
        .CFG        (CFG),
        .RING       (r),
        .ring_req_t (ring_req_t),
        .ring_tok_t (ring_tok_t),
        .ring_data_t(ring_data_t)
      ) u_ring_stop (
        .clk_i              (clk_i),
        .rst_ni             (rst_n),
        .stop_id_i          (stop_id_i),
        .active_i           (active),
        .ring_req_i         (ring_req_i[r]),
        .ring_req_o         (ring_req_o[r]),
        .ring_tok_i         (ring_tok_i[r]),
        .ring_tok_o         (ring_tok_o[r]),
        .ring_data_i        (ring_data_i[r]),
        .ring_data_o        (ring_data_o[r]),
        .snoop_req_o        (snoop_req[r]),
        .busy_i             (busy[r]),
        .reserve_req_i      (reserve_req),
        .reserve_tok_i      (reserve_tok),
        .reserve_data_i     (reserve_data),
        .ret_room_i         (ret_room[r]),
        .ret_o              (ret[r]),
        .mshr_view_i        (mshr_view),
        .take_tok_o         (take_tok[r]),
        .take_data_o        (take_data[r]),
        .req_back_o         (req_back[r]),
        .req_inject_valid_i (req_inject_valid[r]),
        .req_inject_i       (req_inject[r]),
        .req_inject_ready_o (req_inject_ready[r]),
        .tok_inject_valid_i (tok_inject_valid[r]),
        .tok_inject_i       (tok_inject[r]),
        .tok_inject_ready_o (tok_inject_ready[r]),
        .data_inject_valid_i(data_inject_valid[r]),
        .data_inject_i      (data_inject[r]),
        .data_inject_late_i (data_inject_late[r]),
        .data_payload_i     (data_payload[r]),
        .data_inject_ready_o(data_inject_ready[r]),
        .error_o            (errors[2*r]),
        .events_o           (events[2*r])
      );

      tst_snoop_engine #(
        .CFG        (CFG),
        .RING       (r),
        .ring_req_t (ring_req_t),
        .ring_tok_t (ring_tok_t),
        .ring_data_t(ring_data_t)
      ) u_snoop_engine (
        .clk_i              (clk_i),
        .rst_ni             (rst_n),
        .stop_id_i          (stop_id_i),
        .active_i           (active),
        .snoop_req_i        (snoop_req[r]),
        .busy_o             (busy[r]),
        .ret_i              (ret[r]),
        .ret_room_o         (ret_room[r]),
        .tok_inject_valid_o (tok_inject_valid[r]),
        .tok_inject_o       (tok_inject[r]),
        .tok_inject_ready_i (tok_inject_ready[r]),
        .data_inject_valid_o(data_inject_valid[r]),
        .data_inject_o      (data_inject[r]),
        .data_inject_late_o (data_inject_late[r]),
        .data_inject_ready_i(data_inject_ready[r]),
        .data_payload_o     (data_payload[r]),
        .queued_o           (queued[r]),
        .queued_push_o      (queued_push[r]),
        .flip_i             (queued_flip[r]),
        .probing_o          (probing[r]),
        .reserve_req_o      (reserve_req),
        .reserve_tok_o      (reserve_tok),
        .reserve_data_o     (reserve_data),
        .tag_rd_o           (snoop_tag_rd[r]),
        .tag_rd_ways_i      (snoop_tag_ways[r]),
        .tag_wr_o           (snoop_tag_wr[r]),
        .data_rd_o          (snoop_data_rd[r]),
        .data_rd_i          (snoop_data[r]),
        .mshr_view_i        (mshr_view),
        .mshr_record_o      (mshr_record[r]),
        .mshr_holder_o      (mshr_holder[r]),
        .mshr_out_valid_i   (mshr_out_valid[r]),
        .mshr_out_i         (mshr_out[r]),
        .mshr_out_ready_o   (mshr_out_ready[r]),
        .victim_view_i      (victim_view),
        .victim_claim_o     (victim_claim[r]),
        .victim_release_o   (victim_release[r]),
        .evict_out_valid_i  (evict_out_valid[r]),
        .evict_out_i        (evict_out[r]),
        .evict_out_ready_o  (evict_out_ready[r]),
        .probe_valid_o      (probe_req_valid[PROBER_SNOOP0+r]),
        .probe_o            (probe_req[PROBER_SNOOP0+r]),
        .probe_ready_i      (probe_req_ready[PROBER_SNOOP0+r]),
        .probe_done_i       (probe_done[PROBER_SNOOP0+r]),
        .wb_stored_i        (wb_stored),
        .error_o            (errors[2*r+1]),
        .events_o           (events[2*r+1])
      );
    end else begin : g_absent
      // A one-ring build keeps ring 1 empty
      assign ring_req_o[r]                       = '0;
      assign ring_tok_o[r]                       = '0;
      assign ring_data_o[r]                      = '0;
      assign snoop_req[r]                        = '0;
      assign busy[r]                             = '0;
      assign queued[r]                           = '0;
      assign queued_push[r]                      = '0;
      assign probing[r]                          = '0;
      assign ret[r]                              = '0;
      assign ret_room[r]                         = 1'b0;
      assign take_tok[r]                         = '0;
      assign take_data[r]                        = '0;
      assign req_back[r]                         = '0;
      assign req_inject_ready[r]                 = 1'b0;
      assign tok_inject_valid[r]                 = 1'b0;
      assign tok_inject[r]                       = '0;
      assign tok_inject_ready[r]                 = 1'b0;
      assign data_inject_valid[r]                = 1'b0;
      assign data_inject[r]                      = '0;
      assign data_inject_ready[r]                = 1'b0;
      assign data_inject_late[r]                 = 1'b0;
      assign data_payload[r]                     = '0;
      assign snoop_tag_rd[r]                     = '0;
      assign snoop_tag_wr[r]                     = '0;
      assign snoop_data_rd[r]                    = '0;
      assign mshr_record[r]                      = '0;
      assign mshr_holder[r]                      = '0;
      assign mshr_out_ready[r]                   = 1'b0;
      assign evict_out_ready[r]                  = 1'b0;
      assign victim_claim[r]                     = '0;
      assign victim_release[r]                   = '0;
      assign probe_req_valid[PROBER_SNOOP0+r]    = 1'b0;
      assign probe_req[PROBER_SNOOP0+r]          = '0;
      assign errors[2*r]                         = '0;
      assign errors[2*r+1]                       = '0;
      assign events[2*r]                         = '0;
      assign events[2*r+1]                       = '0;

      // Ring 1 signals that nothing reads in a one-ring build
      logic unused_ring;
      assign unused_ring = ^{ring_req_i[r], ring_tok_i[r], ring_data_i[r], snoop_req[r], ret[r],
                             ret_room[r], req_inject_valid[r], req_inject[r],
                             tok_inject_valid[r], tok_inject[r], tok_inject_ready[r],
                             data_inject_valid[r], data_inject[r], data_inject_ready[r],
                             data_inject_late[r], data_payload[r],
                             mshr_out_valid[r], mshr_out[r], evict_out_valid[r], evict_out[r],
                             queued_flip[r], snoop_tag_ways[r], snoop_data[r],
                             probe_req_ready[PROBER_SNOOP0+r], probe_done[PROBER_SNOOP0+r]};
    end
  end

  // Tag and state arrays
  tst_tag_array #(
    .CFG(CFG)
  ) u_tag_array (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .walk_done_o    (active),
    .core_rd_valid_i(core_tag_rd_valid),
    .core_rd_addr_i (core_tag_rd_addr),
    .core_rd_ready_o(core_tag_rd_ready),
    .core_rd_ways_o (core_tag_ways),
    .core_rd_mru_o  (core_tag_mru),
    .mru_valid_i    (mru_valid),
    .mru_addr_i     (mru_addr),
    .mru_way_i      (mru_way),
    .upd_valid_i    (tag_upd_valid),
    .upd_i          (tag_upd),
    .upd_stale_i    (tag_upd_stale),
    .upd_ready_o    (tag_upd_ready),
    .fill_o         (tag_fill),
    .snoop_rd_i     (snoop_tag_rd),
    .snoop_rd_ways_o(snoop_tag_ways),
    .snoop_wr_i     (snoop_tag_wr)
  );

  // Data array and victim buffer
  tst_data_array #(
    .CFG(CFG)
  ) u_data_array (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .snoop_rd_i       (snoop_data_rd),
    .snoop_rd_data_o  (snoop_data),
    .core_rd_valid_i  (core_data_rd_valid),
    .core_rd_i        (core_data_rd),
    .core_rd_gnt_o    (core_data_rd_gnt),
    .core_rd_data_o   (core_data),
    .fill_valid_i     (fill_valid),
    .fill_i           (fill),
    .fill_ready_o     (fill_ready),
    .load_valid_i     (load_valid),
    .load_i           (load),
    .load_ready_o     (load_ready),
    .load_data_valid_o(load_data_valid),
    .load_data_o      (load_data),
    .beat_valid_i     (beat_valid),
    .beat_i           (beat),
    .beat_ready_o     (beat_ready),
    .forward_valid_i  (forward_valid),
    .forward_i        (forward),
    .capture_valid_i  (capture_valid),
    .capture_i        (capture),
    .capture_ready_o  (capture_ready),
    .capture_done_o   (capture_done)
  );

  // MSHR file
  tst_mshr_file #(
    .CFG       (CFG),
    .ring_req_t(ring_req_t),
    .core_rsp_t(core_rsp_t)
  ) u_mshr_file (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .stop_id_i         (stop_id_i),
    .view_o            (mshr_view),
    .l1_unique_o       (mshr_unique),
    .l1_lost_i         (mshr_lost),
    .alloc_valid_i     (alloc_valid),
    .alloc_i           (alloc),
    .alloc_ready_o     (alloc_ready),
    .merge_valid_i     (merge_valid),
    .merge_i           (merge),
    .merge_ready_o     (merge_ready),
    .rsp_valid_o       (mshr_rsp_valid),
    .rsp_o             (mshr_rsp),
    .rsp_addr_o        (mshr_rsp_addr),
    .rsp_ready_i       (mshr_rsp_ready),
    .collect_valid_i   (collect_valid),
    .collect_i         (collect),
    .collect_ready_o   (collect_ready),
    .take_tok_i        (take_tok),
    .take_data_i       (take_data),
    .req_back_i        (req_back),
    .record_i          (mshr_record),
    .holder_i          (mshr_holder),
    .busy_i            (busy),
    .queued_i          (queued),
    .queued_push_i     (queued_push),
    .flip_o            (queued_flip),
    .victim_view_i     (victim_view),
    .req_inject_valid_o(req_inject_valid),
    .req_inject_o      (req_inject),
    .req_inject_ready_i(req_inject_ready),
    .out_valid_o       (mshr_out_valid),
    .out_o             (mshr_out),
    .out_ready_i       (mshr_out_ready),
    .probe_valid_o     (probe_req_valid[PROBER_MSHR]),
    .probe_o           (probe_req[PROBER_MSHR]),
    .probe_ready_i     (probe_req_ready[PROBER_MSHR]),
    .probe_done_i      (probe_done[PROBER_MSHR]),
    .tag_upd_valid_o   (tag_upd_valid[1]),
    .tag_upd_o         (tag_upd[1]),
    .tag_upd_ready_i   (tag_upd_ready[1]),
    .fill_valid_o      (fill_valid),
    .fill_o            (fill),
    .fill_ready_i      (fill_ready),
    .load_valid_o      (load_valid),
    .load_o            (load),
    .load_ready_i      (load_ready),
    .load_data_valid_i (load_data_valid),
    .load_data_i       (load_data),
    .error_o           (errors[2*MaxRings]),
    .events_o          (events[2*MaxRings])
  );

  // Core port
  tst_core_port #(
    .CFG        (CFG),
    .core_req_t (core_req_t),
    .core_wb_t  (core_wb_t),
    .core_rsp_t (core_rsp_t),
    .probe_t    (probe_t),
    .probe_rsp_t(probe_rsp_t)
  ) u_core_port (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .active_i         (active),
    .core_req_valid_i (core_req_valid_i),
    .core_req_ready_o (core_req_ready_o),
    .core_req_i       (core_req_i),
    .core_wb_valid_i  (core_wb_valid_i),
    .core_wb_ready_o  (core_wb_ready_o),
    .core_wb_i        (core_wb_i),
    .core_rsp_valid_o (core_rsp_valid_o),
    .core_rsp_ready_i (core_rsp_ready_i),
    .core_rsp_o       (core_rsp_o),
    .probe_valid_o    (probe_valid_o),
    .probe_ready_i    (probe_ready_i),
    .probe_o          (probe_o),
    .probe_rsp_valid_i(probe_rsp_valid_i),
    .probe_rsp_ready_o(probe_rsp_ready_o),
    .probe_rsp_i      (probe_rsp_i),
    .tag_rd_valid_o   (core_tag_rd_valid),
    .tag_rd_addr_o    (core_tag_rd_addr),
    .tag_rd_ready_i   (core_tag_rd_ready),
    .tag_rd_ways_i    (core_tag_ways),
    .tag_rd_mru_i     (core_tag_mru),
    .mru_valid_o      (mru_valid),
    .mru_addr_o       (mru_addr),
    .mru_way_o        (mru_way),
    .tag_upd_valid_o  (tag_upd_valid[0]),
    .tag_upd_o        (tag_upd[0]),
    .tag_upd_stale_o  (tag_upd_stale[0]),
    .tag_upd_ready_i  (tag_upd_ready[0]),
    .tag_fill_i       (tag_fill),
    .busy_i           (busy),
    .probing_i        (probing),
    .mshr_view_i      (mshr_view),
    .mshr_unique_i    (mshr_unique),
    .mshr_lost_o      (mshr_lost),
    .victim_view_i    (victim_view),
    .alloc_valid_o    (alloc_valid),
    .alloc_o          (alloc),
    .alloc_ready_i    (alloc_ready),
    .merge_valid_o    (merge_valid),
    .merge_o          (merge),
    .merge_ready_i    (merge_ready),
    .mshr_rsp_valid_i (mshr_rsp_valid),
    .mshr_rsp_i       (mshr_rsp),
    .mshr_rsp_addr_i  (mshr_rsp_addr),
    .mshr_rsp_ready_o (mshr_rsp_ready),
    .victim_valid_o   (victim_valid),
    .victim_o         (victim),
    .victim_ready_i   (victim_ready),
    .data_rd_valid_o  (core_data_rd_valid),
    .data_rd_o        (core_data_rd),
    .data_rd_gnt_i    (core_data_rd_gnt),
    .data_rd_i        (core_data),
    .beat_valid_o     (beat_valid),
    .beat_o           (beat),
    .beat_ready_i     (beat_ready),
    .forward_valid_o  (forward_valid),
    .forward_o        (forward),
    .probe_req_valid_i(probe_req_valid),
    .probe_req_i      (probe_req),
    .probe_req_ready_o(probe_req_ready),
    .probe_done_o     (probe_done),
    .wb_stored_o      (wb_stored),
    .error_o          (errors[2*MaxRings+1]),
    .events_o         (events[2*MaxRings+1])
  );

  // Eviction and token return
  tst_evict #(
    .CFG       (CFG),
    .ring_req_t(ring_req_t)
  ) u_evict (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .stop_id_i         (stop_id_i),
    .victim_valid_i    (victim_valid),
    .victim_i          (victim),
    .victim_ready_o    (victim_ready),
    .view_o            (victim_view),
    .claim_i           (victim_claim),
    .release_i         (victim_release),
    .busy_i            (busy),
    .probe_valid_o     (probe_req_valid[PROBER_EVICT]),
    .probe_o           (probe_req[PROBER_EVICT]),
    .probe_ready_i     (probe_req_ready[PROBER_EVICT]),
    .probe_done_i      (probe_done[PROBER_EVICT]),
    .capture_valid_o   (capture_valid),
    .capture_o         (capture),
    .capture_ready_i   (capture_ready),
    .capture_done_i    (capture_done),
    .tag_upd_valid_o   (tag_upd_valid[2]),
    .tag_upd_o         (tag_upd[2]),
    .tag_upd_ready_i   (tag_upd_ready[2]),
    .out_valid_o       (evict_out_valid),
    .out_o             (evict_out),
    .out_ready_i       (evict_out_ready),
    .collect_valid_o   (collect_valid),
    .collect_o         (collect),
    .collect_ready_i   (collect_ready),
    .req_inject_valid_i(req_inject_valid),
    .req_inject_i      (req_inject),
    .req_inject_ready_i(req_inject_ready),
    .error_o           (errors[2*MaxRings+2]),
    .events_o          (events[2*MaxRings+2])
  );

  // Register block
  tst_l2c_regs #(
    .CFG      (CFG),
    .REPORTERS(Reporters)
  ) u_regs (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .stop_id_i    (stop_id_i),
    .walk_done_i  (active),
    .errors_i     (errors),
    .events_i     (events),
    .apb_psel_i   (apb_psel_i),
    .apb_penable_i(apb_penable_i),
    .apb_pwrite_i (apb_pwrite_i),
    .apb_paddr_i  (apb_paddr_i),
    .apb_pwdata_i (apb_pwdata_i),
    .apb_prdata_o (apb_prdata_o),
    .apb_pready_o (apb_pready_o),
    .apb_pslverr_o(apb_pslverr_o),
    .irq_o        (irq_o)
  );

endmodule
