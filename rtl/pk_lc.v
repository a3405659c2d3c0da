// Line conditioner: AGC gain and baseline wander subtraction with their control loops.
module pk_lc (
    clk,
    rst_n,
    dp_restart,
    ec_valid,
    ec_resid,
    cfg_agc_target,
    cfg_agc_sh0,
    cfg_agc_sh1,
    cfg_agc_len0,
    cfg_agc_gain_wr,
    cfg_agc_gain,
    cfg_blw_en,
    cfg_blw_mu,
    cfg_blw_leak,
    seq_agc_enable,
    seq_agc_start,
    dfe_err_valid,
    dfe_err_loop,
    lc_valid,
    lc_sample,
    lc_agc_gain,
    lc_blw_est,
    lc_sat_evt
);

  `include "pk_defs.vh"
  `include "pk_regmap.vh"

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire dp_restart;
  input wire ec_valid;
  input wire [PK_RES_W-1:0] ec_resid;
  input wire [PK_AGC_TARGET_W-1:0] cfg_agc_target;
  input wire [PK_AGC_GEAR_SH_W-1:0] cfg_agc_sh0;
  input wire [PK_AGC_GEAR_SH_W-1:0] cfg_agc_sh1;
  input wire [PK_AGC_GEAR_LEN0_W-1:0] cfg_agc_len0;
  input wire cfg_agc_gain_wr;
  input wire [PK_AGC_GW-1:0] cfg_agc_gain;
  input wire cfg_blw_en;
  input wire [PK_BLW_MU_W-1:0] cfg_blw_mu;
  input wire [PK_BLW_LEAK_W-1:0] cfg_blw_leak;
  input wire seq_agc_enable;
  input wire seq_agc_start;
  input wire dfe_err_valid;
  input wire [PK_LOOP_W-1:0] dfe_err_loop;
  output wire lc_valid;
  output wire [PK_SMP_W-1:0] lc_sample;
  output wire [PK_AGC_GW-1:0] lc_agc_gain;
  output wire [PK_BLW_W-1:0] lc_blw_est;
  output wire lc_sat_evt;

  // WIDTHS AND SHIFTS
  localparam integer LC_PROD_W = PK_RES_W + PK_AGC_GW + 1;  // signed residual times unsigned gain
  localparam integer LC_MUL_SH = PK_RES_F + PK_AGC_GF - PK_SMP_F;
  localparam integer LC_DIFF_W = LC_PROD_W - LC_MUL_SH;
  localparam integer LC_BLW_SH = PK_BLW_F - PK_SMP_F;
  localparam integer LC_BLW_OFFSET_W = PK_BLW_W - LC_BLW_SH + 1;  // -rnd(w, 8)
  localparam integer LC_BIAS_W = LC_BLW_OFFSET_W + LC_MUL_SH;
  localparam integer LC_ACC_F = PK_AGC_ACC_W - PK_AGC_GW;  // integrator bits below the gain
  localparam integer LC_PWR_SH = 8;  // |u| F10 to the detector F18
  localparam integer LC_PWR_DELTA_W = PK_AGC_PWR_W + 1;
  localparam integer LC_AGC_STEP_W = PK_AGC_ACC_W + 1;
  localparam integer LC_AGC_SUM_W = PK_AGC_ACC_W + 2;
  localparam integer LC_COUNT_W = 20;  // LEN0 is in units of 16 samples
  localparam integer LC_BLW_STEP_W = PK_LOOP_W + 2;  // 4 * e
  localparam integer LC_BLW_SUM_W = LC_BLW_STEP_W + 1;

  localparam [PK_SMP_W-1:0] LC_SMP_MAX = {1'b0, {(PK_SMP_W - 1) {1'b1}}};
  localparam [PK_SMP_W-1:0] LC_SMP_MIN = {1'b1, {(PK_SMP_W - 1) {1'b0}}};
  localparam [PK_BLW_W-1:0] LC_BLW_MAX = {1'b0, {(PK_BLW_W - 1) {1'b1}}};
  localparam [PK_BLW_W-1:0] LC_BLW_MIN = {1'b1, {(PK_BLW_W - 1) {1'b0}}};
  localparam [PK_AGC_ACC_W-1:0] LC_ACC_MAX = {PK_AGC_ACC_W{1'b1}};
  localparam [LC_COUNT_W-1:0] LC_COUNT_MAX = {LC_COUNT_W{1'b1}};
  localparam signed [PK_BLW_W:0] LC_BLW_HALF = {
    {(PK_BLW_W - LC_BLW_SH + 1) {1'b0}}, 1'b1, {(LC_BLW_SH - 1) {1'b0}}
  };

  // MULTIPLY STAGE
  reg lc_valid_s1;
  reg lc_keep_s1;  // integrator update not overridden by a gain write
  reg signed [LC_PROD_W-1:0] lc_prod_s1;

  // ROUND AND SUBTRACT STAGE
  reg lc_valid_s2;
  reg lc_keep_s2;
  reg signed [LC_DIFF_W-1:0] lc_diff_s2;

  // SATURATE STAGE
  reg lc_valid_s3;
  reg lc_keep_s3;
  reg lc_clip_s3;
  reg [PK_SMP_W-1:0] lc_sample_s3;

  // POWER DETECTOR AND GAIN INTEGRATOR
  reg lc_valid_s4;
  reg lc_keep_s4;
  reg lc_clip_s4;
  reg [PK_SMP_W-1:0] lc_abs_s4;
  reg lc_valid_s5;
  reg lc_keep_s5;
  reg lc_clip_s5;
  reg signed [LC_PWR_DELTA_W-1:0] lc_pwr_delta_s5;
  reg lc_valid_s6;
  reg lc_keep_s6;
  reg lc_clip_s6;
  reg lc_valid_s7;
  reg lc_keep_s7;
  reg lc_clip_s7;
  reg signed [LC_AGC_STEP_W-1:0] lc_agc_step_s7;
  reg [PK_AGC_PWR_W-1:0] lc_agc_pwr_q;
  reg [PK_AGC_ACC_W-1:0] lc_agc_acc_q;
  reg [LC_COUNT_W-1:0] lc_agc_count_q;

  // BASELINE WANDER
  reg lc_blw_update_s1;
  reg signed [LC_BLW_STEP_W-1:0] lc_blw_step_s1;
  reg signed [PK_BLW_W-1:0] lc_blw_leak_s1;
  reg signed [PK_BLW_W-1:0] lc_blw_q;
  reg signed [LC_BLW_OFFSET_W-1:0] lc_blw_offset_q;

  reg lc_sat_evt_q;

  wire signed [LC_PROD_W-1:0] lc_resid_wide;
  wire signed [LC_PROD_W-1:0] lc_gain_wide;
  wire signed [LC_PROD_W-1:0] lc_prod;
  wire signed [LC_PROD_W-1:0] lc_bias;
  // Bits below the rounding point and the sign of the detector sum (never set) are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [LC_PROD_W-1:0] lc_sum;
  wire signed [LC_PWR_DELTA_W-1:0] lc_pwr_next;
  wire signed [PK_BLW_W:0] lc_blw_offset_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LC_DIFF_W-PK_SMP_W:0] lc_diff_top;
  wire lc_clip;
  wire [PK_SMP_W-1:0] lc_sample_next;
  wire [PK_SMP_W-1:0] lc_abs;
  wire signed [LC_PWR_DELTA_W-1:0] lc_abs_wide;
  wire signed [LC_PWR_DELTA_W-1:0] lc_pwr_wide;
  wire signed [LC_PWR_DELTA_W-1:0] lc_pwr_delta;
  wire signed [LC_AGC_STEP_W-1:0] lc_target_wide;
  wire [4:0] lc_agc_shift;
  wire signed [LC_AGC_STEP_W-1:0] lc_agc_step;
  wire signed [LC_AGC_SUM_W-1:0] lc_acc_wide;
  wire signed [LC_AGC_SUM_W-1:0] lc_agc_sum;
  wire lc_agc_clip;
  wire [PK_AGC_ACC_W-1:0] lc_agc_next;
  wire lc_agc_update;
  wire lc_sample_sat;
  wire signed [LC_BLW_STEP_W-1:0] lc_blw_err_scaled;
  wire signed [LC_BLW_SUM_W-1:0] lc_blw_sum;
  wire [LC_BLW_SUM_W-PK_BLW_W:0] lc_blw_top;
  wire lc_blw_clip;
  wire [PK_BLW_W-1:0] lc_blw_next;
  wire lc_blw_update;
  wire signed [PK_BLW_W:0] lc_blw_inverse;

  assign lc_agc_gain = lc_agc_acc_q[PK_AGC_ACC_W-1:LC_ACC_F];

  // MULTIPLY
  assign lc_resid_wide = {{(LC_PROD_W - PK_RES_W) {ec_resid[PK_RES_W-1]}}, ec_resid};
  assign lc_gain_wide = {{(LC_PROD_W - PK_AGC_GW) {1'b0}}, lc_agc_gain};
  assign lc_prod = lc_resid_wide * lc_gain_wide;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_valid_s1 <= 1'b0;
      lc_keep_s1  <= 1'b0;
    end else begin
      lc_valid_s1 <= ec_valid & ~dp_restart;
      lc_keep_s1  <= ~cfg_agc_gain_wr;
    end
  end

  always @(posedge clk) begin
    if (ec_valid) begin
      lc_prod_s1 <= lc_prod;
    end
  end

  // ROUND AND SUBTRACT
  // The rounding constant of rnd(r * G, 12) and the estimate -rnd(w, 8), moved up by 12 bits, form
  // one addend, so this stage holds a single add and the shift is exact.
  assign lc_bias = {
    {(LC_PROD_W - LC_BIAS_W) {lc_blw_offset_q[LC_BLW_OFFSET_W-1]}},
    lc_blw_offset_q,
    1'b1,
    {(LC_MUL_SH - 1) {1'b0}}
  };
  assign lc_sum = lc_prod_s1 + lc_bias;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_valid_s2 <= 1'b0;
      lc_keep_s2  <= 1'b0;
    end else begin
      lc_valid_s2 <= lc_valid_s1 & ~dp_restart;
      lc_keep_s2  <= lc_keep_s1 & ~cfg_agc_gain_wr;
    end
  end

  always @(posedge clk) begin
    if (lc_valid_s1) begin
      lc_diff_s2 <= lc_sum[LC_PROD_W-1:LC_MUL_SH];
    end
  end

  // SATURATE
  assign lc_diff_top = lc_diff_s2[LC_DIFF_W-1:PK_SMP_W-1];
  assign lc_clip = ~((&lc_diff_top) | ~(|lc_diff_top));
  assign lc_sample_next = !lc_clip ? lc_diff_s2[PK_SMP_W-1:0] :
      lc_diff_s2[LC_DIFF_W-1] ? LC_SMP_MIN : LC_SMP_MAX;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_valid_s3 <= 1'b0;
      lc_keep_s3  <= 1'b0;
      lc_clip_s3  <= 1'b0;
    end else begin
      lc_valid_s3 <= lc_valid_s2 & ~dp_restart;
      lc_keep_s3  <= lc_keep_s2 & ~cfg_agc_gain_wr;
      lc_clip_s3  <= lc_valid_s2 & lc_clip;
    end
  end

  always @(posedge clk) begin
    if (lc_valid_s2) begin
      lc_sample_s3 <= lc_sample_next;
    end
  end

  assign lc_valid = lc_valid_s3;
  assign lc_sample = lc_sample_s3;

  // POWER DETECTOR
  assign lc_abs = lc_sample_s3[PK_SMP_W-1] ? (~lc_sample_s3 + 1'b1) : lc_sample_s3;
  assign lc_abs_wide = {1'b0, lc_abs_s4, {LC_PWR_SH{1'b0}}};
  assign lc_pwr_wide = {1'b0, lc_agc_pwr_q};
  assign lc_pwr_delta = lc_abs_wide - lc_pwr_wide;
  assign lc_pwr_next = lc_pwr_wide + (lc_pwr_delta_s5 >>> PK_AGC_PWR_SH);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_valid_s4  <= 1'b0;
      lc_keep_s4   <= 1'b0;
      lc_clip_s4   <= 1'b0;
      lc_valid_s5  <= 1'b0;
      lc_keep_s5   <= 1'b0;
      lc_clip_s5   <= 1'b0;
      lc_valid_s6  <= 1'b0;
      lc_keep_s6   <= 1'b0;
      lc_clip_s6   <= 1'b0;
      lc_agc_pwr_q <= {PK_AGC_PWR_W{1'b0}};
    end else begin
      lc_valid_s4 <= lc_valid_s3 & ~dp_restart;
      lc_keep_s4  <= lc_keep_s3 & ~cfg_agc_gain_wr;
      lc_clip_s4  <= lc_clip_s3;
      lc_valid_s5 <= lc_valid_s4 & ~dp_restart;
      lc_keep_s5  <= lc_keep_s4 & ~cfg_agc_gain_wr;
      lc_clip_s5  <= lc_clip_s4;
      lc_valid_s6 <= lc_valid_s5 & ~dp_restart;
      lc_keep_s6  <= lc_keep_s5 & ~cfg_agc_gain_wr;
      lc_clip_s6  <= lc_clip_s5;
      if (dp_restart) begin
        lc_agc_pwr_q <= {PK_AGC_PWR_W{1'b0}};
      end else if (lc_valid_s5) begin
        lc_agc_pwr_q <= lc_pwr_next[PK_AGC_PWR_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (lc_valid_s3) begin
      lc_abs_s4 <= lc_abs;
    end
    if (lc_valid_s4) begin
      lc_pwr_delta_s5 <= lc_pwr_delta;
    end
  end

  // GEAR AND INTEGRATOR STEP
  assign lc_agc_shift = (lc_agc_count_q < {cfg_agc_len0, 4'b0000}) ? cfg_agc_sh0 : cfg_agc_sh1;
  assign lc_target_wide = {1'b0, cfg_agc_target, {LC_PWR_SH{1'b0}}};
  assign lc_agc_step = (lc_target_wide - lc_pwr_wide) >>> lc_agc_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_valid_s7    <= 1'b0;
      lc_keep_s7     <= 1'b0;
      lc_clip_s7     <= 1'b0;
      lc_agc_count_q <= {LC_COUNT_W{1'b0}};
    end else begin
      lc_valid_s7 <= lc_valid_s6 & ~dp_restart;
      lc_keep_s7  <= lc_keep_s6 & ~cfg_agc_gain_wr;
      lc_clip_s7  <= lc_clip_s6;
      if (dp_restart || seq_agc_start) begin
        lc_agc_count_q <= {LC_COUNT_W{1'b0}};
      end else if (lc_valid_s6 && lc_agc_count_q != LC_COUNT_MAX) begin
        lc_agc_count_q <= lc_agc_count_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (lc_valid_s6) begin
      lc_agc_step_s7 <= lc_agc_step;
    end
  end

  // GAIN INTEGRATOR
  // A gain write replaces the integrator and cancels the pending updates of every sample that
  // entered the multiplier before it, so the written gain is exactly the one the next sample sees.
  assign lc_acc_wide = {2'b00, lc_agc_acc_q};
  assign lc_agc_sum = lc_acc_wide + lc_agc_step_s7;
  assign lc_agc_clip = lc_agc_sum[LC_AGC_SUM_W-1] | lc_agc_sum[LC_AGC_SUM_W-2];
  assign lc_agc_next = lc_agc_sum[LC_AGC_SUM_W-1] ? {PK_AGC_ACC_W{1'b0}} :
      lc_agc_sum[LC_AGC_SUM_W-2] ? LC_ACC_MAX : lc_agc_sum[PK_AGC_ACC_W-1:0];
  assign lc_agc_update = lc_valid_s7 & lc_keep_s7 & seq_agc_enable & ~cfg_agc_gain_wr & ~dp_restart;
  assign lc_sample_sat = lc_valid_s7 & ~dp_restart & (lc_clip_s7 | (lc_agc_update & lc_agc_clip));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_agc_acc_q <= {PK_AGC_GAIN_RESET, {LC_ACC_F{1'b0}}};
    end else if (cfg_agc_gain_wr) begin
      lc_agc_acc_q <= {cfg_agc_gain, {LC_ACC_F{1'b0}}};
    end else if (lc_agc_update) begin
      lc_agc_acc_q <= lc_agc_next;
    end
  end

  // BLW STEP AND LEAK
  assign lc_blw_err_scaled = {dfe_err_loop, 2'b00};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_blw_update_s1 <= 1'b0;
    end else begin
      lc_blw_update_s1 <= dfe_err_valid & cfg_blw_en & ~dp_restart;
    end
  end

  always @(posedge clk) begin
    if (dfe_err_valid) begin
      lc_blw_step_s1 <= lc_blw_err_scaled >>> cfg_blw_mu;
      if (cfg_blw_leak == 5'd0) begin
        lc_blw_leak_s1 <= {PK_BLW_W{1'b0}};
      end else begin
        lc_blw_leak_s1 <= lc_blw_q >>> cfg_blw_leak;
      end
    end
  end

  // BLW UPDATE
  assign lc_blw_sum = {{(LC_BLW_SUM_W - PK_BLW_W) {lc_blw_q[PK_BLW_W-1]}}, lc_blw_q} +
      {{(LC_BLW_SUM_W - LC_BLW_STEP_W) {lc_blw_step_s1[LC_BLW_STEP_W-1]}}, lc_blw_step_s1} -
      {{(LC_BLW_SUM_W - PK_BLW_W) {lc_blw_leak_s1[PK_BLW_W-1]}}, lc_blw_leak_s1};
  assign lc_blw_top = lc_blw_sum[LC_BLW_SUM_W-1:PK_BLW_W-1];
  assign lc_blw_clip = ~((&lc_blw_top) | ~(|lc_blw_top));
  assign lc_blw_next = !lc_blw_clip ? lc_blw_sum[PK_BLW_W-1:0] :
      lc_blw_sum[LC_BLW_SUM_W-1] ? LC_BLW_MIN : LC_BLW_MAX;
  assign lc_blw_update = lc_blw_update_s1 & ~dp_restart;

  // -rnd(w, 8) is floor((~w + 128) / 2^8), one add ahead of the subtract stage
  assign lc_blw_inverse = {~lc_blw_q[PK_BLW_W-1], ~lc_blw_q};
  assign lc_blw_offset_sum = lc_blw_inverse + LC_BLW_HALF;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_blw_q        <= {PK_BLW_W{1'b0}};
      lc_blw_offset_q <= {LC_BLW_OFFSET_W{1'b0}};
    end else if (dp_restart) begin
      lc_blw_q        <= {PK_BLW_W{1'b0}};
      lc_blw_offset_q <= {LC_BLW_OFFSET_W{1'b0}};
    end else begin
      if (lc_blw_update) begin
        lc_blw_q <= lc_blw_next;
      end
      lc_blw_offset_q <= lc_blw_offset_sum[PK_BLW_W:LC_BLW_SH];
    end
  end

  assign lc_blw_est = lc_blw_q;

  // SATURATION EVENT
  // One pulse covers u and A_agc of a sample, so the counter moves once per sample.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_sat_evt_q <= 1'b0;
    end else begin
      lc_sat_evt_q <= lc_sample_sat | (lc_blw_update & lc_blw_clip);
    end
  end

  assign lc_sat_evt = lc_sat_evt_q;

endmodule
