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

  // last, a write whose access phase waits through a reset with pready low, gets one wait
  // state after it and completes in the second cycle after it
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
  u_tx.start(11, seed);  // keeps the transmit watchdog quiet with the echo canceller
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

// ACCESSES AT THE END OF A RESET

function automatic bit [31:0] build_word();
  return 32'h1 | (32'(EC) << 8) | (32'(TR) << 9) | (32'(BIQUAD) << 10) | (32'(LAT) << 16);
endfunction

// One transfer of the given kind with its setup phase in cycle setup_at, checked against the
// cycle it must complete in. Kinds: 0 read of BUILD, 1 unmapped read, 2 unmapped write,
// 3 write of AGC_LEN and its read-back.
task automatic edge_access(input int kind, input longint setup_at, input longint complete_at,
                           input string where);
  bit e;
  bit [31:0] d;
  bit [31:0] value = 32'h100 + 32'($urandom % 'h1000);
  wait_until(setup_at - 1);
  if (cyc != setup_at - 1 || u_apb.busy)
    fail($sformatf("%s: setup phase %0d cannot be placed", where, setup_at));
  case (kind)
    0: u_apb.xfer(0, R_BUILD, 0, 4'h0, 0, e, d);
    1: u_apb.xfer(0, 12'h0D8, 0, 4'h0, 0, e, d);
    2: u_apb.xfer(1, 12'h1FC, value, 4'hF, 0, e, d);
    default: u_apb.xfer(1, R_AGC_LEN, value, 4'hF, 0, e, d);
  endcase
  if (u_apb.last_setup_cycle != setup_at || u_apb.last_access_cycle != complete_at)
    fail($sformatf("%s: kind %0d set up in %0d completed in %0d, expected %0d and %0d", where,
                   kind, u_apb.last_setup_cycle, u_apb.last_access_cycle, setup_at, complete_at));
  case (kind)
    0: if (e || d != build_word())
        fail($sformatf("%s: BUILD read 0x%08h pslverr %b, expected 0x%08h", where, d, e,
                       build_word()));
    1, 2: if (!e || d != 0)
        fail($sformatf("%s: unmapped %s answered pslverr %b data 0x%08h", where,
                       kind == 1 ? "read" : "write", e, d));
    default: begin
      if (e) fail($sformatf("%s: AGC_LEN write refused", where));
      rd(R_AGC_LEN, d);
      if (d != value) fail($sformatf("%s: AGC_LEN reads 0x%08h after writing 0x%08h", where, d, value));
    end
  endcase
endtask

// Releases rst_n at the rising edge that starts cycle rise_at, in the given mode, with an access
// whose setup phase is pos cycles after the last reset cycle. The synchronizer makes the cycle
// after rise_at the last reset cycle. With the bypass the edge that ends rise_at is already out
// of reset, so the last reset cycle is the one before it.
task automatic reset_with_access(input bit scan, input int kind, input int pos);
  longint rise_at;
  longint last;
  longint setup_at;
  longint complete_at;
  @(posedge clk);
  rst_n <= 0;
  repeat (2) @(posedge clk);
  tb_test_mode = scan;
  @(negedge clk);
  rise_at = cyc + 3;
  last = scan ? rise_at - 1 : rise_at + 1;
  setup_at = last + pos;
  // one wait state after reset for a setup phase taken in it
  complete_at = (pos <= 0) ? last + 2 : setup_at + 1;
  fork
    begin
      wait_until(rise_at - 1);
      @(posedge clk);
      rst_n <= 1;
    end
    edge_access(kind, setup_at, complete_at,
                $sformatf("%s reset, setup phase %0d cycles after the last reset cycle",
                          scan ? "test-mode" : "rst_n", pos));
  join
  wait_cycles(4);
endtask

// Waits until the model shows that the next cycle is a one-cycle internal restart
task automatic wait_restart_next();
  longint limit = cyc + 200;
  do begin
    @(negedge clk);
    #0.2;
  end while (!(model.restart_q && !model_restart) && cyc < limit);
  if (cyc >= limit) fail("no internal restart seen");
endtask

task automatic test_reset_apb_edges();
  bit [31:0] d;
  bit e;
  longint r;
  src_init(4, 0.002);
  reset_dut();

  // rst_n with the synchronizer: the setup phase before, in and after the last reset cycle
  for (int kind = 0; kind < 4; kind++)
    for (int pos = -1; pos <= 1; pos++) reset_with_access(0, kind, pos);

  // an access phase without a setup phase waits one cycle like the first access after reset
  for (int kind = 0; kind < 2; kind++) begin
    u_apb.xfer(0, kind == 0 ? R_BUILD : 12'h0D8, 0, 4'h0, 0, e, d, 1);
    if (u_apb.last_waits != 1) fail($sformatf("access without setup phase waited %0d cycles", u_apb.last_waits));
    if (kind == 0 && (e || d != build_word())) fail($sformatf("BUILD without setup phase 0x%08h", d));
    if (kind == 1 && !e) fail("unmapped read without setup phase was not refused");
  end

  // a write that ends the restart, then accesses back to back in the first cycles after it
  wr(R_CTRL, CTRL_RUN);
  r = u_apb.last_access_cycle;
  edge_access(0, r + 1, r + 2, "first cycle after restart");
  edge_access(1, r + 3, r + 4, "third cycle after restart");
  wr(R_CTRL, CTRL_HOLD);
  wr(R_CTRL, CTRL_RUN);
  r = u_apb.last_access_cycle;
  edge_access(2, r + 1, r + 2, "first cycle after restart");
  wr(R_CTRL, CTRL_HOLD);
  wr(R_CTRL, CTRL_RUN);
  r = u_apb.last_access_cycle;
  edge_access(3, r + 1, r + 2, "first cycle after restart");

  // internal restarts of one cycle from the AGC budget: the setup phase in the cycle before,
  // in the restart cycle (its last) and in the first cycle after it
  wr(R_BUDGET_AGC, 1);
  wr(R_CTRL, CTRL_RUN | (32'd1 << CTRL_AUTO_RESTART));
  for (int kind = 0; kind < 4; kind++)
    for (int pos = -1; pos <= 1; pos++) begin
      wait_restart_next();
      r = cyc + 1;
      // the restarts repeat with the budget, so the one before is placed from their spacing
      if (pos < 0) begin
        longint period;
        wait_until(r + 1);
        wait_restart_next();
        period = cyc + 1 - r;
        r = cyc + 1 + period;
      end
      edge_access(kind, r + pos, r + pos + 1,
                  $sformatf("internal restart, setup phase %0d cycles after it", pos));
      if (pos <= 0 && model_restart_last != r)
        fail($sformatf("internal restart expected in cycle %0d, the model had it in %0d", r,
                       model_restart_last));
    end
  wr(R_CTRL, CTRL_HOLD);
  wr(R_BUDGET_AGC, 32'h2000);
  qrd(R_ALARM_CAUSE, d);
  qwr(R_ALARM_CAUSE, 32'hFF);
  read_monitors();
endtask

// SCAN RESET BYPASS
// rst_n falls a little after the rising edge that starts the access phase of a read, and the
// outputs must be low within that cycle. The read waits through the reset, gets one wait state
// and completes. rst_n stays low over low_edges rising edges and rises a little after the last.
// Without test_mode the second rising edge after the rise ends the last reset cycle, with it
// the edge before the rise does.
task automatic async_reset_pulse(input bit scan, input int low_edges);
  bit e;
  bit [31:0] d;
  longint fall_cyc;
  longint last;

  // alarm high from a strobe off the grid
  release_restart(CTRL_RUN);
  wait_cycles(40);
  adc_extra_value = 12'($urandom);
  adc_extra_at = model.grid0 + 16 * ((cyc - model.grid0) / 16 + 2) + 5;
  wait_until(adc_extra_at + 12);
  if (alarm !== 1'b1) fail("alarm did not rise for a strobe off the grid");

  // assertion in the access phase of a read of BUILD, which the model alone cannot show
  // within the cycle
  fork
    u_apb.xfer(0, R_BUILD, 0, 4'h0, 0, e, d);
  join_none
  repeat (2) @(posedge clk);
  #0.3;
  rst_n = 0;
  fall_cyc = cyc;
  #0.3;
`ifndef PK_MODEL_ONLY
  if (pready !== 1'b0 || prdata !== 32'd0 || pslverr !== 1'b0 || alarm !== 1'b0 ||
      lock !== 1'b0 || dec_strobe !== 1'b0)
    fail($sformatf("%s: outputs not low within the cycle rst_n fell: pready %b prdata %h alarm %b",
                   scan ? "test mode" : "function", pready, prdata, alarm));
`endif
  tb_test_mode = scan;

  // release
  last = scan ? fall_cyc + low_edges - 1 : fall_cyc + low_edges + 1;
  wait_until(fall_cyc + low_edges - 1);
  @(posedge clk);
  #0.3;
  rst_n = 1;
  wait fork;
  if (u_apb.last_access_cycle != last + 2 || e || d != build_word())
    fail($sformatf("%s reset of %0d edges: BUILD read cut by it completed in %0d with 0x%08h pslverr %b, expected %0d and 0x%08h",
                   scan ? "test-mode" : "rst_n", low_edges, u_apb.last_access_cycle, d, e,
                   last + 2, build_word()));
  rd(R_AGC_LEN, d);
  if (d != 32'h400) fail($sformatf("AGC_LEN 0x%08h after the reset, expected its reset value", d));
  rd(R_STATUS, d);
  if (d != 32'h400) fail($sformatf("STATUS 0x%08h after the reset, expected 0x400", d));
endtask

task automatic test_reset_test_mode();
  bit [31:0] d;
  src_init(4, 0.002);
  reset_dut();
  wr(R_AGC_LEN, 77);

  // function mode first, then the bypass with a pulse over one rising edge and a longer one,
  // then function mode again
  async_reset_pulse(0, 1);
  async_reset_pulse(1, 1);
  wr(R_AGC_LEN, 78);
  async_reset_pulse(1, 3);

  // accesses around the end of a reset held from rising edges
  for (int kind = 0; kind < 4; kind++)
    for (int pos = -1; pos <= 1; pos++) reset_with_access(1, kind, pos);

  // a short run in test mode, then back to function mode
  release_restart(CTRL_RUN);
  wait_cycles(300);
  read_monitors();
  reset_with_access(0, 0, 0);
  async_reset_pulse(0, 2);
  rd(R_BUILD, d);
endtask

// DECISION PORTS THROUGH A RESTART ON A STROBE CYCLE
// The timing loop is off, so there are no slips and the next dec_strobe lies 32 cycles after
// the last one. A restart whose first cycle falls there suppresses that symbol, and the value
// ports must still show the symbol emitted before it.

typedef struct {
  longint c;
  bit [2:0] symbol;
  bit [11:0] soft_value;
  bit [11:0] error_value;
} dec_seen_t;

int n_hold_written = 0;  // restarts from CTRL on a strobe cycle
int n_hold_internal = 0;  // internal restarts on a strobe cycle

function automatic void note_decision(inout dec_seen_t seen);
  seen.c = cyc;
  seen.symbol = dec_symbol;
  seen.soft_value = dec_soft;
  seen.error_value = dec_error;
endfunction

// Returns at a dec_strobe that comes 32 cycles after the one before it
task automatic wait_strobe_pair(output dec_seen_t last);
  longint previous;
  longint limit = cyc + 4000;
  last.c = -1;
  while (cyc < limit) begin
    @(negedge clk);
    if (dec_strobe !== 1'b1) continue;
    previous = last.c;
    note_decision(last);
    if (previous >= 0 && last.c - previous == 32) return;
  end
  fail("no two dec_strobes 32 cycles apart");
endtask

task automatic check_restart_hold(input longint d, input dec_seen_t last, input string kind);
  if (dec_strobe !== 1'b0) fail($sformatf("dec_strobe in the %s restart cycle %0d", kind, d));
  if (dec_symbol !== last.symbol || dec_soft !== last.soft_value ||
      dec_error !== last.error_value)
    fail($sformatf(
         "%s restart in cycle %0d, 32 cycles after the dec_strobe in %0d: symbol %0d soft 0x%03h error 0x%03h, expected the held symbol %0d soft 0x%03h error 0x%03h",
         kind, d, last.c, dec_symbol, dec_soft, dec_error, last.symbol, last.soft_value,
         last.error_value));
endtask

// CTRL.RESTART with its access phase in the cycle before the next strobe cycle d
task automatic restart_on_strobe();
  dec_seen_t last;
  longint d;
  wait_strobe_pair(last);
  if (last.c < 0) return;
  d = last.c + 32;
  u_apb.align_access(d - 1);
  wr(R_CTRL, CTRL_HOLD);
  wait_until(d);
  #0.2;
  if (u_apb.last_access_cycle != d - 1 || model_restart_last != d) begin
    fail($sformatf("restart write for cycle %0d completed in %0d, model restart in %0d", d,
                   u_apb.last_access_cycle, model_restart_last));
    return;
  end
  n_hold_written++;
  check_restart_hold(d, last, "written");
endtask

// A bank from the channel case or a random one, written during restart
task automatic hold_bank(input int cursor, input bit random);
  bit [15:0] gain;
  wr(R_CURSOR, cursor);
  if (random) begin
    random_bank();
    wr(R_AGC_GAIN, 32'h800);
  end else begin
    load_coefs(link_channel, cursor, gain);
    wr(R_AGC_GAIN, 32'(gain));
  end
  load_bank();
endtask

task automatic test_reset_dec_hold();
  int written_cursors[6] = '{3, 1, 8, 5, 12, 2};
  int internal_cursors[3] = '{3, 6, 1};
  bit [31:0] d;
  src_init(4, 0.002);
  u_tx.start(11, seed);  // keeps the transmit watchdog quiet with the echo canceller
  reset_dut();
  configure_link(3);
  start_link(600);
  wait_decisions(40);

  // restart written so that its first cycle is a strobe cycle
  foreach (written_cursors[i]) begin
    restart_on_strobe();
    wait_cycles(10 + $urandom % 40);
    hold_bank(written_cursors[i], i % 2 == 0);
    release_restart(CTRL_RUN);
    wait_decisions(20 + $urandom % 20);
  end

  // AGC never ends and its budget restarts the link every 32 B + 1 cycles, one cycle later on
  // the ADC grid each time, so one restart in 16 falls on a strobe cycle
  wr(R_CTRL, CTRL_HOLD);
  wr(R_AGC_LEN, 32'hF_FFFF);
  foreach (internal_cursors[i]) begin
    int budget = 6 + $urandom % 4;
    int hits = 0;
    longint entry;
    longint r;
    hold_bank(internal_cursors[i], i % 2 == 1);
    wr(R_BUDGET_AGC, budget);
    release_restart(CTRL_RUN | (32'd1 << CTRL_AUTO_RESTART));
    entry = u_apb.last_access_cycle + 1;
    for (int n = 0; n < 40 && hits < 2; n++) begin
      dec_seen_t last;
      last.c = -1;
      r = entry + 32 * budget;
      while (cyc < r) begin
        @(negedge clk);
        if (cyc < r && dec_strobe === 1'b1) note_decision(last);
      end
      #0.2;
      if (model_restart_last != r) begin
        fail($sformatf(
             "internal restart expected in cycle %0d with budget %0d, the model had it in %0d", r,
             budget, model_restart_last));
        break;
      end
      if (last.c >= 0 && last.c + 32 == r) begin
        hits++;
        n_hold_internal++;
        check_restart_hold(r, last, "internal");
      end
      entry = r + 1;
    end
    if (hits == 0)
      fail($sformatf("no internal restart fell on a strobe cycle at cursor %0d and budget %0d",
                     internal_cursors[i], budget));
    wr(R_CTRL, CTRL_HOLD);
  end

  // the grid of 32 cycles holds only without slips
  qrd(12'(R_CNT + 4 * CNT_SLIP), d);
  if (d != 0) fail($sformatf("%0d slips in a run without the timing loop", d));
  read_monitors();
  $display("[tb] restarts on a strobe cycle: %0d written, %0d internal", n_hold_written,
           n_hold_internal);
  if (n_hold_written != $size(written_cursors))
    fail($sformatf("%0d of %0d written restarts fell on a strobe cycle", n_hold_written,
                   $size(written_cursors)));
  min_decisions = 200;
endtask
