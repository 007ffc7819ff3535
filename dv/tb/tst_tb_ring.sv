// Ring of agents, memory stops and pass-through positions, with the monitor
module tst_tb_ring #(
  parameter tst_pkg::tst_cfg_t CFG = tst_pkg::TstCfgDefault,
  parameter int unsigned WORKERS = 4
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic [tst_tb_pkg::MaxStops-1:0] apb_psel_i,
  input  logic                            apb_penable_i,
  input  logic                            apb_pwrite_i,
  input  logic [                    11:0] apb_paddr_i,
  input  logic [                    31:0] apb_pwdata_i,
  output logic [                    31:0] apb_prdata_o [tst_tb_pkg::MaxStops],
  output logic [tst_tb_pkg::MaxStops-1:0] apb_pready_o,
  output logic [tst_tb_pkg::MaxStops-1:0] apb_pslverr_o,
  output logic [tst_tb_pkg::MaxStops-1:0] irq_o
);

  import tst_pkg::*;
  import tst_tb_pkg::*;

  localparam int unsigned Stops = CFG.NUM_STOPS;

  // Link s carries what stop s drives; ring 0 feeds stop s+1, ring 1 feeds stop s-1
  ring_req_t  [1:0] req_out [Stops];
  ring_tok_t  [1:0] tok_out [Stops];
  ring_data_t [1:0] data_out[Stops];
  ring_req_t  [1:0] req_in  [Stops];
  ring_tok_t  [1:0] tok_in  [Stops];
  ring_data_t [1:0] data_in [Stops];

  for (genvar stop = 0; stop < Stops; stop++) begin : g_link
    assign req_in[stop][0]  = req_out[(stop+Stops-1)%Stops][0];
    assign tok_in[stop][0]  = tok_out[(stop+Stops-1)%Stops][0];
    assign data_in[stop][0] = data_out[(stop+Stops-1)%Stops][0];
    assign req_in[stop][1]  = req_out[(stop+1)%Stops][1];
    assign tok_in[stop][1]  = tok_out[(stop+1)%Stops][1];
    assign data_in[stop][1] = data_out[(stop+1)%Stops][1];
  end

  // Late release for the slot-mark test
  //
  // The late reset follows rst_ni by one full cycle. It is taken from a flop
  // on the rising edge and moved on the falling edge, so it never races the
  // release of rst_ni on the falling edge.
  logic released;
  logic late_rst_n;
  logic [MaxStops-1:0] stop_rst_n;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released <= 1'b0;
    end else begin
      released <= 1'b1;
    end
  end

  always @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_rst_n <= 1'b0;
    end else begin
      late_rst_n <= released;
    end
  end

  for (genvar stop = 0; stop < MaxStops; stop++) begin : g_reset
    assign stop_rst_n[stop] = late_stop == stop ? late_rst_n : rst_ni;
  end

  for (genvar stop = 0; stop < MaxStops; stop++) begin : g_stop
    if (stop < Stops && AgentMask[stop]) begin : g_agent
      logic core_req_valid;
      logic core_req_ready;
      core_req_t core_req;
      logic core_wb_valid;
      logic core_wb_ready;
      core_wb_t core_wb;
      logic core_rsp_valid;
      logic core_rsp_ready;
      core_rsp_t core_rsp;
      logic probe_valid;
      logic probe_ready;
      probe_t probe;
      logic probe_rsp_valid;
      logic probe_rsp_ready;
      probe_rsp_t probe_rsp;

      tst_l2c #(
        .CFG        (CFG),
        .core_req_t (core_req_t),
        .core_wb_t  (core_wb_t),
        .core_rsp_t (core_rsp_t),
        .probe_t    (probe_t),
        .probe_rsp_t(probe_rsp_t),
        .ring_req_t (ring_req_t),
        .ring_tok_t (ring_tok_t),
        .ring_data_t(ring_data_t)
      ) u_l2c (
        .clk_i            (clk_i),
        .rst_ni           (stop_rst_n[stop]),
        .stop_id_i        (stop_id_t'(stop)),
        .core_req_valid_i (core_req_valid),
        .core_req_ready_o (core_req_ready),
        .core_req_i       (core_req),
        .core_wb_valid_i  (core_wb_valid),
        .core_wb_ready_o  (core_wb_ready),
        .core_wb_i        (core_wb),
        .core_rsp_valid_o (core_rsp_valid),
        .core_rsp_ready_i (core_rsp_ready),
        .core_rsp_o       (core_rsp),
        .probe_valid_o    (probe_valid),
        .probe_ready_i    (probe_ready),
        .probe_o          (probe),
        .probe_rsp_valid_i(probe_rsp_valid),
        .probe_rsp_ready_o(probe_rsp_ready),
        .probe_rsp_i      (probe_rsp),
        .ring_req_i       (req_in[stop]),
        .ring_req_o       (req_out[stop]),
        .ring_tok_i       (tok_in[stop]),
        .ring_tok_o       (tok_out[stop]),
        .ring_data_i      (data_in[stop]),
        .ring_data_o      (data_out[stop]),
        .apb_psel_i       (apb_psel_i[stop]),
        .apb_penable_i    (apb_penable_i),
        .apb_pwrite_i     (apb_pwrite_i),
        .apb_paddr_i      (apb_paddr_i),
        .apb_pwdata_i     (apb_pwdata_i),
        .apb_prdata_o     (apb_prdata_o[stop]),
        .apb_pready_o     (apb_pready_o[stop]),
        .apb_pslverr_o    (apb_pslverr_o[stop]),
        .irq_o            (irq_o[stop])
      );

      tst_tb_l1 #(
        .CFG        (CFG),
        .core_req_t (core_req_t),
        .core_wb_t  (core_wb_t),
        .core_rsp_t (core_rsp_t),
        .probe_t    (probe_t),
        .probe_rsp_t(probe_rsp_t),
        .WORKERS    (WORKERS)
      ) u_l1 (
        .clk_i            (clk_i),
        .rst_ni           (stop_rst_n[stop]),
        .stop_id_i        (stop_id_t'(stop)),
        .core_req_valid_o (core_req_valid),
        .core_req_ready_i (core_req_ready),
        .core_req_o       (core_req),
        .core_wb_valid_o  (core_wb_valid),
        .core_wb_ready_i  (core_wb_ready),
        .core_wb_o        (core_wb),
        .core_rsp_valid_i (core_rsp_valid),
        .core_rsp_ready_o (core_rsp_ready),
        .core_rsp_i       (core_rsp),
        .probe_valid_i    (probe_valid),
        .probe_ready_o    (probe_ready),
        .probe_i          (probe),
        .probe_rsp_valid_o(probe_rsp_valid),
        .probe_rsp_ready_i(probe_rsp_ready),
        .probe_rsp_o      (probe_rsp)
      );

      tst_tb_coherence #(
        .CFG        (CFG),
        .core_req_t (core_req_t),
        .core_wb_t  (core_wb_t),
        .core_rsp_t (core_rsp_t),
        .probe_t    (probe_t),
        .probe_rsp_t(probe_rsp_t),
        .ring_data_t(ring_data_t)
      ) u_coherence (
        .clk_i            (clk_i),
        .rst_ni           (stop_rst_n[stop]),
        .stop_id_i        (stop_id_t'(stop)),
        .core_req_valid_i (core_req_valid),
        .core_req_ready_i (core_req_ready),
        .core_req_i       (core_req),
        .core_wb_valid_i  (core_wb_valid),
        .core_wb_ready_i  (core_wb_ready),
        .core_wb_i        (core_wb),
        .core_rsp_valid_i (core_rsp_valid),
        .core_rsp_ready_i (core_rsp_ready),
        .core_rsp_i       (core_rsp),
        .probe_valid_i    (probe_valid),
        .probe_ready_i    (probe_ready),
        .probe_i          (probe),
        .probe_rsp_valid_i(probe_rsp_valid),
        .probe_rsp_ready_i(probe_rsp_ready),
        .probe_rsp_i      (probe_rsp),
        .data_link_i      (data_out)
      );
    end else begin : g_other
      assign apb_prdata_o[stop] = '0;
      assign apb_pready_o[stop] = 1'b1;
      assign apb_pslverr_o[stop] = 1'b1;
      assign irq_o[stop] = 1'b0;
      if (stop < Stops && stop_kind(stop) == STOP_MEM) begin : g_mem
        tst_tb_mem_stop #(
          .CFG(CFG)
        ) u_mem (
          .clk_i      (clk_i),
          .rst_ni     (stop_rst_n[stop]),
          .stop_id_i  (stop_id_t'(stop)),
          .ring_req_i (req_in[stop]),
          .ring_req_o (req_out[stop]),
          .ring_tok_i (tok_in[stop]),
          .ring_tok_o (tok_out[stop]),
          .ring_data_i(data_in[stop]),
          .ring_data_o(data_out[stop])
        );
      end else if (stop < Stops) begin : g_pass
        tst_tb_pass_stop #(
          .CFG(CFG)
        ) u_pass (
          .clk_i      (clk_i),
          .rst_ni     (stop_rst_n[stop]),
          .stop_id_i  (stop_id_t'(stop)),
          .ring_req_i (req_in[stop]),
          .ring_req_o (req_out[stop]),
          .ring_tok_i (tok_in[stop]),
          .ring_tok_o (tok_out[stop]),
          .ring_data_i(data_in[stop]),
          .ring_data_o(data_out[stop])
        );
      end
    end
  end

  tst_tb_ring_monitor #(
    .CFG(CFG)
  ) u_monitor (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_link_i (req_out),
    .tok_link_i (tok_out),
    .data_link_i(data_out)
  );

endmodule
