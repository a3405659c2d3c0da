// Cover points of the test plan, counted from the coverage database of every run.

// SEQUENCER STATE TRANSITIONS
module pk_seq_cov (
    input wire       clk,
    input wire       rst_n,
    input wire [2:0] seq_state,
    input wire       seq_timeout_evt,
    input wire       seq_relock_evt,
    input wire       seq_rollback_limit_evt
);

  localparam [2:0] IDLE = 3'd0;
  localparam [2:0] AGC = 3'd1;
  localparam [2:0] BLIND = 3'd2;
  localparam [2:0] SYNC = 3'd3;
  localparam [2:0] TRAIN = 3'd4;
  localparam [2:0] DATA = 3'd5;
  localparam [2:0] FAIL = 3'd6;

  reg [2:0] state_q;

  always @(posedge clk) state_q <= seq_state;

  wire moved = rst_n && (state_q != seq_state);
  wire timed_out = moved && seq_timeout_evt;
  wire restarted = moved && !seq_timeout_evt && (seq_state == IDLE);

  // Walk through the states
  c_idle_agc: cover property (@(posedge clk) moved && state_q == IDLE && seq_state == AGC);
  c_agc_blind: cover property (@(posedge clk) moved && state_q == AGC && seq_state == BLIND);
  c_blind_sync: cover property (@(posedge clk) moved && state_q == BLIND && seq_state == SYNC);
  c_sync_train: cover property (@(posedge clk) moved && state_q == SYNC && seq_state == TRAIN);
  c_train_data: cover property (@(posedge clk) moved && state_q == TRAIN && seq_state == DATA);

  // Budget expiry without auto restart
  c_agc_fail: cover property (@(posedge clk) timed_out && state_q == AGC && seq_state == FAIL);
  c_blind_fail: cover property (@(posedge clk) timed_out && state_q == BLIND && seq_state == FAIL);
  c_sync_fail: cover property (@(posedge clk) timed_out && state_q == SYNC && seq_state == FAIL);
  c_train_fail: cover property (@(posedge clk) timed_out && state_q == TRAIN && seq_state == FAIL);
  c_data_fail: cover property (@(posedge clk) timed_out && state_q == DATA && seq_state == FAIL);

  // Budget expiry with auto restart
  c_agc_auto: cover property (@(posedge clk) timed_out && state_q == AGC && seq_state == IDLE);
  c_blind_auto: cover property (@(posedge clk) timed_out && state_q == BLIND && seq_state == IDLE);
  c_sync_auto: cover property (@(posedge clk) timed_out && state_q == SYNC && seq_state == IDLE);
  c_train_auto: cover property (@(posedge clk) timed_out && state_q == TRAIN && seq_state == IDLE);
  c_data_auto: cover property (@(posedge clk) timed_out && state_q == DATA && seq_state == IDLE);

  // Restart from every state it can meet
  c_agc_restart: cover property (@(posedge clk) restarted && state_q == AGC);
  c_blind_restart: cover property (@(posedge clk) restarted && state_q == BLIND);
  c_sync_restart: cover property (@(posedge clk) restarted && state_q == SYNC);
  c_train_restart: cover property (@(posedge clk) restarted && state_q == TRAIN);
  c_data_restart: cover property (@(posedge clk) restarted && state_q == DATA);
  c_fail_restart: cover property (@(posedge clk) restarted && state_q == FAIL);

  // Alarm causes of the sequencer
  c_alarm_seq_timeout: cover property (@(posedge clk) disable iff (!rst_n) seq_timeout_evt);
  c_alarm_relock: cover property (@(posedge clk) disable iff (!rst_n) seq_relock_evt);
  c_alarm_rollback_limit: cover property (@(posedge clk) disable iff (!rst_n)
      seq_rollback_limit_evt);

endmodule

bind pk_seq pk_seq_cov u_cov (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .seq_state             (seq_state),
    .seq_timeout_evt       (seq_timeout_evt),
    .seq_relock_evt        (seq_relock_evt),
    .seq_rollback_limit_evt(seq_rollback_limit_evt)
);

