// Core-side tag writes on their way to the snoop copy, oldest first. A snoop
// write to the same set and way is newer than every queued entry, so it clears
// their tokens and prio bits rather than being overwritten by them later. The
// head drains unless its token fields need the column of this cycle's snoop write.
module tst_tag_update_queue #(
  parameter tst_pkg::tst_cfg_t CFG = tst_pkg::TstCfgDefault,
  parameter int unsigned DEPTH = 4,
  parameter type tag_update_t = tst_pkg::tag_update_t,
  localparam int unsigned SetBits = tst_pkg::cfg_set_bits(CFG)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            push_i,
  input  tag_update_t                     push_entry_i,
  output logic                            full_o,
  input  logic                            snoop_valid_i,
  input  logic              [SetBits-1:0] snoop_set_i,
  input  tst_pkg::way_idx_t               snoop_way_i,
  input  logic                            drain_enable_i,
  output logic                            drain_valid_o,
  output tag_update_t                     drain_o,
  output logic              [  DEPTH-1:0] entry_valid_o,
  output tag_update_t       [  DEPTH-1:0] entry_o
);

  localparam int unsigned CountBits = $clog2(DEPTH + 1);

  logic        [CountBits-1:0] count_q;
  logic        [CountBits-1:0] count_d;
  tag_update_t [    DEPTH-1:0] entries_q;
  tag_update_t [    DEPTH-1:0] entries_d;
  tag_update_t [    DEPTH-1:0] kept;
  logic                        drain;
  logic                        empty;

  // Superseded token fields
  always_comb begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      kept[index] = entries_q[index];
      if (entry_valid_o[index] && snoop_valid_i && (entries_q[index].way == snoop_way_i) &&
          (entries_q[index].addr[SetBits-1:0] == snoop_set_i)) begin
        kept[index].mask.tokens = 1'b0;
        kept[index].mask.prio   = 1'b0;
      end
    end
  end

  // Head drain, yielding to the snoop write's column
  always_comb begin
    drain_o = kept[0];
    drain = drain_enable_i && !empty &&
        !(snoop_valid_i && (kept[0].way == snoop_way_i) &&
          (kept[0].mask.tokens || kept[0].mask.prio));
  end

  assign drain_valid_o = drain;

  // Shift and append
  always_comb begin
    count_d = count_q - CountBits'(drain);
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (drain) begin
        entries_d[index] = (index + 1 < DEPTH) ? kept[index+1] : kept[index];
      end else begin
        entries_d[index] = kept[index];
      end
    end
    if (push_i && (count_d < CountBits'(DEPTH))) begin
      entries_d[count_d] = push_entry_i;
      count_d = count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // Entries past the count are never read, so the payload has no reset
  always_ff @(posedge clk_i) begin
    entries_q <= entries_d;
  end

  always_comb begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      entry_valid_o[index] = CountBits'(index) < count_q;
    end
  end

  assign entry_o = entries_q;
  assign full_o  = count_q == CountBits'(DEPTH);
  assign empty   = count_q == '0;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o)
  else $error("tst_tag_update_queue: push into a full queue");

  a_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountBits'(DEPTH))
  else $error("tst_tag_update_queue: count %0d above depth", count_q);
`endif

endmodule
