// Slot numbering and home-slot reservation of one subring.
// Each stop counts the slots passing it from the marked slot (slot 0) and owns
// slot stop_id. It fills an empty slot whose want bit is clear, or its own home
// slot whatever the bit, and sets the want bit of its home slot whenever that
// slot passes while a message is waiting that cannot go into it, or while the
// stop asks for the slot, ahead of a message or for an empty arrival (reserve_i).
module tst_ring_slot #(
  parameter tst_pkg::tst_cfg_t CFG = tst_pkg::TstCfgDefault
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  tst_pkg::stop_id_t stop_id_i,
  input  logic              mark_i,
  input  logic              want_i,
  input  logic              free_i,
  input  logic              pending_i,
  input  logic              allowed_i,
  input  logic              reserve_i,
  output logic              fire_o,
  output logic              mark_o,
  output logic              want_o,
  output logic              aligned_o
);

  localparam int unsigned Slots = CFG.NUM_STOPS;
  localparam tst_pkg::stop_id_t LastSlot = tst_pkg::stop_id_t'(Slots - 1);

  tst_pkg::stop_id_t slot_q;
  tst_pkg::stop_id_t slot_now;
  logic              aligned_q;
  logic              home;
  logic              place_mark;

  // Slot counter
  assign slot_now = mark_i ? '0 : slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q    <= '0;
      aligned_q <= 1'b0;
    end else begin
      slot_q    <= (slot_now == LastSlot) ? '0 : slot_now + 1'b1;
      aligned_q <= aligned_q | mark_i;
    end
  end

  // Stop 0 marks slot 0 every revolution until the mark comes back. A stop
  // still held in reset downstream drops the first mark, and this restores it.
  assign place_mark = (stop_id_i == '0) && !aligned_q && (slot_q == '0);
  assign mark_o = mark_i | place_mark;

  // Placement and reservation
  assign home = aligned_q && (slot_now == stop_id_i);
  assign fire_o = pending_i && allowed_i && aligned_q && free_i && (!want_i || home);
  assign want_o = home ? ((pending_i && !fire_o) || reserve_i) : want_i;
  assign aligned_o = aligned_q;

`ifndef SYNTHESIS
  a_mark_on_slot_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aligned_q && mark_i |-> slot_q == '0)
  else $error("tst_ring_slot: mark arrived on slot %0d", slot_q);

  a_fire_needs_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire_o |-> free_i && aligned_q && pending_i)
  else $error("tst_ring_slot: placement into a busy slot or before alignment");

  a_wanted_slot_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) want_i && !home |-> !fire_o && want_o)
  else $error("tst_ring_slot: another stop's wanted slot was filled or released");

  a_reserve_sets_want :
  assert property (@(posedge clk_i) disable iff (!rst_ni) home && reserve_i |-> want_o)
  else $error("tst_ring_slot: home slot passed unreserved while the stop reserved it");

  // The placement bound of 2N-1 cycles rests on these two steps at the home slot
  a_home_slot_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    home && free_i && pending_i && allowed_i |-> fire_o)
  else $error("tst_ring_slot: free home slot passed while a message waited");

  a_home_slot_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) home && pending_i && !fire_o |-> want_o)
  else $error("tst_ring_slot: home slot passed unreserved while a message waited");

  a_aligned_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aligned_q |=> aligned_q)
  else $error("tst_ring_slot: alignment lost");

  a_slot_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(slot_q) < Slots)
  else $error("tst_ring_slot: slot counter %0d out of range", slot_q);
`endif

endmodule
