// Decision feedback loop, tail sections, slicer and decision port registers.
module pk_dfe #(
    parameter integer BIQUAD_ENABLE = 1
) (
    clk,
    rst_n,
    dp_restart,
    dp_restart_next,
    tr_sym_pre,
    tr_sym_fin,
    ffe_valid,
    ffe_y,
    ffe_num,
    cfg_tail,
    cfg_mask,
    bank_coef,
    bank_gain,
    bank_pole,
    seq_mode,
    seq_ref_sym,
    dec_strobe,
    dec_symbol,
    dec_soft,
    dec_error,
    dfe_err_loop,
    dfe_z_loop,
    dfe_fb_level,
    dfe_sat_evt,
    dfe_tail_valid,
    dfe_tail_state,
    dfe_tail_clear,
    dfe_tail_sat_evt,
    dfe_tail_rb_req
);

  `include "pk_defs.vh"
  `include "pk_regmap.vh"

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire dp_restart;
  input wire dp_restart_next;  // dp_restart of the next cycle
  input wire tr_sym_pre;
  input wire tr_sym_fin;
  input wire ffe_valid;
  input wire [PK_LOOP_W-1:0] ffe_y;
  // The loop reads neither the running number nor the reserved TAIL_CFG bits.
  // verilator lint_off UNUSEDSIGNAL
  input wire [PK_NUM_W-1:0] ffe_num;
  input wire [PK_REG_W-1:0] cfg_tail;  // TAIL_CFG in force
  // verilator lint_on UNUSEDSIGNAL
  input wire [PK_DFE_TAPS-1:0] cfg_mask;
  input wire [PK_DFE_TAPS*PK_DFE_CW-1:0] bank_coef;
  input wire [PK_TAILS*PK_GAIN_CW-1:0] bank_gain;  // g1, g2, gb
  input wire [PK_POLES*PK_POLE_W-1:0] bank_pole;  // p1, p2, a1, a2
  input wire [PK_MODE_W-1:0] seq_mode;
  input wire [PK_SYM_W-1:0] seq_ref_sym;
  output reg dec_strobe;
  output reg [PK_SYM_W-1:0] dec_symbol;
  output reg [PK_SOFT_W-1:0] dec_soft;
  output reg [PK_SOFT_W-1:0] dec_error;
  output reg [PK_LOOP_W-1:0] dfe_err_loop;
  output reg [PK_LOOP_W-1:0] dfe_z_loop;
  output reg [PK_LEV_W-1:0] dfe_fb_level;
  output reg dfe_sat_evt;
  output reg dfe_tail_valid;
  output wire [PK_TAILS*PK_STATE_W-1:0] dfe_tail_state;  // s1, s2, sb
  output wire [PK_TAILS-1:0] dfe_tail_clear;
  output reg dfe_tail_sat_evt;
  output reg dfe_tail_rb_req;

  localparam integer FB_TAPS = PK_DFE_TAPS - 1;  // taps 2 to 16
  localparam integer HISTORY_LEN = PK_DFE_TAPS + 1;  // D(k-17) for a start count of 16
  localparam integer HISTORY_W = HISTORY_LEN * PK_LEV_W;
  localparam integer MAG_W = PK_DFE_CW + 3;  // b times 7
  localparam integer TERM_W = MAG_W + 1;  // 2 b D in F16
  localparam integer SUM_W = TERM_W + 4;  // fifteen tree operands
  localparam integer PAIR_W = PK_TAIL_OUT_W + 1;
  localparam integer TAIL_SUM_W = PK_TAIL_OUT_W + 2;  // three section outputs
  localparam integer QSUM_W = TAIL_SUM_W + 1;
  localparam integer YQ_W = PK_LOOP_W + 1;
  localparam integer ZSUM_W = YQ_W + 1;
  localparam integer WIDE_W = QSUM_W;  // widest value saturated to the loop width
  localparam integer INT_W = PK_LOOP_W - PK_LOOP_F;  // integer bits of a loop value
  localparam integer E_HIGH_W = INT_W + 1;
  localparam integer RND_SH = PK_LOOP_F - PK_SOFT_F;
  localparam integer RND_W = PK_LOOP_W + 1 - RND_SH;
  localparam integer ERR_W = RND_W + 1;
  localparam integer B1_MULTIPLES = 4;  // odd level magnitudes 1, 3, 5, 7
  localparam integer HIST_AW = 5;  // history index 0 to 16
  localparam [2:0] SYM_LOW = 3'd1;  // two-level decision, level -5
  localparam [2:0] SYM_HIGH = 3'd6;  // two-level decision, level +5
  localparam [2:0] SYM_MAX = 3'd7;

  // Schedule bits, bit i high in window cycle i + 1 (the pre cycle is window cycle 0)
  localparam integer SCHED_LEN = 9;
  localparam integer AT_TERMS = 0;
  localparam integer AT_SUM_S3 = 1;
  localparam integer AT_SUM_S4 = 2;
  localparam integer AT_SUM_S5 = 3;
  localparam integer AT_SUM_S6 = 4;
  localparam integer AT_TAIL_VALID = 4;  // every state ready in window cycle 6
  localparam integer AT_TAIL_SAT = 5;
  localparam integer AT_TAIL_PAIR = 6;  // first-order outputs ready in window cycle 7
  localparam integer AT_TAIL_RB = 6;  // request in window cycle 8, after boundary k
  localparam integer AT_TAIL_SUM = 8;  // biquad output ready in window cycle 9

  // SATURATION
  function ovf_loop;
    input [WIDE_W-1:0] value;
    begin
      ovf_loop = value[WIDE_W-1:PK_LOOP_W-1] != {(WIDE_W - PK_LOOP_W + 1) {value[WIDE_W-1]}};
    end
  endfunction

  function [PK_LOOP_W-1:0] sat_loop;
    input [WIDE_W-1:0] value;
    begin
      if (ovf_loop(value)) begin
        sat_loop = {value[WIDE_W-1], {(PK_LOOP_W - 1) {~value[WIDE_W-1]}}};
      end else begin
        sat_loop = value[PK_LOOP_W-1:0];
      end
    end
  endfunction

  function [PK_SOFT_W-1:0] sat_soft;
    input [ERR_W-1:0] value;
    begin
      if (value[ERR_W-1:PK_SOFT_W-1] != {(ERR_W - PK_SOFT_W + 1) {value[ERR_W-1]}}) begin
        sat_soft = {value[ERR_W-1], {(PK_SOFT_W - 1) {~value[ERR_W-1]}}};
      end else begin
        sat_soft = value[PK_SOFT_W-1:0];
      end
    end
  endfunction

  // LEVELS
  // Levels are odd or zero, so bits [2:1] of |D| pick one of 1, 3, 5, 7
  function [1:0] level_magnitude;
    input [PK_LEV_W-1:0] level;
    begin
      level_magnitude = level[PK_LEV_W-1] ? ~level[2:1] : level[2:1];
    end
  endfunction

  // L(d) = 2d - 7
  function [PK_LEV_W-1:0] sym_level;
    input [PK_SYM_W-1:0] sym;
    begin
      sym_level = {~sym[PK_SYM_W-1], sym[PK_SYM_W-2:0], 1'b1};
    end
  endfunction

  // b times 1, 3, 5 or 7 with one add
  function [MAG_W-1:0] tap_magnitude;
    input [PK_DFE_CW-1:0] coef;
    input [1:0] magnitude_select;
    reg [MAG_W-1:0] coef_wide;
    begin
      coef_wide = {{(MAG_W - PK_DFE_CW) {coef[PK_DFE_CW-1]}}, coef};
      case (magnitude_select)
        2'd0: tap_magnitude = coef_wide;
        2'd1: tap_magnitude = {coef_wide[MAG_W-2:0], 1'b0} + coef_wide;
        2'd2: tap_magnitude = {coef_wide[MAG_W-3:0], 2'b00} + coef_wide;
        default: tap_magnitude = {coef_wide[MAG_W-4:0], 3'b000} - coef_wide;
      endcase
    end
  endfunction

  // PAM-8 decision from floor(z / 2^17) + 4
  function [PK_SYM_W-1:0] slice_data;
    input [INT_W-1:0] offset;
    begin
      if (offset[INT_W-1]) begin
        slice_data = {PK_SYM_W{1'b0}};
      end else if (|offset[INT_W-2:PK_SYM_W]) begin
        slice_data = SYM_MAX;
      end else begin
        slice_data = offset[PK_SYM_W-1:0];
      end
    end
  endfunction

  // INPUT STROBES
  wire dfe_pre = tr_sym_pre & ~dp_restart;
  wire dfe_fin = tr_sym_fin & ~dp_restart;
  wire dfe_ffe = ffe_valid & ~dp_restart;

  // SCHEDULE
  reg [SCHED_LEN-1:0] dfe_sched_q;
  reg dfe_fin_s17;
  reg dfe_valid_s21;
  reg dfe_valid_s22;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfe_sched_q   <= {SCHED_LEN{1'b0}};
      dfe_fin_s17   <= 1'b0;
      dfe_valid_s21 <= 1'b0;
      dfe_valid_s22 <= 1'b0;
    end else if (dp_restart) begin
      dfe_sched_q   <= {SCHED_LEN{1'b0}};
      dfe_fin_s17   <= 1'b0;
      dfe_valid_s21 <= 1'b0;
      dfe_valid_s22 <= 1'b0;
    end else begin
      dfe_sched_q   <= {dfe_sched_q[SCHED_LEN-2:0], dfe_pre};
      dfe_fin_s17   <= dfe_fin;
      dfe_valid_s21 <= dfe_ffe;
      dfe_valid_s22 <= dfe_valid_s21;
    end
  end

  // FEEDBACK HISTORY
  reg  [     HISTORY_W-1:0] dfe_history;  // D(k-1) in the low nibble, D(k-17) in the high one

  // WINDOW: LEVEL SNAPSHOT AND TAP TERMS
  // At 16-cycle spacing pre meets the fin of the symbol before, whose decision
  // is still in flight, so the newest history entry is then already D(k-2).
  // A negative term leaves this stage in ones' complement and gets its +1 as a
  // carry in the first tree level, so the product takes two stages.
  wire [FB_TAPS*TERM_W-1:0] dfe_term;
  wire [       FB_TAPS-1:0] dfe_negative;

  genvar tap;
  generate
    for (tap = 0; tap < FB_TAPS; tap = tap + 1) begin : g_tap
      reg  [ PK_LEV_W-1:0] level_s1;
      wire [PK_DFE_CW-1:0] coef = bank_coef[(tap+1)*PK_DFE_CW+:PK_DFE_CW];
      wire                 on = level_s1[0] & cfg_mask[tap+1];
      wire [    MAG_W-1:0] magnitude = tap_magnitude(coef, level_magnitude(level_s1));

      always @(posedge clk) begin
        if (dfe_pre) begin
          if (dfe_fin) begin
            level_s1 <= dfe_history[tap*PK_LEV_W+:PK_LEV_W];
          end else begin
            level_s1 <= dfe_history[(tap+1)*PK_LEV_W+:PK_LEV_W];
          end
        end
      end

      assign dfe_negative[tap] = on & level_s1[PK_LEV_W-1];
      assign dfe_term[tap*TERM_W+:TERM_W] = on ? {magnitude, 1'b0} ^ {TERM_W{dfe_negative[tap]}}
          : {TERM_W{1'b0}};
    end
  endgenerate

  reg [FB_TAPS*TERM_W-1:0] dfe_term_s2;
  reg [       FB_TAPS-1:0] dfe_negative_s2;
  reg [     PK_DFE_CW-1:0] dfe_b1_s2;

  always @(posedge clk) begin
    if (dfe_sched_q[AT_TERMS]) begin
      dfe_term_s2 <= dfe_term;
      dfe_negative_s2 <= dfe_negative;
      dfe_b1_s2 <= cfg_mask[0] ? bank_coef[PK_DFE_CW-1:0] : {PK_DFE_CW{1'b0}};
    end
  end

  // WINDOW: ADDER TREE
  // The sixteenth operand is a constant zero that pairs with tap 16
  wire [PK_DFE_TAPS*TERM_W-1:0] dfe_operand = {{TERM_W{1'b0}}, dfe_term_s2};
  wire [       PK_DFE_TAPS-1:0] dfe_operand_negative = {1'b0, dfe_negative_s2};
  wire [           8*SUM_W-1:0] dfe_sum1;
  wire [           4*SUM_W-1:0] dfe_sum2;
  wire [           2*SUM_W-1:0] dfe_sum3;
  reg  [           8*SUM_W-1:0] dfe_sum_s3;
  reg  [           4*SUM_W-1:0] dfe_sum_s4;
  reg  [           2*SUM_W-1:0] dfe_sum_s5;
  reg  [             SUM_W-1:0] dfe_fb_sum_s6;  // taps 2 to 16, held until fin

  genvar node;
  generate
    for (node = 0; node < 8; node = node + 1) begin : g_sum1
      wire [TERM_W-1:0] left = dfe_operand[2*node*TERM_W+:TERM_W];
      wire [TERM_W-1:0] right = dfe_operand[(2*node+1)*TERM_W+:TERM_W];
      wire [       1:0] carry = {1'b0, dfe_operand_negative[2*node]}
          + {1'b0, dfe_operand_negative[2*node+1]};
      assign dfe_sum1[node*SUM_W+:SUM_W] = {{(SUM_W - TERM_W) {left[TERM_W-1]}}, left}
          + {{(SUM_W - TERM_W) {right[TERM_W-1]}}, right} + {{(SUM_W - 2) {1'b0}}, carry};
    end
    for (node = 0; node < 4; node = node + 1) begin : g_sum2
      assign dfe_sum2[node*SUM_W+:SUM_W] = dfe_sum_s3[2*node*SUM_W+:SUM_W]
          + dfe_sum_s3[(2*node+1)*SUM_W+:SUM_W];
    end
    for (node = 0; node < 2; node = node + 1) begin : g_sum3
      assign dfe_sum3[node*SUM_W+:SUM_W] = dfe_sum_s4[2*node*SUM_W+:SUM_W]
          + dfe_sum_s4[(2*node+1)*SUM_W+:SUM_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (dfe_sched_q[AT_SUM_S3]) begin
      dfe_sum_s3 <= dfe_sum1;
    end
    if (dfe_sched_q[AT_SUM_S4]) begin
      dfe_sum_s4 <= dfe_sum2;
    end
    if (dfe_sched_q[AT_SUM_S5]) begin
      dfe_sum_s5 <= dfe_sum3;
    end
    if (dfe_sched_q[AT_SUM_S6]) begin
      dfe_fb_sum_s6 <= dfe_sum_s5[SUM_W-1:0] + dfe_sum_s5[2*SUM_W-1:SUM_W];
    end
  end

  // TAIL SECTIONS
  // X = D(k - N - 1) is taken at pre, with the history one entry short when
  // the decision of symbol k - 1 is still in flight.
  function [PK_LEV_W-1:0] tail_level;
    input [HISTORY_W-1:0] history;
    input [PK_TAIL_N_W-1:0] start_minus_one;
    input in_flight;
    reg [HIST_AW-1:0] index;
    begin
      index = {{(HIST_AW - PK_TAIL_N_W) {1'b0}}, start_minus_one}
          + {{(HIST_AW - 1) {1'b0}}, ~in_flight};
      tail_level = history[index*PK_LEV_W+:PK_LEV_W];
    end
  endfunction

  wire [PK_LEV_W-1:0] dfe_x1 = tail_level(
      dfe_history, cfg_tail[PK_TAIL_N1_LSB+:PK_TAIL_N_W], dfe_fin
  );
  wire [PK_LEV_W-1:0] dfe_x2 = tail_level(
      dfe_history, cfg_tail[PK_TAIL_N2_LSB+:PK_TAIL_N_W], dfe_fin
  );
  wire [PK_TAIL_SAT_LIMIT_W-1:0] dfe_sat_limit =
      cfg_tail[PK_TAIL_SAT_LIMIT_LSB+:PK_TAIL_SAT_LIMIT_W];

  wire [PK_STATE_W-1:0] dfe_s1;
  wire [PK_STATE_W-1:0] dfe_s2;
  wire [PK_STATE_W-1:0] dfe_sb;
  wire [PK_TAILS-1:0] dfe_tail_sat;
  wire [PK_TAIL_OUT_W-1:0] dfe_o1;
  wire [PK_TAIL_OUT_W-1:0] dfe_o2;
  wire [PK_TAIL_OUT_W-1:0] dfe_ob;

  pk_dfe_tail u_tail1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_restart    (dp_restart),
      .tail_start    (dfe_pre),
      .tail_input    (dfe_x1),
      .tail_pole     (bank_pole[0*PK_POLE_W+:PK_POLE_W]),
      .tail_enable   (cfg_tail[PK_TAIL_T1_EN]),
      .tail_sat_limit(dfe_sat_limit),
      .tail_gain     (bank_gain[0*PK_GAIN_CW+:PK_GAIN_CW]),
      .tail_state    (dfe_s1),
      .tail_sat      (dfe_tail_sat[0]),
      .tail_clear    (dfe_tail_clear[0]),
      .tail_out      (dfe_o1)
  );

  pk_dfe_tail u_tail2 (
      .clk           (clk),
      .rst_n         (rst_n),
      .dp_restart    (dp_restart),
      .tail_start    (dfe_pre),
      .tail_input    (dfe_x2),
      .tail_pole     (bank_pole[1*PK_POLE_W+:PK_POLE_W]),
      .tail_enable   (cfg_tail[PK_TAIL_T2_EN]),
      .tail_sat_limit(dfe_sat_limit),
      .tail_gain     (bank_gain[1*PK_GAIN_CW+:PK_GAIN_CW]),
      .tail_state    (dfe_s2),
      .tail_sat      (dfe_tail_sat[1]),
      .tail_clear    (dfe_tail_clear[1]),
      .tail_out      (dfe_o2)
  );

  generate
    if (BIQUAD_ENABLE != 0) begin : g_biquad
      wire [PK_LEV_W-1:0] dfe_xb = tail_level(
          dfe_history, cfg_tail[PK_TAIL_NB_LSB+:PK_TAIL_N_W], dfe_fin
      );

      pk_dfe_biquad u_biquad (
          .clk           (clk),
          .rst_n         (rst_n),
          .dp_restart    (dp_restart),
          .tail_start    (dfe_pre),
          .tail_input    (dfe_xb),
          .tail_shift    (cfg_tail[PK_TAIL_BQ_SHIFT_LSB+:PK_BQ_SHIFT_W]),
          .tail_a1       (bank_pole[2*PK_POLE_W+:PK_POLE_W]),
          .tail_a2       (bank_pole[3*PK_POLE_W+:PK_POLE_W]),
          .tail_enable   (cfg_tail[PK_TAIL_TB_EN]),
          .tail_sat_limit(dfe_sat_limit),
          .tail_gain     (bank_gain[2*PK_GAIN_CW+:PK_GAIN_CW]),
          .tail_state    (dfe_sb),
          .tail_sat      (dfe_tail_sat[2]),
          .tail_clear    (dfe_tail_clear[2]),
          .tail_out      (dfe_ob)
      );
    end else begin : g_no_biquad
      // The biquad gain and coefficients read as zero in this build
      /* verilator lint_off UNUSEDSIGNAL */
      wire dfe_biquad_unused = ^{
        bank_gain[2*PK_GAIN_CW+:PK_GAIN_CW], bank_pole[2*PK_POLE_W+:2*PK_POLE_W]
      };
      /* verilator lint_on UNUSEDSIGNAL */

      assign dfe_sb            = {PK_STATE_W{1'b0}};
      assign dfe_tail_sat[2]   = 1'b0;
      assign dfe_tail_clear[2] = 1'b0;
      assign dfe_ob            = {PK_TAIL_OUT_W{1'b0}};
    end
  endgenerate

  assign dfe_tail_state = {dfe_sb, dfe_s2, dfe_s1};

  // TAIL SUM
  reg [PAIR_W-1:0] dfe_tail_pair_s8;
  reg [TAIL_SUM_W-1:0] dfe_tail_sum_s10;  // T_k, held until fin

  always @(posedge clk) begin
    if (dfe_sched_q[AT_TAIL_PAIR]) begin
      dfe_tail_pair_s8 <= {dfe_o1[PK_TAIL_OUT_W-1], dfe_o1} + {dfe_o2[PK_TAIL_OUT_W-1], dfe_o2};
    end
    if (dfe_sched_q[AT_TAIL_SUM]) begin
      dfe_tail_sum_s10 <= {dfe_tail_pair_s8[PAIR_W-1], dfe_tail_pair_s8}
          + {{(TAIL_SUM_W - PK_TAIL_OUT_W) {dfe_ob[PK_TAIL_OUT_W-1]}}, dfe_ob};
    end
  end

  // TAIL EVENTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfe_tail_valid   <= 1'b0;
      dfe_tail_sat_evt <= 1'b0;
      dfe_tail_rb_req  <= 1'b0;
    end else if (dp_restart) begin
      dfe_tail_valid   <= 1'b0;
      dfe_tail_sat_evt <= 1'b0;
      dfe_tail_rb_req  <= 1'b0;
    end else begin
      dfe_tail_valid   <= dfe_sched_q[AT_TAIL_VALID] & ~dp_restart_next;
      dfe_tail_sat_evt <= dfe_sched_q[AT_TAIL_SAT] & (|dfe_tail_sat) & ~dp_restart_next;
      dfe_tail_rb_req  <= dfe_sched_q[AT_TAIL_RB] & (|dfe_tail_clear) & ~dp_restart_next;
    end
  end

  // FIN: q SUM AND b1 MULTIPLES
  wire                           dfe_b1_sign = dfe_b1_s2[PK_DFE_CW-1];
  wire [B1_MULTIPLES*TERM_W-1:0] dfe_b1_minus;
  reg  [             QSUM_W-1:0] dfe_qsum_s17;
  reg  [B1_MULTIPLES*TERM_W-1:0] dfe_b1_plus_s17;  // 2 b1 L for L = 1, 3, 5, 7
  reg  [          PK_LOOP_W-1:0] dfe_q_s18;
  reg                            dfe_q_sat_s18;
  reg  [B1_MULTIPLES*TERM_W-1:0] dfe_b1_minus_s18;  // 2 b1 L for L = -1, -3, -5, -7

  generate
    for (node = 0; node < B1_MULTIPLES; node = node + 1) begin : g_b1_minus
      assign dfe_b1_minus[node*TERM_W+:TERM_W] = {TERM_W{1'b0}}
          - dfe_b1_plus_s17[node*TERM_W+:TERM_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (dfe_fin) begin
      dfe_qsum_s17 <= {{(QSUM_W - SUM_W) {dfe_fb_sum_s6[SUM_W-1]}}, dfe_fb_sum_s6}
          + {dfe_tail_sum_s10[TAIL_SUM_W-1], dfe_tail_sum_s10};
      dfe_b1_plus_s17[TERM_W-1:0] <= {{3{dfe_b1_sign}}, dfe_b1_s2, 1'b0};
      dfe_b1_plus_s17[2*TERM_W-1:TERM_W] <= {{3{dfe_b1_sign}}, dfe_b1_s2, 1'b0}
          + {{2{dfe_b1_sign}}, dfe_b1_s2, 2'b00};
      dfe_b1_plus_s17[3*TERM_W-1:2*TERM_W] <= {{3{dfe_b1_sign}}, dfe_b1_s2, 1'b0}
          + {dfe_b1_sign, dfe_b1_s2, 3'b000};
      dfe_b1_plus_s17[4*TERM_W-1:3*TERM_W] <= {dfe_b1_s2, 4'b0000}
          - {{3{dfe_b1_sign}}, dfe_b1_s2, 1'b0};
    end
  end

  // q SATURATION AND NEGATIVE b1 MULTIPLES
  always @(posedge clk) begin
    if (dfe_fin_s17) begin
      dfe_q_s18        <= sat_loop(dfe_qsum_s17);
      dfe_q_sat_s18    <= ovf_loop(dfe_qsum_s17);
      dfe_b1_minus_s18 <= dfe_b1_minus;
    end
  end

  // LOOP STAGE 1: y - q AND THE b1 TERM OF D(k-1)
  wire [PK_LEV_W-1:0] dfe_last_level = dfe_history[PK_LEV_W-1:0];
  wire [1:0] dfe_last_magnitude = level_magnitude(dfe_last_level);
  wire [  TERM_W-1:0] dfe_b1_term = ~dfe_last_level[0] ? {TERM_W{1'b0}}
      : dfe_last_level[PK_LEV_W-1] ? dfe_b1_minus_s18[dfe_last_magnitude*TERM_W+:TERM_W]
      : dfe_b1_plus_s17[dfe_last_magnitude*TERM_W+:TERM_W];

  reg [YQ_W-1:0] dfe_yq_s21;
  reg [TERM_W-1:0] dfe_b1_term_s21;
  reg dfe_q_sat_s21;
  reg [PK_MODE_W-1:0] dfe_mode_s21;
  reg [PK_SYM_W-1:0] dfe_ref_s21;

  always @(posedge clk) begin
    if (dfe_ffe) begin
      dfe_yq_s21      <= {ffe_y[PK_LOOP_W-1], ffe_y} - {dfe_q_s18[PK_LOOP_W-1], dfe_q_s18};
      dfe_b1_term_s21 <= dfe_b1_term;
      dfe_q_sat_s21   <= dfe_q_sat_s18;
      dfe_mode_s21    <= seq_mode;
      dfe_ref_s21     <= seq_ref_sym;
    end
  end

  // LOOP STAGE 2: z
  wire [ZSUM_W-1:0] dfe_zsum = {dfe_yq_s21[YQ_W-1], dfe_yq_s21}
      - {{(ZSUM_W - TERM_W) {dfe_b1_term_s21[TERM_W-1]}}, dfe_b1_term_s21};
  wire [WIDE_W-1:0] dfe_zsum_wide = {{(WIDE_W - ZSUM_W) {dfe_zsum[ZSUM_W-1]}}, dfe_zsum};

  reg [PK_LOOP_W-1:0] dfe_z_s22;
  reg dfe_z_sat_s22;
  reg dfe_q_sat_s22;
  reg [PK_MODE_W-1:0] dfe_mode_s22;
  reg [PK_SYM_W-1:0] dfe_ref_s22;

  always @(posedge clk) begin
    if (dfe_valid_s21) begin
      dfe_z_s22     <= sat_loop(dfe_zsum_wide);
      dfe_z_sat_s22 <= ovf_loop(dfe_zsum_wide);
      dfe_q_sat_s22 <= dfe_q_sat_s21;
      dfe_mode_s22  <= dfe_mode_s21;
      dfe_ref_s22   <= dfe_ref_s21;
    end
  end

  // SLICER
  // Codes other than TRAIN and DATA decide like BLIND
  wire [INT_W-1:0] dfe_d8_offset_s22 = {dfe_z_s22[PK_LOOP_W-1], dfe_z_s22[PK_LOOP_W-1:PK_LOOP_F+1]}
      + {{(INT_W - 3) {1'b0}}, 3'd4};
  wire [PK_SYM_W-1:0] dfe_d8_s22 = slice_data(dfe_d8_offset_s22);
  wire [PK_SYM_W-1:0] dfe_d2_s22 = dfe_z_s22[PK_LOOP_W-1] ? SYM_LOW : SYM_HIGH;
  wire dfe_data_s22 = dfe_mode_s22 == PK_MODE_DATA;
  wire dfe_train_s22 = dfe_mode_s22 == PK_MODE_TRAIN;
  wire [PK_SYM_W-1:0] dfe_sym_s22 = dfe_data_s22 ? dfe_d8_s22 : dfe_d2_s22;
  wire [PK_SYM_W-1:0] dfe_ref_sym_s22 = dfe_data_s22 ? dfe_d8_s22
      : dfe_train_s22 ? dfe_ref_s22 : dfe_d2_s22;

  // ERROR AND PORT ROUNDING
  // The rounded error is the rounded z minus the reference, because the
  // reference has no fraction bits. A saturated e clamps the port value anyway.
  wire [PK_LEV_W-1:0] dfe_level_s22 = sym_level(dfe_ref_sym_s22);
  wire [E_HIGH_W-1:0] dfe_e_high_s22 = {dfe_z_s22[PK_LOOP_W-1], dfe_z_s22[PK_LOOP_W-1:PK_LOOP_F]}
      - {{(E_HIGH_W - PK_LEV_W) {dfe_level_s22[PK_LEV_W-1]}}, dfe_level_s22};
  wire [WIDE_W-1:0] dfe_e_wide_s22 = {
    {(WIDE_W - E_HIGH_W - PK_LOOP_F) {dfe_e_high_s22[E_HIGH_W-1]}},
    dfe_e_high_s22,
    dfe_z_s22[PK_LOOP_F-1:0]
  };
  wire [RND_W-1:0] dfe_z_rnd_s22 = {dfe_z_s22[PK_LOOP_W-1], dfe_z_s22[PK_LOOP_W-1:RND_SH]}
      + {{(RND_W - 1) {1'b0}}, dfe_z_s22[RND_SH-1]};
  wire [ERR_W-1:0] dfe_e_rnd_s22 = {dfe_z_rnd_s22[RND_W-1], dfe_z_rnd_s22}
      - {{(ERR_W - PK_LEV_W - RND_SH) {dfe_level_s22[PK_LEV_W-1]}}, dfe_level_s22, {RND_SH{1'b0}}};

  wire [PK_SOFT_W-1:0] dfe_soft_s22 = sat_soft({dfe_z_rnd_s22[RND_W-1], dfe_z_rnd_s22});
  wire [PK_SOFT_W-1:0] dfe_error_s22 = sat_soft(dfe_e_rnd_s22);
  wire [PK_LOOP_W-1:0] dfe_e_s22 = sat_loop(dfe_e_wide_s22);
  wire dfe_sat_s22 = dfe_q_sat_s22 | dfe_z_sat_s22 | ovf_loop(dfe_e_wide_s22);

  // OUTPUT REGISTERS AND HISTORY
  // The strobes look one cycle ahead at restart, so that they fall in the
  // first restart cycle straight from their flops. The symbol they drop loads
  // nothing, so the ports and loop values keep the last decision in that cycle.
  wire dfe_emit_s22 = dfe_valid_s22 & ~dp_restart_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfe_history  <= {HISTORY_W{1'b0}};
      dec_strobe   <= 1'b0;
      dfe_sat_evt  <= 1'b0;
      dec_symbol   <= {PK_SYM_W{1'b0}};
      dec_soft     <= {PK_SOFT_W{1'b0}};
      dec_error    <= {PK_SOFT_W{1'b0}};
      dfe_err_loop <= {PK_LOOP_W{1'b0}};
      dfe_z_loop   <= {PK_LOOP_W{1'b0}};
      dfe_fb_level <= {PK_LEV_W{1'b0}};
    end else if (dp_restart) begin
      dfe_history  <= {HISTORY_W{1'b0}};
      dec_strobe   <= 1'b0;
      dfe_sat_evt  <= 1'b0;
      dec_symbol   <= {PK_SYM_W{1'b0}};
      dec_soft     <= {PK_SOFT_W{1'b0}};
      dec_error    <= {PK_SOFT_W{1'b0}};
      dfe_err_loop <= {PK_LOOP_W{1'b0}};
      dfe_z_loop   <= {PK_LOOP_W{1'b0}};
      dfe_fb_level <= {PK_LEV_W{1'b0}};
    end else begin
      dec_strobe  <= dfe_emit_s22;
      dfe_sat_evt <= dfe_emit_s22 & dfe_sat_s22;
      if (dfe_emit_s22) begin
        dfe_history  <= {dfe_history[HISTORY_W-PK_LEV_W-1:0], dfe_level_s22};
        dec_symbol   <= dfe_sym_s22;
        dec_soft     <= dfe_soft_s22;
        dec_error    <= dfe_error_s22;
        dfe_err_loop <= dfe_e_s22;
        dfe_z_loop   <= dfe_z_s22;
        dfe_fb_level <= dfe_level_s22;
      end
    end
  end

endmodule
