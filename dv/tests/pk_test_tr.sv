// TIMING RECOVERY

// Loop registers of the start-up with timing recovery, overridden by link.txt and plusargs
int tr_kp = 10;
int tr_ki = 23;
int tr_en = 1;
int tr_acq_kp = 10;
int tr_acq_ki = 17;
int tr_acq_len = 0;  // units of 64 decisions, 0 for through SYNC
int tr_gear_en = 1;
int tr_anchor_en = 1;
int tr_anchor_shift = 4;
int tr_mse_shift = 6;
localparam real TrPpmUnits = 4294.967296;  // integrator units per ppm
localparam real TrTolerancePpm = 20.0;  // integrator tolerance after TrSettleDecisions
localparam int TrSettleDecisions = 30000;

bit tr_watch_lock = 0;  // fail on any fall of lock while set
int tr_lock_drops = 0;

always @(negedge clk) begin
  if (tr_watch_lock && model.lock == 0 && !model.restart_q) begin
    tr_lock_drops++;
    if (tr_lock_drops == 1) fail("lock dropped while the loop tracks");
  end
end

// Loop trace every tr_trace decisions: MSE, integrator and the sampling phase of the newest
// interpolant on the far-end clock, in samples from the instants the fixed banks were made for
int tr_trace_every = 0;
longint tr_traced_at = 0;

