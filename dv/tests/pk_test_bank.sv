// BANK REQUESTS IN RESTART, SNAPSHOTS AND ROLLBACKS

task automatic wait_snapshot(input int max_decisions);
  bit [31:0] st;
  longint stop_at = model.n_dec + max_decisions;
  do begin
    wait_decisions(4);
    read_status(st);
  end while (!st[ST_SNAP_VALID] && model.n_dec < stop_at);
  if (!st[ST_SNAP_VALID]) fail("no snapshot became valid");
endtask

task automatic link_with_snapshot();
  configure_link(8);
  wr(R_SNAP_COUNT, 64);
  start_link(600);
  expect_lock(1500);
  wait_snapshot(800);
endtask

// Commits, captures and cursor writes complete while restart holds
task automatic test_bank_restart();
  bit [31:0] d;
  longint t;
  src_init(27, 0.002);
  reset_dut();
  configure_link(8);

  // the commit resolves at the edge that ends t + 8
  bank_buf = link_words;
  scale_ffe(15, 16);
  write_shadow();
  wr(R_CMD, 32'd1 << CMD_COMMIT);
  t = u_apb.last_access_cycle;
  u_apb.align_access(t + 8);
  rd(R_STATUS, d);
  rd(R_STATUS, d);
  rd(R_EVENT, d);
  wr(R_EVENT, 32'hFF);

  // the capture resolves at the edge that ends t + 1 and S is readable from t + 3
  bank_buf = link_words;
  write_shadow();
  wr(R_CMD, 32'd1 << CMD_CAPTURE);
  any_read(R_SHADOW);
  for (int i = 0; i < BANK_WORDS; i++) rd(12'(R_SHADOW + 4 * i), d);
  rd(R_EVENT, d);

  // a refused commit leaves A alone
  write_shadow();
  wr(12'(R_SHADOW + 4 * W_P1), 32'h40_0000);
  commit_and_wait(0);
  wr(12'(R_SHADOW + 4 * W_P1), 32'h3F_FC00);
  commit_and_wait(1);

  // cursor writes apply at once
  for (int k = 0; k < 32; k += 5) begin
    wr(R_CURSOR, k);
    rd(R_CURSOR, d);
  end
  wr(R_CURSOR, 8);
  start_link(600);
  expect_lock(1500);
  wait_decisions(30);

  // a commit pending when restart begins completes under the restart rule
  scale_ffe(15, 16);
  write_shadow();
  begin
    longint b = model.next_bound(cyc + 60);
    u_apb.align_access(b - 40);
    wr(R_CMD, 32'd1 << CMD_COMMIT);
    wr(R_CTRL, CTRL_HOLD);
    wait_cycles(12);
    rd(R_STATUS, d);
    rd(R_EVENT, d);
  end
  wait_cycles(20);
  u_src.set_train_len(600);
  release_restart(CTRL_RUN);
  expect_lock(1500);
  wait_decisions(30);
  min_decisions = 300;
endtask

// Snapshot, then a commit, then CMD.ROLLBACK restores the snapshot bank
task automatic test_bank_rollback_cmd();
  bit [31:0] d;
  src_init(27, 0.002);
  reset_dut();
  link_with_snapshot();
  qrd(R_GOOD_MSE, d);
  bank_buf = link_words;
  scale_ffe(31, 32);
  bank_buf[W_DFE+1] += 64 * 200;
  for (int r = 0; r < 2; r++) begin
    longint b;
    write_shadow();
    commit_and_wait(1);
    wait_decisions(6);

    // capture and rollback meet at one boundary, so S takes the restored bank
    b = model.next_bound(cyc + 60);
    u_apb.align_access(b - 3 - r);
    wr(R_CMD, 32'd1 << CMD_CAPTURE);
    u_apb.align_access(b - 1 + r);
    wr(R_CMD, 32'd1 << CMD_ROLLBACK);

    // both requests are over in the cycle after the landing edge
    if (r == 0) begin
      u_apb.align_access(b + 1);
      rd(R_STATUS, d);
    end
    read_status(d);

    // lock stays low through the hold
    for (int i = 0; i < 8; i++) begin
      wait_decisions(8);
      read_status(d);
    end
    for (int i = 0; i < BANK_WORDS; i++) rd(12'(R_SHADOW + 4 * i), d);
    expect_lock(600, 0);
    wait_decisions(10);
  end

  // commit and rollback meet, so the rollback lands and the commit resolves one boundary later
  write_shadow();
  begin
    longint b = model.next_bound(cyc + 60);
    u_apb.align_access(b - 8);
    wr(R_CMD, 32'd1 << CMD_COMMIT);
    u_apb.align_access(b - 2);
    wr(R_CMD, 32'd1 << CMD_ROLLBACK);
    for (int i = 0; i < 6; i++) begin
      wait_decisions(1);
      read_status(d);
    end
  end
  wait_decisions(100);
  read_monitors();
  min_decisions = 400;
endtask

// A bad bank drives the MSE across THR_ROLLBACK, which rolls back by itself
task automatic test_bank_rollback_mse();
  bit [31:0] d;
  src_init(27, 0.002);
  reset_dut();
  link_with_snapshot();
  bank_buf = link_words;
  scale_ffe(-1, 1);
  wr(R_ROLLBACK_CFG, 2);
  write_shadow();
  commit_and_wait(1);
  for (int i = 0; i < 10; i++) begin
    wait_decisions(8);
    read_status(d);
  end
  qrd(R_ALARM_CAUSE, d);
  qrd(R_EVENT, d);

  // a second rollback before lock returns reaches ROLLBACK_CFG.LIMIT
  wr(R_CMD, 32'd1 << CMD_ROLLBACK);
  wait_decisions(4);
  qrd(R_ALARM_CAUSE, d);
  expect_lock(800, 0);
  wait_decisions(40);
  read_monitors();
  min_decisions = 400;
endtask

// Lock never returns after a rollback, so RELOCK is raised after 2,000 decisions
task automatic test_bank_relock();
  bit [31:0] d;
  src_init(4, 0.002);
  reset_dut();
  link_with_snapshot();
  qwr(R_THR_LOCK_ON, 0);
  qwr(R_ALARM_CAUSE, 32'hFF);
  qwr(R_CMD, 32'd1 << CMD_ROLLBACK);
  for (int i = 0; i < 21; i++) begin
    wait_decisions(100);
    read_status(d);
    qrd(R_ALARM_CAUSE, d);
  end
  read_monitors();
  min_decisions = 2400;
endtask

// Projection of the banks by an rmax change, and the region test against the new rmax
task automatic test_bank_rmax();
  bit [31:0] d;
  src_init(4, 0.002);
  reset_dut();
  configure_link(8);
  bank_buf = link_words;
  bank_buf[W_P1] = 'h3F_0000;
  bank_buf[W_P2] = -'h3E_0000;
  bank_buf[W_A1] = -'h70_0000;
  bank_buf[W_A2] = 'h3C_0000;
  bank_buf[W_G1] = 'h10_0000;
  load_bank();
  start_link(600);
  wait_decisions(60);

  wr(R_RMAX, 32'h30_0000);
  u_apb.expect_error(1, R_CMD, 32'd1 << CMD_COMMIT);
  u_apb.expect_error(1, R_RMAX, 32'h38_0000);
  wait_cycles(200);
  qrd(R_STATUS, d);
  qrd(R_EVENT, d);
  qrd(R_RMAX, d);
  qwr(R_CMD, 32'd1 << CMD_CAPTURE);
  wait_decisions(3);
  for (int i = W_G1; i < BANK_WORDS; i++) rd(12'(R_SHADOW + 4 * i), d);

  // the region test now uses the new rmax
  qwr(12'(R_SHADOW + 4 * W_P1), 32'h30_0001);
  commit_and_wait(0);
  qwr(12'(R_SHADOW + 4 * W_P1), 32'h30_0000);
  commit_and_wait(1);

  // in restart the change completes without boundaries
  wr(R_CTRL, CTRL_HOLD);
  wr(R_RMAX, 32'h20_0000);
  wait_cycles(100);
  rd(R_STATUS, d);
  wr(R_CMD, 32'd1 << CMD_CAPTURE);
  wait_cycles(4);
  for (int i = W_G1; i < BANK_WORDS; i++) rd(12'(R_SHADOW + 4 * i), d);
  min_decisions = 50;
endtask
