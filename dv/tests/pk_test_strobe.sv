// STROBE FAULTS, WATCHDOG AND BUDGETS

// Extra strobe the given number of cycles after a grid point, at least two sample periods ahead
task automatic offgrid_strobe(input int offset);
  longint g = model.grid0;
  adc_extra_value = 12'($urandom);
  adc_extra_at = g + 16 * ((cyc - g) / 16 + 2) + offset;
  wait_until(adc_extra_at + 1);
endtask

task automatic test_strobe_offgrid();
  int offsets[6] = '{3, 8, 13, 1, 15, 6};
  bit [31:0] d;
  src_init(4, 0.002);
  u_tx.start(11, seed);  // keeps the transmit watchdog quiet with the echo canceller
  reset_dut();
  configure_link(8);
  start_link(600);
  expect_lock(1500);
  wait_decisions(20);
  foreach (offsets[i]) begin
    offgrid_strobe(offsets[i]);
    wait_decisions(3);
  end
  qrd(12'(R_CNT + 4 * CNT_ADC_SPACING), d);
  qrd(R_ALARM_CAUSE, d);
  qrd(R_STATUS, d);

  // masked cause leaves the alarm low, unmasking raises it again
  qwr(R_ALARM_MASK, 32'hFE);
  wait_decisions(2);
  qwr(R_ALARM_MASK, 32'hFF);
  wait_decisions(2);
  qwr(R_ALARM_CAUSE, 32'h1);
  wait_decisions(2);
  qrd(R_ALARM_CAUSE, d);
  offgrid_strobe(9);
  wait_decisions(20);
  read_monitors();
  min_decisions = 200;
endtask

task automatic test_strobe_missing();
  bit [31:0] d;
  src_init(4, 0.002);
  u_tx.start(11, seed);  // keeps the transmit watchdog quiet with the echo canceller
  reset_dut();
  configure_link(8);
  start_link(600);
  expect_lock(1500);
  wait_decisions(20);
  adc_drop += 1;
  wait_decisions(40);
  qrd(12'(R_CNT + 4 * CNT_ADC_MISSING), d);
  qrd(R_ALARM_CAUSE, d);
  adc_drop += 3;
  wait_decisions(60);
  qrd(12'(R_CNT + 4 * CNT_ADC_MISSING), d);
  qwr(R_ALARM_CAUSE, 32'hFF);
  adc_drop += 1;
  offgrid_strobe(7);
  wait_decisions(60);
  read_monitors();
  min_decisions = 250;
endtask

// Lock is low from cycle t + 34 after the last strobe taken at t, the cycle after the watchdog
// fires, and still high in cycle t + 33, when a strobe would have kept it.
int n_wdog_lock_checks = 0;

task automatic watch_wdog_lock();
  fork
    begin
      longint n;
      longint last;
      n = 0;
      last = -1;
      while (!stop_q) begin
        @(negedge clk);
        n++;
        if (adc_strobe) last = n;
      end
      while (n < last + 34) begin
        @(negedge clk);
        n++;
        if ((n == last + 33) && (lock !== 1'b1)) break;
        if ((n == last + 34) && (lock !== 1'b0)) fail("lock high after the watchdog fired");
        else if (n == last + 34) n_wdog_lock_checks++;
      end
    end
  join_none
endtask

task automatic test_strobe_stop_data();
  bit [31:0] d;
  src_init(4, 0.002);
  u_tx.start(11, seed);  // keeps the transmit watchdog quiet with the echo canceller
  reset_dut();
  configure_link(8);
  start_link(600);
  expect_lock(1500);
  wait_decisions(20);

  // two missing samples, then the watchdog 33 cycles after the last strobe
  watch_wdog_lock();
  adc_stop = 1;
  wait_cycles(200);
  qrd(R_STATUS, d);
  qrd(R_ALARM_CAUSE, d);
  qrd(12'(R_CNT + 4 * CNT_ADC_MISSING), d);
  adc_stop = 0;
  wait_decisions(10);
  qrd(R_STATUS, d);
  expect_lock(600, 0);
  wait_decisions(20);

  // strobes coming back off the old grid are dropped until the next restart
  adc_stop = 1;
  wait_cycles(100);
  u_src.shift_strobe(5);
  adc_stop = 0;
  wait_decisions(30);
  qrd(12'(R_CNT + 4 * CNT_ADC_SPACING), d);
  qrd(12'(R_CNT + 4 * CNT_ADC_MISSING), d);
  qrd(R_STATUS, d);
  wr(R_CTRL, CTRL_HOLD);
  wait_cycles(30);
  u_src.set_train_len(600);
  release_restart(CTRL_RUN);
  expect_lock(1500);
  wait_decisions(20);
  read_monitors();
  if (n_wdog_lock_checks == 0) fail("lock fall at the watchdog not seen while locked");
  min_decisions = 300;
endtask

task automatic test_strobe_stop_agc();
  bit [31:0] d;
  src_init(4, 0.002);
  reset_dut();
  configure_link(8);

  // no strobe at all after the release, so the watchdog fires and the AGC budget runs out
  wr(R_BUDGET_AGC, 12);
  adc_stop = 1;
  release_restart(CTRL_RUN);
  wait_cycles(600);
  rd(R_STATUS, d);
  rd(R_ALARM_CAUSE, d);
  rd(12'(R_CNT + 4 * CNT_ADC_MISSING), d);

  // with AUTO_RESTART the sequencer starts again in AGC after each expiry
  wr(R_CTRL, CTRL_HOLD);
  wr(R_ALARM_CAUSE, 32'hFF);
  wr(R_CTRL, CTRL_RUN | (32'd1 << CTRL_AUTO_RESTART));
  for (int i = 0; i < 4; i++) begin
    wait_until(model.state_entry + 100);
    rd(R_STATUS, d);
    rd(R_ALARM_CAUSE, d);
    wait_cycles(300);
  end
  wr(R_BUDGET_AGC, 0);
  wait_cycles(500);
  rd(R_STATUS, d);

  // the ADC comes back and the first strobe starts the grid
  adc_stop = 0;
  wait_decisions(100);
  read_monitors();
  min_decisions = 80;
endtask

// DATA budget running out before the first lock, so the decisions go back to two levels
task automatic test_strobe_budget();
  bit [31:0] d;
  src_init(4, 0.002);
  reset_dut();
  configure_link(8);
  wr(R_THR_LOCK_ON, 0);
  wr(R_BUDGET_DATA, 25);
  start_link(600);
  begin
    longint limit = cyc + 60000;
    do begin
      read_status(d);
      wait_decisions(4);
    end while (d[ST_SEQ+:3] != SEQ_FAIL && cyc < limit);
    if (d[ST_SEQ+:3] != SEQ_FAIL) fail("sequencer never reached FAIL");
  end
  wait_decisions(40);
  read_monitors();

  // the transmit strobes are ignored without the echo canceller
  u_tx.start(5, seed);
  wait_decisions(10);
  u_tx.skip(2);
  u_tx.extra(cyc + 40);
  wait_decisions(10);
  u_tx.stop();
  wait_decisions(10);
  for (int i = CNT_TX_SPACING; i <= CNT_TX_MISSING; i++) qrd(12'(R_CNT + 4 * i), d);
  qrd(R_ALARM_CAUSE, d);
  min_decisions = 200;
endtask

// SYNC and DATA budgets running out, the first into FAIL, the second with auto restart
task automatic test_strobe_budget_states();
  bit [31:0] d;
  int state;
  int previous;
  longint limit;
  bit sync_fail;
  bit data_restart;
  src_init(4, 0.002);
  reset_dut();
  configure_link(8);

  // four ticks are too few for a seed and its checks, so SYNC fails
  wr(R_BUDGET_SYNC, 4);
  start_link(600);
  sync_fail = 0;
  state = model.seq_state;
  limit = cyc + 60000;
  while (!sync_fail && cyc < limit) begin
    @(negedge clk);
    if (model.seq_state != state) begin
      previous = state;
      state = model.seq_state;
      sync_fail = (previous == SEQ_SYNC) && (state == SEQ_FAIL);
      if (state == SEQ_FAIL && !sync_fail)
        fail($sformatf("FAIL entered from state %0d", previous));
    end
  end
  if (!sync_fail) fail("the SYNC budget never ran out");
  wait_cycles(40);
  read_status(d);
  qrd(R_ALARM_CAUSE, d);

  // no lock in DATA, so its budget runs out and auto restart starts again in AGC
  wr(R_CTRL, CTRL_HOLD);
  wr(R_ALARM_CAUSE, 32'hFF);
  wr(R_BUDGET_SYNC, 0);
  wr(R_THR_LOCK_ON, 0);
  wr(R_BUDGET_DATA, 25);
  start_link(600, CTRL_RUN | (32'd1 << CTRL_AUTO_RESTART));
  data_restart = 0;
  state = model.seq_state;
  limit = cyc + 60000;
  while (!data_restart && cyc < limit) begin
    @(negedge clk);
    if (model.seq_state != state) begin
      previous = state;
      state = model.seq_state;
      data_restart = (previous == SEQ_DATA) && (state == SEQ_IDLE || state == SEQ_AGC);
    end
  end
  if (!data_restart) fail("the DATA budget never ran out");
  wait_decisions(60);
  read_status(d);
  qrd(R_ALARM_CAUSE, d);
  read_monitors();
  min_decisions = 100;
endtask
