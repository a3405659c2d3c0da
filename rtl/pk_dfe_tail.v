// First-order IIR tail section of the decision feedback loop.
module pk_dfe_tail (
    clk,
    rst_n,
    dp_restart,
    tail_start,
    tail_input,
    tail_pole,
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
  input wire tail_start;  // pre strobe, window cycle 0
  input wire [PK_LEV_W-1:0] tail_input;  // X, window cycle 0
  input wire [PK_POLE_W-1:0] tail_pole;  // window cycles 0 and 1
  input wire tail_enable;  // window cycle 3
  input wire [PK_TAIL_SAT_LIMIT_W-1:0] tail_sat_limit;  // window cycle 3
  input wire [PK_GAIN_CW-1:0] tail_gain;  // window cycles 4 and 5
  output reg [PK_STATE_W-1:0] tail_state;  // s[k] as used in o[k], from cycle 4
  output wire tail_sat;
  output wire tail_clear;
  output wire [PK_TAIL_OUT_W-1:0] tail_out;  // o[k], from cycle 7

  localparam integer HALF_W = PK_STATE_W / 2;
  localparam integer MUL_B_W = HALF_W + 1;  // signed high half or zero-extended low half
  localparam integer PP_W = PK_POLE_W + MUL_B_W;
  localparam integer PROD_W = PK_POLE_W + PK_STATE_W;
  localparam integer UPD_W = PROD_W + 1;
  localparam integer IN_SH = PK_POLE_F + PK_STATE_F;  // X 2^16 ahead of the rounding shift
  localparam integer NEXT_W = UPD_W - PK_POLE_F;
  localparam [UPD_W-1:0] RND_HALF = {{(UPD_W - 1) {1'b0}}, 1'b1} << (PK_POLE_F - 1);

  // Window cycles, tail_step_q[i] high in cycle i + 1
  localparam integer STEPS = 6;
  localparam integer AT_POLE_LOW = 0;  // cycle 1
  localparam integer AT_ADD_LOW = 1;
  localparam integer AT_UPDATE = 2;
  localparam integer AT_GAIN_HIGH = 3;
  localparam integer AT_GAIN_LOW = 4;
  localparam integer AT_OUT = 5;

  // SCHEDULE
  reg [STEPS-1:0] tail_step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_step_q <= {STEPS{1'b0}};
    end else if (dp_restart) begin
      tail_step_q <= {STEPS{1'b0}};
    end else begin
      tail_step_q <= {tail_step_q[STEPS-2:0], tail_start};
    end
  end

  // SHARED MULTIPLIER
  // One 24 x 17 product per cycle: p s_high, p s_low in cycles 0 and 1, then
  // g s_high, g s_low in cycles 4 and 5. A cleared section keeps s[k] for the
  // port and feeds zero to the next symbol.
  wire tail_use_gain = tail_step_q[AT_GAIN_HIGH] | tail_step_q[AT_GAIN_LOW];
  wire tail_use_low = tail_step_q[AT_POLE_LOW] | tail_step_q[AT_GAIN_LOW];
  wire tail_use_zero = tail_clear & (tail_start | tail_step_q[AT_POLE_LOW]);
  wire tail_mul_on = tail_start | tail_step_q[AT_POLE_LOW] | tail_use_gain;
  wire [PK_STATE_W-1:0] tail_source = tail_use_zero ? {PK_STATE_W{1'b0}} : tail_state;

  wire signed [PK_POLE_W-1:0] tail_mul_a = tail_use_gain ?
      {{(PK_POLE_W - PK_GAIN_CW) {tail_gain[PK_GAIN_CW-1]}}, tail_gain} : tail_pole;
  wire signed [MUL_B_W-1:0] tail_mul_b = tail_use_low ? {1'b0, tail_source[HALF_W-1:0]} :
      {tail_source[PK_STATE_W-1], tail_source[PK_STATE_W-1:HALF_W]};

  reg signed [PP_W-1:0] tail_pp_q;  // the product of the cycle before
  reg [PK_LEV_W-1:0] tail_input_q;

  always @(posedge clk) begin
    if (tail_mul_on) begin
      tail_pp_q <= tail_mul_a * tail_mul_b;
    end
    if (tail_start) begin
      tail_input_q <= tail_input;
    end
  end

  // p s[k-1]
  reg [PROD_W-1:0] tail_acc_q;

  always @(posedge clk) begin
    if (tail_step_q[AT_POLE_LOW]) begin
      tail_acc_q <= {tail_pp_q[PROD_W-HALF_W-1:0], {HALF_W{1'b0}}};
    end else if (tail_step_q[AT_ADD_LOW]) begin
      tail_acc_q <= tail_acc_q + {{(PROD_W - PP_W) {tail_pp_q[PP_W-1]}}, tail_pp_q};
    end
  end

  // STATE UPDATE: ROUND, ADD THE INPUT, SATURATE
  // X 2^16 sits above the rounded-off bits, so it joins the rounding constant
  // and the update is one add.
  wire [UPD_W-1:0] tail_offset = {
    {(UPD_W - IN_SH - PK_LEV_W) {tail_input_q[PK_LEV_W-1]}}, tail_input_q, {IN_SH{1'b0}}
  } | RND_HALF;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [UPD_W-1:0] tail_update = {tail_acc_q[PROD_W-1], tail_acc_q} + tail_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NEXT_W-1:0] tail_next = tail_update[UPD_W-1:PK_POLE_F];
  wire tail_ovf =
      tail_next[NEXT_W-1:PK_STATE_W-1] != {(NEXT_W - PK_STATE_W + 1) {tail_next[NEXT_W-1]}};
  wire [PK_STATE_W-1:0] tail_next_sat = tail_ovf ?
      {tail_next[NEXT_W-1], {(PK_STATE_W - 1) {~tail_next[NEXT_W-1]}}} : tail_next[PK_STATE_W-1:0];

  // STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_state <= {PK_STATE_W{1'b0}};
    end else if (dp_restart) begin
      tail_state <= {PK_STATE_W{1'b0}};
    end else if (tail_step_q[AT_UPDATE]) begin
      tail_state <= tail_enable ? tail_next_sat : {PK_STATE_W{1'b0}};
    end
  end

  // SATURATION WATCH AND OUTPUT ROUNDING
  pk_dfe_tail_out u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .dp_restart  (dp_restart),
      .in_update   (tail_step_q[AT_UPDATE]),
      .in_enable   (tail_enable),
      .in_ovf      (tail_ovf),
      .in_sat_limit(tail_sat_limit),
      .in_shift    ({PK_BQ_SHIFT_W{1'b0}}),
      .in_high     (tail_step_q[AT_GAIN_LOW]),
      .in_low      (tail_step_q[AT_OUT]),
      .in_pp       (tail_pp_q),
      .out_sat     (tail_sat),
      .out_clear   (tail_clear),
      .out_value   (tail_out)
  );

endmodule
