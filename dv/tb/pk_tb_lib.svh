// COMMON STEPS OF THE TOP-LEVEL TESTS, included into pk_tb_top

int unsigned seed = 1;
int len_scale = 1;  // multiplies the long runs
string cases_dir = "dv/tests/cases";

localparam bit [31:0] CTRL_RUN = (32'd1 << CTRL_AGC_FREEZE) | (32'd1 << CTRL_BLW_EN) |
    (32'd1 << CTRL_SNAP_EN);
localparam bit [31:0] CTRL_HOLD = CTRL_RUN | (32'd1 << CTRL_RESTART);

// Link settings of the echo and timing tests, name and value a line, from cases/link.txt
real link_settings[string];

task automatic read_link_settings();
  int fd;
  string name;
  real value;
  fd = $fopen($sformatf("%s/link.txt", cases_dir), "r");
  if (fd == 0) return;
  while ($fscanf(fd, "%s %f", name, value) == 2) link_settings[name] = value;
  $fclose(fd);
endtask

// A plusarg of the same name in capitals overrides the file
function automatic real setting(input string name, input real fallback);
  real v = fallback;
  if (link_settings.exists(name)) v = link_settings[name];
  void'($value$plusargs($sformatf("%s=%%f", name.toupper()), v));
  return v;
endfunction

task automatic read_plusargs();
  void'($value$plusargs("SEED=%d", seed));
  void'($value$plusargs("LEN=%d", len_scale));
  void'($value$plusargs("CASES=%s", cases_dir));
  if (len_scale < 1) len_scale = 1;
  void'($urandom(seed));
  read_link_settings();
endtask

// TIME
task automatic wait_cycles(input int n);
  repeat (n) @(negedge clk);
endtask

task automatic wait_until(input longint c);
  while (cyc < c) @(negedge clk);
endtask

task automatic wait_decisions(input int n);
  longint target = model.n_dec + n;
  longint limit = cyc + 64 * longint'(n) + 4000;
  while (model.n_dec < target) begin
    @(negedge clk);
    if (cyc > limit) begin
      fail($sformatf("waited for %0d decisions, model stopped at %0d", n, model.n_dec));
      break;
    end
  end
endtask

// RESET
task automatic reset_dut(input int low_cycles = 3);
  @(posedge clk);
  rst_n <= 0;
  repeat (low_cycles) @(posedge clk);
  rst_n <= 1;
  repeat (2) @(posedge clk);
  @(negedge clk);
endtask

// REGISTER ACCESS
task automatic wr(input bit [11:0] a, input bit [31:0] d);
  u_apb.write(a, d);
endtask

task automatic rd(input bit [11:0] a, output bit [31:0] d);
  u_apb.read(a, d);
endtask

// Moves the next access phase to the middle of a sample period, away from the event cycles
task automatic quiet_align();
  if (model.grid_valid && !model.restart_q)
    while (((cyc + 2 - model.grid0) % 16 + 16) % 16 != 9) @(negedge clk);
endtask

task automatic qrd(input bit [11:0] a, output bit [31:0] d);
  quiet_align();
  rd(a, d);
endtask

task automatic qwr(input bit [11:0] a, input bit [31:0] d);
  quiet_align();
  wr(a, d);
endtask

task automatic read_status(output bit [31:0] st);
  qrd(R_STATUS, st);
endtask

// COEFFICIENTS
// Banks pass through these arrays rather than task arguments, which the simulator copies per call
int bank_buf[BANK_WORDS];
int link_words[BANK_WORDS];
int n_words = BANK_WORDS;  // variable loop bounds keep the inlined helpers small
int n_ffe = 32;

task automatic write_shadow();
  for (int i = 0; i < n_words; i++) wr(12'(R_SHADOW + 4 * i), 32'(bank_buf[i]) & 32'hFF_FFFF);
endtask

// Commits S and waits for the outcome, which the model checks in the status and event reads
task automatic commit_and_wait(input bit expect_done = 1);
  bit [31:0] st;
  bit [31:0] ev;
  longint limit;
  wr(R_CMD, 32'd1 << CMD_COMMIT);
  limit = cyc + 400;
  do begin
    qrd(R_STATUS, st);
  end while (st[ST_COMMIT_PEND] && cyc < limit);
  if (st[ST_COMMIT_PEND]) fail("commit still pending");
  qrd(R_EVENT, ev);
  if (ev[EV_COMMIT_DONE] != expect_done || ev[EV_COMMIT_REFUSED] == expect_done)
    fail($sformatf("commit outcome: event 0x%02h", ev));
  qwr(R_EVENT, 32'h3F);
endtask

task automatic load_bank();
  write_shadow();
  commit_and_wait(1);
endtask

// Words first .. first + count - 1 of bank_buf scaled by num / den in the datapath precision
task automatic scale_taps(input int first, input int count, input int num, input int den);
  for (int j = first; j < first + count; j++) begin
    longint v = longint'(bank_buf[j] / 64) * num / den;
    if (v > 131071) v = 131071;
    if (v < -131072) v = -131072;
    bank_buf[j] = int'(v) * 64;
  end
endtask

task automatic scale_ffe(input int num, input int den);
  scale_taps(0, n_ffe, num, den);
endtask

// Random words with poles inside the region, so that a commit of the set passes
task automatic random_bank();
  for (int i = 0; i < n_words; i++) bank_buf[i] = int'(sext(longint'($urandom), 24));
  bank_buf[W_P1] = int'($urandom % 'h200000) - 'h100000;
  bank_buf[W_P2] = int'($urandom % 'h200000) - 'h100000;
  bank_buf[W_A1] = 0;
  bank_buf[W_A2] = 0;
endtask

// CHANNEL AND COEFFICIENT CASES
int link_channel = 4;
bit [15:0] link_gain;

// Loads a channel of the case set, with the echo path off. The echo tests turn it on.
task automatic src_init(input int channel, input real sigma);
  link_channel = channel;
  u_src.set_seed(64'(seed));
  u_src.load_channel($sformatf("%s/channels/ch%02d.txt", cases_dir, channel));
  u_src.set_echo(0.0);
  u_src.set_noise(sigma);
endtask

// Reads the coefficient case nearest the cursor and moves the FFE to the requested cursor
task automatic load_coefs(input int channel, input int cursor, output bit [15:0] gain);
  int fd;
  int base;
  int shift;
  int file_words[BANK_WORDS];
  string line;
  string path;
  bit [31:0] v;
  base = (cursor <= 12) ? 8 : (cursor <= 20) ? 16 : 24;
  path = $sformatf("%s/coefs/ch%02d_K%02d.txt", cases_dir, channel, base);
  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "cannot open coefficient case %s", path);
  if ($fgets(line, fd) == 0) $fatal(1, "empty coefficient case %s", path);
  gain = 0;
  for (int i = 0; i + 11 < line.len(); i++)
    if (line.substr(i, i + 10) == "agc_gain=0x") begin
      void'($sscanf(line.substr(i + 11, line.len() - 1), "%h", v));
      gain = v[15:0];
    end
  if (gain == 0) $fatal(1, "no agc_gain in %s", path);
  for (int i = 0; i < n_words; i++) begin
    if ($fscanf(fd, "%h", v) != 1) $fatal(1, "short coefficient case %s", path);
    file_words[i] = int'(sext(longint'(v[23:0]), 24));
  end
  $fclose(fd);
  bank_buf = file_words;
  shift = cursor - base;
  for (int j = 0; j < n_ffe; j++)
    bank_buf[j] = (j - shift >= 0 && j - shift < 32) ? file_words[j-shift] : 0;
