// Behavioural models of the ASAP7 kit's RAM macros for gate-level simulation

// One-port RAM: the output is defined only after a read, so a write leaves it unknown
module tst_gate_ram_1p #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 32
) (
  input  logic                     clk,
  input  logic                     ce_in,
  input  logic                     we_in,
  input  logic [$clog2(DEPTH)-1:0] addr_in,
  input  logic [        WIDTH-1:0] wd_in,
  output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in === 1'b1) begin
      if (we_in === 1'b1) begin
        mem[addr_in] <= wd_in;
        rd_out <= 'x;
      end else if (we_in === 1'b0) begin
        rd_out <= mem[addr_in];
      end else begin
        rd_out <= 'x;
      end
    end else if (ce_in !== 1'b0) begin
      rd_out <= 'x;
    end
  end

endmodule

// Register file with one read and one masked write port. A read of the word
// written in the same cycle returns the old word.
module tst_gate_regfile #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64
) (
  input  logic                     rclk,
  input  logic                     wclk,
  input  logic                     ren_in,
  input  logic [$clog2(DEPTH)-1:0] raddr_in,
  output logic [        WIDTH-1:0] rdata_out,
  input  logic                     wen_in,
  input  logic [$clog2(DEPTH)-1:0] waddr_in,
  input  logic [        WIDTH-1:0] wdata_in,
  input  logic [        WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      mem[waddr_in] <= 'x;
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 'x;
    end
  end

endmodule

module fakeram7_256x256 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [  7:0] addr_in,
  input  logic [255:0] wd_in,
  output logic [255:0] rd_out
);
  tst_gate_ram_1p #(
    .DEPTH(256),
    .WIDTH(256)
  ) u_model (
    .*
  );
endmodule

module fakeram7_256x34 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 7:0] addr_in,
  input  logic [33:0] wd_in,
  output logic [33:0] rd_out
);
  tst_gate_ram_1p #(
    .DEPTH(256),
    .WIDTH(34)
  ) u_model (
    .*
  );
endmodule

module fakeram7_256x32 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 7:0] addr_in,
  input  logic [31:0] wd_in,
  output logic [31:0] rd_out
);
  tst_gate_ram_1p #(
    .DEPTH(256),
    .WIDTH(32)
  ) u_model (
    .*
  );
endmodule

module fakeram7_2048x39 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [10:0] addr_in,
  input  logic [38:0] wd_in,
  output logic [38:0] rd_out
);
  tst_gate_ram_1p #(
    .DEPTH(2048),
    .WIDTH(39)
  ) u_model (
    .*
  );
endmodule

module fakeram7_128x64 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 6:0] addr_in,
  input  logic [63:0] wd_in,
  output logic [63:0] rd_out
);
  tst_gate_ram_1p #(
    .DEPTH(128),
    .WIDTH(64)
  ) u_model (
    .*
  );
endmodule

module fakeram7_64x256 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [  5:0] addr_in,
  input  logic [255:0] wd_in,
  output logic [255:0] rd_out
);
  tst_gate_ram_1p #(
    .DEPTH(64),
    .WIDTH(256)
  ) u_model (
    .*
  );
endmodule

module fakeram7_64x21 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 5:0] addr_in,
  input  logic [20:0] wd_in,
  output logic [20:0] rd_out
);
  tst_gate_ram_1p #(
    .DEPTH(64),
    .WIDTH(21)
  ) u_model (
    .*
  );
endmodule

module fakeram7_64x25 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 5:0] addr_in,
  input  logic [24:0] wd_in,
  output logic [24:0] rd_out
);
  tst_gate_ram_1p #(
    .DEPTH(64),
    .WIDTH(25)
  ) u_model (
    .*
  );
endmodule

module fakeram7_64x28 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 5:0] addr_in,
  input  logic [27:0] wd_in,
  output logic [27:0] rd_out
);
  tst_gate_ram_1p #(
    .DEPTH(64),
    .WIDTH(28)
  ) u_model (
    .*
  );
endmodule

module fakeregfile_128x64 (
  input  logic        rclk,
  input  logic        wclk,
  input  logic        ren_in,
  input  logic [ 6:0] raddr_in,
  output logic [63:0] rdata_out,
  input  logic        wen_in,
  input  logic [ 6:0] waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in
);
  tst_gate_regfile #(
    .DEPTH(128),
    .WIDTH(64)
  ) u_model (
    .*
  );
endmodule

module fakeregfile_64x64 (
  input  logic        rclk,
  input  logic        wclk,
  input  logic        ren_in,
  input  logic [ 5:0] raddr_in,
  output logic [63:0] rdata_out,
  input  logic        wen_in,
  input  logic [ 5:0] waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in
);
  tst_gate_regfile #(
    .DEPTH(64),
    .WIDTH(64)
  ) u_model (
    .*
  );
endmodule

module fakeregfile_32x46 (
  input  logic        rclk,
  input  logic        wclk,
  input  logic        ren_in,
  input  logic [ 4:0] raddr_in,
  output logic [45:0] rdata_out,
  input  logic        wen_in,
  input  logic [ 4:0] waddr_in,
  input  logic [45:0] wdata_in,
  input  logic [45:0] wmask_in
);
  tst_gate_regfile #(
    .DEPTH(32),
    .WIDTH(46)
  ) u_model (
    .*
  );
endmodule
