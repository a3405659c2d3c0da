// TAIL SECTIONS, ADAPTATION AND PROPOSALS

localparam bit [31:0] CTRL_ADAPT = (32'd1 << CTRL_ADAPT_EN) | (32'd1 << CTRL_SNAP_EN);
localparam bit [7:0] AD_FFE = 8'h01;
localparam bit [7:0] AD_DFE = 8'h02;
localparam bit [7:0] AD_GAIN = 8'h04;
localparam bit [7:0] AD_POLE = 8'h08;
localparam bit [7:0] AD_BLIND = 8'h10;
localparam bit [7:0] AD_TRACK = 8'h20;
localparam bit [7:0] AD_DFE_HOLD = 8'h40;
localparam bit [7:0] AD_GEAR_TRAIN = 8'h80;
localparam bit [2:0] TAILS_ALL = 3'b111;

// FIELD WORDS
function automatic bit [31:0] tail_word(input int n1, input int n2, input int nb,
                                        input bit [2:0] enables, input int sat_limit = 0,
                                        input int bq_shift = 0);
  return 32'(n1 - 1) | (32'(n2 - 1) << 4) | (32'(nb - 1) << 8) | (32'(bq_shift) << 12) |
      (32'(enables) << 16) | (32'(sat_limit) << 24);
endfunction

function automatic bit [31:0] adapt_word(input bit [7:0] flags, input int gain_start = 0,
                                         input int pole_start = 0);
  return 32'(flags) | (32'(gain_start) << 8) | (32'(pole_start) << 16);
endfunction

function automatic bit [31:0] gear_word(input int g0, input int g1, input int g2, input int g3);
  return 32'(g0) | (32'(g1) << 5) | (32'(g2) << 10) | (32'(g3) << 15);
endfunction

function automatic bit [31:0] gear_len_word(input int l0, input int l1, input int l2);
  return 32'(l0) | (32'(l1) << 10) | (32'(l2) << 20);
endfunction

function automatic bit [31:0] freeze_word(input int thr, input int hold);
  return 32'(thr) | (32'(hold) << 16);
endfunction

function automatic int pole_word(input real r);
  return int'(r * 4194304.0);
endfunction

