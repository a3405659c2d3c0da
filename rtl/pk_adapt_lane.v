// Time-shared update lane: error product, rounded step shift, add to the bank word and saturation.
module pk_adapt_lane (
    clk,
    rst_n,
    lane_clear,
    lane_issue,
    lane_kind_s0,
    lane_idx_s0,
    lane_m_s0,
    lane_less_s0,
    lane_sh_ffe,
    lane_sh_dfe,
    lane_sh_gain,
    lane_sh_pole,
    lane_e,
    lane_base_w_s3,
    lane_base_x_s3,
    lane_en_s4,
    lane_wr_en,
    lane_wr_idx,
    lane_wr_data,
    lane_wr_x,
    lane_wr_sat
);

  `include "pk_defs.vh"
  `include "pk_regmap.vh"

  localparam integer SH_W = PK_GEAR_SH_W;
  localparam integer M_W = PK_SENS_W;  // widest multiplicand, the gradient factor
  localparam integer X_W = PK_ERR_W + M_W;
  localparam integer ALIGN = PK_ADAPT_DFE_LSH;  // largest left shift of a group
  localparam integer T_W = X_W + ALIGN + 1;  // one guard bit below for the rounding bit
  localparam integer Q_W = T_W - 1;
  localparam integer R_W = 6;
  localparam integer DELTA_W = 35;  // past 2^33 every word saturates anyway
  localparam integer SUM_W = DELTA_W + 1;
  localparam integer EXT_W = PK_POLE_EXT_W;
  localparam integer X_EXT = PK_POLE_EXT;

  // Right shift r = step shift + ALIGN - left shift of the group, one more for gains
  localparam integer R_FFE_I = ALIGN - PK_ADAPT_FFE_LSH;
  localparam integer R_GAIN_I = ALIGN + 1;
  localparam integer R_POLE_I = ALIGN - PK_ADAPT_POLE_LSH;
  localparam [R_W-1:0] R_FFE = R_FFE_I[R_W-1:0];
  localparam [R_W-1:0] R_DFE = {R_W{1'b0}};
  localparam [R_W-1:0] R_GAIN = R_GAIN_I[R_W-1:0];
  localparam [R_W-1:0] R_POLE = R_POLE_I[R_W-1:0];

  localparam [DELTA_W-1:0] DELTA_MAX = {1'b0, {(DELTA_W - 1) {1'b1}}};
  localparam [DELTA_W-1:0] DELTA_MIN = {1'b1, {(DELTA_W - 1) {1'b0}}};
  localparam [PK_WORD_W-1:0] WORD_MAX = {1'b0, {(PK_WORD_W - 1) {1'b1}}};
  localparam [PK_WORD_W-1:0] WORD_MIN = {1'b1, {(PK_WORD_W - 1) {1'b0}}};
  localparam [EXT_W-1:0] EXT_MAX = {1'b0, {(EXT_W - 1) {1'b1}}};
  localparam [EXT_W-1:0] EXT_MIN = {1'b1, {(EXT_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire lane_clear;
  input wire lane_issue;
  input wire [PK_ADAPT_KIND_W-1:0] lane_kind_s0;
  input wire [PK_BANK_AW-1:0] lane_idx_s0;
  input wire [M_W-1:0] lane_m_s0;
  input wire [PK_BQ_SHIFT_W-1:0] lane_less_s0;  // taken off the shift, B for the biquad gain
  input wire [SH_W-1:0] lane_sh_ffe;  // step shifts, read in stage 1
  input wire [SH_W-1:0] lane_sh_dfe;
  input wire [SH_W-1:0] lane_sh_gain;
  input wire [SH_W-1:0] lane_sh_pole;
  input wire [PK_ERR_W-1:0] lane_e;
  input wire [PK_WORD_W-1:0] lane_base_w_s3;
  input wire [X_EXT-1:0] lane_base_x_s3;
  input wire lane_en_s4;
  output reg lane_wr_en;
  output reg [PK_BANK_AW-1:0] lane_wr_idx;
  output reg [PK_WORD_W-1:0] lane_wr_data;
  output reg [X_EXT-1:0] lane_wr_x;
  output reg lane_wr_sat;

  // SLOT CONTROL
  // The step shift is read in stage 1 with the error, because both belong to
  // a decision that can arrive in the cycle of slot 0.
  reg [R_W-1:0] lane_r_off_s1;
  reg [SH_W-1:0] lane_sh_s1;
  reg lane_vld_s1;
  reg lane_vld_s2;
  reg lane_vld_s3;
  reg lane_vld_s4;
  reg [PK_ADAPT_KIND_W-1:0] lane_kind_s1;
  reg [PK_ADAPT_KIND_W-1:0] lane_kind_s2;
  reg [PK_ADAPT_KIND_W-1:0] lane_kind_s3;
  reg [PK_ADAPT_KIND_W-1:0] lane_kind_s4;
  reg [PK_BANK_AW-1:0] lane_idx_s1;
  reg [PK_BANK_AW-1:0] lane_idx_s2;
  reg [PK_BANK_AW-1:0] lane_idx_s3;
  reg [PK_BANK_AW-1:0] lane_idx_s4;
  reg [R_W-1:0] lane_r_s2;
  reg [R_W-1:0] lane_r_s3;
  reg [M_W-1:0] lane_m_s1;
  reg [PK_BQ_SHIFT_W-1:0] lane_less_s1;

  always @* begin
    case (lane_kind_s1)
      PK_ADAPT_KIND_FFE: begin
        lane_r_off_s1 = R_FFE;
        lane_sh_s1 = lane_sh_ffe;
      end
      PK_ADAPT_KIND_DFE: begin
        lane_r_off_s1 = R_DFE;
        lane_sh_s1 = lane_sh_dfe;
      end
      PK_ADAPT_KIND_GAIN: begin
        lane_r_off_s1 = R_GAIN - {{(R_W - PK_BQ_SHIFT_W) {1'b0}}, lane_less_s1};
        lane_sh_s1 = lane_sh_gain;
      end
      default: begin
        lane_r_off_s1 = R_POLE;
        lane_sh_s1 = lane_sh_pole;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_vld_s1 <= 1'b0;
      lane_vld_s2 <= 1'b0;
      lane_vld_s3 <= 1'b0;
      lane_vld_s4 <= 1'b0;
    end else if (lane_clear) begin
      lane_vld_s1 <= 1'b0;
      lane_vld_s2 <= 1'b0;
      lane_vld_s3 <= 1'b0;
      lane_vld_s4 <= 1'b0;
    end else begin
      lane_vld_s1 <= lane_issue;
      lane_vld_s2 <= lane_vld_s1;
      lane_vld_s3 <= lane_vld_s2;
      lane_vld_s4 <= lane_vld_s3;
    end
  end

  always @(posedge clk) begin
    lane_kind_s1 <= lane_kind_s0;
    lane_kind_s2 <= lane_kind_s1;
    lane_kind_s3 <= lane_kind_s2;
    lane_kind_s4 <= lane_kind_s3;
    lane_idx_s1  <= lane_idx_s0;
    lane_idx_s2  <= lane_idx_s1;
    lane_idx_s3  <= lane_idx_s2;
    lane_idx_s4  <= lane_idx_s3;
    lane_r_s2    <= {{(R_W - SH_W) {1'b0}}, lane_sh_s1} + lane_r_off_s1;
    lane_r_s3    <= lane_r_s2;
    lane_m_s1    <= lane_m_s0;
    lane_less_s1 <= lane_less_s0;
  end

  // ERROR PRODUCT
  wire [X_W-1:0] lane_x_s3;

  pk_adapt_mul #(
      .A_W (PK_ERR_W),
      .B_W (M_W),
      .LO_W(M_W / 2)
  ) u_mul (
      .clk  (clk),
      .mul_a(lane_e),
      .mul_b(lane_m_s1),
      .mul_p(lane_x_s3)
  );

  // STEP SHIFT
  // The product is aligned to the largest left shift and shifted right once,
  // so the bit that falls out last is the rounding bit of rnd(x, r).
  wire signed [T_W-1:0] lane_t_s3;
  wire [T_W-1:0] lane_shift_s3;
  wire [Q_W-1:0] lane_q_s3;
  wire [Q_W-DELTA_W:0] lane_q_top_s3;
  wire lane_q_ovf_s3;
  reg [DELTA_W-1:0] lane_delta_s4;
  reg lane_rbit_s4;
  reg [EXT_W-1:0] lane_base_s4;

  assign lane_t_s3 = {lane_x_s3, {(ALIGN + 1) {1'b0}}};
  assign lane_shift_s3 = lane_t_s3 >>> lane_r_s3;
  assign lane_q_s3 = lane_shift_s3[T_W-1:1];
  assign lane_q_top_s3 = lane_q_s3[Q_W-1:DELTA_W-1];
  assign lane_q_ovf_s3 = ~(&lane_q_top_s3) & (|lane_q_top_s3);

  always @(posedge clk) begin
    lane_rbit_s4 <= lane_shift_s3[0];
    if (lane_q_ovf_s3) begin
      lane_delta_s4 <= lane_q_s3[Q_W-1] ? DELTA_MIN : DELTA_MAX;
    end else begin
      lane_delta_s4 <= lane_q_s3[DELTA_W-1:0];
    end
    if (lane_kind_s3 == PK_ADAPT_KIND_POLE) begin
      lane_base_s4 <= {lane_base_w_s3, lane_base_x_s3};
    end else begin
      lane_base_s4 <= {{(EXT_W - PK_WORD_W) {lane_base_w_s3[PK_WORD_W-1]}}, lane_base_w_s3};
    end
  end

  // ADD AND SATURATE
  // FFE taps step against the gradient: W - (q + rbit) is W + ~q + ~rbit.
  wire lane_neg_s4;
  wire lane_pole_s4;
  wire [DELTA_W-1:0] lane_step_s4;
  wire lane_cin_s4;
  wire [SUM_W-1:0] lane_sum_s4;
  wire [SUM_W-PK_WORD_W:0] lane_word_top_s4;
  wire [SUM_W-EXT_W:0] lane_ext_top_s4;
  wire lane_word_ovf_s4;
  wire lane_ext_ovf_s4;
  reg [PK_WORD_W-1:0] lane_data_s4;
  reg [X_EXT-1:0] lane_xnew_s4;
  reg lane_sat_s4;

  assign lane_neg_s4 = lane_kind_s4 == PK_ADAPT_KIND_FFE;
  assign lane_pole_s4 = lane_kind_s4 == PK_ADAPT_KIND_POLE;
  assign lane_step_s4 = lane_neg_s4 ? ~lane_delta_s4 : lane_delta_s4;
  assign lane_cin_s4 = lane_neg_s4 ? ~lane_rbit_s4 : lane_rbit_s4;
  assign lane_sum_s4 = {{(SUM_W - EXT_W) {lane_base_s4[EXT_W-1]}}, lane_base_s4} +
      {{(SUM_W - DELTA_W) {lane_step_s4[DELTA_W-1]}}, lane_step_s4} +
      {{(SUM_W - 1) {1'b0}}, lane_cin_s4};
  assign lane_word_top_s4 = lane_sum_s4[SUM_W-1:PK_WORD_W-1];
  assign lane_ext_top_s4 = lane_sum_s4[SUM_W-1:EXT_W-1];
  assign lane_word_ovf_s4 = ~(&lane_word_top_s4) & (|lane_word_top_s4);
  assign lane_ext_ovf_s4 = ~(&lane_ext_top_s4) & (|lane_ext_top_s4);

  always @* begin
    lane_xnew_s4 = {X_EXT{1'b0}};
    if (lane_pole_s4) begin
      lane_sat_s4 = lane_ext_ovf_s4;
      if (lane_ext_ovf_s4) begin
        {lane_data_s4, lane_xnew_s4} = lane_sum_s4[SUM_W-1] ? EXT_MIN : EXT_MAX;
      end else begin
        {lane_data_s4, lane_xnew_s4} = lane_sum_s4[EXT_W-1:0];
      end
    end else begin
      lane_sat_s4 = lane_word_ovf_s4;
      if (lane_word_ovf_s4) begin
        lane_data_s4 = lane_sum_s4[SUM_W-1] ? WORD_MIN : WORD_MAX;
      end else begin
        lane_data_s4 = lane_sum_s4[PK_WORD_W-1:0];
      end
    end
  end

  // WRITE PORT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_wr_en   <= 1'b0;
      lane_wr_idx  <= {PK_BANK_AW{1'b0}};
      lane_wr_data <= {PK_WORD_W{1'b0}};
      lane_wr_x    <= {X_EXT{1'b0}};
      lane_wr_sat  <= 1'b0;
    end else if (lane_clear) begin
      lane_wr_en  <= 1'b0;
      lane_wr_sat <= 1'b0;
    end else begin
      lane_wr_en   <= lane_vld_s4 & lane_en_s4;
      lane_wr_sat  <= lane_vld_s4 & lane_en_s4 & lane_sat_s4;
      lane_wr_idx  <= lane_idx_s4;
      lane_wr_data <= lane_data_s4;
      lane_wr_x    <= lane_xnew_s4;
    end
  end

endmodule
