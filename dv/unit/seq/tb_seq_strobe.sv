// Strobe supervisor part of the sequencer testbench: random strobe traffic against a cycle model.
module tb_seq_strobe (
    input  logic clk,
    output logic done
);

  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Model arithmetic is done in int and longint.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int SEED = 23;
  localparam int RST_CYCLES = 3;
  localparam int RUN_CYCLES = 160000;
  localparam int PLAN_W = 1024;  // cycles a strobe can be planned ahead
  localparam int MAX_REPORTS = 20;

  // Stimulus modes of one stream
  localparam int GM_CLEAN = 0;  // every grid point
  localparam int GM_FAULTY = 1;  // missing, late and extra strobes
  localparam int GM_STOPPED = 2;  // no strobes for a while
  localparam int GM_DRIFT = 3;  // the source moves to another grid

  localparam int ADC = 0;
  localparam int TX = 1;

  int passed = 0;
  int failed = 0;
  int reports = 0;
  longint cyc;

  // DUT SIGNALS
  logic rst_n;
  logic dp_restart;
  logic adc_strobe;
  logic [PK_ADC_W-1:0] adc_sample;
  logic tx_strobe;
  logic [PK_SYM_W-1:0] tx_symbol;

  wire ec_adc_valid_s1;
  wire [PK_ADC_W-1:0] ec_adc_sample_s1;
  wire ec_adc_missing_s1;
  wire ec_tx_valid_s1;
  wire [PK_LEV_W-1:0] ec_tx_level_s1;
  wire ec_adc_spacing_evt;
  wire ec_adc_missing_evt;
  wire ec_tx_spacing_evt;
  wire ec_tx_missing_evt;
  wire ec_adc_wdog_evt;
  wire ec_tx_wdog_evt;
  wire ec_adc_wdog_active;
  wire ec_tx_wdog_active;
  wire ec_adc_wdog_next;
  wire ec_tx_wdog_next;
  wire no_adc_wdog_next;
  wire no_tx_wdog_next;

  wire no_adc_valid_s1;
  wire [PK_ADC_W-1:0] no_adc_sample_s1;
  wire no_adc_missing_s1;
  wire no_tx_valid_s1;
  wire [PK_LEV_W-1:0] no_tx_level_s1;
  wire no_adc_spacing_evt;
  wire no_adc_missing_evt;
  wire no_tx_spacing_evt;
  wire no_tx_missing_evt;
  wire no_adc_wdog_evt;
  wire no_tx_wdog_evt;
  wire no_adc_wdog_active;
  wire no_tx_wdog_active;

  pk_seq_strobe #(
      .EC_ENABLE(1)
  ) u_ec (
      .clk                (clk),
      .rst_n              (rst_n),
      .dp_restart         (dp_restart),
      .adc_strobe         (adc_strobe),
      .adc_sample         (adc_sample),
      .tx_strobe          (tx_strobe),
      .tx_symbol          (tx_symbol),
      .seq_adc_valid_s1   (ec_adc_valid_s1),
      .seq_adc_sample_s1  (ec_adc_sample_s1),
      .seq_adc_missing_s1 (ec_adc_missing_s1),
      .seq_tx_valid_s1    (ec_tx_valid_s1),
      .seq_tx_level_s1    (ec_tx_level_s1),
      .seq_adc_spacing_evt(ec_adc_spacing_evt),
      .seq_adc_missing_evt(ec_adc_missing_evt),
      .seq_tx_spacing_evt (ec_tx_spacing_evt),
      .seq_tx_missing_evt (ec_tx_missing_evt),
      .seq_adc_wdog_evt   (ec_adc_wdog_evt),
      .seq_tx_wdog_evt    (ec_tx_wdog_evt),
      .seq_adc_wdog_active(ec_adc_wdog_active),
      .seq_tx_wdog_active (ec_tx_wdog_active),
      .seq_adc_wdog_next  (ec_adc_wdog_next),
      .seq_tx_wdog_next   (ec_tx_wdog_next)
  );

  pk_seq_strobe #(
      .EC_ENABLE(0)
  ) u_no_ec (
      .clk                (clk),
      .rst_n              (rst_n),
      .dp_restart         (dp_restart),
      .adc_strobe         (adc_strobe),
      .adc_sample         (adc_sample),
      .tx_strobe          (tx_strobe),
      .tx_symbol          (tx_symbol),
      .seq_adc_valid_s1   (no_adc_valid_s1),
      .seq_adc_sample_s1  (no_adc_sample_s1),
      .seq_adc_missing_s1 (no_adc_missing_s1),
      .seq_tx_valid_s1    (no_tx_valid_s1),
      .seq_tx_level_s1    (no_tx_level_s1),
      .seq_adc_spacing_evt(no_adc_spacing_evt),
      .seq_adc_missing_evt(no_adc_missing_evt),
      .seq_tx_spacing_evt (no_tx_spacing_evt),
      .seq_tx_missing_evt (no_tx_missing_evt),
      .seq_adc_wdog_evt   (no_adc_wdog_evt),
      .seq_tx_wdog_evt    (no_tx_wdog_evt),
      .seq_adc_wdog_active(no_adc_wdog_active),
      .seq_tx_wdog_active (no_tx_wdog_active),
      .seq_adc_wdog_next  (no_adc_wdog_next),
      .seq_tx_wdog_next   (no_tx_wdog_next)
  );

  // REFERENCE MODEL
  // Absolute cycle numbers of the last grid point and of the last taken
  // strobe or restart; exp_* are the outputs due in the next cycle.
  typedef struct {
    bit grid;
    longint last_grid;
    longint last_mark;
    bit fired;
    bit valid;
    int data;
    bit missing;
    bit spacing;
    bit wdog_evt;
    bit active;
  } stream_t;

  stream_t model[2];

  function automatic stream_t stream_reset(longint now);
    stream_t s;
    s.grid = 0;
    s.last_grid = 0;
    s.last_mark = now;
    s.fired = 0;
    s.valid = 0;
    s.data = 0;
    s.missing = 0;
    s.spacing = 0;
    s.wdog_evt = 0;
    s.active = 0;
    return s;
  endfunction

  function automatic stream_t stream_step(stream_t s, longint now, bit restart, bit strobe,
                                          int data, int period, int wdog);
    bit take = 0;
    bit insert = 0;
    bit drop = 0;
    bit fire = 0;
    bit on_grid;
    if (restart) begin
      s.grid = 0;
    end else begin
      on_grid = s.grid && (now - s.last_grid == period);
      take = strobe && (!s.grid || on_grid);
      drop = strobe && s.grid && !on_grid;
      insert = !strobe && on_grid;
      if (take || insert) begin
        s.grid = 1;
        s.last_grid = now;
      end
    end
    if (restart || take) begin
      s.last_mark = now;
      s.fired = 0;
    end else if (!s.fired && now - s.last_mark == wdog) begin
      fire = 1;
      s.fired = 1;
    end
    s.valid = take || insert;
    s.data = take ? data : 0;
    s.missing = insert;
    s.spacing = drop;
    s.wdog_evt = fire;
    s.active = s.fired;
    return s;
  endfunction

  function automatic int tx_level(int symbol);
    return (2 * symbol - 7) & 'hF;
  endfunction

  // COVERAGE
  int cov_take[2];
  int cov_drop[2];
  int cov_insert[2];
  int cov_fire[2];
  int cov_wake[2];  // taken strobe that ends an expired watchdog
  int cov_first_after_restart[2];
  int cov_in_restart[2];
  int cov_restart;
  int cov_restart_active;  // restart while a watchdog is expired

  // STIMULUS
  bit [PLAN_W-1:0] plan[2];
  longint slot[2];
  int gmode[2];
  int gleft[2];
  longint restart_at;
  int restart_left;

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic int period_of(int stream);
    return (stream == ADC) ? PK_ADC_PERIOD : PK_TX_PERIOD;
  endfunction

  task automatic plan_strobe(int stream, longint at);
    plan[stream][at%PLAN_W] = 1'b1;
  endtask

  task automatic pick_mode(int stream);
    int r;
    r = rand_range(0, 99);
    if (r < 35) begin
      gmode[stream] = GM_CLEAN;
      gleft[stream] = rand_range(2, 12);
    end else if (r < 70) begin
      gmode[stream] = GM_FAULTY;
      gleft[stream] = rand_range(4, 20);
    end else if (r < 85) begin
      gmode[stream] = GM_STOPPED;
      gleft[stream] = rand_range(1, 8);
    end else begin
      gmode[stream] = GM_DRIFT;
      gleft[stream] = 1;
    end
  endtask

  // Strobe plan of one stream at the grid slot that falls in cycle now
  task automatic plan_slot(int stream, longint now);
    int p;
    int r;
    p = period_of(stream);
    case (gmode[stream])
      GM_CLEAN: plan_strobe(stream, now);
      GM_FAULTY: begin
        r = rand_range(0, 99);
        if (r < 50) begin
          plan_strobe(stream, now);
        end else if (r < 65) begin
          // missing
        end else if (r < 80) begin
          plan_strobe(stream, now + rand_range(1, p - 1));
        end else begin
          plan_strobe(stream, now);
          plan_strobe(stream, now + rand_range(1, p - 1));
        end
      end
      GM_STOPPED: begin
      end
      default: begin
        // A strobe source on a new grid: its strobes are dropped until a restart.
        slot[stream] = now + rand_range(1, p - 1);
        plan_strobe(stream, slot[stream]);
      end
    endcase
    if (gmode[stream] != GM_DRIFT) slot[stream] = now + p;
    else slot[stream] = slot[stream] + p;
    gleft[stream]--;
    if (gleft[stream] <= 0) pick_mode(stream);
  endtask

  // Where each stream starts after a restart ending in cycle last
  task automatic anchor_after_restart(int stream, longint last);
    int r;
    r = rand_range(0, 99);
    if (r < 30) begin
      slot[stream] = last + 1;
    end else if (r < 50) begin
      plan_strobe(stream, last);
      slot[stream] = last + 1;
    end else if (r < 60) begin
      slot[stream] = last + 1 + rand_range(period_of(stream) * 2, period_of(stream) * 6);
    end else begin
      slot[stream] = last + 1 + rand_range(1, period_of(stream) * 2);
    end
    gmode[stream] = GM_CLEAN;
    gleft[stream] = rand_range(1, 6);
  endtask

  // CHECKS
  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reports < MAX_REPORTS) begin
        reports++;
        $display("strobe cycle %0d: %s", cyc, what);
      end
    end
  endtask

  task automatic fail(string what);
    check(0, what);
  endtask

  // Watchdog states announced for the next cycle, as lock needs them
  logic [3:0] wdog_next_q;
  bit have_next = 0;

  task automatic check_outputs();
    bit ok;
    if (have_next) begin
      ok = {ec_adc_wdog_active, ec_tx_wdog_active, no_adc_wdog_active, no_tx_wdog_active} ==
          wdog_next_q;
      if (ok) passed++;
      else fail("watchdog state differs from the one announced a cycle earlier");
    end
    wdog_next_q = {ec_adc_wdog_next, ec_tx_wdog_next, no_adc_wdog_next, no_tx_wdog_next};
    have_next = 1;
    // ADC, both builds
    ok = ec_adc_valid_s1 == model[ADC].valid && ec_adc_missing_s1 == model[ADC].missing &&
        ec_adc_spacing_evt == model[ADC].spacing && ec_adc_missing_evt == model[ADC].missing &&
        ec_adc_wdog_evt == model[ADC].wdog_evt && ec_adc_wdog_active == model[ADC].active &&
        (!model[ADC].valid || ec_adc_sample_s1 == PK_ADC_W'(model[ADC].data));
    if (ok) passed++;
    else
      fail($sformatf(
           "adc valid %b missing %b spacing %b wdog %b/%b sample %h, expected %b %b %b %b/%b %h",
           ec_adc_valid_s1,
           ec_adc_missing_s1,
           ec_adc_spacing_evt,
           ec_adc_wdog_evt,
           ec_adc_wdog_active,
           ec_adc_sample_s1,
           model[ADC].valid,
           model[ADC].missing,
           model[ADC].spacing,
           model[ADC].wdog_evt,
           model[ADC].active,
           model[ADC].data
           ));
    ok = no_adc_valid_s1 == ec_adc_valid_s1 && no_adc_sample_s1 == ec_adc_sample_s1 &&
        no_adc_missing_s1 == ec_adc_missing_s1 && no_adc_spacing_evt == ec_adc_spacing_evt &&
        no_adc_missing_evt == ec_adc_missing_evt && no_adc_wdog_evt == ec_adc_wdog_evt &&
        no_adc_wdog_active == ec_adc_wdog_active;
    if (ok) passed++;
    else fail("adc outputs differ between the builds");

    // Transmit, echo canceller build
    ok = ec_tx_valid_s1 == model[TX].valid && ec_tx_spacing_evt == model[TX].spacing &&
        ec_tx_missing_evt == model[TX].missing && ec_tx_wdog_evt == model[TX].wdog_evt &&
        ec_tx_wdog_active == model[TX].active &&
        (!model[TX].valid || ec_tx_level_s1 == PK_LEV_W'(model[TX].data));
    if (ok) passed++;
    else
      fail($sformatf(
           "tx valid %b spacing %b missing %b wdog %b/%b level %h, expected %b %b %b %b/%b %h",
           ec_tx_valid_s1,
           ec_tx_spacing_evt,
           ec_tx_missing_evt,
           ec_tx_wdog_evt,
           ec_tx_wdog_active,
           ec_tx_level_s1,
           model[TX].valid,
           model[TX].spacing,
           model[TX].missing,
           model[TX].wdog_evt,
           model[TX].active,
           model[TX].data
           ));

    // Transmit, build without the echo canceller
    ok = !no_tx_valid_s1 && no_tx_level_s1 == '0 && !no_tx_spacing_evt && !no_tx_missing_evt &&
        !no_tx_wdog_evt && !no_tx_wdog_active;
    if (ok) passed++;
    else fail("transmit outputs active without the echo canceller");
  endtask

  task automatic update_coverage();
    for (int s = 0; s < 2; s++) begin
      bit strobe;
      strobe = (s == ADC) ? adc_strobe : tx_strobe;
      if (model[s].valid && !model[s].missing) cov_take[s]++;
      if (model[s].spacing) cov_drop[s]++;
      if (model[s].missing) cov_insert[s]++;
      if (model[s].wdog_evt) cov_fire[s]++;
      if (strobe && dp_restart) cov_in_restart[s]++;
    end
  endtask

  // MAIN LOOP
  bit restart_q;

  initial begin
    void'($urandom(SEED));
    cyc = 0;
    done = 1'b0;
    rst_n = 1'b0;
    dp_restart = 1'b0;
    adc_strobe = 1'b0;
    tx_strobe = 1'b0;
    adc_sample = '0;
    tx_symbol = '0;
    plan[ADC] = '0;
    plan[TX] = '0;
    restart_q = 1'b1;
    restart_left = 0;
    restart_at = RST_CYCLES + rand_range(200, 900);
    for (int s = 0; s < 2; s++) begin
      model[s] = stream_reset(0);
      slot[s]  = RST_CYCLES + rand_range(0, 40);
      pick_mode(s);
    end
    forever begin
      @(posedge clk);
      step();
    end
  end

  task automatic step();
    longint next;
    bit prev_active[2];

    // Outputs of this cycle, then the model advances on its inputs
    if (rst_n && !done) begin
      check_outputs();
      update_coverage();
    end
    for (int s = 0; s < 2; s++) prev_active[s] = model[s].active;
    if (!rst_n) begin
      model[ADC] = stream_reset(cyc);
      model[TX]  = stream_reset(cyc);
    end else begin
      if (dp_restart && (model[ADC].active || model[TX].active)) cov_restart_active++;
      model[ADC] = stream_step(model[ADC], cyc, dp_restart, adc_strobe, int'(adc_sample),
                               PK_ADC_PERIOD, PK_ADC_WDOG);
      model[TX] = stream_step(model[TX], cyc, dp_restart, tx_strobe, tx_level(int'(tx_symbol)),
                              PK_TX_PERIOD, PK_TX_WDOG);
      for (int s = 0; s < 2; s++) begin
        bit strobe;
        strobe = (s == ADC) ? adc_strobe : tx_strobe;
        if (prev_active[s] && model[s].valid && !model[s].missing) cov_wake[s]++;
        if (restart_q && !dp_restart && strobe) cov_first_after_restart[s]++;
      end
    end
    restart_q = dp_restart || !rst_n;

    // Inputs of the next cycle
    next = cyc + 1;
    rst_n <= (next >= RST_CYCLES);
    if (restart_left == 0 && next == restart_at) begin
      restart_left = rand_range(1, 4);
      cov_restart++;
    end
    dp_restart <= (restart_left > 0);
    if (restart_left > 0) begin
      restart_left--;
      if (restart_left == 0) begin
        anchor_after_restart(ADC, next);
        anchor_after_restart(TX, next);
        restart_at = next + rand_range(300, 3000);
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (next == slot[s]) plan_slot(s, next);
    end
    adc_strobe <= plan[ADC][next%PLAN_W];
    tx_strobe  <= plan[TX][next%PLAN_W];
    plan[ADC][next%PLAN_W] = 1'b0;
    plan[TX][next%PLAN_W]  = 1'b0;
    adc_sample <= PK_ADC_W'($urandom);
    tx_symbol  <= PK_SYM_W'($urandom);

    if (next == RUN_CYCLES) finish_part();
    cyc = next;
  endtask

  task automatic cover_item(string name, int count, int least);
    if (count >= least) begin
      passed++;
    end else begin
      failed++;
      $display("strobe coverage: %s reached %0d of %0d", name, count, least);
    end
  endtask

  task automatic finish_part();
    cover_item("adc taken", cov_take[ADC], 1000);
    cover_item("adc dropped", cov_drop[ADC], 200);
    cover_item("adc inserted", cov_insert[ADC], 200);
    cover_item("adc watchdog", cov_fire[ADC], 30);
    cover_item("adc watchdog cleared by a strobe", cov_wake[ADC], 20);
    cover_item("adc strobe in the first cycle after restart", cov_first_after_restart[ADC], 10);
    cover_item("adc strobe during restart", cov_in_restart[ADC], 10);
    cover_item("tx taken", cov_take[TX], 500);
    cover_item("tx dropped", cov_drop[TX], 100);
    cover_item("tx inserted", cov_insert[TX], 100);
    cover_item("tx watchdog", cov_fire[TX], 20);
    cover_item("tx watchdog cleared by a strobe", cov_wake[TX], 10);
    cover_item("tx strobe in the first cycle after restart", cov_first_after_restart[TX], 10);
    cover_item("restart", cov_restart, 40);
    cover_item("restart with an expired watchdog", cov_restart_active, 5);
    $display("strobe part: adc %0d taken %0d dropped %0d inserted %0d watchdogs, %0d restarts",
             cov_take[ADC], cov_drop[ADC], cov_insert[ADC], cov_fire[ADC], cov_restart);
    done = 1'b1;
  endtask

endmodule