// Register writes given on the command line, applied after a test's own configuration, so a
// run can try other settings without a rebuild (+OVR0=0a8:00000fff and so on)
task automatic apply_overrides();
  string arg;
  bit [31:0] a;
  bit [31:0] v;
  for (int i = 0; i < 8; i++) begin
    if (!$value$plusargs($sformatf("OVR%0d=%%s", i), arg)) continue;
    if ($sscanf(arg, "%h:%h", a, v) != 2) $fatal(1, "bad override %s", arg);
    $display("[tb] override 0x%03h = 0x%08h", a, v);
    wr(12'(a), v);
  end
endtask

function automatic int plus_int(input string name, input int fallback);
  int v;
  if ($value$plusargs({name, "=%d"}, v)) return v;
  return fallback;
endfunction

// BANK HELPERS
// S takes A, then every word is read and compared with the model
task automatic capture_read();
  bit [31:0] st;
  bit [31:0] d;
  longint limit;
  qwr(R_CMD, 32'd1 << CMD_CAPTURE);
  limit = cyc + 400;
  do begin
    qrd(R_STATUS, st);
  end while (st[ST_CAPTURE_PEND] && cyc < limit);
  if (st[ST_CAPTURE_PEND]) fail("capture still pending");
  for (int i = 0; i < BANK_WORDS; i++) rd(12'(R_SHADOW + 4 * i), d);
  qrd(R_EVENT, d);
  qwr(R_EVENT, 32'h3F);
endtask

// Cursor tap of one and the starting poles of the tail sections
task automatic startup_bank(input int cursor);
  for (int i = 0; i < BANK_WORDS; i++) bank_buf[i] = 0;
  bank_buf[cursor] = 'h20_0000;
  bank_buf[W_P1] = pole_word(0.95);
  bank_buf[W_P2] = pole_word(0.80);
  bank_buf[W_A1] = pole_word(-1.60);
  bank_buf[W_A2] = pole_word(0.63);
endtask

task automatic gears_default();
  wr(R_GEAR_FFE, gear_word(10, 11, 12, 13));
  wr(R_GEAR_DFE, gear_word(31, 11, 12, 13));
  wr(R_GEAR_GAIN, gear_word(15, 16, 17, 18));
  wr(R_GEAR_POLE, gear_word(18, 19, 20, 21));
  wr(R_GEAR_LEN, gear_len_word(8, 8, 16));
endtask

// Configuration and initial bank of a blind start, committed while restart holds
task automatic adapt_configure(input int cursor, input bit [7:0] flags);
  wr(R_CTRL, CTRL_ADAPT | (32'd1 << CTRL_RESTART));
  wr(R_MSE_CFG, 4);
  wr(R_AGC_LEN, 768);
  wr(R_AGC_TARGET, 32'h1000);
  wr(R_TRAIN_CFG, (32'd16 << 16) | 32'd1024);
  wr(R_TAIL_CFG, tail_word(16, 16, 16, TAILS_ALL));
  wr(R_ADAPT_CFG, adapt_word(flags, 2, 6));
  gears_default();
  wr(R_CURSOR, cursor);
  apply_overrides();
  startup_bank(cursor);
  load_bank();
endtask

// Fixed bank of the coefficient case with its tails, adaptation off until the test starts it
task automatic tails_link(input int channel, input real sigma, input bit [2:0] enables);
  src_init(channel, sigma);
  reset_dut();
  configure_link(8);
  wr(R_TAIL_CFG, tail_word(16, 16, 16, enables));
endtask

// The cursor tap of the blind start sits on the peak of the channel's pulse, which falls on an
// even T/2 offset for the cases sampled at phase 0. On an odd offset two symbols share the tap
// and the blind start can settle on the inverted sequence.
localparam int START_CURSOR = 9;

task automatic report_engine();
  $display("[tb] engine: %0d proposals, %0d accepted, %0d projected, %0d rejected, %0d frozen, %0d tail clears, %0d rides, %0d discriminant sign changes",
           model.n_prop, model.n_accept, model.n_project, model.n_reject, model.n_frozen,
           model.n_tail_clear, model.rides, model.disc_sign_changes);
endtask

// START-UP
// Cold start from a single cursor tap through every state to lock, on a benign channel. The DFE
// is held through BLIND and SYNC, the gears count from TRAIN and SYNC tolerates a few failed
// predictions. With a negative tap the blind start equalizes upside down, so the first seed
// fails, the second one synchronizes with the inverted polarity and TRAIN turns the tap over.
task automatic cold_start(input bit inverted);
  bit [31:0] d;
  bit dfe_moved = 0;
  bit gear_early = 0;
  bit [7:0] seen = 0;
  int cursor = plus_int("CURSOR", START_CURSOR);
  string polarity[2] = '{"true", "inverted"};
  src_init(plus_int("CH", 4), 0.002);
  reset_dut();
  adapt_configure(cursor, AD_FFE | AD_DFE | AD_GAIN | AD_POLE | AD_BLIND | AD_TRACK |
                  AD_DFE_HOLD | AD_GEAR_TRAIN);
  if (inverted) begin
    bank_buf[cursor] = -'h20_0000;
    load_bank();
  end
  wr(R_TRAIN_CFG, (32'd4 << 24) | (32'd32 << 16) | 32'd1024);
  apply_overrides();
  start_link(8000, plus_int("CTRL", CTRL_ADAPT));
  while (model.seq_state <= SEQ_SYNC && model.n_dec < 12000) begin
    seen[model.seq_state] = 1;
    wait_decisions(1);
    for (int j = 0; j < 16; j++) if (model.bank_a[W_DFE+j] != 0) dfe_moved = 1;
    if (model.adapt_c != 0) gear_early = 1;
    if (model.n_dec % 64 == 0) read_status(d);
  end
  if (model.seq_state != SEQ_TRAIN) fail("SYNC did not hand over to TRAIN");
  for (int st = SEQ_AGC; st <= SEQ_SYNC; st++)
    if (!seen[st]) fail($sformatf("state %0d was never seen on the way to TRAIN", st));
  if (dfe_moved) fail("the DFE moved before TRAIN with DFE_HOLD set");
  if (gear_early) fail("the gear count ran before TRAIN with GEAR_TRAIN set");
  $display("[tb] TRAIN after %0d decisions, %0d seeds dropped, polarity %0s", model.n_dec,
           model.n_seed_drops, polarity[model.sync_inv]);
  if (inverted && (model.n_seed_drops == 0 || !model.sync_inv))
    fail("the upside-down start did not synchronize with the inverted polarity");
  if (!inverted && model.sync_inv) fail("synchronized with the inverted polarity");
  expect_lock(plus_int("LOCK_WITHIN", 9000) * len_scale, 0);
  capture_read();
  for (int i = 0; i < 10; i++) begin
    wait_decisions(40);
    read_status(d);
  end
  capture_read();
  read_monitors();
  report_engine();
  if (model.n_accept == 0) fail("no proposal was accepted");
  if (model.bank_a[W_G1] == 0 && model.bank_a[W_G2] == 0) fail("the tail gains never moved");
  if (model.bank_a[W_P1] == pole_word(0.95) && model.bank_a[W_P2] == pole_word(0.80))
    fail("the poles never moved");
  if (model.bank_a[cursor] <= 0) fail($sformatf("cursor tap %0d at lock", model.bank_a[cursor]));
  min_decisions = 2000;
endtask

task automatic test_adapt_startup();
  cold_start(0);
endtask

task automatic test_adapt_startup_inverted();
  cold_start(1);
endtask

// FIXED TAILS
// Banks of the float model with their tail gains and poles, sections switched at every offset
// around a boundary
task automatic test_tails_fixed();
  int offsets[6] = '{-9, -8, -1, 0, 1, -20};
  bit [31:0] d;
  tails_link((BIQUAD != 0) ? 33 : 4, 0.002, TAILS_ALL);
  start_link(600);
  expect_lock(1500);
  wait_decisions(100 * len_scale);
  read_monitors();
  for (int r = 0; r < 12; r++) begin
    longint b = model.next_bound(cyc + 30);
    bit [2:0] en = 3'($urandom);
    u_apb.align_access(b + offsets[r%6]);
    wr(R_TAIL_CFG, tail_word(1 + $urandom % 16, 1 + $urandom % 16, 1 + $urandom % 16, en));
    wait_decisions(12);
  end
  qrd(R_TAIL_CFG, d);
  wr(R_TAIL_CFG, tail_word(16, 16, 16, TAILS_ALL));
  wait_decisions(200 * len_scale);
  read_monitors();
  min_decisions = 600;
endtask

// RECOVERY
// The transformer corner of the channel steps down, so the tail pole of the first section is
// driven towards one, past an rmax programmed below the channel's new pole
string hp_step_case = "channels/ch04_hp300.txt";

task automatic channel_case(input string name);
  u_src.load_channel($sformatf("%s/%s", cases_dir, name));
endtask

task automatic pole_track_link(input bit reject_mode, input int rmax);
  bit [31:0] ctrl;
  tails_link(4, 0.002, TAILS_ALL);
  wr(R_SNAP_COUNT, 64);
  wr(R_RMAX, 32'(rmax));
  wait_cycles(100);
  wr(R_ADAPT_CFG, adapt_word(AD_POLE | AD_GAIN | AD_TRACK));
  wr(R_GEAR_POLE, gear_word(20, 20, 20, 20));
  wr(R_GEAR_GAIN, gear_word(16, 16, 16, 16));
  apply_overrides();
  ctrl = CTRL_RUN | (reject_mode ? (32'd1 << CTRL_REJECT_MODE) : 32'd0);
  start_link(600, ctrl);
  expect_lock(1500);
  wait_snapshot(1000);
  qwr(R_CTRL, ctrl | (32'd1 << CTRL_ADAPT_EN));
endtask

task automatic wait_reject(input int max_decisions, output bit seen);
  longint rejects = model.n_reject;
  longint stop_at = model.n_dec + max_decisions;
  seen = 0;
  while (model.n_dec < stop_at) begin
    wait_cycles(1);
    if (model.n_reject != rejects) begin
      seen = 1;
      break;
    end
  end
endtask

// The rejected proposal must carry a pole outside the region, or the rejection proves nothing
task automatic check_rejected_poles(input int rmax);
  int p[4];
  p = model.last_reject_poles;
  if (region_ok(p[0], p[1], p[2], p[3], rmax, BIQUAD != 0))
    fail($sformatf("the rejected proposal of symbol %0d has its poles inside rmax",
                   model.last_reject_prop_k));
  else
    $display("[tb] proposal of symbol %0d rejected at boundary %0d, p1 %0d p2 %0d against rmax %0d",
             model.last_reject_prop_k, model.last_reject_k, p[0], p[1], rmax);
endtask

// Lock must come back within the given decisions of the last rollback, after the hold dropped it
task automatic expect_relock(input int max_decisions);
  bit [31:0] st;
  longint from = model.last_rb_dec;
  if (from < 0) begin
    fail("no rollback landed");
    return;
  end
  while (!model.lock && model.n_dec - from < max_decisions) begin
    read_status(st);
    wait_decisions(2);
  end
  if (!model.lock)
    fail($sformatf("lock not back within %0d decisions of the rollback", max_decisions));
  else
    $display("[tb] lock back %0d decisions after the rollback of boundary %0d",
             model.n_dec - from, model.last_rb_k);
  read_status(st);
endtask

// Tracking goes on after the relock, with the status and the counters read as it runs
task automatic track_after_relock(input int decisions);
  bit [31:0] d;
  for (int i = 0; i < decisions / 50; i++) begin
    wait_decisions(50);
    read_status(d);
  end
  capture_read();
  read_monitors();
  report_engine();
  if (!model.lock) fail("lock lost again while tracking after the recovery");
endtask

// The first rejected proposal is caught at its boundary, the rollback lands at the next one and
// the link locks again once the step is over
task automatic test_adapt_recovery();
  bit [31:0] d;
  bit seen;
  int reject_k;
  int prop_k;
  pole_track_link(1, 'h3FE000);
  wait_decisions(200);
  if (model.n_reject != 0) fail("a proposal was rejected before the channel step");
  channel_case(hp_step_case);
  wait_reject(6000 * len_scale, seen);
  if (!seen) begin
    fail("no proposal was rejected");
  end else begin
    reject_k = model.last_reject_k;
    prop_k = model.last_reject_prop_k;
    check_rejected_poles('h3FE000);
    channel_case("channels/ch04.txt");
    wait_cycles(40);
    if (model.last_rb_k != reject_k + 1)
      fail($sformatf("rejected at boundary %0d, rollback at %0d", reject_k, model.last_rb_k));
    if (model.last_rb_k - prop_k > 4)
      fail($sformatf("proposal of symbol %0d restored at boundary %0d", prop_k, model.last_rb_k));
    if (model.lock) fail("lock still high after the rollback");
    qrd(R_EVENT, d);
    qrd(12'(R_CNT + 4 * CNT_REJECT), d);
    qrd(12'(R_CNT + 4 * CNT_ROLLBACK), d);
    expect_relock(2000);
  end

  // tracking goes on from the restored bank
  track_after_relock(600 * len_scale);
  min_decisions = 1000;
endtask

// CORNER CASES
// The first section's pole sits on the channel's high-pass pole, and rmax is programmed below
// it. In project mode the adapted pole then rides the boundary while the other poles adapt on.
localparam int PROJECT_RMAX = 'h3F8000;

// S takes A, and the poles read back must lie inside the region. Returns whether p1 sat on rmax.
task automatic capture_poles(input int rmax, output bit on_bound);
  bit [31:0] d;
  int p[4];
  capture_read();
  for (int q = 0; q < 4; q++) begin
    rd(12'(R_SHADOW + 4 * (W_P1 + q)), d);
    p[q] = int'(sext(longint'(d[23:0]), 24));
  end
  if (!region_ok(p[0], p[1], p[2], p[3], rmax, BIQUAD != 0))
    fail($sformatf("captured poles outside the region: p1 %0d p2 %0d a1 %0d a2 %0d", p[0], p[1],
                   p[2], p[3]));
  on_bound = (p[0] == rmax);
endtask

task automatic test_adapt_project();
  bit [31:0] d;
  bit on_bound;
  int rmax = plus_int("RMAX", PROJECT_RMAX);
  int on_bound_seen = 0;
  int others[3];
  bit others_moved = 0;
  longint rides_0;
  pole_track_link(0, rmax);
  if (model.bank_a[W_P1] != rmax) fail("the rmax change left p1 off the boundary");
  for (int q = 0; q < 3; q++) others[q] = model.bank_a[W_P2+q];
  rides_0 = model.rides;
  for (int i = 0; i < 30 * len_scale; i++) begin
    wait_decisions(100);
    read_status(d);
    if (i % 5 == 4) begin
      capture_poles(rmax, on_bound);
      if (on_bound) on_bound_seen++;
    end
    if (model.n_project >= 100 && model.rides - rides_0 >= 1000 && on_bound_seen >= 2) break;
  end
  capture_poles(rmax, on_bound);
  if (on_bound) on_bound_seen++;
  for (int q = 0; q < 3; q++) if (model.bank_a[W_P2+q] != others[q]) others_moved = 1;
  qrd(12'(R_CNT + 4 * CNT_PROJECT), d);
  if (d == 0) fail("CNT_PROJECT did not count");
  read_monitors();
  report_engine();
  if (model.n_project == 0) fail("no proposal was projected");
  if (model.rides - rides_0 == 0) fail("the pole never rode rmax");
  if (on_bound_seen == 0) fail("no captured bank held p1 on rmax");
  if (!others_moved) fail("the other poles did not adapt while p1 rode the boundary");
  if (model.n_reject != 0) fail("a proposal was rejected in project mode");
  min_decisions = 1000;
endtask

// Biquad poles at a repeated real root, then a complex pair and distinct real roots next to it,
// each adapted from there. Adaptation itself must carry the roots through the repeated root.
task automatic test_adapt_biquad_merge();
  real roots[3] = '{0.90, 0.90, 0.90};
  real a2_offsets[3] = '{0.0, 0.0004, -0.0004};
  bit [31:0] d;
  tails_link(4, 0.002, TAILS_ALL);
  start_link(600);
  expect_lock(1500);
  wr(R_ADAPT_CFG, adapt_word(AD_POLE | AD_GAIN | AD_TRACK));
  wr(R_GEAR_POLE, gear_word(16, 16, 16, 16));
  wr(R_GEAR_GAIN, gear_word(16, 16, 16, 16));
  apply_overrides();
  model.trace_bank = plus_int("TRACE_BANK", 0);
  qwr(R_CTRL, CTRL_RUN | (32'd1 << CTRL_ADAPT_EN));
  for (int r = 0; r < 3; r++) begin
    bank_buf = link_words;
    bank_buf[W_A1] = pole_word(-2.0 * roots[r]);
    bank_buf[W_A2] = pole_word(roots[r] * roots[r] + a2_offsets[r]);
    write_shadow();
    commit_and_wait(1);
    wait_decisions(300 * len_scale);
    capture_read();
  end
  read_monitors();
  report_engine();
  $display("[tb] %0d of the discriminant sign changes came from adapted proposals",
           model.disc_adapt_changes);
  if (model.disc_sign_changes < 2) fail("the biquad roots never crossed the repeated root twice");
  if (model.disc_adapt_changes < 2)
    fail("adaptation did not carry the roots through the repeated root and back");
  min_decisions = 1000;
endtask

// Impulse bursts around the hand-over, with the freeze on. The first ends just before the
// earliest hand-over and delays it, the second starts with the first DATA symbol, before lock.
task automatic test_adapt_impulse_handover();
  bit [31:0] d;
  int min_train = 1024;
  longint frozen_0;
  longint handover_dec;
  src_init(4, 0.002);
  reset_dut();
  adapt_configure(START_CURSOR, AD_FFE | AD_DFE | AD_GAIN | AD_POLE | AD_BLIND | AD_TRACK);
  start_link(8000, CTRL_ADAPT);

  // the freeze starts once training runs, because blind errors are large
  while (model.seq_state != SEQ_TRAIN && model.n_dec < 12000) wait_decisions(1);
  qwr(R_FREEZE, freeze_word(plus_int("FREEZE_THR", 'h100), 24));
  while (!(model.seq_state == SEQ_TRAIN && model.seq_count >= min_train - 6)) begin
    wait_decisions(1);
    if (model.n_dec > 12000) break;
  end
  if (model.seq_state != SEQ_TRAIN) fail("TRAIN was not reached");
  u_src.trigger_impulse(0.6, 8);
  for (int i = 0; i < 20; i++) begin
    wait_decisions(2);
    read_status(d);
  end

  // the second burst meets the first decision-directed symbols
  while (model.seq_state == SEQ_TRAIN && model.n_dec < 20000) @(negedge clk);
  if (model.seq_state != SEQ_DATA) begin
    fail($sformatf("TRAIN did not hand over to DATA, state %0d", model.seq_state));
  end else begin
    handover_dec = model.n_dec;
    if (model.lock) fail("lock was already high at the hand-over");
    frozen_0 = model.n_frozen;
    u_src.trigger_impulse(0.6, 8);
    for (int i = 0; i < 10; i++) begin
      wait_decisions(2);
      read_status(d);
    end
    if (model.n_frozen == frozen_0) fail("the burst after the hand-over froze no update");
    if (model.seq_state != SEQ_DATA) fail("the burst after the hand-over left DATA");
  end
  expect_lock(6000, 0);
  $display("[tb] lock %0d decisions after the hand-over", model.n_dec - handover_dec);
  wait_decisions(200);
  capture_read();
  read_monitors();
  report_engine();
  if (model.n_frozen == 0) fail("the burst froze no update");
  if (u_src.impulses != 2) fail("the bursts were not both sent");
  min_decisions = 2000;
endtask

// A rejected proposal arms a rollback. While it is armed a coefficient is written to S and a
// commit is requested, so the commit meets the rollback at its boundary and waits one boundary.
task automatic test_adapt_commit_rollback();
  bit [31:0] d;
  bit seen;
  int reject_k;
  int commit_rb;
  pole_track_link(1, 'h3FE000);
  bank_buf = link_words;
  scale_ffe(63, 64);
  write_shadow();
  channel_case(hp_step_case);
  wait_reject(6000 * len_scale, seen);
  if (!seen) begin
    fail("no proposal was rejected");
  end else begin
    reject_k = model.last_reject_k;
    commit_rb = int'(model.n_commit_behind_rb);
    check_rejected_poles('h3FE000);
    if (!model.rb_armed) fail("the rejection armed no rollback");

    // a coefficient write and the commit while the rollback is armed
    bank_buf[W_DFE] = bank_buf[W_DFE] + 'h400;
    wr(12'(R_SHADOW + 4 * W_DFE), 32'(bank_buf[W_DFE]) & 32'hFF_FFFF);
    if (!model.rb_armed) fail("the coefficient write came after the rollback landed");
    wr(R_CMD, 32'd1 << CMD_COMMIT);
    if (!model.rb_armed) fail("the commit came after the rollback landed");

    // S is locked while the commit is pending, so this write gets PSLVERR
    u_apb.expect_error(1, 12'(R_SHADOW + 4 * (W_DFE + 1)), 32'h12345);
    channel_case("channels/ch04.txt");
    for (int i = 0; i < 4; i++) begin
      wait_cycles(14);
      rd(R_STATUS, d);
    end
    rd(R_EVENT, d);
    if (model.last_rb_k != reject_k + 1) fail("the rollback did not land at the next boundary");
    while (model.commit_pend) @(negedge clk);
    if (model.n_commit_behind_rb != commit_rb + 1)
      fail("the commit did not meet the rollback at its boundary");
    if (model.last_commit_k != model.last_rb_k + 1)
      fail($sformatf("rollback at boundary %0d, commit at %0d", model.last_rb_k,
                     model.last_commit_k));
    wait_decisions(4);
    read_status(d);
    qrd(R_EVENT, d);
    expect_relock(2000);
  end
  track_after_relock(1000 * len_scale);
  min_decisions = 1000;
endtask

// A biquad with a repeated root close to one and no gain saturates its state now and then.
// SAT_LIMIT clears it, first without a snapshot, then with one, which rolls back to the snapshot
// bank.
task automatic test_tail_sat_limit();
  bit [31:0] d;
  real r = 0.9995;
  tails_link(4, 0.002, TAILS_ALL);
  wr(R_SNAP_COUNT, 64);
  wr(R_TAIL_CFG, tail_word(16, 16, 16, TAILS_ALL, 2));
  start_link(600, CTRL_RUN & ~(32'd1 << CTRL_SNAP_EN));
  expect_lock(1500);

  // no snapshot, so the section is only cleared
  bank_buf = link_words;
  bank_buf[W_GB] = 0;
  bank_buf[W_A1] = -int'(2.0 * r * 4194304.0);
  bank_buf[W_A2] = int'(r * r * 4194304.0);
  write_shadow();
  commit_and_wait(1);
  for (int i = 0; i < 40 * len_scale && model.n_tail_clear == 0; i++) begin
    wait_decisions(100);
    qrd(12'(R_CNT + 4 * CNT_SAT_TAIL), d);
    read_status(d);
  end
  if (model.n_tail_clear == 0) fail("the biquad state never reached SAT_LIMIT");
  if (model.last_rb_k >= 0) fail("a rollback landed without a snapshot");

  // a snapshot of the benign bank, then the same bank rolls back
  bank_buf = link_words;
  write_shadow();
  commit_and_wait(1);
  for (int i = 0; i < 6; i++) begin
    wait_cycles(3);
    rd(R_EVENT, d);
    rd(12'(R_CNT + 4 * CNT_SAT_TAIL), d);
  end
  qwr(R_CTRL, CTRL_RUN);
  wait_snapshot(1500);
  qwr(R_CTRL, CTRL_RUN & ~(32'd1 << CTRL_SNAP_EN));
  bank_buf = link_words;
  bank_buf[W_GB] = 0;
  bank_buf[W_A1] = -int'(2.0 * r * 4194304.0);
  bank_buf[W_A2] = int'(r * r * 4194304.0);
  write_shadow();
  commit_and_wait(1);
  for (int i = 0; i < 40 * len_scale && model.last_rb_k < 0; i++) begin
    wait_decisions(100);
    read_status(d);
  end
  if (model.last_rb_k < 0) fail("the saturated section armed no rollback");
  else if (model.last_rb_k != model.last_tail_clear_k + 1)
    fail($sformatf("cleared in symbol %0d, rollback at boundary %0d", model.last_tail_clear_k,
                   model.last_rb_k));
  expect_lock(2000, 0);
  capture_read();
  read_monitors();
  report_engine();
  min_decisions = 1000;
endtask

// Impulse bursts freeze the updates for FREEZE.HOLD decisions
task automatic test_adapt_freeze();
  bit [31:0] d;
  tails_link(4, 0.002, TAILS_ALL);
  u_src.set_impulse(0.004, 0.35, 3);
  wr(R_ADAPT_CFG, adapt_word(AD_FFE | AD_DFE | AD_GAIN | AD_POLE | AD_TRACK));
  gears_default();
  wr(R_GEAR_LEN, 0);
  wr(R_GEAR_FFE, gear_word(14, 14, 14, 14));
  wr(R_GEAR_DFE, gear_word(14, 14, 14, 14));
  wr(R_GEAR_GAIN, gear_word(18, 18, 18, 18));
  wr(R_GEAR_POLE, gear_word(20, 20, 20, 20));
  wr(R_FREEZE, freeze_word('h60, 16));
  apply_overrides();
  start_link(600, CTRL_RUN | (32'd1 << CTRL_ADAPT_EN));
  expect_lock(1500);
  wait_decisions(300 * len_scale);
  capture_read();

  // no threshold, then a hold of zero
  qwr(R_FREEZE, 0);
  wait_decisions(150);
  qwr(R_FREEZE, freeze_word('h60, 0));
  wait_decisions(150);
  qwr(R_FREEZE, freeze_word('h40, 40));
  wait_decisions(200 * len_scale);
  capture_read();
  read_monitors();
  report_engine();
  if (model.n_frozen == 0) fail("no update was frozen");
  if (u_src.impulses == 0) fail("no impulse burst was sent");
  min_decisions = 1000;
endtask

// Short gears, one of zero length, through the whole walk with every group adapting
task automatic test_adapt_gears();
  bit [31:0] d;
  tails_link(4, 0.002, TAILS_ALL);
  wr(R_ADAPT_CFG, adapt_word(AD_FFE | AD_DFE | AD_GAIN | AD_POLE | AD_BLIND | AD_TRACK, 1, 2));
  wr(R_GEAR_FFE, gear_word(13, 31, 15, 17));
  wr(R_GEAR_DFE, gear_word(13, 31, 15, 17));
  wr(R_GEAR_GAIN, gear_word(17, 31, 18, 20));
  wr(R_GEAR_POLE, gear_word(18, 31, 20, 22));
  wr(R_GEAR_LEN, gear_len_word(2, 0, 3));
  apply_overrides();
  start_link(600, CTRL_RUN | (32'd1 << CTRL_ADAPT_EN));
  expect_lock(2000);
  for (int i = 0; i < 4; i++) begin
    wait_decisions(100 * len_scale);
    capture_read();
  end

  // the tables change while the gear runs
  qwr(R_GEAR_FFE, gear_word(12, 12, 12, 16));
  qwr(R_GEAR_POLE, gear_word(17, 17, 17, 19));
  wait_decisions(200);
  capture_read();
  read_monitors();
  report_engine();
  if (model.adapt_c < 64 * 5) fail("the last gear was never reached");
  min_decisions = 800;
endtask

// A double root at 0.998 with no biquad output, at input shifts 0 and 15. Each step of the
// shift doubles the range of the state and of the pole sensitivities, which at shift 0 saturate
// on most symbols. The gains and poles then adapt at shift 15.
task automatic test_tail_bq_shift();
  bit [31:0] d;
  real r = 0.998;
  int shifts[2] = '{0, 15};
  longint state_sats[2];
  longint sens_sats[2];
  int symbols = 1000 * len_scale;
  tails_link(4, 0.002, TAILS_ALL);
  start_link(600);
  expect_lock(1500);
  for (int p = 0; p < 2; p++) begin
    longint state_0;
    longint sens_0;

    // the shift changes only while the biquad is off
    wr(R_TAIL_CFG, tail_word(16, 16, 16, 3'b011));
    wait_decisions(2);
    wr(R_TAIL_CFG, tail_word(16, 16, 16, TAILS_ALL, 0, shifts[p]));
    qrd(R_TAIL_CFG, d);
    bank_buf = link_words;
    bank_buf[W_GB] = 0;
    bank_buf[W_A1] = -int'(2.0 * r * 4194304.0);
    bank_buf[W_A2] = int'(r * r * 4194304.0);
    write_shadow();
    commit_and_wait(1);
    state_0 = model.cnt[CNT_SAT_TAIL];
    sens_0 = model.cnt[CNT_SAT_ADAPT];
    for (int i = 0; i < symbols / 100; i++) begin
      wait_decisions(100);
      qrd(12'(R_CNT + 4 * CNT_SAT_TAIL), d);
      qrd(12'(R_CNT + 4 * CNT_SAT_ADAPT), d);
      read_status(d);
    end
    state_sats[p] = model.cnt[CNT_SAT_TAIL] - state_0;
    sens_sats[p] = model.cnt[CNT_SAT_ADAPT] - sens_0;
    $display("[tb] shift %0d: state saturated in %0d, sensitivities in %0d of %0d symbols",
             shifts[p], state_sats[p], sens_sats[p], symbols);
  end
  if (sens_sats[0] * 10 < symbols)
    fail("at shift 0 the sensitivities saturated in fewer than 1 symbol in 10");
  if (sens_sats[1] * 10 > sens_sats[0])
    fail("shift 15 did not cut the saturations of the sensitivities tenfold");
  if (state_sats[1] > state_sats[0]) fail("the state saturated more often at shift 15");

  // gain and pole updates at shift 15
  wr(R_ADAPT_CFG, adapt_word(AD_GAIN | AD_POLE | AD_TRACK));
  wr(R_GEAR_LEN, 0);
  wr(R_GEAR_GAIN, gear_word(22, 22, 22, 22));
  wr(R_GEAR_POLE, gear_word(20, 20, 20, 20));
  apply_overrides();
  qwr(R_CTRL, CTRL_RUN | (32'd1 << CTRL_ADAPT_EN));
  for (int i = 0; i < 12 * len_scale; i++) begin
    wait_decisions(50);
    read_status(d);
  end
  capture_read();
  read_monitors();
  report_engine();
  if (model.n_accept == 0) fail("no proposal was accepted");
  if (model.bank_a[W_GB] == 0) fail("the biquad gain never moved");
  min_decisions = 2000;
endtask
