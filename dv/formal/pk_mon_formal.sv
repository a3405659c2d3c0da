// Formal harness of the bank manager.
`include "pk_unit.vh"

module pk_mon_formal #(
    parameter int WORD_W = 24,
    parameter int POLE_F = 22,
    parameter int BIQUAD_ENABLE = 1,
    parameter int PROVE_REGION = 1,
    parameter int PROVE_ATOMIC = 1
) (
    input logic                                     clk,
    input logic                                     dp_restart,
    input logic                                     tr_sym_pre,
    input logic [    PK_BANK_WORDS*WORD_W-1:0]      regs_shadow,
    input logic                                     regs_commit_req,
    input logic                                     regs_capture_req,
    input logic                                     regs_rollback_req,
    input logic                                     regs_rmax_wr,
    input logic [                   POLE_F-1:0]     regs_rmax,
    input logic [              PK_FFE_TAPS-1:0]     regs_ffe_mask,
    input logic [              PK_DFE_TAPS-1:0]     regs_dfe_mask,
    input logic [                 PK_REG_W-1:0]     regs_tail_cfg,
    input logic                                     cfg_snap_en,
    input logic [                 PK_MSE_W-1:0]     cfg_thr_snap,
    input logic [          PK_SNAP_COUNT_W-1:0]     cfg_snap_count,
    input logic [           PK_MSE_SHIFT_W-1:0]     cfg_mse_shift,
    input logic                                     cfg_reject_mode,
    input logic [                 PK_SEQ_W-1:0]     seq_state,
    input logic [                 PK_MSE_W-1:0]     seq_mse,
    input logic                                     seq_mse_valid,
    input logic                                     seq_lock,
    input logic                                     seq_rollback_req,
    input logic                                     dfe_tail_rb_req,
    input logic [           PK_ADAPT_LANES-1:0]     adapt_wr_en,
    input logic [PK_ADAPT_LANES*PK_BANK_AW-1:0]     adapt_wr_idx,
    input logic [    PK_ADAPT_LANES*WORD_W-1:0]     adapt_wr_data,
    input logic                                     adapt_prop
);

  localparam int BANK_W = PK_BANK_WORDS * WORD_W;
  localparam int RMAX_W = POLE_F;
  localparam logic [RMAX_W-1:0] RMAX_TOP = PK_RMAX_MAX[PK_RMAX_W-1:PK_RMAX_W-RMAX_W];
  localparam logic [RMAX_W-1:0] RMAX_MIN = PK_RMAX_MIN[PK_RMAX_W-1:PK_RMAX_W-RMAX_W];
  localparam int WIN_LAST = PK_WIN_LEN - 1;
  localparam int BOUND_W = WORD_W + RMAX_W + 2;  // rmax^2 + a2 2^F, signed

  // RESET
  // One reset cycle, then restarts only.
  logic init_q = 1'b1;
  wire rst_n = !init_q;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // DESIGN
  wire [BANK_W-1:0] mon_bank_a;
  wire [RMAX_W-1:0] mon_rmax;
  wire mon_commit_pend;
  wire mon_capture_pend;
  wire mon_rollback_pend;
  wire mon_rmax_pend;
  wire mon_bnd;

  pk_mon #(
      .BIQUAD_ENABLE(BIQUAD_ENABLE),
      .WORD_W       (WORD_W),
      .POLE_F       (POLE_F)
  ) u_mon (
      .clk               (clk),
      .rst_n             (rst_n),
      .dp_restart        (dp_restart),
      .tr_sym_pre        (tr_sym_pre),
      .regs_shadow       (regs_shadow),
      .regs_commit_req   (regs_commit_req),
      .regs_capture_req  (regs_capture_req),
      .regs_rollback_req (regs_rollback_req),
      .regs_rmax_wr      (regs_rmax_wr),
      .regs_rmax         (regs_rmax),
      .regs_ffe_mask     (regs_ffe_mask),
      .regs_dfe_mask     (regs_dfe_mask),
      .regs_tail_cfg     (regs_tail_cfg),
      .cfg_snap_en       (cfg_snap_en),
      .cfg_thr_snap      (cfg_thr_snap),
      .cfg_snap_count    (cfg_snap_count),
      .cfg_mse_shift     (cfg_mse_shift),
      .cfg_reject_mode   (cfg_reject_mode),
      .seq_state         (seq_state),
      .seq_mse           (seq_mse),
      .seq_mse_valid     (seq_mse_valid),
      .seq_lock          (seq_lock),
      .seq_rollback_req  (seq_rollback_req),
      .dfe_tail_rb_req   (dfe_tail_rb_req),
      .adapt_wr_en       (adapt_wr_en),
      .adapt_wr_idx      (adapt_wr_idx),
      .adapt_wr_data     (adapt_wr_data),
      .adapt_prop        (adapt_prop),
      .mon_bank_a        (mon_bank_a),
      .mon_ffe_mask      (),
      .mon_dfe_mask      (),
      .mon_tail_cfg      (),
      .mon_rmax          (mon_rmax),
      .mon_commit_pend   (mon_commit_pend),
      .mon_capture_pend  (mon_capture_pend),
      .mon_rollback_pend (mon_rollback_pend),
      .mon_rmax_pend     (mon_rmax_pend),
      .mon_commit_done   (),
      .mon_commit_refused(),
      .mon_capture_done  (),
      .mon_rollback_done (),
      .mon_rmax_done     (),
      .mon_snap_valid    (),
      .mon_good_mse      (),
      .mon_capture_take  (),
      .mon_capture_bank  (),
      .mon_bnd           (mon_bnd),
      .mon_rb_land       (),
      .mon_prop_take     (),
      .mon_a_reload      (),
      .evt_project       (),
      .evt_reject        ()
  );

  // EXACT REGION TEST
  localparam int POLES_W = PK_POLES * WORD_W;
  localparam int POLE_LSB = PK_BK_P1 * WORD_W;

  function automatic logic [WORD_W-1:0] mag(input logic [WORD_W-1:0] value);
    return value[WORD_W-1] ? -value : value;
  endfunction

  // Poles in the order p1, p2, a1, a2. Every product has exactly the width
  // of its result, so nothing is rounded or wrapped.
  function automatic logic region_ok(input logic [POLES_W-1:0] poles, input logic [RMAX_W-1:0] rmax);
    logic [WORD_W-1:0] a1;
    logic [WORD_W-1:0] a2;
    logic [2*RMAX_W-1:0] rsq;
    logic [WORD_W+RMAX_W-1:0] a1_rmax;
    logic signed [BOUND_W-1:0] bound;
    logic ok;
    a1 = poles[2*WORD_W+:WORD_W];
    a2 = poles[3*WORD_W+:WORD_W];
    rsq = rmax * rmax;
    a1_rmax = mag(a1) * rmax;
    bound = $signed(BOUND_W'(rsq)) + ($signed(BOUND_W'($signed(a2))) <<< POLE_F);
    ok = (mag(poles[0*WORD_W+:WORD_W]) <= WORD_W'(rmax)) &&
        (mag(poles[1*WORD_W+:WORD_W]) <= WORD_W'(rmax));
    ok = ok && ({mag(a2), {POLE_F{1'b0}}} < (WORD_W + POLE_F)'(rsq));
    ok = ok && ($signed({2'b00, a1_rmax}) < bound);
    return ok;
  endfunction

  function automatic logic [POLES_W-1:0] poles_of(input logic [BANK_W-1:0] bank);
    return bank[POLE_LSB+:POLES_W];
  endfunction

  // HISTORY
  logic [POLES_W-1:0] shadow_poles_q;
  logic commit_busy_q;
  logic prop_open_q;  // proposal started, boundary not yet reached

  always @(posedge clk) begin
    shadow_poles_q <= poles_of(regs_shadow);
    commit_busy_q <= regs_commit_req || mon_commit_pend;
    if (init_q) begin
      prop_open_q <= 1'b0;
    end else begin
      prop_open_q <= (prop_open_q || adapt_prop) && !(mon_bnd || dp_restart);
    end
  end

  // ENVIRONMENT
  // These are the refusals of the register block and the contract of the
  // adaptation engine, which the proof does not include.
  always @(posedge clk) begin
    if (!init_q) begin
      assume (!commit_busy_q || (poles_of(regs_shadow) == shadow_poles_q));
      assume (!(regs_rmax_wr && (regs_commit_req || mon_commit_pend || mon_rmax_pend)));
      assume (!(regs_commit_req && (mon_commit_pend || mon_capture_pend || mon_rmax_pend)));
      assume (!regs_rmax_wr || ((regs_rmax >= RMAX_MIN) && (regs_rmax <= RMAX_TOP)));
      assume (!prop_open_q || ((adapt_wr_en == '0) && !adapt_prop));
    end
  end

  // PROPERTIES
  localparam int LANE_READY = 13;  // projection and retest latency plus one lane round

  wire lane_ready = u_mon.mon_rmax_act && u_mon.mon_inv_valid &&
      (u_mon.mon_lane_age == 4'(LANE_READY));

  generate
    if (PROVE_REGION != 0) begin : g_region
      always @(posedge clk) begin
        if (!init_q) begin
          p_rmax_range : assert ((mon_rmax >= RMAX_MIN) && (mon_rmax <= RMAX_TOP));
          p_bank_a_region : assert (region_ok(poles_of(mon_bank_a), mon_rmax));
          p_bank_c_region : assert (region_ok(poles_of(u_mon.u_bank.mon_bank_c), mon_rmax));
          p_bank_g_region : assert (region_ok(poles_of(u_mon.u_bank.mon_bank_g), mon_rmax));

          // Invariants that make the region properties inductive
          h_rmax_new_range : assert ((u_mon.mon_rmax_new >= RMAX_MIN) &&
                                     (u_mon.mon_rmax_new <= RMAX_TOP));
          h_rsq : assert (u_mon.mon_rsq_q == (2*RMAX_W)'(mon_rmax) * (2*RMAX_W)'(mon_rmax));
          h_lane_age : assert (u_mon.mon_lane_age <= 4'(LANE_READY));
          h_lane_sel : assert (u_mon.mon_lane_sel != 2'd3);
          h_recip_done : assert (!(u_mon.u_recip.mon_busy_q && u_mon.mon_inv_valid));
          h_commit_alone : assert (!(u_mon.mon_commit_act && u_mon.mon_rmax_act));
          h_commit_test : assert (!(u_mon.mon_commit_act && (u_mon.mon_commit_age == 4'd8)) ||
                                  !u_mon.mon_commit_ok ||
                                  region_ok(poles_of(u_mon.mon_shadow), mon_rmax));
          h_prop_open : assert (!(u_mon.mon_prop_ready || (u_mon.u_prop.mon_stage_q != '0)) ||
                                prop_open_q);
          h_prop_pass : assert (!u_mon.mon_prop_ready || !u_mon.mon_prop_ok ||
                                region_ok(u_mon.mon_p_poles, mon_rmax));
          h_prop_fix : assert (!u_mon.mon_prop_ready || !u_mon.mon_prop_fix_ok ||
                               region_ok(u_mon.mon_prop_poles, mon_rmax));
          h_lane_a : assert (!lane_ready || !u_mon.mon_res_pass[0] ||
                             region_ok(u_mon.mon_res_poles[0*POLES_W+:POLES_W], u_mon.mon_rmax_new));
          h_lane_c : assert (!lane_ready || !u_mon.mon_res_pass[1] ||
                             region_ok(u_mon.mon_res_poles[1*POLES_W+:POLES_W], u_mon.mon_rmax_new));
          h_lane_g : assert (!lane_ready || !u_mon.mon_res_pass[2] ||
                             region_ok(u_mon.mon_res_poles[2*POLES_W+:POLES_W], u_mon.mon_rmax_new));
        end
      end
    end

    if (PROVE_ATOMIC != 0) begin : g_atomic
      // The region proof leaves this out, so that the words other than the
      // poles drop out of its model.
      logic [BANK_W-1:0] bank_a_q;
      logic restart_q;
      logic [3:0] since_pre_q;  // cycles since the last pre strobe, saturating
      logic [3:0] since_pre_d1_q;

      always @(posedge clk) begin
        bank_a_q <= mon_bank_a;
        restart_q <= dp_restart;
        since_pre_d1_q <= since_pre_q;
        if (init_q) begin
          since_pre_q <= 4'hF;
        end else if (tr_sym_pre) begin
          since_pre_q <= 4'd1;
        end else if (since_pre_q != 4'hF) begin
          since_pre_q <= since_pre_q + 4'd1;
        end
      end

      always @(posedge clk) begin
        if (!init_q) begin
          h_window : assert ((u_mon.mon_win_cnt == '0) ||
                             (since_pre_q == 4'(u_mon.mon_win_cnt)));
          p_bnd_window_end : assert (!mon_bnd || ((since_pre_q == 4'(WIN_LAST)) && !dp_restart));
          p_bank_a_at_edge : assert ((mon_bank_a == bank_a_q) || restart_q ||
                                     (since_pre_d1_q == 4'(WIN_LAST)));
        end
      end
    end
  endgenerate

endmodule
