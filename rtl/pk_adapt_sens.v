// Pole sensitivity recursions and gradient factors, once per symbol on two shared multipliers.
module pk_adapt_sens #(
    parameter integer BIQUAD_ENABLE = 1
) (
    clk,
    rst_n,
    dp_restart,
    sens_start,
    sens_tag,
    sens_pole,
    sens_gain,
    sens_en,
    sens_shift,
    sens_state,
    sens_zero,
    sens_rd_tag,
    sens_h,
    sens_sat
);

  `include "pk_defs.vh"

  localparam integer S_W = PK_SENS_W;
  localparam integer P_W = PK_POLE_W;
  localparam integer G_W = PK_GAIN_CW;
  localparam integer MP_W = P_W + S_W;  // pole times sensitivity
  localparam integer MG_W = G_W + S_W;  // gain times sensitivity
  localparam integer ACC_W = MP_W + 1;  // -a1 alpha1 - a2 alpha2, exact
  localparam integer SIG_W = MP_W - PK_ADAPT_SENS_RSH + 2;
  localparam integer ALF_W = ACC_W - PK_ADAPT_SENS_RSH + 2;
  localparam integer Y_W = MG_W + PK_BQ_SHIFT_MAX;  // gain times sensitivity, times 2^B
  localparam integer H_W = Y_W - PK_ADAPT_GRAD_RSH + 1;
  localparam integer ST_W = PK_STATE_W - PK_ADAPT_STATE_RSH;
  localparam integer FACTORS = 4;  // h1, h2, h_a1, h_a2
  localparam integer CNT_W = 4;
  localparam [S_W-1:0] S_MAX = {1'b0, {(S_W - 1) {1'b1}}};
  localparam [S_W-1:0] S_MIN = {1'b1, {(S_W - 1) {1'b0}}};

  // Schedule, cycles after the start cycle
  localparam [CNT_W-1:0] T_SIG1 = 4'd3;  // p1 sigma1 product ready
  localparam [CNT_W-1:0] T_SIG2 = 4'd4;
  localparam [CNT_W-1:0] T_ACC1 = 4'd5;  // a1 alpha1 product ready
  localparam [CNT_W-1:0] T_ACC2 = 4'd6;
  localparam [CNT_W-1:0] T_ALPHA = 4'd7;
  localparam [CNT_W-1:0] T_H_A2 = 4'd0;  // gradient products issued
  localparam [CNT_W-1:0] T_H_1 = 4'd4;
  localparam [CNT_W-1:0] T_H_2 = 4'd5;
  localparam [CNT_W-1:0] T_H_A1 = 4'd8;
  localparam [CNT_W-1:0] T_H_LAT = 4'd3;  // issue to product
  localparam [CNT_W-1:0] T_LAST = T_H_A1 + T_H_LAT;

  input wire clk;
  input wire rst_n;
  input wire dp_restart;
  input wire sens_start;
  input wire sens_tag;
  input wire [4*P_W-1:0] sens_pole;  // p1, p2, a1, a2 of the window
  input wire [PK_TAILS*G_W-1:0] sens_gain;  // g1, g2, gb datapath values
  input wire [PK_TAILS-1:0] sens_en;
  input wire [PK_BQ_SHIFT_W-1:0] sens_shift;  // B, alpha is S32F(12 - B)
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PK_TAILS*PK_STATE_W-1:0] sens_state;  // s[k-1], low bits drop in the floor
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PK_TAILS-1:0] sens_zero;  // previous sensitivities read as zero
  input wire sens_rd_tag;
  output wire [FACTORS*S_W-1:0] sens_h;  // h1, h2, h_a1, h_a2 of the tag read
  output wire sens_sat;

  // RECURSION STATE
  reg [S_W-1:0] sens_sig1_q;
  reg [S_W-1:0] sens_sig2_q;
  reg [S_W-1:0] sens_alf1_q;  // alpha[k-1] for the next symbol
  reg [S_W-1:0] sens_alf2_q;

  // OPERANDS OF THE SYMBOL
  reg sens_act_q;
  reg [CNT_W-1:0] sens_cnt_q;
  reg sens_tag_q;
  reg [P_W-1:0] sens_p1_q;
  reg [P_W-1:0] sens_p2_q;
  reg [P_W-1:0] sens_a1_q;
  reg [P_W-1:0] sens_a2_q;
  reg [G_W-1:0] sens_g1_q;
  reg [G_W-1:0] sens_g2_q;
  reg [G_W-1:0] sens_gb_q;
  reg [PK_TAILS-1:0] sens_en_q;
  reg [PK_BQ_SHIFT_W-1:0] sens_shift_q;
  reg [ST_W-1:0] sens_st1_q;  // floor(s / 2^4)
  reg [ST_W-1:0] sens_st2_q;
  reg [ST_W-1:0] sens_stb_q;
  reg [S_W-1:0] sens_sig1_prev_q;
  reg [S_W-1:0] sens_sig2_prev_q;
  reg [S_W-1:0] sens_alf1_prev_q;
  reg [S_W-1:0] sens_alf2_prev_q;
  wire [PK_TAILS-1:0] sens_en_build;

  assign sens_en_build = (BIQUAD_ENABLE != 0) ? sens_en : {1'b0, sens_en[1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sens_act_q <= 1'b0;
      sens_cnt_q <= {CNT_W{1'b0}};
      sens_tag_q <= 1'b0;
      sens_en_q  <= {PK_TAILS{1'b0}};
    end else if (dp_restart) begin
      sens_act_q <= 1'b0;
      sens_cnt_q <= {CNT_W{1'b0}};
      sens_en_q  <= {PK_TAILS{1'b0}};
    end else if (sens_start) begin
      sens_act_q <= 1'b1;
      sens_cnt_q <= {CNT_W{1'b0}};
      sens_tag_q <= sens_tag;
      sens_en_q  <= sens_en_build;
    end else if (sens_act_q) begin
      sens_cnt_q <= sens_cnt_q + 1'b1;
      if (sens_cnt_q == T_LAST) begin
        sens_act_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (sens_start) begin
      sens_p1_q <= sens_pole[0*P_W+:P_W];
      sens_p2_q <= sens_pole[1*P_W+:P_W];
      sens_a1_q <= sens_pole[2*P_W+:P_W];
      sens_a2_q <= sens_pole[3*P_W+:P_W];
      sens_g1_q <= sens_gain[0*G_W+:G_W];
      sens_g2_q <= sens_gain[1*G_W+:G_W];
      sens_gb_q <= sens_gain[2*G_W+:G_W];
      sens_shift_q <= sens_shift;
      sens_st1_q <= sens_state[0*PK_STATE_W+PK_ADAPT_STATE_RSH+:ST_W];
      sens_st2_q <= sens_state[1*PK_STATE_W+PK_ADAPT_STATE_RSH+:ST_W];
      sens_stb_q <= sens_state[2*PK_STATE_W+PK_ADAPT_STATE_RSH+:ST_W];
      sens_sig1_prev_q <= sens_zero[0] ? {S_W{1'b0}} : sens_sig1_q;
      sens_sig2_prev_q <= sens_zero[1] ? {S_W{1'b0}} : sens_sig2_q;
      sens_alf1_prev_q <= sens_zero[2] ? {S_W{1'b0}} : sens_alf1_q;
      sens_alf2_prev_q <= sens_zero[2] ? {S_W{1'b0}} : sens_alf2_q;
    end
  end

  // RECURSION PRODUCTS
  // p1 sigma1, p2 sigma2, a1 alpha1 and a2 alpha2 issue on four cycles in a row.
  reg  [ P_W-1:0] sens_mp_a_s1;
  reg  [ S_W-1:0] sens_mp_b_s1;
  wire [MP_W-1:0] sens_mp_s3;

  always @(posedge clk) begin
    case (sens_cnt_q)
      4'd0: begin
        sens_mp_a_s1 <= sens_p1_q;
        sens_mp_b_s1 <= sens_sig1_prev_q;
      end
      4'd1: begin
        sens_mp_a_s1 <= sens_p2_q;
        sens_mp_b_s1 <= sens_sig2_prev_q;
      end
      4'd2: begin
        sens_mp_a_s1 <= sens_a1_q;
        sens_mp_b_s1 <= sens_alf1_prev_q;
      end
      default: begin
        sens_mp_a_s1 <= sens_a2_q;
        sens_mp_b_s1 <= sens_alf2_prev_q;
      end
    endcase
  end

  pk_adapt_mul #(
      .A_W (P_W),
      .B_W (S_W),
      .LO_W(S_W / 2)
  ) u_mul_pole (
      .clk  (clk),
      .mul_a(sens_mp_a_s1),
      .mul_b(sens_mp_b_s1),
      .mul_p(sens_mp_s3)
  );

  // SIGMA
  // sigma = sat(floor(s / 2^4) + rnd(p sigma, 22), 32), one add with the rounding bit as carry.
  wire [SIG_W-1:0] sens_sig_sum;
  wire [SIG_W-S_W:0] sens_sig_top;
  wire sens_sig_ovf;
  wire [S_W-1:0] sens_sig_new;
  wire [ST_W-1:0] sens_sig_st;

  assign sens_sig_st = (sens_cnt_q == T_SIG1) ? sens_st1_q : sens_st2_q;
  assign sens_sig_sum = {{(SIG_W - (MP_W - PK_ADAPT_SENS_RSH)) {sens_mp_s3[MP_W-1]}},
                         sens_mp_s3[MP_W-1:PK_ADAPT_SENS_RSH]} +
      {{(SIG_W - ST_W) {sens_sig_st[ST_W-1]}}, sens_sig_st} +
      {{(SIG_W - 1) {1'b0}}, sens_mp_s3[PK_ADAPT_SENS_RSH-1]};
  assign sens_sig_top = sens_sig_sum[SIG_W-1:S_W-1];
  assign sens_sig_ovf = ~(&sens_sig_top) & (|sens_sig_top);
  assign sens_sig_new = sens_sig_ovf ? (sens_sig_sum[SIG_W-1] ? S_MIN : S_MAX) :
      sens_sig_sum[S_W-1:0];

  // ALPHA
  // The two biquad products are summed negated and exactly, then rounded once.
  reg [ACC_W-1:0] sens_acc_q;
  wire [ACC_W-1:0] sens_mp_ext;
  wire [ALF_W-1:0] sens_alf_sum;
  wire [ALF_W-S_W:0] sens_alf_top;
  wire sens_alf_ovf;
  wire [S_W-1:0] sens_alf_new;

  assign sens_mp_ext = {sens_mp_s3[MP_W-1], sens_mp_s3};

  always @(posedge clk) begin
    if (sens_cnt_q == T_ACC1) begin
      sens_acc_q <= {ACC_W{1'b0}} - sens_mp_ext;
    end else if (sens_cnt_q == T_ACC2) begin
      sens_acc_q <= sens_acc_q - sens_mp_ext;
    end
  end

  assign sens_alf_sum = {{(ALF_W - (ACC_W - PK_ADAPT_SENS_RSH)) {sens_acc_q[ACC_W-1]}},
                         sens_acc_q[ACC_W-1:PK_ADAPT_SENS_RSH]} -
      {{(ALF_W - ST_W) {sens_stb_q[ST_W-1]}}, sens_stb_q} +
      {{(ALF_W - 1) {1'b0}}, sens_acc_q[PK_ADAPT_SENS_RSH-1]};
  assign sens_alf_top = sens_alf_sum[ALF_W-1:S_W-1];
  assign sens_alf_ovf = ~(&sens_alf_top) & (|sens_alf_top);
  assign sens_alf_new = sens_alf_ovf ? (sens_alf_sum[ALF_W-1] ? S_MIN : S_MAX) :
      sens_alf_sum[S_W-1:0];

  // STATE UPDATE
  // A disabled section keeps zero sensitivities, both of them for the biquad.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sens_sig1_q <= {S_W{1'b0}};
      sens_sig2_q <= {S_W{1'b0}};
      sens_alf1_q <= {S_W{1'b0}};
      sens_alf2_q <= {S_W{1'b0}};
    end else if (dp_restart) begin
      sens_sig1_q <= {S_W{1'b0}};
      sens_sig2_q <= {S_W{1'b0}};
      sens_alf1_q <= {S_W{1'b0}};
      sens_alf2_q <= {S_W{1'b0}};
    end else if (sens_act_q) begin
      if (sens_cnt_q == T_SIG1) begin
        sens_sig1_q <= sens_en_q[0] ? sens_sig_new : {S_W{1'b0}};
      end
      if (sens_cnt_q == T_SIG2) begin
        sens_sig2_q <= sens_en_q[1] ? sens_sig_new : {S_W{1'b0}};
      end
      if (sens_cnt_q == T_ALPHA) begin
        sens_alf1_q <= sens_en_q[2] ? sens_alf_new : {S_W{1'b0}};
        sens_alf2_q <= sens_en_q[2] ? sens_alf1_prev_q : {S_W{1'b0}};
      end
    end
  end

  // GRADIENT PRODUCTS
  reg  [ G_W-1:0] sens_mg_a_s1;
  reg  [ S_W-1:0] sens_mg_b_s1;
  wire [MG_W-1:0] sens_mg_s3;

  always @(posedge clk) begin
    case (sens_cnt_q)
      T_H_1: begin
        sens_mg_a_s1 <= sens_g1_q;
        sens_mg_b_s1 <= sens_sig1_q;
      end
      T_H_2: begin
        sens_mg_a_s1 <= sens_g2_q;
        sens_mg_b_s1 <= sens_sig2_q;
      end
      T_H_A1: begin
        sens_mg_a_s1 <= sens_gb_q;
        sens_mg_b_s1 <= sens_alf1_q;
      end
      default: begin
        sens_mg_a_s1 <= sens_gb_q;
        sens_mg_b_s1 <= sens_alf1_prev_q;
      end
    endcase
  end

  pk_adapt_mul #(
      .A_W (G_W),
      .B_W (S_W),
      .LO_W(S_W / 2)
  ) u_mul_gain (
      .clk  (clk),
      .mul_a(sens_mg_a_s1),
      .mul_b(sens_mg_b_s1),
      .mul_p(sens_mg_s3)
  );

  // h = sat(rnd(g sigma, 17), 32), and sat(rnd(gb alpha 2^B, 17), 32) for the biquad
  wire sens_h_alpha;
  wire [PK_BQ_SHIFT_W-1:0] sens_h_lsh;
  wire [Y_W-1:0] sens_mg_y;
  wire [H_W-1:0] sens_h_sum;
  wire [H_W-S_W:0] sens_h_top;
  wire sens_h_ovf;
  wire [S_W-1:0] sens_h_new;

  assign sens_h_alpha = (sens_cnt_q == T_H_A2 + T_H_LAT) | (sens_cnt_q == T_H_A1 + T_H_LAT);
  assign sens_h_lsh = sens_h_alpha ? sens_shift_q : {PK_BQ_SHIFT_W{1'b0}};
  assign sens_mg_y = {{PK_BQ_SHIFT_MAX{sens_mg_s3[MG_W-1]}}, sens_mg_s3} << sens_h_lsh;
  assign sens_h_sum = {sens_mg_y[Y_W-1], sens_mg_y[Y_W-1:PK_ADAPT_GRAD_RSH]} +
      {{(H_W - 1) {1'b0}}, sens_mg_y[PK_ADAPT_GRAD_RSH-1]};
  assign sens_h_top = sens_h_sum[H_W-1:S_W-1];
  assign sens_h_ovf = ~(&sens_h_top) & (|sens_h_top);
  assign sens_h_new = sens_h_ovf ? (sens_h_sum[H_W-1] ? S_MIN : S_MAX) : sens_h_sum[S_W-1:0];

  // FACTOR STORE
  // One set per symbol parity, because the update of a symbol reads its
  // factors after the next window has started its own.
  reg [2*FACTORS*S_W-1:0] sens_h_st;
  reg [1:0] sens_sat_st;
  reg [1:0] sens_fac_idx;
  reg sens_fac_wr;
  reg sens_fac_en;
  reg sens_rec_sat;

  always @* begin
    sens_fac_wr  = 1'b0;
    sens_fac_idx = 2'd0;
    sens_fac_en  = 1'b0;
    case (sens_cnt_q)
      T_H_A2 + T_H_LAT: begin
        sens_fac_wr  = 1'b1;
        sens_fac_idx = 2'd3;
        sens_fac_en  = sens_en_q[2];
      end
      T_H_1 + T_H_LAT: begin
        sens_fac_wr  = 1'b1;
        sens_fac_idx = 2'd0;
        sens_fac_en  = sens_en_q[0];
      end
      T_H_2 + T_H_LAT: begin
        sens_fac_wr  = 1'b1;
        sens_fac_idx = 2'd1;
        sens_fac_en  = sens_en_q[1];
      end
      T_H_A1 + T_H_LAT: begin
        sens_fac_wr  = 1'b1;
        sens_fac_idx = 2'd2;
        sens_fac_en  = sens_en_q[2];
      end
      default: ;
    endcase
    sens_rec_sat = ((sens_cnt_q == T_SIG1) & sens_en_q[0] & sens_sig_ovf) |
        ((sens_cnt_q == T_SIG2) & sens_en_q[1] & sens_sig_ovf) |
        ((sens_cnt_q == T_ALPHA) & sens_en_q[2] & sens_alf_ovf);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sens_h_st   <= {(2 * FACTORS * S_W) {1'b0}};
      sens_sat_st <= 2'b00;
    end else if (dp_restart) begin
      sens_h_st   <= {(2 * FACTORS * S_W) {1'b0}};
      sens_sat_st <= 2'b00;
    end else if (sens_start) begin
      sens_sat_st[sens_tag] <= 1'b0;
    end else if (sens_act_q) begin
      if (sens_fac_wr) begin
        sens_h_st[{sens_tag_q, sens_fac_idx}*S_W+:S_W] <= sens_fac_en ? sens_h_new : {S_W{1'b0}};
      end
      if ((sens_fac_wr & sens_fac_en & sens_h_ovf) | sens_rec_sat) begin
        sens_sat_st[sens_tag_q] <= 1'b1;
      end
    end
  end

  assign sens_h   = sens_h_st[sens_rd_tag*FACTORS*S_W+:FACTORS*S_W];
  assign sens_sat = sens_sat_st[sens_rd_tag];

endmodule
