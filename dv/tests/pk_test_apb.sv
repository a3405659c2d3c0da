// REGISTER MAP, ERROR RESPONSES AND BANK REQUEST TIMING

function automatic bit [31:0] rand_in(input bit [31:0] lo, input bit [31:0] hi);
  return lo + ($urandom % (hi - lo + 1));
endfunction

// Accesses that the model judges alone, with a random gap of zero or one idle cycle
task automatic any_read(input bit [11:0] a, input int idle = 0);
  bit err;
  bit [31:0] d;
  u_apb.xfer(0, a, 0, 4'h0, idle, err, d);
endtask

task automatic any_write(input bit [11:0] a, input bit [31:0] d, input int idle = 0,
                         input bit [3:0] strb = 4'hF);
  bit err;
  bit [31:0] r;
  u_apb.xfer(1, a, d, strb, idle, err, r);
endtask

task automatic test_apb_regs();
  int unsigned plain[$] = '{
      R_ALARM_MASK,
      R_FFE_MASK,
      R_DFE_MASK,
      R_TAIL_CFG,
      R_AGC_TARGET,
      R_AGC_GEAR,
      R_AGC_GAIN,
      R_BLW_CFG,
      R_THR_BLIND,
      R_THR_HANDOVER,
      R_THR_LOCK_ON,
      R_THR_LOCK_OFF,
      R_THR_ROLLBACK,
      R_THR_SNAP,
      R_SNAP_COUNT,
      R_ROLLBACK_CFG,
      R_AGC_LEN,
      R_TRAIN_CFG,
      R_BUDGET_AGC,
      R_BUDGET_BLIND,
      R_BUDGET_SYNC,
      R_BUDGET_TRAIN,
      R_BUDGET_DATA,
      R_GEAR_FFE,
      R_GEAR_DFE,
      R_GEAR_GAIN,
      R_GEAR_POLE,
      R_GEAR_LEN,
      R_FREEZE
  };
  int unsigned ro[$] = '{R_BUILD, R_STATUS, R_BLW_EST, R_TR_STATUS, R_MSE, R_SNR, R_GOOD_MSE};
  bit [31:0] d;
  longint t;
  reset_dut();

  // reset values over the whole address space
  for (int a = 0; a < 4096; a += 4) any_read(12'(a), $urandom % 2);
  any_read(12'h00F);
  any_read(12'h206);

  // read-write registers
  foreach (plain[i]) begin
    repeat (3) begin
      any_write(12'(plain[i]), $urandom, $urandom % 2);
      any_read(12'(plain[i]), $urandom % 2);
    end
  end
  repeat (4) begin
    any_write(R_CTRL, $urandom | 32'h1);
    any_read(R_CTRL);
    any_write(R_CURSOR, $urandom);
    any_read(R_CURSOR);
    any_write(R_MSE_CFG, ($urandom & 32'hFFFF_FFF0) | rand_in(4, 8));
    any_read(R_MSE_CFG);
    any_write(R_RMAX, rand_in(RMAX_LO, RMAX_HI));
    wait_cycles(80);
    any_read(R_RMAX);
  end
  foreach (ro[i]) begin
    any_write(12'(ro[i]), $urandom);
    any_read(12'(ro[i]));
  end
  any_read(R_CMD);
  any_write(R_ADAPT_CFG, 0);
  any_write(R_EC_CFG, 0);
  any_write(R_TR_CFG, 0);
  any_read(R_ADAPT_CFG);
  any_read(R_EC_CFG);
  any_read(R_TR_CFG);

  // shadow bank, sign-extended reads
  for (int i = 0; i < BANK_WORDS; i++) any_write(12'(R_SHADOW + 4 * i), $urandom, $urandom % 2);
  for (int i = 0; i < BANK_WORDS; i++) any_read(12'(R_SHADOW + 4 * i), $urandom % 2);

  // done, refused and capture events, then write-one-to-clear
  wr(R_CTRL, CTRL_HOLD);
  wr(R_ALARM_MASK, 32'hFF);
  wr(R_RMAX, RMAX_HI);
  wait_cycles(80);
  random_bank();
  write_shadow();
  commit_and_wait(1);
  wr(R_CMD, 32'd1 << CMD_CAPTURE);
  wait_cycles(4);
  wr(R_CMD, 32'd1 << CMD_COMMIT);
  wait_cycles(12);
  wr(12'(R_SHADOW + 4 * W_P1), 32'h7F_FFFF);
  wr(R_CMD, 32'd1 << CMD_COMMIT);
  wait_cycles(12);
  rd(R_EVENT, d);
  if (d[2:0] != 3'b111) fail($sformatf("EVENT 0x%02h after done, refused and capture", d));
  wr(R_EVENT, 32'h2);
  rd(R_EVENT, d);
  wr(R_EVENT, 32'h0);
  rd(R_EVENT, d);
  wr(R_EVENT, 32'hFFFF_FFFF);
  rd(R_EVENT, d);

  // an event set in the cycle it is cleared stays set, and software sees the commit that
  // resolves at the edge ending t + 8 one cycle later
  wr(12'(R_SHADOW + 4 * W_P1), 32'h0);
  wr(R_CMD, 32'd1 << CMD_COMMIT);
  t = u_apb.last_access_cycle;
  u_apb.align_access(t + 9);
  wr(R_EVENT, 32'h1);
  rd(R_EVENT, d);
  if (!d[EV_COMMIT_DONE]) fail("COMMIT_DONE cleared in the cycle it was set");

  // a counter that counts in the cycle it is cleared reads one, in a read decoded after the count
  wr(12'(R_SHADOW + 4 * W_P2), 32'h80_0001);
  wr(R_CMD, 32'd1 << CMD_COMMIT);
  t = u_apb.last_access_cycle;
  u_apb.align_access(t + 8);
  wr(12'(R_CNT + 4 * CNT_COMMIT_REFUSED), 32'h1234);
  strict_reads = 1;
  u_apb.read(12'(R_CNT + 4 * CNT_COMMIT_REFUSED), d, 1);
  strict_reads = 0;
  if (d != 1) fail($sformatf("CNT_COMMIT_REFUSED reads %0d after a clear in its counting cycle", d));
  wr(12'(R_CNT + 4 * CNT_COMMIT_REFUSED), 0);
  rd(12'(R_CNT + 4 * CNT_COMMIT_REFUSED), d);

  // alarm causes from strobes off the grid, then clearing
  wr(12'(R_SHADOW + 4 * W_P2), 0);
  wr(R_CTRL, CTRL_RUN);
  wait_cycles(40);
  for (int i = 0; i < 3; i++) begin
    adc_extra_value = 12'($urandom);
    adc_extra_at = model.grid0 + 16 * ((cyc - model.grid0) / 16 + 2) + 5;
    wait_until(adc_extra_at + 20);
  end
  qrd(R_ALARM_CAUSE, d);
  qrd(12'(R_CNT + 4 * CNT_ADC_SPACING), d);
  qwr(R_ALARM_CAUSE, 32'h0);
  qrd(R_ALARM_CAUSE, d);
  qwr(R_ALARM_CAUSE, 32'h1);
  qrd(R_ALARM_CAUSE, d);
  qwr(12'(R_CNT + 4 * CNT_ADC_SPACING), $urandom);
  qrd(12'(R_CNT + 4 * CNT_ADC_SPACING), d);
  wait_cycles(20);

  // reset once more brings every register back
  reset_dut();
  for (int a = 0; a < 'h200; a += 4) any_read(12'(a));
endtask

task automatic test_apb_errors();
  int unsigned unmapped[$] = '{
      'h084,
      'h090,
      'h09C,
      'h0D8,
      'h0FC,
      'h10C,
      'h13C,
      'h180,
      'h1FC,
      'h2DC,
      'h3FC,
      'h400,
      'h404,
      'h6FC,
      'h700,
      'hFFC
  };
  int unsigned strb_regs[$] = '{
      R_CTRL, R_ALARM_MASK, R_FFE_MASK, R_CMD, R_EVENT, R_RMAX, R_SHADOW + 8, R_CNT + 4, R_CURSOR
  };
  bit [3:0] strbs[6] = '{4'h0, 4'h1, 4'h3, 4'h7, 4'h8, 4'hE};
  bit [31:0] cmd_bad[7] = '{0, 3, 5, 6, 7, 9, 32'hFFFF_FFFF};
  bit [31:0] rmax_bad[5] = '{0, 32'h1F_FFFF, 32'h3F_FC01, 32'h3F_FFFF, 32'h10_0000};
  bit [31:0] d;
  reset_dut();

  foreach (unmapped[i]) begin
    u_apb.expect_error(0, 12'(unmapped[i]));
    u_apb.expect_error(1, 12'(unmapped[i]), $urandom);
  end
  foreach (strb_regs[i])
    foreach (strbs[j]) begin
      u_apb.expect_error(1, 12'(strb_regs[i]), $urandom | 32'h1, strbs[j], $urandom % 2);
      any_read(12'(strb_regs[i]));
    end
  u_apb.expect_error(1, R_BUILD, 0);
  u_apb.expect_error(1, R_STATUS, 0);
  u_apb.expect_error(1, R_BLW_EST, 1);
  u_apb.expect_error(1, R_TR_STATUS, 1);
  u_apb.expect_error(1, R_MSE, 0);
  u_apb.expect_error(1, R_SNR, 0);
  u_apb.expect_error(1, R_GOOD_MSE, 0);
  foreach (cmd_bad[i]) u_apb.expect_error(1, R_CMD, cmd_bad[i]);
  for (int v = 0; v < 16; v++) begin
    if (v >= 4 && v <= 8) continue;
    u_apb.expect_error(1, R_MSE_CFG, 32'(v));
  end
  rd(R_MSE_CFG, d);
  foreach (rmax_bad[i]) u_apb.expect_error(1, R_RMAX, rmax_bad[i]);
  rd(R_RMAX, d);
  u_apb.expect_error(1, R_CMD, 32'd1 << CMD_ROLLBACK);

  // requests meeting a pending commit, in restart where it resolves at t + 8
  random_bank();
  write_shadow();
  wr(R_CMD, 32'd1 << CMD_COMMIT);
  u_apb.expect_error(1, R_CMD, 32'd1 << CMD_COMMIT, 4'hF, 1);
  u_apb.expect_error(1, R_CMD, 32'd1 << CMD_CAPTURE);
  u_apb.expect_error(1, 12'(R_SHADOW + 4 * 3), 32'h5);
  any_read(R_STATUS);
  rd(12'(R_SHADOW + 4 * 3), d);
  wr(R_CMD, 32'd1 << CMD_COMMIT);
  u_apb.expect_error(1, R_RMAX, 32'h30_0000);
  u_apb.expect_error(1, R_RMAX, 32'h30_0000);
  u_apb.expect_error(1, R_RMAX, 32'h30_0000);
  u_apb.expect_error(1, R_RMAX, 32'h30_0000);
  any_read(R_STATUS);
  rd(12'(R_SHADOW + 4 * 3), d);

  // capture in restart resolves at the edge that ends t + 1
  wr(R_CMD, 32'd1 << CMD_CAPTURE);
  any_read(12'(R_SHADOW + 4 * 3));
  any_read(R_STATUS);
  wr(R_EVENT, 32'hFF);
  wr(R_CMD, 32'd1 << CMD_COMMIT);
  any_read(12'(R_SHADOW + 4 * 7), 1);
  any_write(12'(R_SHADOW + 4 * 7), 32'h77, 0);
  any_write(R_CMD, 32'd1 << CMD_CAPTURE, 0);
  any_write(R_CMD, 32'd1 << CMD_CAPTURE, 0);
  any_read(12'(R_SHADOW + 4 * 7), 0);
  any_write(R_CMD, 32'd1 << CMD_COMMIT, 0);
  wait_cycles(12);

  // requests meeting a pending rmax change
  wr(R_RMAX, 32'h30_0000);
  u_apb.expect_error(1, R_CMD, 32'd1 << CMD_COMMIT);
  u_apb.expect_error(1, R_RMAX, 32'h38_0000);
  wait_cycles(100);
  wr(R_RMAX, RMAX_HI);
  wait_cycles(100);

  // cursor outside restart
  wr(R_CTRL, CTRL_RUN);
  u_apb.expect_error(1, R_CURSOR, 32'h3);
  rd(R_CURSOR, d);
  wr(R_CTRL, CTRL_HOLD);
  wr(R_CURSOR, 32'h3);
  rd(R_CURSOR, d);

  // bits above the rmax field
  any_write(R_RMAX, 32'h8030_0000);
  wait_cycles(100);
  any_read(R_RMAX);

  // a single bit outside the command fields
  any_write(R_CMD, 32'h8);
  any_read(R_STATUS);
  wait_cycles(12);
  rd(R_EVENT, d);
endtask

// Commits landing at the boundary whose last window cycle is t + 8 or later, with every
// blocked request tried in every cycle while they wait
task automatic test_apb_commit();
  int offsets[8] = '{8, 7, 9, 8, 7, 20, 38, 8};
  bit [31:0] d;
  src_init(27, 0.002);
  reset_dut();
  configure_link(8);
  start_link(600);
  wait_decisions(30);

  foreach (offsets[v]) begin
    longint b;
    longint t;
    longint land;
    int i = 0;
    bank_buf = link_words;
    if (v % 2 == 0) begin
      scale_ffe(31, 32);
      bank_buf[W_DFE] += 64 * 300;
    end
    write_shadow();
    b = model.next_bound(cyc + 60);
    u_apb.align_access(b - offsets[v]);
    wr(R_CMD, 32'd1 << CMD_COMMIT);
    t = u_apb.last_access_cycle;
    land = model.next_bound(t + 8);
    if (v % 2 == 1) wait_cycles(1);
    while (cyc + 2 <= land) begin
      case (i % 7)
        0: any_write(12'(R_SHADOW + 4 * (i % BANK_WORDS)), $urandom);
        1: any_write(R_CMD, 32'd1 << CMD_CAPTURE);
        2: any_write(R_CMD, 32'd1 << CMD_COMMIT);
        3: any_read(12'(R_SHADOW + 4 * (i % BANK_WORDS)));
        4: any_read(R_STATUS);
        // an rmax write taken after the landing would block the next commits
        5: if (cyc + 4 <= land) any_write(R_RMAX, 32'h30_0000);
           else any_read(R_STATUS);
        default: any_read(R_EVENT);
      endcase
      i++;
    end
    // the request is over in the cycle after the landing edge
    if (cyc <= land - 1) u_apb.align_access(land + 1);
    any_read(R_STATUS);
    wait_cycles(4);
    qrd(R_EVENT, d);
    qwr(R_EVENT, 32'hFF);
    wait_decisions(4);
  end

  // a refused commit counted in the cycle its counter is cleared
  wr(12'(R_SHADOW + 4 * W_P1), 32'h7F_FFFF);
  begin
    longint b = model.next_bound(cyc + 60);
    u_apb.align_access(b - 8);
    wr(R_CMD, 32'd1 << CMD_COMMIT);
    u_apb.align_access(b);
    wr(12'(R_CNT + 4 * CNT_COMMIT_REFUSED), 0);
    strict_reads = 1;
    u_apb.read(12'(R_CNT + 4 * CNT_COMMIT_REFUSED), d, 1);
    strict_reads = 0;
    if (d != 1) fail($sformatf("CNT_COMMIT_REFUSED reads %0d", d));
  end

  // a commit whose event is set in the cycle EVENT is cleared keeps COMMIT_DONE
  wr(12'(R_SHADOW + 4 * W_P1), 32'h0);
  begin
    longint b = model.next_bound(cyc + 60);
    u_apb.align_access(b - 9);
    wr(R_CMD, 32'd1 << CMD_COMMIT);
    u_apb.align_access(b + 1);
    wr(R_EVENT, 32'hFF);
    rd(R_EVENT, d);
    if (!d[EV_COMMIT_DONE]) fail("COMMIT_DONE lost to a clear in its landing cycle");
  end
  wait_decisions(20);
  read_monitors();
  min_decisions = 100;
endtask

// Captures landing at the boundary whose last window cycle is t + 1 or later
task automatic test_apb_capture();
  int offsets[6] = '{1, 0, 2, 1, 0, 17};
  bit [31:0] d;
  src_init(27, 0.002);
  reset_dut();
  configure_link(8);
  start_link(600);
  wait_decisions(30);
  foreach (offsets[v]) begin
    longint b;
    longint t;
    longint land;
    int i = 0;
    random_bank();
    write_shadow();
    b = model.next_bound(cyc + 60);
    u_apb.align_access(b - offsets[v]);
    wr(R_CMD, 32'd1 << CMD_CAPTURE);
    t = u_apb.last_access_cycle;
    land = model.next_bound(t + 1);
    if (v % 2 == 1) wait_cycles(1);
    while (cyc + 2 <= land) begin
      case (i % 6)
        0: any_read(12'(R_SHADOW + 4 * (i % BANK_WORDS)));
        1: any_write(12'(R_SHADOW + 4 * (i % BANK_WORDS)), $urandom);
        2: any_write(R_CMD, 32'd1 << CMD_CAPTURE);
        3: any_write(R_CMD, 32'd1 << CMD_COMMIT);
        4: any_read(R_STATUS);
        default: any_read(R_EVENT);
      endcase
      i++;
    end
    if (cyc <= land - 1) u_apb.align_access(land + 1);
    any_read(12'(R_SHADOW + 4 * (v % BANK_WORDS)));
    for (int w = 0; w < BANK_WORDS; w++) any_read(12'(R_SHADOW + 4 * w));
    qwr(R_EVENT, 32'hFF);
  end
  wait_decisions(10);
  min_decisions = 100;
endtask

// READS THAT MEET EVENTS
// A read returns every register as of the edge that ends its decode cycle. Software clears
// EVENT and ALARM_CAUSE by writing back the value read, so a bit set at that edge or later must
// survive the write-back and show in the next read.

// Reads EVENT with its decode cycle at decode_at, writes the value back and reads again once the
// event is surely in. Exactly one of the two reads may return the bit.
task automatic read_and_clear_event(input longint decode_at, input int bit_index,
                                    input longint settle_until, output bit first);
  bit [31:0] d;
  bit [31:0] again;
  u_apb.align_decode(decode_at);
  rd(R_EVENT, d);
  first = d[bit_index];
  wr(R_EVENT, d);
  wait_until(settle_until);
  rd(R_EVENT, again);
  if (again[bit_index] == first)
    fail($sformatf("EVENT bit %0d read %b at decode cycle %0d and %b after the write-back",
                   bit_index, first, decode_at, again[bit_index]));
  wr(R_EVENT, 32'hFF);
endtask

task automatic test_apb_read_events();
  bit [31:0] d;
  bit [31:0] again;
  bit first;
  longint t;
  longint b;
  longint e;
  int unsigned c0;
  src_init(27, 0.002);
  reset_dut();
  wr(R_CTRL, CTRL_HOLD);
  random_bank();
  write_shadow();

  // STATUS.COMMIT_PEND in every cycle of a commit in restart, which resolves at the edge that
  // ends t + 8 and stays pending for software through t + 9
  for (int off = 1; off <= 12; off++) begin
    wr(R_CMD, 32'd1 << CMD_COMMIT);
    t = u_apb.last_access_cycle;
    u_apb.align_decode(t + off);
    rd(R_STATUS, d);
    if (d[ST_COMMIT_PEND] != (off <= 9))
      fail($sformatf("COMMIT_PEND %b in a read decoded %0d cycles after the commit",
                     d[ST_COMMIT_PEND], off));
    wait_until(t + 12);
    wr(R_EVENT, 32'hFF);
  end

  // EVENT.COMMIT_DONE, visible from t + 10, read and written back in every cycle around it
  for (int off = 1; off <= 14; off++) begin
    wr(R_CMD, 32'd1 << CMD_COMMIT);
    t = u_apb.last_access_cycle;
    read_and_clear_event(t + off, EV_COMMIT_DONE, t + off + 8, first);
    if (first != (off >= 10))
      fail($sformatf("COMMIT_DONE %b in a read decoded %0d cycles after the commit", first, off));
  end

  // a refused commit: EVENT.COMMIT_REFUSED and CNT_COMMIT_REFUSED in every cycle around it
  wr(12'(R_SHADOW + 4 * W_P1), 32'h7F_FFFF);
  for (int off = 1; off <= 14; off++) begin
    wr(R_CMD, 32'd1 << CMD_COMMIT);
    t = u_apb.last_access_cycle;
    read_and_clear_event(t + off, EV_COMMIT_REFUSED, t + off + 8, first);
    if (first != (off >= 10))
      fail($sformatf("COMMIT_REFUSED %b in a read decoded %0d cycles after the commit", first,
                     off));
  end
  for (int off = 1; off <= 20; off++) begin
    wr(12'(R_CNT + 4 * CNT_COMMIT_REFUSED), 0);
    wr(R_CMD, 32'd1 << CMD_COMMIT);
    t = u_apb.last_access_cycle;
    u_apb.align_decode(t + off);
    rd(12'(R_CNT + 4 * CNT_COMMIT_REFUSED), d);
    if (d > 1 || (off <= 8 && d != 0) || (off >= 18 && d != 1))
      fail($sformatf("CNT_COMMIT_REFUSED %0d in a read decoded %0d cycles after the commit", d,
                     off));
    wait_until(t + 30);
    rd(12'(R_CNT + 4 * CNT_COMMIT_REFUSED), d);
    if (d != 1) fail($sformatf("CNT_COMMIT_REFUSED %0d after one refused commit", d));
    wr(R_EVENT, 32'hFF);
  end

  // the same at a boundary with the datapath running: a refused commit resolves at boundary b,
  // pending shows through b + 1 and COMMIT_REFUSED from b + 2
  release_restart(CTRL_RUN);
  wait_cycles(200);
  for (int off = -3; off <= 4; off++) begin
    b = model.next_bound(cyc + 60);
    u_apb.align_access(b - 8);
    wr(R_CMD, 32'd1 << CMD_COMMIT);
    t = u_apb.last_access_cycle;
    b = model.next_bound(t + 8);
    u_apb.align_decode(b + off);
    rd(R_STATUS, d);
    if (d[ST_COMMIT_PEND] != (off <= 1))
      fail($sformatf("COMMIT_PEND %b in a read decoded %0d cycles after the boundary",
                     d[ST_COMMIT_PEND], off));
    read_and_clear_event(b + off + 2, EV_COMMIT_REFUSED, b + off + 12, first);
    if (first != (off >= 0))
      fail($sformatf("COMMIT_REFUSED %b in a read decoded %0d cycles after the boundary", first,
                     off + 2));
  end
  wr(12'(R_SHADOW + 4 * W_P1), 32'h0);

  // an ADC strobe off the grid in cycle e: ALARM_CAUSE.ADC_STROBE read and written back in
  // every cycle around it. The cause follows within 8 cycles, so it is in the register for a
  // read decoded at e + 9 and never for one decoded at e.
  wr(R_ALARM_CAUSE, 32'hFF);
  for (int off = -3; off <= 12; off++) begin
    e = model.grid0 + 16 * ((cyc - model.grid0) / 16 + 3) + 5;
    adc_extra_value = 12'($urandom);
    adc_extra_at = e;
    u_apb.align_decode(e + off);
    rd(R_ALARM_CAUSE, d);
    wr(R_ALARM_CAUSE, d);
    wait_until(e + 24);
    rd(R_ALARM_CAUSE, again);
    if (again[0] == d[0])
      fail($sformatf("ADC_STROBE read %b at decode offset %0d and %b after the write-back", d[0],
                     off, again[0]));
    if ((off <= 0 && d[0]) || (off >= 9 && !d[0]))
      fail($sformatf("ADC_STROBE %b in a read decoded %0d cycles after the strobe", d[0], off));
    wr(R_ALARM_CAUSE, 32'hFF);
  end

  // CNT_ADC_SPACING in every cycle around the strobe, counted once and never before it
  for (int off = -3; off <= 12; off++) begin
    qrd(12'(R_CNT + 4 * CNT_ADC_SPACING), d);
    c0 = d;
    e = model.grid0 + 16 * ((cyc - model.grid0) / 16 + 3) + 5;
    adc_extra_value = 12'($urandom);
    adc_extra_at = e;
    u_apb.align_decode(e + off);
    rd(12'(R_CNT + 4 * CNT_ADC_SPACING), d);
    if (d < c0 || d > c0 + 1 || (off <= 0 && d != c0) || (off >= 9 && d != c0 + 1))
      fail($sformatf("CNT_ADC_SPACING %0d from %0d in a read decoded %0d cycles after the strobe",
                     d, c0, off));
    wait_until(e + 24);
    rd(12'(R_CNT + 4 * CNT_ADC_SPACING), d);
    if (d != c0 + 1) fail($sformatf("CNT_ADC_SPACING %0d after one strobe off the grid from %0d", d, c0));
  end
  qwr(R_ALARM_CAUSE, 32'hFF);
  wait_cycles(20);
  read_monitors();
endtask
