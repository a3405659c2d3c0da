// Unit testbench of the bank manager in both biquad builds.
module tb_mon;

  localparam longint MAX_CYCLES = 400000;
  localparam int TESTS_PER_BENCH = 22;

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

  bind pk_mon pk_mon_chk #(
      .BIQUAD_ENABLE(BIQUAD_ENABLE),
      .WR_LANES     (WR_LANES)
  ) u_chk (
      .clk               (clk),
      .rst_n             (rst_n),
      .dp_restart        (dp_restart),
      .tr_sym_pre        (tr_sym_pre),
      .regs_shadow       (regs_shadow),
      .regs_commit_req   (regs_commit_req),
      .regs_capture_req  (regs_capture_req),
      .regs_rollback_req (regs_rollback_req),
      .regs_rmax_wr      (regs_rmax_wr),
      .seq_rollback_req  (seq_rollback_req),
      .adapt_wr_en       (adapt_wr_en),
      .adapt_prop        (adapt_prop),
      .mon_bank_a        (mon_bank_a),
      .mon_bank_p        (mon_bank_p),
      .mon_rmax          (mon_rmax),
      .mon_commit_pend   (mon_commit_pend),
      .mon_capture_pend  (mon_capture_pend),
      .mon_rollback_pend (mon_rollback_pend),
      .mon_rmax_pend     (mon_rmax_pend),
      .mon_commit_done   (mon_commit_done),
      .mon_commit_refused(mon_commit_refused),
      .mon_capture_done  (mon_capture_done),
      .mon_rollback_done (mon_rollback_done),
      .mon_rmax_done     (mon_rmax_done),
      .mon_snap_valid    (mon_snap_valid),
      .mon_bnd           (mon_bnd),
      .mon_rb_land       (mon_rb_land),
      .mon_prop_take     (mon_prop_take),
      .mon_a_reload      (mon_a_reload),
      .evt_project       (evt_project),
      .evt_reject        (evt_reject),
      .mon_prop_busy     (|u_prop.mon_stage_q),
      .mon_prop_ready    (mon_prop_ready),
      .mon_prop_due      (mon_prop_due),
      .mon_prop_drop     (mon_prop_drop),
      .mon_prop_poles    (mon_prop_poles)
  );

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
