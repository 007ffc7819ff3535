// Tag and state arrays. We keep a core copy in one-port RAMs and a snoop copy in
// 1R1W register files, each in two banks by set bit 0, so that core and snoop
// lookups never contend. Snoop writes are registered once and then land in both
// copies together, while core-side writes land in the core copy at once and reach
// the snoop copy through a queue per bank. Every read result is merged with the
// writes its copy has not seen yet, and within a cycle the core-side write counts
// as older than the snoop writes.
module tst_tag_array #(
  parameter tst_pkg::tst_cfg_t CFG = tst_pkg::TstCfgDefault,
  parameter type tag_way_t = tst_pkg::tag_way_t,
  parameter type tag_update_t = tst_pkg::tag_update_t,
  parameter type busy_line_t = tst_pkg::busy_line_t,
  parameter type snoop_tag_write_t = tst_pkg::snoop_tag_write_t
) (
  input  logic                                                      clk_i,
  input  logic                                                      rst_ni,
  output logic                                                      walk_done_o,
  input  logic                                                      core_rd_valid_i,
  input  tst_pkg::line_addr_t                                       core_rd_addr_i,
  output logic                                                      core_rd_ready_o,
  output tag_way_t            [         CFG.WAYS-1:0]               core_rd_ways_o,
  output logic                [         CFG.WAYS-1:0]               core_rd_mru_o,
  input  logic                                                      mru_valid_i,
  input  tst_pkg::line_addr_t                                       mru_addr_i,
  input  tst_pkg::way_idx_t                                         mru_way_i,
  input  logic                [                  2:0]               upd_valid_i,
  input  tag_update_t         [                  2:0]               upd_i,
  output logic                [                  2:0]               upd_ready_o,
  input  busy_line_t          [tst_pkg::MaxRings-1:0]               snoop_rd_i,
  output tag_way_t            [tst_pkg::MaxRings-1:0][CFG.WAYS-1:0] snoop_rd_ways_o,
  input  snoop_tag_write_t    [tst_pkg::MaxRings-1:0]               snoop_wr_i
);

  localparam int unsigned Rings = tst_pkg::MaxRings;
  localparam int unsigned Banks = 2;
  localparam int unsigned Writers = 3;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned SetBits = tst_pkg::cfg_set_bits(CFG);
  localparam int unsigned BankSetBits = SetBits - 1;
  localparam int unsigned BankSets = CFG.SETS / Banks;
  localparam int unsigned TagBits = tst_pkg::cfg_tag_bits(CFG);
  localparam int unsigned StateBits = $bits(tst_pkg::line_state_t);
  localparam int unsigned WordBits = TagBits + StateBits;
  localparam int unsigned Fields = $bits(tst_pkg::tag_mask_t);

  // Field positions in a line word and in a field mask
  localparam int unsigned FieldL1Unique = 0;
  localparam int unsigned FieldL1Present = 1;
  localparam int unsigned FieldDirty = 2;
  localparam int unsigned FieldPrio = 3;
  localparam int unsigned FieldTokens = 4;
  localparam int unsigned FieldTag = 5;

  typedef logic [SetBits-1:0] set_t;
  typedef logic [WordBits-1:0] word_t;
  typedef word_t [CFG.WAYS-1:0] set_words_t;
  typedef logic [Fields-1:0] field_mask_t;

  typedef struct packed {
    logic              valid;
    set_t              set;
    tst_pkg::way_idx_t way;
    field_mask_t       mask;
    word_t             word;
  } column_write_t;

  // The tag part of a pseudo-LRU address is not needed, only its set
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of(tst_pkg::line_addr_t addr);
    return addr[SetBits-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Word and write conversions
  function automatic column_write_t from_update(logic valid, tag_update_t update);
    column_write_t write;
    write.valid = valid;
    write.set = update.addr[SetBits-1:0];
    write.way = update.way;
    write.mask = {
      update.mask.tag,
      update.mask.tokens,
      update.mask.prio,
      update.mask.dirty,
      update.mask.l1_present,
      update.mask.l1_unique
    };
    write.word = {
      update.addr[tst_pkg::LineAddrBits-1:SetBits],
      update.state.tokens,
      update.state.prio,
      update.state.dirty,
      update.state.l1_present,
      update.state.l1_unique
    };
    return write;
  endfunction

  function automatic column_write_t from_snoop(logic enable, snoop_tag_write_t snoop);
    column_write_t write;
    write.valid = enable && snoop.valid;
    write.set = snoop.addr[SetBits-1:0];
    write.way = snoop.way;
    write.mask = '0;
    write.mask[FieldTokens] = 1'b1;
    write.mask[FieldPrio] = 1'b1;
    write.word = '0;
    write.word[FieldTokens+:tst_pkg::TokenBits] = snoop.tokens;
    write.word[FieldPrio] = snoop.prio;
    return write;
  endfunction

  function automatic word_t field_bits(field_mask_t mask);
    word_t bits;
    bits = '0;
    bits[WordBits-1:StateBits] = {TagBits{mask[FieldTag]}};
    bits[FieldTokens+:tst_pkg::TokenBits] = {tst_pkg::TokenBits{mask[FieldTokens]}};
    bits[FieldPrio:FieldL1Unique] = mask[FieldPrio:FieldL1Unique];
    return bits;
  endfunction

  function automatic set_words_t apply_write(set_words_t words, set_t set, column_write_t write);
    word_t bits;
    bits = field_bits(write.mask);
    for (int unsigned way = 0; way < CFG.WAYS; way++) begin
      if (write.valid && (write.set == set) && (write.way == tst_pkg::way_idx_t'(way))) begin
        words[way] = (words[way] & ~bits) | (write.word & bits);
      end
    end
    return words;
  endfunction

  function automatic tag_way_t to_way(word_t word, set_t set);
    tag_way_t way;
    way.addr = {word[WordBits-1:StateBits], set};
    way.state.tokens = word[FieldTokens+:tst_pkg::TokenBits];
    way.state.prio = word[FieldPrio];
    way.state.dirty = word[FieldDirty];
    way.state.l1_present = word[FieldL1Present];
    way.state.l1_unique = word[FieldL1Unique];
    return way;
  endfunction

  // Reset walk
  logic [BankSetBits-1:0] walk_set_q;
  logic                   walk_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_set_q  <= '0;
      walk_done_q <= 1'b0;
    end else if (!walk_done_q) begin
      walk_set_q <= walk_set_q + 1'b1;
      if (walk_set_q == BankSetBits'(BankSets - 1)) begin
        walk_done_q <= 1'b1;
      end
    end
  end

  assign walk_done_o = walk_done_q;

  // Snoop writes, registered once, then written to both copies
  logic          [Rings-1:0] ring_active;
  column_write_t [Rings-1:0] snoop_write;
  column_write_t [Rings-1:0] snoop_write_q;
  column_write_t [Rings-1:0] snoop_write_2q;
  column_write_t [Banks-1:0] bank_snoop;

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      ring_active[ring] = ring < CFG.RING_COUNT;
      snoop_write[ring] = from_snoop(ring_active[ring] && walk_done_q, snoop_wr_i[ring]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_write_q  <= '0;
      snoop_write_2q <= '0;
    end else begin
      snoop_write_q  <= snoop_write;
      snoop_write_2q <= snoop_write_q;
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bank_snoop[bank] = '0;
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        if (snoop_write_q[ring].valid && (snoop_write_q[ring].set[0] == bank[0])) begin
          bank_snoop[bank] = snoop_write_q[ring];
        end
      end
    end
  end

  // Core-side writes, round robin among the three writers. A writer's ready
  // does not depend on its own valid, because the MSHR file raises its write
  // only in a cycle where both it and the paired outbound push are taken.
  logic          [  Banks-1:0] queue_full;
  column_write_t [Writers-1:0] request;
  logic          [Writers-1:0] writable;
  logic          [Writers-1:0] eligible;
  logic          [Writers-1:0] ready;
  logic          [Writers-1:0] grant;
  logic          [        1:0] winner;
  logic          [        1:0] upd_next_q;
  column_write_t               accepted;
  tag_update_t                 accepted_update;

  always_comb begin
    for (int unsigned writer = 0; writer < Writers; writer++) begin
      logic bank;
      logic clash;
      bank = upd_i[writer].addr[0];
      clash = bank_snoop[bank].valid && (bank_snoop[bank].way == upd_i[writer].way) &&
          (upd_i[writer].mask.tokens || upd_i[writer].mask.prio);
      writable[writer] = walk_done_q && !queue_full[bank] && !clash;
    end
  end

  assign eligible = upd_valid_i & writable;

  // Turn of each writer, counted from the round-robin pointer
  function automatic logic [1:0] turn_of(logic [1:0] next, logic [1:0] writer);
    return (writer >= next) ? writer - next : writer + 2'(Writers) - next;
  endfunction

  // A writer is ready when no eligible writer comes before it in turn
  always_comb begin
    for (int unsigned writer = 0; writer < Writers; writer++) begin
      ready[writer] = writable[writer];
      for (int unsigned other = 0; other < Writers; other++) begin
        if ((other != writer) && eligible[other] &&
            (turn_of(upd_next_q, 2'(other)) < turn_of(upd_next_q, 2'(writer)))) begin
          ready[writer] = 1'b0;
        end
      end
    end
  end

  assign grant = eligible & ready;

  always_comb begin
    winner = '0;
    for (int unsigned writer = 0; writer < Writers; writer++) begin
      request[writer] = from_update(upd_valid_i[writer], upd_i[writer]);
      if (grant[writer]) begin
        winner = 2'(writer);
      end
    end

    // One-hot select by the grant
    accepted = '0;
    accepted_update = '0;
    for (int unsigned writer = 0; writer < Writers; writer++) begin
      if (grant[writer]) begin
        accepted = request[writer];
        accepted_update = upd_i[writer];
      end
    end
    accepted.valid = |grant;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_next_q <= '0;
    end else if (|grant) begin
      upd_next_q <= (winner == 2'(Writers - 1)) ? '0 : winner + 1'b1;
    end
  end

  assign upd_ready_o = ready;

  // Core lookups wait for snoop updates and core-side writes of their bank
  logic core_bank;
  logic core_read;
  logic core_read_q;
  set_t core_set_q;

  assign core_bank = core_rd_addr_i[0];
  assign core_rd_ready_o = walk_done_q && !bank_snoop[core_bank].valid &&
      !(accepted.valid && (accepted.set[0] == core_bank));
  assign core_read = core_rd_valid_i && core_rd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_read_q <= 1'b0;
      core_set_q  <= '0;
    end else begin
      core_read_q <= core_read;
      if (core_read) begin
        core_set_q <= core_rd_addr_i[SetBits-1:0];
      end
    end
  end

  // Snoop lookups, one per ring, each in its own bank
  logic [Rings-1:0] snoop_read;
  logic [Rings-1:0] snoop_read_q;
  set_t [Rings-1:0] snoop_set_q;
  logic [Banks-1:0] bank_read;
  logic [Banks-1:0][BankSetBits-1:0] bank_read_set;

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      snoop_read[ring] = snoop_rd_i[ring].valid && ring_active[ring] && walk_done_q;
    end
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bank_read[bank] = 1'b0;
      bank_read_set[bank] = '0;
      for (int ring = Rings - 1; ring >= 0; ring--) begin
        if (snoop_read[ring] && (snoop_rd_i[ring].addr[0] == bank[0])) begin
          bank_read[bank] = 1'b1;
          bank_read_set[bank] = snoop_rd_i[ring].addr[SetBits-1:1];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_read_q <= '0;
      snoop_set_q  <= '0;
    end else begin
      snoop_read_q <= snoop_read;
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        if (snoop_read[ring]) begin
          snoop_set_q[ring] <= snoop_rd_i[ring].addr[SetBits-1:0];
        end
      end
    end
  end

  // Banks of both copies and the core-to-snoop queues
  set_words_t    [Banks-1:0]                 core_words;
  set_words_t    [Banks-1:0]                 snoop_words;
  logic          [Banks-1:0]                 drain_valid;
  tag_update_t   [Banks-1:0]                 drain;
  column_write_t [Banks-1:0]                 drain_write;
  column_write_t [Banks-1:0]                 drained_q;
  logic          [Banks-1:0][QueueDepth-1:0] queued_valid;
  tag_update_t   [Banks-1:0][QueueDepth-1:0] queued;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic push;

    assign push = accepted.valid && (accepted.set[0] == 1'(bank));
    assign drain_write[bank] = from_update(drain_valid[bank], drain[bank]);

    tst_tag_bank #(
      .CFG      (CFG),
      .SnoopCopy(1'b0)
    ) u_core_copy (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (!walk_done_q),
      .clear_set_i(walk_set_q),
      .rd_valid_i (core_read && (core_bank == 1'(bank))),
      .rd_set_i   (core_rd_addr_i[SetBits-1:1]),
      .rd_word_o  (core_words[bank]),
      .wr_valid_i ({push, bank_snoop[bank].valid}),
      .wr_set_i   ({accepted.set[SetBits-1:1], bank_snoop[bank].set[SetBits-1:1]}),
      .wr_way_i   ({accepted.way, bank_snoop[bank].way}),
      .wr_mask_i  ({accepted.mask, bank_snoop[bank].mask}),
      .wr_word_i  ({accepted.word, bank_snoop[bank].word})
    );

    tst_tag_bank #(
      .CFG      (CFG),
      .SnoopCopy(1'b1)
    ) u_snoop_copy (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (!walk_done_q),
      .clear_set_i(walk_set_q),
      .rd_valid_i (bank_read[bank]),
      .rd_set_i   (bank_read_set[bank]),
      .rd_word_o  (snoop_words[bank]),
      .wr_valid_i ({drain_write[bank].valid, bank_snoop[bank].valid}),
      .wr_set_i   ({drain_write[bank].set[SetBits-1:1], bank_snoop[bank].set[SetBits-1:1]}),
      .wr_way_i   ({drain_write[bank].way, bank_snoop[bank].way}),
      .wr_mask_i  ({drain_write[bank].mask, bank_snoop[bank].mask}),
      .wr_word_i  ({drain_write[bank].word, bank_snoop[bank].word})
    );

    tst_tag_update_queue #(
      .CFG         (CFG),
      .DEPTH       (QueueDepth),
      .tag_update_t(tag_update_t)
    ) u_to_snoop (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (push),
      .push_entry_i  (accepted_update),
      .full_o        (queue_full[bank]),
      .snoop_valid_i (bank_snoop[bank].valid),
      .snoop_set_i   (bank_snoop[bank].set),
      .snoop_way_i   (bank_snoop[bank].way),
      .drain_enable_i(walk_done_q),
      .drain_valid_o (drain_valid[bank]),
      .drain_o       (drain[bank]),
      .entry_valid_o (queued_valid[bank]),
      .entry_o       (queued[bank])
    );
  end

  // A drained write lands at the edge, too late for a read issued in its cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= '0;
    end else begin
      drained_q <= drain_write;
    end
  end

  // Core result, merged with the snoop write of the read cycle
  always_comb begin
    set_words_t words;
    words = core_words[core_set_q[0]];
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      words = apply_write(words, core_set_q, snoop_write_q[ring]);
    end
    for (int unsigned way = 0; way < CFG.WAYS; way++) begin
      core_rd_ways_o[way] = to_way(words[way], core_set_q);
    end
  end

  // Snoop results, merged oldest first: writes that landed as the RAM was read,
  // queued core-side writes, then the last snoop write. This cycle's core-side
  // write is left out on purpose: every writer holds a line that is in snoop
  // stage 0 or 1, so it cannot name the line looked up, and merging it would
  // close a combinational loop through the writers' push handshakes.
  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      set_words_t words;
      set_t set;
      logic bank;
      set   = snoop_set_q[ring];
      bank  = set[0];
      words = snoop_words[bank];
      for (int unsigned other = 0; other < Rings; other++) begin
        words = apply_write(words, set, snoop_write_2q[other]);
      end
      words = apply_write(words, set, drained_q[bank]);
      for (int unsigned index = 0; index < QueueDepth; index++) begin
        words =
            apply_write(words, set, from_update(queued_valid[bank][index], queued[bank][index]));
      end
      for (int unsigned other = 0; other < Rings; other++) begin
        words = apply_write(words, set, snoop_write_q[other]);
      end
      for (int unsigned way = 0; way < CFG.WAYS; way++) begin
        snoop_rd_ways_o[ring][way] = ring_active[ring] ? to_way(words[way], set) : '0;
      end
    end
  end

  // Pseudo-LRU bits
  logic [CFG.SETS-1:0][CFG.WAYS-1:0] mru_q;
  logic [CFG.WAYS-1:0] mru_way;
  logic [CFG.WAYS-1:0] mru_row;
  set_t mru_set;

  always_comb begin
    mru_set = set_of(mru_addr_i);
    mru_way = '0;
    mru_way[mru_way_i] = 1'b1;
    mru_row = mru_q[mru_set] | mru_way;
    if (&mru_row) begin
      mru_row = mru_way;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mru_q <= '0;
    end else if (mru_valid_i && walk_done_q) begin
      mru_q[mru_set] <= mru_row;
    end
  end

  assign core_rd_mru_o = mru_q[core_set_q];

`ifndef SYNTHESIS
  // Build options
  if ((CFG.SETS < 4) || ((CFG.SETS & (CFG.SETS - 1)) != 0)) begin : g_bad_sets
    $error("tst_tag_array: SETS must be a power of two of at least 4");
  end
  if ((CFG.WAYS < 2) || (CFG.WAYS > 2 ** tst_pkg::WayBits)) begin : g_bad_ways
    $error("tst_tag_array: WAYS must be 2 to %0d", 2 ** tst_pkg::WayBits);
  end
  if ((CFG.RING_COUNT < 1) || (CFG.RING_COUNT > Rings)) begin : g_bad_rings
    $error("tst_tag_array: RING_COUNT must be 1 or 2");
  end

  // Handshakes
  for (genvar writer = 0; writer < Writers; writer++) begin : g_writer_check
    a_upd_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      upd_valid_i[writer] && !upd_ready_o[writer] |=> upd_valid_i[writer] && $stable(
        upd_i[writer]
    ))
    else $error("tst_tag_array: writer %0d dropped or changed a pending update", writer);

    a_upd_way :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      upd_valid_i[writer] |-> 32'(upd_i[writer].way) < CFG.WAYS)
    else $error("tst_tag_array: writer %0d way out of range", writer);
  end

  a_core_read_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_rd_valid_i && !core_rd_ready_o |=> core_rd_valid_i && $stable(
      core_rd_addr_i
  ))
  else $error("tst_tag_array: core read dropped or changed while waiting");

  // Nothing is served before the walk ends
  a_walk_done_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_done_q |=> walk_done_q)
  else $error("tst_tag_array: walk done fell");

  a_mru_after_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mru_valid_i |-> walk_done_q)
  else $error("tst_tag_array: pseudo-LRU update during the walk");

  a_mru_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mru_valid_i |-> 32'(mru_way_i) < CFG.WAYS)
  else $error("tst_tag_array: pseudo-LRU way out of range");

  for (genvar ring = 0; ring < Rings; ring++) begin : g_ring_check
    if (ring < CFG.RING_COUNT) begin : g_active
      a_snoop_read_after_walk :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        snoop_rd_i[ring].valid |-> walk_done_q)
      else $error("tst_tag_array: ring %0d snoop read during the walk", ring);

      a_snoop_write_after_walk :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        snoop_wr_i[ring].valid |-> walk_done_q)
      else $error("tst_tag_array: ring %0d snoop write during the walk", ring);

      a_snoop_write_way :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        snoop_wr_i[ring].valid |-> 32'(snoop_wr_i[ring].way) < CFG.WAYS)
      else $error("tst_tag_array: ring %0d snoop write way out of range", ring);

      if (CFG.RING_COUNT == 2) begin : g_own_bank
        a_read_in_ring_bank :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          snoop_rd_i[ring].valid |-> snoop_rd_i[ring].addr[0] == 1'(ring))
        else $error("tst_tag_array: ring %0d read a line of the other ring", ring);

        a_write_in_ring_bank :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          snoop_wr_i[ring].valid |-> snoop_wr_i[ring].addr[0] == 1'(ring))
        else $error("tst_tag_array: ring %0d wrote a line of the other ring", ring);
      end
    end

    // Both copies agree on a set read in the same cycle, but for that cycle's core-side write
    a_copies_agree :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_read_q && snoop_read_q[ring] && (core_set_q == snoop_set_q[ring]) &&
      !(accepted.valid && (accepted.set == core_set_q))
      |-> core_rd_ways_o == snoop_rd_ways_o[ring])
    else $error("tst_tag_array: copies disagree on set %0d", core_set_q);
  end

  a_one_snoop_write_per_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(snoop_write_q[0].valid && snoop_write_q[1].valid &&
      (snoop_write_q[0].set[0] == snoop_write_q[1].set[0])))
  else $error("tst_tag_array: two snoop writes in one bank");

  a_one_snoop_read_per_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(snoop_read[0] && snoop_read[1] && (snoop_rd_i[0].addr[0] == snoop_rd_i[1].addr[0])))
  else $error("tst_tag_array: two snoop reads in one bank");

  a_one_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant))
  else $error("tst_tag_array: more than one core-side write accepted");
`endif

endmodule
