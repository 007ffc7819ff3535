// Victim buffer lines in flops, one write port and a one-cycle read port per ring
module tst_data_victim_buffer #(
  parameter tst_pkg::tst_cfg_t CFG = tst_pkg::TstCfgDefault
) (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  logic                                         wr_valid_i,
  input  tst_pkg::victim_idx_t                         wr_idx_i,
  input  tst_pkg::line_data_t                          wr_data_i,
  input  logic                 [tst_pkg::MaxRings-1:0] rd_valid_i,
  input  tst_pkg::victim_idx_t [tst_pkg::MaxRings-1:0] rd_idx_i,
  output tst_pkg::line_data_t  [tst_pkg::MaxRings-1:0] rd_data_o
);

  localparam int unsigned Rings = tst_pkg::MaxRings;

  tst_pkg::line_data_t  [CFG.VICTIMS-1:0] lines_q;
  tst_pkg::victim_idx_t [      Rings-1:0] rd_idx_q;

  // No reset on line storage, because an entry is read only after its capture
  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      lines_q[wr_idx_i] <= wr_data_i;
    end
  end

  // Reads return the next cycle, like the RAM wrappers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_idx_q <= '0;
    end else begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        if (rd_valid_i[ring]) begin
          rd_idx_q[ring] <= rd_idx_i[ring];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      rd_data_o[ring] = lines_q[rd_idx_q[ring]];
    end
  end

`ifndef SYNTHESIS
  a_write_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_i |-> 32'(wr_idx_i) < CFG.VICTIMS)
  else $error("tst_data_victim_buffer: write index %0d out of range", wr_idx_i);

  for (genvar ring = 0; ring < Rings; ring++) begin : g_read_check
    a_read_index :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_i[ring] |-> 32'(rd_idx_i[ring]) < CFG.VICTIMS)
    else
      $error("tst_data_victim_buffer: ring %0d read index %0d out of range", ring, rd_idx_i[ring]);
  end
`endif

endmodule
