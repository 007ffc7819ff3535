// Small agents at stops 0, 1, 3 and 4, memory stops at 2 and 5, one ring
package tst_tb_cfg_pkg;

  localparam tst_pkg::tst_cfg_t Cfg = '{
      NUM_STOPS: 6,
      MEM_STOP_ID: {4'd5, 4'd2},
      RING_COUNT: 1,
      EXCLUSIVE_GRANT: 1'b1,
      SETS: 16,
      WAYS: 8,
      MSHRS: 16,
      MERGES: 4,
      VICTIMS: 8,
      RETURN_ENTRIES: 2,
      RSP_QUEUE_DEPTH: 72
  };

  localparam logic [15:0] AgentMask = 16'b0000_0000_0001_1011;

endpackage