endtask

// LINK BRING-UP
task automatic configure_link(input int cursor, input int mse_shift = 4);
  wr(R_CTRL, CTRL_HOLD);
  load_coefs(link_channel, cursor, link_gain);
  link_words = bank_buf;
  wr(R_AGC_GAIN, 32'(link_gain));
  wr(R_MSE_CFG, mse_shift);
  wr(R_AGC_LEN, 32);
  wr(R_TRAIN_CFG, (32'd16 << 16) | 32'd64);
  wr(R_CURSOR, cursor);
  load_bank();
endtask

// Strobe cycle of the first source sample after cycle c whose sample number is even
function automatic longint even_strobe_after(input longint c);
  // the BFM counts the coming clock edge, so its strobe number s lands in cycle s + offset
  longint offset = cyc + 1 - u_src.cycle_count();
  longint s = u_src.next_strobe_cycle() + offset;
  longint idx = u_src.sample_count();
  while (s <= c || idx % 2 != 0) begin
    s += 16;
    idx++;
  end
  return s;
endfunction

// Ends the restart a few cycles before a source strobe, so that strobe starts the grid
task automatic release_restart(input bit [31:0] ctrl_value, input int lead = 4);
  longint s = even_strobe_after(cyc + lead + 4);
  u_apb.align_access(s - lead);
  wr(R_CTRL, ctrl_value & ~(32'd1 << CTRL_RESTART));
endtask

task automatic start_link(input int train_len, input bit [31:0] ctrl_value = CTRL_RUN);
  u_src.set_train_len(train_len);
  release_restart(ctrl_value);
endtask

// Polls STATUS until lock, noting every sequencer state seen
task automatic wait_lock(input int max_decisions, output bit ok, output bit [7:0] seen);
  bit [31:0] st;
  longint stop_at = model.n_dec + max_decisions;
  ok = 0;
  seen = 0;
  while (model.n_dec < stop_at) begin
    read_status(st);
    seen[st[ST_SEQ+:3]] = 1;
    if (st[ST_LOCK]) begin
      ok = 1;
      break;
    end
    wait_decisions(2);
  end
endtask

task automatic expect_lock(input int max_decisions, input bit full_walk = 1);
  bit ok;
  bit [7:0] seen;
  wait_lock(max_decisions, ok, seen);
  if (!ok) fail($sformatf("no lock within %0d decisions, states seen %b", max_decisions, seen));
  else if (full_walk)
    for (int s = SEQ_AGC; s <= SEQ_DATA; s++)
      if (!seen[s]) fail($sformatf("state %0d was never seen on the way to lock", s));
endtask

// Reads every counter, the measurements and the causes for the model to check
task automatic read_monitors();
  bit [31:0] d;
  for (int i = 0; i < 16; i++) qrd(12'(R_CNT + 4 * i), d);
  qrd(R_MSE, d);
  qrd(R_SNR, d);
  qrd(R_GOOD_MSE, d);
  qrd(R_ALARM_CAUSE, d);
  qrd(R_EVENT, d);
  qrd(R_STATUS, d);
  qrd(R_BLW_EST, d);
  qrd(R_AGC_GAIN, d);
endtask

task automatic run_test(input string name);
  case (name)
    "main_clean": test_main_clean();
    "main_noise": test_main_noise();
    "main_impulse": test_main_impulse();
    "main_agc": test_main_agc();
    "main_saturate": test_main_saturate();
    "cursor_masks": test_cursor_masks();
    "apb_regs": test_apb_regs();
    "apb_errors": test_apb_errors();
    "apb_commit": test_apb_commit();
    "apb_capture": test_apb_capture();
    "apb_read_events": test_apb_read_events();
    "reset_hard": test_reset_hard();
    "reset_soft": test_reset_soft();
    "reset_apb_edges": test_reset_apb_edges();
    "reset_test_mode": test_reset_test_mode();
    "reset_dec_hold": test_reset_dec_hold();
    "strobe_offgrid": test_strobe_offgrid();
    "strobe_missing": test_strobe_missing();
    "strobe_stop_data": test_strobe_stop_data();
    "strobe_stop_agc": test_strobe_stop_agc();
    "strobe_budget": test_strobe_budget();
    "strobe_budget_states": test_strobe_budget_states();
    "bank_restart": test_bank_restart();
    "bank_rollback_cmd": test_bank_rollback_cmd();
    "bank_rollback_mse": test_bank_rollback_mse();
    "bank_relock": test_bank_relock();
    "bank_rmax": test_bank_rmax();
    "ec_converge": test_ec_converge();
    "ec_window": test_ec_window();
    "ec_tx_faults": test_ec_tx_faults();
    "ec_reset": test_ec_reset();
    "ec_err_switch": test_ec_err_switch();
    "ec_err_restart": test_ec_err_restart();
    "ec_err_drift": test_ec_err_drift();
    "ec_err_cold": test_ec_err_cold(0.0);
    "ec_err_cold_fast": test_ec_err_cold(200.0);
    "ec_err_cold_slow": test_ec_err_cold(-200.0);
    "tr_acquire_phase": test_tr_acquire(0.45, 0.0);
    "tr_acquire_fast": test_tr_acquire(0.2, 200.0);
    "tr_acquire_slow": test_tr_acquire(0.2, -200.0);
    "tr_slip": test_tr_slip();
    "tr_cursor_slips": test_tr_cursor_slips();
    "tr_cursor0_slips": test_tr_cursor0_slips();
    "tr_drift": test_tr_drift();
    "tr_settle_m200": test_tr_settle(-200.0);
    "tr_settle_m100": test_tr_settle(-100.0);
    "tr_settle_0": test_tr_settle(0.0);
    "tr_settle_p100": test_tr_settle(100.0);
    "tr_settle_p200": test_tr_settle(200.0);
    "tr_cold_m200": test_tr_cold(-200.0);
    "tr_cold_p200": test_tr_cold(200.0);
    "tr_slip_tails_m200": test_tr_slip_tails(-200.0);
    "tr_slip_tails_p200": test_tr_slip_tails(200.0);
    "tr_gear_len": test_tr_gear_len();
    "tr_hold": test_tr_hold();

    "accuracy": test_accuracy();
    "convergence": test_convergence();

    "adapt_startup": test_adapt_startup();
    "adapt_startup_inverted": test_adapt_startup_inverted();
    "tails_fixed": test_tails_fixed();
    "adapt_recovery": test_adapt_recovery();
    "adapt_project": test_adapt_project();
    "adapt_biquad_merge": test_adapt_biquad_merge();
    "adapt_impulse_handover": test_adapt_impulse_handover();
    "adapt_commit_rollback": test_adapt_commit_rollback();
    "tail_sat_limit": test_tail_sat_limit();
    "tail_bq_shift": test_tail_bq_shift();
    "adapt_freeze": test_adapt_freeze();
    "adapt_gears": test_adapt_gears();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
