// Two-port RAM wrapper, one read and one write port with a bit mask, one-cycle read latency
module tst_ram_1r1w #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 32
) (
  input  logic                     clk_i,
  input  logic                     re_i,
  input  logic [$clog2(DEPTH)-1:0] raddr_i,
  output logic [        WIDTH-1:0] rdata_o,
  input  logic                     we_i,
  input  logic [$clog2(DEPTH)-1:0] waddr_i,
  input  logic [        WIDTH-1:0] wdata_i,
  input  logic [        WIDTH-1:0] wmask_i
);

`ifndef SYNTHESIS
  // A read of the address written in the same cycle returns the old word, as
  // the register-file macros do; callers bypass where they need the new one
  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end
  end
`else
  localparam int unsigned MacroMinBits = 4096;
  localparam int unsigned AddrBits = $clog2(DEPTH);

  // ASAP7 register-file macros: depth, width, and footprint in um2 with a 2 um
  // halo; each instance is charged 200 um2 more for its routing channel
  localparam int unsigned Macros = 3;
  localparam int unsigned MacroDepth[Macros] = '{128, 64, 32};
  localparam int unsigned MacroWidth[Macros] = '{64, 64, 46};
  localparam int unsigned MacroArea[Macros] = '{465, 396, 210};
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
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
        if (we_i && wmask_i[bit_index]) begin
          mem_q[waddr_i][bit_index] <= wdata_i[bit_index];
        end
      end
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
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

    logic [TileAddrBits-1:0] tile_raddr;
    logic [TileAddrBits-1:0] tile_waddr;
    logic [RowBits-1:0] read_row;
    logic [RowBits-1:0] write_row;
    logic [Cols*TileWidth-1:0] tile_wdata;
    logic [Cols*TileWidth-1:0] tile_wmask;
    logic [2**RowBits-1:0][Cols*TileWidth-1:0] tile_rdata;

    assign tile_raddr = TileAddrBits'(raddr_i[LowBits-1:0]);
    assign tile_waddr = TileAddrBits'(waddr_i[LowBits-1:0]);
    assign tile_wdata = (Cols * TileWidth)'(wdata_i);
    assign tile_wmask = (Cols * TileWidth)'(wmask_i);

    if (Rows > 1) begin : g_row
      assign read_row  = raddr_i[AddrBits-1:TileAddrBits];
      assign write_row = waddr_i[AddrBits-1:TileAddrBits];
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    for (genvar r = Rows; r < 2 ** RowBits; r++) begin : g_no_row
      assign tile_rdata[r] = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_rows
      logic read_enable;
      logic write_enable;

      assign read_enable  = re_i && read_row == RowBits'(r);
      assign write_enable = we_i && write_row == RowBits'(r);

      for (genvar c = 0; c < Cols; c++) begin : g_cols
        logic [TileWidth-1:0] wd;
        logic [TileWidth-1:0] wm;
        logic [TileWidth-1:0] rd;

        assign wd = tile_wdata[c*TileWidth+:TileWidth];
        assign wm = tile_wmask[c*TileWidth+:TileWidth];
        assign tile_rdata[r][c*TileWidth+:TileWidth] = rd;

        case (Kind)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (tile_raddr),
              .rdata_out(rd),
              .wen_in   (write_enable),
              .waddr_in (tile_waddr),
              .wdata_in (wd),
              .wmask_in (wm)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (tile_raddr),
              .rdata_out(rd),
              .wen_in   (write_enable),
              .waddr_in (tile_waddr),
              .wdata_in (wd),
              .wmask_in (wm)
            );
          end
          2: begin : g_32x46
            fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (tile_raddr),
              .rdata_out(rd),
              .wen_in   (write_enable),
              .waddr_in (tile_waddr),
              .wdata_in (wd),
              .wmask_in (wm)
            );
          end
        endcase
      end
    end

    // The macros' outputs are only defined after a read, so we keep the last
    // read word ourselves to hold it while re_i is low, as the model does
    logic read_q;
    logic [RowBits-1:0] row_q;
    logic [WIDTH-1:0] fresh;
    logic [WIDTH-1:0] held_q;

    always_ff @(posedge clk_i) begin
      read_q <= re_i;
      if (re_i) begin
        row_q <= read_row;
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
  a_raddr_in_range :
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < DEPTH)
  else $error("tst_ram_1r1w: read address %0d out of range", raddr_i);
  a_waddr_in_range :
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < DEPTH)
  else $error("tst_ram_1r1w: write address %0d out of range", waddr_i);
`endif

endmodule
