// Small agents at stops 0, 1, 3 and 4, memory stops at 2 and 5
package tst_tb_cfg_pkg;

  localparam tst_pkg::tst_cfg_t Cfg = tst_pkg::TstCfgSmall;

  localparam logic [15:0] AgentMask = 16'b0000_0000_0001_1011;

endpackage
