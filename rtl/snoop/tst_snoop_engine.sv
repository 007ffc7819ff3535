// Snoop engine of one ring. A pipeline that never stalls looks every passing
// request up in the snoop tag copy, the MSHR and victim views and the return
// buffer, and decides what this agent answers. Every token and data message the
// agent sends on the ring leaves through the engine's outbound queue, in the
// order it was decided for its line, with the line read just before injection.
module tst_snoop_engine #(
  parameter tst_pkg::tst_cfg_t CFG         = tst_pkg::TstCfgDefault,
  parameter int unsigned       RING        = 0,
  parameter type               ring_req_t  = tst_pkg::ring_req_t,
  parameter type               ring_tok_t  = tst_pkg::ring_tok_t,
  parameter type               ring_data_t = tst_pkg::ring_data_t
) (
  input  logic                                                 clk_i,
  input  logic                                                 rst_ni,
  input  tst_pkg::stop_id_t                                    stop_id_i,
  input  logic                                                 active_i,
  // ring stop
  input  ring_req_t                                            snoop_req_i,
  output tst_pkg::busy_line_t       [tst_pkg::SnoopStages-1:0] busy_o,
  input  ring_tok_t                                            ret_i,
  output logic                                                 ret_room_o,
  output logic                                                 tok_inject_valid_o,
  output ring_tok_t                                            tok_inject_o,
  input  logic                                                 tok_inject_ready_i,
  output logic                                                 data_inject_valid_o,
  output ring_data_t                                           data_inject_o,
  output logic                                                 data_inject_late_o,
  input  logic                                                 data_inject_ready_i,
  output tst_pkg::line_data_t                                  data_payload_o,
  output tst_pkg::queued_view_t                                queued_o,
  output tst_pkg::queued_push_t                                queued_push_o,
  input  tst_pkg::queued_lines_t                               flip_i,
  output tst_pkg::queued_lines_t                               probing_o,
  output logic                                                 reserve_req_o,
  output logic                                                 reserve_tok_o,
  output logic                                                 reserve_data_o,
  // tag array, snoop copy
  output tst_pkg::busy_line_t                                  tag_rd_o,
  input  tst_pkg::tag_way_t         [            CFG.WAYS-1:0] tag_rd_ways_i,
  output tst_pkg::snoop_tag_write_t                            tag_wr_o,
  // data array
  output tst_pkg::data_snoop_read_t                            data_rd_o,
  input  tst_pkg::line_data_t                                  data_rd_i,
  // MSHR file
  input  tst_pkg::mshr_view_t       [           CFG.MSHRS-1:0] mshr_view_i,
  output tst_pkg::mshr_record_t                                mshr_record_o,
  output tst_pkg::mshr_holder_t                                mshr_holder_o,
  input  logic                                                 mshr_out_valid_i,
  input  tst_pkg::out_desc_t                                   mshr_out_i,
  output logic                                                 mshr_out_ready_o,
  // eviction
  input  tst_pkg::victim_view_t     [         CFG.VICTIMS-1:0] victim_view_i,
  output tst_pkg::victim_event_t                               victim_claim_o,
  output tst_pkg::victim_event_t                               victim_release_o,
  input  logic                                                 evict_out_valid_i,
  input  tst_pkg::out_desc_t                                   evict_out_i,
  output logic                                                 evict_out_ready_o,
  // L1 probes through the core port
  output logic                                                 probe_valid_o,
  output tst_pkg::probe_req_t                                  probe_o,
  input  logic                                                 probe_ready_i,
  input  tst_pkg::probe_done_t                                 probe_done_i,
  input  tst_pkg::busy_line_t       [                     1:0] wb_stored_i,
  // register block
  output tst_pkg::error_event_t                                error_o,
  output tst_pkg::event_pulses_t                               events_o
);

  import tst_pkg::*;
  import tst_snoop_pkg::*;

  localparam int unsigned Returns = CFG.RETURN_ENTRIES;
  localparam int unsigned OpenEntries = tst_snoop_pkg::open_table_size(CFG);

  // Return buffer
  return_entry_t [   Returns-1:0] ret_entries;
  logic                           ret_head_valid;
  logic          [RetIdxBits-1:0] ret_head_idx;
  logic                           ret_lookup_valid;
  logic          [RetIdxBits-1:0] ret_lookup_idx;
  logic          [   Returns-1:0] ret_take;
  logic                           ret_queue_valid;
  logic          [RetIdxBits-1:0] ret_queue_idx;
  logic                           ret_left_valid;
  logic          [RetIdxBits-1:0] ret_left_idx;

  tst_snoop_retbuf #(
    .CFG           (CFG),
    .ring_tok_t    (ring_tok_t),
    .return_entry_t(return_entry_t)
  ) u_retbuf (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .active_i      (active_i),
    .ret_i         (ret_i),
    .ret_room_o    (ret_room_o),
    .entries_o     (ret_entries),
    .head_valid_o  (ret_head_valid),
    .head_idx_o    (ret_head_idx),
    .lookup_valid_i(ret_lookup_valid),
    .lookup_idx_i  (ret_lookup_idx),
    .queue_valid_i (ret_queue_valid),
    .queue_idx_i   (ret_queue_idx),
    .take_i        (ret_take),
    .left_valid_i  (ret_left_valid),
    .left_idx_i    (ret_left_idx),
    .reserve_req_o (reserve_req_o)
  );

  // Open messages
  logic                          push_valid;
  snoop_desc_t                   push;
  open_merge_t                   open_merge;
  logic        [OpenEntries-1:0] open_merge_mask;
  logic        [OpenEntries-1:0] open_release;
  open_entry_t [OpenEntries-1:0] open_entries;
  logic                          open_free_valid;
  open_idx_t                     open_free_idx;
  logic        [  OpenIdxBits:0] open_free_count;

  tst_snoop_open #(
    .CFG         (CFG),
    .RING        (RING),
    .desc_t      (snoop_desc_t),
    .open_entry_t(open_entry_t),
    .open_merge_t(open_merge_t)
  ) u_open (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .stop_id_i   (stop_id_i),
    .push_valid_i(push_valid),
    .push_i      (push),
    .merge_i     (open_merge),
    .merge_mask_i(open_merge_mask),
    .free_i      (open_release),
    .entries_o   (open_entries),
    .free_valid_o(open_free_valid),
    .free_idx_o  (open_free_idx),
    .free_count_o(open_free_count)
  );

  // Pipeline
  snoop_tag_write_t pipe_tag_wr;
  logic             pipe_push_valid;
  snoop_desc_t      pipe_push;
  logic             pipe_answer;
  victim_event_t    victim_pushed;
  logic             evict_live;
  logic             evict_queue_ready;
  error_event_t     pipe_error;
  busy_line_t       [DirtyLines-1:0] dirty_lines;

  tst_snoop_pipe #(
    .CFG           (CFG),
    .RING          (RING),
    .ring_req_t    (ring_req_t),
    .desc_t        (snoop_desc_t),
    .open_entry_t  (open_entry_t),
    .open_merge_t  (open_merge_t),
    .return_entry_t(return_entry_t)
  ) u_pipe (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .stop_id_i         (stop_id_i),
    .active_i          (active_i),
    .snoop_req_i       (snoop_req_i),
    .busy_o            (busy_o),
    .tag_rd_o          (tag_rd_o),
    .tag_rd_ways_i     (tag_rd_ways_i),
    .tag_wr_o          (pipe_tag_wr),
    .tag_wr_done_i     (tag_wr_o),
    .mshr_view_i       (mshr_view_i),
    .mshr_record_o     (mshr_record_o),
    .mshr_holder_o     (mshr_holder_o),
    .victim_view_i     (victim_view_i),
    .victim_claim_o    (victim_claim_o),
    .victim_pushed_i   (victim_pushed),
    .dirty_lines_i     (dirty_lines),
    .ret_entries_i     (ret_entries),
    .ret_head_valid_i  (ret_head_valid),
    .ret_head_idx_i    (ret_head_idx),
    .ret_lookup_valid_o(ret_lookup_valid),
    .ret_lookup_idx_o  (ret_lookup_idx),
    .ret_queue_valid_o (ret_queue_valid),
    .ret_queue_idx_o   (ret_queue_idx),
    .ret_take_o        (ret_take),
    .open_entries_i    (open_entries),
    .open_free_valid_i (open_free_valid),
    .open_free_idx_i   (open_free_idx),
    .open_merge_o      (open_merge),
    .open_merge_mask_o (open_merge_mask),
    .push_valid_o      (pipe_push_valid),
    .push_o            (pipe_push),
    .answer_o          (pipe_answer),
    .reserve_tok_o     (reserve_tok_o),
    .reserve_data_o    (reserve_data_o),
    .error_o           (pipe_error)
  );

  // Error report, a cycle after stage 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_o <= '0;
    end else begin
      error_o <= pipe_error;
    end
  end

  // Outbound queue
  logic                        insert_valid;
  snoop_desc_t                 insert;
  logic        [PoolIdxBits:0] pool_free;
  logic        [PoolIdxBits:0] pool_count;
  logic                        data_inject_epoch;

  tst_snoop_outq #(
    .CFG   (CFG),
    .desc_t(snoop_desc_t)
  ) u_outq (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .active_i         (active_i),
    .pipe_push_valid_i(pipe_push_valid),
    .pipe_push_i      (pipe_push),
    .mshr_out_valid_i (mshr_out_valid_i),
    .mshr_out_i       (mshr_out_i),
    .mshr_out_ready_o (mshr_out_ready_o),
    .evict_out_valid_i(evict_out_valid_i && evict_live),
    .evict_out_i      (evict_out_i),
    .evict_out_ready_o(evict_queue_ready),
    .victim_pushed_o  (victim_pushed),
    .busy_i           (busy_o),
    .open_free_valid_i(open_free_valid),
    .open_free_idx_i  (open_free_idx),
    .open_free_count_i(open_free_count),
    .push_valid_o     (push_valid),
    .push_o           (push),
    .pool_free_i      (pool_free),
    .pool_count_i     (pool_count),
    .insert_valid_o   (insert_valid),
    .insert_o         (insert),
    .data_left_i      (data_inject_valid_o && data_inject_ready_i),
    .data_left_addr_i (data_inject_o.addr),
    .data_left_epoch_i(data_inject_epoch),
    .queued_o         (queued_o),
    .queued_push_o    (queued_push_o),
    .flip_i           (flip_i),
    .probe_left_i     (probe_valid_o && probe_ready_i),
    .probe_left_addr_i(probe_o.addr),
    .probing_o        (probing_o)
  );

  // Lines an L1 writeback made dirty, those of this ring only
  busy_line_t [1:0] wb_stored;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      wb_stored[k].valid = wb_stored_i[k].valid && (line_ring(CFG, wb_stored_i[k].addr) == 1'(RING));
      wb_stored[k].addr  = wb_stored_i[k].addr;
    end
  end

  // Issue window
  logic             free_wr_valid;
  snoop_tag_write_t free_wr;

  tst_snoop_pool #(
    .CFG         (CFG),
    .ring_tok_t  (ring_tok_t),
    .ring_data_t (ring_data_t),
    .desc_t      (snoop_desc_t),
    .open_entry_t(open_entry_t)
  ) u_pool (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .insert_valid_i     (insert_valid),
    .insert_i           (insert),
    .free_o             (pool_free),
    .count_o            (pool_count),
    .busy_i             (busy_o[1:0]),
    .victim_view_i      (victim_view_i),
    .open_entries_i     (open_entries),
    .open_free_o        (open_release),
    .ret_left_valid_o   (ret_left_valid),
    .ret_left_idx_o     (ret_left_idx),
    .probe_valid_o      (probe_valid_o),
    .probe_o            (probe_o),
    .probe_ready_i      (probe_ready_i),
    .probe_done_i       (probe_done_i),
    .dirty_lines_o      (dirty_lines),
    .wb_stored_i        (wb_stored),
    .data_rd_o          (data_rd_o),
    .data_rd_i          (data_rd_i),
    .tok_inject_valid_o (tok_inject_valid_o),
    .tok_inject_o       (tok_inject_o),
    .tok_inject_ready_i (tok_inject_ready_i),
    .data_inject_valid_o(data_inject_valid_o),
    .data_inject_o      (data_inject_o),
    .data_inject_late_o (data_inject_late_o),
    .data_inject_epoch_o(data_inject_epoch),
    .data_inject_ready_i(data_inject_ready_i),
    .victim_release_o   (victim_release_o),
    .free_wr_valid_o    (free_wr_valid),
    .free_wr_o          (free_wr),
    .free_wr_ready_i    (!pipe_tag_wr.valid)
  );

  // The evict unit holds a victim message until it is taken. One whose entry
  // a snoop claimed while it waited is taken here and not queued.
  always_comb begin
    evict_live = 1'b0;
    for (int i = 0; i < CFG.VICTIMS; i++) begin
      if (evict_out_i.victim == victim_idx_t'(i)) begin
        evict_live = victim_view_i[i].unsent;
      end
    end
  end

  assign evict_out_ready_o = evict_live ? evict_queue_ready : evict_out_valid_i;

  // The line of a data message sent a cycle early
  assign data_payload_o = data_rd_i;

  // One snoop-copy write a cycle, decisions before way frees
  always_comb begin
    tag_wr_o = pipe_tag_wr;
    if (!pipe_tag_wr.valid && free_wr_valid) begin
      tag_wr_o = free_wr;
    end
  end

  // Returns made at this stop are counted by the ring stop
  always_comb begin
    events_o                = '0;
    events_o.snoop_response = pipe_answer;
    events_o.ret            = ret_i.valid;
  end

`ifndef SYNTHESIS
  // Lines of the probes decided here and not yet done, oldest first. No miss
  // may take an MSHR for such a line or hand it over as a victim, because the
  // probe would then reach a copy the L1 was granted after the decision. A
  // done pulse names its probe by tag, and probes of one line are done in order.
  line_addr_t probed_q[$];
  line_addr_t tag_line_q[2**ProbeTagBits];
  int done_at;
  logic [CFG.MSHRS-1:0] mshr_valid_q;
  logic [CFG.VICTIMS-1:0] victim_valid_q;
  logic [CFG.MSHRS-1:0] mshr_probed;
  logic [CFG.VICTIMS-1:0] victim_probed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probed_q.delete();
      mshr_valid_q   <= '0;
      victim_valid_q <= '0;
    end else begin
      if (probe_done_i.valid && done_at >= 0) begin
        probed_q.delete(done_at);
      end
      if (probe_valid_o && probe_ready_i) begin
        tag_line_q[probe_o.tag] <= probe_o.addr;
      end
      if (pipe_push_valid && pipe_push.probe) begin
        probed_q.push_back(pipe_push.desc.addr);
      end
      for (int m = 0; m < CFG.MSHRS; m++) mshr_valid_q[m] <= mshr_view_i[m].valid;
      for (int v = 0; v < CFG.VICTIMS; v++) victim_valid_q[v] <= victim_view_i[v].valid;
    end
  end

  always_comb begin
    mshr_probed   = '0;
    victim_probed = '0;
    foreach (probed_q[i]) begin
      for (int m = 0; m < CFG.MSHRS; m++) begin
        if (mshr_view_i[m].addr == probed_q[i]) mshr_probed[m] = 1'b1;
      end
      for (int v = 0; v < CFG.VICTIMS; v++) begin
        if (victim_view_i[v].addr == probed_q[i]) victim_probed[v] = 1'b1;
      end
    end
  end

  for (genvar m = 0; m < CFG.MSHRS; m++) begin : g_mshr_after_probe
    a_no_mshr_before_probe_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mshr_view_i[m].valid && !mshr_valid_q[m] |-> !mshr_probed[m])
    else $error("tst_snoop_engine: MSHR %0d taken for a line before its probe is done", m);
  end

  for (genvar v = 0; v < CFG.VICTIMS; v++) begin : g_victim_after_probe
    a_no_victim_before_probe_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_view_i[v].valid && !victim_valid_q[v] |-> !victim_probed[v])
    else $error("tst_snoop_engine: victim %0d taken for a line before its probe is done", v);
  end

  logic done_decided;

  always_comb begin
    done_at = -1;
    for (int i = probed_q.size() - 1; i >= 0; i--) begin
      if (probed_q[i] == tag_line_q[probe_done_i.tag]) done_at = i;
    end
    done_decided = done_at >= 0;
  end

  a_probe_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe_done_i.valid |-> done_decided)
  else $error("tst_snoop_engine: probe done with no probe decided for its line");
`endif

endmodule
