// Memory stop model: one all-or-none token bit per line behind a fixed latency.
// It answers a request for a line it holds with P, all 16 tokens and the line
// after MemLatency cycles, widens that answer's fdest and store-pending with the
// requests that pass while it waits, and takes back a return (dest and fdest
// naming this stop) of all 16 tokens.
module tst_tb_mem_stop #(
  parameter tst_pkg::tst_cfg_t CFG = tst_pkg::TstCfgDefault,
  parameter type ring_req_t = tst_pkg::ring_req_t,
  parameter type ring_tok_t = tst_pkg::ring_tok_t,
  parameter type ring_data_t = tst_pkg::ring_data_t
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  tst_pkg::stop_id_t       stop_id_i,
  input  ring_req_t         [1:0] ring_req_i,
  output ring_req_t         [1:0] ring_req_o,
  input  ring_tok_t         [1:0] ring_tok_i,
  output ring_tok_t         [1:0] ring_tok_o,
  input  ring_data_t        [1:0] ring_data_i,
  output ring_data_t        [1:0] ring_data_o
);

  import tst_pkg::*;
  import tst_tb_pkg::*;

  localparam int unsigned Rings = 2;

  typedef struct {
    line_addr_t addr;
    longint unsigned ready;
    stop_id_t dest;
    stop_id_t fdest;
    logic store_pending;
  } answer_t;

  answer_t answer_q[Rings][$];
  bit lent[line_addr_t];
  line_data_t contents[line_addr_t];
  logic first_cycle_q;
  logic [Rings-1:0] aligned_q;
  logic [Rings-1:0] waiting_q;
  int unsigned slot_q[Rings];
  int unsigned answers;
  int unsigned returns;

  function automatic line_data_t stored_line(line_addr_t addr);
    return contents.exists(addr) ? contents[addr] : env::line_value(addr, 0);
  endfunction

  function automatic int find_answer(int unsigned ring, line_addr_t addr);
    for (int index = 0; index < answer_q[ring].size(); index++) begin
      if (answer_q[ring][index].addr == addr) return index;
    end
    return -1;
  endfunction

  // Snoop a request for one of our lines
  function automatic void snoop(int unsigned ring, ring_req_t req);
    int index;
    answer_t answer;
    if (!lent.exists(req.addr)) begin
      answer.addr = req.addr;
      answer.ready = now + 64'(MemLatency);
      answer.dest = req.source;
      answer.fdest = req.source;
      answer.store_pending = req.kind != REQ_GETS;
      answer_q[ring].push_back(answer);
      lent[req.addr] = 1'b1;
      return;
    end

    // Requests that pass while the answer waits join it
    index = find_answer(ring, req.addr);
    if (index >= 0) begin
      if (hops(
              ring, 32'(stop_id_i), 32'(req.source)
          ) > hops(
              ring, 32'(stop_id_i), 32'(answer_q[ring][index].fdest)
          )) begin
        answer_q[ring][index].fdest = req.source;
      end
      if (req.kind != REQ_GETS) answer_q[ring][index].store_pending = 1'b1;
    end
  endfunction

  // Take back a return of all 16 tokens
  function automatic void take_return(int unsigned ring, ring_data_t msg);
    if (!lent.exists(msg.addr) || find_answer(ring, msg.addr) >= 0) begin
      env::fail(
          $sformatf(
          "memory stop %0d: return of 16 tokens for line %h it still holds", stop_id_i, msg.addr));
    end
    if (!msg.prio) begin
      env::fail($sformatf(
                "memory stop %0d: return of 16 tokens without P, line %h", stop_id_i, msg.addr));
    end
    if (!poison.exists(msg.addr) && !data_undefined.exists(msg.addr)) begin
      if (!msg.dirty && msg.data != stored_line(msg.addr)) begin
        env::fail($sformatf(
                  "memory stop %0d: clean return of line %h differs from memory (%s)",
                  stop_id_i,
                  msg.addr,
                  env::describe_value(
                      msg.addr, msg.data
                  )
                  ));
      end
      if (msg.data != env::ref_value(msg.addr)) begin
        env::fail($sformatf(
                  "memory stop %0d: return of line %h carries %s, latest is %s",
                  stop_id_i,
                  msg.addr,
                  env::describe_value(
                      msg.addr, msg.data
                  ),
                  env::describe_value(
                      msg.addr, env::ref_value(msg.addr)
                  )
                  ));
      end
    end
    contents[msg.addr] = msg.data;
    lent.delete(msg.addr);
    returns++;
  endfunction

  function automatic bit filler_draw(int unsigned ring);
    logic [63:0] mix = (64'(now) * 64'd977 + 64'(stop_id_i) * 64'd131 + 64'(ring)) *
        64'h9e37_79b9_7f4a_7c15;
    return 32'(mix[47:32]) % 100 < filler_load_percent;
  endfunction

  function automatic stop_id_t other_memory();
    return (CFG.MEM_STOP_ID[0] == stop_id_i) ? CFG.MEM_STOP_ID[1] : CFG.MEM_STOP_ID[0];
  endfunction

  function automatic bit full_return(int unsigned ring, ring_data_t msg);
    return msg.valid && msg.dest == stop_id_i && msg.fdest == stop_id_i &&
        msg.tokens == 5'(TokensPerLine) && our_line(ring, msg.addr);
  endfunction

  function automatic bit our_line(int unsigned ring, line_addr_t addr);
    return home_stop(addr) == int'(stop_id_i) && ring_of(addr) == ring;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_req_o <= '0;
      ring_tok_o <= '0;
      ring_data_o <= '0;
      first_cycle_q <= 1'b1;
      aligned_q <= '0;
      waiting_q <= '0;
      for (int ring = 0; ring < Rings; ring++) begin
        answer_q[ring].delete();
        slot_q[ring] = 0;
      end
      lent.delete();
      contents.delete();
      mem_backlog[stop_id_i] = 0;
    end else begin
      first_cycle_q <= 1'b0;
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        ring_req_t req_in;
        ring_req_t req_out;
        ring_tok_t tok_in;
        ring_tok_t tok_out;
        ring_data_t data_in;
        ring_data_t data_out;
        int unsigned slot;
        bit data_free;
        bit tok_free;
        bit answer_ready;
        bit inject_ready;
        bit home_slot;
        req_in  = ring_req_i[ring];
        tok_in  = ring_tok_i[ring];
        data_in = ring_data_i[ring];

        // Requests pass on and are snooped, and the request load refills its slots
        if (req_in.valid && our_line(ring, req_in.addr) &&
            stop_kind(32'(req_in.source)) != STOP_MEM) begin
          snoop(ring, req_in);
        end
        req_out = req_in;
        if (req_in.valid && req_in.source == stop_id_i) req_out.valid = 1'b0;
        if (req_filler_on && (aligned_q[ring] || req_in.mark) && !req_out.valid &&
            !req_in.want) begin
          req_out.valid  = 1'b1;
          req_out.addr   = req_filler_line[ring];
          req_out.kind   = REQ_GETS;
          req_out.source = stop_id_i;
        end
        ring_req_o[ring] <= req_out;

        // Slot numbering from the marked slot
        slot = data_in.mark ? 0 : (slot_q[ring] + 1) % NumStops;
        slot_q[ring] = slot;
        if (data_in.mark) aligned_q[ring] <= 1'b1;
        home_slot = (aligned_q[ring] || data_in.mark) && slot == int'(stop_id_i);

        // Data subring: returns and background load come out, answers go in
        data_out  = data_in;
        data_free = !data_in.valid;
        if (data_in.valid && data_in.dest == stop_id_i && poison.exists(data_in.addr)) begin
          data_out.valid = 1'b0;
          data_free = 1'b1;
        end else if (full_return(ring, data_in)) begin
          take_return(ring, data_in);
          data_out.valid = 1'b0;
          data_free = 1'b1;
        end

        answer_ready = answer_q[ring].size() != 0 && answer_q[ring][0].ready <= now + 1;
        inject_ready = inject_data_q[stop_id_i].size() != 0 &&
            ring_of(inject_data_q[stop_id_i][0].addr) == ring;
        if ((aligned_q[ring] || data_in.mark) && (answer_ready || inject_ready)) begin
          if (data_free && (!data_in.want || home_slot)) begin
            if (answer_ready) begin
              automatic answer_t answer = answer_q[ring].pop_front();
              data_out.valid = 1'b1;
              data_out.addr = answer.addr;
              data_out.tokens = 5'(TokensPerLine);
              data_out.prio = 1'b1;
              data_out.dirty = 1'b0;
              data_out.store_pending = answer.store_pending;
              data_out.fdest = answer.fdest;
              data_out.dest = answer.dest;
              data_out.data = stored_line(answer.addr);
              answers++;
            end else begin
              automatic ring_data_t injected = inject_data_q[stop_id_i].pop_front();
              env::note_planted(32'(stop_id_i), ring, 1'b1, injected.addr);
              data_out.valid = 1'b1;
              data_out.addr = injected.addr;
              data_out.tokens = injected.tokens;
              data_out.prio = injected.prio;
              data_out.dirty = injected.dirty;
              data_out.store_pending = injected.store_pending;
              data_out.fdest = injected.fdest;
              data_out.dest = injected.dest;
              data_out.data = injected.data;
            end
            if (home_slot) data_out.want = 1'b0;
            waiting_q[ring] <= 1'b0;
          end else begin
            if (waiting_q[ring] && home_slot) data_out.want = 1'b1;
            waiting_q[ring] <= 1'b1;
          end
        end else if (filler_on && (aligned_q[ring] || data_in.mark) && data_free &&
                     (!data_in.want || hold_stop == int'(stop_id_i)) &&
                     (filler_load_percent != 0 ? filler_draw(ring) :
                      filler_free_every == 0 || slot % filler_free_every != 0)) begin
          data_out.valid = 1'b1;
          data_out.addr = filler_line[ring][CFG.MEM_STOP_ID[0]==stop_id_i?1 : 0];
          data_out.tokens = 5'(TokensPerLine);
          data_out.prio = 1'b1;
          data_out.dirty = 1'b0;
          data_out.store_pending = 1'b0;
          data_out.dest = other_memory();
          data_out.fdest = other_memory();
          data_out.data = '0;
        end

        // Token subring only carries what a test injects here
        tok_out  = tok_in;
        tok_free = !tok_in.valid && !tok_in.want;
        if ((aligned_q[ring] || tok_in.mark) && tok_free && inject_tok_q[stop_id_i].size() != 0 &&
            ring_of(
                inject_tok_q[stop_id_i][0].addr
            ) == ring) begin
          automatic ring_tok_t injected = inject_tok_q[stop_id_i].pop_front();
          env::note_planted(32'(stop_id_i), ring, 1'b0, injected.addr);
          tok_out.valid = 1'b1;
          tok_out.addr = injected.addr;
          tok_out.tokens = injected.tokens;
          tok_out.prio = injected.prio;
          tok_out.store_pending = injected.store_pending;
          tok_out.fdest = injected.fdest;
          tok_out.dest = injected.dest;
        end

        // Slot 0 starts here when this is stop 0
        if (first_cycle_q && stop_id_i == '0) begin
          ring_req_o[ring].mark <= 1'b1;
          tok_out.mark  = 1'b1;
          data_out.mark = 1'b1;
        end
        ring_tok_o[ring]  <= tok_out;
        ring_data_o[ring] <= data_out;
      end
      mem_backlog[stop_id_i] = answer_q[0].size() + answer_q[1].size();
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^CFG;

endmodule
