// Register block of the agent, an APB slave with one-cycle accesses.
// Read data and the error response are decoded in the setup phase and held in
// registers for the access phase, so the APB inputs only reach flops. Every
// unit reports errors and event pulses on its own slot; errors set sticky
// status bits and the first one since the status was last all clear is kept.
module tst_l2c_regs #(
  parameter tst_pkg::tst_cfg_t CFG            = tst_pkg::TstCfgDefault,
  parameter int unsigned       REPORTERS      = 7,
  parameter type               error_event_t  = tst_pkg::error_event_t,
  parameter type               event_pulses_t = tst_pkg::event_pulses_t
) (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  tst_pkg::stop_id_t                            stop_id_i,
  input  logic                                         walk_done_i,
  input  error_event_t      [           REPORTERS-1:0] errors_i,
  input  event_pulses_t     [           REPORTERS-1:0] events_i,
  input  logic                                         apb_psel_i,
  input  logic                                         apb_penable_i,
  input  logic                                         apb_pwrite_i,
  input  logic              [tst_pkg::ApbAddrBits-1:0] apb_paddr_i,
  input  logic              [tst_pkg::ApbDataBits-1:0] apb_pwdata_i,
  output logic              [tst_pkg::ApbDataBits-1:0] apb_prdata_o,
  output logic                                         apb_pready_o,
  output logic                                         apb_pslverr_o,
  output logic                                         irq_o
);

  import tst_pkg::*;

  localparam int unsigned Counters = 7;
  localparam int unsigned CounterBits = 32;
  localparam int unsigned IncrementBits = $clog2(REPORTERS + 1);

  typedef logic [ApbAddrBits-1:0] reg_addr_t;
  typedef logic [ApbDataBits-1:0] reg_data_t;
  typedef logic [ErrorKinds-1:0] error_bits_t;
  typedef logic [CounterBits-1:0] counter_t;
  typedef logic [IncrementBits-1:0] increment_t;

  // Register map
  localparam reg_addr_t AddrId = 12'h000;
  localparam reg_addr_t AddrConfig = 12'h004;
  localparam reg_addr_t AddrStopId = 12'h008;
  localparam reg_addr_t AddrStatus = 12'h00C;
  localparam reg_addr_t AddrErrStatus = 12'h010;
  localparam reg_addr_t AddrErrMask = 12'h014;
  localparam reg_addr_t AddrErrCapture = 12'h018;
  localparam reg_addr_t AddrErrAddrLo = 12'h01C;
  localparam reg_addr_t AddrErrAddrHi = 12'h020;
  localparam reg_addr_t AddrCounterClear = 12'h03C;
  localparam reg_addr_t AddrCounterBase = 12'h040;

  // CONFIG fields
  localparam logic [4:0] CfgStops = 5'(CFG.NUM_STOPS);
  localparam logic CfgTwoRings = CFG.RING_COUNT == 2;
  localparam logic CfgExclusive = CFG.EXCLUSIVE_GRANT;
  localparam logic [3:0] CfgSetBits = 4'(cfg_set_bits(CFG));
  localparam logic [7:0] CfgMshrs = 8'(CFG.MSHRS);
  localparam reg_data_t ConfigWord = {
    CfgMshrs,
    4'b0,
    CfgSetBits,
    CFG.MEM_STOP_ID[1],
    CFG.MEM_STOP_ID[0],
    1'b0,
    CfgExclusive,
    CfgTwoRings,
    CfgStops
  };

  // APB phases
  logic      setup;
  logic      decode;
  logic      write;
  logic      ready_q;
  reg_addr_t addr;

  assign setup = apb_psel_i && !apb_penable_i;
  assign decode = setup || (apb_psel_i && !ready_q);
  assign write = apb_psel_i && apb_penable_i && apb_pwrite_i && ready_q;
  assign addr  = apb_paddr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Error events, the lowest reporter wins the capture
  error_bits_t new_errors;
  logic        any_error;
  error_kind_e first_kind;
  line_addr_t  first_addr;

  always_comb begin
    new_errors = '0;
    first_kind = ERR_TOKEN_COUNT;
    first_addr = '0;
    for (int i = REPORTERS - 1; i >= 0; i--) begin
      new_errors = new_errors | errors_i[i].kinds;
      if (errors_i[i].kinds != '0) begin
        first_kind = error_first_kind(errors_i[i].kinds);
        first_addr = errors_i[i].addr;
      end
    end
    any_error = new_errors != '0;
  end

  // Error status, mask and capture
  error_bits_t err_status_q;
  error_bits_t err_status_d;
  error_bits_t status_clear;
  error_bits_t err_kept;
  error_bits_t err_mask_q;
  logic        capture_valid_q;
  logic        capture_valid_d;
  error_kind_e capture_kind_q;
  line_addr_t  capture_addr_q;
  logic        capture_load;

  assign status_clear = (write && addr == AddrErrStatus) ? apb_pwdata_i[ErrorKinds-1:0] : '0;
  assign err_kept = err_status_q & ~status_clear;
  assign err_status_d = err_kept | new_errors;
  assign capture_load = any_error && (!capture_valid_q || err_kept == '0);
  assign capture_valid_d = capture_load || (capture_valid_q && err_kept != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_status_q    <= '0;
      err_mask_q      <= '0;
      capture_valid_q <= 1'b0;
      capture_kind_q  <= ERR_TOKEN_COUNT;
      capture_addr_q  <= '0;
    end else begin
      err_status_q    <= err_status_d;
      capture_valid_q <= capture_valid_d;
      if (write && addr == AddrErrMask) begin
        err_mask_q <= apb_pwdata_i[ErrorKinds-1:0];
      end
      if (capture_load) begin
        capture_kind_q <= first_kind;
        capture_addr_q <= first_addr;
      end else if (!capture_valid_d) begin
        capture_kind_q <= ERR_TOKEN_COUNT;
        capture_addr_q <= '0;
      end
    end
  end

  assign irq_o = |(err_status_q & ~err_mask_q);

  // Event counters
  // The pulses are registered before they are counted, because several of
  // them come straight from the ring inputs. A clear also drops the pulses of
  // its own cycle, so it still wins over them.
  logic       [Counters-1:0]                counter_clear;
  logic       [Counters-1:0][REPORTERS-1:0] pulse_d;
  logic       [Counters-1:0][REPORTERS-1:0] pulse_q;
  counter_t   [Counters-1:0]                counter_q;
  increment_t [Counters-1:0]                increment;

  assign counter_clear = (write && addr == AddrCounterClear) ? apb_pwdata_i[Counters-1:0] : '0;

  always_comb begin
    for (int i = 0; i < REPORTERS; i++) begin
      pulse_d[0][i] = events_i[i].hit;
      pulse_d[1][i] = events_i[i].miss;
      pulse_d[2][i] = events_i[i].snoop_response;
      pulse_d[3][i] = events_i[i].forward;
      pulse_d[4][i] = events_i[i].eviction;
      pulse_d[5][i] = events_i[i].collect;
      pulse_d[6][i] = events_i[i].ret;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_q <= '0;
    end else begin
      for (int n = 0; n < Counters; n++) begin
        pulse_q[n] <= counter_clear[n] ? '0 : pulse_d[n];
      end
    end
  end

  always_comb begin
    increment = '0;
    for (int n = 0; n < Counters; n++) begin
      for (int i = 0; i < REPORTERS; i++) begin
        increment[n] += increment_t'(pulse_q[n][i]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int n = 0; n < Counters; n++) begin
        if (counter_clear[n]) begin
          counter_q[n] <= '0;
        end else begin
          counter_q[n] <= counter_q[n] + counter_t'(increment[n]);
        end
      end
    end
  end

  // Read decode in the setup phase
  reg_data_t read_data;
  logic      unmapped;

  always_comb begin
    read_data = '0;
    unmapped  = 1'b0;
    unique case (addr)
      AddrId:           read_data = BlockId;
      AddrConfig:       read_data = ConfigWord;
      AddrStopId:       read_data = reg_data_t'(stop_id_i);
      AddrStatus:       read_data = reg_data_t'(walk_done_i);
      AddrErrStatus:    read_data = reg_data_t'(err_status_q);
      AddrErrMask:      read_data = reg_data_t'(err_mask_q);
      AddrErrCapture:   read_data = {capture_valid_q, 27'b0, capture_kind_q};
      AddrErrAddrLo:    read_data = capture_addr_q[31:0];
      AddrErrAddrHi:    read_data = reg_data_t'(capture_addr_q[LineAddrBits-1:32]);
      AddrCounterClear: read_data = '0;
      default: begin
        unmapped = 1'b1;
        for (int n = 0; n < Counters; n++) begin
          if (addr == AddrCounterBase + reg_addr_t'(4 * n)) begin
            read_data = counter_q[n];
            unmapped  = 1'b0;
          end
        end
      end
    endcase
  end

  // Access phase response
  // A setup phase in reset loads nothing, so an access phase held by ready_q
  // low decodes again in each cycle and completes with what was read out of
  // reset.
  reg_data_t rdata_q;
  logic      slverr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q  <= '0;
      slverr_q <= 1'b0;
    end else if (decode) begin
      rdata_q  <= apb_pwrite_i || unmapped ? '0 : read_data;
      slverr_q <= unmapped;
    end
  end

  assign apb_prdata_o  = rdata_q;
  assign apb_pready_o  = ready_q;
  assign apb_pslverr_o = slverr_q && ready_q;

`ifndef SYNTHESIS
  // APB protocol seen from the master
  // PENABLE may be shared between slaves, so only a selected access phase is checked
  a_access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_psel_i && apb_penable_i |-> $past(
      apb_psel_i
  ))
  else $error("tst_l2c_regs: access phase without a setup phase");

  a_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> apb_psel_i && apb_penable_i)
  else $error("tst_l2c_regs: setup phase not followed by the access phase");

  a_address_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> $stable(apb_paddr_i))
  else $error("tst_l2c_regs: address changed in the access phase");

  a_direction_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> $stable(apb_pwrite_i))
  else $error("tst_l2c_regs: direction changed in the access phase");

  a_write_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> $stable(apb_pwdata_i))
  else $error("tst_l2c_regs: write data changed in the access phase");

  a_response_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_psel_i && apb_penable_i && apb_pready_o |-> $past(
      decode && rst_ni
  ))
  else $error("tst_l2c_regs: access completed without a decode out of reset");

  // Status and capture invariants
  a_capture_means_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni) capture_valid_q |-> err_status_q != '0)
  else $error("tst_l2c_regs: capture valid with an all-clear status");

  a_status_means_capture :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_status_q != '0 |-> capture_valid_q)
  else $error("tst_l2c_regs: status set but nothing captured");

  a_irq_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(err_status_q & ~err_mask_q))
  else $error("tst_l2c_regs: irq does not follow status and mask");
`endif

endmodule
