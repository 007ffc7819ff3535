// Data array unit testbench; +cfg picks the build (small, one_ring or full)
module tb;

  import tst_pkg::*;

  function automatic tst_cfg_t one_ring(tst_cfg_t cfg);
    cfg.RING_COUNT = 1;
    return cfg;
  endfunction

  localparam tst_cfg_t CfgOneRing = one_ring(TstCfgSmall);

  data_array_bench #(
    .CFG (TstCfgSmall),
    .NAME("small")
  ) u_small ();

  data_array_bench #(
    .CFG (CfgOneRing),
    .NAME("one_ring")
  ) u_one_ring ();

  data_array_bench #(
    .CFG (TstCfgDefault),
    .NAME("full")
  ) u_full ();

  initial begin
    string picked;
    if ($value$plusargs(
            "cfg=%s", picked
        ) && (picked != "small") && (picked != "one_ring") && (picked != "full")) begin
      $fatal(1, "unknown build %s", picked);
    end
  end

endmodule
