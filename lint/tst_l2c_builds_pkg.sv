// The eight builds of the agent: ring count, exclusive grant and cache size
package tst_l2c_builds_pkg;

  import tst_pkg::*;

  function automatic tst_cfg_t with_options(tst_cfg_t base, int unsigned rings, bit exclusive);
    tst_cfg_t cfg = base;
    cfg.RING_COUNT = rings;
    cfg.EXCLUSIVE_GRANT = exclusive;
    return cfg;
  endfunction

  // Full size, 512 sets on the 16-stop ring
  localparam tst_cfg_t BuildDefault = TstCfgDefault;
  localparam tst_cfg_t BuildOneRing = with_options(TstCfgDefault, 1, 1'b1);
  localparam tst_cfg_t BuildNoExclusive = with_options(TstCfgDefault, 2, 1'b0);
  localparam tst_cfg_t BuildOneRingNoExclusive = with_options(TstCfgDefault, 1, 1'b0);

  // 16 sets on the 6-stop ring of the random tests
  localparam tst_cfg_t BuildSmall = TstCfgSmall;
  localparam tst_cfg_t BuildSmallOneRing = with_options(TstCfgSmall, 1, 1'b1);
  localparam tst_cfg_t BuildSmallNoExclusive = with_options(TstCfgSmall, 2, 1'b0);
  localparam tst_cfg_t BuildSmallOneRingNoExclusive = with_options(TstCfgSmall, 1, 1'b0);

endpackage
