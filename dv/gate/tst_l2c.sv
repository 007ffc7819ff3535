// Stands in for the RTL top in gate-level runs: the synthesized netlist
// (top module renamed tst_l2c_netlist) behind the RTL's parameters, and a
// check that every control output is known once reset is released.
module tst_l2c #(
  parameter tst_pkg::tst_cfg_t CFG         = tst_pkg::TstCfgDefault,
  parameter type               core_req_t  = tst_pkg::core_req_t,
  parameter type               core_wb_t   = tst_pkg::core_wb_t,
  parameter type               core_rsp_t  = tst_pkg::core_rsp_t,
  parameter type               probe_t     = tst_pkg::probe_t,
  parameter type               probe_rsp_t = tst_pkg::probe_rsp_t,
  parameter type               ring_req_t  = tst_pkg::ring_req_t,
  parameter type               ring_tok_t  = tst_pkg::ring_tok_t,
  parameter type               ring_data_t = tst_pkg::ring_data_t
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  tst_pkg::stop_id_t        stop_id_i,
  input  logic                     core_req_valid_i,
  output logic                     core_req_ready_o,
  input  core_req_t                core_req_i,
  input  logic                     core_wb_valid_i,
  output logic                     core_wb_ready_o,
  input  core_wb_t                 core_wb_i,
  output logic                     core_rsp_valid_o,
  input  logic                     core_rsp_ready_i,
  output core_rsp_t                core_rsp_o,
  output logic                     probe_valid_o,
  input  logic                     probe_ready_i,
  output probe_t                   probe_o,
  input  logic                     probe_rsp_valid_i,
  output logic                     probe_rsp_ready_o,
  input  probe_rsp_t               probe_rsp_i,
  input  ring_req_t         [ 1:0] ring_req_i,
  output ring_req_t         [ 1:0] ring_req_o,
  input  ring_tok_t         [ 1:0] ring_tok_i,
  output ring_tok_t         [ 1:0] ring_tok_o,
  input  ring_data_t        [ 1:0] ring_data_i,
  output ring_data_t        [ 1:0] ring_data_o,
  input  logic                     apb_psel_i,
  input  logic                     apb_penable_i,
  input  logic                     apb_pwrite_i,
  input  logic              [11:0] apb_paddr_i,
  input  logic              [31:0] apb_pwdata_i,
  output logic              [31:0] apb_prdata_o,
  output logic                     apb_pready_o,
  output logic                     apb_pslverr_o,
  output logic                     irq_o
);

  // The netlist is built from the default configuration only
  if (CFG != tst_pkg::TstCfgDefault) begin : g_wrong_cfg
    initial $fatal(1, "tst_l2c: the gate-level netlist exists for the default configuration only");
  end

  tst_l2c_netlist u_netlist (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .stop_id_i        (stop_id_i),
    .core_req_valid_i (core_req_valid_i),
    .core_req_ready_o (core_req_ready_o),
    .core_req_i       (core_req_i),
    .core_wb_valid_i  (core_wb_valid_i),
    .core_wb_ready_o  (core_wb_ready_o),
    .core_wb_i        (core_wb_i),
    .core_rsp_valid_o (core_rsp_valid_o),
    .core_rsp_ready_i (core_rsp_ready_i),
    .core_rsp_o       (core_rsp_o),
    .probe_valid_o    (probe_valid_o),
    .probe_ready_i    (probe_ready_i),
    .probe_o          (probe_o),
    .probe_rsp_valid_i(probe_rsp_valid_i),
    .probe_rsp_ready_o(probe_rsp_ready_o),
    .probe_rsp_i      (probe_rsp_i),
    .ring_req_i       (ring_req_i),
    .ring_req_o       (ring_req_o),
    .ring_tok_i       (ring_tok_i),
    .ring_tok_o       (ring_tok_o),
    .ring_data_i      (ring_data_i),
    .ring_data_o      (ring_data_o),
    .apb_psel_i       (apb_psel_i),
    .apb_penable_i    (apb_penable_i),
    .apb_pwrite_i     (apb_pwrite_i),
    .apb_paddr_i      (apb_paddr_i),
    .apb_pwdata_i     (apb_pwdata_i),
    .apb_prdata_o     (apb_prdata_o),
    .apb_pready_o     (apb_pready_o),
    .apb_pslverr_o    (apb_pslverr_o),
    .irq_o            (irq_o)
  );

  // Control outputs after reset
  logic [14:0] controls;
  logic released_q = 1'b0;
  int unsigned known_cycles = 0;
  int unsigned unknown_cycles = 0;

  assign controls = {
    core_req_ready_o,
    core_wb_ready_o,
    core_rsp_valid_o,
    probe_valid_o,
    probe_rsp_ready_o,
    ring_req_o[1].valid,
    ring_req_o[0].valid,
    ring_tok_o[1].valid,
    ring_tok_o[0].valid,
    ring_data_o[1].valid,
    ring_data_o[0].valid,
    apb_pready_o,
    apb_pslverr_o,
    irq_o,
    ^apb_prdata_o
  };

  always @(posedge clk_i) begin
    released_q <= rst_ni === 1'b1;
  end

  // Sampled on the falling edge, away from the outputs' changes
  always @(negedge clk_i) begin
    if (released_q && rst_ni === 1'b1) begin
      if ($isunknown(controls)) begin
        unknown_cycles <= unknown_cycles + 1;
        if (unknown_cycles == 0) begin
          $error("tst_l2c: control output unknown after reset at stop %0d: %b", stop_id_i,
                 controls);
        end
      end else begin
        known_cycles <= known_cycles + 1;
      end
    end
  end

  final begin
    $display("X CHECK stop %0d: control outputs known on %0d cycles after reset, unknown on %0d",
             stop_id_i, known_cycles, unknown_cycles);
  end

endmodule
