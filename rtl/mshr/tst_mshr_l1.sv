// L1 side of the MSHR file. It picks, round robin, the entry that answers the
// L1 and holds that response until its last beat is taken, and picks the entry
// that probes the L1. A probe is tagged with its entry, and its done pulse
// comes back with that tag, in any order.
module tst_mshr_l1 #(
  parameter  tst_pkg::tst_cfg_t CFG        = tst_pkg::TstCfgDefault,
  parameter  type               core_rsp_t = tst_pkg::core_rsp_t,
  localparam int unsigned       Entries    = CFG.MSHRS,
  localparam int unsigned       IdxBits    = $clog2(CFG.MSHRS)
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  // responses
  input  logic                 [Entries-1:0] rsp_req_i,
  input  tst_pkg::core_id_t    [Entries-1:0] rsp_id_i,
  input  tst_pkg::grant_e      [Entries-1:0] rsp_grant_i,
  input  logic                 [Entries-1:0] rsp_has_data_i,
  output logic                 [Entries-1:0] rsp_select_o,
  input  tst_pkg::line_data_t                rsp_line_i,
  output logic                               rsp_valid_o,
  output core_rsp_t                          rsp_o,
  input  logic                               rsp_ready_i,
  output logic                 [Entries-1:0] rsp_done_o,
  output tst_pkg::grant_e                    rsp_done_grant_o,
  // probes
  input  logic                 [Entries-1:0] probe_req_i,
  input  tst_pkg::probe_kind_e [Entries-1:0] probe_kind_i,
  output logic                               probe_valid_o,
  output logic                 [IdxBits-1:0] probe_idx_o,
  output tst_pkg::probe_kind_e               probe_kind_o,
  input  logic                               probe_ready_i,
  input  logic                               probe_done_i,
  input  logic                 [IdxBits-1:0] probe_done_idx_i,
  output logic                 [Entries-1:0] probe_locked_o,
  output logic                 [Entries-1:0] probe_sent_o,
  output logic                 [Entries-1:0] probe_done_o,
  output tst_pkg::probe_kind_e               probe_done_kind_o
);

  import tst_pkg::*;

  typedef logic [IdxBits-1:0] entry_idx_t;
  typedef logic [Entries-1:0] entry_mask_t;

  // ---------------------------------------------------------------------------
  // Responses, one whole response at a time
  // ---------------------------------------------------------------------------
  logic        rsp_pick_valid;
  entry_idx_t  rsp_pick;
  entry_mask_t rsp_onehot;
  core_id_t    rsp_pick_id;
  grant_e      rsp_pick_grant;
  logic        rsp_pick_has_data;
  logic       rsp_lock_q;
  entry_idx_t rsp_idx_q;
  logic       rsp_beat_q;
  core_id_t   rsp_id_q;
  grant_e     rsp_grant_q;
  logic       rsp_has_data_q;
  entry_idx_t rsp_idx;
  logic       rsp_beat;
  core_id_t   rsp_cur_id;
  grant_e     rsp_cur_grant;
  logic       rsp_cur_has_data;
  logic       rsp_last;
  logic       rsp_fire;

  tst_mshr_arbiter #(
    .CFG(CFG)
  ) u_rsp_arbiter (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (rsp_req_i),
    .advance_i(rsp_pick_valid && !rsp_lock_q),
    .valid_o  (rsp_pick_valid),
    .idx_o    (rsp_pick),
    .onehot_o (rsp_onehot)
  );

  // A new response selects by the one-hot pick, because an entry's request
  // depends on the L1's clear of this cycle
  always_comb begin
    logic [$bits(grant_e)-1:0] grant;
    rsp_pick_id       = '0;
    grant             = '0;
    rsp_pick_has_data = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      if (rsp_onehot[i]) begin
        rsp_pick_id |= rsp_id_i[i];
        grant |= rsp_grant_i[i];
        rsp_pick_has_data |= rsp_has_data_i[i];
      end
    end
    rsp_pick_grant = grant_e'(grant);
  end

  assign rsp_idx          = rsp_lock_q ? rsp_idx_q : rsp_pick;
  assign rsp_select_o     = rsp_lock_q ? entry_mask_t'(1) << rsp_idx_q : rsp_onehot;
  assign rsp_beat         = rsp_lock_q && rsp_beat_q;
  assign rsp_cur_id       = rsp_lock_q ? rsp_id_q : rsp_pick_id;
  assign rsp_cur_grant    = rsp_lock_q ? rsp_grant_q : rsp_pick_grant;
  assign rsp_cur_has_data = rsp_lock_q ? rsp_has_data_q : rsp_pick_has_data;
  assign rsp_last         = !rsp_cur_has_data || rsp_beat;
  assign rsp_valid_o      = rsp_lock_q || rsp_pick_valid;
  assign rsp_fire         = rsp_valid_o && rsp_ready_i;

  always_comb begin
    rsp_o          = '0;
    rsp_o.id       = rsp_cur_id;
    rsp_o.grant    = rsp_cur_grant;
    rsp_o.has_data = rsp_cur_has_data;
    rsp_o.last     = rsp_last;
    if (rsp_cur_has_data) begin
      rsp_o.data = rsp_beat ? rsp_line_i[BeatBits+:BeatBits] : rsp_line_i[0+:BeatBits];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_lock_q     <= 1'b0;
      rsp_idx_q      <= '0;
      rsp_beat_q     <= 1'b0;
      rsp_id_q       <= '0;
      rsp_grant_q    <= GRANT_SHARED;
      rsp_has_data_q <= 1'b0;
    end else if (rsp_valid_o && !(rsp_fire && rsp_last)) begin
      // hold the response until its last beat is taken
      rsp_lock_q     <= 1'b1;
      rsp_idx_q      <= rsp_idx;
      rsp_beat_q     <= rsp_beat || rsp_fire;
      rsp_id_q       <= rsp_cur_id;
      rsp_grant_q    <= rsp_cur_grant;
      rsp_has_data_q <= rsp_cur_has_data;
    end else begin
      rsp_lock_q <= 1'b0;
      rsp_beat_q <= 1'b0;
    end
  end

  always_comb begin
    rsp_done_o = '0;
    if (rsp_fire && rsp_last) begin
      rsp_done_o[rsp_idx] = 1'b1;
    end
  end

  assign rsp_done_grant_o = rsp_cur_grant;

  // ---------------------------------------------------------------------------
  // Probes
  // ---------------------------------------------------------------------------
  logic        probe_pick_valid;
  entry_idx_t  probe_pick;
  logic        probe_lock_q;
  entry_idx_t  probe_idx_q;
  probe_kind_e probe_kind_q;
  entry_idx_t  probe_idx;
  probe_kind_e probe_cur_kind;
  logic        probe_fire;

  // The probe's select is narrow and takes the index
  /* verilator lint_off PINCONNECTEMPTY */
  tst_mshr_arbiter #(
    .CFG(CFG)
  ) u_probe_arbiter (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (probe_req_i),
    .advance_i(probe_pick_valid && !probe_lock_q),
    .valid_o  (probe_pick_valid),
    .idx_o    (probe_pick),
    .onehot_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign probe_idx      = probe_lock_q ? probe_idx_q : probe_pick;
  assign probe_cur_kind = probe_lock_q ? probe_kind_q : probe_kind_i[probe_pick];
  assign probe_valid_o  = probe_lock_q || probe_pick_valid;
  assign probe_fire     = probe_valid_o && probe_ready_i;
  assign probe_idx_o    = probe_idx;
  assign probe_kind_o   = probe_cur_kind;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_lock_q <= 1'b0;
      probe_idx_q  <= '0;
      probe_kind_q <= PROBE_INVALIDATE;
    end else begin
      probe_lock_q <= probe_valid_o && !probe_ready_i;
      probe_idx_q  <= probe_idx;
      probe_kind_q <= probe_cur_kind;
    end
  end

  always_comb begin
    probe_locked_o = '0;
    probe_sent_o   = '0;
    if (probe_lock_q) begin
      probe_locked_o[probe_idx_q] = 1'b1;
    end
    if (probe_fire) begin
      probe_sent_o[probe_idx] = 1'b1;
    end
  end

  // Kind of each entry's probe in flight; an entry has at most one
  probe_kind_e [Entries-1:0] pending_kind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_kind_q <= '{default: PROBE_INVALIDATE};
    end else if (probe_fire) begin
      pending_kind_q[probe_idx] <= probe_cur_kind;
    end
  end

  assign probe_done_kind_o = pending_kind_q[probe_done_idx_i];

  always_comb begin
    probe_done_o = '0;
    if (probe_done_i) begin
      probe_done_o[probe_done_idx_i] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  logic [Entries-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      if (probe_done_i) begin
        pending_q[probe_done_idx_i] <= 1'b0;
      end
      if (probe_fire) begin
        pending_q[probe_idx] <= 1'b1;
      end
    end
  end

  a_probe_done_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    probe_done_i |-> pending_q[probe_done_idx_i])
  else
    $error(
        "tst_mshr_l1: probe done for entry %0d, which has no probe outstanding", probe_done_idx_i
    );
  a_probe_one_per_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    probe_fire |-> !pending_q[probe_idx] || (probe_done_i && probe_done_idx_i == probe_idx))
  else $error("tst_mshr_l1: second probe of entry %0d in flight", probe_idx);
`endif

endmodule
