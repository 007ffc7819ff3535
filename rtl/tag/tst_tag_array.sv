// Tag and state arrays. Each ring bank holds a core copy and a snoop copy with
// separate read ports and the same writes, so core and snoop lookups never
// wait for each other or for writes. Core-side writes are registered per writer
// and then written in age order, snoop writes are registered once and always
// take the token fields' write port. Every read result is merged with the
// writes that had not landed when the RAM was read.
module tst_tag_array #(
  parameter tst_pkg::tst_cfg_t CFG               = tst_pkg::TstCfgDefault,
  parameter type               tag_way_t         = tst_pkg::tag_way_t,
  parameter type               tag_update_t      = tst_pkg::tag_update_t,
  parameter type               busy_line_t       = tst_pkg::busy_line_t,
  parameter type               snoop_tag_write_t = tst_pkg::snoop_tag_write_t,
  parameter type               tag_fill_t        = tst_pkg::tag_fill_t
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
  input  logic                [                  2:0]               upd_stale_i,
  output logic                [                  2:0]               upd_ready_o,
  output tag_fill_t                                                 fill_o,
  input  busy_line_t          [tst_pkg::MaxRings-1:0]               snoop_rd_i,
  output tag_way_t            [tst_pkg::MaxRings-1:0][CFG.WAYS-1:0] snoop_rd_ways_o,
  input  snoop_tag_write_t    [tst_pkg::MaxRings-1:0]               snoop_wr_i
);

  localparam int unsigned Rings = tst_pkg::MaxRings;
  localparam int unsigned Banks = 2;
  localparam int unsigned Writers = 3;
  localparam int unsigned SetBits = tst_pkg::cfg_set_bits(CFG);
  localparam int unsigned BankSetBits = SetBits - 1;
  localparam int unsigned BankSets = CFG.SETS / Banks;
  localparam int unsigned TagBits = tst_pkg::cfg_tag_bits(CFG);
  localparam int unsigned StateBits = $bits(tst_pkg::line_state_t);
  localparam int unsigned WordBits = TagBits + StateBits;
  localparam int unsigned SetWordBits = CFG.WAYS * WordBits;
  localparam int unsigned Fields = $bits(tst_pkg::tag_mask_t);
  localparam int unsigned Pending = Writers + 3;

  // Field positions in a line word and in a field mask
  localparam int unsigned FieldL1Unique = 0;
  localparam int unsigned FieldL1Present = 1;
  localparam int unsigned FieldDirty = 2;
  localparam int unsigned FieldPrio = 3;
  localparam int unsigned FieldTokens = 4;
  localparam int unsigned FieldTag = 5;

  typedef logic [SetBits-1:0] set_t;
  typedef logic [WordBits-1:0] word_t;
  typedef logic [SetWordBits-1:0] set_word_t;
  typedef logic [Fields-1:0] field_mask_t;
  typedef logic [Writers-1:0] writer_mask_t;

  typedef struct packed {
    logic              valid;
    set_t              set;
    tst_pkg::way_idx_t way;
    field_mask_t       mask;
    word_t             word;
  } column_write_t;

  localparam field_mask_t TokenFields = field_mask_t'((1 << FieldTokens) | (1 << FieldPrio));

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
    write.mask = TokenFields;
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

  // A write's bits in the word of its whole set; these helpers read part of a write
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_word_t set_mask(column_write_t write, field_mask_t fields);
    set_word_t mask;
    mask = '0;
    for (int unsigned way = 0; way < CFG.WAYS; way++) begin
      if (write.valid && (write.way == tst_pkg::way_idx_t'(way))) begin
        mask[way*WordBits+:WordBits] = field_bits(write.mask & fields);
      end
    end
    return mask;
  endfunction

  function automatic set_word_t set_words(column_write_t write);
    return {CFG.WAYS{write.word}};
  endfunction

  function automatic logic same_line(column_write_t first, column_write_t second);
    return (first.set == second.set) && (first.way == second.way);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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

  // Pending writes of a set, oldest first, laid over the RAM word. The merged
  // bits come from flops alone, so the RAM data passes one and-or level.
  function automatic set_word_t merge(set_word_t ram, set_t set,
                                      column_write_t [Pending-1:0] pending);
    set_word_t covered;
    set_word_t value;
    covered = '0;
    value   = '0;
    for (int unsigned index = 0; index < Pending; index++) begin
      if (pending[index].valid && (pending[index].set == set)) begin
        set_word_t bits;
        bits = set_mask(pending[index], '1);
        value = (value & ~bits) | (set_words(pending[index]) & bits);
        covered = covered | bits;
      end
    end
    return (ram & ~covered) | value;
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
  column_write_t [Banks-1:0] bank_snoop;

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      ring_active[ring] = ring < CFG.RING_COUNT;
      snoop_write[ring] = from_snoop(ring_active[ring] && walk_done_q, snoop_wr_i[ring]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_write_q <= '0;
    end else begin
      snoop_write_q <= snoop_write;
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

  // Core-side writes wait one cycle in a register per writer, so the choice of
  // the write below is made from flops, and ready does not depend on valid,
  // because the MSHR file raises its write only in a cycle where it is taken.
  // A snoop write is newer than every request already registered and
  // supersedes their token fields.
  column_write_t [Writers-1:0] request_q;
  column_write_t [Writers-1:0] kept;
  writer_mask_t  [Writers-1:0] older_q;
  writer_mask_t  [Writers-1:0] older_d;
  writer_mask_t  [Writers-1:0] same;
  logic          [Writers-1:0] has_tokens;
  logic          [Writers-1:0] eligible;
  logic          [Writers-1:0] grant;
  logic          [Writers-1:0] take;
  logic          [Writers-1:0] stays;
  column_write_t [Writers-1:0] newest;
  column_write_t [  Banks-1:0] granted;

  always_comb begin
    for (int unsigned writer = 0; writer < Writers; writer++) begin
      logic bank;
      bank = request_q[writer].set[0];
      kept[writer] = request_q[writer];
      if (bank_snoop[bank].valid && same_line(request_q[writer], bank_snoop[bank])) begin
        kept[writer].mask = request_q[writer].mask & ~TokenFields;
      end
      has_tokens[writer] = (kept[writer].mask & TokenFields) != '0;
      eligible[writer]   = kept[writer].valid && !(has_tokens[writer] && bank_snoop[bank].valid);
    end
    for (int unsigned writer = 0; writer < Writers; writer++) begin
      for (int unsigned other = 0; other < Writers; other++) begin
        same[writer][other] = (other != writer) && request_q[other].valid &&
            same_line(request_q[writer], request_q[other]);
      end
    end
  end

  // Oldest eligible request of each bank; a younger one may pass an older one
  // that waits for the token port only when they name different lines
  always_comb begin
    for (int unsigned writer = 0; writer < Writers; writer++) begin
      grant[writer] = eligible[writer];
      for (int unsigned other = 0; other < Writers; other++) begin
        if ((other != writer) && request_q[other].valid && older_q[other][writer] &&
            ((eligible[other] && (request_q[other].set[0] == request_q[writer].set[0])) ||
             same[writer][other])) begin
          grant[writer] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned writer = 0; writer < Writers; writer++) begin
      upd_ready_o[writer] = walk_done_q && (!request_q[writer].valid || grant[writer]);
      take[writer] = upd_valid_i[writer] && upd_ready_o[writer];
      stays[writer] = request_q[writer].valid && !grant[writer];
    end
  end

  // Fills taken, shown to every unit that holds an L1-bit write. A write of
  // L1 bits taken one cycle after a fill of its way with another line is
  // dropped here, because its writer saw that fill too late.
  logic         [Writers-1:0] is_fill;
  logic         [Writers-1:0] l1_only;
  logic         [Writers-1:0] dropped;
  tag_fill_t                  fill_d;
  tag_fill_t                  fill_q;

  always_comb begin
    fill_d = '0;
    for (int unsigned writer = 0; writer < Writers; writer++) begin
      is_fill[writer] = upd_i[writer].mask.tag;
      l1_only[writer] = !upd_i[writer].mask.tag &&
          (upd_i[writer].mask.l1_present || upd_i[writer].mask.l1_unique);
      dropped[writer] = l1_only[writer] && (upd_stale_i[writer] || (fill_q.valid &&
          (fill_q.way == upd_i[writer].way) && (set_of(fill_q.addr) == set_of(upd_i[writer].addr)) &&
          (fill_q.addr != upd_i[writer].addr)));
      if (take[writer] && is_fill[writer]) begin
        fill_d.valid = 1'b1;
        fill_d.addr  = upd_i[writer].addr;
        fill_d.way   = upd_i[writer].way;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else begin
      fill_q <= fill_d;
    end
  end

  assign fill_o = fill_q;

  // Requests taken in one cycle are ordered by writer index
  always_comb begin
    for (int unsigned writer = 0; writer < Writers; writer++) begin
      for (int unsigned other = 0; other < Writers; other++) begin
        if (other == writer) begin
          older_d[writer][other] = 1'b0;
        end else if (take[writer] && take[other]) begin
          older_d[writer][other] = writer < other;
        end else if (take[other]) begin
          older_d[writer][other] = stays[writer];
        end else if (take[writer]) begin
          older_d[writer][other] = 1'b0;
        end else begin
          older_d[writer][other] = older_q[writer][other];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
      older_q   <= '0;
    end else begin
      older_q <= older_d;
      for (int unsigned writer = 0; writer < Writers; writer++) begin
        if (take[writer]) begin
          request_q[writer] <= from_update(!dropped[writer], upd_i[writer]);
        end else if (stays[writer]) begin
          request_q[writer] <= kept[writer];
        end else begin
          request_q[writer].valid <= 1'b0;
        end
      end
    end
  end

  // Fields of a request that a newer request of the same line writes again
  always_comb begin
    for (int unsigned writer = 0; writer < Writers; writer++) begin
      field_mask_t later;
      later = '0;
      for (int unsigned other = 0; other < Writers; other++) begin
        if (same[writer][other] && older_q[writer][other]) begin
          later = later | kept[other].mask;
        end
      end
      newest[writer] = kept[writer];
      newest[writer].mask = kept[writer].mask & ~later;
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      granted[bank] = '0;
      for (int unsigned writer = 0; writer < Writers; writer++) begin
        if (grant[writer] && (request_q[writer].set[0] == bank[0])) begin
          granted[bank] = kept[writer];
        end
      end
    end
  end

  // Core lookups, never held once the walk is done
  logic core_read;
  logic core_read_q;
  set_t core_set_q;

  assign core_rd_ready_o = walk_done_q;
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

  // Banks. The granted request writes its line fields, and its token fields
  // when no snoop write holds the token port.
  set_word_t     [Banks-1:0]              core_words;
  set_word_t     [Banks-1:0]              snoop_words;
  column_write_t [Banks-1:0]              token_write;
  column_write_t [Banks-1:0]              landed_core_q;
  column_write_t [Banks-1:0]              landed_snoop_q;
  column_write_t [Banks-1:0][Pending-1:0] pending;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assign token_write[bank] = bank_snoop[bank].valid ? bank_snoop[bank] : granted[bank];

    tst_tag_bank #(
      .CFG(CFG)
    ) u_bank (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (!walk_done_q),
      .clear_set_i     (walk_set_q),
      .core_rd_valid_i (core_read && (core_rd_addr_i[0] == 1'(bank))),
      .core_rd_set_i   (core_rd_addr_i[SetBits-1:1]),
      .core_rd_words_o (core_words[bank]),
      .snoop_rd_valid_i(bank_read[bank]),
      .snoop_rd_set_i  (bank_read_set[bank]),
      .snoop_rd_words_o(snoop_words[bank]),
      .line_wr_valid_i (granted[bank].valid && ((granted[bank].mask & ~TokenFields) != '0)),
      .line_wr_set_i   (granted[bank].set[SetBits-1:1]),
      .line_wr_mask_i  (set_mask(granted[bank], ~TokenFields)),
      .line_wr_words_i (set_words(granted[bank])),
      .token_wr_valid_i(token_write[bank].valid && ((token_write[bank].mask & TokenFields) != '0)),
      .token_wr_set_i  (token_write[bank].set[SetBits-1:1]),
      .token_wr_mask_i (set_mask(token_write[bank], TokenFields)),
      .token_wr_words_i(set_words(token_write[bank]))
    );

    // Writes a read of this cycle did not see: those landing now, the waiting
    // requests, then the registered snoop write, which is the newest
    always_comb begin
      pending[bank][0] = landed_core_q[bank];
      pending[bank][1] = landed_snoop_q[bank];
      for (int unsigned writer = 0; writer < Writers; writer++) begin
        pending[bank][2+writer] = newest[writer];
        pending[bank][2+writer].valid = newest[writer].valid && (newest[writer].set[0] == 1'(bank));
      end
      pending[bank][Pending-1] = bank_snoop[bank];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_core_q  <= '0;
      landed_snoop_q <= '0;
    end else begin
      landed_core_q  <= granted;
      landed_snoop_q <= bank_snoop;
    end
  end

  // Core result
  always_comb begin
    set_word_t words;
    words = merge(core_words[core_set_q[0]], core_set_q, pending[core_set_q[0]]);
    for (int unsigned way = 0; way < CFG.WAYS; way++) begin
      core_rd_ways_o[way] = to_way(words[way*WordBits+:WordBits], core_set_q);
    end
  end

  // Snoop results
  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      set_word_t words;
      set_t set;
      set   = snoop_set_q[ring];
      words = merge(snoop_words[set[0]], set, pending[set[0]]);
      for (int unsigned way = 0; way < CFG.WAYS; way++) begin
        snoop_rd_ways_o[ring][way] = ring_active[ring] ?
            to_way(words[way*WordBits+:WordBits], set) : '0;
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
  for (genvar writer = 0; writer < Writers; writer++) begin : g_writer_hold
    a_upd_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      upd_valid_i[writer] && !upd_ready_o[writer] |=> upd_valid_i[writer] && $stable(
        upd_i[writer]
    ))
    else $error("tst_tag_array: writer %0d dropped or changed a pending update", writer);
  end

  for (genvar writer = 0; writer < Writers; writer++) begin : g_writer_check
    a_upd_way :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      upd_valid_i[writer] |-> 32'(upd_i[writer].way) < CFG.WAYS)
    else $error("tst_tag_array: writer %0d way out of range", writer);

    a_token_port_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant[writer] && has_tokens[writer] |-> !bank_snoop[request_q[writer].set[0]].valid)
    else $error("tst_tag_array: writer %0d granted the token port of a snoop write", writer);

    // Two waiting requests are always ordered one way
    for (genvar other = writer + 1; other < Writers; other++) begin : g_order
      a_age_order :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        request_q[writer].valid && request_q[other].valid |->
        older_q[writer][other] != older_q[other][writer])
      else $error("tst_tag_array: writers %0d and %0d are not ordered", writer, other);
    end
  end

  a_one_grant_per_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      grant & {request_q[2].set[0], request_q[1].set[0], request_q[0].set[0]}
  ) && $onehot0(
      grant & ~{request_q[2].set[0], request_q[1].set[0], request_q[0].set[0]}
  ))
  else $error("tst_tag_array: two core-side writes granted in one bank");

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

    // Both copies take the same writes, so a set read in one cycle agrees
    a_copies_agree :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_read_q && snoop_read_q[ring] && (core_set_q == snoop_set_q[ring])
      |-> core_rd_ways_o == snoop_rd_ways_o[ring])
    else $error("tst_tag_array: copies disagree on set %0d", core_set_q);
  end

  a_one_snoop_write_per_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(snoop_write_q[0].valid && snoop_write_q[1].valid &&
      (snoop_write_q[0].set[0] == snoop_write_q[1].set[0])))
  else $error("tst_tag_array: two snoop writes in one bank");

  // Shadow of the tag each way holds, from the writes as they land
  logic [TagBits-1:0] shadow_tag_q[CFG.SETS][CFG.WAYS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < CFG.SETS; set++) begin
        for (int unsigned way = 0; way < CFG.WAYS; way++) begin
          shadow_tag_q[set][way] <= '0;
        end
      end
    end else begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (granted[bank].valid && granted[bank].mask[FieldTag]) begin
          shadow_tag_q[granted[bank].set][granted[bank].way] <=
            granted[bank].word[WordBits-1:StateBits];
        end
      end
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_check
    a_l1_write_on_own_line :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      granted[bank].valid && !granted[bank].mask[FieldTag] &&
      (granted[bank].mask[FieldL1Present] || granted[bank].mask[FieldL1Unique])
      |-> shadow_tag_q[granted[bank].set][granted[bank].way] ==
          granted[bank].word[WordBits-1:StateBits])
    else
      $error(
          "tst_tag_array: L1-bit write for tag %h lands on set %0d way %0d holding tag %h",
          $sampled(
              granted[bank].word[WordBits-1:StateBits]
          ),
          $sampled(
              granted[bank].set
          ),
          $sampled(
              granted[bank].way
          ),
          $sampled(
              shadow_tag_q[granted[bank].set][granted[bank].way]
          )
      );
  end

  a_one_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(take & is_fill))
  else $error("tst_tag_array: two tag writes taken in one cycle");

  a_stale_only_l1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |(upd_valid_i & upd_stale_i & ~l1_only) == 1'b0)
  else $error("tst_tag_array: a write other than an L1-bit write marked stale");

  a_one_snoop_read_per_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(snoop_read[0] && snoop_read[1] && (snoop_rd_i[0].addr[0] == snoop_rd_i[1].addr[0])))
  else $error("tst_tag_array: two snoop reads in one bank");
`endif

endmodule
