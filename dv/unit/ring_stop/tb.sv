// Ring stop unit testbench top: a six-stop ring on ring 1 and a sixteen-stop ring on ring 0
module tb;

  localparam int unsigned WatchdogCycles = 200000;

  logic        clk;
  logic        small_done;
  logic        full_done;
  int unsigned small_errors;
  int unsigned full_errors;
  int unsigned cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ring_bench #(
    .CFG (tst_pkg::TstCfgSmall),
    .RING(1),
    .NAME("small")
  ) u_small (
    .clk_i   (clk),
    .done_o  (small_done),
    .errors_o(small_errors)
  );

  ring_bench #(
    .CFG (tst_pkg::TstCfgDefault),
    .RING(0),
    .NAME("full")
  ) u_full (
    .clk_i   (clk),
    .done_o  (full_done),
    .errors_o(full_errors)
  );

  initial begin
    string test;
    int    seed;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("ring stop test %s, seed %0d", test, seed);
    cycles = 0;
    while (small_done !== 1'b1 || full_done !== 1'b1) begin
      @(posedge clk);
      cycles++;
      if (cycles > WatchdogCycles) begin
        $error("watchdog: test still running after %0d cycles", WatchdogCycles);
        $fatal(1, "watchdog expired");
      end
    end
    if (small_errors + full_errors != 0) begin
      $fatal(1, "%0d errors", small_errors + full_errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
