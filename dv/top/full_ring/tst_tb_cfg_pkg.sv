// Full-size agents at every stop but the memory stops 7 and 15
package tst_tb_cfg_pkg;

  localparam tst_pkg::tst_cfg_t Cfg = tst_pkg::TstCfgDefault;

  localparam logic [15:0] AgentMask = 16'b0111_1111_0111_1111;

endpackage
