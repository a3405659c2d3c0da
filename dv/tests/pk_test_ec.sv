// ECHO CANCELLER

localparam real EchoDb = 9.0;  // echo power over the far-end signal at the ADC
localparam int TxPhase = 7;
localparam real EcCoefUnit = 8388608.0;  // 2^23, an S24F23 coefficient

longint tx_seen_at = -1;  // last transmit strobe at the port
always @(negedge clk) if (tx_strobe === 1'b1) tx_seen_at = cyc;

function automatic bit [31:0] ec_cfg_word(input bit adapt, input bit freeze, input int sh0,
                                         input int sh1, input int sh2, input int len0,
                                         input int len1);
  return (32'(len1 & 255) << 24) | (32'(len0 & 255) << 16) | (32'(sh2 & 15) << 12) |
      (32'(sh1 & 15) << 8) | (32'(sh0 & 15) << 4) | (32'(freeze) << 1) | 32'(adapt);
endfunction

task automatic ec_check_build();
  if (EC == 0) $fatal(1, "test %s needs a build with EC_ENABLE = 1", test_name);
endtask

// Training length and lock budget of the short links, in symbols
function automatic int ec_train_len();
  return int'(setting("ec_train", 3000));
endfunction

function automatic int ec_lock_budget();
  return int'(setting("ec_lock", 4000));
endfunction

// Misadjustment after lock, in dB against the echo path
function automatic real ec_misadjustment_limit();
  return setting("ec_mis_limit", -15.0);
endfunction

function automatic int ec_track_shift();
  return int'(setting("ec_sh_track", 12));
endfunction

// Canceller gears for acquisition from zero coefficients
task automatic ec_setup_acquire();
  wr(R_EC_CFG, ec_cfg_word(1, 0, int'(setting("ec_sh0", 2)), int'(setting("ec_sh1", 4)),
                           int'(setting("ec_sh2", 10)), int'(setting("ec_len0", 1)),
                           int'(setting("ec_len1", 3))));
endtask

// Tracking gear, with the count kept so the schedule goes on
task automatic ec_setup_track();
  int sh = ec_track_shift();
  qwr(R_EC_CFG, ec_cfg_word(1, 0, sh, sh, sh, int'(setting("ec_len0", 1)),
                            int'(setting("ec_len1", 3))));
endtask

// Next transmit strobe at or after cycle c, from the 32-cycle period seen at the port
function automatic longint tx_strobe_after(input longint c);
  longint t = tx_seen_at;
  if (t < 0) return -1;
  while (t < c) t += 32;
  return t;
endfunction

// Echo path of the channel seen by tap j of phase p, for a sample grid through adc_t and a
// transmit grid through tx_t, shifted by a number of cycles
function automatic real ec_echo_truth(input longint adc_t, input longint tx_t, input int p,
                                      input int j, input int shift);
  // sample of phase p and the newest transmit strobe at least two cycles before it
  longint cs = adc_t + 16 * p;
  longint newest = tx_t;
  longint whole = longint'($floor(u_src.echo_delay));
  real part = u_src.echo_delay - real'(whole);
  longint offset;
  while (newest > cs - 2) newest -= 32;
  while (newest + 32 <= cs - 2) newest += 32;
  offset = cs - newest + 32 * j + shift - whole;
  return ((1.0 - part) * ec_echo_point(offset) + part * ec_echo_point(offset - 1)) *
      u_src.echo_gain() * u_src.front_gain;
endfunction

// Echo response of the channel at a cycle offset from the transmit strobe
function automatic real ec_echo_point(input longint offset);
  real truth = 0.0;
  if (offset >= 0 && offset < u_src.echo_last) truth = u_src.echo_table[offset];
  else if (offset >= u_src.echo_last)
    for (int r = 0; r < u_src.echo_terms; r++)
      truth += u_src.echo_amp[r] * $exp(-real'(offset - u_src.echo_last) / u_src.echo_tau[r]);
  return truth;
endfunction

// Misadjustment of the canceller against the echo path of the channel, in dB. The residual
// transformer high-pass and the one-cycle uncertainty of the strobe alignment are why the
// best of three alignments is taken.
function automatic real ec_misadjustment_db();
  real best = 1.0e9;
  for (int shift = -1; shift <= 1; shift++) begin
    real err = 0.0;
    real ref_power = 0.0;
    for (int p = 0; p < 2; p++) begin
      for (int j = 0; j < 96; j++) begin
        real truth = ec_echo_truth(model.grid0, tx_seen_at, p, j, shift);
        real h = real'(model.ec_h[p][j]) / EcCoefUnit;
        err += (h - truth) * (h - truth);
        ref_power += truth * truth;
      end
    end
    if (ref_power > 0.0 && 10.0 * $log10(err / ref_power + 1e-12) < best)
      best = 10.0 * $log10(err / ref_power + 1e-12);
  end
  return best;
endfunction

// A value near the coefficient as the model holds it now. The window tests write these while
// the link runs, because a full-scale error on a tap would stop the link for thousands of symbols.
function automatic bit [31:0] ec_near_value(input int index);
  longint v = longint'(model.ec_h[index/96][index%96]) + longint'($urandom % 512) - 256;
  return 32'(sat(v, 24)) ^ (32'($urandom) & 32'hFF00_0000);
endfunction

// Reads every coefficient through the window, checked against the model
task automatic ec_read_all();
  bit [31:0] d;
  for (int i = 0; i < 192; i++) qrd(12'(R_EC_COEF + 4 * i), d);
endtask

// A window write in restart lands at the end of the cycle after its access phase, so a write
// right behind it would be decoded while it is still pending and be refused. One idle cycle
// keeps them apart.
task automatic ec_wr(input int index, input bit [31:0] value);
  u_apb.write(12'(R_EC_COEF + 4 * index), value, 1);
endtask

// Warm start of the canceller, written in restart. Software that restarts a link keeps or
// restores its echo estimate, like the equalizer banks of the fixed-coefficient case, so the
// tests that are not about convergence from zero start from the channel's echo path, rounded to
// the coefficient format, and adapt in the tracking gear. The channel model takes a transmit
// strobe at the edge that ends its cycle, one cycle after the port shows it, hence the shift.
// The phase of a tap follows the number of its sample, so the estimate is laid out for the
// strobe that will be sample 0 (first_strobe, or any strobe 32 cycles from it), by default
// the even source sample that release_restart picks.
task automatic ec_warm_start(input longint first_strobe = -1);
  longint adc_t = (first_strobe >= 0) ? first_strobe : even_strobe_after(cyc);
  for (int p = 0; p < 2; p++)
    for (int j = 0; j < 96; j++) begin
      real h = ec_echo_truth(adc_t, tx_seen_at, p, j, -1) * EcCoefUnit;
      ec_wr(96 * p + j, 32'(sat(longint'($floor(h + 0.5)), 24)));
    end
  ec_setup_track();
endtask

// Link with the echo path on and fixed equalizer banks, the canceller from zero or warm
task automatic ec_link(input int channel, input real sigma, input int train_len,
                       input bit warm = 1, input bit error_source = 0);
  ec_check_build();
  src_init(channel, sigma);
  u_src.set_echo_level(setting("ec_echo_db", EchoDb));
  u_tx.start(TxPhase, seed);
  reset_dut();
  configure_link(8);
  if (warm) ec_warm_start();
  else ec_setup_acquire();
  if (error_source) ec_setup_error_source();
  start_link(train_len);
endtask

// Lock within the budget of the short links, with the canceller's misadjustment shown
task automatic ec_expect_lock(input string step);
  expect_lock(ec_lock_budget());
  $display("[tb] decision %0d: %s, canceller misadjustment %.1f dB, lock %0d", model.n_dec, step,
           ec_misadjustment_db(), model.lock);
endtask

// Canceller convergence from reset, then the start-up to lock. In the short run the far end can
// stay silent for a lead-in, as in a half-duplex start-up, so the canceller gets close on the
// echo alone, and software moves to the tracking gear before the far end starts. The long run
// converges under double talk from the first symbol, and software makes the last gear one
// step finer every ec_step_every decisions until lock, down to the tracking gear.
task automatic test_ec_converge();
  bit [31:0] d;
  real mis;
  int sh;
  bit ok;
  bit [7:0] seen;
  bit [7:0] seen_all;
  int quiet = (len_scale == 1) ? int'(setting("ec_quiet", 0)) : 0;
  int train = int'(setting("ec_train_long", 4000)) * len_scale;
  int step_every = int'(setting("ec_step_every", 20000));
  int sh2 = int'(setting("ec_sh2", 10));
  longint stepped_at;
  longint stop_at;
  ec_check_build();
  src_init(27, 0.002);
  u_src.set_echo_level(setting("ec_echo_db", EchoDb));
  u_tx.start(TxPhase, seed);
  reset_dut();
  configure_link(8);
  ec_setup_acquire();
  if (quiet > 0) u_src.set_far_scale(0.0);
  start_link(train);
  seen_all = 0;
  if (quiet > 0) begin
    wait_lock(quiet, ok, seen);
    seen_all |= seen;
    if (ok) fail("lock with the far end silent");
    $display("[tb] decision %0d: canceller misadjustment %.1f dB with the far end silent",
             model.n_dec, ec_misadjustment_db());
    ec_setup_track();
    u_src.set_train_len(train);
    u_src.set_far_scale(1.0);
  end

  // progress to lock
  ok = 0;
  stepped_at = model.n_dec;
  stop_at = model.n_dec + longint'(setting("ec_lock_long", 4000)) * len_scale;
  while (!ok && model.n_dec < stop_at) begin
    wait_lock(1000, ok, seen);
    seen_all |= seen;
    $display("[tb] decision %0d: canceller misadjustment %.1f dB, state %0d", model.n_dec,
             ec_misadjustment_db(), model.seq_state);
    if (!ok && quiet == 0 && model.n_dec - stepped_at >= step_every && sh2 < ec_track_shift())
    begin
      sh2++;
      stepped_at = model.n_dec;
      qwr(R_EC_CFG, ec_cfg_word(1, 0, int'(setting("ec_sh0", 2)), int'(setting("ec_sh1", 4)),
                                sh2, int'(setting("ec_len0", 1)), int'(setting("ec_len1", 3))));
      $display("[tb] decision %0d: last canceller gear now SH %0d", model.n_dec, sh2);
    end
  end
  if (!ok) fail($sformatf("no lock by decision %0d, states seen %b", model.n_dec, seen_all));
  else
    for (int s = SEQ_AGC; s <= SEQ_DATA; s++)
      if (!seen_all[s]) fail($sformatf("state %0d was never seen on the way to lock", s));
  ec_setup_track();
  wait_decisions(300 * len_scale);
  mis = ec_misadjustment_db();
  $display("[tb] canceller misadjustment %.1f dB after lock, ADC clipped %0d samples", mis,
           u_src.clipped);
  if (mis > ec_misadjustment_limit())
    fail($sformatf("canceller misadjustment %.1f dB after lock", mis));
  ec_read_all();

  // frozen taps hold, adaptation resumes in its gear, a cleared enable restarts the schedule
  sh = ec_track_shift();
  qwr(R_EC_CFG, ec_cfg_word(1, 1, sh - 1, sh - 1, sh - 1, 2, 4));
  wait_decisions(40);
  ec_read_all();
  qwr(R_EC_CFG, ec_cfg_word(1, 0, sh, sh, sh, 1, 3));
  wait_decisions(40);
  qwr(R_EC_CFG, ec_cfg_word(0, 0, sh - 1, sh - 1, sh - 1, 2, 4));
  wait_decisions(10);
  qwr(R_EC_CFG, ec_cfg_word(1, 0, sh - 2, sh - 1, sh, 0, 1));
  wait_decisions(100 * len_scale);
  read_status(d);
  if (!d[ST_LOCK]) fail("lock lost across the canceller gear changes");
  qrd(R_EC_CFG, d);
  qrd(12'(R_CNT + 4 * CNT_SAT_EC), d);
  read_monitors();
  min_decisions = 800;
endtask

// Window reads and writes at every offset from a transmit strobe while the canceller adapts
task automatic test_ec_window();
  bit [31:0] d;
  ec_link(4, 0.002, ec_train_len());
  wait_decisions(100);
  for (int off = -4; off < 36; off++) begin
    longint t = tx_strobe_after(cyc + 40);
    int i = int'($urandom % 192);
    u_apb.align_access(t + off);
    wr(12'(R_EC_COEF + 4 * i), ec_near_value(i));
    rd(12'(R_EC_COEF + 4 * i), d);
    rd(12'(R_EC_COEF + 4 * ((i + 1) % 192)), d);
    wait_cycles(40);
    rd(12'(R_EC_COEF + 4 * i), d);
  end

  // back-to-back writes across one strobe, then reads in every cycle around it
  for (int off = 0; off < 32; off += 3) begin
    longint t = tx_strobe_after(cyc + 40);
    u_apb.align_access(t + off - 4);
    for (int w = 0; w < 4; w++) begin
      bit e;
      bit [31:0] x;
      u_apb.xfer(1, 12'(R_EC_COEF + 4 * (w * 48 + off)), ec_near_value(w * 48 + off), 4'hF, 0, e,
                 x);
    end
    for (int r = 0; r < 6; r++) rd(12'(R_EC_COEF + 4 * ((r * 37 + off) % 192)), d);
  end

  // window edges and the words beyond it
  rd(12'(R_EC_COEF), d);
  rd(12'(R_EC_COEF + 4 * 191), d);
  u_apb.expect_error(0, 12'h700);
  u_apb.expect_error(1, 12'h700, 32'h1);
  u_apb.expect_error(1, 12'(R_EC_COEF + 8), 32'h1234, 4'b0011);

  // writes during restart land at once, full-scale words read back sign-extended, then the
  // converged taps go back so the link starts again from them
  wr(R_CTRL, CTRL_HOLD);
  begin
    int saved[12];
    int saved_18 = model.ec_h[0][18];
    for (int n = 0; n < 12; n++) saved[n] = model.ec_h[(n*17)/96][(n*17)%96];
    for (int n = 0; n < 12; n++) ec_wr(n * 17, $urandom);
    for (int n = 0; n < 12; n++) rd(12'(R_EC_COEF + 4 * n * 17), d);
    wr(12'(R_EC_COEF + 4 * 18), 32'h0080_0000);
    rd(12'(R_EC_COEF + 4 * 18), d);
    wr(12'(R_EC_COEF + 4 * 18), 32'h007F_FFFF);
    rd(12'(R_EC_COEF + 4 * 18), d);
    for (int n = 0; n < 12; n++) ec_wr(n * 17, 32'(saved[n]));
    ec_wr(18, 32'(saved_18));
  end
  ec_setup_track();
  u_src.set_train_len(ec_train_len());
  release_restart(CTRL_RUN);
  expect_lock(ec_lock_budget());
  ec_read_all();
  read_monitors();
  min_decisions = 400;
endtask

// Transmit strobe faults while the canceller adapts: off-grid, missing, stopped past the watchdog.
// The long run adapts on the symbol error after the switch.
task automatic test_ec_tx_faults();
  bit [31:0] d;
  int offsets[5] = '{5, 16, 27, 1, 31};
  ec_link(4, 0.002, ec_train_len(), 1, len_scale > 1);
  ec_expect_lock("first lock");
  ec_setup_track();
  wait_decisions(50);

  foreach (offsets[i]) begin
    u_tx.extra(tx_strobe_after(cyc + 64) + offsets[i]);
    wait_decisions(4);
  end
  qrd(12'(R_CNT + 4 * CNT_TX_SPACING), d);
  qrd(R_ALARM_CAUSE, d);
  qwr(R_ALARM_CAUSE, 32'hFF);

  u_tx.skip(1);
  wait_decisions(20);
  u_tx.skip(3);
  wait_decisions(40 * len_scale);
  qrd(12'(R_CNT + 4 * CNT_TX_MISSING), d);
  qrd(R_ALARM_CAUSE, d);

  // the watchdog drops lock, strobes back on the old grid are taken again
  u_tx.stop();
  wait_cycles(300);
  read_status(d);
  if (d[ST_LOCK]) fail("lock held with the transmit strobe stopped");
  qrd(R_ALARM_CAUSE, d);
  u_tx.start(TxPhase, seed + 1);
  wait_decisions(20);
  read_status(d);
  qwr(R_ALARM_CAUSE, 32'hFF);
  expect_lock(3000, 0);

  // back on a new phase, every strobe is off the old grid until the next restart
  u_tx.stop();
  wait_cycles(200);
  u_tx.start(TxPhase + 9, seed + 2);
  wait_decisions(40);
  qrd(12'(R_CNT + 4 * CNT_TX_SPACING), d);
  wr(R_CTRL, CTRL_HOLD);
  ec_warm_start();
  u_src.set_train_len(ec_train_len());
  release_restart(CTRL_RUN);
  ec_expect_lock("lock on the new transmit phase");

  // the canceller tracks on the new grid with lock held
  wait_decisions(200 * len_scale);
  read_status(d);
  if (!d[ST_LOCK]) fail("lock lost after the restart on the new transmit phase");
  if (ec_misadjustment_db() > ec_misadjustment_limit())
    fail($sformatf("canceller misadjustment %.1f dB on the new transmit phase",
                   ec_misadjustment_db()));
  read_monitors();
  ec_read_all();
  if (len_scale > 1) ec_check_switch();
  min_decisions = 800;
endtask

// rst_n alone and restart alone in mid-traffic, each with an APB access and a transmit strobe in
// the first cycle after it
task automatic test_ec_reset();
  bit [31:0] d;
  ec_link(4, 0.002, ec_train_len());
  ec_expect_lock("first lock");
  wait_decisions(40);

  // rst_n alone, its release timed so that a transmit strobe falls in the first cycle after it
  begin
    longint t = tx_strobe_after(cyc + 20);
    wait_until(t - 8);
    @(posedge clk);
    rst_n <= 0;
    repeat (5) @(posedge clk);
    rst_n <= 1;
    @(negedge clk);
    rd(12'(R_EC_COEF + 4 * 5), d);
    rd(R_STATUS, d);
    for (int i = 0; i < 16; i++) rd(12'(R_CNT + 4 * i), d);
  end
  configure_link(8);
  ec_warm_start();
  start_link(ec_train_len());
  ec_expect_lock("lock after rst_n");
  wait_decisions(30);

  // restart alone, released with a transmit strobe in its first cycle, then with an ADC strobe
  for (int r = 0; r < 2; r++) begin
    wait_cycles($urandom % 32);
    wr(R_CTRL, CTRL_HOLD);
    wait_cycles(30 + $urandom % 40);
    rd(12'(R_EC_COEF + 4 * 100), d);
    u_src.set_train_len(ec_train_len());
    if (r == 0) begin
      // The first sample after this release may be an odd one of the far end, and the fixed
      // bank only fits even ones, so the bank and cursor move by one interpolant for it.
      longint t = tx_strobe_after(cyc + 12);
      longint s = u_src.next_strobe_cycle() + cyc + 1 - u_src.cycle_count();
      longint index = u_src.sample_count();
      while (s < t) begin
        s += 16;
        index++;
      end
      configure_link((index % 2 == 0) ? 8 : 9);
      ec_warm_start(s);
      t = tx_strobe_after(cyc + 12);
      u_apb.align_access(t - 1);
      wr(R_CTRL, CTRL_RUN);
    end else begin
      configure_link(8);
      ec_warm_start();
      release_restart(CTRL_RUN, 1);
    end
    rd(12'(R_EC_COEF + 4 * 100), d);
    rd(R_STATUS, d);
    ec_expect_lock((r == 0) ? "lock after a restart ended at a transmit strobe" :
                              "lock after a restart ended at an ADC strobe");
    wait_decisions(30);
  end
  read_monitors();
  ec_read_all();
  min_decisions = 600;
endtask

// SYMBOL-ERROR SOURCE

localparam bit [31:0] EcErrStart = 32'h0000_1002;  // STATE 2 (BLIND), AFTER 16
localparam bit [31:0] EcErrGearStart = 32'h0E02_CA80;
localparam bit [31:0] TrCfgStart = 32'h0001_170A;
localparam bit [31:0] TrGearStart = 32'h0001_110A;
localparam bit [31:0] TrAnchorStart = 32'h0001_0004;

task automatic ec_setup_error_source();
  wr(R_EC_ERR, 32'(longint'(setting("ec_err", EcErrStart))));
  wr(R_EC_ERR_GEAR, 32'(longint'(setting("ec_err_gear", EcErrGearStart))));
endtask

// Trace of the link and the canceller every ec_trace_every decisions
int ec_trace_every = 0;
longint ec_traced_at = 0;

always @(negedge clk) begin
  if (ec_trace_every > 0 && model.n_dec >= ec_traced_at + ec_trace_every && tx_seen_at >= 0 &&
      model.grid_valid) begin
    ec_traced_at = model.n_dec;
    $display("[tb] decision %0d: state %0d, lock %0d, MSE %.3f, canceller misadjustment %.1f dB, %s source, %0d updates",
             model.n_dec, model.seq_state, model.lock, real'(model.mse) / 65536.0,
             ec_misadjustment_db(), model.ec_err_src ? "symbol-error" : "residual",
             model.ec_updates);
  end
end

// Every fall of lock while set is a failure, a rollback hold included. The tests clear the watch
// before a restart and set it again once lock has returned.
bit ec_watch_lock = 0;
bit ec_lock_seen = 1;  // lock high, or not watched, in the previous cycle
int ec_lock_drops = 0;

always @(negedge clk) begin
  if (ec_watch_lock && model.lock == 0 && !model.restart_q) begin
    if (ec_lock_seen) begin
      string cause;
      cause = model.hold ? ", rollback hold" : "";
      ec_lock_drops++;
      fail($sformatf("lock low at decision %0d while the canceller tracks, MSE %.3f against THR_LOCK_OFF %.3f%s",
                     model.n_dec, real'(model.mse) / 65536.0,
                     real'(model.cfg[R_THR_LOCK_OFF][23:0]) / 65536.0, cause));
    end
    ec_lock_seen = 0;
  end else begin
    if (ec_watch_lock && !ec_lock_seen)
      $display("[tb] decision %0d: lock back, MSE %.3f", model.n_dec, real'(model.mse) / 65536.0);
    ec_lock_seen = 1;
  end
end

task automatic ec_report_lock_watch();
  $display("[tb] lock fell %0d times while watched", ec_lock_drops);
endtask

// Polls STATUS until lock, and returns the decisions it took
task automatic ec_wait_lock(input int budget, input string step, output longint took);
  bit ok;
  bit [7:0] seen;
  longint from = model.n_dec;
  wait_lock(budget, ok, seen);
  took = model.n_dec - from;
  if (!ok) fail($sformatf("%s: no lock within %0d decisions, states seen %b", step, budget, seen));
  $display("[tb] decision %0d: %s, lock after %0d decisions, canceller misadjustment %.1f dB",
           model.n_dec, step, took, ec_misadjustment_db());
endtask

task automatic ec_check_switch();
  if (model.ec_switch_dec < 0) fail("the canceller never switched to the symbol error");
  else if (model.ec_err_count != 64 * int'(model.cfg[R_EC_ERR][15:8]))
    fail($sformatf("switch after %0d counting decisions", model.ec_err_count));
  else
    $display("[tb] switch to the symbol error at decision %0d, %0d symbol-error updates since",
             model.ec_switch_dec, model.ec_err_updates);
endtask

task automatic ec_check_misadjustment(input string step);
  real mis = ec_misadjustment_db();
  $display("[tb] decision %0d: %s, canceller misadjustment %.1f dB", model.n_dec, step, mis);
  if (mis > ec_misadjustment_limit())
    fail($sformatf("%s: canceller misadjustment %.1f dB", step, mis));
endtask

// Fixed equalizer banks, the canceller from zero and the far end talking from the first symbol.
// In builds with timing recovery ec_tr_cfg programs the loop, for the far end at ec_tr_phase and
// ec_tr_ppm, so the cursor fraction and the slips move h_k.
task automatic ec_err_link(input int train_len);
  ec_check_build();
  src_init(int'(setting("ec_channel", 27)), 0.002);
  if (TR != 0) u_src.set_timing(setting("ec_tr_phase", 0.0), setting("ec_tr_ppm", 0.0));
  u_src.set_echo_level(setting("ec_echo_db", EchoDb));
  u_tx.start(TxPhase, seed);
  reset_dut();
  configure_link(8);
  if (TR != 0) wr(R_TR_CFG, 32'(longint'(setting("ec_tr_cfg", 0))));
  ec_setup_acquire();
  ec_setup_error_source();
  ec_trace_every = int'(setting("ec_trace", 1000));
  start_link(train_len);
endtask

// Waits until the far end has moved from its training to data
task automatic ec_wait_far_data();
  longint limit = cyc + 64 * longint'(u_src.train_end) + 100000;
  while (longint'(u_src.far_queue.size()) < u_src.train_end + 200 && cyc < limit)
    wait_decisions(16);
  if (longint'(u_src.far_queue.size()) < u_src.train_end + 200) fail("the far end never sent data");
endtask

// Restart of the local end while the far end sends PAM-8 data. The far end starts a new
// training burst at the release, and software keeps the converged echo estimate, moving the
// residual source to the tracking gear.
task automatic ec_restart_under_data(input int bound, output longint took);
  bit [31:0] d;
  ec_wait_far_data();
  wait_decisions(int'(setting("ec_restart_after", 200)));
  ec_watch_lock = 0;
  configure_link(8);
  ec_setup_track();
  rd(R_EC_ERR, d);
  u_src.set_train_len(int'(setting("ec_restart_train", 16000)));
  release_restart(CTRL_RUN);
  ec_wait_lock(bound, "back after the restart under data", took);
  ec_watch_lock = 1;
  ec_check_switch();
endtask

// Hybrid gain and echo delay drift in DATA, 0.1 % and 0.05 cycle a step, with lock watched
task automatic ec_echo_drift(input int steps, input int every);
  real gain0 = u_src.echo_gain();
  ec_watch_lock = 1;
  for (int s = 1; s <= steps; s++) begin
    u_src.set_echo(gain0 * (1.0 + 0.001 * real'(s)));
    u_src.set_echo_delay(0.05 * real'(s));
    wait_decisions(every);
    if (s % 10 == 0)
      $display("[tb] decision %0d: echo gain up %.1f %%, delay %.2f cycles, canceller misadjustment %.1f dB, lock %0d",
               model.n_dec, 0.1 * real'(s), 0.05 * real'(s), ec_misadjustment_db(), model.lock);
  end
  ec_watch_lock = 0;
endtask

// Switch and lock under double talk on fixed banks, then freeze and source writes after the switch
task automatic test_ec_err_switch();
  bit [31:0] d;
  longint took;
  int sh = ec_track_shift();
  ec_err_link(int'(setting("ec_err_train", 16000)));
  ec_wait_lock(int'(setting("ec_err_lock", 14000)) * len_scale, "first lock", took);
  ec_watch_lock = 1;
  ec_check_switch();
  wait_decisions(300);
  ec_check_misadjustment("after the first lock");
  ec_read_all();

  // frozen taps hold, a cleared STATE leaves the source, a cleared enable restarts its gears
  qwr(R_EC_CFG, ec_cfg_word(1, 1, sh, sh, sh, 2, 2));
  wait_decisions(40);
  ec_read_all();
  qwr(R_EC_ERR, 32'h0);
  qwr(R_EC_CFG, ec_cfg_word(0, 0, sh, sh, sh, 2, 2));
  wait_decisions(20);
  qwr(R_EC_CFG, ec_cfg_word(1, 0, sh, sh, sh, 2, 2));
  qwr(R_EC_ERR_GEAR, 32'h0001_DCB0);
  wait_decisions(100);
  if (!model.ec_err_src) fail("a write of EC_ERR undid the switch");
  qrd(R_EC_ERR, d);
  qrd(R_EC_ERR_GEAR, d);
  qwr(R_EC_ERR, EcErrStart);
  qwr(R_EC_ERR_GEAR, EcErrGearStart);
  wait_decisions(100);
  ec_check_misadjustment("after the gear changes");
  $display("[tb] decision %0d: lock %0d, MSE %.3f", model.n_dec, model.lock,
           real'(model.mse) / 65536.0);
  qrd(12'(R_CNT + 4 * CNT_SAT_EC), d);
  read_monitors();
  ec_read_all();
  ec_report_lock_watch();
  min_decisions = 4000;
endtask

// Restart under data after a long run in DATA, with the decisions to lock against the bound
task automatic test_ec_err_restart();
  longint took;
  int bound = int'(setting("ec_restart_lock", 4000));
  ec_err_link(int'(setting("ec_err_train", 16000)));
  ec_wait_lock(int'(setting("ec_err_lock", 14000)), "first lock", took);
  ec_watch_lock = 1;
  ec_check_switch();
  for (int r = 0; r < 2; r++) begin
    ec_restart_under_data(bound, took);
    $display("[tb] restart %0d: lock %0d decisions after the release, bound %0d", r, took, bound);
    wait_decisions(2000 * len_scale / 2);
    ec_check_misadjustment($sformatf("after restart %0d", r));
    $display("[tb] decision %0d: lock %0d, MSE %.3f", model.n_dec, model.lock,
             real'(model.mse) / 65536.0);
  end
  read_monitors();
  ec_read_all();
  ec_report_lock_watch();
  min_decisions = 8000;
endtask

// Cold start of the specification with the far end talking from the first symbol: two-level
// PRBS for 100,000 symbols, then data. Builds with timing recovery take the far end at an
// offset and the loop registers of the timing start-up.
task automatic ec_err_cold_link(input real ppm);
  longint took;
  int budget = int'(setting("ec_cold_lock", 150000));
  ec_check_build();
  acc_startup = "startup_cold.txt";
  src_init(int'(setting("ec_channel", 27)), 0.002);
  if (TR != 0) u_src.set_timing(setting("ec_cold_phase", 0.3), ppm);
  u_src.set_echo_level(setting("ec_echo_db", EchoDb));
  u_tx.start(TxPhase, seed);
  max_cycles = 32 * longint'(budget + 40000) + 200000;
  reset_dut();
  acc_configure(link_channel);
  ec_setup_acquire();
  ec_setup_error_source();
  if (TR != 0) begin
    wr(R_TR_CFG, TrCfgStart);
    wr(R_TR_GEAR, TrGearStart);
    wr(R_TR_ANCHOR, TrAnchorStart);
  end
  ec_trace_every = int'(setting("ec_trace", 1000)) * 5;
  u_src.set_train_len(100000);
  release_restart(acc_ctrl);
  ec_wait_lock(budget, "cold start", took);
  ec_check_switch();
endtask

task automatic test_ec_err_cold(input real ppm);
  ec_err_cold_link(ppm);
  ec_watch_lock = 1;
  wait_decisions(500);
  ec_check_misadjustment("after the cold start");
  $display("[tb] decision %0d: lock %0d, MSE %.3f", model.n_dec, model.lock,
           real'(model.mse) / 65536.0);
  if (TR != 0) tr_check_integrator(ppm, 20.0);
  read_monitors();
  ec_read_all();
  ec_report_lock_watch();
  min_decisions = 10000;
endtask

// Echo path drift in DATA after the cold start, 200 decisions a step in the long run, with lock
// watched from the first step
task automatic test_ec_err_drift();
  longint took;
  ec_err_cold_link(0.0);
  ec_wait_lock(4000, "lock before the drift", took);
  ec_echo_drift(int'(setting("ec_drift_steps", 80)), 10 * len_scale);
  ec_check_misadjustment("after the echo path drift");
  read_monitors();
  ec_read_all();
  ec_report_lock_watch();
  min_decisions = 10000;
endtask
