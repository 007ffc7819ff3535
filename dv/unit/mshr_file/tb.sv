// MSHR file unit testbench: the full build, and a one-ring build without the
// exclusive grant and with fewer entries and merges
module tb;

  import tst_pkg::*;

  localparam tst_cfg_t CfgOneRing = '{
      NUM_STOPS: 6,
      MEM_STOP_ID: {4'd5, 4'd2},
      RING_COUNT: 1,
      EXCLUSIVE_GRANT: 1'b0,
      SETS: 16,
      WAYS: 8,
      MSHRS: 8,
      MERGES: 2,
      VICTIMS: 8,
      RETURN_ENTRIES: 2,
      RSP_QUEUE_DEPTH: 72
  };

  logic full_on;
  logic small_on;

  tst_mshr_file_env #(.CFG(TstCfgDefault)) u_full (.enable_i(full_on));

  tst_mshr_file_env #(.CFG(CfgOneRing)) u_small (.enable_i(small_on));

  initial begin
    string cfg;
    if (!$value$plusargs("cfg=%s", cfg)) cfg = "full";
    full_on  = cfg == "full";
    small_on = cfg == "small";
    if (!full_on && !small_on) $fatal(1, "unknown configuration %s", cfg);
  end

endmodule
