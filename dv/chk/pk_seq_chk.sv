// Sequencer assertions: lock, state changes, MSE cause, budgets and environment.
module pk_seq_chk (
    clk,
    rst_n,
    regs_restart,
    cfg_auto_restart,
    cfg_mse_shift,
    cfg_thr_rollback,
    cfg_budget,
    dec_strobe,
    adc_wdog_active,
    tx_wdog_active,
    mon_rollback_done,
    seq_restart_pulse,
    seq_state,
    seq_mode,
    seq_ref_sym,
    seq_mse,
    seq_mse_valid,
    seq_lock,
    seq_hold,
    seq_armed,
    seq_rollback_req,
    seq_agc_start,
    seq_timeout_evt,
    seq_budget_ticks,
    seq_data_locked
);

  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // rst_n both resets the shadow state and disables the properties.
  /* verilator lint_off SYNCASYNCNET */

  localparam int BUDGET_W = 24;
  localparam int AGE_W = 6;
  localparam logic [AGE_W-1:0] STATE_LAG = 8;  // decision to new state, mode and reference
  localparam logic [AGE_W-1:0] DEC_GAP = 16;  // shortest decision spacing
  localparam logic [PK_SYM_W-1:0] SYM_LO = PK_SYM_W'(PK_SYM_TRAIN_LO);
  localparam logic [PK_SYM_W-1:0] SYM_HI = PK_SYM_W'(PK_SYM_TRAIN_HI);
  localparam logic [3:0] SHIFT_MIN = 4;
  localparam logic [3:0] SHIFT_MAX = 8;

  // PORTS
  input logic clk;
  input logic rst_n;
  input logic regs_restart;
  input logic cfg_auto_restart;
  input logic [3:0] cfg_mse_shift;
  input logic [PK_MSE_W-1:0] cfg_thr_rollback;
  input logic [5*BUDGET_W-1:0] cfg_budget;
  input logic dec_strobe;
  input logic adc_wdog_active;
  input logic tx_wdog_active;
  input logic mon_rollback_done;
  input logic seq_restart_pulse;
  input logic [PK_SEQ_W-1:0] seq_state;
  input logic [PK_MODE_W-1:0] seq_mode;
  input logic [PK_SYM_W-1:0] seq_ref_sym;
  input logic [PK_MSE_W-1:0] seq_mse;
  input logic seq_mse_valid;
  input logic seq_lock;
  input logic seq_hold;
  input logic seq_armed;
  input logic seq_rollback_req;
  input logic seq_agc_start;
  input logic seq_timeout_evt;
  input logic [BUDGET_W-1:0] seq_budget_ticks;
  input logic seq_data_locked;

  // Failures are counted as well as reported, so a testbench can fold them
  // into its own verdict.
  int chk_errors = 0;

  // SHADOW STATE
  logic chk_restart;
  logic chk_restart_q;
  logic [PK_SEQ_W-1:0] chk_state_q;
  logic chk_hold_q;
  logic [AGE_W-1:0] chk_dec_age;  // cycles since the last decision, saturating
  logic [2:0] chk_rollback_hist;  // bit i: rollback i + 1 cycles ago
  logic [BUDGET_W-1:0] chk_budget;
  logic [BUDGET_W-1:0] chk_budget_q;
  logic [3:0] chk_ref_zeros;  // reference zeros in a row in TRAIN, saturating

  assign chk_restart = regs_restart || seq_restart_pulse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_restart_q <= 1'b1;
      chk_state_q <= PK_SEQ_IDLE;
      chk_hold_q <= 1'b0;
      chk_dec_age <= '1;
      chk_rollback_hist <= '0;
      chk_budget_q <= '0;
      chk_ref_zeros <= '0;
    end else begin
      chk_restart_q <= chk_restart;
      chk_state_q <= seq_state;
      chk_hold_q <= seq_hold;
      chk_rollback_hist <= {chk_rollback_hist[1:0], mon_rollback_done};
      chk_budget_q <= chk_budget;
      if (chk_restart || seq_state != PK_SEQ_TRAIN) begin
        chk_ref_zeros <= '0;
      end else if (dec_strobe) begin
        if (seq_ref_sym != SYM_LO) chk_ref_zeros <= '0;
        else if (chk_ref_zeros != '1) chk_ref_zeros <= chk_ref_zeros + 1'b1;
      end
      if (dec_strobe) begin
        chk_dec_age <= 1;
      end else if (chk_dec_age != '1) begin
        chk_dec_age <= chk_dec_age + 1'b1;
      end
    end
  end

  always_comb begin
    case (seq_state)
      PK_SEQ_AGC: chk_budget = cfg_budget[0*BUDGET_W+:BUDGET_W];
      PK_SEQ_BLIND: chk_budget = cfg_budget[1*BUDGET_W+:BUDGET_W];
      PK_SEQ_SYNC: chk_budget = cfg_budget[2*BUDGET_W+:BUDGET_W];
      PK_SEQ_TRAIN: chk_budget = cfg_budget[3*BUDGET_W+:BUDGET_W];
      PK_SEQ_DATA: chk_budget = cfg_budget[4*BUDGET_W+:BUDGET_W];
      default: chk_budget = '0;
    endcase
  end

  // ENVIRONMENT
  a_env_dec_gap :
  assert property (@(posedge clk) disable iff (!rst_n) dec_strobe |-> chk_dec_age >= DEC_GAP)
  else begin
    chk_errors++;
    $error("decisions %0d cycles apart", chk_dec_age);
  end

  a_env_rollback_gap :
  assert property (@(posedge clk) disable iff (!rst_n) mon_rollback_done |=> !dec_strobe)
  else begin
    chk_errors++;
    $error("decision in the cycle after a rollback");
  end

  a_env_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_mse_shift >= SHIFT_MIN && cfg_mse_shift <= SHIFT_MAX)
  else begin
    chk_errors++;
    $error("MSE shift %0d out of range", cfg_mse_shift);
  end

  // LOCK
  a_lock_data :
  assert property (@(posedge clk) disable iff (!rst_n) seq_lock |-> seq_state == PK_SEQ_DATA)
  else begin
    chk_errors++;
    $error("lock in state %0d", seq_state);
  end

  a_lock_wdog :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_lock |-> !adc_wdog_active && !tx_wdog_active)
  else begin
    chk_errors++;
    $error("lock while a watchdog is expired");
  end

  a_lock_hold :
  assert property (@(posedge clk) disable iff (!rst_n) seq_lock |-> !seq_hold)
  else begin
    chk_errors++;
    $error("lock during the hold");
  end

  a_armed_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_armed && !chk_restart |-> seq_state == PK_SEQ_DATA)
  else begin
    chk_errors++;
    $error("armed in state %0d", seq_state);
  end

  // STATE
  a_state_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_state != chk_state_q |->
      chk_restart || chk_restart_q || seq_timeout_evt || chk_dec_age <= STATE_LAG)
  else begin
    chk_errors++;
    $error("state %0d to %0d without a decision, budget or restart", chk_state_q, seq_state);
  end

  a_state_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_restart |-> seq_state == PK_SEQ_IDLE && !seq_lock)
  else begin
    chk_errors++;
    $error("state %0d during restart", seq_state);
  end

  a_state_agc :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_restart_q && !chk_restart |-> seq_state == PK_SEQ_AGC && seq_agc_start)
  else begin
    chk_errors++;
    $error("state %0d in the first cycle after restart", seq_state);
  end

  a_agc_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_agc_start |-> seq_state == PK_SEQ_AGC && chk_state_q == PK_SEQ_IDLE)
  else begin
    chk_errors++;
    $error("AGC start outside AGC entry");
  end

  a_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_mode == ((seq_state == PK_SEQ_TRAIN) ? PK_MODE_TRAIN :
                   (seq_state == PK_SEQ_DATA) ? PK_MODE_DATA : PK_MODE_BLIND))
  else begin
    chk_errors++;
    $error("mode %0d in state %0d", seq_mode, seq_state);
  end

  a_ref_sym :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_ref_sym == SYM_LO || seq_ref_sym == SYM_HI)
  else begin
    chk_errors++;
    $error("reference symbol %0d", seq_ref_sym);
  end

  // The sequence has at most 14 zeros in a row, so 15 mean a zero generator.
  a_ref_not_zero :
  assert property (@(posedge clk) disable iff (!rst_n) chk_ref_zeros < 4'd15)
  else begin
    chk_errors++;
    $error("TRAIN reference stuck at zero");
  end

  // BUDGET
  a_timeout_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_timeout_evt && !chk_restart |-> seq_state == PK_SEQ_FAIL)
  else begin
    chk_errors++;
    $error("timeout without FAIL");
  end

  a_restart_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_restart_pulse |-> seq_timeout_evt && cfg_auto_restart)
  else begin
    chk_errors++;
    $error("internal restart without a timeout");
  end

  // One expression, so that a proof can take it as it stands. A budget
  // written below the running count ends the state one cycle later, so the
  // cycle in which the budget changes is left out.
  a_budget_bound :
  assert property (@(posedge clk) !rst_n || seq_state == PK_SEQ_IDLE ||
      seq_state == PK_SEQ_FAIL || (seq_state == PK_SEQ_DATA && seq_data_locked) ||
      chk_budget == '0 || chk_budget != chk_budget_q || seq_budget_ticks < chk_budget)
  else begin
    chk_errors++;
    $error("budget count %0d in state %0d, budget %0d", seq_budget_ticks, seq_state, chk_budget);
  end

  // LOCK OR ALARM
  // Every state has a budget of cycles, so from a restart the sequencer locks
  // or times out within the sum of the budgets. A budget change restarts the
  // count, and a zero budget turns the bound off.
  logic [5*BUDGET_W-1:0] chk_cfg_budget_q;
  logic [31:0] chk_wait;
  logic [31:0] chk_wait_limit;
  logic chk_budgets_set;
  logic chk_settled;

  always_comb begin
    chk_wait_limit = 32'd0;
    chk_budgets_set = 1'b1;
    for (int i = 0; i < 5; i++) begin
      chk_wait_limit += PK_PRESCALE * 32'(cfg_budget[i*BUDGET_W+:BUDGET_W]);
      chk_budgets_set &= cfg_budget[i*BUDGET_W+:BUDGET_W] != '0;
    end
  end

  assign chk_settled = seq_lock || seq_data_locked || (seq_state == PK_SEQ_FAIL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_wait <= '0;
      chk_cfg_budget_q <= '0;
    end else begin
      chk_cfg_budget_q <= cfg_budget;
      if (chk_restart || seq_timeout_evt || chk_settled || (cfg_budget != chk_cfg_budget_q)) begin
        chk_wait <= '0;
      end else if (chk_wait != '1) begin
        chk_wait <= chk_wait + 1'b1;
      end
    end
  end

  a_lock_or_alarm :
  assert property (@(posedge clk) disable iff (!rst_n) chk_budgets_set |-> chk_wait <= chk_wait_limit)
  else begin
    chk_errors++;
    $error("no lock and no timeout for %0d cycles, bound %0d", chk_wait, chk_wait_limit);
  end

  // MSE
  a_mse_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_strobe && seq_state != PK_SEQ_IDLE |=> seq_mse_valid)
  else begin
    chk_errors++;
    $error("no MSE update after a decision");
  end

  a_mse_valid_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(dec_strobe && seq_state != PK_SEQ_IDLE) |=> !seq_mse_valid)
  else begin
    chk_errors++;
    $error("MSE update without a decision");
  end

  // ROLLBACK
  a_rollback_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_rollback_req |-> seq_armed && !seq_hold && seq_mse_valid && seq_mse > cfg_thr_rollback)
  else begin
    chk_errors++;
    $error("rollback request while not armed, in hold or below the threshold");
  end

  a_hold_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_hold && !chk_hold_q |-> chk_rollback_hist[2])
  else begin
    chk_errors++;
    $error("hold without a rollback");
  end

