// Biquad IIR tail section of the decision feedback loop.
module pk_dfe_biquad (
    clk,
    rst_n,
    dp_restart,
    tail_start,
    tail_input,
    tail_a1,
    tail_a2,
    tail_enable,
    tail_sat_limit,
    tail_gain,
    tail_state,
    tail_sat,
    tail_clear,
    tail_out
);

  `include "pk_defs.vh"
  `include "pk_regmap.vh"

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire dp_restart;
  input wire tail_start;  // pre strobe of the symbol
  input wire [PK_LEV_W-1:0] tail_input;  // X, with tail_start
  input wire [PK_POLE_W-1:0] tail_a1;  // with tail_start
  input wire [PK_POLE_W-1:0] tail_a2;  // with tail_start
  input wire tail_enable;  // window cycle 3
  input wire [PK_TAIL_SAT_LIMIT_W-1:0] tail_sat_limit;  // window cycle 3
  input wire [PK_GAIN_CW-1:0] tail_gain;  // window cycle 4
  output reg [PK_STATE_W-1:0] tail_state;  // s[k] as used in o[k], from cycle 4
  output reg tail_sat;
  output reg tail_clear;
  output reg [PK_TAIL_OUT_W-1:0] tail_out;  // o[k], from cycle 6

  localparam integer HALF_W = PK_STATE_W / 2;
  localparam integer PP_HIGH_W = PK_POLE_W + HALF_W;
  localparam integer PP_LOW_W = PK_POLE_W + HALF_W + 1;
  localparam integer PROD_W = PK_POLE_W + PK_STATE_W;
  localparam integer PSUM_W = PROD_W + 1;
  localparam integer UPD_W = PSUM_W + 1;
  localparam integer IN_SH = PK_POLE_F + PK_STATE_F;  // X 2^16 ahead of the rounding shift
  localparam integer NEXT_W = UPD_W - PK_POLE_F;
  localparam integer OH_W = PK_GAIN_CW + HALF_W;
  localparam integer OL_W = PK_GAIN_CW + HALF_W + 1;
  localparam integer OL_HIGH_W = OL_W - HALF_W;
  localparam integer OSUM_W = OH_W + 2;  // g s / 2^16 rounded up by one, plus the carry bit
  localparam integer CNT_W = PK_TAIL_SAT_LIMIT_W;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam [UPD_W-1:0] RND_HALF = {{(UPD_W - 1) {1'b0}}, 1'b1} << (PK_POLE_F - 1);

  // STAGE VALIDS
  reg tail_v1;
  reg tail_v2;
  reg tail_v3;
  reg tail_v4;
  reg tail_v5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_v1 <= 1'b0;
      tail_v2 <= 1'b0;
      tail_v3 <= 1'b0;
      tail_v4 <= 1'b0;
      tail_v5 <= 1'b0;
    end else if (dp_restart) begin
      tail_v1 <= 1'b0;
      tail_v2 <= 1'b0;
      tail_v3 <= 1'b0;
      tail_v4 <= 1'b0;
      tail_v5 <= 1'b0;
    end else begin
      tail_v1 <= tail_start;
      tail_v2 <= tail_v1;
      tail_v3 <= tail_v2;
      tail_v4 <= tail_v3;
      tail_v5 <= tail_v4;
    end
  end

  // STAGE 1: PARTIAL PRODUCTS OF a1 s[k-1] AND a2 s[k-2]
  // A clear zeroes both stored states for the next symbol, while s[k] stays
  // on the port.
  reg         [PK_STATE_W-1:0] tail_older;  // s[k-1] as kept for the next symbol
  wire        [PK_STATE_W-1:0] tail_kept1 = tail_clear ? {PK_STATE_W{1'b0}} : tail_state;
  wire        [PK_STATE_W-1:0] tail_kept2 = tail_clear ? {PK_STATE_W{1'b0}} : tail_older;
  wire signed [ PK_POLE_W-1:0] tail_mul_a1 = tail_a1;
  wire signed [ PK_POLE_W-1:0] tail_mul_a2 = tail_a2;
  wire signed [    HALF_W-1:0] tail_mul_high1 = tail_kept1[PK_STATE_W-1:HALF_W];
  wire signed [      HALF_W:0] tail_mul_low1 = {1'b0, tail_kept1[HALF_W-1:0]};
  wire signed [    HALF_W-1:0] tail_mul_high2 = tail_kept2[PK_STATE_W-1:HALF_W];
  wire signed [      HALF_W:0] tail_mul_low2 = {1'b0, tail_kept2[HALF_W-1:0]};

  reg signed  [ PP_HIGH_W-1:0] tail_pp_high1_s1;
  reg signed  [  PP_LOW_W-1:0] tail_pp_low1_s1;
  reg signed  [ PP_HIGH_W-1:0] tail_pp_high2_s1;
  reg signed  [  PP_LOW_W-1:0] tail_pp_low2_s1;
  reg         [  PK_LEV_W-1:0] tail_input_s1;

  always @(posedge clk) begin
    if (tail_start) begin
      tail_pp_high1_s1 <= tail_mul_a1 * tail_mul_high1;
      tail_pp_low1_s1  <= tail_mul_a1 * tail_mul_low1;
      tail_pp_high2_s1 <= tail_mul_a2 * tail_mul_high2;
      tail_pp_low2_s1  <= tail_mul_a2 * tail_mul_low2;
      tail_input_s1    <= tail_input;
    end
  end

  // STAGE 2: FULL PRODUCTS
  reg [  PROD_W-1:0] tail_prod1_s2;
  reg [  PROD_W-1:0] tail_prod2_s2;
  reg [PK_LEV_W-1:0] tail_input_s2;

  always @(posedge clk) begin
    if (tail_v1) begin
      tail_prod1_s2 <= {tail_pp_high1_s1, {HALF_W{1'b0}}}
          + {{(PROD_W - PP_LOW_W) {tail_pp_low1_s1[PP_LOW_W-1]}}, tail_pp_low1_s1};
      tail_prod2_s2 <= {tail_pp_high2_s1, {HALF_W{1'b0}}}
          + {{(PROD_W - PP_LOW_W) {tail_pp_low2_s1[PP_LOW_W-1]}}, tail_pp_low2_s1};
      tail_input_s2 <= tail_input_s1;
    end
  end

  // STAGE 3: a1 s[k-1] + a2 s[k-2], EXACT
  reg [  PSUM_W-1:0] tail_psum_s3;
  reg [PK_LEV_W-1:0] tail_input_s3;

  always @(posedge clk) begin
    if (tail_v2) begin
      tail_psum_s3 <= {tail_prod1_s2[PROD_W-1], tail_prod1_s2}
          + {tail_prod2_s2[PROD_W-1], tail_prod2_s2};
      tail_input_s3 <= tail_input_s2;
    end
  end

  // STAGE 4: NEGATE, ROUND, ADD THE INPUT, SATURATE
  // X 2^16 sits above the rounded-off bits, so it joins the rounding constant
  // and the update is one subtract.
  wire [UPD_W-1:0] tail_offset = {
    {(UPD_W - IN_SH - PK_LEV_W) {tail_input_s3[PK_LEV_W-1]}}, tail_input_s3, {IN_SH{1'b0}}
  } | RND_HALF;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [UPD_W-1:0] tail_update = tail_offset - {tail_psum_s3[PSUM_W-1], tail_psum_s3};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NEXT_W-1:0] tail_next = tail_update[UPD_W-1:PK_POLE_F];
  wire tail_ovf =
      tail_next[NEXT_W-1:PK_STATE_W-1] != {(NEXT_W - PK_STATE_W + 1) {tail_next[NEXT_W-1]}};
  wire [PK_STATE_W-1:0] tail_next_sat = tail_ovf ?
      {tail_next[NEXT_W-1], {(PK_STATE_W - 1) {~tail_next[NEXT_W-1]}}} : tail_next[PK_STATE_W-1:0];

  // SATURATION WATCH
  reg [CNT_W-1:0] tail_count_q;  // saturated symbols in a row
  wire [CNT_W-1:0] tail_count_inc = (tail_count_q == CNT_MAX) ? CNT_MAX : tail_count_q + 1'b1;
  wire tail_limit_hit = (tail_sat_limit != {CNT_W{1'b0}}) && (tail_count_inc >= tail_sat_limit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_state   <= {PK_STATE_W{1'b0}};
      tail_older   <= {PK_STATE_W{1'b0}};
      tail_sat     <= 1'b0;
      tail_clear   <= 1'b0;
      tail_count_q <= {CNT_W{1'b0}};
    end else if (dp_restart) begin
      tail_state   <= {PK_STATE_W{1'b0}};
      tail_older   <= {PK_STATE_W{1'b0}};
      tail_sat     <= 1'b0;
      tail_clear   <= 1'b0;
      tail_count_q <= {CNT_W{1'b0}};
    end else if (tail_v3) begin
      if (tail_enable) begin
        tail_state   <= tail_next_sat;
        tail_older   <= tail_kept1;
        tail_sat     <= tail_ovf;
        tail_clear   <= tail_ovf & tail_limit_hit;
        tail_count_q <= (tail_ovf & ~tail_limit_hit) ? tail_count_inc : {CNT_W{1'b0}};
      end else begin
        tail_state   <= {PK_STATE_W{1'b0}};
        tail_older   <= {PK_STATE_W{1'b0}};
        tail_sat     <= 1'b0;
        tail_clear   <= 1'b0;
        tail_count_q <= {CNT_W{1'b0}};
      end
    end
  end

  // STAGE 5: PARTIAL PRODUCTS OF g s[k]
  wire signed [PK_GAIN_CW-1:0] tail_out_gain = tail_gain;
  wire signed [    HALF_W-1:0] tail_out_high = tail_state[PK_STATE_W-1:HALF_W];
  wire signed [      HALF_W:0] tail_out_low = {1'b0, tail_state[HALF_W-1:0]};

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [      OL_W-1:0] tail_ol_full = tail_out_gain * tail_out_low;  // low half drops
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed  [      OH_W-1:0] tail_oh_s5;
  reg         [ OL_HIGH_W-1:0] tail_ol_s5;

  always @(posedge clk) begin
    if (tail_v4) begin
      tail_oh_s5 <= tail_out_gain * tail_out_high;
      tail_ol_s5 <= tail_ol_full[OL_W-1:HALF_W];
    end
  end

  // STAGE 6: OUTPUT ROUNDING
  // rnd(g s, 17) is (g s / 2^16 rounded down, plus one) / 2, with the plus one
  // as a carry on an extra low bit.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OSUM_W-1:0] tail_osum = {tail_oh_s5[OH_W-1], tail_oh_s5, 1'b1}
      + {{(OSUM_W - OL_HIGH_W - 1) {tail_ol_s5[OL_HIGH_W-1]}}, tail_ol_s5, 1'b1};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (tail_v5) begin
      tail_out <= tail_osum[PK_TAIL_OUT_W+1:2];
    end
  end

endmodule
