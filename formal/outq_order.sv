// Outbound queue of one ring: every granted push reaches the issue window
// exactly once and in push order
module outq_order (
  input logic                                          clk_i,
  input logic                                          rst_ni,
  input logic                                          active_i,
  input logic                                          pipe_push_valid_i,
  input tst_snoop_pkg::snoop_desc_t                    pipe_push_i,
  input logic                                          mshr_out_valid_i,
  input tst_pkg::out_desc_t                            mshr_out_i,
  input logic                                          evict_out_valid_i,
  input tst_pkg::out_desc_t                            evict_out_i,
  input tst_pkg::busy_line_t [tst_pkg::SnoopStages-1:0] busy_i,
  input logic                                          open_free_valid_i,
  input logic [tst_snoop_pkg::OpenIdxBits-1:0]         open_free_idx_i,
  input logic [tst_snoop_pkg::OpenIdxBits:0]           open_free_count_i,
  input logic [tst_snoop_pkg::PoolIdxBits:0]           pool_free_i,
  input logic [tst_snoop_pkg::PoolIdxBits:0]           pool_count_i,
  input logic                                          data_left_i,
  input tst_pkg::line_addr_t                           data_left_addr_i,
  input logic                                          data_left_epoch_i,
  input tst_pkg::queued_lines_t                        flip_i,
  input logic                                          probe_left_i,
  input tst_pkg::line_addr_t                           probe_left_addr_i,
  input logic                                          watch_i
);

  import tst_pkg::*;
  import tst_snoop_pkg::*;

  localparam int unsigned Depth = 4;

  localparam tst_cfg_t Cfg = '{
      NUM_STOPS: 4,
      MEM_STOP_ID: {4'd3, 4'd1},
      RING_COUNT: 1,
      EXCLUSIVE_GRANT: 1'b1,
      SETS: 16,
      WAYS: 2,
      MSHRS: 2,
      MERGES: 2,
      VICTIMS: 2,
      RETURN_ENTRIES: 2,
      RSP_QUEUE_DEPTH: Depth
  };

  logic           mshr_out_ready_o;
  logic           evict_out_ready_o;
  victim_event_t  victim_pushed_o;
  logic           push_valid_o;
  snoop_desc_t    push_o;
  logic           insert_valid_o;
  snoop_desc_t    insert_o;
  queued_view_t   queued_o;
  queued_push_t   queued_push_o;
  queued_lines_t  probing_o;

  tst_snoop_outq #(
    .CFG(Cfg)
  ) dut (
    .*
  );

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  // Descriptors pushed and not yet in the window
  logic [3:0] held_q;
  logic       mshr_push;
  logic       evict_push;

  assign mshr_push = mshr_out_valid_i && mshr_out_ready_o;
  assign evict_push = evict_out_valid_i && evict_out_ready_o;

  // The window frees entries on its own and fills them only by inserts, and
  // the pipeline pushes only within the protocol's bound
  logic [PoolIdxBits:0] pool_free_q;
  logic                 insert_q;

  always_comb begin
    assume (32'(pool_free_i) + 32'(pool_count_i) <= PoolEntries);
    if (started_q && rst_ni) assume (pool_free_i + (PoolIdxBits + 1)'(insert_q) >= pool_free_q);
    if (pipe_push_valid_i) assume (32'(held_q) + 32'(pool_count_i) < Depth);
  end

  // Pick one push and follow it to the window
  logic        watching_q;
  logic        done_q;
  logic [3:0]  ahead_q;
  snoop_desc_t watched_q;
  logic        arm;
  logic [3:0]  ahead_now;

  assign arm = watch_i && !watching_q && !done_q && push_valid_o;
  assign ahead_now = arm ? held_q : ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= '0;
      pool_free_q <= '0;
      insert_q    <= 1'b0;
      watching_q  <= 1'b0;
      done_q      <= 1'b0;
      ahead_q     <= '0;
      watched_q   <= '0;
    end else begin
      held_q      <= held_q + 4'(push_valid_o) - 4'(insert_valid_o);
      pool_free_q <= pool_free_i;
      insert_q    <= insert_valid_o;
      if (arm) watched_q <= push_o;
      if (arm || watching_q) begin
        if (insert_valid_o && ahead_now == '0) begin
          watching_q <= 1'b0;
          done_q     <= 1'b1;
        end else begin
          watching_q <= 1'b1;
          ahead_q    <= ahead_now - 4'(insert_valid_o);
        end
      end
    end
  end

  // A push takes its group's current epoch
  snoop_desc_t pipe_push_epoch;

  always_comb begin
    pipe_push_epoch       = pipe_push_i;
    pipe_push_epoch.epoch = queued_o.epoch[queued_group(pipe_push_i.desc.addr)];
  end

  always_comb begin
    if (rst_ni && started_q) begin
      // Grants: one source a cycle, each taken whole into one descriptor
      assert (32'(pipe_push_valid_i) + 32'(mshr_push) + 32'(evict_push) <= 1);
      assert (push_valid_o == (pipe_push_valid_i || mshr_push || evict_push));
      assert (!pipe_push_valid_i || push_o == pipe_push_epoch);
      assert (!push_valid_o || push_o.epoch == queued_o.epoch[queued_group(push_o.desc.addr)]);
      assert (!mshr_push || push_o.desc == mshr_out_i);
      assert (!evict_push || push_o.desc == evict_out_i);
      assert (victim_pushed_o.valid == evict_push);

      // Nothing leaves that was not pushed, and the window has room for it
      assert (!insert_valid_o || held_q != '0 || push_valid_o);
      assert (!insert_valid_o || pool_free_i != '0);
      assert (32'(held_q) <= Depth);

      // The watched push is the next one out once those ahead of it left
      if (watching_q && insert_valid_o && ahead_q == '0) assert (insert_o == watched_q);
      if (arm && insert_valid_o && held_q == '0) assert (insert_o == push_o);
    end
  end

  // Induction needs the queue's own state tied to the counts above. These
  // name the RAM pointers and the read in flight, so they change with them.
  logic [1:0]  watched_slot;
  snoop_desc_t watched_word;

  assign watched_slot = dut.rd_ptr_q + 2'(ahead_q - 4'(dut.rd_pending_q));
  assign watched_word = dut.u_ram.g_flops.mem_q[watched_slot];

  always_comb begin
    if (rst_ni && started_q) begin
      assert (32'(held_q) == 32'(dut.count_q) + 32'(dut.rd_pending_q));
      assert (dut.wr_ptr_q == dut.rd_ptr_q + 2'(dut.count_q));
      assert (!watching_q || ahead_q < held_q);
      if (watching_q && dut.rd_pending_q && ahead_q == '0) assert (dut.ram_rdata == watched_q);
      if (watching_q && !(dut.rd_pending_q && ahead_q == '0)) assert (watched_word == watched_q);
    end
  end

  always_comb begin
    if (rst_ni && started_q) begin
      cover (watching_q && insert_valid_o && ahead_q == '0 && held_q == 4'(Depth));
      cover (arm && mshr_push && insert_valid_o && held_q == '0);
      cover (evict_push && held_q == 4'(Depth - 1) && insert_valid_o);
    end
  end

endmodule
