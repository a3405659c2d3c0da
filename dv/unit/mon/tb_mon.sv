// Unit testbench of the bank manager in both biquad builds.
module tb_mon;

  localparam longint MAX_CYCLES = 400000;
  localparam int TESTS_PER_BENCH = 26;

  logic clk = 1'b0;
  bit running = 1'b1;
  longint cycles = 0;
  bit watchdog = 1'b0;
  logic finished_bq1;
  logic finished_bq0;
  int passed_bq1;
  int failed_bq1;
  int passed_bq0;
  int failed_bq0;

  mon_bench #(
      .BIQUAD_ENABLE(1),
      .SEED         (11)
  ) u_bq1 (
      .clk     (clk),
      .finished(finished_bq1),
      .passed  (passed_bq1),
      .failed  (failed_bq1)
  );

  mon_bench #(
      .BIQUAD_ENABLE(0),
      .SEED         (23)
  ) u_bq0 (
      .clk     (clk),
      .finished(finished_bq0),
      .passed  (passed_bq0),
      .failed  (failed_bq0)
  );

  initial begin
    while (running) begin
      #5 clk = ~clk;
    end
  end

  // Cycle watchdog and summary
  initial begin
    int passed;
    int failed;
    // The benches clear their flags at time zero, after random initial values.
    repeat (2) @(posedge clk);
    while (!((finished_bq1 === 1'b1) && (finished_bq0 === 1'b1))) begin
      @(posedge clk);
      cycles++;
      if (cycles > MAX_CYCLES) begin
        watchdog = 1'b1;
        break;
      end
    end
    passed = passed_bq1 + passed_bq0;
    failed = failed_bq1 + failed_bq0;
    if (watchdog) begin
      $display("watchdog: stopped after %0d cycles", MAX_CYCLES);
      failed++;
    end else if (passed + failed != 2 * TESTS_PER_BENCH) begin
      $display("%0d tests ran, %0d expected", passed + failed, 2 * TESTS_PER_BENCH);
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    running = 1'b0;
    if (failed != 0) $fatal(1, "pk_mon unit test failed");
  end

endmodule
