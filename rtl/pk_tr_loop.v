// Timing loop: Mueller-Muller detector, PI filter and the NCO that places the interpolants.
module pk_tr_loop (
    clk,
    rst_n,
    dp_restart,
    tr_rnd_start,
    dec_strobe,
    dfe_z_loop,
    dfe_fb_level,
    ref_value,
    seq_state,
    cfg_kp,
    cfg_ki,
    cfg_en,
    cfg_mu0,
    cfg_gear_kp,
    cfg_gear_ki,
    cfg_gear_en,
    cfg_gear_len,
    cfg_anchor_shift,
    cfg_anchor_en,
    cfg_hold,
    cfg_gate,
    seq_mse,
    loop_emit,
    loop_emit_mu,
    loop_adv,
    loop_emit_age,
    loop_emit_up,
    loop_integ,
    loop_sat_evt
);

  `include "pk_defs.vh"
  `include "pk_regmap.vh"

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire dp_restart;
  input wire tr_rnd_start;
  input wire dec_strobe;
  input wire [PK_LOOP_W-1:0] dfe_z_loop;
  input wire [PK_LEV_W-1:0] dfe_fb_level;
  input wire [PK_SMP_W-1:0] ref_value;  // cursor interpolant of the deciding symbol
  input wire [PK_SEQ_W-1:0] seq_state;
  input wire [PK_TR_SHIFT_W-1:0] cfg_kp;
  input wire [PK_TR_SHIFT_W-1:0] cfg_ki;
  input wire cfg_en;
  input wire [PK_TR_MU0_W-1:0] cfg_mu0;
  input wire [PK_TR_SHIFT_W-1:0] cfg_gear_kp;
  input wire [PK_TR_SHIFT_W-1:0] cfg_gear_ki;
  input wire cfg_gear_en;
  input wire [PK_TR_GEAR_LEN_W-1:0] cfg_gear_len;
  input wire [PK_TR_SHIFT_W-1:0] cfg_anchor_shift;
  input wire cfg_anchor_en;
  input wire [PK_TR_SHIFT_W-1:0] cfg_hold;
  input wire [PK_TR_ANCHOR_GATE_W-1:0] cfg_gate;
  input wire [PK_MSE_W-1:0] seq_mse;
  output wire loop_emit;
  output wire [PK_TR_MU_W-1:0] loop_emit_mu;
  output wire [PK_TR_ADV_W-1:0] loop_adv;
  output wire [PK_TR_AGE_W-1:0] loop_emit_age;
  output wire loop_emit_up;
  output wire [PK_TR_INT_W-1:0] loop_integ;
  output wire loop_sat_evt;

  localparam integer LOOP_THETA_W = PK_TR_TAU_W + 1;  // detector plus anchor, S29F16
  localparam integer LOOP_WIDE_W = LOOP_THETA_W + PK_TR_TAU_UP;  // theta in step units
  localparam integer LOOP_SUM_W = LOOP_WIDE_W + 1;
  localparam integer LOOP_PROD_W = PK_LOOP_W + PK_LEV_W;
  localparam integer LOOP_REF_PROD_W = PK_SMP_W + PK_LEV_W;
  localparam integer LOOP_RHO_W = LOOP_REF_PROD_W + 1;  // S21F10
  localparam integer LOOP_RHO_UP = PK_LOOP_F - PK_SMP_F;  // F10 to F16
  localparam integer LOOP_ANC_W = PK_TR_TAU_W - 1;  // anchor term, S27F16
  localparam integer LOOP_RND_W = 33;  // holds rho * 2^6 and the half LSB of a shift of 31
  localparam integer LOOP_CNT_W = PK_TR_GEAR_LEN_W + 6;  // decisions from the release, saturating
  localparam integer LOOP_ERR_W = PK_LOOP_W + 2;
  localparam integer LOOP_LAND = 12;  // dec_strobe to the first NCO step that sees the update
  localparam integer LOOP_HOLD = LOOP_LAND - 6;
  localparam integer NCO_SUM_W = PK_TR_PHASE_W + 2;
  localparam integer NCO_AGE_W = PK_TR_AGE_W;
  localparam integer NCO_AGE_LAST = PK_TR_SLIP_GAP - 1;
  localparam [NCO_AGE_W-1:0] NCO_AGE_FREE = NCO_AGE_LAST[NCO_AGE_W-1:0];  // a slip is allowed again
  localparam [PK_TR_ADV_W-1:0] NCO_ADV_ZERO = 2'd0;
  localparam [PK_TR_ADV_W-1:0] NCO_ADV_ONE = 2'd1;
  localparam [PK_TR_ADV_W-1:0] NCO_ADV_TWO = 2'd2;
  localparam [31:0] LOOP_INT_MAX = PK_TR_INT_MAX;
  localparam [31:0] LOOP_STEP_MAX = PK_TR_STEP_MAX;
  localparam signed [LOOP_SUM_W-1:0] LOOP_INT_HI = {{(LOOP_SUM_W - 32) {1'b0}}, LOOP_INT_MAX};
  localparam signed [LOOP_SUM_W-1:0] LOOP_INT_LO = -LOOP_INT_HI;
  localparam signed [LOOP_SUM_W-1:0] LOOP_STEP_HI = {{(LOOP_SUM_W - 32) {1'b0}}, LOOP_STEP_MAX};
  localparam signed [LOOP_SUM_W-1:0] LOOP_STEP_LO = -LOOP_STEP_HI;
  localparam [LOOP_CNT_W-1:0] LOOP_CNT_MAX = {LOOP_CNT_W{1'b1}};
  localparam [LOOP_RND_W-1:0] LOOP_RND_ONE = {{(LOOP_RND_W - 1) {1'b0}}, 1'b1};

  // GEAR
  // The acquisition ends for good with the first symbol that meets its condition, and that
  // symbol already takes the tracking shifts.
  reg loop_trk_q;
  reg loop_rel_q;
  reg [LOOP_CNT_W-1:0] loop_cnt_q;  // dec_strobes from the release, saturating
  wire loop_mse_low;
  wire loop_rel;
  wire loop_state_trk;
  wire loop_len_zero;
  wire loop_trk;
  wire loop_acq;

  // RELEASE
  // M < 2^HOLD is a test of the bits at and above HOLD, so no compare is needed.
  assign loop_mse_low = (cfg_hold == {PK_TR_SHIFT_W{1'b0}}) ||
      (({PK_MSE_W{1'b1}} << cfg_hold) & seq_mse) == {PK_MSE_W{1'b0}};
  assign loop_rel = loop_rel_q | loop_mse_low;

  assign loop_state_trk = (seq_state == PK_SEQ_TRAIN) | (seq_state == PK_SEQ_DATA) |
      (seq_state == PK_SEQ_FAIL);
  assign loop_len_zero = cfg_gear_len == {PK_TR_GEAR_LEN_W{1'b0}};
  assign loop_trk = loop_trk_q | (loop_len_zero ? loop_state_trk :
      (loop_rel && (loop_cnt_q[LOOP_CNT_W-1-:PK_TR_GEAR_LEN_W] >= cfg_gear_len)));
  assign loop_acq = cfg_gear_en & ~loop_trk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_trk_q <= 1'b0;
      loop_rel_q <= 1'b0;
      loop_cnt_q <= {LOOP_CNT_W{1'b0}};
    end else if (dp_restart) begin
      loop_trk_q <= 1'b0;
      loop_rel_q <= 1'b0;
      loop_cnt_q <= {LOOP_CNT_W{1'b0}};
    end else if (dec_strobe) begin
      loop_trk_q <= loop_trk;
      loop_rel_q <= loop_rel;
      if (loop_rel && loop_cnt_q != LOOP_CNT_MAX) begin
        loop_cnt_q <= loop_cnt_q + 1'b1;
      end
    end
  end

  // DETECTOR HISTORY AND INPUT STAGE
  reg [PK_LOOP_W-1:0] loop_z_prev_q;
  reg [PK_LEV_W-1:0] loop_lev_prev_q;
  reg [PK_SMP_W-1:0] loop_ref_prev_q;
  reg loop_upd_s1;
  reg [PK_LOOP_W-1:0] loop_z_cur_s1;
  reg [PK_LEV_W-1:0] loop_lev_cur_s1;
  reg [PK_LOOP_W-1:0] loop_z_prev_s1;
  reg [PK_LEV_W-1:0] loop_lev_prev_s1;
  reg [PK_SMP_W-1:0] loop_ref_cur_s1;
  reg [PK_SMP_W-1:0] loop_ref_prev_s1;
  reg [PK_TR_SHIFT_W-1:0] loop_kp_s1;
  reg [PK_TR_SHIFT_W-1:0] loop_ki_s1;
  reg loop_anc_en_s1;
  reg [PK_TR_SHIFT_W-1:0] loop_anc_sh_s1;
  reg loop_held_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_z_prev_q    <= {PK_LOOP_W{1'b0}};
      loop_lev_prev_q  <= {PK_LEV_W{1'b0}};
      loop_ref_prev_q  <= {PK_SMP_W{1'b0}};
      loop_upd_s1      <= 1'b0;
      loop_z_cur_s1    <= {PK_LOOP_W{1'b0}};
      loop_lev_cur_s1  <= {PK_LEV_W{1'b0}};
      loop_z_prev_s1   <= {PK_LOOP_W{1'b0}};
      loop_lev_prev_s1 <= {PK_LEV_W{1'b0}};
      loop_ref_cur_s1  <= {PK_SMP_W{1'b0}};
      loop_ref_prev_s1 <= {PK_SMP_W{1'b0}};
      loop_kp_s1       <= {PK_TR_SHIFT_W{1'b0}};
      loop_ki_s1       <= {PK_TR_SHIFT_W{1'b0}};
      loop_anc_en_s1   <= 1'b0;
      loop_anc_sh_s1   <= {PK_TR_SHIFT_W{1'b0}};
      loop_held_s1     <= 1'b0;
    end else if (dp_restart) begin
      loop_z_prev_q   <= {PK_LOOP_W{1'b0}};
      loop_lev_prev_q <= {PK_LEV_W{1'b0}};
      loop_ref_prev_q <= {PK_SMP_W{1'b0}};
      loop_upd_s1     <= 1'b0;
    end else begin
      loop_upd_s1 <= dec_strobe;
      if (dec_strobe) begin
        loop_z_prev_q    <= dfe_z_loop;
        loop_lev_prev_q  <= dfe_fb_level;
        loop_ref_prev_q  <= ref_value;
        loop_z_cur_s1    <= dfe_z_loop;
        loop_lev_cur_s1  <= dfe_fb_level;
        loop_z_prev_s1   <= loop_z_prev_q;
        loop_lev_prev_s1 <= loop_lev_prev_q;
        loop_ref_cur_s1  <= ref_value;
        loop_ref_prev_s1 <= loop_ref_prev_q;
        loop_kp_s1       <= loop_acq ? cfg_gear_kp : cfg_kp;
        loop_ki_s1       <= loop_acq ? cfg_gear_ki : cfg_ki;
        loop_anc_en_s1   <= cfg_anchor_en;
        loop_anc_sh_s1   <= cfg_anchor_shift;
        loop_held_s1     <= ~loop_rel;
      end
    end
  end

  // DETECTOR PRODUCTS
  reg loop_upd_s2;
  reg signed [LOOP_PROD_W-1:0] loop_prod_a_s2;  // z_k D(k-1)
  reg signed [LOOP_PROD_W-1:0] loop_prod_b_s2;  // z_(k-1) D(k)
  reg signed [LOOP_RHO_W-1:0] loop_rho_s2;  // r_k D(k-1) - r_(k-1) D(k)
  reg [PK_TR_SHIFT_W-1:0] loop_kp_s2;
  reg [PK_TR_SHIFT_W-1:0] loop_ki_s2;
  reg loop_anc_en_s2;
  reg [PK_TR_SHIFT_W-1:0] loop_anc_sh_s2;
  reg loop_held_s2;
  reg signed [LOOP_ERR_W-1:0] loop_err_s2;  // z_k - D(k), S26F16
  wire signed [LOOP_REF_PROD_W-1:0] loop_ref_a;
  wire signed [LOOP_REF_PROD_W-1:0] loop_ref_b;

  // The reference products are a 16-bit value times a level, small enough to share the stage
  // with their difference.
  assign loop_ref_a = $signed(loop_ref_cur_s1) * $signed(loop_lev_prev_s1);
  assign loop_ref_b = $signed(loop_ref_prev_s1) * $signed(loop_lev_cur_s1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_upd_s2    <= 1'b0;
      loop_prod_a_s2 <= {LOOP_PROD_W{1'b0}};
      loop_prod_b_s2 <= {LOOP_PROD_W{1'b0}};
      loop_rho_s2    <= {LOOP_RHO_W{1'b0}};
      loop_kp_s2     <= {PK_TR_SHIFT_W{1'b0}};
      loop_ki_s2     <= {PK_TR_SHIFT_W{1'b0}};
      loop_anc_en_s2 <= 1'b0;
      loop_anc_sh_s2 <= {PK_TR_SHIFT_W{1'b0}};
      loop_held_s2   <= 1'b0;
      loop_err_s2    <= {LOOP_ERR_W{1'b0}};
    end else if (dp_restart) begin
      loop_upd_s2 <= 1'b0;
    end else begin
      loop_upd_s2 <= loop_upd_s1;
      if (loop_upd_s1) begin
        loop_prod_a_s2 <= $signed(loop_z_cur_s1) * $signed(loop_lev_prev_s1);
        loop_prod_b_s2 <= $signed(loop_z_prev_s1) * $signed(loop_lev_cur_s1);
        loop_rho_s2    <= {loop_ref_a[LOOP_REF_PROD_W-1], loop_ref_a} -
            {loop_ref_b[LOOP_REF_PROD_W-1], loop_ref_b};
        loop_kp_s2 <= loop_kp_s1;
        loop_ki_s2 <= loop_ki_s1;
        loop_anc_en_s2 <= loop_anc_en_s1;
        loop_anc_sh_s2 <= loop_anc_sh_s1;
        loop_held_s2 <= loop_held_s1;
        loop_err_s2 <= {{(LOOP_ERR_W - PK_LOOP_W) {loop_z_cur_s1[PK_LOOP_W-1]}}, loop_z_cur_s1} -
            {{(LOOP_ERR_W - PK_LEV_W - PK_LOOP_F) {loop_lev_cur_s1[PK_LEV_W-1]}},
             loop_lev_cur_s1, {PK_LOOP_F{1'b0}}};
      end
    end
  end

  // DETECTOR OUTPUT AND ANCHOR TERM
  // rnd(rho * 2^6, S) is formed wide enough for the half LSB of the largest shift.
  reg loop_upd_s3;
  reg signed [PK_TR_TAU_W-1:0] loop_tau_s3;
  reg signed [LOOP_ANC_W-1:0] loop_anc_s3;
  reg [PK_TR_SHIFT_W-1:0] loop_kp_s3;
  reg [PK_TR_SHIFT_W-1:0] loop_ki_s3;
  wire signed [PK_TR_TAU_W-1:0] loop_tau;
  wire loop_gate_on;
  wire signed [LOOP_ERR_W-1:0] loop_gate_lim;
  wire loop_gated;
  wire loop_pass;
  wire signed [LOOP_RND_W-1:0] loop_rho_wide;
  wire [LOOP_RND_W-1:0] loop_rho_half;
  wire signed [LOOP_RND_W-1:0] loop_rho_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [LOOP_RND_W-1:0] loop_anc;  // bits above the anchor width repeat its sign
  /* verilator lint_on UNUSEDSIGNAL */

  assign loop_tau = loop_prod_a_s2 - loop_prod_b_s2;

  // ERROR GATE AND HOLD
  assign loop_gate_on = cfg_gate != {PK_TR_ANCHOR_GATE_W{1'b0}};
  assign loop_gate_lim = {{(LOOP_ERR_W - PK_TR_ANCHOR_GATE_W - 8) {1'b0}}, cfg_gate, 8'd0};
  assign loop_gated = loop_gate_on && ((loop_err_s2 > loop_gate_lim) ||
      (loop_err_s2 < -loop_gate_lim));
  assign loop_pass = cfg_en & ~loop_held_s2 & ~loop_gated;
  assign loop_rho_wide = {
    {(LOOP_RND_W - LOOP_RHO_W - LOOP_RHO_UP) {loop_rho_s2[LOOP_RHO_W-1]}},
    loop_rho_s2,
    {LOOP_RHO_UP{1'b0}}
  };
  assign loop_rho_half = (loop_anc_sh_s2 == {PK_TR_SHIFT_W{1'b0}}) ? {LOOP_RND_W{1'b0}} :
      (LOOP_RND_ONE << (loop_anc_sh_s2 - 1'b1));
  assign loop_rho_sum = loop_rho_wide + $signed(loop_rho_half);
  assign loop_anc = loop_rho_sum >>> loop_anc_sh_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_upd_s3 <= 1'b0;
      loop_tau_s3 <= {PK_TR_TAU_W{1'b0}};
      loop_anc_s3 <= {LOOP_ANC_W{1'b0}};
      loop_kp_s3  <= {PK_TR_SHIFT_W{1'b0}};
      loop_ki_s3  <= {PK_TR_SHIFT_W{1'b0}};
    end else if (dp_restart) begin
      loop_upd_s3 <= 1'b0;
    end else begin
      loop_upd_s3 <= loop_upd_s2;
      if (loop_upd_s2) begin
        loop_tau_s3 <= loop_pass ? loop_tau : {PK_TR_TAU_W{1'b0}};
        loop_anc_s3 <= (loop_pass & loop_anc_en_s2) ? loop_anc[LOOP_ANC_W-1:0] :
            {LOOP_ANC_W{1'b0}};
        loop_kp_s3  <= loop_kp_s2;
        loop_ki_s3  <= loop_ki_s2;
      end
    end
  end

  // GAIN SHIFTS
  reg loop_upd_s4;
  reg signed [LOOP_WIDE_W-1:0] loop_inc_i_s4;
  reg signed [LOOP_WIDE_W-1:0] loop_inc_p_s4;
  wire signed [LOOP_THETA_W-1:0] loop_theta;
  wire signed [LOOP_WIDE_W-1:0] loop_theta_wide;

  assign loop_theta = {loop_tau_s3[PK_TR_TAU_W-1], loop_tau_s3} +
      {{(LOOP_THETA_W - LOOP_ANC_W) {loop_anc_s3[LOOP_ANC_W-1]}}, loop_anc_s3};
  assign loop_theta_wide = {loop_theta, {PK_TR_TAU_UP{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_upd_s4   <= 1'b0;
      loop_inc_i_s4 <= {LOOP_WIDE_W{1'b0}};
      loop_inc_p_s4 <= {LOOP_WIDE_W{1'b0}};
    end else if (dp_restart) begin
      loop_upd_s4 <= 1'b0;
    end else begin
      loop_upd_s4 <= loop_upd_s3;
      if (loop_upd_s3) begin
        loop_inc_i_s4 <= loop_theta_wide >>> loop_ki_s3;
        loop_inc_p_s4 <= loop_theta_wide >>> loop_kp_s3;
      end
    end
  end

  // INTEGRATOR
  reg loop_upd_s5;
  reg signed [PK_TR_INT_W-1:0] loop_int_q;
  reg loop_int_sat_s5;
  reg signed [LOOP_WIDE_W-1:0] loop_inc_p_s5;
  wire signed [LOOP_SUM_W-1:0] loop_int_sum;
  wire loop_int_hi;
  wire loop_int_lo;

  assign loop_int_sum = {{(LOOP_SUM_W - PK_TR_INT_W) {loop_int_q[PK_TR_INT_W-1]}}, loop_int_q} +
      {loop_inc_i_s4[LOOP_WIDE_W-1], loop_inc_i_s4};
  assign loop_int_hi = loop_int_sum > LOOP_INT_HI;
  assign loop_int_lo = loop_int_sum < LOOP_INT_LO;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_upd_s5     <= 1'b0;
      loop_int_q      <= {PK_TR_INT_W{1'b0}};
      loop_int_sat_s5 <= 1'b0;
      loop_inc_p_s5   <= {LOOP_WIDE_W{1'b0}};
    end else if (dp_restart) begin
      loop_upd_s5     <= 1'b0;
      loop_int_q      <= {PK_TR_INT_W{1'b0}};
      loop_int_sat_s5 <= 1'b0;
    end else begin
      loop_upd_s5 <= loop_upd_s4;
      if (loop_upd_s4) begin
        loop_int_sat_s5 <= loop_int_hi | loop_int_lo;
        loop_inc_p_s5   <= loop_inc_p_s4;
        if (loop_int_hi) begin
          loop_int_q <= LOOP_INT_HI[PK_TR_INT_W-1:0];
        end else if (loop_int_lo) begin
          loop_int_q <= LOOP_INT_LO[PK_TR_INT_W-1:0];
        end else begin
          loop_int_q <= loop_int_sum[PK_TR_INT_W-1:0];
        end
      end
    end
  end

  // STEP CORRECTION
  reg loop_upd_s6;
  reg signed [PK_TR_STEP_W-1:0] loop_step_s6;
  reg loop_sat_s6;
  wire signed [LOOP_SUM_W-1:0] loop_step_sum;
  wire loop_step_hi;
  wire loop_step_lo;

  assign loop_step_sum = {{(LOOP_SUM_W - PK_TR_INT_W) {loop_int_q[PK_TR_INT_W-1]}}, loop_int_q} +
      {loop_inc_p_s5[LOOP_WIDE_W-1], loop_inc_p_s5};
  assign loop_step_hi = loop_step_sum > LOOP_STEP_HI;
  assign loop_step_lo = loop_step_sum < LOOP_STEP_LO;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_upd_s6  <= 1'b0;
      loop_step_s6 <= {PK_TR_STEP_W{1'b0}};
      loop_sat_s6  <= 1'b0;
    end else if (dp_restart) begin
      loop_upd_s6  <= 1'b0;
      loop_step_s6 <= {PK_TR_STEP_W{1'b0}};
      loop_sat_s6  <= 1'b0;
    end else begin
      loop_upd_s6 <= loop_upd_s5;
      loop_sat_s6 <= loop_upd_s5 & (loop_int_sat_s5 | loop_step_hi | loop_step_lo);
      if (loop_upd_s5) begin
        if (loop_step_hi) begin
          loop_step_s6 <= LOOP_STEP_HI[PK_TR_STEP_W-1:0];
        end else if (loop_step_lo) begin
          loop_step_s6 <= LOOP_STEP_LO[PK_TR_STEP_W-1:0];
        end else begin
          loop_step_s6 <= loop_step_sum[PK_TR_STEP_W-1:0];
        end
      end
    end
  end

  // LANDING
  // The step lands a fixed time after dec_strobe, so the NCO round that sees it is fixed by the
  // basepoints alone. Rounds start 5 and 21 cycles after the dec_strobe of a symbol (plus 16 per
  // basepoint in between), and any landing from 7 to 21 cycles selects the second of these.
  reg [LOOP_HOLD-1:0] loop_land_q;
  reg signed [PK_TR_STEP_W-1:0] loop_delta_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_land_q  <= {LOOP_HOLD{1'b0}};
      loop_delta_q <= {PK_TR_STEP_W{1'b0}};
    end else if (dp_restart) begin
      loop_land_q  <= {LOOP_HOLD{1'b0}};
      loop_delta_q <= {PK_TR_STEP_W{1'b0}};
    end else begin
      loop_land_q <= {loop_land_q[LOOP_HOLD-2:0], loop_upd_s6};
      if (loop_land_q[LOOP_HOLD-1]) begin
        loop_delta_q <= loop_step_s6;
      end
    end
  end

  // NCO
  // nco_ofs_q is the basepoint of the next interpolant less that of the latest round.
  reg [PK_TR_PHASE_W-1:0] nco_mu_q;
  reg [PK_TR_ADV_W-1:0] nco_ofs_q;
  reg [PK_TR_ADV_W-1:0] nco_adv_q;  // advance of the next interpolant
  reg [NCO_AGE_W-1:0] nco_age_q;  // interpolants since the last slip, saturating
  reg nco_up_q;  // the last slip advanced by two
  wire nco_emit;
  wire nco_slip;
  wire [NCO_AGE_W-1:0] nco_age;
  wire nco_up;
  wire nco_guard;
  wire signed [NCO_SUM_W-1:0] nco_sum;
  wire nco_wrap_hi;
  wire nco_wrap_lo;
  reg [PK_TR_PHASE_W-1:0] nco_mu_next;
  reg [PK_TR_ADV_W-1:0] nco_adv_next;

  assign nco_emit = (tr_rnd_start & (nco_ofs_q == NCO_ADV_ONE)) | (nco_ofs_q == NCO_ADV_ZERO);
  assign nco_slip = nco_adv_q != NCO_ADV_ONE;
  assign nco_age = nco_slip ? {NCO_AGE_W{1'b0}} :
      (nco_age_q == NCO_AGE_FREE) ? NCO_AGE_FREE : nco_age_q + 1'b1;
  assign nco_up = nco_slip ? (nco_adv_q == NCO_ADV_TWO) : nco_up_q;
  assign nco_guard = nco_age != NCO_AGE_FREE;
  assign nco_sum = {2'b00, nco_mu_q} +
      {{(NCO_SUM_W - PK_TR_STEP_W) {loop_delta_q[PK_TR_STEP_W-1]}}, loop_delta_q};
  assign nco_wrap_hi = nco_sum[NCO_SUM_W-2];
  assign nco_wrap_lo = nco_sum[NCO_SUM_W-1];

  always @(*) begin
    nco_mu_next  = nco_sum[PK_TR_PHASE_W-1:0];
    nco_adv_next = NCO_ADV_ONE;
    if (nco_wrap_lo) begin
      if (nco_guard) begin
        nco_mu_next = {PK_TR_PHASE_W{1'b0}};
      end else begin
        nco_adv_next = NCO_ADV_ZERO;
      end
    end else if (nco_wrap_hi) begin
      if (nco_guard) begin
        nco_mu_next = {PK_TR_PHASE_W{1'b1}};
      end else begin
        nco_adv_next = NCO_ADV_TWO;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_mu_q  <= {PK_TR_PHASE_W{1'b0}};
      nco_ofs_q <= NCO_ADV_ONE;
      nco_adv_q <= NCO_ADV_ONE;
      nco_age_q <= NCO_AGE_FREE;
      nco_up_q  <= 1'b0;
    end else if (dp_restart) begin
      nco_mu_q  <= {cfg_mu0, {PK_TR_MU0_SH{1'b0}}};
      nco_ofs_q <= NCO_ADV_ONE;
      nco_adv_q <= NCO_ADV_ONE;
      nco_age_q <= NCO_AGE_FREE;
      nco_up_q  <= 1'b0;
    end else if (nco_emit) begin
      nco_mu_q  <= nco_mu_next;
      nco_ofs_q <= nco_adv_next;
      nco_adv_q <= nco_adv_next;
      nco_age_q <= nco_age;
      nco_up_q  <= nco_up;
    end else if (tr_rnd_start) begin
      nco_ofs_q <= nco_ofs_q - 1'b1;
    end
  end

  // OUTPUTS
  assign loop_emit = nco_emit;
  assign loop_emit_mu = nco_mu_q[PK_TR_PHASE_W-1-:PK_TR_MU_W];
  assign loop_adv = nco_adv_q;
  assign loop_emit_age = nco_age;
  assign loop_emit_up = nco_up;
  assign loop_integ = loop_int_q;
  assign loop_sat_evt = loop_sat_s6;

endmodule
