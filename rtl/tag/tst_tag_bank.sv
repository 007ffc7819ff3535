// One bank of one tag copy, with a RAM column for every way and field. A masked
// write then writes whole words only and never needs a read-modify-write.
module tst_tag_bank #(
  parameter tst_pkg::tst_cfg_t CFG = tst_pkg::TstCfgDefault,
  parameter bit SnoopCopy = 1'b0,
  localparam int unsigned BankSetBits = tst_pkg::cfg_set_bits(CFG) - 1,
  localparam int unsigned WordBits = tst_pkg::cfg_tag_bits(CFG) + $bits(tst_pkg::line_state_t),
  localparam int unsigned Fields = $bits(tst_pkg::tag_mask_t),
  localparam int unsigned WritePorts = 2
) (
  input  logic                                                 clk_i,
  input  logic                                                 rst_ni,
  input  logic                                                 clear_i,
  input  logic              [BankSetBits-1:0]                  clear_set_i,
  input  logic                                                 rd_valid_i,
  input  logic              [BankSetBits-1:0]                  rd_set_i,
  output logic              [   CFG.WAYS-1:0][   WordBits-1:0] rd_word_o,
  input  logic              [ WritePorts-1:0]                  wr_valid_i,
  input  logic              [ WritePorts-1:0][BankSetBits-1:0] wr_set_i,
  input  tst_pkg::way_idx_t [ WritePorts-1:0]                  wr_way_i,
  input  logic              [ WritePorts-1:0][     Fields-1:0] wr_mask_i,
  input  logic              [ WritePorts-1:0][   WordBits-1:0] wr_word_i
);

  localparam int unsigned BankSets = CFG.SETS / 2;
  localparam int unsigned TagBits = tst_pkg::cfg_tag_bits(CFG);
  localparam int unsigned FieldTokens = 4;

  // Bits 0 to 3 hold the one-bit fields, then tokens, then the tag
  function automatic int unsigned field_lsb(int unsigned field);
    return (field <= FieldTokens) ? field : FieldTokens + tst_pkg::TokenBits;
  endfunction

  function automatic int unsigned field_width(int unsigned field);
    if (field < FieldTokens) begin
      return 1;
    end
    return (field == FieldTokens) ? tst_pkg::TokenBits : TagBits;
  endfunction

  for (genvar way = 0; way < CFG.WAYS; way++) begin : g_way
    for (genvar field = 0; field < Fields; field++) begin : g_field
      localparam int unsigned Lsb = field_lsb(field);
      localparam int unsigned Width = field_width(field);

      logic [ WritePorts-1:0] hit;
      logic                   we;
      logic [BankSetBits-1:0] waddr;
      logic [      Width-1:0] wdata;

      // Column write select
      always_comb begin
        for (int unsigned port = 0; port < WritePorts; port++) begin
          hit[port] = wr_valid_i[port] && (wr_way_i[port] == tst_pkg::way_idx_t'(way)) &&
              wr_mask_i[port][field];
        end
        we = clear_i || (|hit);
        waddr = clear_set_i;
        wdata = '0;
        if (!clear_i) begin
          for (int port = WritePorts - 1; port >= 0; port--) begin
            if (hit[port]) begin
              waddr = wr_set_i[port];
              wdata = wr_word_i[port][Lsb+:Width];
            end
          end
        end
      end

      if (SnoopCopy) begin : g_regfile
        tst_ram_1r1w #(
          .DEPTH(BankSets),
          .WIDTH(Width)
        ) u_column (
          .clk_i  (clk_i),
          .re_i   (rd_valid_i),
          .raddr_i(rd_set_i),
          .rdata_o(rd_word_o[way][Lsb+:Width]),
          .we_i   (we),
          .waddr_i(waddr),
          .wdata_i(wdata)
        );
      end else begin : g_sram
        tst_ram_1p #(
          .DEPTH(BankSets),
          .WIDTH(Width)
        ) u_column (
          .clk_i  (clk_i),
          .en_i   (rd_valid_i || we),
          .we_i   (we),
          .addr_i (we ? waddr : rd_set_i),
          .wdata_i(wdata),
          .rdata_o(rd_word_o[way][Lsb+:Width])
        );
      end
    end
  end

`ifndef SYNTHESIS
  a_ports_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (&wr_valid_i) |-> (wr_way_i[0] != wr_way_i[1]) || ((wr_mask_i[0] & wr_mask_i[1]) == '0))
  else $error("tst_tag_bank: both write ports hit one column");

  a_clear_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i |-> !rd_valid_i && (wr_valid_i == '0))
  else $error("tst_tag_bank: access during the clear walk");

  if (!SnoopCopy) begin : g_one_port_check
    a_one_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> (wr_valid_i == '0))
    else $error("tst_tag_bank: read and write in one cycle on the one-port copy");
  end

  for (genvar port = 0; port < WritePorts; port++) begin : g_way_check
    a_way_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_i[port] |-> 32'(wr_way_i[port]) < CFG.WAYS)
    else $error("tst_tag_bank: way %0d out of range", wr_way_i[port]);
  end
`endif

endmodule
