// TIMING RECOVERY

int tr_kp = 11;  // loop shifts, +TR_KP and +TR_KI override them
int tr_ki = 21;
int tr_en = 1;
int tr_mse_shift = 6;
localparam real TrPpmUnits = 4294.967296;  // integrator units per ppm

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

always @(negedge clk) begin
  if (tr_trace_every > 0 && model.n_dec >= tr_traced_at + tr_trace_every) begin
    tr_traced_at = model.n_dec;
    $display("[tb] decision %0d: state %0d, lock %0d, MSE %.3f, integrator %.1f ppm, phase %.3f, slips %0d",
             model.n_dec, model.seq_state, model.lock, real'(model.mse) / 65536.0,
             -real'(model.tr_integ) / TrPpmUnits, tr_phase_error(), model.tr_slips);
  end
end

function automatic bit [31:0] tr_cfg_word(input int kp, input int ki, input bit en, input int mu0);
  return (32'(mu0 & 255) << 24) | (32'(en) << 16) | (32'(ki & 31) << 8) | 32'(kp & 31);
endfunction

task automatic tr_check_build();
  if (TR == 0) $fatal(1, "test %s needs a build with TR_ENABLE = 1", test_name);
endtask

// Equalizer adaptation of the timing tests, ADAPT_CFG as a number (0 keeps the banks fixed).
// A link that starts at an unknown sampling phase needs its FFE to follow the loop, because a
// fixed bank equalizes only near the phase it was computed for. The DFE stays fixed, since an
// adapted b1 leaves the detector only the precursor to steer on.
function automatic int tr_adapt_cfg();
  return int'(setting("tr_adapt_cfg", 33));
endfunction

// Far end at phase and ppm, the loop on from restart, the equalizer from the channel's fixed
// bank and adapting as tr_adapt_cfg says
task automatic tr_link(input int channel, input real sigma, input real phase, input real ppm,
                       input int cursor, input int mu0 = 0);
  tr_check_build();
  tr_kp = int'(setting("tr_kp", tr_kp));
  tr_ki = int'(setting("tr_ki", tr_ki));
  tr_en = int'(setting("tr_en", tr_en));
  tr_mse_shift = int'(setting("tr_mse_shift", tr_mse_shift));
  phase = setting("tr_phase", phase);
  ppm = setting("tr_ppm", ppm);
  mu0 = int'(setting("tr_mu0", mu0));
  sigma = setting("tr_sigma", sigma);
  channel = int'(setting("tr_channel", channel));
  tr_trace_every = int'(setting("tr_trace", 250));
  src_init(channel, sigma);
  u_src.set_timing(phase, ppm);
  if (EC != 0) u_src.set_echo_level(6.0);
  u_tx.start(9, seed);
  reset_dut();
  tr_restart_link(cursor, mu0, 1);
endtask

// Programs the link in restart and releases it: bank of the cursor, tails, loop, gears and
// adaptation.
// Software turns the loop on once the sequencer reaches tr_en_state, sets CTRL.ADAPT_EN once
// it reaches tr_adapt_state, and holds KI at 31 until tr_ki_state (AGC or below means from
// restart). With the integrator held, the proportional path takes the start-up phase step in
// BLIND without winding the integrator up.
task automatic tr_restart_link(input int cursor, input int mu0, input bit echo_warm);
  int adapt = tr_adapt_cfg();
  int en_state = int'(setting("tr_en_state", SEQ_AGC));
  int adapt_state = int'(setting("tr_adapt_state", SEQ_AGC));
  int ki_state = int'(setting("tr_ki_state", SEQ_AGC));
  int sh_train = int'(setting("tr_gear_train", 12));
  int sh_track = int'(setting("tr_gear_track", 14));
  bit [31:0] gears = (32'(sh_track) << 15) | (32'(sh_track) << 10) | (32'(sh_train + 1) << 5) |
      32'(sh_train);
  bit [31:0] run = CTRL_RUN;
  bit [31:0] st;
  int state;
  bit loop_on = en_state <= SEQ_AGC;
  bit adapt_on = adapt == 0 || adapt_state <= SEQ_AGC;
  bit ki_on = ki_state <= SEQ_AGC;
  longint stop_at;
  configure_link(cursor, tr_mse_shift);

  // The coefficient cases were designed with all three tail sections from N = 16. Without them
  // the slow BLW correction alone meets the long tails, and the error drifts with the symbol mean.
  wr(R_TAIL_CFG, tail_word(16, 16, 16, 3'(int'(setting("tr_tails", 7)))));
  if (setting("tr_train_min", 64) != 64)
    wr(R_TRAIN_CFG, (32'd16 << 16) | 32'(setting("tr_train_min", 64)));
  wr(R_TR_CFG, tr_cfg_word(tr_kp, ki_on ? tr_ki : 31, loop_on ? tr_en : 0, mu0));
  if (EC != 0 && echo_warm) ec_warm_start();
  if (adapt != 0) begin
    wr(R_ADAPT_CFG, 32'(adapt));
    wr(R_GEAR_FFE, gears);
    wr(R_GEAR_DFE, gears);
    wr(R_GEAR_LEN, (32'd4 << 20) | (32'd4 << 10) | 32'd4);
    if (adapt_on) run |= 32'd1 << CTRL_ADAPT_EN;
  end
  start_link(int'(setting("tr_train", 2000)), run);

  // loop, integrator and adaptation on as the sequencer passes their states
  stop_at = model.n_dec + 6000;
  while (!(loop_on && adapt_on && ki_on) && model.n_dec < stop_at) begin
    read_status(st);
    state = int'(st[ST_SEQ+:3]);
    if (state <= SEQ_DATA && ((!loop_on && state >= en_state) || (!ki_on && state >= ki_state)))
    begin
      loop_on |= state >= en_state;
      ki_on |= state >= ki_state;
      qwr(R_TR_CFG, tr_cfg_word(tr_kp, ki_on ? tr_ki : 31, loop_on ? tr_en : 0, mu0));
      $display("[tb] decision %0d: loop %s, KI %0d in state %0d", model.n_dec,
               loop_on ? "on" : "off", ki_on ? tr_ki : 31, state);
    end
    if (!adapt_on && state >= adapt_state && state <= SEQ_DATA) begin
      run |= 32'd1 << CTRL_ADAPT_EN;
      qwr(R_CTRL, run);
      adapt_on = 1;
      $display("[tb] decision %0d: adaptation on in state %0d", model.n_dec, state);
    end
    wait_decisions(1);
  end
endtask

// Integrator against the ppm offset of the far end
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

// Acquisition from a phase or frequency offset to lock
task automatic test_tr_acquire(input real phase, input real ppm);
  bit [31:0] d;
  tr_link(4, 0.002, phase, ppm, 8);
  expect_lock(6000, 0);
  for (int i = 0; i < 6 * len_scale; i++) begin
    wait_decisions(50);
    qrd(R_TR_STATUS, d);
    $display("[tb] decision %0d: integrator %.1f ppm, mean detector %.0f, state %0d, lock %0d",
             model.n_dec, -real'($signed(d)) / TrPpmUnits,
             model.tr_tau_sum / real'(model.tr_tau_count + 1), model.seq_state, model.lock);
    model.tr_tau_sum = 0.0;
    model.tr_tau_count = 0;
  end
  read_status(d);
  if (!d[ST_LOCK]) fail("lock lost after acquisition");
  if (ppm != 0.0) tr_check_integrator(ppm, 40.0);
  else tr_check_integrator(0.0, 40.0);
  qrd(12'(R_CNT + 4 * CNT_SLIP), d);
  qrd(12'(R_CNT + 4 * CNT_SAT_TR), d);
  read_monitors();
  tr_report();
  min_decisions = 600;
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
  tr_check_integrator(200.0, 40.0);
  read_monitors();
  tr_report();
  min_decisions = 2000;
endtask

// Slips between the cursor and the newest tap with a late cursor: advance 2 at -200 ppm takes
// the one-sided form, advance 0 at +200 ppm makes data early. The link restarts for the second
// offset, because a far-end clock never steps by 400 ppm.
task automatic test_tr_cursor_slips();
  bit [31:0] d;
  int cursor = 24;
  tr_link(4, 0.002, 0.1, -200.0, cursor);
  expect_lock(6000, 0);
  wait_decisions(100);
  tr_watch_lock = 1;
  tr_wait_slips(len_scale, 1, 6000 * len_scale);
  if (model.tr_one_sided_count == 0) fail("no interpolant took the one-sided form");
  tr_watch_lock = 0;
  tr_check_integrator(-200.0, 40.0);

  // a new link with the far end at +200 ppm slips the other way
  u_src.set_ppm(200.0);
  tr_restart_link(cursor, 0, 0);
  expect_lock(6000, 0);
  wait_decisions(100);
  tr_watch_lock = 1;
  tr_wait_slips(len_scale, 0, 8000 * len_scale);
  tr_watch_lock = 0;
  tr_check_integrator(200.0, 40.0);

  // cursor 0, where a zero advance between tap 1 and tap 0 makes tap 1 one-sided
  tr_restart_link(0, 0, 0);
  expect_lock(6000, 0);
  tr_wait_slips(1, 0, 8000 * len_scale);
  read_monitors();
  tr_report();
  min_decisions = 4000;
endtask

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

// A long run at 200 ppm with FFE tracking on: the cursor tap stays put and the centroid of the
// taps does not wander against the loop
task automatic test_tr_drift();
  int first[32];
  int now[32];
  longint c0;
  longint c1;
  int cursor = 8;
  tr_link(27, 0.002, 0.2, 200.0, cursor);
  if (tr_adapt_cfg() == 0) fail("tr_drift needs FFE tracking (tr_adapt_cfg)");
  expect_lock(6000, 0);
  wait_decisions(500);
  tr_capture_ffe(first);
  c0 = ffe_centroid(first);
  for (int r = 0; r < 4 * len_scale; r++) begin
    wait_decisions(2500);
    tr_capture_ffe(now);
    c1 = ffe_centroid(now);
    $display("[tb] decision %0d: FFE centroid %.3f taps, cursor word %0d, slips %0d", model.n_dec,
             real'(c1) / 256.0, now[cursor], model.tr_slips);
    if (now[cursor] != first[cursor]) fail("the cursor tap changed with timing recovery on");
    if (c1 - c0 > 128 || c0 - c1 > 128)
      fail($sformatf("FFE centroid moved from %.3f to %.3f taps", real'(c0) / 256.0,
                     real'(c1) / 256.0));
  end
  if (model.tr_slips == 0) fail("no slip during the drift run");
  read_monitors();
  tr_report();
  min_decisions = 5000;
endtask
