// Top-level testbench
module tb;

  import tst_pkg::*;
  import tst_tb_pkg::*;

  localparam int unsigned ClockHalfPeriod = 5;
  localparam longint unsigned DefaultTimeout = 200000;

  logic clk = 1'b0;
  logic rst_n;
  logic [MaxStops-1:0] apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [31:0] apb_prdata[MaxStops];
  logic [MaxStops-1:0] apb_pready;
  logic [MaxStops-1:0] apb_pslverr;
  logic [MaxStops-1:0] irq;
  longint unsigned timeout;

  always #(ClockHalfPeriod) clk = ~clk;

  always @(posedge clk) now <= now + 1;

  // Cycle watchdog
  initial begin
    if (!$value$plusargs("timeout=%d", timeout)) timeout = DefaultTimeout;
  end

  always @(posedge clk) begin
    if (now >= timeout) begin
      env::fail($sformatf(
                "watchdog: no end after %0d cycles, %0d operations open", timeout, open_tickets));
      $fatal(1, "TEST FAILED: watchdog");
    end
  end

  tst_tb_ring #(
    .CFG    (Cfg),
    .WORKERS(24)
  ) u_ring (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .apb_psel_i   (apb_psel),
    .apb_penable_i(apb_penable),
    .apb_pwrite_i (apb_pwrite),
    .apb_paddr_i  (apb_paddr),
    .apb_pwdata_i (apb_pwdata),
    .apb_prdata_o (apb_prdata),
    .apb_pready_o (apb_pready),
    .apb_pslverr_o(apb_pslverr),
    .irq_o        (irq)
  );

  tst_tb_test #(
    .CFG(Cfg)
  ) u_test (
    .clk_i        (clk),
    .rst_no       (rst_n),
    .apb_psel_o   (apb_psel),
    .apb_penable_o(apb_penable),
    .apb_pwrite_o (apb_pwrite),
    .apb_paddr_o  (apb_paddr),
    .apb_pwdata_o (apb_pwdata),
    .apb_prdata_i (apb_prdata),
    .apb_pready_i (apb_pready),
    .apb_pslverr_i(apb_pslverr),
    .irq_i        (irq)
  );

endmodule
