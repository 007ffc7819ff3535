// Arrival decision for one token or data message at a stop.
// The message is compared against every requestor, which is an outstanding MSHR
// or the one whose request this stop injects in the same cycle, and the first
// rule that applies wins: malformed removal, whole take, P-return error, copy,
// return-buffer removal. A message that reaches its fdest untaken becomes a
// return here and goes on. Everything is combinational from the message,
// registered state and the stop's own injection decision.
module tst_ring_take #(
  parameter tst_pkg::tst_cfg_t CFG   = tst_pkg::TstCfgDefault,
  parameter bit                DATA  = 1'b0,
  parameter type               msg_t = tst_pkg::ring_tok_t
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  tst_pkg::stop_id_t                    stop_id_i,
  input  logic                                 enable_i,
  input  msg_t                                 msg_i,
  input  tst_pkg::mshr_view_t  [CFG.MSHRS-1:0] mshr_view_i,
  input  logic                                 inject_i,
  input  tst_pkg::line_addr_t                  inject_addr_i,
  output logic                                 take_o,
  output logic                                 copy_o,
  output tst_pkg::mshr_idx_t                   idx_o,
  output logic                                 error_o,
  output tst_pkg::error_kind_e                 error_kind_o,
  output logic                                 made_return_o,
  output logic                                 return_o,
  output msg_t                                 pass_o
);

  localparam int unsigned Entries = CFG.MSHRS;
  localparam tst_pkg::token_count_t AllTokens = tst_pkg::token_count_t'(tst_pkg::TokensPerLine);
  localparam tst_pkg::token_count_t CopyMinimum = tst_pkg::token_count_t'(2);

  logic                             live;
  logic                             count_bad;
  logic                             prio_bad;
  logic                             malformed;
  logic                             injecting;
  logic               [Entries-1:0] hit;
  logic                             hit_any;
  logic                             sel_take_all;
  logic                             sel_take_prio;
  logic                             sel_take_copy;
  logic                             sel_store;
  logic                             sel_gets;
  tst_pkg::mshr_idx_t               sel_idx;
  tst_pkg::stop_id_t                home;
  logic                             is_return;
  logic                             at_stop;
  logic                             at_fdest;
  logic                             to_self;
  logic                             whole;
  logic                             prio_return;
  logic                             copy;

  assign live = enable_i && msg_i.valid;

  // Malformed messages. The count includes P, so no message carries 0.
  assign count_bad = (msg_i.tokens == '0) || (msg_i.tokens > AllTokens);

  if (DATA) begin : g_data_check
    assign prio_bad = 1'b0;
  end else begin : g_token_check
    assign prio_bad = msg_i.prio;
  end

  assign malformed = live && (count_bad || prio_bad);

  // Requestor compare
  // The MSHR whose request goes out this cycle is not outstanding yet but
  // already takes, so that a message passing beside its request is not lost.
  assign injecting = inject_i && (inject_addr_i == msg_i.addr);

  logic [Entries-1:0] line_hit;
  logic [Entries-1:0] out_hit;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      line_hit[e] = live && mshr_view_i[e].valid && (mshr_view_i[e].addr == msg_i.addr);
      out_hit[e]  = line_hit[e] && mshr_view_i[e].outstanding;
      hit[e]      = out_hit[e] || (line_hit[e] && injecting);
    end
  end

  // One-hot select of the matching entry. The injection decision comes late,
  // so it joins after the entries are combined.
  always_comb begin
    logic out_all;
    logic out_prio;
    logic out_copy;
    logic out_store;
    logic out_gets;
    logic line_all;
    logic line_prio;
    logic line_copy;
    logic line_store;
    logic line_gets;
    out_all   = 1'b0;
    out_prio  = 1'b0;
    out_copy  = 1'b0;
    out_store = 1'b0;
    out_gets  = 1'b0;
    line_all  = 1'b0;
    line_prio = 1'b0;
    line_copy = 1'b0;
    line_store = 1'b0;
    line_gets = 1'b0;
    sel_idx   = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      out_all   = out_all | (out_hit[e] & mshr_view_i[e].take_all);
      out_prio  = out_prio | (out_hit[e] & mshr_view_i[e].take_prio);
      out_copy  = out_copy | (out_hit[e] & mshr_view_i[e].take_copy);
      out_store = out_store | (out_hit[e] & mshr_view_i[e].store_recorded);
      out_gets  = out_gets | (out_hit[e] & (mshr_view_i[e].kind == tst_pkg::REQ_GETS));
      line_all  = line_all | (line_hit[e] & mshr_view_i[e].take_all);
      line_prio = line_prio | (line_hit[e] & mshr_view_i[e].take_prio);
      line_copy = line_copy | (line_hit[e] & mshr_view_i[e].take_copy);
      line_store = line_store | (line_hit[e] & mshr_view_i[e].store_recorded);
      line_gets = line_gets | (line_hit[e] & (mshr_view_i[e].kind == tst_pkg::REQ_GETS));
      sel_idx   = sel_idx | ({tst_pkg::MshrIdxBits{hit[e]}} & tst_pkg::mshr_idx_t'(e));
    end
    sel_take_all  = injecting ? line_all : out_all;
    sel_take_prio = injecting ? line_prio : out_prio;
    sel_take_copy = injecting ? line_copy : out_copy;
    sel_store     = injecting ? line_store : out_store;
    sel_gets      = injecting ? line_gets : out_gets;
  end

  assign hit_any = injecting ? |line_hit : |out_hit;

  // Route of the message
  assign home = tst_pkg::line_home(CFG, msg_i.addr);
  assign is_return = msg_i.dest == home;
  assign at_stop = msg_i.fdest == stop_id_i;
  assign at_fdest = at_stop && !is_return;
  assign to_self = (msg_i.dest == stop_id_i) && (msg_i.fdest == stop_id_i);

  // Decision, first rule wins
  // A requestor without P takes a data message whole only when it carries P or,
  // for a reader, when it ends here (the data-and-one-token answer).
  assign whole = !malformed && hit_any
                 && (sel_take_all
                     || (DATA && sel_take_prio && (msg_i.prio || (sel_gets && to_self))));
  // A P message that names this stop as fdest is an error even when its dest
  // names the home memory stop, since no agent sends such a message
  assign prio_return = live && !malformed && !whole && at_stop && msg_i.prio;

  // A reader never copies from a return; the protocol model rules it out. It
  // copies from a store-pending message only once it has recorded a store
  // itself, because it then passes the token on to the writer.
  assign copy = DATA && !malformed && !whole && !prio_return && hit_any && sel_take_copy
                && !is_return && (msg_i.tokens >= CopyMinimum)
                && (!msg_i.store_pending || sel_store);

  assign take_o = whole;
  assign copy_o = copy;
  assign idx_o = sel_idx;
  assign error_o = malformed || prio_return;
  assign made_return_o = live && !malformed && !whole && !prio_return && at_fdest;
  assign return_o = live && !malformed && !whole && is_return && !msg_i.prio;

  always_comb begin
    if (malformed) begin
      error_kind_o = count_bad ? tst_pkg::ERR_TOKEN_COUNT : tst_pkg::ERR_PRIO_ON_TOKEN_RING;
    end else begin
      error_kind_o = tst_pkg::ERR_PRIO_RETURN;
    end
  end

  // Message as it goes on
  always_comb begin
    pass_o = msg_i;
    if (copy) begin
      pass_o.tokens = msg_i.tokens - 1'b1;
    end
    if (made_return_o) begin
      pass_o.dest = home;
      pass_o.fdest = home;
      pass_o.store_pending = 1'b0;
    end
  end

`ifndef SYNTHESIS
  a_one_mshr_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit))
  else $error("tst_ring_take: two outstanding MSHRs match line %h", msg_i.addr);

  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {take_o, copy_o, error_o, return_o}
  ))
  else $error("tst_ring_take: more than one outcome for one message");

  a_take_needs_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_o || copy_o |-> hit_any)
  else $error("tst_ring_take: take without an outstanding MSHR");

  a_prio_never_buffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) return_o |-> !msg_i.prio)
  else $error("tst_ring_take: P-carrying return offered to the return buffer");

  a_copy_leaves_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_o |-> pass_o.tokens != '0)
  else $error("tst_ring_take: copy emptied the message");

  a_quiet_when_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !enable_i |-> !(take_o || copy_o || error_o || made_return_o || return_o))
  else $error("tst_ring_take: decision while disabled");
`endif

endmodule
