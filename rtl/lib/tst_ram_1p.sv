// One-port RAM wrapper, one-cycle read latency
module tst_ram_1p #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 32
) (
  input  logic                     clk_i,
  input  logic                     en_i,
  input  logic                     we_i,
  input  logic [$clog2(DEPTH)-1:0] addr_i,
  input  logic [        WIDTH-1:0] wdata_i,
  output logic [        WIDTH-1:0] rdata_o
);

`ifndef SYNTHESIS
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
`else
  localparam int unsigned MacroMinBits = 4096;
  localparam int unsigned AddrBits = $clog2(DEPTH);

  // ASAP7 single-port macros: depth, width, and footprint in um2 with a 2 um
  // halo. Each instance is charged 200 um2 more for its routing channel, which
  // keeps wide arrays from breaking up into dozens of narrow macros.
  localparam int unsigned Macros = 9;
  localparam int unsigned MacroDepth[Macros] = '{256, 256, 256, 2048, 128, 64, 64, 64, 64};
  localparam int unsigned MacroWidth[Macros] = '{256, 34, 32, 39, 64, 256, 21, 25, 28};
  localparam int unsigned MacroArea[Macros] = '{3278, 595, 569, 4151, 530, 1892, 145, 171, 186};
  localparam int unsigned ChannelArea = 200;

  function automatic int unsigned tiles(int unsigned size, int unsigned tile);
    return (size + tile - 1) / tile;
  endfunction

  function automatic int unsigned cheapest_macro();
    int unsigned best = 0;
    int unsigned best_area = '1;
    for (int unsigned m = 0; m < Macros; m++) begin
      int unsigned count = tiles(DEPTH, MacroDepth[m]) * tiles(WIDTH, MacroWidth[m]);
      int unsigned area = count * (MacroArea[m] + ChannelArea);
      if (area < best_area) begin
        best = m;
        best_area = area;
      end
    end
    return best;
  endfunction

  if (DEPTH * WIDTH <= MacroMinBits) begin : g_flops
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
  end else begin : g_macros
    localparam int unsigned Kind = cheapest_macro();
    localparam int unsigned TileDepth = MacroDepth[Kind];
    localparam int unsigned TileWidth = MacroWidth[Kind];
    localparam int unsigned TileAddrBits = $clog2(TileDepth);
    localparam int unsigned Rows = tiles(DEPTH, TileDepth);
    localparam int unsigned Cols = tiles(WIDTH, TileWidth);
    localparam int unsigned RowBits = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned LowBits = AddrBits < TileAddrBits ? AddrBits : TileAddrBits;

    logic [TileAddrBits-1:0] tile_addr;
    logic [RowBits-1:0] row;
    logic [Cols*TileWidth-1:0] tile_wdata;
    logic [2**RowBits-1:0][Cols*TileWidth-1:0] tile_rdata;

    assign tile_addr  = TileAddrBits'(addr_i[LowBits-1:0]);
    assign tile_wdata = (Cols * TileWidth)'(wdata_i);

    if (Rows > 1) begin : g_row
      assign row = addr_i[AddrBits-1:TileAddrBits];
    end else begin : g_one_row
      assign row = '0;
    end

    for (genvar r = Rows; r < 2 ** RowBits; r++) begin : g_no_row
      assign tile_rdata[r] = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_rows
      logic enable;

      assign enable = en_i && row == RowBits'(r);

      for (genvar c = 0; c < Cols; c++) begin : g_cols
        logic [TileWidth-1:0] wd;
        logic [TileWidth-1:0] rd;

        assign wd = tile_wdata[c*TileWidth+:TileWidth];
        assign tile_rdata[r][c*TileWidth+:TileWidth] = rd;

        case (Kind)
          0: begin : g_256x256
            fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          1: begin : g_256x34
            fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          2: begin : g_256x32
            fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          3: begin : g_2048x39
            fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          5: begin : g_64x256
            fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          6: begin : g_64x21
            fakeram7_64x21 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          7: begin : g_64x25
            fakeram7_64x25 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
          8: begin : g_64x28
            fakeram7_64x28 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
            );
          end
        endcase
      end
    end

    // The macros' outputs are only defined after a read, so we keep the last
    // read word ourselves to hold it through writes and idle cycles as the
    // model does
    logic read_q;
    logic [RowBits-1:0] row_q;
    logic [WIDTH-1:0] fresh;
    logic [WIDTH-1:0] held_q;

    always_ff @(posedge clk_i) begin
      read_q <= en_i && !we_i;
      if (en_i && !we_i) begin
        row_q <= row;
      end
      if (read_q) begin
        held_q <= fresh;
      end
    end

    assign fresh   = tile_rdata[row_q][WIDTH-1:0];
    assign rdata_o = read_q ? fresh : held_q;
  end
`endif

`ifndef SYNTHESIS
  a_addr_in_range :
  assert property (@(posedge clk_i) en_i |-> 32'(addr_i) < DEPTH)
  else $error("tst_ram_1p: address %0d out of range", addr_i);
`endif

endmodule
