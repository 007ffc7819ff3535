// Queued messages that a passing request still changes instead of getting an
// answer of its own: answers with P, reads-only hand-ons, and victim messages
// and returns that a request turns round to itself. An entry is allocated when
// its message is pushed and freed when the message is injected. A victim or
// return with P becomes an answer once it is turned round. The table has an
// entry for every message of this kind that can be queued at once, so a
// passing request always finds the message it extends.
module tst_snoop_open #(
  parameter  tst_pkg::tst_cfg_t CFG          = tst_pkg::TstCfgDefault,
  parameter  int unsigned       RING         = 0,
  parameter  type               desc_t       = tst_snoop_pkg::snoop_desc_t,
  parameter  type               open_entry_t = tst_snoop_pkg::open_entry_t,
  parameter  type               open_merge_t = tst_snoop_pkg::open_merge_t,
  localparam int unsigned       Entries      = tst_snoop_pkg::open_table_size(CFG),
  localparam int unsigned       IdxBits      = tst_snoop_pkg::OpenIdxBits
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  tst_pkg::stop_id_t               stop_id_i,
  input  logic                            push_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the line, the kind and the destinations of a push are kept
  input  desc_t                           push_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  open_merge_t                     merge_i,
  input  logic              [Entries-1:0] merge_mask_i,
  input  logic              [Entries-1:0] free_i,
  output open_entry_t       [Entries-1:0] entries_o,
  output logic                            free_valid_o,
  output logic              [IdxBits-1:0] free_idx_o,
  output logic              [  IdxBits:0] free_count_o
);

  import tst_snoop_pkg::*;

  localparam logic RingDir = (RING == 1);

  // Build check
  if (Entries > (1 << IdxBits)) begin : g_bad_size
    $error("tst_snoop_open: %0d entries do not fit the descriptor's index", Entries);
  end

  open_entry_t [Entries-1:0] entry_q;
  logic        [  IdxBits:0] free_count_q;

  logic        [Entries-1:0] further;
  open_kind_e                push_kind;

  // Allocation slot
  always_comb begin
    free_valid_o = 1'b0;
    free_idx_o   = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!entry_q[i].valid) begin
        free_valid_o = 1'b1;
        free_idx_o   = IdxBits'(i);
      end
    end
  end

  // The room the evict and MSHR pushes see is a cycle old, because counting
  // every entry would otherwise sit in their ready path. They keep a reserve
  // of OpenReserve entries, far more than a cycle can use.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= (IdxBits + 1)'(Entries);
    end else begin
      logic [IdxBits:0] count;
      count = '0;
      for (int i = 0; i < Entries; i++) begin
        count = count + (IdxBits + 1)'(!entry_q[i].valid);
      end
      free_count_q <= count;
    end
  end

  assign free_count_o = free_count_q;

  // Furthest of the two by ring distance from this stop
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      further[i] = tst_pkg::ring_distance(RingDir, stop_id_i, merge_i.source) >
          tst_pkg::ring_distance(RingDir, stop_id_i, entry_q[i].fdest);
    end
  end

  // Victims and returns name the home stop until they are turned round
  logic push_home;

  assign push_home = push_i.desc.dest == tst_pkg::line_home(CFG, push_i.desc.addr);

  always_comb begin
    if (push_i.turn || push_home) begin
      push_kind = push_i.desc.prio ? OPEN_TURN_PRIO : OPEN_TURN;
    end else if (push_i.desc.prio) begin
      push_kind = OPEN_PRIO;
    end else begin
      push_kind = OPEN_HAND_ON;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Entries; i++) begin
        entry_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (merge_mask_i[i]) begin
          case (entry_q[i].kind)
            OPEN_PRIO: begin
              if (further[i]) begin
                entry_q[i].fdest <= merge_i.source;
              end
              if (merge_i.write) begin
                entry_q[i].store_pending <= 1'b1;
              end
            end
            OPEN_HAND_ON: begin
              if (merge_i.write) begin
                entry_q[i].store_pending <= 1'b1;
              end else begin
                entry_q[i].dest <= further[i] ? merge_i.source : entry_q[i].fdest;
                if (further[i]) begin
                  entry_q[i].fdest <= merge_i.source;
                end
              end
            end
            OPEN_TURN_PRIO: begin
              entry_q[i].kind          <= OPEN_PRIO;
              entry_q[i].dest          <= merge_i.source;
              entry_q[i].fdest         <= merge_i.source;
              entry_q[i].store_pending <= merge_i.write;
            end
            default: begin
              entry_q[i].dest          <= merge_i.source;
              entry_q[i].fdest         <= merge_i.source;
              entry_q[i].store_pending <= 1'b1;
              entry_q[i].open          <= 1'b0;
            end
          endcase
        end
      end

      for (int i = 0; i < Entries; i++) begin
        if (push_valid_i && push_i.open_valid && (push_i.open_idx == IdxBits'(i))) begin
          entry_q[i].valid         <= 1'b1;
          entry_q[i].open          <= 1'b1;
          entry_q[i].kind          <= push_kind;
          entry_q[i].addr          <= push_i.desc.addr;
          entry_q[i].dest          <= push_i.desc.dest;
          entry_q[i].fdest         <= push_i.desc.fdest;
          entry_q[i].store_pending <= push_i.desc.store_pending;
        end
      end

      for (int i = 0; i < Entries; i++) begin
        if (free_i[i]) begin
          entry_q[i] <= '0;
        end
      end
    end
  end

  assign entries_o = entry_q;

`ifndef SYNTHESIS
  logic [Entries-1:0] same_line;
  logic [Entries-1:0] prio_same_line;
  logic [Entries-1:0] valid_open;
  logic [Entries-1:0] valid_open_or_closed;
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      same_line[i]            = entry_q[i].valid && (entry_q[i].addr == push_i.desc.addr);
      valid_open_or_closed[i] = entry_q[i].valid;
      prio_same_line[i]       = same_line[i] && (entry_q[i].kind inside {OPEN_PRIO, OPEN_TURN_PRIO});
      valid_open[i]           = entry_q[i].valid && entry_q[i].open;
    end
  end

  a_alloc_into_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_valid_i && push_i.open_valid |-> !entry_q[push_i.open_idx].valid)
  else $error("tst_snoop_open: allocation into a busy entry");

  a_one_prio_message_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_valid_i && push_i.desc.prio |-> prio_same_line == '0)
  else $error("tst_snoop_open: second priority message queued for line %h", push_i.desc.addr);

  a_merge_into_open_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (merge_mask_i & ~valid_open) == '0)
  else $error("tst_snoop_open: merge into a closed entry");

  a_free_of_valid_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_i & ~valid_open_or_closed) == '0)
  else $error("tst_snoop_open: free of an empty entry");

  a_no_merge_on_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_i & merge_mask_i) == '0)
  else $error("tst_snoop_open: merge into a message that is leaving");

`endif

endmodule
