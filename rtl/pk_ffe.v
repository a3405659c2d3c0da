// T/2 feedforward equalizer on four time-shared multipliers.
module pk_ffe (
    clk,
    rst_n,
    dp_restart,
    tr_ip_valid,
    tr_ip_value,
    tr_ip_num,
    tr_sym_pre,
    tr_sym_fin,
    tr_sym_num,
    cfg_mask,
    bank_coef,
    ffe_valid,
    ffe_y,
    ffe_num,
    ffe_sat_evt,
    adapt_ffe_rd_num,
    ffe_adapt_rd_data
);

  `include "pk_defs.vh"

  // LOCAL SIZES
  localparam integer FFE_LANES = 4;
  localparam integer FFE_LANE_AW = 2;
  localparam integer FFE_WIN_AW = 3;  // window cycle 0 .. PK_WIN_LEN-1
  localparam integer FFE_TAP_AW = FFE_WIN_AW + FFE_LANE_AW;
  localparam integer FFE_BUF_AW = 6;
  localparam integer FFE_BUF_DEPTH = 1 << FFE_BUF_AW;
  localparam integer FFE_CLO_W = PK_FFE_PSH;  // coefficient low part, unsigned
  localparam integer FFE_CHI_W = PK_FFE_CW - PK_FFE_PSH;  // coefficient high part, signed
  localparam integer FFE_PLO_W = PK_SMP_W + FFE_CLO_W + 1;
  localparam integer FFE_PLO_SH_W = FFE_PLO_W - PK_FFE_PSH;
  localparam integer FFE_PHI_W = PK_SMP_W + FFE_CHI_W;
  localparam integer FFE_PROD_W = PK_SMP_W + PK_FFE_CW - PK_FFE_PSH;  // S25F16
  localparam integer FFE_SAT_W = PK_FFE_SUM_W - PK_LOOP_W + 1;
  localparam [PK_LOOP_W-1:0] FFE_Y_MAX = {1'b0, {(PK_LOOP_W - 1) {1'b1}}};
  localparam [PK_LOOP_W-1:0] FFE_Y_MIN = {1'b1, {(PK_LOOP_W - 1) {1'b0}}};
  localparam integer FFE_WIN_END = PK_WIN_LEN - 1;
  localparam [FFE_WIN_AW-1:0] FFE_WIN_LAST = FFE_WIN_END[FFE_WIN_AW-1:0];
  localparam [PK_NUM_W-1:0] FFE_SYM_STEP = 2;  // n_k + 2 ends the next symbol

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire dp_restart;
  input wire tr_ip_valid;
  input wire [PK_SMP_W-1:0] tr_ip_value;
  input wire [PK_NUM_W-1:0] tr_ip_num;
  input wire tr_sym_pre;
  input wire tr_sym_fin;
  input wire [PK_NUM_W-1:0] tr_sym_num;
  input wire [PK_FFE_TAPS-1:0] cfg_mask;
  input wire [PK_FFE_TAPS*PK_FFE_CW-1:0] bank_coef;
  output reg ffe_valid;
  output reg [PK_LOOP_W-1:0] ffe_y;
  output reg [PK_NUM_W-1:0] ffe_num;
  output reg ffe_sat_evt;
  input wire [FFE_LANES*PK_NUM_W-1:0] adapt_ffe_rd_num;
  output reg [FFE_LANES*PK_SMP_W-1:0] ffe_adapt_rd_data;

  // INTERPOLANT BUFFER
  reg [PK_SMP_W-1:0] ffe_buf_mem[0:FFE_BUF_DEPTH-1];
  reg [FFE_BUF_DEPTH-1:0] ffe_buf_vld;
  wire [FFE_BUF_AW-1:0] ffe_buf_wr_idx;

  assign ffe_buf_wr_idx = tr_ip_num[FFE_BUF_AW-1:0];

  always @(posedge clk) begin
    if (tr_ip_valid) begin
      ffe_buf_mem[ffe_buf_wr_idx] <= tr_ip_value;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ffe_buf_vld <= {FFE_BUF_DEPTH{1'b0}};
    end else if (dp_restart) begin
      ffe_buf_vld <= {FFE_BUF_DEPTH{1'b0}};
    end else if (tr_ip_valid) begin
      ffe_buf_vld[ffe_buf_wr_idx] <= 1'b1;
    end
  end

  // ADAPTATION READ PORT
  // One cycle of latency and no write bypass: the engine reads interpolants
  // that were written long before.
  integer rd_lane;
  always @(posedge clk) begin
    for (rd_lane = 0; rd_lane < FFE_LANES; rd_lane = rd_lane + 1) begin
      ffe_adapt_rd_data[rd_lane*PK_SMP_W+:PK_SMP_W] <=
          ffe_buf_vld[adapt_ffe_rd_num[rd_lane*PK_NUM_W+:FFE_BUF_AW]] ?
          ffe_buf_mem[adapt_ffe_rd_num[rd_lane*PK_NUM_W+:FFE_BUF_AW]] : {PK_SMP_W{1'b0}};
    end
  end

  // WINDOW SEQUENCE
  // A pre in the fin cycle of the symbol before takes that symbol's number
  // plus two, and a fin uses the number latched at its own pre. The port
  // carries only one number, and in that cycle either one may be on it.
  reg ffe_win_act;
  reg [FFE_WIN_AW-1:0] ffe_win_cnt;
  reg [PK_NUM_W-1:0] ffe_win_num;
  reg [PK_FFE_CW-1:0] ffe_tap0_coef;  // masked, used at fin
  wire [PK_NUM_W-1:0] ffe_pre_num_s0;

  assign ffe_pre_num_s0 = tr_sym_fin ? ffe_win_num + FFE_SYM_STEP : tr_sym_num;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ffe_win_act   <= 1'b0;
      ffe_win_cnt   <= {FFE_WIN_AW{1'b0}};
      ffe_win_num   <= {PK_NUM_W{1'b0}};
      ffe_tap0_coef <= {PK_FFE_CW{1'b0}};
    end else if (dp_restart) begin
      ffe_win_act <= 1'b0;
      ffe_win_cnt <= {FFE_WIN_AW{1'b0}};
    end else if (tr_sym_pre) begin
      ffe_win_act   <= 1'b1;
      ffe_win_cnt   <= {{(FFE_WIN_AW - 1) {1'b0}}, 1'b1};
      ffe_win_num   <= ffe_pre_num_s0;
      ffe_tap0_coef <= cfg_mask[0] ? bank_coef[PK_FFE_CW-1:0] : {PK_FFE_CW{1'b0}};
    end else if (ffe_win_act) begin
      ffe_win_cnt <= ffe_win_cnt + 1'b1;
      if (ffe_win_cnt == FFE_WIN_LAST) begin
        ffe_win_act <= 1'b0;
      end
    end
  end

  // SLOT ISSUE
  // Taps 1 to 31 run as tap = 4 * cycle + lane over the window. Lane 0 of
  // window cycle 0 stays free for the tap 0 of a fin in the same cycle.
  wire ffe_issue_act_s0;
  wire [FFE_WIN_AW-1:0] ffe_issue_cnt_s0;
  wire [PK_NUM_W-1:0] ffe_issue_num_s0;
  wire ffe_tap0_s0;
  wire [FFE_LANES-1:0] ffe_lane_act_s0;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FFE_LANES*PK_NUM_W-1:0] ffe_lane_num_s0;  // checker view
  /* verilator lint_on UNUSEDSIGNAL */

  assign ffe_issue_act_s0 = tr_sym_pre | ffe_win_act;
  assign ffe_issue_cnt_s0 = tr_sym_pre ? {FFE_WIN_AW{1'b0}} : ffe_win_cnt;
  assign ffe_issue_num_s0 = tr_sym_pre ? ffe_pre_num_s0 : ffe_win_num;
  assign ffe_tap0_s0 = tr_sym_fin;

  // SHARED PIPELINE CONTROL
  reg [FFE_LANES-1:0] ffe_lane_act_s1;
  reg [FFE_LANES-1:0] ffe_lane_act_s2;
  reg [FFE_LANES-1:0] ffe_lane_act_s3;
  reg [FFE_WIN_AW-1:0] ffe_cnt_s1;
  reg [FFE_WIN_AW-1:0] ffe_cnt_s2;
  reg [FFE_WIN_AW-1:0] ffe_cnt_s3;
  reg ffe_tap0_s1;
  reg ffe_tap0_s2;
  reg ffe_tap0_s3;
  reg [PK_NUM_W-1:0] ffe_fin_num_s1;
  reg [PK_NUM_W-1:0] ffe_fin_num_s2;
  reg [PK_NUM_W-1:0] ffe_fin_num_s3;
  reg ffe_done_s4;
  reg ffe_done_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ffe_lane_act_s1 <= {FFE_LANES{1'b0}};
      ffe_lane_act_s2 <= {FFE_LANES{1'b0}};
      ffe_lane_act_s3 <= {FFE_LANES{1'b0}};
      ffe_cnt_s1 <= {FFE_WIN_AW{1'b0}};
      ffe_cnt_s2 <= {FFE_WIN_AW{1'b0}};
      ffe_cnt_s3 <= {FFE_WIN_AW{1'b0}};
      ffe_tap0_s1 <= 1'b0;
      ffe_tap0_s2 <= 1'b0;
      ffe_tap0_s3 <= 1'b0;
      ffe_fin_num_s1 <= {PK_NUM_W{1'b0}};
      ffe_fin_num_s2 <= {PK_NUM_W{1'b0}};
      ffe_fin_num_s3 <= {PK_NUM_W{1'b0}};
      ffe_done_s4 <= 1'b0;
      ffe_done_s5 <= 1'b0;
    end else if (dp_restart) begin
      ffe_lane_act_s1 <= {FFE_LANES{1'b0}};
      ffe_lane_act_s2 <= {FFE_LANES{1'b0}};
      ffe_lane_act_s3 <= {FFE_LANES{1'b0}};
      ffe_tap0_s1 <= 1'b0;
      ffe_tap0_s2 <= 1'b0;
      ffe_tap0_s3 <= 1'b0;
      ffe_done_s4 <= 1'b0;
      ffe_done_s5 <= 1'b0;
    end else begin
      ffe_lane_act_s1 <= ffe_lane_act_s0;
      ffe_lane_act_s2 <= ffe_lane_act_s1;
      ffe_lane_act_s3 <= ffe_lane_act_s2;
      ffe_cnt_s1 <= ffe_issue_cnt_s0;
      ffe_cnt_s2 <= ffe_cnt_s1;
      ffe_cnt_s3 <= ffe_cnt_s2;
      ffe_tap0_s1 <= ffe_tap0_s0;
      ffe_tap0_s2 <= ffe_tap0_s1;
      ffe_tap0_s3 <= ffe_tap0_s2;
      ffe_fin_num_s1 <= ffe_win_num;
      ffe_fin_num_s2 <= ffe_fin_num_s1;
      ffe_fin_num_s3 <= ffe_fin_num_s2;
      ffe_done_s4 <= ffe_lane_act_s3[FFE_LANES-1] & (ffe_cnt_s3 == FFE_WIN_LAST);
      ffe_done_s5 <= ffe_done_s4;
    end
  end

  // MULTIPLIER LANES
  // Only lane 0 of the products is read here, the rest is checker view.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FFE_LANES*PK_SMP_W-1:0] ffe_lane_v_s1;
  wire [FFE_LANES*PK_FFE_CW-1:0] ffe_lane_c_s1;
  wire [FFE_LANES*FFE_PROD_W-1:0] ffe_lane_prod_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FFE_LANES*PK_FFE_SUM_W-1:0] ffe_lane_acc_s4;

  genvar lane;
  generate
    for (lane = 0; lane < FFE_LANES; lane = lane + 1) begin : g_lane
      localparam [FFE_LANE_AW-1:0] LANE_ID = lane;
      localparam [FFE_WIN_AW-1:0] FIRST_CNT = (lane == 0) ? 1 : 0;

      wire [FFE_TAP_AW-1:0] tap_s0;
      wire [PK_NUM_W-1:0] tap_num_s0;
      wire [PK_NUM_W-1:0] num_s0;
      wire [PK_FFE_CW-1:0] coef_s0;
      wire [FFE_BUF_AW-1:0] rd_idx_s0;
      wire rd_hit_s0;
      wire [PK_SMP_W-1:0] value_s0;
      reg [PK_SMP_W-1:0] value_s1;
      reg [PK_FFE_CW-1:0] coef_s1;
      wire signed [PK_SMP_W-1:0] mul_v_s1;
      wire signed [FFE_CLO_W:0] mul_clo_s1;
      wire signed [FFE_CHI_W-1:0] mul_chi_s1;
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [FFE_PLO_W-1:0] plo_full_s1;  // low bits drop in the floor
      /* verilator lint_on UNUSEDSIGNAL */
      reg signed [FFE_PLO_SH_W-1:0] plo_s2;
      reg signed [FFE_PHI_W-1:0] phi_s2;
      reg signed [FFE_PROD_W-1:0] prod_s3;
      wire lane_first_s3;
      wire [PK_FFE_SUM_W-1:0] prod_ext_s3;
      wire [PK_FFE_SUM_W-1:0] acc_base_s3;
      reg [PK_FFE_SUM_W-1:0] acc_s4;

      // Slot selection
      assign tap_s0 = {ffe_issue_cnt_s0, LANE_ID};
      assign tap_num_s0 = {{(PK_NUM_W - FFE_TAP_AW) {1'b0}}, tap_s0};

      if (lane == 0) begin : g_shared
        assign ffe_lane_act_s0[lane] = ffe_issue_act_s0 & (ffe_issue_cnt_s0 != {FFE_WIN_AW{1'b0}});
        assign num_s0 = ffe_tap0_s0 ? ffe_win_num : ffe_issue_num_s0 - tap_num_s0;
        assign coef_s0 = ffe_tap0_s0 ? ffe_tap0_coef :
            (cfg_mask[tap_s0] ? bank_coef[tap_s0*PK_FFE_CW+:PK_FFE_CW] : {PK_FFE_CW{1'b0}});
      end else begin : g_window
        assign ffe_lane_act_s0[lane] = ffe_issue_act_s0;
        assign num_s0 = ffe_issue_num_s0 - tap_num_s0;
        assign coef_s0 = cfg_mask[tap_s0] ? bank_coef[tap_s0*PK_FFE_CW+:PK_FFE_CW] :
            {PK_FFE_CW{1'b0}};
      end

      assign ffe_lane_num_s0[lane*PK_NUM_W+:PK_NUM_W] = num_s0;

      // Buffer read with write bypass
      assign rd_idx_s0 = num_s0[FFE_BUF_AW-1:0];
      assign rd_hit_s0 = tr_ip_valid & (tr_ip_num == num_s0);
      assign value_s0 = rd_hit_s0 ? tr_ip_value :
          (ffe_buf_vld[rd_idx_s0] ? ffe_buf_mem[rd_idx_s0] : {PK_SMP_W{1'b0}});

      always @(posedge clk) begin
        value_s1 <= value_s0;
        coef_s1  <= coef_s0;
      end

      assign ffe_lane_v_s1[lane*PK_SMP_W+:PK_SMP_W] = value_s1;
      assign ffe_lane_c_s1[lane*PK_FFE_CW+:PK_FFE_CW] = coef_s1;

      // Product in two stages
      // The coefficient splits at the product shift, so floor(v * c / 2^9)
      // is exactly v * c_high plus floor(v * c_low / 2^9).
      assign mul_v_s1 = value_s1;
      assign mul_clo_s1 = {1'b0, coef_s1[FFE_CLO_W-1:0]};
      assign mul_chi_s1 = coef_s1[PK_FFE_CW-1:FFE_CLO_W];
      assign plo_full_s1 = mul_v_s1 * mul_clo_s1;

      always @(posedge clk) begin
        plo_s2 <= plo_full_s1[FFE_PLO_W-1:PK_FFE_PSH];
        phi_s2 <= mul_v_s1 * mul_chi_s1;
      end

      always @(posedge clk) begin
        prod_s3 <= phi_s2 + {{(FFE_PROD_W - FFE_PLO_SH_W) {plo_s2[FFE_PLO_SH_W-1]}}, plo_s2};
      end

      assign ffe_lane_prod_s3[lane*FFE_PROD_W+:FFE_PROD_W] = prod_s3;

      // Window accumulation
      assign lane_first_s3 = ffe_cnt_s3 == FIRST_CNT;
      assign prod_ext_s3 = {{(PK_FFE_SUM_W - FFE_PROD_W) {prod_s3[FFE_PROD_W-1]}}, prod_s3};
      assign acc_base_s3 = lane_first_s3 ? {PK_FFE_SUM_W{1'b0}} : acc_s4;

      always @(posedge clk) begin
        if (ffe_lane_act_s3[lane]) begin
          acc_s4 <= acc_base_s3 + prod_ext_s3;
        end
      end

      assign ffe_lane_acc_s4[lane*PK_FFE_SUM_W+:PK_FFE_SUM_W] = acc_s4;
    end
  endgenerate

  // WINDOW SUM
  reg [PK_FFE_SUM_W-1:0] ffe_pair0_s5;
  reg [PK_FFE_SUM_W-1:0] ffe_pair1_s5;
  reg [PK_FFE_SUM_W-1:0] ffe_win_sum;  // taps 1..31, held until fin

  always @(posedge clk) begin
    if (ffe_done_s4) begin
      ffe_pair0_s5 <= ffe_lane_acc_s4[0*PK_FFE_SUM_W+:PK_FFE_SUM_W] +
          ffe_lane_acc_s4[1*PK_FFE_SUM_W+:PK_FFE_SUM_W];
      ffe_pair1_s5 <= ffe_lane_acc_s4[2*PK_FFE_SUM_W+:PK_FFE_SUM_W] +
          ffe_lane_acc_s4[3*PK_FFE_SUM_W+:PK_FFE_SUM_W];
    end
  end

  always @(posedge clk) begin
    if (ffe_done_s5) begin
      ffe_win_sum <= ffe_pair0_s5 + ffe_pair1_s5;
    end
  end

  // FINAL SUM AND SATURATION
  wire [FFE_PROD_W-1:0] ffe_tap0_prod_s3;
  wire [PK_FFE_SUM_W-1:0] ffe_total_s3;
  wire [FFE_SAT_W-1:0] ffe_total_top_s3;
  wire ffe_ovf_s3;
  wire [PK_LOOP_W-1:0] ffe_y_s3;
  reg ffe_valid_s4;
  reg ffe_sat_s4;

  assign ffe_tap0_prod_s3 = ffe_lane_prod_s3[FFE_PROD_W-1:0];
  assign ffe_total_s3 = ffe_win_sum +
      {{(PK_FFE_SUM_W - FFE_PROD_W) {ffe_tap0_prod_s3[FFE_PROD_W-1]}}, ffe_tap0_prod_s3};
  assign ffe_total_top_s3 = ffe_total_s3[PK_FFE_SUM_W-1:PK_LOOP_W-1];
  assign ffe_ovf_s3 = ~(&ffe_total_top_s3) & (|ffe_total_top_s3);
  assign ffe_y_s3 = !ffe_ovf_s3 ? ffe_total_s3[PK_LOOP_W-1:0] :
      (ffe_total_s3[PK_FFE_SUM_W-1] ? FFE_Y_MIN : FFE_Y_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ffe_valid_s4 <= 1'b0;
      ffe_sat_s4 <= 1'b0;
      ffe_y <= {PK_LOOP_W{1'b0}};
      ffe_num <= {PK_NUM_W{1'b0}};
    end else if (dp_restart) begin
      ffe_valid_s4 <= 1'b0;
      ffe_sat_s4   <= 1'b0;
    end else begin
      ffe_valid_s4 <= ffe_tap0_s3;
      ffe_sat_s4   <= ffe_tap0_s3 & ffe_ovf_s3;
      if (ffe_tap0_s3) begin
        ffe_y   <= ffe_y_s3;
        ffe_num <= ffe_fin_num_s3;
      end
    end
  end

  // The strobes are masked in the first restart cycle, which the registers
  // have not yet seen.
  always @* begin
    ffe_valid   = ffe_valid_s4 & ~dp_restart;
    ffe_sat_evt = ffe_sat_s4 & ~dp_restart;
  end

endmodule
