// Two-port RAM wrapper, one read and one write port, one-cycle read latency
module tst_ram_1r1w #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 32
) (
  input  logic                     clk_i,
  input  logic                     re_i,
  input  logic [$clog2(DEPTH)-1:0] raddr_i,
  output logic [WIDTH-1:0]         rdata_o,
  input  logic                     we_i,
  input  logic [$clog2(DEPTH)-1:0] waddr_i,
  input  logic [WIDTH-1:0]         wdata_i
);

  // A read of the address written in the same cycle returns the old word, as
  // the register-file macros do; callers bypass where they need the new one
  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end
  end

`ifndef SYNTHESIS
  a_raddr_in_range: assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < DEPTH)
  else $error("tst_ram_1r1w: read address %0d out of range", raddr_i);
  a_waddr_in_range: assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < DEPTH)
  else $error("tst_ram_1r1w: write address %0d out of range", waddr_i);
`endif

endmodule
