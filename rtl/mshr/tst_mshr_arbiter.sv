// Round-robin pick among the MSHR file's entries
module tst_mshr_arbiter #(
  parameter tst_pkg::tst_cfg_t CFG = tst_pkg::TstCfgDefault
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic [        CFG.MSHRS-1:0] req_i,
  input  logic                         advance_i,
  output logic                         valid_o,
  output logic [$clog2(CFG.MSHRS)-1:0] idx_o,
  output logic [        CFG.MSHRS-1:0] onehot_o
);

  import tst_pkg::*;

  localparam int unsigned Entries = CFG.MSHRS;
  localparam int unsigned IdxBits = $clog2(Entries);

  typedef logic [IdxBits-1:0] entry_idx_t;
  typedef logic [Entries-1:0] entry_mask_t;

  entry_idx_t next_q;
  logic [Entries-1:0] upper;
  logic upper_any;
  entry_idx_t upper_idx;
  entry_idx_t lower_idx;

  // Requests at or above the pointer go first
  always_comb begin
    upper_any = 1'b0;
    upper_idx = '0;
    lower_idx = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      upper[i] = req_i[i] && (entry_idx_t'(i) >= next_q);
      if (upper[i]) begin
        upper_any = 1'b1;
        upper_idx = entry_idx_t'(i);
      end
      if (req_i[i]) begin
        lower_idx = entry_idx_t'(i);
      end
    end
  end

  assign valid_o = |req_i;
  assign idx_o   = upper_any ? upper_idx : lower_idx;

  // The same pick one-hot, entry 0 when nothing is requested, as idx_o has it.
  // An entry wins when no request comes before it in the turn from the
  // pointer. The order depends on the pointer alone, so a late request passes
  // one AND-OR here, and the wide selects behind need no decode of an index.
  entry_mask_t above;
  entry_mask_t first;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      above[i] = entry_idx_t'(i) >= next_q;
    end
    for (int i = 0; i < Entries; i++) begin
      entry_mask_t ahead;
      for (int j = 0; j < Entries; j++) begin
        ahead[j] = (above[j] && !above[i]) || (above[j] == above[i] && j < i);
      end
      first[i] = req_i[i] && (req_i & ahead) == '0;
    end
  end

  assign onehot_o = valid_o ? first : entry_mask_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else if (advance_i && valid_o) begin
      next_q <= (32'(idx_o) == Entries - 1) ? '0 : idx_o + 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Round-robin order
  // No requester may sit cyclically between the previous grant and this one.
  // This bounds every wait to Entries - 1 grants to other entries.
  entry_idx_t last_grant_q;
  logic passed_over;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_grant_q <= entry_idx_t'(Entries - 1);
    end else if (advance_i && valid_o) begin
      last_grant_q <= idx_o;
    end
  end

  always_comb begin
    int unsigned grant_distance;
    int unsigned distance;
    grant_distance = (32'(idx_o) > 32'(last_grant_q)) ? 32'(idx_o) - 32'(last_grant_q) - 1
                                                      : 32'(idx_o) + Entries - 32'(last_grant_q) - 1;
    passed_over = 1'b0;
    for (int unsigned j = 0; j < Entries; j++) begin
      distance = (j > 32'(last_grant_q)) ? j - 32'(last_grant_q) - 1
                                         : j + Entries - 32'(last_grant_q) - 1;
      if (req_i[j] && distance < grant_distance) begin
        passed_over = 1'b1;
      end
    end
  end

  a_round_robin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i && valid_o |-> !passed_over)
  else $error("tst_mshr_arbiter: a waiting request was passed over");
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> req_i[idx_o])
  else $error("tst_mshr_arbiter: grant without a request");
  a_onehot_matches_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) onehot_o == entry_mask_t'(1) << idx_o)
  else $error("tst_mshr_arbiter: one-hot pick and index differ");
  a_advance_with_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i |-> valid_o)
  else $error("tst_mshr_arbiter: advance without a grant");
`endif

endmodule
