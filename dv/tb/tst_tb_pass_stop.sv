// Ring position with no agent: one register per subring
module tst_tb_pass_stop #(
  parameter tst_pkg::tst_cfg_t CFG = tst_pkg::TstCfgDefault,
  parameter type ring_req_t = tst_pkg::ring_req_t,
  parameter type ring_tok_t = tst_pkg::ring_tok_t,
  parameter type ring_data_t = tst_pkg::ring_data_t
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  tst_pkg::stop_id_t       stop_id_i,
  input  ring_req_t         [1:0] ring_req_i,
  output ring_req_t         [1:0] ring_req_o,
  input  ring_tok_t         [1:0] ring_tok_i,
  output ring_tok_t         [1:0] ring_tok_o,
  input  ring_data_t        [1:0] ring_data_i,
  output ring_data_t        [1:0] ring_data_o
);

  logic first_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_req_o <= '0;
      ring_tok_o <= '0;
      ring_data_o <= '0;
      first_cycle_q <= 1'b1;
    end else begin
      first_cycle_q <= 1'b0;
      for (int ring = 0; ring < 2; ring++) begin
        ring_req_o[ring]  <= ring_req_i[ring];
        ring_tok_o[ring]  <= ring_tok_i[ring];
        ring_data_o[ring] <= ring_data_i[ring];

        // Slot 0 starts here when this is stop 0
        if (first_cycle_q && stop_id_i == '0) begin
          ring_req_o[ring].mark  <= 1'b1;
          ring_tok_o[ring].mark  <= 1'b1;
          ring_data_o[ring].mark <= 1'b1;
        end
      end
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^CFG;

endmodule
