// Formal harness of the sequencer: lock or alarm within a bound, strobes unconstrained.
`include "pk_unit.vh"

module pk_seq_formal (
    input logic                                 clk,
    input logic                                 regs_restart,
    input logic                                 regs_restart_next,
    input logic                                 cfg_auto_restart,
    input logic                                 cfg_agc_track,
    input logic                                 cfg_agc_freeze,
    input logic [           PK_MSE_SHIFT_W-1:0] cfg_mse_shift,
    input logic [                 PK_MSE_W-1:0] cfg_thr_blind,
    input logic [                 PK_MSE_W-1:0] cfg_thr_handover,
    input logic [                 PK_MSE_W-1:0] cfg_thr_lock_on,
    input logic [                 PK_MSE_W-1:0] cfg_thr_lock_off,
    input logic [                 PK_MSE_W-1:0] cfg_thr_rollback,
    input logic [      PK_ROLLBACK_LIMIT_W-1:0] cfg_rollback_limit,
    input logic [             PK_AGC_LEN_W-1:0] cfg_agc_len,
    input logic [           PK_TRAIN_MIN_W-1:0] cfg_train_min,
    input logic [        PK_TRAIN_VERIFY_W-1:0] cfg_train_verify,
    input logic [      PK_TRAIN_MISMATCH_W-1:0] cfg_train_mismatch,
    input logic [PK_BUDGETS*PK_BUDGET_W-1:0]    cfg_budget,
    input logic                                 dec_strobe,
    input logic [                 PK_SYM_W-1:0] dec_symbol,
    input logic [                 PK_ERR_W-1:0] dec_error,
    input logic                                 adc_wdog_active,
    input logic                                 adc_wdog_next,
    input logic                                 tx_wdog_active,
    input logic                                 tx_wdog_next,
    input logic                                 mon_rollback_done,
    input logic [                 PK_MSE_W-1:0] mon_good_mse
);

  localparam int WAIT_W = 32;

  // RESET
  logic init_q = 1'b1;
  wire rst_n = !init_q;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // DESIGN
  wire seq_lock;
  wire seq_timeout_evt;
  wire seq_restart_pulse;
  wire [PK_SEQ_W-1:0] seq_state;

  pk_seq u_seq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_restart          (regs_restart),
      .regs_restart_next     (regs_restart_next),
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
      .adc_wdog_next         (adc_wdog_next),
      .tx_wdog_active        (tx_wdog_active),
      .tx_wdog_next          (tx_wdog_next),
      .mon_rollback_done     (mon_rollback_done),
      .mon_good_mse          (mon_good_mse),
      .seq_restart_pulse     (seq_restart_pulse),
      .seq_restart_pulse_next(),
      .seq_state             (seq_state),
      .seq_mode              (),
      .seq_ref_sym           (),
      .seq_mse               (),
      .seq_mse_valid         (),
      .seq_snr               (),
      .seq_lock              (seq_lock),
      .seq_hold              (),
      .seq_armed             (),
      .seq_rollback_req      (),
      .seq_agc_enable        (),
      .seq_agc_start         (),
      .seq_timeout_evt       (seq_timeout_evt),
      .seq_relock_evt        (),
      .seq_rollback_limit_evt()
  );

  // CONFIGURATION
  // Software holds the configuration still while the receiver starts, and
  // every state has a budget.
  logic [PK_BUDGETS*PK_BUDGET_W-1:0] budget_q;
  logic [PK_MSE_SHIFT_W-1:0] mse_shift_q;
  logic [PK_AGC_LEN_W-1:0] agc_len_q;
  logic [PK_TRAIN_MIN_W-1:0] train_min_q;
  logic [PK_TRAIN_VERIFY_W-1:0] train_verify_q;
  logic [PK_TRAIN_MISMATCH_W-1:0] train_mismatch_q;
  logic auto_restart_q;
  logic restart_next_q;

  always @(posedge clk) begin
    budget_q         <= cfg_budget;
    mse_shift_q      <= cfg_mse_shift;
    agc_len_q        <= cfg_agc_len;
    train_min_q      <= cfg_train_min;
    train_verify_q   <= cfg_train_verify;
    train_mismatch_q <= cfg_train_mismatch;
    auto_restart_q   <= cfg_auto_restart;
    restart_next_q   <= regs_restart_next;
  end

  always @(posedge clk) begin
    for (int i = 0; i < PK_BUDGETS; i++) begin
      assume (cfg_budget[i*PK_BUDGET_W+:PK_BUDGET_W] != '0);
    end
    if (!init_q) begin
      assume (cfg_budget == budget_q);
      assume (cfg_mse_shift == mse_shift_q);
      assume (cfg_agc_len == agc_len_q);
      assume (cfg_train_min == train_min_q);
      assume (cfg_train_verify == train_verify_q);
      assume (cfg_train_mismatch == train_mismatch_q);
      assume (cfg_auto_restart == auto_restart_q);
      assume (regs_restart == restart_next_q);
    end
  end

  // BUDGETS IN CYCLES
  function automatic logic [WAIT_W-1:0] cycles(input logic [PK_BUDGET_W-1:0] ticks);
    return WAIT_W'(ticks) * PK_PRESCALE;
  endfunction

  wire [PK_BUDGET_W-1:0] budget_agc = cfg_budget[0*PK_BUDGET_W+:PK_BUDGET_W];
  wire [PK_BUDGET_W-1:0] budget_blind = cfg_budget[1*PK_BUDGET_W+:PK_BUDGET_W];
  wire [PK_BUDGET_W-1:0] budget_sync = cfg_budget[2*PK_BUDGET_W+:PK_BUDGET_W];
  wire [PK_BUDGET_W-1:0] budget_train = cfg_budget[3*PK_BUDGET_W+:PK_BUDGET_W];
  wire [PK_BUDGET_W-1:0] budget_data = cfg_budget[4*PK_BUDGET_W+:PK_BUDGET_W];

  // Cycles the states before the current one can have taken
  logic [WAIT_W-1:0] spent_before;
  logic [PK_BUDGET_W-1:0] budget_now;
  logic budget_state;

  always @(*) begin
    spent_before = '0;
    budget_now = '0;
    budget_state = 1'b1;
    case (seq_state)
      PK_SEQ_AGC: begin
        budget_now = budget_agc;
      end
      PK_SEQ_BLIND: begin
        spent_before = cycles(budget_agc);
        budget_now = budget_blind;
      end
      PK_SEQ_SYNC: begin
        spent_before = cycles(budget_agc) + cycles(budget_blind);
        budget_now = budget_sync;
      end
      PK_SEQ_TRAIN: begin
        spent_before = cycles(budget_agc) + cycles(budget_blind) + cycles(budget_sync);
        budget_now = budget_train;
      end
      PK_SEQ_DATA: begin
        spent_before = cycles(budget_agc) + cycles(budget_blind) + cycles(budget_sync) +
            cycles(budget_train);
        budget_now = budget_data;
      end
      default: begin
        budget_state = 1'b0;
      end
    endcase
  end

  wire [WAIT_W-1:0] wait_limit = cycles(budget_agc) + cycles(budget_blind) + cycles(budget_sync) +
      cycles(budget_train) + cycles(budget_data);
  wire [WAIT_W-1:0] spent_now = cycles(u_seq.budget_ticks_q) + WAIT_W'(u_seq.prescale_q);

  // WAIT FOR LOCK OR ALARM
  // Cycles since the last restart or timeout in which the sequencer has
  // neither locked nor stopped in FAIL.
  wire seq_settled = seq_lock || u_seq.data_locked_q || (u_seq.state_q == PK_SEQ_FAIL);
  logic [WAIT_W-1:0] wait_q;

  always @(posedge clk) begin
    if (init_q || regs_restart || seq_restart_pulse || seq_timeout_evt || seq_settled) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  wire counting = budget_state && !seq_settled && !regs_restart && !seq_restart_pulse;

  always @(posedge clk) begin
    if (!init_q) begin
      p_lock_or_alarm : assert (wait_q <= wait_limit);
      p_state_known : assert (u_seq.state_q <= PK_SEQ_FAIL);
      p_ticks_in_budget : assert (!counting || (u_seq.budget_ticks_q < budget_now));
      p_wait_spent : assert (!counting || (wait_q <= spent_before + spent_now));
      c_timeout : cover (seq_timeout_evt);
      c_lock : cover (seq_lock);
    end
  end

endmodule
