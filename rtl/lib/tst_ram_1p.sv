// One-port RAM wrapper, one-cycle read latency
module tst_ram_1p #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 32
) (
  input  logic                     clk_i,
  input  logic                     en_i,
  input  logic                     we_i,
  input  logic [$clog2(DEPTH)-1:0] addr_i,
  input  logic [WIDTH-1:0]         wdata_i,
  output logic [WIDTH-1:0]         rdata_o
);

  // Behavioural model; the flow maps large instances to the kit's macros
  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

`ifndef SYNTHESIS
  a_addr_in_range: assert property (@(posedge clk_i) en_i |-> 32'(addr_i) < DEPTH)
  else $error("tst_ram_1p: address %0d out of range", addr_i);
`endif

endmodule
