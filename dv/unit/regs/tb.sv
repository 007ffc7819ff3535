// Register block testbench, checked against a model of the register map
module tb;

  import tst_pkg::*;

  localparam int unsigned Reporters = 7;
  localparam int unsigned Counters = 7;
  localparam int unsigned Duts = 3;
  localparam int unsigned WatchdogCycles = 200_000;

  localparam tst_cfg_t CfgOneRing = '{
      NUM_STOPS: 16,
      MEM_STOP_ID: {4'd15, 4'd7},
      RING_COUNT: 1,
      EXCLUSIVE_GRANT: 1'b0,
      SETS: 512,
      WAYS: 8,
      MSHRS: 16,
      MERGES: 4,
      VICTIMS: 8,
      RETURN_ENTRIES: 2,
      RSP_QUEUE_DEPTH: 312
  };

  localparam tst_cfg_t DutCfg[Duts] = '{TstCfgDefault, CfgOneRing, TstCfgSmall};

  // Register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegConfig = 12'h004;
  localparam logic [11:0] RegStopId = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegErrStatus = 12'h010;
  localparam logic [11:0] RegErrMask = 12'h014;
  localparam logic [11:0] RegErrCapture = 12'h018;
  localparam logic [11:0] RegErrAddrLo = 12'h01C;
  localparam logic [11:0] RegErrAddrHi = 12'h020;
  localparam logic [11:0] RegCounterClear = 12'h03C;
  localparam logic [11:0] RegCounter0 = 12'h040;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Stimulus
  stop_id_t stop_id;
  logic walk_done;
  error_event_t [Reporters-1:0] errors;
  event_pulses_t [Reporters-1:0] events;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;

  logic [31:0] prdata[Duts];
  logic pready[Duts];
  logic pslverr[Duts];
  logic irq[Duts];

  for (genvar d = 0; d < Duts; d++) begin : g_dut
    tst_l2c_regs #(
      .CFG      (DutCfg[d]),
      .REPORTERS(Reporters)
    ) u_regs (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .stop_id_i    (stop_id),
      .walk_done_i  (walk_done),
      .errors_i     (errors),
      .events_i     (events),
      .apb_psel_i   (psel),
      .apb_penable_i(penable),
      .apb_pwrite_i (pwrite),
      .apb_paddr_i  (paddr),
      .apb_pwdata_i (pwdata),
      .apb_prdata_o (prdata[d]),
      .apb_pready_o (pready[d]),
      .apb_pslverr_o(pslverr[d]),
      .irq_o        (irq[d])
    );
  end

  // One more block behind the agent's reset synchronizer, as at the top. Its
  // own select keeps the accesses it holds in reset away from the other blocks.
  logic synced_psel;
  logic synced_rst_n;
  logic [31:0] synced_prdata;
  logic synced_pready;
  logic synced_pslverr;
  logic synced_irq;

  tst_sync_reset u_sync_reset (
    .clk_i (clk),
    .rst_ni(rst_n),
    .rst_no(synced_rst_n)
  );

  tst_l2c_regs #(
    .CFG      (TstCfgDefault),
    .REPORTERS(Reporters)
  ) u_synced_regs (
    .clk_i        (clk),
    .rst_ni       (synced_rst_n),
    .stop_id_i    (stop_id),
    .walk_done_i  (walk_done),
    .errors_i     (errors),
    .events_i     (events),
    .apb_psel_i   (psel || synced_psel),
    .apb_penable_i(penable),
    .apb_pwrite_i (pwrite),
    .apb_paddr_i  (paddr),
    .apb_pwdata_i (pwdata),
    .apb_prdata_o (synced_prdata),
    .apb_pready_o (synced_pready),
    .apb_pslverr_o(synced_pslverr),
    .irq_o        (synced_irq)
  );

  // Reference model
  logic [ErrorKinds-1:0] m_status;
  logic [ErrorKinds-1:0] m_mask;
  logic m_capture_valid;
  logic [3:0] m_capture_kind;
  line_addr_t m_capture_addr;
  logic [31:0] m_counter[Counters];
  logic [31:0] m_pending[Counters];

  function automatic logic [31:0] config_word(tst_cfg_t cfg);
    logic [31:0] word = '0;
    word[4:0]   = 5'(cfg.NUM_STOPS);
    word[5]     = cfg.RING_COUNT == 2;
    word[6]     = cfg.EXCLUSIVE_GRANT;
    word[11:8]  = cfg.MEM_STOP_ID[0];
    word[15:12] = cfg.MEM_STOP_ID[1];
    word[19:16] = 4'($clog2(cfg.SETS));
    word[31:24] = 8'(cfg.MSHRS);
    return word;
  endfunction

  function automatic void model_reset();
    m_status        = '0;
    m_mask          = '0;
    m_capture_valid = 1'b0;
    m_capture_kind  = '0;
    m_capture_addr  = '0;
    foreach (m_counter[n]) m_counter[n] = '0;
    foreach (m_pending[n]) m_pending[n] = '0;
  endfunction

  // Read value and error response of an address, from the state before the edge
  function automatic void model_read(input int dut, input logic [11:0] addr,
                                     output logic [31:0] data, output logic err);
    data = '0;
    err  = 1'b0;
    case (addr)
      RegId:           data = 32'h7432_4C01;
      RegConfig:       data = config_word(DutCfg[dut]);
      RegStopId:       data = 32'(stop_id);
      RegStatus:       data = 32'(walk_done);
      RegErrStatus:    data = 32'(m_status);
      RegErrMask:      data = 32'(m_mask);
      RegErrCapture:   data = {m_capture_valid, 27'b0, m_capture_kind};
      RegErrAddrLo:    data = m_capture_addr[31:0];
      RegErrAddrHi:    data = 32'(m_capture_addr[33:32]);
      RegCounterClear: data = '0;
      default: begin
        if (32'(addr) >= 32'(RegCounter0) && 32'(addr) < 32'(RegCounter0) + 4 * Counters &&
            addr[1:0] == 2'b00) begin
          data = m_counter[(addr-RegCounter0)/4];
        end else begin
          err = 1'b1;
        end
      end
    endcase
  endfunction

  // One clock edge: APB write of the access phase, then new errors and events
  function automatic void model_step(input logic do_write, input logic [11:0] addr,
                                     input logic [31:0] data);
    logic [ErrorKinds-1:0] cleared = m_status;
    logic [Counters-1:0] pulses[Reporters];
    int first = -1;
    if (do_write && addr == RegErrStatus) cleared = m_status & ~data[ErrorKinds-1:0];
    if (do_write && addr == RegErrMask) m_mask = data[ErrorKinds-1:0];
    if (cleared == '0) begin
      m_capture_valid = 1'b0;
      m_capture_kind  = '0;
      m_capture_addr  = '0;
    end
    m_status = cleared;
    for (int i = 0; i < Reporters; i++) begin
      m_status = m_status | errors[i].kinds;
      if (errors[i].kinds != '0 && first < 0) first = i;
    end
    if (first >= 0 && !m_capture_valid) begin
      m_capture_valid = 1'b1;
      m_capture_addr  = errors[first].addr;
      for (int k = ErrorKinds - 1; k >= 0; k--) begin
        if (errors[first].kinds[k]) m_capture_kind = 4'(k);
      end
    end
    for (int i = 0; i < Reporters; i++) begin
      pulses[i] = {
        events[i].ret,
        events[i].collect,
        events[i].eviction,
        events[i].forward,
        events[i].snoop_response,
        events[i].miss,
        events[i].hit
      };
    end
    // A pulse counts at the edge after the next one, and a clear drops the
    // pulses of its own cycle
    for (int n = 0; n < Counters; n++) begin
      if (do_write && addr == RegCounterClear && data[n]) begin
        m_counter[n] = '0;
        m_pending[n] = '0;
      end else begin
        m_counter[n] += m_pending[n];
        m_pending[n] = '0;
        for (int i = 0; i < Reporters; i++) m_pending[n] += 32'(pulses[i][n]);
      end
    end
  endfunction

  // Monitor: expected read data taken at the setup edge and at every edge of an
  // access phase held by pready low, checked at the edge that completes it
  logic [31:0] expect_data[Duts];
  logic expect_err[Duts];
  int errors_seen = 0;
  int reads_checked = 0;
  int irq_checked = 0;
  int synced_checked = 0;

  logic first_edge;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      first_edge = 1'b1;
    end else begin
      for (int d = 0; d < Duts; d++) begin
        if (pready[d] !== 1'b1 && !first_edge) begin
          $error("dut %0d: pready low after reset", d);
          errors_seen++;
        end
        if (irq[d] !== |(m_status & ~m_mask)) begin
          $error("dut %0d: irq %b, model %b", d, irq[d], |(m_status & ~m_mask));
          errors_seen++;
        end
        if (psel && penable && pready[d] === 1'b1) begin
          if (pslverr[d] !== expect_err[d]) begin
            $error("dut %0d: pslverr %b at 0x%03h, model %b", d, pslverr[d], paddr, expect_err[d]);
            errors_seen++;
          end
          if (!pwrite && prdata[d] !== expect_data[d]) begin
            $error("dut %0d: read 0x%08h at 0x%03h, model 0x%08h", d, prdata[d], paddr,
                   expect_data[d]);
            errors_seen++;
          end
        end
        if (psel && (!penable || pready[d] !== 1'b1)) begin
          model_read(d, paddr, expect_data[d], expect_err[d]);
          if (pwrite) expect_data[d] = '0;
        end
      end
      first_edge = 1'b0;
      irq_checked++;
      if (psel && penable && !pwrite && pready[0] === 1'b1) reads_checked++;
      model_step(psel && penable && pwrite && pready[0] === 1'b1, paddr, pwdata);
    end
  end

  // Reset holds every ready low
  always @(negedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < Duts; d++) begin
        if (pready[d] !== 1'b0 || irq[d] !== 1'b0) begin
          $error("dut %0d: pready or irq high in reset", d);
          errors_seen++;
        end
      end
      if (synced_pready !== 1'b0 || synced_irq !== 1'b0) begin
        $error("synced block: pready or irq high in reset");
        errors_seen++;
      end
    end
  end

  // Behind the synchronizer, pready rises at the third edge after rst_n rises
  int released_edges;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_edges = 0;
    end else begin
      if (released_edges < 8) released_edges++;
      if (synced_pready !== (released_edges > 3)) begin
        $error("synced block: pready %b at edge %0d after reset", synced_pready, released_edges);
        errors_seen++;
      end
    end
  end

  // APB master, driven on the falling edge
  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (pready[0] !== 1'b1) @(posedge clk);
    rdata = prdata[0];
    err   = pslverr[0];
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'($urandom_range(1));
    paddr   = 12'($urandom);
    pwdata  = $urandom;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused_data;
    logic unused_err;
    apb_access(1'b1, addr, data, unused_data, unused_err);
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic unused_err;
    apb_access(1'b0, addr, '0, data, unused_err);
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== value) begin
      $error("read 0x%08h at 0x%03h, expected 0x%08h", data, addr, value);
      errors_seen++;
    end
  endtask

  task automatic expect_slverr(input logic write, input logic [11:0] addr);
    logic [31:0] data;
    logic err;
    apb_access(write, addr, 32'hFFFF_FFFF, data, err);
    if (err !== 1'b1 || (!write && data !== '0)) begin
      $error("unmapped 0x%03h: pslverr %b, data 0x%08h", addr, err, data);
      errors_seen++;
    end
  endtask

  // Unit event drivers
  int error_percent = 0;
  int event_percent = 0;

  task automatic clear_inputs();
    errors = '0;
    events = '0;
  endtask

  always @(negedge clk) begin
    for (int i = 0; i < Reporters; i++) begin
      if ($urandom_range(99) < error_percent) begin
        errors[i].kinds = error_bit(error_kind_e'($urandom_range(ErrorKinds - 1)));
        if ($urandom_range(3) == 0) errors[i].kinds |= ErrorKinds'($urandom);
        errors[i].addr = {2'($urandom), 32'($urandom)};
      end else begin
        errors[i] = '0;
      end
      events[i] = $urandom_range(99) < event_percent ? event_pulses_t'(7'($urandom)) : '0;
    end
  end

  task automatic pulse_error(input int reporter, input error_kind_e kind, input line_addr_t addr);
    @(negedge clk);
    #1;
    errors[reporter] = error_of(kind, addr);
    @(negedge clk);
    #1;
    errors[reporter] = '0;
  endtask

  // Several reporters and kinds in one cycle
  task automatic pulse_errors(input error_event_t cycle_errors[Reporters]);
    @(negedge clk);
    #1;
    for (int i = 0; i < Reporters; i++) errors[i] = cycle_errors[i];
    @(negedge clk);
    #1;
    errors = '0;
  endtask

  // Tests
  task automatic test_basic();
    walk_done = 1'b0;
    expect_read(RegId, 32'h7432_4C01);
    expect_read(RegConfig, 32'h1009_F770);
    expect_read(RegStopId, 32'(stop_id));
    expect_read(RegStatus, 32'd0);
    walk_done = 1'b1;
    expect_read(RegStatus, 32'd1);
    expect_read(RegErrStatus, '0);
    expect_read(RegErrMask, '0);
    expect_read(RegErrCapture, '0);
    for (int n = 0; n < Counters; n++) expect_read(RegCounter0 + 12'(4 * n), '0);
    reg_write(RegErrMask, 32'hFFFF_FFFF);
    expect_read(RegErrMask, 32'h3F);
    reg_write(RegId, 32'h0);
    expect_read(RegId, 32'h7432_4C01);
    expect_read(RegCounterClear, '0);
    expect_slverr(1'b0, 12'h024);
    expect_slverr(1'b1, 12'h038);
    expect_slverr(1'b0, 12'h05C);
    expect_slverr(1'b0, 12'h041);
    expect_slverr(1'b0, 12'hFFC);
    expect_slverr(1'b1, 12'h016);
    expect_read(RegErrMask, 32'h3F);
  endtask

  task automatic test_errors();
    walk_done = 1'b1;
    pulse_error(3, ERR_MERGE_OVERFLOW, 34'h2_1234_5678);
    expect_read(RegErrStatus, 32'h08);
    expect_read(RegErrCapture, 32'h8000_0003);
    expect_read(RegErrAddrLo, 32'h1234_5678);
    expect_read(RegErrAddrHi, 32'h2);
    pulse_error(0, ERR_L1_PROTOCOL, 34'h1_0000_0001);
    expect_read(RegErrStatus, 32'h28);
    expect_read(RegErrCapture, 32'h8000_0003);
    reg_write(RegErrMask, 32'h28);
    reg_write(RegErrStatus, 32'h08);
    expect_read(RegErrCapture, 32'h8000_0003);
    reg_write(RegErrStatus, 32'h20);
    expect_read(RegErrCapture, 32'h0);
    pulse_error(5, ERR_TOKEN_COUNT, 34'h0_0000_00AA);
    expect_read(RegErrCapture, 32'h8000_0000);
    expect_read(RegErrAddrLo, 32'h0000_00AA);
    reg_write(RegErrMask, 32'h0);
    reg_write(RegErrStatus, 32'h3F);
  endtask

  // Kinds of one cycle all set, the capture from the lowest reporter and kind
  task automatic test_error_masks();
    error_event_t cycle_errors[Reporters];
    walk_done = 1'b1;
    foreach (cycle_errors[i]) cycle_errors[i] = '0;
    cycle_errors[2].kinds = 6'b00_0110;
    cycle_errors[2].addr  = 34'h1_0000_0222;
    cycle_errors[4].kinds = 6'b01_1000;
    cycle_errors[4].addr  = 34'h0_0000_0444;
    cycle_errors[6].kinds = 6'b01_0000;
    cycle_errors[6].addr  = 34'h0_0000_0666;
    pulse_errors(cycle_errors);
    foreach (cycle_errors[i]) cycle_errors[i] = '0;
    cycle_errors[0].kinds = 6'b10_0001;
    cycle_errors[0].addr  = 34'h0_0000_0111;
    pulse_errors(cycle_errors);
    expect_read(RegErrStatus, 32'h3F);
    expect_read(RegErrCapture, 32'h8000_0001);
    expect_read(RegErrAddrLo, 32'h0000_0222);
    expect_read(RegErrAddrHi, 32'h1);

    // A clear of every bit in the cycle of new errors keeps only the new ones
    foreach (cycle_errors[i]) cycle_errors[i] = '0;
    cycle_errors[1].kinds = 6'b00_1000;
    cycle_errors[1].addr  = 34'h0_0000_0BBB;
    cycle_errors[5].kinds = 6'b10_0100;
    cycle_errors[5].addr  = 34'h0_0000_0555;
    fork
      reg_write(RegErrStatus, 32'h3F);
      begin
        @(negedge clk);
        pulse_errors(cycle_errors);
      end
    join
    expect_read(RegErrStatus, 32'h2C);
    expect_read(RegErrCapture, 32'h8000_0003);
    expect_read(RegErrAddrLo, 32'h0000_0BBB);
    reg_write(RegErrStatus, 32'h3F);
    expect_read(RegErrCapture, 32'h0);
  endtask

  task automatic test_random(input int transfers);
    logic [31:0] data;
    logic err;
    logic [11:0] addr;
    error_percent = 3;
    event_percent = 30;
    repeat (transfers) begin
      walk_done = $urandom_range(3) != 0;
      stop_id   = 4'($urandom);
      case ($urandom_range(
          9
      ))
        0: addr = 12'($urandom);
        1: addr = RegErrStatus;
        2: addr = RegErrMask;
        3: addr = RegCounterClear;
        default: addr = 12'(4 * $urandom_range(23));
      endcase
      apb_access($urandom_range(2) == 0, addr, $urandom, data, err);
      repeat ($urandom_range(2)) @(negedge clk);
    end
    error_percent = 0;
    event_percent = 0;
  endtask

  task automatic test_reset(input int rounds);
    logic [31:0] data;
    logic err;
    for (int r = 0; r < rounds; r++) begin
      error_percent = 5;
      event_percent = 50;
      fork
        begin
          repeat (40)
          apb_access(1'($urandom_range(1)), 12'(4 * $urandom_range(23)), $urandom, data, err);
        end
        begin
          repeat ($urandom_range(60, 5)) @(posedge clk);
          repeat ($urandom_range(4, 1)) #1;
          rst_n = 1'b0;
        end
      join_any
      disable fork;
      error_percent = 0;
      event_percent = 0;
      psel    = 1'b0;
      penable = 1'b0;
      repeat ($urandom_range(4, 1)) @(negedge clk);
      rst_n = 1'b1;
      // Access in the first cycle after reset
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b0;
      paddr   = RegErrStatus;
      @(negedge clk);
      penable = 1'b1;
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      expect_read(RegErrCapture, '0);
      for (int n = 0; n < Counters; n++) expect_read(RegCounter0 + 12'(4 * n), '0);
      test_random(30);
    end
  endtask

  // Reset of the agent, released between two edges
  task automatic agent_reset();
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat ($urandom_range(4, 2)) @(posedge clk);
    #($urandom_range(4, 1));
    rst_n = 1'b1;
  endtask

  // Access of the synced block whose setup phase is in cycle `delay` after the
  // release, cycle 0 being the one in which rst_n rises
  task automatic synced_access(input int delay, input logic write, input logic [11:0] addr,
                               input logic [31:0] data, output logic [31:0] rdata,
                               output logic err);
    @(negedge clk);
    repeat (delay) @(negedge clk);
    synced_psel = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (synced_pready !== 1'b1) @(posedge clk);
    rdata = synced_prdata;
    err   = synced_pslverr;
    @(negedge clk);
    synced_psel = 1'b0;
    penable = 1'b0;
  endtask

  // Register values out of reset, from the register map
  function automatic void reset_value(input logic [11:0] addr, output logic [31:0] data,
                                      output logic err);
    data = '0;
    err  = 1'b0;
    case (addr)
      RegId:     data = 32'h7432_4C01;
      RegConfig: data = config_word(TstCfgDefault);
      RegStopId: data = 32'(stop_id);
      RegStatus: data = 32'(walk_done);
      RegErrStatus, RegErrMask, RegErrCapture, RegErrAddrLo, RegErrAddrHi, RegCounterClear: ;
      default: begin
        if (addr >= RegCounter0 && addr < RegCounter0 + 12'(4 * Counters) && addr[1:0] == 2'b00)
        begin
          data = '0;
        end else begin
          err = 1'b1;
        end
      end
    endcase
  endfunction

  // State that a reset must clear
  task automatic dirty_state();
    error_event_t cycle_errors[Reporters];
    foreach (cycle_errors[i]) cycle_errors[i] = '0;
    cycle_errors[1] = error_of(ERR_L1_PROTOCOL, 34'h3_0000_0ACE);
    reg_write(RegErrMask, 32'h15);
    pulse_errors(cycle_errors);
    @(negedge clk);
    #1;
    events = '1;
    @(negedge clk);
    #1;
    events = '0;
  endtask

  // Accesses whose setup phase falls while the block is still held in reset
  task automatic test_reset_release();
    logic [11:0] addrs[$];
    logic [31:0] data;
    logic [31:0] expect_data;
    logic err;
    logic expect_err;
    walk_done = 1'b1;
    addrs = '{RegId, RegConfig, RegStopId, RegStatus, RegErrStatus, RegErrMask, RegErrCapture,
              RegErrAddrLo, RegErrAddrHi, RegCounterClear, 12'h024, 12'h041, 12'h05C};
    for (int n = 0; n < Counters; n++) addrs.push_back(RegCounter0 + 12'(4 * n));

    // Reads of every register
    for (int delay = 0; delay < 5; delay++) begin
      foreach (addrs[a]) begin
        dirty_state();
        agent_reset();
        synced_access(delay, 1'b0, addrs[a], '0, data, err);
        reset_value(addrs[a], expect_data, expect_err);
        if (data !== expect_data || err !== expect_err) begin
          $error("read at 0x%03h in cycle %0d after reset: 0x%08h pslverr %b, expected 0x%08h %b",
                 addrs[a], delay, data, err, expect_data, expect_err);
          errors_seen++;
        end
        synced_checked++;
      end
    end

    // Writes, seen through ERR_MASK and irq
    for (int delay = 0; delay < 5; delay++) begin
      dirty_state();
      agent_reset();
      synced_access(delay, 1'b1, RegErrMask, 32'h3D, data, err);
      if (err !== 1'b0) begin
        $error("write in cycle %0d after reset: pslverr", delay);
        errors_seen++;
      end
      synced_access(0, 1'b0, RegErrMask, '0, data, err);
      if (data !== 32'h3D) begin
        $error("write in cycle %0d after reset: ERR_MASK 0x%08h, expected 0x3D", delay, data);
        errors_seen++;
      end
      pulse_error(2, ERR_MERGE_OVERFLOW, 34'h0_0000_0123);
      @(negedge clk);
      if (synced_irq !== 1'b0) begin
        $error("write in cycle %0d after reset: masked error raised irq", delay);
        errors_seen++;
      end
      pulse_error(2, ERR_PRIO_ON_TOKEN_RING, 34'h0_0000_0123);
      @(negedge clk);
      if (synced_irq !== 1'b1) begin
        $error("write in cycle %0d after reset: unmasked error raised no irq", delay);
        errors_seen++;
      end
      reg_write(RegErrStatus, 32'h3F);
      synced_checked++;
    end

    // A reset that falls in the access phase holds the access until after it
    foreach (addrs[a]) begin
      dirty_state();
      @(negedge clk);
      synced_psel = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b0;
      paddr   = addrs[a];
      @(negedge clk);
      penable = 1'b1;
      #1;
      rst_n = 1'b0;
      repeat ($urandom_range(4, 2)) @(posedge clk);
      #($urandom_range(4, 1));
      rst_n = 1'b1;
      @(posedge clk);
      while (synced_pready !== 1'b1) @(posedge clk);
      data = synced_prdata;
      err  = synced_pslverr;
      @(negedge clk);
      synced_psel = 1'b0;
      penable = 1'b0;
      reset_value(addrs[a], expect_data, expect_err);
      if (data !== expect_data || err !== expect_err) begin
        $error("read at 0x%03h across a reset: 0x%08h pslverr %b, expected 0x%08h %b", addrs[a],
               data, err, expect_data, expect_err);
        errors_seen++;
      end
      synced_checked++;
    end
    dirty_state();
    @(negedge clk);
    synced_psel = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = RegErrMask;
    pwdata  = 32'h0B;
    @(negedge clk);
    penable = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    @(posedge clk);
    while (synced_pready !== 1'b1) @(posedge clk);
    @(negedge clk);
    synced_psel = 1'b0;
    penable = 1'b0;
    synced_access(0, 1'b0, RegErrMask, '0, data, err);
    if (data !== 32'h0B) begin
      $error("write across a reset: ERR_MASK 0x%08h, expected 0x0B", data);
      errors_seen++;
    end
    synced_checked++;
  endtask

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  initial begin
    int seed;
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    void'($urandom(seed));
    $display("regs test %s seed %0d", test, seed);

    // A falling edge, so that the synchronizer resets before the first clock
    #1;
    rst_n = 1'b0;

    stop_id   = 4'd9;
    walk_done = 1'b0;
    psel      = 1'b0;
    synced_psel = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    paddr     = '0;
    pwdata    = '0;
    clear_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case (test)
      "basic":  test_basic();
      "errors": test_errors();
      "error_masks": test_error_masks();
      "random": test_random(3000);
      "reset":  test_reset(8);
      "reset_release": test_reset_release();
      default:  $fatal(1, "unknown test %s", test);
    endcase

    repeat (4) @(negedge clk);
    if ((reads_checked == 0 && synced_checked == 0) || irq_checked == 0) begin
      $error("nothing was checked");
      errors_seen++;
    end
    $display("%0d reads and %0d cycles checked, %0d accesses around the synchronizer's reset",
             reads_checked, irq_checked, synced_checked);
    if (errors_seen == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "%0d mismatches", errors_seen);
    end
    $finish;
  end

endmodule
