// One agent at stop 0, the memory stop at 2, pass-through stops at 1 and 3
package tst_tb_cfg_pkg;

  localparam tst_pkg::tst_cfg_t Cfg = '{
      NUM_STOPS: 4,
      MEM_STOP_ID: {4'd2, 4'd2},
      RING_COUNT: 2,
      EXCLUSIVE_GRANT: 1'b1,
      SETS: 512,
      WAYS: 8,
      MSHRS: 16,
      MERGES: 4,
      VICTIMS: 8,
      RETURN_ENTRIES: 2,
      RSP_QUEUE_DEPTH: 24
  };

  localparam logic [15:0] AgentMask = 16'b0000_0000_0000_0001;

endpackage