// BANK EVENTS THAT MEET AT ONE BOUNDARY, POLE ON RMAX
module pk_mon_cov #(
    parameter integer WORD_W = 24,
    parameter integer RMAX_W = 22
) (
    input wire        clk,
    input wire        rst_n,
    input wire        bnd,
    input wire        rmax_land,
    input wire        rb_land,
    input wire        rb_armed,
    input wire        rb_req,
    input wire        commit_ready,
    input wire        commit_take,
    input wire        capture_due,
    input wire        prop_due,
    input wire        snap_take,
    input wire        snap_promote,
    input wire        snap_full,
    input wire        project_evt,
    input wire        reject_mode,
    input wire [RMAX_W-1:0] rmax,
    input wire [WORD_W-1:0] p1,
    input wire [WORD_W-1:0] p2
);

  wire snap = snap_take || snap_promote;
  wire capture = bnd && capture_due;

  // Pairs of the event table
  c_rmax_rollback: cover property (@(posedge clk) disable iff (!rst_n) bnd && rmax_land && rb_land);
  c_rmax_capture: cover property (@(posedge clk) disable iff (!rst_n) capture && rmax_land);
  c_rmax_proposal: cover property (@(posedge clk) disable iff (!rst_n) prop_due && rmax_land);
  c_rmax_snapshot: cover property (@(posedge clk) disable iff (!rst_n) snap && rmax_land);
  c_rollback_commit: cover property (@(posedge clk) disable iff (!rst_n) rb_land && commit_ready);
  c_rollback_capture: cover property (@(posedge clk) disable iff (!rst_n) capture && rb_land);
  c_rollback_proposal: cover property (@(posedge clk) disable iff (!rst_n) prop_due && rb_land);
  c_rollback_snapshot: cover property (@(posedge clk) disable iff (!rst_n) rb_land && snap_full);
  c_commit_proposal: cover property (@(posedge clk) disable iff (!rst_n) prop_due && commit_take);
  c_commit_snapshot: cover property (@(posedge clk) disable iff (!rst_n) snap && commit_take);
  c_capture_proposal: cover property (@(posedge clk) disable iff (!rst_n) capture && prop_due);
  c_capture_snapshot: cover property (@(posedge clk) disable iff (!rst_n) capture && snap);
  c_proposal_snapshot: cover property (@(posedge clk) disable iff (!rst_n) prop_due && snap);
  c_rollback_merge: cover property (@(posedge clk) disable iff (!rst_n) rb_armed && !rb_land && rb_req);

  // A projected proposal lands with a first-order pole that was on rmax already
  wire [WORD_W-1:0] p1_mag = p1[WORD_W-1] ? -p1 : p1;
  wire [WORD_W-1:0] p2_mag = p2[WORD_W-1] ? -p2 : p2;
  wire [WORD_W-1:0] rmax_word = {{(WORD_W - RMAX_W) {1'b0}}, rmax};
  wire on_rmax = (p1_mag == rmax_word) || (p2_mag == rmax_word);
  reg on_rmax_q;

  always @(posedge clk) on_rmax_q <= on_rmax;

  c_pole_rides_rmax: cover property (@(posedge clk) disable iff (!rst_n)
      project_evt && !reject_mode && on_rmax && on_rmax_q);

  // Alarm cause of a landed rollback
  c_alarm_rollback: cover property (@(posedge clk) disable iff (!rst_n) bnd && rb_land);

endmodule

bind pk_mon pk_mon_cov #(
    .WORD_W(WORD_W),
    .RMAX_W(RMAX_W)
) u_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .bnd         (mon_bnd),
    .rmax_land   (mon_rmax_land),
    .rb_land     (mon_rb_land),
    .rb_armed    (mon_rb_armed),
    .rb_req      (mon_rb_req),
    .commit_ready(mon_commit_act && (mon_commit_age == COMMIT_READY)),
    .commit_take (mon_commit_take),
    .capture_due (mon_capture_due),
    .prop_due    (mon_prop_due),
    .snap_take   (mon_snap_take),
    .snap_promote(mon_snap_promote),
    .snap_full   (mon_snap_full),
    .project_evt (evt_project),
    .reject_mode (cfg_reject_mode),
    .rmax        (mon_rmax),
    .p1          (mon_bank_a[PK_BK_P1*WORD_W+:WORD_W]),
    .p2          (mon_bank_a[PK_BK_P2*WORD_W+:WORD_W])
);

// BIQUAD ROOTS AND THE HAND-OVER UNDER FREEZE
module pk_adapt_cov (
    input wire        clk,
    input wire        rst_n,
    input wire [ 2:0] seq_state,
    input wire        frozen,
    input wire        prop_take,
    input wire [23:0] a1,
    input wire [23:0] a2
);

  // Complex roots of z^2 + a1 z + a2 (S24F22) when a1^2 < 4 a2, compared at full width
  wire signed [51:0] a1_square = $signed(a1) * $signed(a1);
  wire signed [51:0] a2_term = $signed(a2) * 52'sd16777216;
  wire complex_roots = a1_square < a2_term;
  reg complex_q;
  reg take_q;
  reg [2:0] state_q;

  always @(posedge clk) begin
    complex_q <= complex_roots;
    take_q <= prop_take;
    state_q <= seq_state;
  end

  // An adapted proposal moves the roots across the repeated root
  c_roots_merge: cover property (@(posedge clk) disable iff (!rst_n)
      take_q && !complex_q && complex_roots);
  c_roots_split: cover property (@(posedge clk) disable iff (!rst_n)
      take_q && complex_q && !complex_roots);

  // TRAIN hands over to DATA while an impulse holds the freeze
  c_freeze_handover: cover property (@(posedge clk) disable iff (!rst_n)
      state_q == 3'd4 && seq_state == 3'd5 && frozen);

endmodule

bind pk_adapt pk_adapt_cov u_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .seq_state(seq_state),
    .frozen   (dec_frozen_q || (dec_hold_q != {PK_FREEZE_HOLD_W{1'b0}})),
    .prop_take(mon_prop_take),
    .a1       (mon_bank_a[PK_BK_A1*PK_WORD_W+:PK_WORD_W]),
    .a2       (mon_bank_a[PK_BK_A2*PK_WORD_W+:PK_WORD_W])
);

// SLIPS AT FULL PPM
module pk_tr_cov (
    input wire        clk,
    input wire        rst_n,
    input wire        slip,
    input wire [31:0] integ
);

  // 180 ppm of the 200 the loop must hold, at about 4295 integrator steps per ppm
  localparam signed [31:0] FULL_PPM = 32'sd773100;

  c_slip_full_positive: cover property (@(posedge clk) disable iff (!rst_n)
      slip && $signed(integ) >= FULL_PPM);
  c_slip_full_negative: cover property (@(posedge clk) disable iff (!rst_n)
      slip && $signed(integ) <= -FULL_PPM);

endmodule

bind pk_tr pk_tr_cov u_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .slip (tr_slip_evt),
    .integ(tr_status)
);

// REGISTER ACCESSES DURING A ROLLBACK
module pk_regs_cov (
    input wire clk,
    input wire rst_n,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire commit_req,
    input wire rollback_pend
);

  c_write_in_rollback: cover property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pwrite && rollback_pend);
  c_commit_in_rollback: cover property (@(posedge clk) disable iff (!rst_n)
      commit_req && rollback_pend);

endmodule

bind pk_regs pk_regs_cov u_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .commit_req   (regs_commit_req),
    .rollback_pend(mon_rollback_pend)
);

// ALARM CAUSES OF THE STROBE SUPERVISOR
module pk_strobe_cov (
    input wire clk,
    input wire rst_n,
    input wire adc_strobe_evt,
    input wire tx_strobe_evt,
    input wire adc_wdog_evt,
    input wire tx_wdog_evt
);

  c_alarm_adc_strobe: cover property (@(posedge clk) disable iff (!rst_n) adc_strobe_evt);
  c_alarm_tx_strobe: cover property (@(posedge clk) disable iff (!rst_n) tx_strobe_evt);
  c_alarm_adc_wdog: cover property (@(posedge clk) disable iff (!rst_n) adc_wdog_evt);
  c_alarm_tx_wdog: cover property (@(posedge clk) disable iff (!rst_n) tx_wdog_evt);

endmodule

bind pk_seq_strobe pk_strobe_cov u_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .adc_strobe_evt(seq_adc_spacing_evt || seq_adc_missing_evt),
    .tx_strobe_evt (seq_tx_spacing_evt || seq_tx_missing_evt),
    .adc_wdog_evt  (seq_adc_wdog_evt),
    .tx_wdog_evt   (seq_tx_wdog_evt)
);

