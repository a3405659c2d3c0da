// Receiver sequencer: states, PRBS synchronization, budgets, lock and rollback supervision.
module pk_seq (
    clk,
    rst_n,
    regs_restart,
    regs_restart_next,
    cfg_auto_restart,
    cfg_agc_track,
    cfg_agc_freeze,
    cfg_mse_shift,
    cfg_thr_blind,
    cfg_thr_handover,
    cfg_thr_lock_on,
    cfg_thr_lock_off,
    cfg_thr_rollback,
    cfg_rollback_limit,
    cfg_agc_len,
    cfg_train_min,
    cfg_train_verify,
    cfg_train_mismatch,
    cfg_budget,
    dec_strobe,
    dec_symbol,
    dec_error,
    adc_wdog_active,
    adc_wdog_next,
    tx_wdog_active,
    tx_wdog_next,
    mon_rollback_done,
    mon_good_mse,
    seq_restart_pulse,
    seq_restart_pulse_next,
    seq_state,
    seq_mode,
    seq_ref_sym,
    seq_mse,
    seq_mse_valid,
    seq_snr,
    seq_lock,
    seq_hold,
    seq_armed,
    seq_rollback_req,
    seq_agc_enable,
    seq_agc_start,
    seq_timeout_evt,
    seq_relock_evt,
    seq_rollback_limit_evt
);

  `include "pk_defs.vh"
  `include "pk_regmap.vh"

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire regs_restart;
  input wire regs_restart_next;
  input wire cfg_auto_restart;
  input wire cfg_agc_track;
  input wire cfg_agc_freeze;
  input wire [PK_MSE_SHIFT_W-1:0] cfg_mse_shift;
  input wire [PK_MSE_W-1:0] cfg_thr_blind;
  input wire [PK_MSE_W-1:0] cfg_thr_handover;
  input wire [PK_MSE_W-1:0] cfg_thr_lock_on;
  input wire [PK_MSE_W-1:0] cfg_thr_lock_off;
  input wire [PK_MSE_W-1:0] cfg_thr_rollback;
  input wire [PK_ROLLBACK_LIMIT_W-1:0] cfg_rollback_limit;
  input wire [PK_AGC_LEN_W-1:0] cfg_agc_len;
  input wire [PK_TRAIN_MIN_W-1:0] cfg_train_min;
  input wire [PK_TRAIN_VERIFY_W-1:0] cfg_train_verify;
  input wire [PK_TRAIN_MISMATCH_W-1:0] cfg_train_mismatch;
  input wire [PK_BUDGETS*PK_BUDGET_W-1:0] cfg_budget;
  input wire dec_strobe;
  input wire [PK_SYM_W-1:0] dec_symbol;
  input wire [PK_ERR_W-1:0] dec_error;
  input wire adc_wdog_active;
  input wire adc_wdog_next;
  input wire tx_wdog_active;
  input wire tx_wdog_next;
  input wire mon_rollback_done;
  input wire [PK_MSE_W-1:0] mon_good_mse;
  output reg seq_restart_pulse;
  output wire seq_restart_pulse_next;
  output wire [PK_SEQ_W-1:0] seq_state;
  output wire [PK_MODE_W-1:0] seq_mode;
  output wire [PK_SYM_W-1:0] seq_ref_sym;
  output wire [PK_MSE_W-1:0] seq_mse;
  output wire seq_mse_valid;
  output wire [PK_SNR_W-1:0] seq_snr;
  output wire seq_lock;
  output reg seq_hold;
  output reg seq_armed;
  output wire seq_rollback_req;
  output wire seq_agc_enable;
  output wire seq_agc_start;
  output reg seq_timeout_evt;
  output reg seq_relock_evt;
  output reg seq_rollback_limit_evt;

  localparam integer PRESCALE_W = $clog2(PK_PRESCALE);
  localparam integer COUNT_W = 20;  // decisions in a state or in the hold
  localparam integer RELOCK_W = 11;
  localparam integer SEED_W = 4;
  localparam integer VERIFY_W = PK_TRAIN_VERIFY_W;
  localparam integer ROLLBACK_W = PK_ROLLBACK_LIMIT_W;
  localparam integer PRESCALE_END = PK_PRESCALE - 1;
  localparam [PRESCALE_W-1:0] PRESCALE_LAST = PRESCALE_END[PRESCALE_W-1:0];
  localparam [PK_BUDGET_W-1:0] TICKS_MAX = {PK_BUDGET_W{1'b1}};
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [COUNT_W-1:0] DWELL_BASE = 4;  // BLIND dwell and hold are 4 * 2^m decisions
  localparam [SEED_W-1:0] SEED_FULL = PK_PRBS_ORDER[SEED_W-1:0];
  localparam [VERIFY_W-1:0] VERIFY_MAX = {VERIFY_W{1'b1}};
  localparam integer MISMATCH_W = PK_TRAIN_MISMATCH_W;
  localparam [MISMATCH_W-1:0] MISMATCH_MAX = {MISMATCH_W{1'b1}};
  localparam [RELOCK_W:0] RELOCK_LEN = PK_RELOCK_SYMS[RELOCK_W:0];
  localparam [PK_SYM_W-1:0] SYM_ONE = PK_SYM_TRAIN_HI[PK_SYM_W-1:0];  // symbol of a PRBS one
  localparam [PK_SYM_W-1:0] SYM_ZERO = PK_SYM_TRAIN_LO[PK_SYM_W-1:0];

  // RESTART AND STATE
  // The state register holds IDLE through a restart and reads as AGC from the
  // first cycle after it, so the AGC budget and gear start with the samples.
  reg  [PK_SEQ_W-1:0] state_q;
  wire [PK_SEQ_W-1:0] state_next;
  wire                seq_restart = regs_restart || seq_restart_pulse;
  wire                seq_restart_next = regs_restart_next || seq_restart_pulse_next;
  wire                state_enter;

  assign seq_state = seq_restart ? PK_SEQ_IDLE : (state_q == PK_SEQ_IDLE) ? PK_SEQ_AGC : state_q;
  assign seq_agc_start = !seq_restart && (state_q == PK_SEQ_IDLE);
  assign seq_mode = (seq_state == PK_SEQ_TRAIN) ? PK_MODE_TRAIN :
      (seq_state == PK_SEQ_DATA) ? PK_MODE_DATA : PK_MODE_BLIND;
  assign seq_agc_enable = !cfg_agc_freeze && ((seq_state == PK_SEQ_AGC) ||
      (seq_state == PK_SEQ_BLIND) || (seq_state == PK_SEQ_SYNC) ||
      (seq_state == PK_SEQ_TRAIN) || ((seq_state == PK_SEQ_DATA) && cfg_agc_track));

  // DECISION PIPELINE
  // s1 has the new MSE, s2 has the registered comparisons and acts on them.
  wire dec_take = dec_strobe && (seq_state != PK_SEQ_IDLE);
  reg  dec_valid_s1;
  reg  dec_bit_s1;
  reg  dec_valid_s2;
  reg  dec_bit_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_s1 <= 1'b0;
      dec_bit_s1   <= 1'b0;
      dec_valid_s2 <= 1'b0;
      dec_bit_s2   <= 1'b0;
    end else if (seq_restart) begin
      dec_valid_s1 <= 1'b0;
      dec_bit_s1   <= 1'b0;
      dec_valid_s2 <= 1'b0;
      dec_bit_s2   <= 1'b0;
    end else begin
      dec_valid_s1 <= dec_take;
      dec_bit_s1   <= (dec_symbol == SYM_ONE);
      dec_valid_s2 <= dec_valid_s1;
      dec_bit_s2   <= dec_bit_s1;
    end
  end

  // MSE AND SNR
  pk_seq_mse u_mse (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_restart      (seq_restart),
      .seq_update       (dec_take),
      .dec_error        (dec_error),
      .cfg_mse_shift    (cfg_mse_shift),
      .mon_rollback_done(mon_rollback_done),
      .mon_good_mse     (mon_good_mse),
      .seq_mse          (seq_mse),
      .seq_mse_valid    (seq_mse_valid),
      .seq_snr          (seq_snr)
  );

  // ROLLBACK ALIGNMENT
  // A rollback acts on lock, hold and counts in s2, after any decision that
  // reached the ports in the same cycle or the one before.
  reg rollback_s1;
  reg rollback_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rollback_s1 <= 1'b0;
      rollback_s2 <= 1'b0;
    end else if (seq_restart) begin
      rollback_s1 <= 1'b0;
      rollback_s2 <= 1'b0;
    end else begin
      rollback_s1 <= mon_rollback_done;
      rollback_s2 <= rollback_s1;
    end
  end

  // COUNTERS
  reg  [      COUNT_W-1:0] sym_count_q;
  reg  [      COUNT_W-1:0] hold_count_q;
  reg  [     RELOCK_W-1:0] relock_count_q;
  reg                      relock_active_q;
  reg  [   ROLLBACK_W-1:0] rollback_count_q;
  reg  [       SEED_W-1:0] seed_count_q;
  reg  [     VERIFY_W-1:0] verify_count_q;  // predictions since the seed
  reg  [   MISMATCH_W-1:0] miss_count_q;
  reg                      sync_invert_q;  // polarity of the current seed
  reg  [PK_PRBS_ORDER-1:0] prbs_q;
  reg                      lock_q;
  reg                      data_locked_q;

  // COMPARISONS
  wire [      COUNT_W-1:0] dwell_len = DWELL_BASE << cfg_mse_shift;
  wire [      COUNT_W-1:0] state_len;

  // Decisions a state needs before it can move on
  function [COUNT_W-1:0] state_len_of;
    input [PK_SEQ_W-1:0] state;
    input [COUNT_W-1:0] agc_len;
    input [COUNT_W-1:0] dwell;
    input [COUNT_W-1:0] train_min;
    begin
      case (state)
        PK_SEQ_AGC:   state_len_of = agc_len;
        PK_SEQ_BLIND: state_len_of = dwell;
        PK_SEQ_TRAIN: state_len_of = train_min;
        default:      state_len_of = COUNT_MAX;
      endcase
    end
  endfunction

  assign state_len = state_len_of(
      seq_state, cfg_agc_len, dwell_len, {{(COUNT_W - PK_TRAIN_MIN_W) {1'b0}}, cfg_train_min}
  );

  reg count_done_s2;
  reg hold_done_s2;
  reg relock_done_s2;
  reg verify_done_s2;
  reg miss_at_s2;  // miss count equals MISMATCH
  reg miss_over_s2;  // and exceeds it
  reg seed_low_zero_s2;  // generator bits that stay in a completed seed
  reg mse_lt_blind_s2;
  reg mse_lt_handover_s2;
  reg mse_lt_lock_on_s2;
  reg mse_gt_lock_off_s2;
  reg mse_le_rollback_s1;  // M before the decision, for the upward crossing

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_done_s2      <= 1'b0;
      hold_done_s2       <= 1'b0;
      relock_done_s2     <= 1'b0;
      verify_done_s2     <= 1'b0;
      miss_at_s2         <= 1'b0;
      miss_over_s2       <= 1'b0;
      seed_low_zero_s2   <= 1'b0;
      mse_lt_blind_s2    <= 1'b0;
      mse_lt_handover_s2 <= 1'b0;
      mse_lt_lock_on_s2  <= 1'b0;
      mse_gt_lock_off_s2 <= 1'b0;
      mse_le_rollback_s1 <= 1'b0;
    end else begin
      count_done_s2      <= ({1'b0, sym_count_q} + 1'b1) >= {1'b0, state_len};
      hold_done_s2       <= ({1'b0, hold_count_q} + 1'b1) >= {1'b0, dwell_len};
      relock_done_s2     <= ({1'b0, relock_count_q} + 1'b1) >= RELOCK_LEN;
      verify_done_s2     <= ({1'b0, verify_count_q} + 1'b1) >= {1'b0, cfg_train_verify};
      miss_at_s2         <= miss_count_q == cfg_train_mismatch;
      miss_over_s2       <= miss_count_q > cfg_train_mismatch;
      seed_low_zero_s2   <= prbs_q[PK_PRBS_ORDER-2:0] == {(PK_PRBS_ORDER - 1) {1'b0}};
      mse_lt_blind_s2    <= seq_mse < cfg_thr_blind;
      mse_lt_handover_s2 <= seq_mse < cfg_thr_handover;
      mse_lt_lock_on_s2  <= seq_mse < cfg_thr_lock_on;
      mse_gt_lock_off_s2 <= seq_mse > cfg_thr_lock_off;
      mse_le_rollback_s1 <= seq_mse <= cfg_thr_rollback;
    end
  end

  // PRBS
  // After the seed the generator runs free. Each dropped seed swaps the
  // polarity of the next, so an inverted line still yields the true sequence.
  wire prbs_pred = prbs_q[PK_PRBS_ORDER-1] ^ prbs_q[PK_PRBS_ORDER-2];
  wire sync_bit = dec_bit_s2 ^ sync_invert_q;
  wire sync_seeded = (seed_count_q == SEED_FULL);
  wire sync_match = (sync_bit == prbs_pred);
  wire sync_dec = dec_valid_s2 && (seq_state == PK_SEQ_SYNC);
  wire train_dec = dec_valid_s2 && (seq_state == PK_SEQ_TRAIN);
  wire seed_last = (seed_count_q == SEED_FULL - 1'b1);
  wire seed_zero = seed_last && seed_low_zero_s2 && !sync_bit;
  wire sync_miss_over = miss_over_s2 || (miss_at_s2 && !sync_match);
  wire sync_drop = sync_seeded ? sync_miss_over : seed_zero;
  wire sync_done = sync_dec && !sync_drop && (sync_seeded ? verify_done_s2 :
      (seed_last && (cfg_train_verify == {VERIFY_W{1'b0}})));

  assign seq_ref_sym = prbs_pred ? SYM_ONE : SYM_ZERO;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prbs_q <= {PK_PRBS_ORDER{1'b0}};
    end else if (seq_restart) begin
      prbs_q <= {PK_PRBS_ORDER{1'b0}};
    end else if (sync_dec) begin
      prbs_q <= {prbs_q[PK_PRBS_ORDER-2:0], sync_seeded ? prbs_pred : sync_bit};
    end else if (train_dec) begin
      prbs_q <= {prbs_q[PK_PRBS_ORDER-2:0], prbs_pred};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_count_q   <= {SEED_W{1'b0}};
      verify_count_q <= {VERIFY_W{1'b0}};
      miss_count_q   <= {MISMATCH_W{1'b0}};
      sync_invert_q  <= 1'b0;
    end else if (seq_restart || state_enter) begin
      seed_count_q   <= {SEED_W{1'b0}};
      verify_count_q <= {VERIFY_W{1'b0}};
      miss_count_q   <= {MISMATCH_W{1'b0}};
      sync_invert_q  <= 1'b0;
    end else if (sync_dec) begin
      if (sync_drop) begin
        seed_count_q   <= {SEED_W{1'b0}};
        verify_count_q <= {VERIFY_W{1'b0}};
        miss_count_q   <= {MISMATCH_W{1'b0}};
        sync_invert_q  <= !sync_invert_q;
      end else if (!sync_seeded) begin
        seed_count_q <= seed_count_q + 1'b1;
      end else begin
        if (verify_count_q != VERIFY_MAX) begin
          verify_count_q <= verify_count_q + 1'b1;
        end
        if (!sync_match && (miss_count_q != MISMATCH_MAX)) begin
          miss_count_q <= miss_count_q + 1'b1;
        end
      end
    end
  end

  // LOCK
  // The lock port is the register itself. It is cleared at the edge before
  // the first restart cycle and before the cycle in which a watchdog expires,
  // so it falls in those cycles without gating after the flop.
  wire wdog_active = adc_wdog_active || tx_wdog_active;
  wire wdog_next = adc_wdog_next || tx_wdog_next;
  wire lock_assert = dec_valid_s2 && (seq_state == PK_SEQ_DATA) && !lock_q && !seq_hold &&
      mse_lt_lock_on_s2 && !wdog_active;
  wire lock_release = dec_valid_s2 && lock_q && mse_gt_lock_off_s2;

  assign seq_lock = lock_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q        <= 1'b0;
      data_locked_q <= 1'b0;
      seq_armed     <= 1'b0;
    end else if (seq_restart) begin
      lock_q        <= 1'b0;
      data_locked_q <= 1'b0;
      seq_armed     <= 1'b0;
    end else begin
      if (seq_restart_next || rollback_s2 || wdog_next) begin
        lock_q <= 1'b0;
      end else if (lock_assert) begin
        lock_q <= 1'b1;
      end else if (lock_release) begin
        lock_q <= 1'b0;
      end
      if (lock_assert) begin
        data_locked_q <= 1'b1;
      end
      if (rollback_s2) begin
        seq_armed <= 1'b0;
      end else if (lock_assert) begin
        seq_armed <= 1'b1;
      end
    end
  end

  // HOLD AND RELOCK
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_hold     <= 1'b0;
      hold_count_q <= {COUNT_W{1'b0}};
    end else if (seq_restart) begin
      seq_hold     <= 1'b0;
      hold_count_q <= {COUNT_W{1'b0}};
    end else if (rollback_s2) begin
      seq_hold     <= 1'b1;
      hold_count_q <= {COUNT_W{1'b0}};
    end else if (dec_valid_s2 && seq_hold) begin
      if (hold_done_s2) begin
        seq_hold <= 1'b0;
      end else begin
        hold_count_q <= hold_count_q + 1'b1;
      end
    end
  end

  wire relock_dec = dec_valid_s2 && relock_active_q;
  wire relock_fire = relock_dec && relock_done_s2 && !lock_assert;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      relock_active_q <= 1'b0;
      relock_count_q  <= {RELOCK_W{1'b0}};
      seq_relock_evt  <= 1'b0;
    end else if (seq_restart) begin
      relock_active_q <= 1'b0;
      relock_count_q  <= {RELOCK_W{1'b0}};
      seq_relock_evt  <= 1'b0;
    end else begin
      seq_relock_evt <= relock_fire;
      if (rollback_s2) begin
        relock_active_q <= 1'b1;
        relock_count_q  <= {RELOCK_W{1'b0}};
      end else if (relock_dec) begin
        if (lock_assert || relock_done_s2) begin
          relock_active_q <= 1'b0;
        end else begin
          relock_count_q <= relock_count_q + 1'b1;
        end
      end
    end
  end

  // ROLLBACKS WITHOUT RELOCK
  wire [ROLLBACK_W:0] rollback_count_base = lock_assert ? {(ROLLBACK_W + 1) {1'b0}} :
      {1'b0, rollback_count_q};
  wire [ROLLBACK_W:0] rollback_count_inc = rollback_count_base + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rollback_count_q       <= {ROLLBACK_W{1'b0}};
      seq_rollback_limit_evt <= 1'b0;
    end else if (seq_restart) begin
      rollback_count_q       <= {ROLLBACK_W{1'b0}};
      seq_rollback_limit_evt <= 1'b0;
    end else begin
      seq_rollback_limit_evt <= rollback_s2 && (cfg_rollback_limit != {ROLLBACK_W{1'b0}}) &&
          (rollback_count_inc == {1'b0, cfg_rollback_limit});
      if (rollback_s2) begin
        rollback_count_q <= rollback_count_inc[ROLLBACK_W] ? {ROLLBACK_W{1'b1}} :
            rollback_count_inc[ROLLBACK_W-1:0];
      end else if (lock_assert) begin
        rollback_count_q <= {ROLLBACK_W{1'b0}};
      end
    end
  end

  // MSE CAUSE
  // The request is combinational in the cycle after the decision. A rollback
  // landing in the decision cycle or this one absorbs it, as an armed request
  // would be merged with the rollback.
  assign seq_rollback_req = seq_mse_valid && seq_armed && !seq_hold && mse_le_rollback_s1 &&
      (seq_mse > cfg_thr_rollback) && !mon_rollback_done && !rollback_s1;

  // BUDGET
  wire [PK_BUDGET_W-1:0] budget_cur;
  reg  [ PRESCALE_W-1:0] prescale_q;
  reg  [PK_BUDGET_W-1:0] budget_ticks_q;

  function [PK_BUDGET_W-1:0] budget_of;
    input [PK_SEQ_W-1:0] state;
    input [PK_BUDGETS*PK_BUDGET_W-1:0] budgets;
    begin
      case (state)
        PK_SEQ_AGC:   budget_of = budgets[0*PK_BUDGET_W+:PK_BUDGET_W];
        PK_SEQ_BLIND: budget_of = budgets[1*PK_BUDGET_W+:PK_BUDGET_W];
        PK_SEQ_SYNC:  budget_of = budgets[2*PK_BUDGET_W+:PK_BUDGET_W];
        PK_SEQ_TRAIN: budget_of = budgets[3*PK_BUDGET_W+:PK_BUDGET_W];
        PK_SEQ_DATA:  budget_of = budgets[4*PK_BUDGET_W+:PK_BUDGET_W];
        default:      budget_of = {PK_BUDGET_W{1'b0}};
      endcase
    end
  endfunction

  // The DATA budget stops at the first lock.
  wire [PK_BUDGET_W-1:0] budget_state = budget_of(seq_state, cfg_budget);

  assign budget_cur = ((seq_state == PK_SEQ_DATA) && data_locked_q) ? {PK_BUDGET_W{1'b0}} :
      budget_state;

  wire budget_tick = (prescale_q == PRESCALE_LAST);
  wire [PK_BUDGET_W-1:0] budget_ticks_next = (budget_tick && (budget_ticks_q != TICKS_MAX)) ?
      budget_ticks_q + 1'b1 : budget_ticks_q;
  wire budget_run = (budget_cur != {PK_BUDGET_W{1'b0}});
  wire budget_out = budget_run && (budget_ticks_next >= budget_cur);

  // TRANSITIONS
  wire agc_done = (seq_state == PK_SEQ_AGC) && count_done_s2;
  wire blind_done = (seq_state == PK_SEQ_BLIND) && count_done_s2 && mse_lt_blind_s2;
  wire train_done = (seq_state == PK_SEQ_TRAIN) && count_done_s2 && mse_lt_handover_s2;
  wire dec_trans = (dec_valid_s2 && (agc_done || blind_done || train_done)) || sync_done;
  wire [PK_SEQ_W-1:0] dec_target = agc_done ? PK_SEQ_BLIND : blind_done ? PK_SEQ_SYNC :
      sync_done ? PK_SEQ_TRAIN : PK_SEQ_DATA;

  // A decision that moves on or locks wins over a budget that runs out with it.
  wire timeout = budget_out && !dec_trans && !lock_assert;

  assign state_next = dec_trans ? dec_target : timeout ?
      (cfg_auto_restart ? PK_SEQ_IDLE : PK_SEQ_FAIL) : seq_state;

  assign state_enter = (state_next != seq_state);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q           <= PK_SEQ_IDLE;
      seq_timeout_evt   <= 1'b0;
      seq_restart_pulse <= 1'b0;
    end else if (seq_restart) begin
      state_q           <= PK_SEQ_IDLE;
      seq_timeout_evt   <= 1'b0;
      seq_restart_pulse <= 1'b0;
    end else begin
      state_q           <= state_next;
      seq_timeout_evt   <= timeout;
      seq_restart_pulse <= seq_restart_pulse_next;
    end
  end

  assign seq_restart_pulse_next = !seq_restart && timeout && cfg_auto_restart;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_q     <= {PRESCALE_W{1'b0}};
      budget_ticks_q <= {PK_BUDGET_W{1'b0}};
    end else if (seq_restart || state_enter) begin
      prescale_q     <= {PRESCALE_W{1'b0}};
      budget_ticks_q <= {PK_BUDGET_W{1'b0}};
    end else if (budget_run) begin
      prescale_q     <= prescale_q + 1'b1;
      budget_ticks_q <= budget_ticks_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_count_q <= {COUNT_W{1'b0}};
    end else if (seq_restart || state_enter) begin
      sym_count_q <= {COUNT_W{1'b0}};
    end else if (dec_valid_s2 && (sym_count_q != COUNT_MAX)) begin
      sym_count_q <= sym_count_q + 1'b1;
    end
  end

endmodule
