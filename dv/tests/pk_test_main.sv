// MAIN PATH WITH FIXED COEFFICIENTS

task automatic main_run(input int channel, input real sigma, input real imp_rate,
                        input real imp_amp, input int imp_len, input int data_decisions);
  src_init(channel, sigma);
  u_src.set_impulse(imp_rate, imp_amp, imp_len);
  u_tx.start(7, seed);
  reset_dut();
  configure_link(8);
  start_link(600);
  expect_lock(1500);
  for (int i = 0; i < data_decisions / 32; i++) begin
    bit [31:0] st;
    wait_decisions(32);
    read_status(st);
  end
  read_monitors();
  min_decisions = 300;
endtask

task automatic test_main_clean();
  main_run(4, 0.0, 0.0, 0.0, 0, 400 * len_scale);
endtask

task automatic test_main_noise();
  main_run(27, 0.004, 0.0, 0.0, 0, 600 * len_scale);
endtask

task automatic test_main_impulse();
  main_run(2, 0.002, 0.002, 0.35, 3, 800 * len_scale);
  if (u_src.impulses == 0) fail("no impulse burst was sent");
endtask

// The gain integrator runs through AGC, BLIND, SYNC, TRAIN and DATA with tracking on
task automatic test_main_agc();
  bit [31:0] d;
  src_init(27, 0.002);
  reset_dut();
  configure_link(8);
  wr(R_AGC_GAIN, 32'(link_gain - link_gain / 8));
  wr(R_AGC_TARGET, 32'h1000);
  wr(R_AGC_GEAR, (32'd4 << 16) | (32'd14 << 5) | 32'd9);
  start_link(800, (CTRL_RUN & ~(32'd1 << CTRL_AGC_FREEZE)) | (32'd1 << CTRL_AGC_TRACK));
  for (int i = 0; i < 24 * len_scale; i++) begin
    wait_decisions(25);
    qrd(R_AGC_GAIN, d);
    qrd(R_STATUS, d);
  end
  read_monitors();
  min_decisions = 500;
endtask

// Oversized gain and taps drive every saturation of the sample and symbol paths
task automatic test_main_saturate();
  bit [31:0] d;
  src_init(27, 0.002);
  reset_dut();
  configure_link(8);
  start_link(600);
  expect_lock(1500);
  wait_decisions(20);

  // the conditioned sample clips
  qwr(R_AGC_GAIN, 32'(link_gain) * 4);
  wait_decisions(60);
  qrd(12'(R_CNT + 4 * CNT_SAT_LC), d);
  qrd(R_EVENT, d);

  // FFE output, feedback sum, loop value and error clip, and the BLW estimate runs away
  bank_buf = link_words;
  scale_taps(0, 32, 8, 1);
  scale_taps(W_DFE, 16, 16, 1);
  write_shadow();
  commit_and_wait(1);
  qwr(R_BLW_CFG, 32'h0000);
  wait_decisions(120 * len_scale);
  qwr(R_BLW_CFG, 32'h0C0A);
  qwr(R_AGC_GAIN, 32'(link_gain));
  bank_buf = link_words;
  write_shadow();
  commit_and_wait(1);
  wait_decisions(100);
  read_monitors();
  min_decisions = 300;
endtask