// SATURATION CLASSES, ONE PER COUNTER
// Each unit binds its own class, and the others are tied off. The counts add up over the units.
module pk_sat_cov (
    input wire clk,
    input wire rst_n,
    input wire sat_ec,
    input wire sat_lc,
    input wire sat_tr,
    input wire sat_ffe,
    input wire sat_dfe,
    input wire sat_tail,
    input wire sat_adapt
);

  c_sat_ec: cover property (@(posedge clk) disable iff (!rst_n) sat_ec);
  c_sat_lc: cover property (@(posedge clk) disable iff (!rst_n) sat_lc);
  c_sat_tr: cover property (@(posedge clk) disable iff (!rst_n) sat_tr);
  c_sat_ffe: cover property (@(posedge clk) disable iff (!rst_n) sat_ffe);
  c_sat_dfe: cover property (@(posedge clk) disable iff (!rst_n) sat_dfe);
  c_sat_tail: cover property (@(posedge clk) disable iff (!rst_n) sat_tail);
  c_sat_adapt: cover property (@(posedge clk) disable iff (!rst_n) sat_adapt);

endmodule

bind pk_ec pk_sat_cov u_sat_cov (
    .clk(clk), .rst_n(rst_n), .sat_ec(ec_sat_evt), .sat_lc(1'b0), .sat_tr(1'b0), .sat_ffe(1'b0),
    .sat_dfe(1'b0), .sat_tail(1'b0), .sat_adapt(1'b0)
);

bind pk_lc pk_sat_cov u_sat_cov (
    .clk(clk), .rst_n(rst_n), .sat_ec(1'b0), .sat_lc(lc_sat_evt), .sat_tr(1'b0), .sat_ffe(1'b0),
    .sat_dfe(1'b0), .sat_tail(1'b0), .sat_adapt(1'b0)
);

bind pk_tr pk_sat_cov u_sat_cov (
    .clk(clk), .rst_n(rst_n), .sat_ec(1'b0), .sat_lc(1'b0), .sat_tr(tr_sat_evt), .sat_ffe(1'b0),
    .sat_dfe(1'b0), .sat_tail(1'b0), .sat_adapt(1'b0)
);

bind pk_ffe pk_sat_cov u_sat_cov (
    .clk(clk), .rst_n(rst_n), .sat_ec(1'b0), .sat_lc(1'b0), .sat_tr(1'b0), .sat_ffe(ffe_sat_evt),
    .sat_dfe(1'b0), .sat_tail(1'b0), .sat_adapt(1'b0)
);

bind pk_dfe pk_sat_cov u_sat_cov (
    .clk(clk), .rst_n(rst_n), .sat_ec(1'b0), .sat_lc(1'b0), .sat_tr(1'b0), .sat_ffe(1'b0),
    .sat_dfe(dfe_sat_evt), .sat_tail(dfe_tail_sat_evt), .sat_adapt(1'b0)
);

bind pk_adapt pk_sat_cov u_sat_cov (
    .clk(clk), .rst_n(rst_n), .sat_ec(1'b0), .sat_lc(1'b0), .sat_tr(1'b0), .sat_ffe(1'b0),
    .sat_dfe(1'b0), .sat_tail(1'b0), .sat_adapt(adapt_sat_evt)
);

// THE FIRST CYCLE AFTER EACH RESET
module pk_reset_cov (
    input wire clk,
    input wire rst_n_sync,
    input wire regs_restart,
    input wire psel,
    input wire penable,
    input wire adc_strobe,
    input wire tx_strobe,
    input wire ec_access
);

  reg rst_n_q;
  reg restart_q;

  always @(posedge clk) begin
    rst_n_q <= rst_n_sync;
    restart_q <= regs_restart;
  end

  // An access in the cycle after a restart write can only be the setup phase of the next one
  wire after_rst_n = rst_n_sync && !rst_n_q;
  wire after_restart = rst_n_sync && rst_n_q && !regs_restart && restart_q;

  c_access_after_rst_n: cover property (@(posedge clk) after_rst_n && psel && penable);
  c_adc_after_rst_n: cover property (@(posedge clk) after_rst_n && adc_strobe);
  c_access_after_restart: cover property (@(posedge clk) after_restart && psel);
  c_adc_after_restart: cover property (@(posedge clk) after_restart && adc_strobe);
  c_tx_after_restart: cover property (@(posedge clk) after_restart && tx_strobe);
  c_window_after_restart: cover property (@(posedge clk) after_restart && ec_access);

endmodule

bind pk_dfe_top pk_reset_cov u_cov (
    .clk         (clk),
    .rst_n_sync  (rst_n_sync),
    .regs_restart(regs_restart),
    .psel        (psel),
    .penable     (penable),
    .adc_strobe  (adc_strobe),
    .tx_strobe   (tx_strobe),
    .ec_access   (regs_ec_rd || regs_ec_wr)
);
