// Sequencer part of the testbench: directed walks and random traffic against a decision model.
module tb_seq_fsm (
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

  localparam int SEED = 41;
  localparam int RST_CYCLES = 3;
  localparam int LAG = 8;  // decision to state, mode and reference
  localparam int GUARD = 10;  // quiet cycles kept around budget ends and watchdog changes
  localparam int MAX_REPORTS = 40;
  localparam int RANDOM_RUNS = 6;
  localparam int RANDOM_DECISIONS = 2500;
  localparam int PRBS_LEN = 4096;
  localparam longint MSE_INIT = 64'h3F_FFFF;
  localparam int LOG2F[16] = '{
      0,
      22,
      44,
      63,
      82,
      100,
      118,
      134,
      150,
      165,
      179,
      193,
      207,
      220,
      232,
      244
  };

  int passed = 0;
  int failed = 0;
  int reports = 0;
  longint cyc;
  string case_name = "reset";

  // DUT SIGNALS
  logic rst_n;
  // Restart and watchdogs are driven one cycle ahead, as the register block
  // and the strobe supervisor announce them, and the sequencer sees them a
  // cycle later.
  logic restart_cmd;
  logic adc_wdog_cmd;
  logic tx_wdog_cmd;
  logic regs_restart;
  logic cfg_auto_restart;
  logic cfg_agc_track;
  logic cfg_agc_freeze;
  logic [3:0] cfg_mse_shift;
  logic [PK_MSE_W-1:0] cfg_thr_blind;
  logic [PK_MSE_W-1:0] cfg_thr_handover;
  logic [PK_MSE_W-1:0] cfg_thr_lock_on;
  logic [PK_MSE_W-1:0] cfg_thr_lock_off;
  logic [PK_MSE_W-1:0] cfg_thr_rollback;
  logic [7:0] cfg_rollback_limit;
  logic [19:0] cfg_agc_len;
  logic [15:0] cfg_train_min;
  logic [7:0] cfg_train_verify;
  logic [7:0] cfg_train_mismatch;
  logic [5*24-1:0] cfg_budget;
  logic dec_strobe;
  logic [PK_SYM_W-1:0] dec_symbol;
  logic [PK_SOFT_W-1:0] dec_error;
  logic adc_wdog_active;
  logic tx_wdog_active;
  logic mon_rollback_done;
  logic [PK_MSE_W-1:0] mon_good_mse;

  wire seq_restart_pulse;
  wire seq_restart_pulse_next;
  wire [PK_SEQ_W-1:0] seq_state;
  wire [PK_MODE_W-1:0] seq_mode;
  wire [PK_SYM_W-1:0] seq_ref_sym;
  wire [PK_MSE_W-1:0] seq_mse;
  wire seq_mse_valid;
  wire [PK_SNR_W-1:0] seq_snr;
  wire seq_lock;
  wire seq_hold;
  wire seq_armed;
  wire seq_rollback_req;
  wire seq_agc_enable;
  wire seq_agc_start;
  wire seq_timeout_evt;
  wire seq_relock_evt;
  wire seq_rollback_limit_evt;

  pk_seq u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_restart          (regs_restart),
      .regs_restart_next     (restart_cmd),
      .cfg_auto_restart      (cfg_auto_restart),
      .cfg_agc_track         (cfg_agc_track),
      .cfg_agc_freeze        (cfg_agc_freeze),
      .cfg_mse_shift         (cfg_mse_shift),
      .cfg_thr_blind         (cfg_thr_blind),
      .cfg_thr_handover      (cfg_thr_handover),
      .cfg_thr_lock_on       (cfg_thr_lock_on),
      .cfg_thr_lock_off      (cfg_thr_lock_off),
      .cfg_thr_rollback      (cfg_thr_rollback),
      .cfg_rollback_limit    (cfg_rollback_limit),
      .cfg_agc_len           (cfg_agc_len),
      .cfg_train_min         (cfg_train_min),
      .cfg_train_verify      (cfg_train_verify),
      .cfg_train_mismatch    (cfg_train_mismatch),
      .cfg_budget            (cfg_budget),
      .dec_strobe            (dec_strobe),
      .dec_symbol            (dec_symbol),
      .dec_error             (dec_error),
      .adc_wdog_active       (adc_wdog_active),
      .adc_wdog_next         (adc_wdog_cmd),
      .tx_wdog_active        (tx_wdog_active),
      .tx_wdog_next          (tx_wdog_cmd),
      .mon_rollback_done     (mon_rollback_done),
      .mon_good_mse          (mon_good_mse),
      .seq_restart_pulse     (seq_restart_pulse),
      .seq_restart_pulse_next(seq_restart_pulse_next),
      .seq_state             (seq_state),
      .seq_mode              (seq_mode),
      .seq_ref_sym           (seq_ref_sym),
      .seq_mse               (seq_mse),
      .seq_mse_valid         (seq_mse_valid),
      .seq_snr               (seq_snr),
      .seq_lock              (seq_lock),
      .seq_hold              (seq_hold),
      .seq_armed             (seq_armed),
      .seq_rollback_req      (seq_rollback_req),
      .seq_agc_enable        (seq_agc_enable),
      .seq_agc_start         (seq_agc_start),
      .seq_timeout_evt       (seq_timeout_evt),
      .seq_relock_evt        (seq_relock_evt),
      .seq_rollback_limit_evt(seq_rollback_limit_evt)
  );

  // CHECKS
  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reports < MAX_REPORTS) begin
        reports++;
        $display("seq cycle %0d [%s]: %s", cyc, case_name, what);
      end
    end
  endtask

  task automatic fail(string what);
    check(0, what);
  endtask

  // REFERENCE MODEL
  // The model follows the specification decision by decision. Its state is
  // compared with the DUT once LAG cycles have passed without an event, while
  // pulses tied to a cycle (MSE update, rollback request, timeout, internal
  // restart, AGC entry) are compared exactly.
  int m_state;
  longint m_mse;
  int m_count;
  int m_seed;
  int m_verify;  // predictions made on the current seed
  int m_fail;  // of them failed
  bit m_inv;  // seed polarity inverted
  bit [PK_PRBS_ORDER-1:0] m_prbs;
  bit m_lock;
  bit m_armed;
  bit m_hold;
  int m_hold_count;
  bit m_relock_on;
  int m_relock_count;
  int m_rollbacks;
  bit m_data_locked;
  bit m_restart_q;
  longint m_quiet_from;
  bit m_entry_pend;
  longint m_entry_by;
  bit m_deadline_on;
  longint m_deadline;
  longint m_deadline_lo;  // earliest timeout cycle, below m_deadline after a budget write
  longint m_entry_cyc;
  int m_budget_used;
  longint m_last_dec;
  bit m_wdog_q;
  bit x_mse_valid;
  longint x_mse;
  bit x_req;
  int x_relock;
  longint x_relock_by;
  int x_limit;
  longint x_limit_by;

  // coverage
  int cov_state[7];
  int cov_timeout;
  int cov_auto_restart;
  int cov_req;
  int cov_relock;
  int cov_limit;
  int cov_lock_up;
  int cov_lock_release;
  int cov_wdog_drop;
  int cov_rollback;
  int cov_rollback_meet;
  int cov_resync;
  int cov_zero_seed;
  int cov_inverted_sync;
  int cov_tolerated;

  function automatic bit prbs_next(bit [PK_PRBS_ORDER-1:0] state);
    return state[PK_PRBS_ORDER-1] ^ state[PK_PRBS_ORDER-2];
  endfunction

  function automatic int budget_of(int state);
    if (state < PK_SEQ_AGC || state > PK_SEQ_DATA) return 0;
    return int'(cfg_budget[(state-1)*24+:24]);
  endfunction

  function automatic int dwell();
    return 4 << cfg_mse_shift;
  endfunction

  // floor(a / 256) written without a shift
  function automatic longint floor_div256(longint a);
    if (a >= 0) return a / 256;
    return -((-a + 255) / 256);
  endfunction

  function automatic int snr_model(longint mse);
    int lead;
    int frac;
    longint level;
    if (mse == 0) return 32767;
    lead = 0;
    for (int i = 0; i < PK_MSE_W; i++) if (mse[i]) lead = i;
    frac = 0;
    for (int k = 1; k <= 4; k++) begin
      frac = frac * 2;
      if (lead - k >= 0) frac = frac + int'((mse >> (lead - k)) & 1);
    end
    level = longint'(lead - 16) * 256 + LOG2F[frac];
    return 3385 - int'(floor_div256(level * 771));
  endfunction

  function automatic int mode_of(int state);
    if (state == PK_SEQ_TRAIN) return PK_MODE_TRAIN;
    if (state == PK_SEQ_DATA) return PK_MODE_DATA;
    return PK_MODE_BLIND;
  endfunction

  function automatic bit agc_of(int state);
    if (cfg_agc_freeze) return 0;
    if (state >= PK_SEQ_AGC && state <= PK_SEQ_TRAIN) return 1;
    return state == PK_SEQ_DATA && cfg_agc_track;
  endfunction

  task automatic model_restart();
    m_state = PK_SEQ_IDLE;
    m_mse = MSE_INIT;
    m_count = 0;
    m_seed = 0;
    m_verify = 0;
    m_fail = 0;
    m_inv = 0;
    m_prbs = '0;
    m_lock = 0;
    m_armed = 0;
    m_hold = 0;
    m_hold_count = 0;
    m_relock_on = 0;
    m_relock_count = 0;
    m_rollbacks = 0;
    m_data_locked = 0;
    m_entry_pend = 0;
    m_deadline_on = 0;
    x_mse_valid = 0;
    x_req = 0;
  endtask

  task automatic set_deadline(longint entry);
    int b;
    b = budget_of(m_state);
    m_entry_cyc = entry;
    m_budget_used = b;
    m_deadline_on = (b != 0) && !(m_state == PK_SEQ_DATA && m_data_locked);
    m_deadline = entry + longint'(b) * PK_PRESCALE;
    m_deadline_lo = m_deadline;
  endtask

  // A budget written in mid-state applies from the cycle after the write. When the state has
  // already used it up, the timeout may come in either of the next two cycles.
  task automatic budget_written(longint now);
    int b;
    b = budget_of(m_state);
    if (b == m_budget_used || m_entry_pend) return;
    m_budget_used = b;
    if (m_state == PK_SEQ_DATA && !m_deadline_on && m_data_locked) return;
    m_deadline_on = (b != 0);
    m_deadline = m_entry_cyc + longint'(b) * PK_PRESCALE;
    m_deadline_lo = m_deadline;
    if (m_deadline <= now + 1) begin
      m_deadline_lo = now;
      m_deadline = now + 2;
    end
  endtask

  task automatic enter(int state, longint now);
    m_state = state;
    m_count = 0;
    m_seed = 0;
    m_verify = 0;
    m_fail = 0;
    if (state == PK_SEQ_SYNC) m_inv = 0;
    m_entry_pend = 1;
    m_entry_by = now + LAG;
    m_deadline_on = 0;
  endtask

  task automatic model_decision(longint now);
    int err;
    longint prev;
    bit dec_bit;
    bit pred;
    bit lock_up;
    err = int'($signed(dec_error));
    prev = m_mse;
    m_mse = m_mse + ((longint'(err * err) - m_mse) >>> cfg_mse_shift);
    x_mse_valid = 1;
    x_mse = m_mse;
    x_req = m_armed && !m_hold && prev <= longint'(cfg_thr_rollback) &&
        m_mse > longint'(cfg_thr_rollback);
    m_last_dec = now;
    m_quiet_from = now + LAG;
    lock_up = 0;
    dec_bit = (dec_symbol == PK_SYM_TRAIN_HI);
    pred = prbs_next(m_prbs);
    m_count++;
    case (m_state)
      PK_SEQ_AGC: if (m_count >= int'(cfg_agc_len)) enter(PK_SEQ_BLIND, now);
      PK_SEQ_BLIND:
      if (m_count >= dwell() && m_mse < longint'(cfg_thr_blind)) enter(PK_SEQ_SYNC, now);
      PK_SEQ_SYNC: begin
        bit drop;
        bit seed_bit;
        drop = 0;
        seed_bit = dec_bit ^ m_inv;
        if (m_seed < PK_PRBS_ORDER) begin
          m_prbs = {m_prbs[PK_PRBS_ORDER-2:0], seed_bit};
          m_seed++;
          if (m_seed == PK_PRBS_ORDER) begin
            if (m_prbs == '0) begin
              drop = 1;
              cov_zero_seed++;
            end else if (cfg_train_verify == 0) begin
              enter(PK_SEQ_TRAIN, now);
            end
          end
        end else begin
          // after the seed the generator runs on its own
          m_prbs = {m_prbs[PK_PRBS_ORDER-2:0], pred};
          m_verify++;
          if (pred != seed_bit) m_fail++;
          if (m_fail > int'(cfg_train_mismatch)) begin
            drop = 1;
          end else if (m_verify >= int'(cfg_train_verify)) begin
            if (m_fail > 0) cov_tolerated++;
            if (m_inv) cov_inverted_sync++;
            enter(PK_SEQ_TRAIN, now);
          end
        end
        if (drop) begin
          m_seed = 0;
          m_verify = 0;
          m_fail = 0;
          m_inv = !m_inv;
          cov_resync++;
        end
      end
      PK_SEQ_TRAIN: begin
        m_prbs = {m_prbs[PK_PRBS_ORDER-2:0], pred};
        if (m_count >= int'(cfg_train_min) && m_mse < longint'(cfg_thr_handover)) begin
          enter(PK_SEQ_DATA, now);
        end
      end
      PK_SEQ_DATA: begin
        if (!m_lock && !m_hold && m_mse < longint'(cfg_thr_lock_on) &&
            !(adc_wdog_active || tx_wdog_active)) begin
          m_lock  = 1;
          lock_up = 1;
          cov_lock_up++;
        end else if (m_lock && m_mse > longint'(cfg_thr_lock_off)) begin
          m_lock = 0;
          cov_lock_release++;
        end
      end
      default: begin
      end
    endcase
    if (lock_up) begin
      m_armed = 1;
      m_rollbacks = 0;
      m_data_locked = 1;
      m_deadline_on = 0;
    end
    if (m_hold) begin
      m_hold_count++;
      if (m_hold_count >= dwell()) m_hold = 0;
    end
    if (m_relock_on) begin
      if (lock_up) begin
        m_relock_on = 0;
      end else begin
        m_relock_count++;
        if (m_relock_count >= PK_RELOCK_SYMS) begin
          m_relock_on = 0;
          x_relock++;
          x_relock_by = now + LAG;
        end
      end
    end
  endtask

  task automatic model_rollback(longint now);
    // A request of the decision in this cycle merges with the rollback.
    if (m_last_dec == now) x_req = 0;
    m_mse = longint'(mon_good_mse);
    m_lock = 0;
    m_armed = 0;
    m_hold = 1;
    m_hold_count = 0;
    m_relock_on = 1;
    m_relock_count = 0;
    if (cfg_rollback_limit != 0 && m_rollbacks + 1 == int'(cfg_rollback_limit)) begin
      x_limit++;
      x_limit_by = now + LAG;
    end
    if (m_rollbacks < 255) m_rollbacks++;
    m_quiet_from = now + LAG;
    cov_rollback++;
    if (m_last_dec >= now - 1) cov_rollback_meet++;
  endtask

  task automatic steady_checks();
    bit wdog;
    wdog = adc_wdog_active || tx_wdog_active;
    if (int'(seq_state) == m_state) passed++;
    else fail($sformatf("state %0d, expected %0d", seq_state, m_state));
    if (int'(seq_mode) == mode_of(m_state)) passed++;
    else fail($sformatf("mode %0d in state %0d", seq_mode, m_state));
    if (seq_ref_sym == (prbs_next(m_prbs) ? PK_SYM_TRAIN_HI : PK_SYM_TRAIN_LO)) passed++;
    else fail($sformatf("reference %0d, generator %h", seq_ref_sym, m_prbs));
    if (seq_lock == (m_lock && !wdog)) passed++;
    else fail($sformatf("lock %b, expected %b", seq_lock, m_lock));
    if (seq_armed == m_armed) passed++;
    else fail($sformatf("armed %b, expected %b", seq_armed, m_armed));
    if (seq_hold == m_hold) passed++;
    else fail($sformatf("hold %b, expected %b", seq_hold, m_hold));
    if (seq_agc_enable == agc_of(m_state)) passed++;
    else fail($sformatf("AGC enable %b in state %0d", seq_agc_enable, m_state));
    if (longint'(seq_mse) == m_mse) passed++;
    else fail($sformatf("MSE %h, expected %h", seq_mse, m_mse));
    if (int'($signed(seq_snr)) == snr_model(m_mse)) passed++;
    else
      fail($sformatf("SNR %0d, expected %0d for MSE %h", $signed(seq_snr), snr_model(m_mse), m_mse
           ));
  endtask

  task automatic model_step();
    bit restart;
    bit wdog;
    restart = regs_restart || seq_restart_pulse;
    wdog = adc_wdog_active || tx_wdog_active;

    if (!rst_n) begin
      model_restart();
      m_restart_q = 1;
      m_quiet_from = cyc + LAG;
      x_relock = 0;
      x_limit = 0;
      m_last_dec = -100;
      m_wdog_q = wdog;
      return;
    end

    if (m_state >= PK_SEQ_AGC && m_state <= PK_SEQ_DATA) budget_written(cyc);

    // Exact checks of this cycle
    if (seq_mse_valid == x_mse_valid) passed++;
    else fail($sformatf("MSE update %b, expected %b", seq_mse_valid, x_mse_valid));
    if (x_mse_valid) begin
      if (longint'(seq_mse) == x_mse) passed++;
      else fail($sformatf("MSE %h after decision, expected %h", seq_mse, x_mse));
    end
    if (seq_rollback_req == (x_req && !mon_rollback_done)) passed++;
    else
      fail($sformatf(
           "rollback request %b, expected %b", seq_rollback_req, x_req && !mon_rollback_done));
    if (seq_rollback_req) cov_req++;
    if (restart) begin
      if (seq_state == PK_SEQ_IDLE && !seq_lock && !seq_agc_start) passed++;
      else fail("not IDLE during restart");
    end else if (m_restart_q) begin
      if (seq_state == PK_SEQ_AGC && seq_agc_start) passed++;
      else
        fail($sformatf(
             "state %0d, AGC start %b in the first cycle after restart", seq_state, seq_agc_start));
    end else begin
      if (!seq_agc_start) passed++;
      else fail("AGC start outside AGC entry");
    end
    if (wdog)
      if (!seq_lock) passed++;
      else fail("lock with an expired watchdog");
    if (seq_timeout_evt) begin
      if (m_deadline_on && cyc >= m_deadline_lo && cyc <= m_deadline) passed++;
      else
        fail($sformatf("timeout in state %0d, budget end %0d (%b), budget %0d", m_state, m_deadline,
                       m_deadline_on, budget_of(m_state)));
      if (seq_restart_pulse == cfg_auto_restart) passed++;
      else fail("internal restart differs from AUTO_RESTART");
      cov_timeout++;
      if (seq_restart_pulse) begin
        cov_auto_restart++;
      end else begin
        m_state = PK_SEQ_FAIL;
        m_deadline_on = 0;
        m_entry_pend = 0;
        m_quiet_from = cyc + LAG;
      end
    end else begin
      if (!seq_restart_pulse) passed++;
      else fail("internal restart without timeout");
      if (m_deadline_on && cyc >= m_deadline) begin
        if (0) passed++;
        else fail($sformatf("no timeout at budget end %0d", m_deadline));
        m_deadline_on = 0;
      end
    end
    if (seq_relock_evt) begin
      if (x_relock > 0) passed++;
      else fail("relock event not expected");
      if (x_relock > 0) x_relock--;
      cov_relock++;
    end else if (x_relock > 0 && cyc > x_relock_by) begin
      if (0) passed++;
      else fail("relock event missing");
      x_relock = 0;
    end
    if (seq_rollback_limit_evt) begin
      if (x_limit > 0) passed++;
      else fail("rollback limit event not expected");
      if (x_limit > 0) x_limit--;
      cov_limit++;
    end else if (x_limit > 0 && cyc > x_limit_by) begin
      if (0) passed++;
      else fail("rollback limit event missing");
      x_limit = 0;
    end
    if (m_entry_pend && !restart) begin
      if (int'(seq_state) == m_state) begin
        m_entry_pend = 0;
        set_deadline(cyc);
      end else if (cyc >= m_entry_by) begin
        if (0) passed++;
        else fail($sformatf("state %0d not reached within %0d cycles", m_state, LAG));
        m_entry_pend = 0;
        set_deadline(cyc);
      end
    end
    if (!restart && !m_restart_q && !m_entry_pend && cyc > m_quiet_from) steady_checks();

    // The model takes the inputs of this cycle
    x_mse_valid = 0;
    x_req = 0;
    if (wdog != m_wdog_q) m_quiet_from = cyc + LAG;
    m_wdog_q = wdog;
    if (restart) begin
      model_restart();
      m_restart_q  = 1;
      m_quiet_from = cyc + LAG;
      return;
    end
    if (m_restart_q) begin
      m_state = PK_SEQ_AGC;
      m_count = 0;
      set_deadline(cyc);
      m_restart_q = 0;
    end
    if (wdog && m_lock) begin
      m_lock = 0;
      cov_wdog_drop++;
    end
    if (dec_strobe && m_state != PK_SEQ_IDLE) model_decision(cyc);
    if (mon_rollback_done) model_rollback(cyc);
    cov_state[m_state]++;
  endtask

  // The model samples each cycle at its falling edge, when inputs and outputs
  // are settled, so code running after the rising edge sees it up to date.
  always @(negedge clk) model_step();

  always @(posedge clk) cyc <= cyc + 1;

  // DRIVERS
  // Every driver starts right after a clock edge and assigns the inputs of the
  // next cycle, cyc + 1.
  longint last_dec = -100;
  longint last_rollback = -100;
  longint last_wdog = -100;
  bit prbs_bits[PRBS_LEN];
  int prbs_pos;

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  always @(posedge clk) begin
    regs_restart    <= restart_cmd;
    adc_wdog_active <= adc_wdog_cmd;
    tx_wdog_active  <= tx_wdog_cmd;
  end

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  // First cycle at or after want that keeps the decision clear of a budget
  // end, a watchdog change and the cycle after a rollback.
  function automatic longint dec_slot(longint want);
    longint at;
    at = want;
    for (int pass = 0; pass < 4; pass++) begin
      if (at < last_dec + 16) at = last_dec + 16;
      if (at == last_rollback + 1) at = last_rollback + 2;
      if (at < last_wdog + GUARD) at = last_wdog + GUARD;
      if (m_deadline_on && at >= m_deadline - GUARD && at <= m_deadline + 2) at = m_deadline + 3;
    end
    return at;
  endfunction

  task automatic wait_until(longint at);
    while (cyc + 1 < at) tick();
  endtask

  // One decision gap cycles after the previous one, with an optional rollback
  // in the same cycle (rollback_mode 1) or the next (rollback_mode 2).
  task automatic do_decide(int symbol, int err, int gap = 32, int rollback_mode = 0,
                           int good = 'h1000);
    longint at;
    at = dec_slot(last_dec + gap);
    if (at < cyc + 1) at = dec_slot(cyc + 1);
    wait_until(at);
    dec_strobe <= 1'b1;
    dec_symbol <= PK_SYM_W'(symbol);
    dec_error  <= PK_SOFT_W'(err);
    if (rollback_mode == 1) begin
      mon_rollback_done <= 1'b1;
      mon_good_mse <= PK_MSE_W'(good);
      last_rollback = at;
    end
    last_dec = at;
    tick();
    dec_strobe <= 1'b0;
    mon_rollback_done <= 1'b0;
    if (rollback_mode == 2) begin
      mon_rollback_done <= 1'b1;
      mon_good_mse <= PK_MSE_W'(good);
      last_rollback = at + 1;
      tick();
      mon_rollback_done <= 1'b0;
    end
  endtask

  task automatic do_rollback(int good);
    wait_until(last_dec + 4);
    mon_rollback_done <= 1'b1;
    mon_good_mse <= PK_MSE_W'(good);
    last_rollback = cyc + 1;
    tick();
    mon_rollback_done <= 1'b0;
  endtask

  task automatic do_set_wdog(bit adc, bit tx);
    wait_until(last_dec + GUARD);
    adc_wdog_cmd <= adc;
    tx_wdog_cmd  <= tx;
    last_wdog = cyc + 2;
    tick(2);
  endtask

  task automatic restart(int cycles);
    restart_cmd <= 1'b1;
    tick(cycles);
    restart_cmd <= 1'b0;
    tick(2);
  endtask

  task automatic defaults();
    cfg_auto_restart <= 1'b0;
    cfg_agc_track <= 1'b0;
    cfg_agc_freeze <= 1'b0;
    cfg_mse_shift <= 4'd4;
    cfg_thr_blind <= 24'h04_0000;
    cfg_thr_handover <= 24'h00_4000;
    cfg_thr_lock_on <= 24'h00_2000;
    cfg_thr_lock_off <= 24'h00_4000;
    cfg_thr_rollback <= 24'h00_8000;
    cfg_rollback_limit <= 8'd4;
    cfg_agc_len <= 20'd8;
    cfg_train_min <= 16'd20;
    cfg_train_verify <= 8'd10;
    cfg_train_mismatch <= 8'd0;
    cfg_budget <= '0;
  endtask

  task automatic set_budget(int state, int ticks);
    cfg_budget[(state-1)*24+:24] <= 24'(ticks);
  endtask

  // PRBS SOURCE
  task automatic prbs_make(int seed);
    for (int i = 0; i < PK_PRBS_ORDER; i++) prbs_bits[i] = bit'((seed >> i) & 1);
    for (int i = PK_PRBS_ORDER; i < PRBS_LEN; i++) begin
      prbs_bits[i] = prbs_bits[i-14] ^ prbs_bits[i-15];
    end
    prbs_pos = 0;
  endtask

  function automatic int prbs_symbol(bit b);
    return b ? PK_SYM_TRAIN_HI : PK_SYM_TRAIN_LO;
  endfunction

  task automatic do_send_prbs(int n, int err = 0);
    for (int i = 0; i < n; i++) begin
      do_decide(prbs_symbol(prbs_bits[prbs_pos]), err);
      prbs_pos++;
    end
  endtask

  // DIRECTED HELPERS
  task automatic expect_state(int state, string where);
    wait_until(last_dec + LAG + 1);
    tick();
    check(int'(seq_state) == state, $sformatf("%s: state %0d, expected %0d", where, seq_state, state
          ));
  endtask

  task automatic expect_lock(bit lock, string where);
    wait_until(last_dec + LAG + 1);
    tick();
    check(seq_lock == lock, $sformatf("%s: lock %b, expected %b", where, seq_lock, lock));
  endtask

  // Decisions until the model reaches a state, at most n
  task automatic do_decide_until(int state, int n, int symbol, int err, int gap = 32);
    for (int i = 0; i < n && m_state != state; i++) do_decide(symbol, err, gap);
  endtask

  // From restart to DATA with locked MSE, using the defaults
  task automatic do_walk_to_data();
    restart(3);
    for (int i = 0; i < int'(cfg_agc_len); i++) do_decide(PK_SYM_TRAIN_HI, 0);
    do_decide_until(PK_SEQ_SYNC, 400, PK_SYM_TRAIN_LO, 0);
    prbs_make(rand_range(1, 32767));
    for (int i = 0; i < 200 && m_state == PK_SEQ_SYNC; i++) do_send_prbs(1);
    do_decide_until(PK_SEQ_DATA, 400, PK_SYM_TRAIN_LO, 0);
    do_decide(3, 0);
  endtask

  // COMMANDS
  // Scenario code posts a command and waits; one driver process runs them,
  // so the long drivers are built once.
  localparam int CMD_DECIDE = 0;
  localparam int CMD_ROLLBACK = 1;
  localparam int CMD_WDOG = 2;
  localparam int CMD_UNTIL = 3;
  localparam int CMD_PRBS = 4;
  localparam int CMD_WALK = 5;

  bit cmd_busy;
  int cmd_kind;
  int cmd_arg  [5];

  task automatic post(int kind, int a0 = 0, int a1 = 0, int a2 = 0, int a3 = 0, int a4 = 0);
    cmd_kind = kind;
    cmd_arg  = '{a0, a1, a2, a3, a4};
    cmd_busy = 1;
    wait (!cmd_busy);
  endtask

  always begin
    wait (cmd_busy);
    case (cmd_kind)
      CMD_DECIDE: do_decide(cmd_arg[0], cmd_arg[1], cmd_arg[2], cmd_arg[3], cmd_arg[4]);
      CMD_ROLLBACK: do_rollback(cmd_arg[0]);
      CMD_WDOG: do_set_wdog(cmd_arg[0] != 0, cmd_arg[1] != 0);
      CMD_UNTIL: do_decide_until(cmd_arg[0], cmd_arg[1], cmd_arg[2], cmd_arg[3], cmd_arg[4]);
      CMD_PRBS: do_send_prbs(cmd_arg[0], cmd_arg[1]);
      default: do_walk_to_data();
    endcase
    cmd_busy = 0;
  end

  task automatic decide(int symbol, int err, int gap = 32, int rollback_mode = 0,
                        int good = 'h1000);
    post(CMD_DECIDE, symbol, err, gap, rollback_mode, good);
  endtask

  task automatic rollback(int good);
    post(CMD_ROLLBACK, good);
  endtask

  task automatic set_wdog(bit adc, bit tx);
    post(CMD_WDOG, int'(adc), int'(tx));
  endtask

  task automatic decide_until(int state, int n, int symbol, int err, int gap = 32);
    post(CMD_UNTIL, state, n, symbol, err, gap);
  endtask

  task automatic send_prbs(int n, int err = 0);
    post(CMD_PRBS, n, err);
  endtask

  // n decisions whatever the state
  task automatic decide_n(int n, int symbol, int err, int gap = 32);
    post(CMD_UNTIL, -1, n, symbol, err, gap);
  endtask

  task automatic walk_to_data();
    post(CMD_WALK);
    expect_state(PK_SEQ_DATA, "walk");
  endtask

  task automatic begin_case(string name);
    case_name = name;
    $display("seq case: %s", name);
  endtask

  // CASES
  task automatic case_restart();
    longint release_at;
    begin_case("restart and AGC entry");
    defaults();
    restart_cmd <= 1'b1;
    tick(5);
    check(seq_state == PK_SEQ_IDLE && !seq_agc_enable, "IDLE with the AGC frozen in restart");
    restart_cmd <= 1'b0;
    release_at = cyc + 2;
    tick(2);
    check(cyc == release_at && seq_state == PK_SEQ_AGC && seq_agc_start,
          "AGC in the first cycle after restart");
    tick();
    check(!seq_agc_start && seq_agc_enable, "AGC start lasts one cycle");
    cfg_agc_freeze <= 1'b1;
    tick(2);
    check(!seq_agc_enable, "AGC_FREEZE stops the AGC");
    cfg_agc_freeze <= 1'b0;
    tick(20);
  endtask

  task automatic case_walk();
    int ref_ok;
    begin_case("walk through the states");
    defaults();
    restart(4);
    // AGC: exactly AGC_LEN decisions
    for (int i = 0; i < 7; i++) decide(PK_SYM_TRAIN_HI, 100);
    expect_state(PK_SEQ_AGC, "AGC after 7 decisions");
    decide(PK_SYM_TRAIN_LO, 100);
    expect_state(PK_SEQ_BLIND, "BLIND after AGC_LEN decisions");

    // BLIND: the MSE holds it above THR_BLIND past the dwell
    for (int i = 0; i < 100; i++) decide(PK_SYM_TRAIN_HI, 700);
    expect_state(PK_SEQ_BLIND, "BLIND with high MSE");
    decide_until(PK_SEQ_SYNC, 100, PK_SYM_TRAIN_LO, 0);
    expect_state(PK_SEQ_SYNC, "SYNC once the MSE drops");

    // SYNC: a wrong bit in verification drops the seed and inverts the polarity, so the next
    // seed fails as well and the one after it verifies
    prbs_make(16'h3A5C);
    send_prbs(PK_PRBS_ORDER + 5);
    decide(prbs_symbol(!prbs_bits[prbs_pos]), 0);
    prbs_pos++;
    send_prbs(PK_PRBS_ORDER);
    expect_state(PK_SEQ_SYNC, "SYNC on the inverted seed");
    for (int i = 0; i < 200 && m_state == PK_SEQ_SYNC; i++) send_prbs(1);
    expect_state(PK_SEQ_TRAIN, "TRAIN after VERIFY correct predictions");

    // TRAIN: the reference follows the sequence
    ref_ok = 0;
    for (int i = 0; i < 19; i++) begin
      wait_until(last_dec + LAG + 1);
      tick();
      if (seq_ref_sym == prbs_symbol(prbs_bits[prbs_pos])) ref_ok++;
      decide(2, 0);
      prbs_pos++;
    end
    check(ref_ok == 19, $sformatf("reference symbol right in %0d of 19", ref_ok));
    expect_state(PK_SEQ_TRAIN, "TRAIN before TRAIN_MIN");
    check(seq_mode == PK_MODE_TRAIN, "TRAIN mode");
    decide(2, 0);
    expect_state(PK_SEQ_DATA, "DATA after TRAIN_MIN");
    check(seq_mode == PK_MODE_DATA && !seq_lock, "DATA mode, no lock before a DATA decision");

    // DATA: lock, release by hysteresis, MSE cause, lock again
    decide(4, 0);
    expect_lock(1, "lock on the first DATA decision");
    check(seq_armed, "armed with lock");
    decide_n(1, 4, 192);
    for (int i = 0; i < 40 && seq_lock; i++) begin
      decide(4, 192);
      wait_until(last_dec + LAG + 1);
      tick();
    end
    check(!seq_lock && seq_armed && seq_mse <= cfg_thr_rollback,
          "lock released by hysteresis before the rollback threshold");
    for (int i = 0; i < 40 && seq_mse <= cfg_thr_rollback; i++) decide(4, 192);
    check(cov_req > 0, "MSE cause after the hysteresis");
    decide_n(60, 4, 0);
    expect_lock(1, "lock returns");
  endtask

  // Decisions stuck at one level, an inverted far end and predictions failing up to MISMATCH
  task automatic case_sync_rules();
    int ref_ok;
    int errs;
    begin_case("SYNC seeds, polarity and mismatch");

    // A seed across a change of level can predict a run of equal bits, so VERIFY must be
    // longer than the longest run of the sequence (14) for a stuck receiver to stay in SYNC.
    for (int level = 0; level < 2; level++) begin
      defaults();
      cfg_train_verify <= 8'd64;
      restart(2);
      for (int i = 0; i < 8; i++) decide(1, 0);
      decide_until(PK_SEQ_SYNC, 200, PK_SYM_TRAIN_LO, 0);
      expect_state(PK_SEQ_SYNC, "SYNC");
      decide_n(150, (level == 0) ? PK_SYM_TRAIN_LO : PK_SYM_TRAIN_HI, 0);
      expect_state(PK_SEQ_SYNC, "SYNC with decisions stuck at one level");
    end
    check(cov_zero_seed >= 4, $sformatf("%0d zero seeds dropped", cov_zero_seed));
    defaults();

    // the far end equalized upside down: the inverted seed holds the true sequence
    restart(2);
    for (int i = 0; i < 8; i++) decide(1, 0);
    decide_until(PK_SEQ_SYNC, 200, PK_SYM_TRAIN_LO, 0);
    prbs_make(16'h1C3B);
    for (int i = 0; i < 300 && m_state == PK_SEQ_SYNC; i++) begin
      decide(prbs_symbol(!prbs_bits[prbs_pos]), 0);
      prbs_pos++;
    end
    expect_state(PK_SEQ_TRAIN, "TRAIN on an inverted far end");
    check(cov_inverted_sync > 0, "synchronized with the inverted polarity");
    ref_ok = 0;
    for (int i = 0; i < 12; i++) begin
      wait_until(last_dec + LAG + 1);
      tick();
      if (seq_ref_sym == prbs_symbol(prbs_bits[prbs_pos])) ref_ok++;
      decide(prbs_symbol(!prbs_bits[prbs_pos]), 0);
      prbs_pos++;
    end
    check(ref_ok == 12, $sformatf("true reference after an inverted sync in %0d of 12", ref_ok));

    // MISMATCH failed predictions are tolerated, one more drops the seed
    for (int trial = 0; trial < 2; trial++) begin
      cfg_train_verify <= 8'd40;
      cfg_train_mismatch <= 8'd3;
      restart(2);
      for (int i = 0; i < 8; i++) decide(1, 0);
      decide_until(PK_SEQ_SYNC, 200, PK_SYM_TRAIN_LO, 0);
      prbs_make(16'h2A61 + trial);
      send_prbs(PK_PRBS_ORDER);
      errs = 0;
      for (int i = 0; i < 39; i++) begin
        bit flip;
        flip = (i % 9 == 4) && errs < 3 + trial;
        if (flip) errs++;
        decide(prbs_symbol(prbs_bits[prbs_pos] ^ flip), 0);
        prbs_pos++;
      end
      expect_state(PK_SEQ_SYNC, "SYNC one prediction short");
      send_prbs(1);
      if (trial == 0) expect_state(PK_SEQ_TRAIN, "TRAIN with MISMATCH failed predictions");
      else expect_state(PK_SEQ_SYNC, "SYNC after one failed prediction more than MISMATCH");
    end
    check(cov_tolerated > 0, "synchronized with failed predictions");
    defaults();
  endtask

  task automatic case_sync_no_verify();
    begin_case("SYNC without verification");
    defaults();
    cfg_train_verify <= '0;
    restart(2);
    for (int i = 0; i < 8; i++) decide(1, 0);
    decide_until(PK_SEQ_SYNC, 200, 1, 0);
    expect_state(PK_SEQ_SYNC, "SYNC");
    prbs_make(16'h0F0F);
    send_prbs(PK_PRBS_ORDER - 1);
    expect_state(PK_SEQ_SYNC, "SYNC one seed short");
    send_prbs(1);
    expect_state(PK_SEQ_TRAIN, "TRAIN after 15 seeds with VERIFY zero");
    wait_until(last_dec + LAG + 1);
    tick();
    check(seq_ref_sym == prbs_symbol(prbs_bits[prbs_pos]), "reference after seeding alone");
  endtask

  task automatic case_budget_agc();
    longint release_at;
    begin_case("AGC budget without decisions");
    defaults();
    set_budget(PK_SEQ_AGC, 3);
    restart_cmd <= 1'b1;
    tick(3);
    restart_cmd <= 1'b0;
    release_at = cyc + 2;
    while (!seq_timeout_evt && cyc < release_at + 200) tick();
    check(cyc == release_at + 3 * PK_PRESCALE && seq_state == PK_SEQ_FAIL, $sformatf(
          "timeout %0d cycles after AGC entry", cyc - release_at));
    tick();
    check(!seq_timeout_evt, "timeout lasts one cycle");
    for (int i = 0; i < 5; i++) decide(1, 300);
    expect_state(PK_SEQ_FAIL, "FAIL keeps its state");
    check(seq_mse < MSE_INIT, "MSE follows decisions in FAIL");
    tick(200);
    check(seq_state == PK_SEQ_FAIL && !seq_agc_enable, "FAIL until restart, AGC frozen");
  endtask

  task automatic case_budget_auto();
    longint pulses[$];
    longint release_at;
    begin_case("budget with auto restart");
    defaults();
    cfg_auto_restart <= 1'b1;
    set_budget(PK_SEQ_AGC, 2);
    restart_cmd <= 1'b1;
    tick(2);
    restart_cmd <= 1'b0;
    release_at = cyc + 2;
    while (pulses.size() < 3 && cyc < release_at + 1000) begin
      tick();
      if (seq_restart_pulse) begin
        pulses.push_back(cyc);
        check(seq_state == PK_SEQ_IDLE && seq_timeout_evt, "IDLE with the internal restart");
      end
    end
    check(pulses.size() == 3, "three internal restarts");
    if (pulses.size() == 3) begin
      check(pulses[0] == release_at + 2 * PK_PRESCALE, "first internal restart");
      check(pulses[1] == pulses[0] + 1 + 2 * PK_PRESCALE, "second internal restart");
      check(pulses[2] == pulses[1] + 1 + 2 * PK_PRESCALE, "third internal restart");
    end
    restart(2);
  endtask

  task automatic case_budget_states();
    int restarts;
    begin_case("budgets of BLIND, SYNC, TRAIN and DATA");
    defaults();
    // BLIND, decisions stop
    set_budget(PK_SEQ_BLIND, 20);
    restart(2);
    for (int i = 0; i < 8; i++) decide(1, 0);
    expect_state(PK_SEQ_BLIND, "BLIND");
    for (int i = 0; i < 5; i++) decide(1, 900);
    tick(700);
    check(seq_state == PK_SEQ_FAIL, "BLIND budget runs out with no decisions");

    // SYNC, verification keeps failing
    defaults();
    set_budget(PK_SEQ_SYNC, 40);
    cfg_auto_restart <= 1'b1;
    restart(2);
    for (int i = 0; i < 8; i++) decide(1, 0);
    decide_until(PK_SEQ_SYNC, 200, 1, 0);
    restarts = cov_auto_restart;
    expect_state(PK_SEQ_SYNC, "SYNC");
    for (int i = 0; i < 60 && cov_auto_restart == restarts; i++) begin
      decide(rand_range(0, 1) ? 1 : 6, 0);
    end
    check(cov_auto_restart == restarts + 1, "SYNC budget runs out and restarts");

    // TRAIN, MSE too high for the handover
    defaults();
    set_budget(PK_SEQ_TRAIN, 30);
    cfg_train_verify <= 8'd3;
    restart(2);
    for (int i = 0; i < 8; i++) decide(1, 0);
    decide_until(PK_SEQ_SYNC, 200, 1, 0);
    prbs_make(77);
    for (int i = 0; i < 40 && m_state == PK_SEQ_SYNC; i++) send_prbs(1);
    expect_state(PK_SEQ_TRAIN, "TRAIN");
    for (int i = 0; i < 40 && seq_state == PK_SEQ_TRAIN; i++) decide(1, 600);
    check(seq_state == PK_SEQ_FAIL, "TRAIN budget runs out");

    // DATA without lock
    defaults();
    cfg_thr_lock_on <= '0;
    set_budget(PK_SEQ_DATA, 25);
    walk_to_data();
    tick(900);
    check(seq_state == PK_SEQ_FAIL, "DATA budget runs out without lock");

    // DATA with lock stops the budget
    defaults();
    set_budget(PK_SEQ_DATA, 25);
    walk_to_data();
    expect_lock(1, "lock in DATA");
    tick(2000);
    check(seq_state == PK_SEQ_DATA, "no DATA budget after the first lock");

    // zero disables
    defaults();
    restart(2);
    tick(3000);
    check(seq_state == PK_SEQ_AGC, "budget zero never runs out");
  endtask

  task automatic case_rollback();
    int evts;
    begin_case("rollback, hold, relock and limit");
    defaults();
    cfg_rollback_limit <= 8'd2;
    walk_to_data();
    expect_lock(1, "lock before rollback");

    // hold: 4 * 2^m decisions without lock, then lock
    rollback('h0100);
    tick(LAG);
    check(seq_hold && !seq_lock && !seq_armed && seq_mse == 24'h0100, "rollback state");
    for (int i = 0; i < dwell(); i++) decide(3, 0);
    expect_lock(0, "no lock in the hold");
    check(!seq_hold, "hold over after 4 * 2^m decisions");
    decide(3, 0);
    expect_lock(1, "lock after the hold");
    check(seq_armed, "armed again");

    // a lock within 2,000 decisions stops the relock timer
    evts = cov_relock;
    for (int i = 0; i < PK_RELOCK_SYMS + 10; i++) decide(3, 0, 16);
    check(cov_relock == evts, "no relock event once lock returned");

    // relock timer and limit: no lock after two rollbacks
    rollback('h0100);
    for (int i = 0; i < 30; i++) decide(3, 400);
    rollback('h0100);
    tick(LAG + 2);
    check(cov_limit == 1, "ROLLBACK_LIMIT at the second rollback");
    for (int i = 0; i < PK_RELOCK_SYMS - 2; i++) decide(3, 400, 16);
    check(cov_relock == evts, "no relock event before 2,000 decisions");
    decide(3, 400, 16);
    decide(3, 400, 16);
    tick(LAG + 2);
    check(cov_relock == evts + 1, "relock event after 2,000 decisions");
    for (int i = 0; i < 100; i++) decide(3, 400, 16);
    check(cov_relock == evts + 1, "one relock event");
    rollback('h0100);
    tick(LAG + 2);
    check(cov_limit == 1, "no second limit event past the limit");

    // lock clears the count
    decide_n(dwell() + 2, 3, 0);
    expect_lock(1, "lock after rollbacks");
    rollback('h0100);
    for (int i = 0; i < 10; i++) decide(3, 400);
    rollback('h0100);
    tick(LAG + 2);
    check(cov_limit == 2, "limit counted again from the last lock");
  endtask

  task automatic case_mse_cause();
    int reqs;
    begin_case("MSE cause");
    defaults();
    walk_to_data();
    expect_lock(1, "lock");
    // crossing in the same cycle as a rollback merges with it
    reqs = cov_req;
    for (int i = 0; i < 40 && m_mse <= 'h4000; i++) decide(3, 192);
    decide(3, 2047, 32, 1, 'h0200);
    tick(LAG);
    check(cov_req == reqs, "request merged with a rollback in the decision cycle");
    decide_n(dwell() + 2, 3, 0);
    expect_lock(1, "lock after hold");
    for (int i = 0; i < 40 && m_mse <= 'h4000; i++) decide(3, 192);
    decide(3, 2047, 32, 2, 'h0200);
    tick(LAG);
    check(cov_req == reqs, "request merged with a rollback in the next cycle");
    // not armed after restart, and DATA without lock
    cfg_thr_lock_on <= '0;
    walk_to_data();
    check(!seq_armed, "restart clears ARMED");
    for (int i = 0; i < 40 && m_mse <= 'h4000; i++) decide(3, 192);
    decide(3, 2047);
    tick(LAG);
    check(cov_req == reqs, "no request without ARMED");
    // armed, lock released by hysteresis, then the crossing
    cfg_thr_lock_on <= 24'h00_2000;
    decide_n(60, 3, 0);
    expect_lock(1, "lock");
    for (int i = 0; i < 40 && m_mse <= 'h4000; i++) decide(3, 192);
    expect_lock(0, "lock released by hysteresis");
    check(seq_armed, "armed after lock released");
    decide(3, 2047);
    tick(LAG);
    check(cov_req == reqs + 1, "request on an upward crossing");
    decide(3, 2047);
    tick(LAG);
    check(cov_req == reqs + 1, "no request while above the threshold");
    decide_n(60, 3, 0);
    decide(3, 2047);
    tick(LAG);
    check(cov_req == reqs + 2, "request on the next crossing");
  endtask

  task automatic case_wdog();
    begin_case("watchdogs force lock low");
    defaults();
    walk_to_data();
    expect_lock(1, "lock");
    set_wdog(1, 0);
    check(!seq_lock, "ADC watchdog drops lock at once");
    decide(3, 0);
    expect_lock(0, "no lock with an expired watchdog");
    set_wdog(0, 0);
    tick(LAG);
    check(!seq_lock, "lock stays low until a decision");
    decide(3, 0);
    expect_lock(1, "lock after the watchdog clears");
    set_wdog(0, 1);
    check(!seq_lock, "transmit watchdog drops lock at once");
    set_wdog(0, 0);
    decide(3, 0);
    expect_lock(1, "lock again");
    restart_cmd <= 1'b1;
    tick(2);
    check(!seq_lock && seq_state == PK_SEQ_IDLE, "restart drops lock at once");
    restart_cmd <= 1'b0;
    tick(LAG);
    // a decision that would lock during a watchdog arms nothing
    cfg_thr_lock_on <= '0;
    walk_to_data();
    set_wdog(1, 1);
    cfg_thr_lock_on <= 24'h00_2000;
    decide(3, 0);
    expect_lock(0, "no lock with both watchdogs");
    check(!seq_armed, "no ARMED from a decision during a watchdog");
    set_wdog(0, 0);
    decide(3, 0);
    expect_lock(1, "lock once the watchdogs clear");
  endtask

  task automatic case_agc_enable();
    begin_case("AGC enable by state");
    defaults();
    walk_to_data();
    tick(LAG);
    check(!seq_agc_enable, "AGC frozen in DATA without AGC_TRACK");
    cfg_agc_track <= 1'b1;
    tick(2);
    check(seq_agc_enable, "AGC tracks in DATA with AGC_TRACK");
    cfg_agc_freeze <= 1'b1;
    tick(2);
    check(!seq_agc_enable, "AGC_FREEZE wins over AGC_TRACK");
    cfg_agc_freeze <= 1'b0;
    cfg_agc_track  <= 1'b0;
    tick(LAG);
  endtask

  task automatic case_snr();
    int values[$];
    begin_case("SNR table");
    for (int f = 0; f < 16; f++) begin
      real exact;
      exact = 256.0 * $ln(1.0 + f / 16.0) / $ln(2.0);
      check(LOG2F[f] == $rtoi(exact + 0.5), $sformatf(
            "LOG2F[%0d] = %0d against %f", f, LOG2F[f], exact));
    end
    check(snr_model(0) == 32767 && snr_model(1 << 16) == 3385, "SNR anchor points");
    defaults();
    walk_to_data();
    values = '{
        0,
        1,
        2,
        3,
        15,
        16,
        17,
        'h1_0000,
        'h1_8000,
        'h3F_FFFF,
        'hFF_FFFF,
        'h80_0000,
        'h00_07FF,
        'h12_3456
    };
    for (int i = 0; i < 20; i++) values.push_back(rand_range(0, 'hFF_FFFF));
    foreach (values[i]) begin
      rollback(values[i]);
      tick(LAG + 2);
    end
  endtask

  task automatic case_reset();
    begin_case("reset in DATA");
    defaults();
    walk_to_data();
    expect_lock(1, "lock");
    rst_n <= 1'b0;
    tick(2);
    rst_n <= 1'b1;
    tick();
    check(seq_state == PK_SEQ_AGC && !seq_lock && !seq_armed && seq_mse == 24'h3F_FFFF,
          "reset clears the sequencer");
    tick(LAG);
  endtask

  // RANDOM TRAFFIC
  task automatic random_config();
    int r;
    cfg_auto_restart <= 1'($urandom % 2);
    cfg_agc_track <= 1'($urandom % 2);
    cfg_agc_freeze <= 1'($urandom % 8 == 0);
    cfg_mse_shift <= 4'(($urandom % 4 == 0) ? rand_range(4, 8) : rand_range(4, 5));
    cfg_thr_blind <= 24'(rand_range('h1_0000, 'h8_0000));
    cfg_thr_handover <= 24'(rand_range('h1000, 'h8000));
    cfg_thr_lock_on <= 24'(rand_range('h0800, 'h4000));
    cfg_thr_lock_off <= 24'(rand_range('h2000, 'h8000));
    cfg_thr_rollback <= 24'(rand_range('h4000, 'h2_0000));
    cfg_rollback_limit <= 8'(rand_range(0, 3));
    cfg_agc_len <= 20'(rand_range(0, 12));
    cfg_train_min <= 16'(rand_range(0, 30));
    cfg_train_verify <= 8'(rand_range(0, 12));
    for (int s = PK_SEQ_AGC; s <= PK_SEQ_DATA; s++) begin
      r = rand_range(0, 9);
      set_budget(s, (r < 3) ? 0 : (r < 5) ? rand_range(8, 200) : rand_range(200, 2000));
    end
  endtask

  // Full runs start from restart with every event; DATA runs start locked
  // and keep rollbacks and watchdogs rare, so lock, hysteresis and the MSE
  // cause come round often.
  task automatic random_run(int run, bit data_run);
    int phase;
    int phase_left;
    int err;
    int symbol;
    int gap;
    int r;
    int rate;
    begin_case($sformatf("random traffic %0d%s", run, data_run ? " in DATA" : ""));
    random_config();
    rate = data_run ? 4 : 1;
    if (data_run) begin
      cfg_mse_shift <= 4'(rand_range(4, 5));
      cfg_thr_lock_on <= 24'(rand_range('h0800, 'h2000));
      cfg_thr_lock_off <= 24'(rand_range('h2000, 'h6000));
      cfg_thr_rollback <= 24'(rand_range('h6000, 'h1_0000));
      cfg_budget <= '0;
      walk_to_data();
    end else begin
      restart(rand_range(1, 4));
    end
    prbs_make(rand_range(1, 32767));
    phase = 0;
    phase_left = 0;
    for (int i = 0; i < RANDOM_DECISIONS; i++) begin
      if (phase_left == 0) begin
        r = rand_range(0, 99);
        phase = (r < 45) ? 0 : (r < 65) ? 1 : (r < 90) ? 2 : 3;
        phase_left = rand_range(3, 40);
      end
      phase_left--;
      case (phase)
        0: err = rand_range(-8, 8);
        1: err = rand_range(-120, 120);
        2: err = rand_range(100, 400) * (($urandom % 2) ? 1 : -1);
        default: err = rand_range(-2048, 2047);
      endcase
      if (m_state == PK_SEQ_SYNC) begin
        symbol = prbs_symbol(prbs_bits[prbs_pos%PRBS_LEN] ^ ($urandom % 40 == 0));
        prbs_pos++;
      end else begin
        symbol = rand_range(0, 7);
      end
      gap = ($urandom % 50 == 0) ? rand_range(200, 3000) : rand_range(16, 60);
      r   = rand_range(0, 999) * rate;
      if ((adc_wdog_active || tx_wdog_active) && $urandom % 4 == 0) set_wdog(0, 0);
      if (r < 3) begin
        decide(symbol, err, gap, 1 + (r % 2), rand_range(0, 'h2_0000));
      end else if (r < 8) begin
        decide(symbol, err, gap);
        rollback(($urandom % 4 == 0) ? rand_range(0, 'hFF_FFFF) : rand_range(0, 'h8000));
      end else if (r < 27) begin
        decide(symbol, err, gap);
        set_wdog(1'($urandom % 6 == 0), 1'($urandom % 8 == 0));
      end else if (r < 31) begin
        decide(symbol, err, gap);
        wait_until(last_dec + 5);
        if ($urandom % 2 == 0) random_config();
        restart(rand_range(1, 4));
        prbs_make(rand_range(1, 32767));
      end else begin
        decide(symbol, err, gap);
      end
    end
    set_wdog(0, 0);
    tick(LAG * 2);
  endtask

  // SEQUENCE
  // Each stage runs in its own process, which keeps the generated code of
  // one process small.
  int stage = 0;

  initial begin
    void'($urandom(SEED));
    cyc = 0;
    cmd_busy = 0;
    done = 1'b0;
    rst_n = 1'b0;
    restart_cmd = 1'b1;
    dec_strobe = 1'b0;
    dec_symbol = '0;
    dec_error = '0;
    adc_wdog_cmd = 1'b0;
    tx_wdog_cmd = 1'b0;
    mon_rollback_done = 1'b0;
    mon_good_mse = '0;
    defaults();
    tick(RST_CYCLES);
    rst_n <= 1'b1;
    tick(4);
    stage = 1;
  end

  initial begin
    wait (stage == 1);
    case_restart();
    case_walk();
    case_sync_no_verify();
    case_sync_rules();
    stage = 2;
  end

  initial begin
    wait (stage == 2);
    case_budget_agc();
    case_budget_auto();
    case_budget_states();
    stage = 3;
  end

  initial begin
    wait (stage == 3);
    case_rollback();
    case_mse_cause();
    stage = 4;
  end

  initial begin
    wait (stage == 4);
    case_wdog();
    case_agc_enable();
    case_snr();
    case_reset();
    stage = 5;
  end

  initial begin
    wait (stage == 5);
    for (int run = 0; run < RANDOM_RUNS; run++) random_run(run, run % 2 != 0);
    finish_part();
  end

  task automatic cover_item(string name, int count, int least);
    if (count >= least) begin
      passed++;
    end else begin
      failed++;
      $display("seq coverage: %s reached %0d of %0d", name, count, least);
    end
  endtask

  task automatic finish_part();
    case_name = "coverage";
    cover_item("cycles in AGC", cov_state[PK_SEQ_AGC], 1000);
    cover_item("cycles in BLIND", cov_state[PK_SEQ_BLIND], 1000);
    cover_item("cycles in SYNC", cov_state[PK_SEQ_SYNC], 1000);
    cover_item("cycles in TRAIN", cov_state[PK_SEQ_TRAIN], 1000);
    cover_item("cycles in DATA", cov_state[PK_SEQ_DATA], 1000);
    cover_item("cycles in FAIL", cov_state[PK_SEQ_FAIL], 1000);
    cover_item("timeouts", cov_timeout, 20);
    cover_item("internal restarts", cov_auto_restart, 10);
    cover_item("rollback requests", cov_req, 15);
    cover_item("relock events", cov_relock, 1);
    cover_item("limit events", cov_limit, 3);
    cover_item("lock asserted", cov_lock_up, 30);
    cover_item("lock released by hysteresis", cov_lock_release, 15);
    cover_item("lock dropped by a watchdog", cov_wdog_drop, 3);
    cover_item("rollbacks", cov_rollback, 40);
    cover_item("rollbacks meeting a decision", cov_rollback_meet, 5);
    cover_item("seeding restarted", cov_resync, 5);
    cover_item("zero seeds dropped", cov_zero_seed, 4);
    cover_item("synchronizations with the inverted polarity", cov_inverted_sync, 1);
    cover_item("synchronizations with failed predictions", cov_tolerated, 1);
    $display("seq part: %0d timeouts, %0d rollbacks, %0d requests, %0d lock", cov_timeout,
             cov_rollback, cov_req, cov_lock_up);
    done = 1'b1;
  endtask

endmodule
