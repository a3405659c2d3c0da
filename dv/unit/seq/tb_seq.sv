// Unit testbench of the strobe supervisor and the sequencer.
module tb_seq;

  localparam longint MAX_CYC = 2_000_000;

  logic   clk;
  longint cyc;
  logic   strobe_done;
  logic   fsm_done;

  initial begin
    clk = 1'b0;
    cyc = 0;
  end

  always #5 clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

  tb_seq_strobe u_strobe (
      .clk (clk),
      .done(strobe_done)
  );

  tb_seq_fsm u_fsm (
      .clk (clk),
      .done(fsm_done)
  );

  // CHECKERS
  bind pk_seq_grid pk_seq_grid_chk #(
      .PERIOD(PERIOD),
      .WDOG  (WDOG),
      .DATA_W(DATA_W)
  ) u_grid_chk (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_restart     (dp_restart),
      .in_strobe      (in_strobe),
      .in_data        (in_data),
      .seq_valid_s1   (seq_valid_s1),
      .seq_data_s1    (seq_data_s1),
      .seq_missing_s1 (seq_missing_s1),
      .seq_spacing_evt(seq_spacing_evt),
      .seq_missing_evt(seq_missing_evt),
      .seq_wdog_evt   (seq_wdog_evt),
      .seq_wdog_active(seq_wdog_active)
  );

  bind pk_seq pk_seq_chk u_seq_chk (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_restart     (regs_restart),
      .cfg_auto_restart (cfg_auto_restart),
      .cfg_mse_shift    (cfg_mse_shift),
      .cfg_thr_rollback (cfg_thr_rollback),
      .cfg_budget       (cfg_budget),
      .dec_strobe       (dec_strobe),
      .adc_wdog_active  (adc_wdog_active),
      .tx_wdog_active   (tx_wdog_active),
      .mon_rollback_done(mon_rollback_done),
      .seq_restart_pulse(seq_restart_pulse),
      .seq_state        (seq_state),
      .seq_mode         (seq_mode),
      .seq_ref_sym      (seq_ref_sym),
      .seq_mse          (seq_mse),
      .seq_mse_valid    (seq_mse_valid),
      .seq_lock         (seq_lock),
      .seq_hold         (seq_hold),
      .seq_armed        (seq_armed),
      .seq_rollback_req (seq_rollback_req),
      .seq_agc_start    (seq_agc_start),
      .seq_timeout_evt  (seq_timeout_evt),
      .seq_budget_ticks (budget_ticks_q),
      .seq_data_locked  (data_locked_q)
  );

  // VERDICT
  always @(posedge clk) begin
    if (strobe_done && fsm_done) begin
      verdict(0);
    end else if (cyc >= MAX_CYC) begin
      verdict(1);
    end
  end

  task automatic verdict(bit timed_out);
    int passed;
    int failed;
    int chk;
    passed = u_strobe.passed + u_fsm.passed;
    failed = u_strobe.failed + u_fsm.failed;
    if (timed_out) begin
      failed++;
      $display("watchdog: no verdict after %0d cycles (strobe part %b, sequencer part %b)", cyc,
               strobe_done, fsm_done);
    end
    chk = pk_seq_chk_pkg::grid_errors + u_fsm.u_dut.u_seq_chk.chk_errors;
    if (chk != 0) begin
      failed += chk;
      $display("checkers: %0d assertion failures", chk);
    end
    $display("cycles %0d", cyc);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_seq failed");
    $finish;
  endtask

endmodule
