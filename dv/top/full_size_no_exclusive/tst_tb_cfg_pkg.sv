// Full-size agents at stops 0, 1, 3 and 4, memory stops 7 and 15, no exclusive grant
package tst_tb_cfg_pkg;

  function automatic tst_pkg::tst_cfg_t build_cfg();
    tst_pkg::tst_cfg_t cfg = tst_pkg::TstCfgDefault;
    cfg.EXCLUSIVE_GRANT = 1'b0;
    return cfg;
  endfunction

  localparam tst_pkg::tst_cfg_t Cfg = build_cfg();

  localparam logic [15:0] AgentMask = 16'b0000_0000_0001_1011;

endpackage
