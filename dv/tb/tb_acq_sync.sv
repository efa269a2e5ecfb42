// Read sequencer and sync search testbench

module tb_acq_sync;
  import dsg_pkg::*;

  localparam int unsigned WATCHDOG_CLOCKS = 200000;

  // Clock and watchdog
  logic        clk;
  int unsigned clocks;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > WATCHDOG_CLOCKS) begin
      $display("tb_acq_sync: watchdog expired after %0d clocks", clocks);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // One bench per build
  logic large_done;
  logic small_done;
  int   large_errors;
  int   small_errors;

  dsg_acq_bench #(
      .CFG (DSG_LARGE),
      .NAME("large"),
      .SEED(11)
  ) u_large (
      .clk   (clk),
      .done  (large_done),
      .errors(large_errors)
  );

  dsg_acq_bench #(
      .CFG (DSG_SMALL),
      .NAME("small"),
      .SEED(23)
  ) u_small (
      .clk   (clk),
      .done  (small_done),
      .errors(small_errors)
  );

  // Verdict
  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) $display("tb_acq_sync: seed %0d", seed);
    $display("tb_acq_sync: running both builds");
    wait (large_done === 1'b1 && small_done === 1'b1);
    if (large_errors == 0 && small_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("tb_acq_sync: %0d errors in the large build, %0d in the small build", large_errors,
               small_errors);
      $display("TEST FAILED");
      $error("sync search checks failed");
    end
    $finish;
  end

endmodule
