// One data bank with its arbiter and two 256-bit RAM halves. A snoop read always
// gets the bank, then the core read, then fills, beat writes, victim captures and
// line loads in round robin.
module tst_data_bank #(
  parameter  tst_pkg::tst_cfg_t CFG        = tst_pkg::TstCfgDefault,
  localparam int unsigned       Rows       = CFG.SETS / 4 * CFG.WAYS,
  localparam int unsigned       RowBits    = $clog2(Rows),
  localparam int unsigned       Requesters = 4
) (
  input  logic                                                     clk_i,
  input  logic                                                     rst_ni,
  input  logic                [tst_pkg::MaxRings-1:0]              snoop_valid_i,
  input  logic                [tst_pkg::MaxRings-1:0][RowBits-1:0] snoop_row_i,
  input  logic                                                     core_valid_i,
  input  logic                [          RowBits-1:0]              core_row_i,
  output logic                                                     core_gnt_o,
  input  logic                [       Requesters-1:0]              req_valid_i,
  input  logic                [       Requesters-1:0][RowBits-1:0] req_row_i,
  output logic                [       Requesters-1:0]              req_gnt_o,
  input  tst_pkg::line_data_t                                      fill_data_i,
  input  logic                                                     beat_half_i,
  input  tst_pkg::beat_data_t                                      beat_data_i,
  output tst_pkg::line_data_t                                      rd_data_o
);

  localparam int unsigned Halves = tst_pkg::BeatsPerLine;
  localparam int unsigned Rings = tst_pkg::MaxRings;

  // Requester order in req_*, also the round-robin order
  localparam int unsigned ReqFill = 0;
  localparam int unsigned ReqBeat = 1;
  localparam int unsigned ReqCapture = 2;
  localparam int unsigned ReqLoad = 3;

  logic [        1:0] next_q;
  logic [        1:0] winner;
  logic               snoop;
  logic [RowBits-1:0] row;
  logic               read;
  logic               fill;
  logic               beat;

  // Arbitration
  always_comb begin
    snoop = |snoop_valid_i;
    row   = '0;
    for (int ring = Rings - 1; ring >= 0; ring--) begin
      if (snoop_valid_i[ring]) begin
        row = snoop_row_i[ring];
      end
    end

    core_gnt_o = core_valid_i && !snoop;
    if (core_gnt_o) begin
      row = core_row_i;
    end

    req_gnt_o = '0;
    winner = '0;
    for (int unsigned turn = 0; turn < Requesters; turn++) begin
      logic [1:0] candidate;
      candidate = next_q + 2'(turn);
      if (!snoop && !core_valid_i && req_valid_i[candidate] && (req_gnt_o == '0)) begin
        req_gnt_o[candidate] = 1'b1;
        winner = candidate;
        row = req_row_i[candidate];
      end
    end

    fill = req_gnt_o[ReqFill];
    beat = req_gnt_o[ReqBeat];
    read = snoop || core_gnt_o || req_gnt_o[ReqCapture] || req_gnt_o[ReqLoad];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else if (req_gnt_o != '0) begin
      next_q <= winner + 1'b1;
    end
  end

  // RAM halves, of which a beat write enables one
  for (genvar half = 0; half < Halves; half++) begin : g_half
    tst_ram_1p #(
      .DEPTH(Rows),
      .WIDTH(tst_pkg::BeatBits)
    ) u_half (
      .clk_i  (clk_i),
      .en_i   (read || fill || (beat && (beat_half_i == 1'(half)))),
      .we_i   (fill || beat),
      .addr_i (row),
      .wdata_i(fill ? fill_data_i[half*tst_pkg::BeatBits+:tst_pkg::BeatBits] : beat_data_i),
      .rdata_o(rd_data_o[half*tst_pkg::BeatBits+:tst_pkg::BeatBits])
    );
  end

`ifndef SYNTHESIS
  a_snoop_never_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(snoop_valid_i))
  else $error("tst_data_bank: two snoop reads in one bank, one would be lost");

  a_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({snoop, core_gnt_o, req_gnt_o}))
  else $error("tst_data_bank: more than one access in a cycle");

  a_snoop_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snoop |-> !core_gnt_o && (req_gnt_o == '0))
  else $error("tst_data_bank: access granted over a snoop read");

  a_core_before_others :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_valid_i && !snoop |-> core_gnt_o && (req_gnt_o == '0))
  else $error("tst_data_bank: core read lost to a lower priority");

  a_busy_when_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (req_valid_i != '0) && !snoop && !core_valid_i |-> req_gnt_o != '0)
  else $error("tst_data_bank: idle bank refused a request");
`endif

endmodule