function automatic real tr_phase_error();
  longint offset = u_src.sample_count() - model.samp_num;
  real at = real'(model.tr_b_next + offset) + real'(model.tr_mu_next) / 4294967296.0;
  real far = u_src.origin_point / 16.0 +
      (at - real'(u_src.origin_index) + u_src.timing_phase) * (1.0 + u_src.timing_ppm * 1e-6);
  return far - $floor(far + 0.5);
endfunction

function automatic real tr_integ_ppm();
  return -real'(model.tr_integ) / TrPpmUnits;
endfunction

always @(negedge clk) begin
  if (tr_trace_every > 0 && model.n_dec >= tr_traced_at + tr_trace_every) begin
    tr_traced_at = model.n_dec;
    $display("[tb] decision %0d: state %0d, lock %0d, MSE %.3f, integrator %.1f ppm, phase %.3f, slips %0d",
             model.n_dec - tr_n0, model.seq_state, model.lock, real'(model.mse) / 65536.0,
             tr_integ_ppm(), tr_phase_error(), model.tr_slips);
  end
end

// SETTLING OF THE INTEGRATOR
// Follows the model's integrator after every decision from restart release: the state changes,
// the last decision outside the tolerance and the range from a given decision on.
longint tr_n0 = 0;  // model decision count at restart release
bit tr_follow = 0;
real tr_target = 0.0;
longint tr_seen_dec = 0;
longint tr_outside_at = 0;  // decisions from release to the last one outside the tolerance
real tr_sync_end_ppm = 0.0;
longint tr_sync_end_at = -1;
longint tr_lock_at = -1;
longint tr_range_from = 1 << 30;
real tr_range_min = 1e9;
real tr_range_max = -1e9;
int tr_prev_state = 0;

always @(negedge clk) begin
  if (tr_follow && model.n_dec != tr_seen_dec) begin
    longint d;
    real p;
    tr_seen_dec = model.n_dec;
    d = model.n_dec - tr_n0;
    p = tr_integ_ppm();
    if (p - tr_target > TrTolerancePpm || tr_target - p > TrTolerancePpm) tr_outside_at = d;
    if (tr_sync_end_at < 0 && tr_prev_state <= SEQ_SYNC && model.seq_state == SEQ_TRAIN) begin
      tr_sync_end_at = d;
      tr_sync_end_ppm = p;
    end
    if (tr_lock_at < 0 && model.lock) tr_lock_at = d;
    if (d >= tr_range_from) begin
      if (p < tr_range_min) tr_range_min = p;
      if (p > tr_range_max) tr_range_max = p;
    end
    tr_prev_state = model.seq_state;
  end
end

task automatic tr_follow_start(input real ppm);
  tr_follow = 1;
  tr_target = ppm;
  tr_seen_dec = model.n_dec;
  tr_outside_at = 0;
  tr_sync_end_at = -1;
  tr_lock_at = -1;
  tr_range_from = 1 << 30;
  tr_range_min = 1e9;
  tr_range_max = -1e9;
  tr_prev_state = model.seq_state;
endtask

// REGISTER WORDS
function automatic bit [31:0] tr_cfg_word(input int kp, input int ki, input bit en, input int mu0);
  return (32'(mu0 & 255) << 24) | (32'(en) << 16) | (32'(ki & 31) << 8) | 32'(kp & 31);
endfunction

function automatic bit [31:0] tr_gear_word(input int kp, input int ki, input bit en,
                                           input int len);
  return (32'(len & 'hFFF) << 20) | (32'(en) << 16) | (32'(ki & 31) << 8) | 32'(kp & 31);
endfunction

function automatic bit [31:0] tr_anchor_word(input int shift, input bit en);
  return (32'(en) << 16) | 32'(shift & 31);
endfunction

task automatic tr_check_build();
  if (TR == 0) $fatal(1, "test %s needs a build with TR_ENABLE = 1", test_name);
endtask

task automatic tr_read_settings();
  tr_kp = int'(setting("tr_kp", tr_kp));
  tr_ki = int'(setting("tr_ki", tr_ki));
  tr_en = int'(setting("tr_en", tr_en));
  tr_acq_kp = int'(setting("tr_acq_kp", tr_acq_kp));
  tr_acq_ki = int'(setting("tr_acq_ki", tr_acq_ki));
  tr_acq_len = int'(setting("tr_acq_len", tr_acq_len));
  tr_gear_en = int'(setting("tr_gear_en", tr_gear_en));
  tr_anchor_en = int'(setting("tr_anchor_en", tr_anchor_en));
  tr_anchor_shift = int'(setting("tr_anchor_shift", tr_anchor_shift));
  tr_mse_shift = int'(setting("tr_mse_shift", tr_mse_shift));
  tr_trace_every = int'(setting("tr_trace", 250));
endtask

// Loop registers, written while restart is held
task automatic tr_write_loop(input int mu0);
  wr(R_TR_CFG, tr_cfg_word(tr_kp, tr_ki, tr_en, mu0));
  wr(R_TR_GEAR, tr_gear_word(tr_acq_kp, tr_acq_ki, tr_gear_en, tr_acq_len));
  wr(R_TR_ANCHOR, tr_anchor_word(tr_anchor_shift, tr_anchor_en));
endtask

// Equalizer adaptation of the fixed-bank timing tests, ADAPT_CFG as a number (0 keeps the
// banks fixed). A fixed bank equalizes only near the phase it was computed for, so the FFE
// follows the loop.
int tr_adapt_force = -1;  // set by the tests that adapt every group

function automatic int tr_adapt_cfg();
  if (tr_adapt_force >= 0) return tr_adapt_force;
  return int'(setting("tr_adapt_cfg", 35));
endfunction

// Adaptation gears of the fixed-bank tests, a group's shifts raised by finer
function automatic bit [31:0] tr_gears(input int train, input int track, input int finer);
  return (32'(track + finer) << 15) | (32'(track + finer) << 10) | (32'(train + finer + 1) << 5) |
      32'(train + finer);
endfunction

// Far end at phase and ppm, the link from the channel's fixed bank
task automatic tr_link(input int channel, input real sigma, input real phase, input real ppm,
                       input int cursor, input int mu0 = 0);
  tr_check_build();
  tr_read_settings();
  phase = setting("tr_phase", phase);
  ppm = setting("tr_ppm", ppm);
  mu0 = int'(setting("tr_mu0", mu0));
  sigma = setting("tr_sigma", sigma);
  channel = int'(setting("tr_channel", channel));
  src_init(channel, sigma);
  u_src.set_timing(phase, ppm);
  if (EC != 0) u_src.set_echo_level(6.0);
  u_tx.start(9, seed);
  reset_dut();
  $display("[tb] channel %0d, far end at phase %.3f sample and %.1f ppm, cursor %0d", channel,
           phase, ppm, cursor);
  tr_restart_link(cursor, mu0, 1);
endtask

// Programs the link in restart and releases it: bank of the cursor, tails, loop registers and
// adaptation. Nothing is written after the release.
task automatic tr_restart_link(input int cursor, input int mu0, input bit echo_warm);
  int adapt = tr_adapt_cfg();
  int sh_train = int'(setting("tr_gear_train", 12));
  int sh_track = int'(setting("tr_gear_track", 14));
  bit [31:0] run = CTRL_RUN;
  configure_link(cursor, tr_mse_shift);

  // The coefficient cases were designed with all three tail sections from N = 16. Without them
  // the slow BLW correction alone meets the long tails, and the error drifts with the symbol mean.
  wr(R_TAIL_CFG, tail_word(16, 16, 16, 3'(int'(setting("tr_tails", 7)))));
  if (setting("tr_train_min", 64) != 64)
    wr(R_TRAIN_CFG, (32'd16 << 16) | 32'(setting("tr_train_min", 64)));
  tr_write_loop(mu0);
  if (EC != 0 && echo_warm) ec_warm_start();
  if (adapt != 0) begin
    wr(R_ADAPT_CFG, 32'(adapt));
    wr(R_GEAR_FFE, tr_gears(sh_train, sh_track, 0));
    wr(R_GEAR_DFE, tr_gears(sh_train, sh_track, 2));
    wr(R_GEAR_GAIN, tr_gears(sh_train, sh_track, 5));
    wr(R_GEAR_POLE, tr_gears(sh_train, sh_track, 10));
    wr(R_GEAR_LEN, (32'd4 << 20) | (32'd4 << 10) | 32'd4);
    run |= 32'd1 << CTRL_ADAPT_EN;
  end
  start_link(int'(setting("tr_train", 2000)), run);
  tr_n0 = model.n_dec;
endtask

// Integrator against the ppm offset of the far end, read through TR_STATUS
task automatic tr_check_integrator(input real ppm, input real tolerance_ppm);
  bit [31:0] d;
  real seen;
  qrd(R_TR_STATUS, d);
  seen = -real'($signed(d)) / TrPpmUnits;
  $display("[tb] loop integrator %0d, %.1f ppm against %.1f ppm", $signed(d), seen, ppm);
  if (seen - ppm > tolerance_ppm || ppm - seen > tolerance_ppm)
    fail($sformatf("integrator at %.1f ppm, far end at %.1f ppm", seen, ppm));
endtask

task automatic tr_report();
  $display("[tb] slips %0d (advance 2: %0d, advance 0: %0d), closest %0d interpolants apart, %0d one-sided",
           model.tr_slips, model.tr_slips_up, model.tr_slips_down, model.tr_min_slip_gap,
           model.tr_one_sided_count);
  if (model.tr_slips > 1 && model.tr_min_slip_gap < 64)
    fail($sformatf("slips %0d interpolants apart", model.tr_min_slip_gap));
endtask

// Runs to a decision count from release, reading TR_STATUS now and then for the model to check
task automatic tr_run_to(input longint decisions, input int every = 1000);
  bit [31:0] d;
  while (model.n_dec - tr_n0 < decisions && errors == 0) begin
    wait_decisions(every);
    qrd(R_TR_STATUS, d);
  end
endtask

// Acquisition from a phase or frequency offset to lock, then the integrator against the offset.
// A run of TrSettleDecisions or more is held to the tolerance of the specification, a shorter one
// only reports the integrator.
task automatic test_tr_acquire(input real phase, input real ppm);
  bit [31:0] d;
  longint length = longint'(setting("tr_acquire_len", 3000)) * len_scale;
  tr_link(4, 0.002, phase, ppm, 8);
  tr_follow_start(ppm);
  expect_lock(6000, 0);
  if (length > TrSettleDecisions) length = TrSettleDecisions;
  tr_range_from = length - 1000;
  tr_run_to(length);
  read_status(d);
  if (!d[ST_LOCK]) fail("lock lost after acquisition");
  tr_check_integrator(ppm, (length >= TrSettleDecisions) ? TrTolerancePpm : 400.0);
  qrd(12'(R_CNT + 4 * CNT_SLIP), d);
  qrd(12'(R_CNT + 4 * CNT_SAT_TR), d);
  read_monitors();
  tr_report();
  tr_settle_report(ppm, phase, length);
  min_decisions = 600;
endtask

task automatic tr_settle_report(input real ppm, input real phase, input longint length);
  $display("RESULT tr_settle ppm %.0f phase %.3f lock %0d sync_end %0d sync_end_ppm %.1f within_20ppm_from %0d last_1000 %.1f %.1f decisions %0d slips %0d",
           ppm, phase, tr_lock_at, tr_sync_end_at, tr_sync_end_ppm, tr_outside_at, tr_range_min,
           tr_range_max, length, model.tr_slips);
endtask

// Acquisition at a frequency offset from a random far-end phase over TrSettleDecisions
// decisions in the long run, with the integrator held to the tolerance from then on
task automatic test_tr_settle(input real ppm);
  bit [31:0] d;
  real phase = real'($urandom % 2000) / 1000.0;
  longint length = (len_scale > 1) ? TrSettleDecisions + 2000 :
      longint'(setting("tr_settle_short", 6000));
  tr_link(4, 0.002, phase, ppm, 8);
  tr_follow_start(ppm);
  expect_lock(6000, 0);
  tr_range_from = length - 2000;
  tr_run_to(length);
  read_status(d);
  if (!d[ST_LOCK]) fail("lock lost after acquisition");
  if (length >= TrSettleDecisions) begin
    tr_check_integrator(ppm, TrTolerancePpm);
    if (tr_outside_at > TrSettleDecisions)
      fail($sformatf("integrator outside %.0f ppm of the offset at decision %0d",
                     TrTolerancePpm, tr_outside_at));
  end else tr_check_integrator(ppm, 400.0);
  read_monitors();
  tr_report();
  tr_settle_report(ppm, phase, length);
  min_decisions = 2000;
endtask

// Waits for slips of one kind with lock held throughout, reading the slip counter around each
task automatic tr_wait_slips(input int count, input bit advance_two, input int max_decisions);
  longint target = (advance_two ? model.tr_slips_up : model.tr_slips_down) + count;
  longint stop_at = model.n_dec + max_decisions;
  bit [31:0] d;
  while ((advance_two ? model.tr_slips_up : model.tr_slips_down) < target &&
         model.n_dec < stop_at) begin
    wait_decisions(16);
    if (model.tr_last_slip_cyc > cyc - 600) qrd(12'(R_CNT + 4 * CNT_SLIP), d);
  end
  if ((advance_two ? model.tr_slips_up : model.tr_slips_down) < target)
    fail($sformatf("%0d slips of advance %0d did not come within %0d decisions", count,
                   advance_two ? 2 : 0, max_decisions));
endtask

// Basepoint slips at full ppm after lock: bit-exact, lock held, latency checked every decision
task automatic test_tr_slip();
  bit [31:0] d;
  tr_link(27, 0.002, 0.3, 200.0, 8);
  expect_lock(6000, 0);
  wait_decisions(200);
  tr_watch_lock = 1;
  tr_wait_slips(2 * len_scale, 0, 6000 * len_scale);
  tr_watch_lock = 0;
  read_status(d);
  tr_check_integrator(200.0, 400.0);
  read_monitors();
  tr_report();
  min_decisions = 2000;
endtask

// Slips at full ppm of either sign with every group adapting, the tails converged first. The
// fixed bank carries the tails the channel was designed with, and they adapt from lock on.
task automatic test_tr_slip_tails(input real ppm);
  bit [31:0] d;
  bit advance_two = ppm < 0.0;
  tr_adapt_force = int'(setting("tr_adapt_all", 47));
  tr_link(4, 0.002, 0.3, ppm, 8);
  expect_lock(6000, 0);
  wait_decisions(int'(setting("tr_converge", 3000)));
  read_status(d);
  if (!d[ST_LOCK]) fail("no lock after the tails converged");
  tr_watch_lock = 1;
  tr_wait_slips(2 * len_scale, advance_two, 8000 * len_scale);
  wait_decisions(200);
  tr_watch_lock = 0;
  read_monitors();
  tr_report();
  $display("RESULT tr_slip_tails ppm %.0f slips %0d lock_drops %0d latency %0d..%0d", ppm,
           model.tr_slips, tr_lock_drops, lat_min, lat_max);
  min_decisions = 4000;
endtask

// Slips between the cursor and the newest tap with a late cursor: advance 2 at -200 ppm takes
// the one-sided form, advance 0 at +200 ppm makes data early. The link restarts for the second
// offset, because a far-end clock never steps by 400 ppm.
task automatic test_tr_cursor_slips();
  bit [31:0] d;
  int cursor = 24;
  int settle = int'(setting("tr_converge", 3000));
  tr_link(4, 0.002, 0.1, -200.0, cursor);
  expect_lock(6000, 0);
  wait_decisions(settle);
  tr_watch_lock = 1;
  tr_wait_slips(len_scale, 1, 6000 * len_scale);
  if (model.tr_one_sided_count == 0) fail("no interpolant took the one-sided form");
  tr_watch_lock = 0;
  qrd(R_TR_STATUS, d);

  // new link at +200 ppm
  u_src.set_ppm(200.0);
  tr_restart_link(cursor, 0, 0);
  expect_lock(6000, 0);
  wait_decisions(settle);
  tr_watch_lock = 1;
  tr_wait_slips(len_scale, 0, 8000 * len_scale);
  tr_watch_lock = 0;
  qrd(R_TR_STATUS, d);
  read_monitors();
  tr_report();
  min_decisions = 4000;
endtask

// A slip of advance 0 at cursor 0, where a zero advance between tap 1 and tap 0 makes tap 1
// one-sided
task automatic test_tr_cursor0_slips();
  tr_link(4, 0.002, 0.1, 200.0, 0);
  expect_lock(6000, 0);
  tr_wait_slips(1, 0, 8000 * len_scale);
  read_monitors();
  tr_report();
  min_decisions = 4000;
endtask

// COLD START
// Registers and bank words of the cold start case, every row during restart and CTRL last.
// No coefficient case of the channel is read.
task automatic tr_cold_configure(input string file, output bit [31:0] ctrl_value,
                                 output int cursor);
  int fd;
  int count;
  int line_no = 1;
  bit [31:0] offset;
  bit [31:0] value;
  string name;
  string line;
  string path = $sformatf("%s/adapt/%s", cases_dir, file);
  int train_min = int'(setting("tr_cold_train_min", -1));
  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "cannot open %s", path);
  if ($fgets(line, fd) == 0 || line.substr(0, 1) != "//") $fatal(1, "no header in %s", path);
  wr(R_CTRL, 32'd1 << CTRL_RESTART);
  for (int i = 0; i < BANK_WORDS; i++) bank_buf[i] = 0;
  ctrl_value = 0;
  cursor = -1;
  while (!$feof(fd)) begin
    if ($fgets(line, fd) == 0) break;
    line_no++;
    if (line.len() < 2) continue;
    count = $sscanf(line, "%h %h %s", offset, value, name);
    if (count != 3) $fatal(1, "%s line %0d not understood: %s", path, line_no, line);
    if (name == "CTRL") ctrl_value = value;
    else if (offset >= R_SHADOW && offset < R_SHADOW + 4 * BANK_WORDS)
      bank_buf[(offset-R_SHADOW)/4] = int'(sext(longint'(value[23:0]), 24));
    else begin
      if (name == "TRAIN_CFG" && train_min >= 0) value[15:0] = 16'(train_min);
      if (name == "CURSOR") cursor = int'(value[4:0]);
      wr(12'(offset), value);
    end
  end
  $fclose(fd);
  if (cursor < 0 || ctrl_value == 0) $fatal(1, "%s has no CURSOR or CTRL row", path);
  write_shadow();
  commit_and_wait(1);
endtask

// A cold start of the timing build at a frequency offset: one cursor tap, the reset AGC gain,
// every group adapting and the loop registers of the start-up, to lock within the symbol limit
// and with lock held to the end of the run
task automatic test_tr_cold(input real ppm);
  bit [31:0] ctrl_value;
  bit [31:0] d;
  int cursor;
  int channel = int'(setting("tr_cold_channel", 4));
  real sigma = setting("tr_cold_sigma", 0.003);
  real phase = real'($urandom % 2000) / 1000.0;
  longint limit = longint'(setting("tr_cold_limit", 150000));
  longint after = longint'(setting("tr_cold_after", 2000)) * len_scale;
  longint train = longint'(setting("tr_cold_train", 80000));
  longint lock_at;
  tr_check_build();
  tr_read_settings();
  tr_trace_every = int'(setting("tr_cold_trace", 2000));
  src_init(channel, sigma);
  u_src.set_timing(phase, ppm);
  if (EC != 0) u_src.set_echo_level(6.0);
  u_tx.start(9, seed);
  reset_dut();
  tr_cold_configure(file_setting("tr_cold_startup", "startup_cold.txt"), ctrl_value, cursor);
  tr_write_loop(0);
  if (EC != 0) ec_warm_start();
  u_src.set_train_len(int'(train));
  max_cycles = cyc + 32 * (limit + after + 4000);
  $display("[tb] cold start on channel %0d, far end at phase %.3f sample and %.1f ppm", channel,
           phase, ppm);
  release_restart(ctrl_value);
  tr_n0 = model.n_dec;
  tr_follow_start(ppm);
  while (!model.lock && model.n_dec - tr_n0 < limit && errors == 0)
    tr_run_to(model.n_dec - tr_n0 + 1024, 1024);
  lock_at = tr_lock_at;
  if (tr_lock_at < 0) fail($sformatf("no lock within %0d symbols", limit));
  else begin
    tr_watch_lock = 1;
    tr_range_from = tr_lock_at;
    tr_run_to(tr_lock_at + after);
    tr_watch_lock = 0;
  end
  read_status(d);
  qrd(R_TR_STATUS, d);
  read_monitors();
  tr_report();
  $display("RESULT tr_cold ppm %.0f phase %.3f channel %0d lock %0d limit %0d sync_end %0d sync_end_ppm %.1f after_lock %.1f %.1f lock_drops %0d slips %0d",
           ppm, phase, channel, lock_at, limit, tr_sync_end_at, tr_sync_end_ppm, tr_range_min,
           tr_range_max, tr_lock_drops, model.tr_slips);
  min_decisions = 1000;
endtask

function automatic string file_setting(input string name, input string fallback);
  string v = fallback;
  void'($value$plusargs($sformatf("%s=%%s", name.toupper()), v));
  return v;
endfunction

// DRIFT
// Captures the active bank and returns its FFE words
task automatic tr_capture_ffe(output int words[32]);
  bit [31:0] st;
  bit [31:0] d;
  longint limit;
  qwr(R_CMD, 32'd1 << CMD_CAPTURE);
  limit = cyc + 400;
  do qrd(R_STATUS, st); while (st[ST_CAPTURE_PEND] && cyc < limit);
  if (st[ST_CAPTURE_PEND]) fail("capture still pending");
  for (int j = 0; j < 32; j++) begin
    qrd(12'(R_SHADOW + 4 * j), d);
    words[j] = int'(sext(longint'(d[23:0]), 24));
  end
  qwr(R_EVENT, 32'h3F);
endtask

// Energy centroid of the FFE taps in units of 1/256 tap
function automatic longint ffe_centroid(input int words[32]);
  real energy = 0.0;
  real moment = 0.0;
  for (int j = 0; j < 32; j++) begin
    real c = real'(words[j]);
    energy += c * c;
    moment += c * c * real'(j);
  end
  if (energy == 0.0) return 0;
  return longint'(moment / energy * 256.0);
endfunction

// A long run at 200 ppm with every group adapting: the FFE centroid stays within half a tap of
// its value at the end of TRAIN
task automatic test_tr_drift();
  int first[32];
  int now[32];
  longint c0;
  longint c1;
  longint lo;
  longint hi;
  bit [31:0] st;
  int cursor = 8;
  int rounds = int'(setting("tr_drift_rounds", 4)) * len_scale;
  tr_adapt_force = int'(setting("tr_adapt_all", 47));
  tr_link(27, 0.002, 0.2, 200.0, cursor);
  if (tr_adapt_cfg() == 0) fail("tr_drift needs adaptation (tr_adapt_cfg)");
  do begin
    wait_decisions(2);
    read_status(st);
  end while (st[ST_SEQ+:3] != SEQ_DATA && model.n_dec - tr_n0 < 6000);
  if (st[ST_SEQ+:3] != SEQ_DATA) fail("TRAIN did not end");
  tr_capture_ffe(first);
  c0 = ffe_centroid(first);
  lo = c0;
  hi = c0;
  $display("[tb] decision %0d: FFE centroid %.3f taps at the end of TRAIN", model.n_dec - tr_n0,
           real'(c0) / 256.0);
  for (int r = 0; r < rounds; r++) begin
    wait_decisions(2500);
    tr_capture_ffe(now);
    c1 = ffe_centroid(now);
    if (c1 < lo) lo = c1;
    if (c1 > hi) hi = c1;
    $display("[tb] decision %0d: FFE centroid %.3f taps, cursor word %0d, integrator %.1f ppm, slips %0d",
             model.n_dec - tr_n0, real'(c1) / 256.0, now[cursor], tr_integ_ppm(),
             model.tr_slips);
    if (c1 - c0 > 128 || c0 - c1 > 128)
      fail($sformatf("FFE centroid moved from %.3f to %.3f taps", real'(c0) / 256.0,
                     real'(c1) / 256.0));
  end
  if (model.tr_slips == 0) fail("no slip during the drift run");
  read_monitors();
  tr_report();
  $display("RESULT tr_drift decisions %0d slips %0d centroid_train_end %.3f range %.3f %.3f",
           model.n_dec - tr_n0, model.tr_slips, real'(c0) / 256.0, real'(lo) / 256.0,
           real'(hi) / 256.0);
  min_decisions = 5000;
endtask

// VARIANTS OF THE LOOP REGISTERS
// An acquisition gear of fixed length and a stronger anchor, bit-exact through lock
task automatic test_tr_gear_len();
  tr_acq_len = 12;
  tr_anchor_shift = 2;
  test_tr_acquire(0.7, -100.0);
endtask

// The anchor off: c_K and b1 keep the words of the committed bank while the rest adapts
task automatic test_tr_hold();
  int first[32];
  int now[32];
  bit [31:0] d;
  int cursor = 8;
  tr_anchor_en = 0;
  tr_gear_en = 0;
  tr_adapt_force = int'(setting("tr_adapt_all", 47));
  tr_link(4, 0.002, 0.2, 100.0, cursor);
  expect_lock(6000, 0);
  tr_capture_ffe(first);
  if (first[cursor] != link_words[cursor]) fail("the cursor tap moved before lock");
  wait_decisions(2000);
  tr_capture_ffe(now);
  qrd(12'(R_SHADOW + 4 * W_DFE), d);
  $display("[tb] cursor word %0d, b1 word %0d, committed %0d and %0d", now[cursor],
           int'(sext(longint'(d[23:0]), 24)), link_words[cursor], link_words[W_DFE]);
  if (now[cursor] != link_words[cursor]) fail("the cursor tap adapted with the anchor off");
  if (int'(sext(longint'(d[23:0]), 24)) != link_words[W_DFE])
    fail("b1 adapted with the anchor off");
  if (now[cursor+1] == first[cursor+1] && now[cursor-1] == first[cursor-1])
    fail("the taps next to the cursor did not adapt");
  read_monitors();
  tr_report();
  min_decisions = 2000;
endtask
