// Gate-level bench: the full-size agent at stop 0, memory stops 7 and 15, pass-through stops elsewhere
package tst_tb_cfg_pkg;

  localparam tst_pkg::tst_cfg_t Cfg = tst_pkg::TstCfgDefault;

  localparam logic [15:0] AgentMask = 16'b0000_0000_0000_0001;

endpackage
