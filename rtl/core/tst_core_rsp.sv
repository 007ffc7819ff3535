// Core response path, stages 4 to 8 of the hit path.
// Hit lines come back from the data array into a data register, wait in a
// small hit buffer and leave beat by beat through one output register that
// also carries the MSHR file's responses. Hits go first, but a response is
// never split, and an MSHR response waiting behind a long run of hits is let
// through after STARVE_LIMIT of them.
module tst_core_rsp #(
  // Kept for a uniform parameter list; no field is read here
  /* verilator lint_off UNUSEDPARAM */
  parameter tst_pkg::tst_cfg_t CFG          = tst_pkg::TstCfgDefault,
  /* verilator lint_on UNUSEDPARAM */
  parameter type               core_rsp_t   = tst_pkg::core_rsp_t,
  parameter int unsigned       HIT_ENTRIES  = 6,
  parameter int unsigned       STARVE_LIMIT = 4,
  parameter int unsigned       CHECKS       = 1
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                hit_valid_i,
  input core_rsp_t           hit_rsp_i,
  input tst_pkg::line_addr_t hit_addr_i,
  input tst_pkg::line_data_t data_rd_i,

  input  logic                mshr_rsp_valid_i,
  input  core_rsp_t           mshr_rsp_i,
  input  tst_pkg::line_addr_t mshr_rsp_addr_i,
  output logic                mshr_rsp_ready_o,

  output logic      core_rsp_valid_o,
  input  logic      core_rsp_ready_i,
  output core_rsp_t core_rsp_o,

  output logic [$clog2(HIT_ENTRIES+1)-1:0] hit_inflight_o,

  input  tst_pkg::line_addr_t [CHECKS-1:0] check_addr_i,
  output logic                [CHECKS-1:0] conflict_o,
  input  tst_pkg::line_addr_t              offer_addr_i,
  output logic                             offer_pending_o,
  input  tst_pkg::line_addr_t              wb_addr_i,
  output logic                             wb_on_way_o,
  input  logic                             hold_valid_i,
  input  tst_pkg::line_addr_t              hold_addr_i
);

  import tst_pkg::*;

  localparam int unsigned Latency = DataReadLatency;
  localparam int unsigned PtrBits = $clog2(HIT_ENTRIES);
  localparam int unsigned CountBits = $clog2(HIT_ENTRIES + 1);
  localparam int unsigned StarveBits = $clog2(STARVE_LIMIT + 1);

  typedef struct packed {
    logic       valid;
    core_rsp_t  rsp;
    line_addr_t addr;
  } hit_meta_t;

  typedef struct packed {
    core_rsp_t  rsp;
    line_addr_t addr;
    line_data_t data;
  } hit_line_t;

  typedef enum logic [1:0] {
    SEL_NONE       = 2'd0,
    SEL_HIT_FIRST  = 2'd1,
    SEL_HIT_SECOND = 2'd2,
    SEL_MSHR       = 2'd3
  } select_e;

  hit_meta_t [Latency-1:0] meta_q;
  hit_meta_t line_meta_q;
  line_data_t line_data_q;

  hit_line_t [HIT_ENTRIES-1:0] buffer_q;
  logic [HIT_ENTRIES-1:0] buffer_valid_q;
  logic [PtrBits-1:0] head_q;
  logic [PtrBits-1:0] tail_q;
  logic [CountBits-1:0] buffer_count_q;
  logic push;
  logic pop;

  logic out_valid_q;
  core_rsp_t out_rsp_q;
  line_addr_t out_addr_q;
  logic second_beat_q;
  logic mshr_active_q;
  line_addr_t mshr_addr_q;
  logic [StarveBits-1:0] starve_q;

  logic ready_en_q;
  logic out_free;
  select_e select;
  logic mshr_blocked;
  hit_line_t head;
  logic head_valid;

  function automatic logic [PtrBits-1:0] next_ptr(logic [PtrBits-1:0] ptr);
    return (32'(ptr) == HIT_ENTRIES - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
    end
  end

  // Data read in flight, then the data register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= '0;
      line_meta_q <= '0;
    end else begin
      meta_q[0].valid <= hit_valid_i;
      meta_q[0].rsp   <= hit_rsp_i;
      meta_q[0].addr  <= hit_addr_i;
      for (int i = 1; i < Latency; i++) begin
        meta_q[i] <= meta_q[i-1];
      end
      line_meta_q <= meta_q[Latency-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (meta_q[Latency-1].valid && meta_q[Latency-1].rsp.has_data) begin
      line_data_q <= data_rd_i;
    end
  end

  // Hit buffer
  assign push = line_meta_q.valid;

  // Select the head by decode because six entries leave two pointer values
  // unused, and an indexed read there is undefined in synthesis
  always_comb begin
    head = '0;
    head_valid = 1'b0;
    for (int i = 0; i < HIT_ENTRIES; i++) begin
      if (32'(head_q) == i) begin
        head = buffer_q[i];
        head_valid = buffer_valid_q[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      buffer_q[tail_q].rsp  <= line_meta_q.rsp;
      buffer_q[tail_q].addr <= line_meta_q.addr;
      buffer_q[tail_q].data <= line_data_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_valid_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      buffer_count_q <= '0;
    end else begin
      if (push) begin
        buffer_valid_q[tail_q] <= 1'b1;
        tail_q <= next_ptr(tail_q);
      end
      if (pop) begin
        buffer_valid_q[head_q] <= 1'b0;
        head_q <= next_ptr(head_q);
      end
      buffer_count_q <= buffer_count_q + CountBits'(push) - CountBits'(pop);
    end
  end

  // Output register: one response at a time, hits first
  assign out_free = ready_en_q && (!out_valid_q || core_rsp_ready_i);
  assign mshr_blocked = hold_valid_i && (hold_addr_i == mshr_rsp_addr_i);

  always_comb begin
    select = SEL_NONE;
    if (second_beat_q) begin
      select = SEL_HIT_SECOND;
    end else if (mshr_active_q) begin
      if (mshr_rsp_valid_i) begin
        select = SEL_MSHR;
      end
    end else if (head_valid &&
                 !(32'(starve_q) >= STARVE_LIMIT && mshr_rsp_valid_i && !mshr_blocked)) begin
      select = SEL_HIT_FIRST;
    end else if (mshr_rsp_valid_i && !mshr_blocked) begin
      select = SEL_MSHR;
    end
    if (!out_free) begin
      select = SEL_NONE;
    end
  end

  assign mshr_rsp_ready_o = (select == SEL_MSHR);
  assign pop = (select == SEL_HIT_SECOND) || (select == SEL_HIT_FIRST && !head.rsp.has_data);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_rsp_q <= '0;
      out_addr_q <= '0;
      second_beat_q <= 1'b0;
      mshr_active_q <= 1'b0;
      mshr_addr_q <= '0;
      starve_q <= '0;
    end else begin
      if (out_free) begin
        out_valid_q <= (select != SEL_NONE);
      end
      unique case (select)
        SEL_HIT_FIRST: begin
          out_rsp_q <= head.rsp;
          out_rsp_q.last <= !head.rsp.has_data;
          out_rsp_q.data <= head.data[BeatBits-1:0];
          out_addr_q <= head.addr;
          second_beat_q <= head.rsp.has_data;
          if (mshr_rsp_valid_i && !mshr_blocked && 32'(starve_q) < STARVE_LIMIT) begin
            starve_q <= starve_q + 1'b1;
          end
        end
        SEL_HIT_SECOND: begin
          out_rsp_q <= head.rsp;
          out_rsp_q.last <= 1'b1;
          out_rsp_q.data <= head.data[LineBits-1:BeatBits];
          out_addr_q <= head.addr;
          second_beat_q <= 1'b0;
        end
        SEL_MSHR: begin
          out_rsp_q <= mshr_rsp_i;
          out_addr_q <= mshr_rsp_addr_i;
          mshr_active_q <= !mshr_rsp_i.last;
          mshr_addr_q <= mshr_rsp_addr_i;
          starve_q <= '0;
        end
        default: begin
        end
      endcase
    end
  end

  assign core_rsp_valid_o = out_valid_q;
  assign core_rsp_o = out_rsp_q;

  // Hit responses that hold a buffer credit
  always_comb begin
    int unsigned total;
    total = 32'(buffer_count_q) + 32'(line_meta_q.valid);
    for (int i = 0; i < Latency; i++) begin
      total += 32'(meta_q[i].valid);
    end
    hit_inflight_o = CountBits'(total);
  end

  // A response of this line is between the hit decision and the L1
  function automatic logic line_on_way(line_addr_t addr);
    logic found;
    found = (out_valid_q && out_addr_q == addr) || (mshr_active_q && mshr_addr_q == addr) ||
        (mshr_rsp_valid_i && mshr_rsp_addr_i == addr) ||
        (line_meta_q.valid && line_meta_q.addr == addr);
    for (int i = 0; i < Latency; i++) begin
      found |= meta_q[i].valid && meta_q[i].addr == addr;
    end
    for (int i = 0; i < HIT_ENTRIES; i++) begin
      found |= buffer_valid_q[i] && buffer_q[i].addr == addr;
    end
    return found;
  endfunction

  always_comb begin
    for (int i = 0; i < CHECKS; i++) begin
      conflict_o[i] = line_on_way(check_addr_i[i]);
    end
    offer_pending_o = line_on_way(offer_addr_i);
    wb_on_way_o = line_on_way(wb_addr_i);
  end

`ifndef SYNTHESIS
  a_buffer_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> (32'(buffer_count_q) < HIT_ENTRIES || pop))
  else $error("hit buffer overflow");
  a_inflight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(hit_inflight_o) <= HIT_ENTRIES)
  else $error("more hits in flight than buffer entries");
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (core_rsp_valid_o && !core_rsp_ready_i) |=> (core_rsp_valid_o && $stable(
      core_rsp_o
  )))
  else $error("core_rsp changed before it was accepted");
  a_mshr_beats_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mshr_active_q |-> !(select inside {SEL_HIT_FIRST, SEL_HIT_SECOND}))
  else $error("hit beat inside an MSHR response");
`endif

endmodule
