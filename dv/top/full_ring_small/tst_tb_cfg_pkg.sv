// Fourteen agents with 16-set caches, memory stops 7 and 15
package tst_tb_cfg_pkg;

  localparam tst_pkg::tst_cfg_t Cfg = '{
      NUM_STOPS: 16,
      MEM_STOP_ID: {4'd15, 4'd7},
      RING_COUNT: 2,
      EXCLUSIVE_GRANT: 1'b1,
      SETS: 16,
      WAYS: 8,
      MSHRS: 16,
      MERGES: 4,
      VICTIMS: 8,
      RETURN_ENTRIES: 2,
      RSP_QUEUE_DEPTH: 312
  };

  localparam logic [15:0] AgentMask = 16'b0111_1111_0111_1111;

endpackage
