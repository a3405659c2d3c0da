// Cubic Lagrange interpolator with Farrow coefficients, newest sample added last.
module pk_tr_farrow (
    clk,
    rst_n,
    dp_restart,
    tr_rnd_start,
    tr_rnd_cnt,
    lc_sample,
    job_valid,
    job_mu,
    job_num,
    job_slip,
    job_onesided,
    far_valid,
    far_value,
    far_num,
    far_slip,
    far_sat
);

  `include "pk_defs.vh"

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire dp_restart;
  input wire tr_rnd_start;
  input wire [PK_TR_RND_W-1:0] tr_rnd_cnt;
  input wire [PK_SMP_W-1:0] lc_sample;
  input wire job_valid;
  input wire [PK_TR_MU_W-1:0] job_mu;
  input wire [PK_NUM_W-1:0] job_num;
  input wire job_slip;
  input wire job_onesided;  // form of the job, one cycle after job_valid
  output reg far_valid;
  output reg [PK_SMP_W-1:0] far_value;
  output reg [PK_NUM_W-1:0] far_num;
  output reg far_slip;
  output reg far_sat;

  // LOCAL SIZES
  localparam integer CW = PK_TR_COEF_W;
  localparam integer FAR_MS_W = PK_TR_MU_W + 1;  // fraction as a signed operand
  localparam integer FAR_SQ_W = 2 * FAR_MS_W;
  localparam integer FAR_CM_W = CW + FAR_MS_W;
  localparam integer FAR_E_W = CW;  // mu (mu - 1) (mu + 4) stays above -1.13
  localparam integer FAR_K_W = 14;  // 1/6 constant as a signed operand
  localparam integer FAR_EK_W = PK_TR_COEF_F + CW;
  localparam integer FAR_PROD_W = CW + PK_SMP_W;  // S33F25
  localparam integer FAR_ACC_W = FAR_PROD_W + 2;
  localparam integer FAR_OUT_W = FAR_ACC_W - PK_TR_COEF_F;
  localparam integer FAR_JOB_W = 4 * CW + PK_NUM_W + 1;
  localparam integer FAR_FQ_W = FAR_ACC_W + CW + PK_NUM_W + 1;
  localparam integer FAR_ONE = 1 << PK_TR_COEF_F;
  localparam integer FAR_HALF_OUT = 1 << (PK_TR_COEF_F - 1);
  localparam integer FAR_MU_TO_COEF = PK_TR_COEF_F - PK_TR_MU_W;
  localparam integer FAR_SQ_SH = 2 * PK_TR_MU_W - PK_TR_COEF_F;
  localparam integer FAR_CM_SH = PK_TR_MU_W;
  localparam integer FAR_K_SH = PK_TR_COEF_F;
  localparam [FAR_K_W-1:0] FAR_SIXTH = PK_TR_SIXTH[FAR_K_W-1:0];
  localparam signed [CW-1:0] FAR_ONE_C = FAR_ONE[CW-1:0];
  localparam integer FAR_SQ_HALF = 1 << (FAR_SQ_SH - 1);
  localparam integer FAR_CM_HALF = 1 << (FAR_CM_SH - 1);
  localparam integer FAR_EK_HALF = 1 << (FAR_K_SH - 1);
  localparam signed [FAR_SQ_W-1:0] FAR_SQ_RND = FAR_SQ_HALF[FAR_SQ_W-1:0];
  localparam signed [FAR_CM_W-1:0] FAR_CM_RND = FAR_CM_HALF[FAR_CM_W-1:0];
  localparam signed [FAR_EK_W-1:0] FAR_EK_RND = FAR_EK_HALF[FAR_EK_W-1:0];
  localparam signed [FAR_ACC_W-1:0] FAR_OUT_RND = {{(FAR_ACC_W - 32) {1'b0}}, FAR_HALF_OUT[31:0]};
  localparam signed [CW-1:0] FAR_C_ONE = 1;
  localparam [PK_TR_RND_W-1:0] FAR_CYC_LATE = 1;  // final product of the last job of a round
  localparam [PK_TR_RND_W-1:0] FAR_CYC_PART0 = 8;  // partial sums, first and second job
  localparam [PK_TR_RND_W-1:0] FAR_CYC_PART1 = 9;
  localparam [PK_TR_RND_W-1:0] FAR_CYC_SHIFT = 12;  // jobs of the next round move up
  localparam [1:0] FAR_CNT_TWO = 2'd2;

  // SAMPLE HISTORY
  reg [PK_SMP_W-1:0] far_hist0_q;  // x of the latest round
  reg [PK_SMP_W-1:0] far_hist1_q;
  reg [PK_SMP_W-1:0] far_hist2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_hist0_q <= {PK_SMP_W{1'b0}};
      far_hist1_q <= {PK_SMP_W{1'b0}};
      far_hist2_q <= {PK_SMP_W{1'b0}};
    end else if (dp_restart) begin
      far_hist0_q <= {PK_SMP_W{1'b0}};
      far_hist1_q <= {PK_SMP_W{1'b0}};
      far_hist2_q <= {PK_SMP_W{1'b0}};
    end else if (tr_rnd_start) begin
      far_hist0_q <= lc_sample;
      far_hist1_q <= far_hist0_q;
      far_hist2_q <= far_hist1_q;
    end
  end

  // COEFFICIENT PIPELINE
  // mu (mu - 1)
  reg coef_v_s1;
  reg signed [CW-1:0] coef_a_s1;
  reg [PK_TR_MU_W-1:0] coef_mu_s1;
  reg [PK_NUM_W-1:0] coef_num_s1;
  reg coef_slip_s1;
  wire signed [FAR_MS_W-1:0] coef_mu_s0;
  wire signed [FAR_MS_W-1:0] coef_mu_m1_s0;  // mu - 1, that is M - 4096
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [FAR_SQ_W-1:0] coef_sq_s0;  // rounding drops the low bits
  /* verilator lint_on UNUSEDSIGNAL */

  assign coef_mu_s0 = {1'b0, job_mu};
  assign coef_mu_m1_s0 = {1'b1, job_mu};
  assign coef_sq_s0 = coef_mu_s0 * coef_mu_m1_s0 + FAR_SQ_RND;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_v_s1    <= 1'b0;
      coef_a_s1    <= {CW{1'b0}};
      coef_mu_s1   <= {PK_TR_MU_W{1'b0}};
      coef_num_s1  <= {PK_NUM_W{1'b0}};
      coef_slip_s1 <= 1'b0;
    end else if (dp_restart) begin
      coef_v_s1 <= 1'b0;
    end else begin
      coef_v_s1 <= job_valid;
      if (job_valid) begin
        coef_a_s1    <= coef_sq_s0[FAR_SQ_SH+:CW];
        coef_mu_s1   <= job_mu;
        coef_num_s1  <= job_num;
        coef_slip_s1 <= job_slip;
      end
    end
  end

  // mu^2 (mu - 1), and the form
  reg coef_v_s2;
  reg signed [CW-1:0] coef_a_s2;
  reg signed [CW-1:0] coef_c_s2;
  reg [PK_TR_MU_W-1:0] coef_mu_s2;
  reg [PK_NUM_W-1:0] coef_num_s2;
  reg coef_slip_s2;
  reg coef_one_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [FAR_CM_W-1:0] coef_cm_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign coef_cm_s1 = coef_a_s1 * $signed({1'b0, coef_mu_s1}) + FAR_CM_RND;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_v_s2    <= 1'b0;
      coef_a_s2    <= {CW{1'b0}};
      coef_c_s2    <= {CW{1'b0}};
      coef_mu_s2   <= {PK_TR_MU_W{1'b0}};
      coef_num_s2  <= {PK_NUM_W{1'b0}};
      coef_slip_s2 <= 1'b0;
      coef_one_s2  <= 1'b0;
    end else if (dp_restart) begin
      coef_v_s2 <= 1'b0;
    end else begin
      coef_v_s2 <= coef_v_s1;
      if (coef_v_s1) begin
        coef_a_s2    <= coef_a_s1;
        coef_c_s2    <= coef_cm_s1[FAR_CM_SH+:CW];
        coef_mu_s2   <= coef_mu_s1;
        coef_num_s2  <= coef_num_s1;
        coef_slip_s2 <= coef_slip_s1;
        coef_one_s2  <= job_onesided;
      end
    end
  end

  // CUBIC TERMS
  reg coef_v_s3;
  reg signed [FAR_E_W-1:0] coef_e2_s3;  // mu (mu - 1) (mu + 1)
  reg signed [FAR_E_W-1:0] coef_e1_s3;  // mu^2 (mu - 1) + 4 mu (mu - 1)
  reg signed [CW-1:0] coef_ra_s3;  // rnd(A, 1)
  reg signed [CW-1:0] coef_rc_s3;  // rnd(C, 1)
  reg signed [CW-1:0] coef_a_s3;
  reg [PK_TR_MU_W-1:0] coef_mu_s3;
  reg [PK_NUM_W-1:0] coef_num_s3;
  reg coef_slip_s3;
  reg coef_one_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_v_s3    <= 1'b0;
      coef_e2_s3   <= {FAR_E_W{1'b0}};
      coef_e1_s3   <= {FAR_E_W{1'b0}};
      coef_ra_s3   <= {CW{1'b0}};
      coef_rc_s3   <= {CW{1'b0}};
      coef_a_s3    <= {CW{1'b0}};
      coef_mu_s3   <= {PK_TR_MU_W{1'b0}};
      coef_num_s3  <= {PK_NUM_W{1'b0}};
      coef_slip_s3 <= 1'b0;
      coef_one_s3  <= 1'b0;
    end else if (dp_restart) begin
      coef_v_s3 <= 1'b0;
    end else begin
      coef_v_s3 <= coef_v_s2;
      if (coef_v_s2) begin
        coef_e2_s3   <= coef_c_s2 + coef_a_s2;
        coef_e1_s3   <= coef_c_s2 + (coef_a_s2 <<< 2);
        coef_ra_s3   <= (coef_a_s2 + FAR_C_ONE) >>> 1;
        coef_rc_s3   <= (coef_c_s2 + FAR_C_ONE) >>> 1;
        coef_a_s3    <= coef_a_s2;
        coef_mu_s3   <= coef_mu_s2;
        coef_num_s3  <= coef_num_s2;
        coef_slip_s3 <= coef_slip_s2;
        coef_one_s3  <= coef_one_s2;
      end
    end
  end

  // DIVISION BY SIX
  reg coef_v_s4;
  reg signed [CW-1:0] coef_f2_s4;
  reg signed [CW-1:0] coef_g1_s4;
  reg signed [CW-1:0] coef_ra_s4;
  reg signed [CW-1:0] coef_rc_s4;
  reg signed [CW-1:0] coef_a_s4;
  reg [PK_TR_MU_W-1:0] coef_mu_s4;
  reg [PK_NUM_W-1:0] coef_num_s4;
  reg coef_slip_s4;
  reg coef_one_s4;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [FAR_EK_W-1:0] coef_f2k_s3;
  wire signed [FAR_EK_W-1:0] coef_g1k_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  assign coef_f2k_s3 = coef_e2_s3 * $signed(FAR_SIXTH) + FAR_EK_RND;
  assign coef_g1k_s3 = coef_e1_s3 * $signed(FAR_SIXTH) + FAR_EK_RND;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_v_s4    <= 1'b0;
      coef_f2_s4   <= {CW{1'b0}};
      coef_g1_s4   <= {CW{1'b0}};
      coef_ra_s4   <= {CW{1'b0}};
      coef_rc_s4   <= {CW{1'b0}};
      coef_a_s4    <= {CW{1'b0}};
      coef_mu_s4   <= {PK_TR_MU_W{1'b0}};
      coef_num_s4  <= {PK_NUM_W{1'b0}};
      coef_slip_s4 <= 1'b0;
      coef_one_s4  <= 1'b0;
    end else if (dp_restart) begin
      coef_v_s4 <= 1'b0;
    end else begin
      coef_v_s4 <= coef_v_s3;
      if (coef_v_s3) begin
        coef_f2_s4   <= coef_f2k_s3[FAR_K_SH+:CW];
        coef_g1_s4   <= coef_g1k_s3[FAR_K_SH+:CW];
        coef_ra_s4   <= coef_ra_s3;
        coef_rc_s4   <= coef_rc_s3;
        coef_a_s4    <= coef_a_s3;
        coef_mu_s4   <= coef_mu_s3;
        coef_num_s4  <= coef_num_s3;
        coef_slip_s4 <= coef_slip_s3;
        coef_one_s4  <= coef_one_s3;
      end
    end
  end

  // FORM SELECT
  // Usual form: h0, h2 (kept in coef_hx) and h3. One-sided form: h0, h1 (in coef_hx) and h3.
  reg coef_v_s5;
  reg signed [CW-1:0] coef_h0_s5;
  reg signed [CW-1:0] coef_hx_s5;
  reg signed [CW-1:0] coef_h3_s5;
  reg [PK_NUM_W-1:0] coef_num_s5;
  reg coef_slip_s5;
  reg coef_one_s5;
  wire signed [CW-1:0] coef_mu_c_s4;

  assign coef_mu_c_s4 = {2'b00, coef_mu_s4, {FAR_MU_TO_COEF{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_v_s5    <= 1'b0;
      coef_h0_s5   <= {CW{1'b0}};
      coef_hx_s5   <= {CW{1'b0}};
      coef_h3_s5   <= {CW{1'b0}};
      coef_num_s5  <= {PK_NUM_W{1'b0}};
      coef_slip_s5 <= 1'b0;
      coef_one_s5  <= 1'b0;
    end else if (dp_restart) begin
      coef_v_s5 <= 1'b0;
    end else begin
      coef_v_s5 <= coef_v_s4;
      if (coef_v_s4) begin
        coef_num_s5  <= coef_num_s4;
        coef_slip_s5 <= coef_slip_s4;
        coef_one_s5  <= coef_one_s4;
        if (coef_one_s4) begin
          coef_h0_s5 <= -coef_f2_s4;
          coef_hx_s5 <= coef_rc_s4 + coef_a_s4;
          coef_h3_s5 <= coef_g1_s4 + coef_mu_c_s4;
        end else begin
          coef_h0_s5 <= coef_ra_s4 - coef_f2_s4;
          coef_hx_s5 <= coef_mu_c_s4 - coef_rc_s4;
          coef_h3_s5 <= coef_f2_s4;
        end
      end
    end
  end

  // REMAINING COEFFICIENT
  reg coef_v_s6;
  reg [FAR_JOB_W-1:0] coef_job_s6;  // h0, h1, h2, h3, number, slip
  reg coef_one_s6;
  wire signed [CW-1:0] coef_rest_s5;

  assign coef_rest_s5 = FAR_ONE_C - coef_h0_s5 - coef_hx_s5 - coef_h3_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_v_s6   <= 1'b0;
      coef_job_s6 <= {FAR_JOB_W{1'b0}};
      coef_one_s6 <= 1'b0;
    end else if (dp_restart) begin
      coef_v_s6 <= 1'b0;
    end else begin
      coef_v_s6 <= coef_v_s5;
      if (coef_v_s5) begin
        coef_one_s6 <= coef_one_s5;
        if (coef_one_s5) begin
          coef_job_s6 <= {
            coef_h0_s5, coef_hx_s5, coef_rest_s5, coef_h3_s5, coef_num_s5, coef_slip_s5
          };
        end else begin
          coef_job_s6 <= {
            coef_h0_s5, coef_rest_s5, coef_hx_s5, coef_h3_s5, coef_num_s5, coef_slip_s5
          };
        end
      end
    end
  end

  // JOB QUEUES
  // Queue 1 holds the jobs whose newest sample comes with the next round, queue 2 those of the
  // round after. One-sided jobs join queue 1 and usual jobs queue 2 in their own round. Slips are
  // at least 64 interpolants apart, so no round has more than two jobs.
  reg [FAR_JOB_W-1:0] far_q1_q[0:1];
  reg [FAR_JOB_W-1:0] far_q2_q[0:1];
  reg [1:0] far_q1_cnt_q;
  reg [1:0] far_q2_cnt_q;
  wire far_shift;
  wire far_part0;
  wire far_part1;

  assign far_shift = tr_rnd_cnt == FAR_CYC_SHIFT;
  assign far_part0 = (tr_rnd_cnt == FAR_CYC_PART0) && (far_q1_cnt_q != 2'd0);
  assign far_part1 = (tr_rnd_cnt == FAR_CYC_PART1) && (far_q1_cnt_q == FAR_CNT_TWO);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_q1_cnt_q <= 2'd0;
      far_q2_cnt_q <= 2'd0;
    end else if (dp_restart) begin
      far_q1_cnt_q <= 2'd0;
      far_q2_cnt_q <= 2'd0;
    end else if (far_shift) begin
      far_q1_cnt_q <= far_q2_cnt_q;
      far_q2_cnt_q <= 2'd0;
    end else if (coef_v_s6) begin
      if (coef_one_s6) begin
        far_q1_cnt_q <= far_q1_cnt_q + 1'b1;
      end else begin
        far_q2_cnt_q <= far_q2_cnt_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (far_shift) begin
      far_q1_q[0] <= far_q2_q[0];
      far_q1_q[1] <= far_q2_q[1];
    end else if (coef_v_s6) begin
      if (coef_one_s6) begin
        far_q1_q[far_q1_cnt_q[0]] <= coef_job_s6;
      end else begin
        far_q2_q[far_q2_cnt_q[0]] <= coef_job_s6;
      end
    end
  end

  // PARTIAL SUMS, three oldest samples
  reg part_v_s1;
  reg part_lane_s1;
  reg signed [FAR_PROD_W-1:0] part_p0_s1;
  reg signed [FAR_PROD_W-1:0] part_p1_s1;
  reg signed [FAR_PROD_W-1:0] part_p2_s1;
  reg [CW+PK_NUM_W:0] part_tail_s1;  // h3, number, slip
  wire [FAR_JOB_W-1:0] part_job_s0;
  wire signed [CW-1:0] part_h0_s0;
  wire signed [CW-1:0] part_h1_s0;
  wire signed [CW-1:0] part_h2_s0;

  assign part_job_s0 = far_part1 ? far_q1_q[1] : far_q1_q[0];
  assign part_h0_s0  = part_job_s0[FAR_JOB_W-1-:CW];
  assign part_h1_s0  = part_job_s0[FAR_JOB_W-1-CW-:CW];
  assign part_h2_s0  = part_job_s0[FAR_JOB_W-1-2*CW-:CW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_v_s1    <= 1'b0;
      part_lane_s1 <= 1'b0;
      part_p0_s1   <= {FAR_PROD_W{1'b0}};
      part_p1_s1   <= {FAR_PROD_W{1'b0}};
      part_p2_s1   <= {FAR_PROD_W{1'b0}};
      part_tail_s1 <= {(CW + PK_NUM_W + 1) {1'b0}};
    end else if (dp_restart) begin
      part_v_s1 <= 1'b0;
    end else begin
      part_v_s1 <= far_part0 | far_part1;
      if (far_part0 || far_part1) begin
        part_lane_s1 <= far_part1;
        part_p0_s1   <= part_h0_s0 * $signed(far_hist2_q);
        part_p1_s1   <= part_h1_s0 * $signed(far_hist1_q);
        part_p2_s1   <= part_h2_s0 * $signed(far_hist0_q);
        part_tail_s1 <= part_job_s0[CW+PK_NUM_W:0];
      end
    end
  end

  reg part_v_s2;
  reg part_lane_s2;
  reg signed [FAR_ACC_W-1:0] part_sa_s2;
  reg signed [FAR_ACC_W-1:0] part_sb_s2;
  reg [CW+PK_NUM_W:0] part_tail_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_v_s2    <= 1'b0;
      part_lane_s2 <= 1'b0;
      part_sa_s2   <= {FAR_ACC_W{1'b0}};
      part_sb_s2   <= {FAR_ACC_W{1'b0}};
      part_tail_s2 <= {(CW + PK_NUM_W + 1) {1'b0}};
    end else if (dp_restart) begin
      part_v_s2 <= 1'b0;
    end else begin
      part_v_s2 <= part_v_s1;
      if (part_v_s1) begin
        part_lane_s2 <= part_lane_s1;
        part_sa_s2 <= {{2{part_p0_s1[FAR_PROD_W-1]}}, part_p0_s1} +
            {{2{part_p1_s1[FAR_PROD_W-1]}}, part_p1_s1};
        part_sb_s2 <= {{2{part_p2_s1[FAR_PROD_W-1]}}, part_p2_s1} + FAR_OUT_RND;
        part_tail_s2 <= part_tail_s1;
      end
    end
  end

  // Final queue, one entry per job of the next round
  reg [FAR_FQ_W-1:0] far_fq_q[0:1];  // partial sum, h3, number, slip
  reg [1:0] far_fq_cnt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_fq_cnt_q <= 2'd0;
    end else if (dp_restart) begin
      far_fq_cnt_q <= 2'd0;
    end else if (tr_rnd_cnt == FAR_CYC_PART0) begin
      far_fq_cnt_q <= far_q1_cnt_q;
    end
  end

  always @(posedge clk) begin
    if (part_v_s2) begin
      far_fq_q[part_lane_s2] <= {part_sa_s2 + part_sb_s2, part_tail_s2};
    end
  end

  // FINAL PRODUCT, newest sample
  // With two jobs the first takes the sample as it arrives, so both leave by cycle 4 of the round.
  reg fin_v_s1;
  reg signed [FAR_PROD_W-1:0] fin_prod_s1;
  reg signed [FAR_ACC_W-1:0] fin_part_s1;
  reg [PK_NUM_W-1:0] fin_num_s1;
  reg fin_slip_s1;
  wire fin_early;
  wire fin_late;
  wire [FAR_FQ_W-1:0] fin_job_s0;
  wire signed [CW-1:0] fin_h3_s0;
  wire signed [PK_SMP_W-1:0] fin_x_s0;

  assign fin_early  = tr_rnd_start && (far_fq_cnt_q == FAR_CNT_TWO);
  assign fin_late   = (tr_rnd_cnt == FAR_CYC_LATE) && (far_fq_cnt_q != 2'd0);
  assign fin_job_s0 = (fin_late && (far_fq_cnt_q == FAR_CNT_TWO)) ? far_fq_q[1] : far_fq_q[0];
  assign fin_h3_s0  = fin_job_s0[PK_NUM_W+CW:PK_NUM_W+1];
  assign fin_x_s0   = fin_early ? lc_sample : far_hist0_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_v_s1    <= 1'b0;
      fin_prod_s1 <= {FAR_PROD_W{1'b0}};
      fin_part_s1 <= {FAR_ACC_W{1'b0}};
      fin_num_s1  <= {PK_NUM_W{1'b0}};
      fin_slip_s1 <= 1'b0;
    end else if (dp_restart) begin
      fin_v_s1 <= 1'b0;
    end else begin
      fin_v_s1 <= fin_early | fin_late;
      if (fin_early || fin_late) begin
        fin_prod_s1 <= fin_h3_s0 * fin_x_s0;
        fin_part_s1 <= fin_job_s0[FAR_FQ_W-1-:FAR_ACC_W];
        fin_num_s1  <= fin_job_s0[PK_NUM_W:1];
        fin_slip_s1 <= fin_job_s0[0];
      end
    end
  end

  reg fin_v_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [FAR_ACC_W-1:0] fin_sum_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [PK_NUM_W-1:0] fin_num_s2;
  reg fin_slip_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_v_s2    <= 1'b0;
      fin_sum_s2  <= {FAR_ACC_W{1'b0}};
      fin_num_s2  <= {PK_NUM_W{1'b0}};
      fin_slip_s2 <= 1'b0;
    end else if (dp_restart) begin
      fin_v_s2 <= 1'b0;
    end else begin
      fin_v_s2 <= fin_v_s1;
      if (fin_v_s1) begin
        fin_sum_s2  <= fin_part_s1 + {{2{fin_prod_s1[FAR_PROD_W-1]}}, fin_prod_s1};
        fin_num_s2  <= fin_num_s1;
        fin_slip_s2 <= fin_slip_s1;
      end
    end
  end

  // OUTPUT SATURATION
  wire signed [FAR_OUT_W-1:0] fin_out_s2;
  wire fin_hi_s2;
  wire fin_lo_s2;

  assign fin_out_s2 = fin_sum_s2[FAR_ACC_W-1:PK_TR_COEF_F];
  assign fin_hi_s2  = !fin_out_s2[FAR_OUT_W-1] && (|fin_out_s2[FAR_OUT_W-2:PK_SMP_W-1]);
  assign fin_lo_s2  = fin_out_s2[FAR_OUT_W-1] && !(&fin_out_s2[FAR_OUT_W-2:PK_SMP_W-1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_valid <= 1'b0;
      far_value <= {PK_SMP_W{1'b0}};
      far_num   <= {PK_NUM_W{1'b0}};
      far_slip  <= 1'b0;
      far_sat   <= 1'b0;
    end else if (dp_restart) begin
      far_valid <= 1'b0;
      far_slip  <= 1'b0;
      far_sat   <= 1'b0;
    end else begin
      far_valid <= fin_v_s2;
      far_slip  <= fin_v_s2 & fin_slip_s2;
      far_sat   <= fin_v_s2 & (fin_hi_s2 | fin_lo_s2);
      if (fin_v_s2) begin
        far_num <= fin_num_s2;
        if (fin_hi_s2) begin
          far_value <= {1'b0, {(PK_SMP_W - 1) {1'b1}}};
        end else if (fin_lo_s2) begin
          far_value <= {1'b1, {(PK_SMP_W - 1) {1'b0}}};
        end else begin
          far_value <= fin_out_s2[PK_SMP_W-1:0];
        end
      end
    end
  end

endmodule
