// Behavioural memory stop: removes returns to itself and places raw messages in free slots
module tb_mem_stop #(
  parameter tst_pkg::tst_cfg_t CFG = tst_pkg::TstCfgSmall
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  tst_pkg::stop_id_t   stop_id_i,
  input  tst_pkg::ring_req_t  ring_req_i,
  output tst_pkg::ring_req_t  ring_req_o,
  input  tst_pkg::ring_tok_t  ring_tok_i,
  output tst_pkg::ring_tok_t  ring_tok_o,
  input  tst_pkg::ring_data_t ring_data_i,
  output tst_pkg::ring_data_t ring_data_o,
  input  logic                tok_valid_i,
  input  tst_pkg::ring_tok_t  tok_i,
  output logic                tok_ready_o,
  input  logic                data_valid_i,
  input  tst_pkg::ring_data_t data_i,
  output logic                data_ready_o,
  output tst_pkg::ring_tok_t  tok_removed_o,
  output tst_pkg::ring_data_t data_removed_o
);

  import tst_pkg::*;

  stop_id_t   tok_line_home;
  stop_id_t   data_line_home;
  logic       tok_home;
  logic       data_home;
  ring_tok_t  tok_next;
  ring_data_t data_next;

  assign tok_line_home = line_home(CFG, ring_tok_i.addr);
  assign data_line_home = line_home(CFG, ring_data_i.addr);
  assign tok_home = ring_tok_i.valid && ring_tok_i.dest == stop_id_i && tok_line_home == stop_id_i;
  assign data_home = ring_data_i.valid && ring_data_i.dest == stop_id_i
                     && data_line_home == stop_id_i;

  assign tok_ready_o = rst_ni && tok_valid_i && (!ring_tok_i.valid || tok_home) && !ring_tok_i.want;
  assign data_ready_o = rst_ni && data_valid_i && (!ring_data_i.valid || data_home)
                        && !ring_data_i.want;

  always_comb begin
    tok_removed_o  = tok_home ? ring_tok_i : '0;
    data_removed_o = data_home ? ring_data_i : '0;
  end

  always_comb begin
    tok_next = ring_tok_i;
    if (tok_ready_o) begin
      tok_next = tok_i;
      tok_next.valid = 1'b1;
      tok_next.want = 1'b0;
      tok_next.mark = ring_tok_i.mark;
    end else if (tok_home) begin
      tok_next.valid = 1'b0;
    end
  end

  always_comb begin
    data_next = ring_data_i;
    if (data_ready_o) begin
      data_next = data_i;
      data_next.valid = 1'b1;
      data_next.want = 1'b0;
      data_next.mark = ring_data_i.mark;
    end else if (data_home) begin
      data_next.valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_req_o  <= '0;
      ring_tok_o  <= '0;
      ring_data_o <= '0;
    end else begin
      ring_req_o  <= ring_req_i;
      ring_tok_o  <= tok_next;
      ring_data_o <= data_next;
    end
  end

endmodule
