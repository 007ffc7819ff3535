// Data array with four banks, the victim buffer and the read return paths. The
// bank is set index bits [1:0], so in a two-ring build each ring's lines sit in
// two banks of their own and the two snoop reads never meet. Every access is
// arbitrated and issued in the cycle it is presented, the RAM answers in the
// next cycle and the data leaves from a register one cycle later. A victim
// capture reads its line the same way and writes it into the victim buffer.
// A snoop read of the line whose probe beat still waits for its write takes
// that beat instead of the RAM's half.
module tst_data_array #(
  parameter tst_pkg::tst_cfg_t CFG               = tst_pkg::TstCfgDefault,
  parameter type               data_snoop_read_t = tst_pkg::data_snoop_read_t,
  parameter type               data_line_ref_t   = tst_pkg::data_line_ref_t,
  parameter type               data_fill_t       = tst_pkg::data_fill_t,
  parameter type               data_beat_write_t = tst_pkg::data_beat_write_t,
  parameter type               victim_capture_t  = tst_pkg::victim_capture_t,
  parameter type               victim_event_t    = tst_pkg::victim_event_t
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  data_snoop_read_t    [tst_pkg::MaxRings-1:0] snoop_rd_i,
  output tst_pkg::line_data_t [tst_pkg::MaxRings-1:0] snoop_rd_data_o,
  input  logic                                        core_rd_valid_i,
  input  data_line_ref_t                              core_rd_i,
  output logic                                        core_rd_gnt_o,
  output tst_pkg::line_data_t                         core_rd_data_o,
  input  logic                                        fill_valid_i,
  input  data_fill_t                                  fill_i,
  output logic                                        fill_ready_o,
  input  logic                                        load_valid_i,
  input  data_line_ref_t                              load_i,
  output logic                                        load_ready_o,
  output logic                                        load_data_valid_o,
  output tst_pkg::line_data_t                         load_data_o,
  input  logic                                        beat_valid_i,
  input  data_beat_write_t                            beat_i,
  output logic                                        beat_ready_o,
  input  logic                                        forward_valid_i,
  input  data_beat_write_t                            forward_i,
  input  logic                                        capture_valid_i,
  input  victim_capture_t                             capture_i,
  output logic                                        capture_ready_o,
  output victim_event_t                               capture_done_o
);

  localparam int unsigned Rings = tst_pkg::MaxRings;
  localparam int unsigned Banks = 4;
  localparam int unsigned BankBits = 2;
  localparam int unsigned SetBits = tst_pkg::cfg_set_bits(CFG);
  localparam int unsigned WayRowBits = $clog2(CFG.WAYS);
  localparam int unsigned RowBits = SetBits - BankBits + WayRowBits;
  localparam int unsigned Requesters = 4;

  // Requester order of tst_data_bank
  localparam int unsigned ReqFill = 0;
  localparam int unsigned ReqBeat = 1;
  localparam int unsigned ReqCapture = 2;
  localparam int unsigned ReqLoad = 3;

  typedef logic [BankBits-1:0] bank_t;
  typedef logic [RowBits-1:0] row_t;

  // Only the set index of a line address reaches the data array
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of(tst_pkg::line_addr_t addr);
    return addr[BankBits-1:0];
  endfunction

  function automatic row_t row_of(tst_pkg::line_addr_t addr, tst_pkg::way_idx_t way);
    return {addr[SetBits-1:BankBits], way[WayRowBits-1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Ports open one cycle after reset, so nothing is accepted while in reset
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Requests by bank
  logic [Rings-1:0] ring_active;
  logic [Rings-1:0] snoop_array;
  logic [Rings-1:0] snoop_victim;
  logic [Requesters-1:0] req_valid;
  row_t [Requesters-1:0] req_row;
  bank_t [Requesters-1:0] req_bank;

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      ring_active[ring] = ring < CFG.RING_COUNT;
      snoop_array[ring] = snoop_rd_i[ring].valid && ring_active[ring] &&
          (snoop_rd_i[ring].src == tst_pkg::SRC_ARRAY);
      snoop_victim[ring] = snoop_rd_i[ring].valid && ring_active[ring] &&
          (snoop_rd_i[ring].src == tst_pkg::SRC_VICTIM);
    end

    req_valid[ReqFill] = fill_valid_i && active_q;
    req_row[ReqFill] = row_of(fill_i.addr, fill_i.way);
    req_bank[ReqFill] = bank_of(fill_i.addr);
    req_valid[ReqBeat] = beat_valid_i && active_q;
    req_row[ReqBeat] = row_of(beat_i.addr, beat_i.way);
    req_bank[ReqBeat] = bank_of(beat_i.addr);
    req_valid[ReqCapture] = capture_valid_i && active_q;
    req_row[ReqCapture] = row_of(capture_i.addr, capture_i.way);
    req_bank[ReqCapture] = bank_of(capture_i.addr);
    req_valid[ReqLoad] = load_valid_i && active_q;
    req_row[ReqLoad] = row_of(load_i.addr, load_i.way);
    req_bank[ReqLoad] = bank_of(load_i.addr);
  end

  // Banks
  logic                [Banks-1:0]                 core_gnt;
  logic                [Banks-1:0][Requesters-1:0] req_gnt;
  tst_pkg::line_data_t [Banks-1:0]                 bank_data;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic [     Rings-1:0] snoop_valid;
    row_t [     Rings-1:0] snoop_row;
    logic [Requesters-1:0] valid;

    always_comb begin
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        snoop_valid[ring] = snoop_array[ring] && (bank_of(snoop_rd_i[ring].addr) == bank_t'(bank));
        snoop_row[ring]   = row_of(snoop_rd_i[ring].addr, snoop_rd_i[ring].way);
      end
      for (int unsigned index = 0; index < Requesters; index++) begin
        valid[index] = req_valid[index] && (req_bank[index] == bank_t'(bank));
      end
    end

    tst_data_bank #(
      .CFG(CFG)
    ) u_bank (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .snoop_valid_i(snoop_valid),
      .snoop_row_i  (snoop_row),
      .core_valid_i (core_rd_valid_i && active_q && (bank_of(core_rd_i.addr) == bank_t'(bank))),
      .core_row_i   (row_of(core_rd_i.addr, core_rd_i.way)),
      .core_gnt_o   (core_gnt[bank]),
      .req_valid_i  (valid),
      .req_row_i    (req_row),
      .req_gnt_o    (req_gnt[bank]),
      .fill_data_i  (fill_i.data),
      .beat_half_i  (beat_i.beat),
      .beat_data_i  (beat_i.data),
      .rd_data_o    (bank_data[bank])
    );
  end

  always_comb begin
    core_rd_gnt_o   = |core_gnt;
    fill_ready_o    = 1'b0;
    beat_ready_o    = 1'b0;
    capture_ready_o = 1'b0;
    load_ready_o    = 1'b0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      fill_ready_o    = fill_ready_o || req_gnt[bank][ReqFill];
      beat_ready_o    = beat_ready_o || req_gnt[bank][ReqBeat];
      capture_ready_o = capture_ready_o || req_gnt[bank][ReqCapture];
      load_ready_o    = load_ready_o || req_gnt[bank][ReqLoad];
    end
  end

  // RAM cycle: remember who reads which bank
  logic                 [Rings-1:0] snoop_array_q;
  logic                 [Rings-1:0] snoop_victim_q;
  bank_t                [Rings-1:0] snoop_bank_q;
  logic                             core_q;
  bank_t                            core_bank_q;
  logic                             load_q;
  bank_t                            load_bank_q;
  logic                             capture_q;
  bank_t                            capture_bank_q;
  tst_pkg::victim_idx_t             capture_victim_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_array_q    <= '0;
      snoop_victim_q   <= '0;
      snoop_bank_q     <= '0;
      core_q           <= 1'b0;
      core_bank_q      <= '0;
      load_q           <= 1'b0;
      load_bank_q      <= '0;
      capture_q        <= 1'b0;
      capture_bank_q   <= '0;
      capture_victim_q <= '0;
    end else begin
      snoop_array_q  <= snoop_array;
      snoop_victim_q <= snoop_victim;
      for (int unsigned ring = 0; ring < Rings; ring++) begin
        snoop_bank_q[ring] <= bank_of(snoop_rd_i[ring].addr);
      end
      core_q           <= core_rd_gnt_o;
      core_bank_q      <= bank_of(core_rd_i.addr);
      load_q           <= load_ready_o;
      load_bank_q      <= bank_of(load_i.addr);
      capture_q        <= capture_ready_o;
      capture_bank_q   <= bank_of(capture_i.addr);
      capture_victim_q <= capture_i.victim;
    end
  end

  // Probe beat forward. A snoop read beats a write in its bank, so the waiting
  // beat cannot land in the cycle of the read and is laid over its result.
  logic                [Rings-1:0] forward_hit;
  logic                [Rings-1:0] forward_hit_q;
  logic                            forward_half_q;
  tst_pkg::beat_data_t             forward_data_q;

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      forward_hit[ring] = snoop_array[ring] && forward_valid_i &&
          (snoop_rd_i[ring].addr == forward_i.addr) && (snoop_rd_i[ring].way == forward_i.way);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_hit_q <= '0;
    end else begin
      forward_hit_q <= forward_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (forward_hit != '0) begin
      forward_half_q <= forward_i.beat;
      forward_data_q <= forward_i.data;
    end
  end

  // Victim buffer
  tst_pkg::line_data_t  [Rings-1:0] victim_data;
  tst_pkg::victim_idx_t [Rings-1:0] victim_read_idx;

  always_comb begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      victim_read_idx[ring] = snoop_rd_i[ring].victim;
    end
  end

  tst_data_victim_buffer #(
    .CFG(CFG)
  ) u_victims (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wr_valid_i(capture_q),
    .wr_idx_i  (capture_victim_q),
    .wr_data_i (bank_data[capture_bank_q]),
    .rd_valid_i(snoop_victim),
    .rd_idx_i  (victim_read_idx),
    .rd_data_o (victim_data)
  );

  // Output registers
  tst_pkg::line_data_t [Rings-1:0] snoop_data_q;
  tst_pkg::line_data_t             core_data_q;
  tst_pkg::line_data_t             load_data_q;
  logic                            load_data_valid_q;
  victim_event_t                   capture_done_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned ring = 0; ring < Rings; ring++) begin
      if (snoop_victim_q[ring]) begin
        snoop_data_q[ring] <= victim_data[ring];
      end else if (snoop_array_q[ring]) begin
        snoop_data_q[ring] <= bank_data[snoop_bank_q[ring]];
        for (int unsigned half = 0; half < tst_pkg::BeatsPerLine; half++) begin
          if (forward_hit_q[ring] && (forward_half_q == 1'(half))) begin
            snoop_data_q[ring][half*tst_pkg::BeatBits+:tst_pkg::BeatBits] <= forward_data_q;
          end
        end
      end
    end
    if (core_q) begin
      core_data_q <= bank_data[core_bank_q];
    end
    if (load_q) begin
      load_data_q <= bank_data[load_bank_q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_data_valid_q <= 1'b0;
      capture_done_q    <= '0;
    end else begin
      load_data_valid_q    <= load_q;
      capture_done_q.valid <= capture_q;
      capture_done_q.idx   <= capture_victim_q;
    end
  end

  assign snoop_rd_data_o   = snoop_data_q;
  assign core_rd_data_o    = core_data_q;
  assign load_data_o       = load_data_q;
  assign load_data_valid_o = load_data_valid_q;
  assign capture_done_o    = capture_done_q;

`ifndef SYNTHESIS
  // Build options
  if (tst_pkg::DataReadLatency != 2) begin : g_bad_latency
    $error("tst_data_array: the pipeline gives a read latency of 2");
  end
  if ((CFG.SETS < 8) || ((CFG.SETS & (CFG.SETS - 1)) != 0)) begin : g_bad_sets
    $error("tst_data_array: SETS must be a power of two of at least 8");
  end
  if ((CFG.WAYS < 2) || ((CFG.WAYS & (CFG.WAYS - 1)) != 0)) begin : g_bad_ways
    $error("tst_data_array: WAYS must be a power of two");
  end

  // Handshakes
  a_fill_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_valid_i && !fill_ready_o |=> fill_valid_i && $stable(
      fill_i
  ))
  else $error("tst_data_array: fill dropped or changed while waiting");

  a_beat_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i && !beat_ready_o |=> beat_valid_i && $stable(
      beat_i
  ))
  else $error("tst_data_array: beat write dropped or changed while waiting");

  a_capture_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    capture_valid_i && !capture_ready_o |=> capture_valid_i && $stable(
      capture_i
  ))
  else $error("tst_data_array: capture dropped or changed while waiting");

  a_load_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_valid_i && !load_ready_o |=> load_valid_i && $stable(
      load_i
  ))
  else $error("tst_data_array: load dropped or changed while waiting");

  // A snoop read is never refused, so no two may meet in one bank
  a_snoop_banks_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(snoop_array[0] && snoop_array[1] &&
      (bank_of(
      snoop_rd_i[0].addr
  ) == bank_of(
      snoop_rd_i[1].addr
  ))))
  else $error("tst_data_array: two snoop reads in one bank");

  for (genvar ring = 0; ring < Rings; ring++) begin : g_ring_check
    if ((ring < CFG.RING_COUNT) && (CFG.RING_COUNT == 2)) begin : g_own_banks
      a_snoop_in_ring_banks :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        snoop_array[ring] |-> snoop_rd_i[ring].addr[0] == 1'(ring))
      else $error("tst_data_array: ring %0d read a line of the other ring", ring);
    end
  end

  a_one_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(forward_hit))
  else $error("tst_data_array: two snoop reads took the probe beat");

  a_forward_not_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (forward_hit != '0) |-> !beat_ready_o ||
    !beat_valid_i || (beat_i.addr != forward_i.addr) || (beat_i.way != forward_i.way) ||
    (beat_i.beat != forward_i.beat))
  else $error("tst_data_array: probe beat written in the cycle of its forward");

  a_one_bank_per_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      core_gnt
  ) && $onehot0(
      {req_gnt[3][ReqFill], req_gnt[2][ReqFill], req_gnt[1][ReqFill], req_gnt[0][ReqFill]}
  ) && $onehot0(
      {req_gnt[3][ReqLoad], req_gnt[2][ReqLoad], req_gnt[1][ReqLoad], req_gnt[0][ReqLoad]}
  ))
  else $error("tst_data_array: one port granted by two banks");

  a_nothing_in_reset :
  assert property (@(posedge clk_i) !active_q |-> !core_rd_gnt_o && !fill_ready_o &&
    !beat_ready_o && !capture_ready_o && !load_ready_o)
  else $error("tst_data_array: transfer accepted before the ports opened");
`endif

endmodule
