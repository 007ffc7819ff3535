// Core port's tag write port. The hit pipeline's L1-bit write goes first, then
// the writeback and probe writes. A write that was shown and not taken stays
// shown. A hit write that lands without its data grant, or lands later as an
// orphan after the hit replayed, is followed by a write of the old L1 bits,
// because the L1 gets nothing from that decision.
module tst_core_tag_port #(
  parameter tst_pkg::tst_cfg_t CFG          = tst_pkg::TstCfgDefault,
  parameter type               tag_update_t = tst_pkg::tag_update_t,
  parameter type               busy_line_t  = tst_pkg::busy_line_t,
  parameter type               tag_fill_t   = tst_pkg::tag_fill_t
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              hit_valid_i,
  input  logic              hit_granted_i,
  input  tag_update_t       hit_upd_i,
  input  tag_update_t       restore_upd_i,
  output logic              hit_shown_o,
  output logic              port_free_o,
  output busy_line_t  [1:0] held_lines_o,
  input  logic              aux_upd_valid_i,
  input  tag_update_t       aux_upd_i,
  input  logic              aux_upd_stale_i,
  output logic              aux_upd_ready_o,
  input  tag_fill_t         fill_i,
  output logic              tag_upd_valid_o,
  output tag_update_t       tag_upd_o,
  output logic              tag_upd_stale_o,
  input  logic              tag_upd_ready_i
);

  typedef enum logic [2:0] {
    PORT_NONE    = 3'd0,
    PORT_ORPHAN  = 3'd1,
    PORT_RESTORE = 3'd2,
    PORT_HIT     = 3'd3,
    PORT_AUX     = 3'd4
  } port_select_e;

  typedef struct packed {
    logic        valid;
    logic        stale;
    tag_update_t update;
    tag_update_t restore;
  } orphan_t;

  typedef struct packed {
    logic        valid;
    logic        stale;
    tag_update_t update;
  } restore_t;

  localparam int unsigned SetBits = tst_pkg::cfg_set_bits(CFG);

  port_select_e port_select;
  orphan_t      orphan_q;
  restore_t     restore_q;
  logic         aux_locked_q;

  // Port owner
  always_comb begin
    port_select = PORT_NONE;
    if (orphan_q.valid) begin
      port_select = PORT_ORPHAN;
    end else if (aux_locked_q) begin
      port_select = PORT_AUX;
    end else if (restore_q.valid) begin
      port_select = PORT_RESTORE;
    end else if (hit_valid_i) begin
      port_select = PORT_HIT;
    end else if (aux_upd_valid_i) begin
      port_select = PORT_AUX;
    end
  end

  always_comb begin
    unique case (port_select)
      PORT_ORPHAN: tag_upd_o = orphan_q.update;
      PORT_RESTORE: tag_upd_o = restore_q.update;
      PORT_HIT: tag_upd_o = hit_upd_i;
      default: tag_upd_o = aux_upd_i;
    endcase
  end

  // Held writes whose way was filled with another line. The tag array itself
  // checks the fill of the cycle a write is taken in.
  function automatic logic refills(tag_fill_t fill, tst_pkg::line_addr_t addr,
                                   tst_pkg::way_idx_t way);
    return fill.valid && (fill.way == way) && (fill.addr[SetBits-1:0] == addr[SetBits-1:0]) &&
        (fill.addr != addr);
  endfunction

  logic orphan_stale;
  logic restore_stale;

  assign orphan_stale = orphan_q.stale ||
      refills(fill_i, orphan_q.update.addr, orphan_q.update.way);
  assign restore_stale = restore_q.stale ||
      refills(fill_i, restore_q.update.addr, restore_q.update.way);

  always_comb begin
    unique case (port_select)
      PORT_ORPHAN: tag_upd_stale_o = orphan_q.stale;
      PORT_RESTORE: tag_upd_stale_o = restore_q.stale;
      PORT_HIT: tag_upd_stale_o = 1'b0;
      default: tag_upd_stale_o = aux_upd_stale_i;
    endcase
  end

  assign tag_upd_valid_o = (port_select == PORT_AUX) ? aux_upd_valid_i : (port_select != PORT_NONE);
  assign aux_upd_ready_o = (port_select == PORT_AUX) && tag_upd_ready_i;
  assign hit_shown_o = port_select == PORT_HIT;

  // Held hit writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      orphan_q <= '0;
      restore_q <= '0;
      aux_locked_q <= 1'b0;
    end else begin
      aux_locked_q <= (port_select == PORT_AUX) && aux_upd_valid_i && !tag_upd_ready_i;
      orphan_q.stale <= orphan_stale;
      restore_q.stale <= restore_stale;
      if (port_select == PORT_HIT && !tag_upd_ready_i) begin
        orphan_q.valid   <= 1'b1;
        orphan_q.stale   <= refills(fill_i, hit_upd_i.addr, hit_upd_i.way);
        orphan_q.update  <= hit_upd_i;
        orphan_q.restore <= restore_upd_i;
      end else if (port_select == PORT_HIT && !hit_granted_i) begin
        restore_q.valid  <= 1'b1;
        restore_q.stale  <= refills(fill_i, hit_upd_i.addr, hit_upd_i.way);
        restore_q.update <= restore_upd_i;
      end else if (port_select == PORT_ORPHAN && tag_upd_ready_i) begin
        orphan_q.valid   <= 1'b0;
        restore_q.valid  <= 1'b1;
        restore_q.stale  <= orphan_stale;
        restore_q.update <= orphan_q.restore;
      end
      if (port_select == PORT_RESTORE && tag_upd_ready_i) begin
        restore_q.valid <= 1'b0;
      end
    end
  end

  assign port_free_o = !orphan_q.valid && !aux_locked_q && !restore_q.valid;

  assign held_lines_o[0].valid = orphan_q.valid;
  assign held_lines_o[0].addr = orphan_q.update.addr;
  assign held_lines_o[1].valid = restore_q.valid;
  assign held_lines_o[1].addr = restore_q.update.addr;

`ifndef SYNTHESIS
  a_tag_write_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tag_upd_valid_o && !tag_upd_ready_i) |=> (tag_upd_valid_o && $stable(
      tag_upd_o
  )))
  else $error("tag write changed before it was taken");

  a_one_orphan :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(orphan_q.valid && restore_q.valid))
  else $error("orphan hit write and restore write at once");

  a_aux_ready_with_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aux_upd_ready_o |-> aux_upd_valid_i)
  else $error("writeback or probe tag write taken without a request");
`endif

endmodule
