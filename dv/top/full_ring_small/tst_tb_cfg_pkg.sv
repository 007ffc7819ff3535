// Fourteen agents with 16-set caches, memory stops 7 and 15
package tst_tb_cfg_pkg;

  function automatic tst_pkg::tst_cfg_t build_cfg();
    tst_pkg::tst_cfg_t cfg = tst_pkg::TstCfgDefault;
    cfg.SETS = 16;
    return cfg;
  endfunction

  localparam tst_pkg::tst_cfg_t Cfg = build_cfg();

  localparam logic [15:0] AgentMask = 16'b0111_1111_0111_1111;

endpackage