endmodule

// The checkers of the sequencer unit share one file.
/* verilator lint_off DECLFILENAME */

// Failures of every grid checker together, because the transmit grid sits in a
// generate block that only some builds have.
package pk_seq_chk_pkg;
  int grid_errors = 0;
endpackage

// Grid, missing-sample and watchdog assertions of one strobe stream.
module pk_seq_grid_chk #(
    parameter int PERIOD = 16,
    parameter int WDOG   = 32,
    parameter int DATA_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic dp_restart,
    input logic in_strobe,
    input logic [DATA_W-1:0] in_data,
    input logic seq_valid_s1,
    input logic [DATA_W-1:0] seq_data_s1,
    input logic seq_missing_s1,
    input logic seq_spacing_evt,
    input logic seq_missing_evt,
    input logic seq_wdog_evt,
    input logic seq_wdog_active
);

  // rst_n both resets the shadow state and disables the properties.
  /* verilator lint_off SYNCASYNCNET */

  localparam int COUNT_W = $clog2(WDOG) + 2;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [COUNT_W-1:0] GRID_LAST = COUNT_W'(PERIOD - 1);
  localparam logic [COUNT_W-1:0] GRID_NEXT = COUNT_W'(PERIOD);
  localparam logic [COUNT_W-1:0] WDOG_SPAN = COUNT_W'(WDOG);

  int chk_errors = 0;

  task automatic chk_fail();
    chk_errors++;
    pk_seq_chk_pkg::grid_errors++;
  endtask

  // SHADOW GRID
  // The grid is read back from the output: a valid in cycle c belongs to the
  // grid point c - 1, so the next grid point is PERIOD - 1 cycles after it.
  logic chk_known_q;
  logic [COUNT_W-1:0] chk_since_q;  // cycles since the last valid
  logic chk_known;
  logic chk_on_grid;
  logic chk_take;
  logic chk_insert;
  logic chk_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_known_q <= 1'b0;
      chk_since_q <= '0;
    end else if (dp_restart) begin
      chk_known_q <= 1'b0;
      chk_since_q <= '0;
    end else if (seq_valid_s1) begin
      chk_known_q <= 1'b1;
      chk_since_q <= 1;
    end else if (chk_since_q != COUNT_MAX) begin
      chk_since_q <= chk_since_q + 1'b1;
    end
  end

  assign chk_known = chk_known_q || seq_valid_s1;
  assign chk_on_grid = chk_known && !seq_valid_s1 && chk_since_q == GRID_LAST;
  assign chk_take = !dp_restart && in_strobe && (!chk_known || chk_on_grid);
  assign chk_insert = !dp_restart && !in_strobe && chk_on_grid;
  assign chk_drop = !dp_restart && in_strobe && chk_known && !chk_on_grid;

  // SHADOW WATCHDOG
  // A mark is a strobe taken, or a restart, in the cycle before.
  logic chk_restart_q;
  logic chk_mark;
  logic [COUNT_W-1:0] chk_quiet_q;  // cycles since the last mark

  assign chk_mark = (seq_valid_s1 && !seq_missing_s1) || chk_restart_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_restart_q <= 1'b1;
      chk_quiet_q   <= '0;
    end else begin
      chk_restart_q <= dp_restart;
      if (chk_mark) begin
        chk_quiet_q <= 1;
      end else if (chk_quiet_q != COUNT_MAX) begin
        chk_quiet_q <= chk_quiet_q + 1'b1;
      end
    end
  end

  // GRID
  a_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_take |=> seq_valid_s1 && !seq_missing_s1 && seq_data_s1 == $past(
      in_data
  ))
  else begin
    chk_fail();
    $error("strobe on the grid not taken");
  end

  a_insert :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_insert |=> seq_valid_s1 && seq_missing_s1 && seq_missing_evt && seq_data_s1 == '0)
  else begin
    chk_fail();
    $error("grid point without strobe not filled");
  end

  a_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_drop |=> seq_spacing_evt && !(seq_valid_s1 && !seq_missing_s1))
  else begin
    chk_fail();
    $error("strobe off the grid not dropped");
  end

  a_no_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_take && !chk_insert |=> !seq_valid_s1)
  else begin
    chk_fail();
    $error("valid without a strobe or grid point");
  end

  a_no_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_drop |=> !seq_spacing_evt)
  else begin
    chk_fail();
    $error("spacing event without a dropped strobe");
  end

  a_missing_evt :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_missing_evt == (seq_valid_s1 && seq_missing_s1))
  else begin
    chk_fail();
    $error("missing event and missing flag differ");
  end

  a_taken_on_grid :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_valid_s1 && !seq_missing_s1 && chk_known_q |-> chk_since_q == GRID_NEXT)
  else begin
    chk_fail();
    $error("strobe taken %0d cycles after the grid point", chk_since_q);
  end

  a_valid_period :
  assert property (@(posedge clk) disable iff (!rst_n || dp_restart)
      seq_valid_s1 |=> !seq_valid_s1 [* PERIOD - 1] ##1 seq_valid_s1)
  else begin
    chk_fail();
    $error("valid not exactly every %0d cycles", PERIOD);
  end

  // WATCHDOG
  a_wdog_fire :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_wdog_evt == (!chk_mark && chk_quiet_q == WDOG_SPAN))
  else begin
    chk_fail();
    $error("watchdog event %b, %0d cycles after the last strobe", seq_wdog_evt, chk_quiet_q);
  end

  a_wdog_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_wdog_active == (!chk_mark && chk_quiet_q >= WDOG_SPAN))
  else begin
    chk_fail();
    $error("watchdog level %b, %0d cycles after the last strobe", seq_wdog_active, chk_quiet_q);
  end

endmodule
