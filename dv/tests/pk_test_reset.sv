// HARD AND SOFT RESET IN MID-TRAFFIC

task automatic test_reset_hard();
  bit [31:0] d;
  src_init(4, 0.002);
  u_tx.start(11, seed);
  reset_dut();
  configure_link(8);
  start_link(600);
  expect_lock(1500);
  wait_decisions(40);

  for (int r = 0; r < 2; r++) begin
    wait_cycles($urandom % 32);

    // rst_n alone in mid-traffic
    @(posedge clk);
    rst_n <= 0;
    repeat (5 + r) @(posedge clk);
    rst_n <= 1;
    @(negedge clk);

    // an ADC strobe in the first cycle after reset ends is not taken
    adc_extra_value = 12'($urandom);
    adc_extra_at = cyc + 2;
    wait_cycles(2);
    rd(R_AGC_LEN, d);
    rd(R_CTRL, d);
    rd(R_STATUS, d);
    rd(12'(R_SHADOW + 4 * 8), d);
    rd(R_MSE, d);
    rd(R_GOOD_MSE, d);
    rd(R_SNR, d);
    for (int i = 0; i < 16; i++) rd(12'(R_CNT + 4 * i), d);
    rd(R_ALARM_CAUSE, d);

    // the link comes back from scratch
    configure_link(8);
    start_link(600);
    expect_lock(1500);
    wait_decisions(30);
  end

  // last, a write whose access phase waits through a reset with pready low and completes in
  // the first cycle after it
  @(posedge clk);
  rst_n <= 0;
  fork
    begin
      bit e;
      bit [31:0] x;
      u_apb.xfer(1, R_AGC_LEN, 32'd77, 4'hF, 1, e, x);
      if (e) fail("write completing after reset was refused");
    end
  join_none
  repeat (6) @(posedge clk);
  rst_n <= 1;
  @(negedge clk);
  adc_extra_value = 12'($urandom);
  adc_extra_at = cyc + 2;
  wait_cycles(6);
  if (u_apb.busy) fail("write did not complete after reset");
  rd(R_AGC_LEN, d);
  min_decisions = 600;
endtask

// Lock and decisions are low from the first restart cycle, the cycle after the access phase of
// the CTRL write. Both ports come from registers that see the restart of the next cycle.
int n_restart_lock_checks = 0;

task automatic watch_restart_write();
  fork
    begin
      bit locked;
      do @(negedge clk);
      while (!(psel && penable && pwrite && (paddr[11:2] == 10'(R_CTRL >> 2)) && pwdata[0]));
      locked = lock;
      @(negedge clk);
      if (lock !== 1'b0) fail("lock high in the first restart cycle");
      if (dec_strobe !== 1'b0) fail("dec_strobe in the first restart cycle");
      if (locked) n_restart_lock_checks++;
    end
  join_none
endtask

task automatic test_reset_soft();
  bit [31:0] d;
  bit [15:0] gain;
  src_init(4, 0.002);
  reset_dut();
  configure_link(8);
  start_link(600);
  expect_lock(1500);
  wait_decisions(40);

  for (int r = 0; r < 4; r++) begin
    wait_cycles($urandom % 32);
    watch_restart_write();
    wr(R_CTRL, CTRL_HOLD);
    wait_cycles(20 + $urandom % 60);
    rd(R_STATUS, d);
    rd(R_MSE, d);
    rd(R_BLW_EST, d);
    u_src.set_train_len(600);
    case (r)
      // an ADC strobe in the first cycle after restart, an APB access in the first possible one
      0, 2: begin
        release_restart(CTRL_RUN, 1);
        rd(R_STATUS, d);
        expect_lock(1500);
      end
      // the strobe in the releasing cycle itself is not taken
      1: begin
        release_restart(CTRL_RUN, 0);
        rd(R_STATUS, d);
        wait_decisions(200);
      end
      // cursor and bank changed during the restart
      default: begin
        wr(R_CURSOR, 12);
        load_coefs(link_channel, 12, gain);
        load_bank();
        release_restart(CTRL_RUN, 1);
        expect_lock(1500);
      end
    endcase
    wait_decisions(30);
  end
  read_monitors();
  if (n_restart_lock_checks == 0) fail("no restart was written while locked");
  min_decisions = 800;
endtask
