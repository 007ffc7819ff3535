// One ring bank of both tag copies. Each copy keeps the tag, dirty and L1 bits
// of a set in one masked register-file word and the token counts and prio bits
// in another, so snoop writes and core-side writes of the line fields have
// their own write ports. Both copies take the same writes, the core copy is
// read by core lookups and the snoop copy by snoop lookups.
module tst_tag_bank #(
  parameter tst_pkg::tst_cfg_t CFG = tst_pkg::TstCfgDefault,
  localparam int unsigned BankSetBits = tst_pkg::cfg_set_bits(CFG) - 1,
  localparam int unsigned WordBits = tst_pkg::cfg_tag_bits(CFG) + $bits(tst_pkg::line_state_t),
  localparam int unsigned SetWordBits = CFG.WAYS * WordBits
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   clear_i,
  input  logic [BankSetBits-1:0] clear_set_i,
  input  logic                   core_rd_valid_i,
  input  logic [BankSetBits-1:0] core_rd_set_i,
  output logic [SetWordBits-1:0] core_rd_words_o,
  input  logic                   snoop_rd_valid_i,
  input  logic [BankSetBits-1:0] snoop_rd_set_i,
  output logic [SetWordBits-1:0] snoop_rd_words_o,
  input  logic                   line_wr_valid_i,
  input  logic [BankSetBits-1:0] line_wr_set_i,
  input  logic [SetWordBits-1:0] line_wr_mask_i,
  input  logic [SetWordBits-1:0] line_wr_words_i,
  input  logic                   token_wr_valid_i,
  input  logic [BankSetBits-1:0] token_wr_set_i,
  input  logic [SetWordBits-1:0] token_wr_mask_i,
  input  logic [SetWordBits-1:0] token_wr_words_i
);

  localparam int unsigned BankSets = CFG.SETS / 2;
  localparam int unsigned TagBits = tst_pkg::cfg_tag_bits(CFG);
  localparam int unsigned StateBits = $bits(tst_pkg::line_state_t);
  localparam int unsigned TokenFieldBits = tst_pkg::TokenBits + 1;
  localparam int unsigned LineFieldBits = WordBits - TokenFieldBits;
  localparam int unsigned LineBits = CFG.WAYS * LineFieldBits;
  localparam int unsigned TokenWordBits = CFG.WAYS * TokenFieldBits;
  localparam int unsigned Copies = 2;

  typedef logic [LineBits-1:0] line_word_t;
  typedef logic [TokenWordBits-1:0] token_word_t;
  typedef logic [SetWordBits-1:0] set_word_t;

  // A way's word is tag, tokens, prio, dirty, L1-present, L1-unique from the top
  function automatic line_word_t line_part(set_word_t words);
    line_word_t part;
    for (int unsigned way = 0; way < CFG.WAYS; way++) begin
      part[way*LineFieldBits+:LineFieldBits] = {
        words[way*WordBits+StateBits+:TagBits], words[way*WordBits+:3]
      };
    end
    return part;
  endfunction

  function automatic token_word_t token_part(set_word_t words);
    token_word_t part;
    for (int unsigned way = 0; way < CFG.WAYS; way++) begin
      part[way*TokenFieldBits+:TokenFieldBits] = words[way*WordBits+3+:TokenFieldBits];
    end
    return part;
  endfunction

  function automatic set_word_t join_parts(line_word_t line, token_word_t tokens);
    set_word_t words;
    for (int unsigned way = 0; way < CFG.WAYS; way++) begin
      words[way*WordBits+StateBits+:TagBits] = line[way*LineFieldBits+3+:TagBits];
      words[way*WordBits+3+:TokenFieldBits] = tokens[way*TokenFieldBits+:TokenFieldBits];
      words[way*WordBits+:3] = line[way*LineFieldBits+:3];
    end
    return words;
  endfunction

  // Write ports, the clear walk first
  logic                          line_we;
  logic        [BankSetBits-1:0] line_waddr;
  line_word_t                    line_wmask;
  line_word_t                    line_wdata;
  logic                          token_we;
  logic        [BankSetBits-1:0] token_waddr;
  token_word_t                   token_wmask;
  token_word_t                   token_wdata;

  always_comb begin
    line_we = clear_i || line_wr_valid_i;
    line_waddr = clear_i ? clear_set_i : line_wr_set_i;
    line_wmask = clear_i ? '1 : line_part(line_wr_mask_i);
    line_wdata = clear_i ? '0 : line_part(line_wr_words_i);
    token_we = clear_i || token_wr_valid_i;
    token_waddr = clear_i ? clear_set_i : token_wr_set_i;
    token_wmask = clear_i ? '1 : token_part(token_wr_mask_i);
    token_wdata = clear_i ? '0 : token_part(token_wr_words_i);
  end

  // Core copy, then snoop copy
  logic        [Copies-1:0]                  read;
  logic        [Copies-1:0][BankSetBits-1:0] read_set;
  line_word_t  [Copies-1:0]                  line_rdata;
  token_word_t [Copies-1:0]                  token_rdata;

  assign read     = {snoop_rd_valid_i, core_rd_valid_i};
  assign read_set = {snoop_rd_set_i, core_rd_set_i};

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    tst_ram_1r1w #(
      .DEPTH(BankSets),
      .WIDTH(LineBits)
    ) u_line (
      .clk_i  (clk_i),
      .re_i   (read[copy]),
      .raddr_i(read_set[copy]),
      .rdata_o(line_rdata[copy]),
      .we_i   (line_we),
      .waddr_i(line_waddr),
      .wdata_i(line_wdata),
      .wmask_i(line_wmask)
    );

    tst_ram_1r1w #(
      .DEPTH(BankSets),
      .WIDTH(TokenWordBits)
    ) u_tokens (
      .clk_i  (clk_i),
      .re_i   (read[copy]),
      .raddr_i(read_set[copy]),
      .rdata_o(token_rdata[copy]),
      .we_i   (token_we),
      .waddr_i(token_waddr),
      .wdata_i(token_wdata),
      .wmask_i(token_wmask)
    );
  end

  assign core_rd_words_o  = join_parts(line_rdata[0], token_rdata[0]);
  assign snoop_rd_words_o = join_parts(line_rdata[1], token_rdata[1]);

`ifndef SYNTHESIS
  a_clear_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i |-> !core_rd_valid_i && !snoop_rd_valid_i && !line_wr_valid_i && !token_wr_valid_i)
  else $error("tst_tag_bank: access during the clear walk");

  a_line_write_masked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_wr_valid_i |-> token_part(
      line_wr_mask_i
  ) == '0)
  else $error("tst_tag_bank: token fields on the line write port");

  a_token_write_masked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_wr_valid_i |-> line_part(
      token_wr_mask_i
  ) == '0)
  else $error("tst_tag_bank: line fields on the token write port");
`endif

endmodule
