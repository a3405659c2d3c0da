// Saturation watch and output rounding shared by the tail sections.
module pk_dfe_tail_out (
    clk,
    rst_n,
    dp_restart,
    in_update,
    in_enable,
    in_ovf,
    in_sat_limit,
    in_shift,
    in_high,
    in_low,
    in_pp,
    out_sat,
    out_clear,
    out_value
);

  `include "pk_defs.vh"
  `include "pk_regmap.vh"

  localparam integer HALF_W = PK_STATE_W / 2;
  localparam integer MUL_B_W = HALF_W + 1;  // signed high half or zero-extended low half
  localparam integer PP_W = PK_POLE_W + MUL_B_W;
  localparam integer OH_W = PK_GAIN_CW + HALF_W;
  localparam integer LSH_W = 5;
  localparam [LSH_W-1:0] LOW_SH = HALF_W[LSH_W-1:0];
  localparam integer OSUM_W = OH_W + PK_BQ_SHIFT_MAX + 2;  // floor(g s / 2^(16 - B)) + 1
  localparam integer CNT_W = PK_TAIL_SAT_LIMIT_W;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire dp_restart;
  input wire in_update;  // state update cycle of the section
  input wire in_enable;
  input wire in_ovf;  // the state update saturates
  input wire [CNT_W-1:0] in_sat_limit;
  input wire [PK_BQ_SHIFT_W-1:0] in_shift;  // B, state S32F(16 - B)
  input wire in_high;  // in_pp holds g s_high
  input wire in_low;  // in_pp holds g s_low
  input wire [PP_W-1:0] in_pp;
  output reg out_sat;
  output reg out_clear;
  output reg [PK_TAIL_OUT_W-1:0] out_value;

  // SATURATION WATCH
  reg [CNT_W-1:0] tail_count_q;  // saturated symbols in a row
  wire [CNT_W-1:0] tail_count_inc = (tail_count_q == CNT_MAX) ? CNT_MAX : tail_count_q + 1'b1;
  wire tail_limit_hit = (in_sat_limit != {CNT_W{1'b0}}) && (tail_count_inc >= in_sat_limit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sat      <= 1'b0;
      out_clear    <= 1'b0;
      tail_count_q <= {CNT_W{1'b0}};
    end else if (dp_restart) begin
      out_sat      <= 1'b0;
      out_clear    <= 1'b0;
      tail_count_q <= {CNT_W{1'b0}};
    end else if (in_update) begin
      if (in_enable) begin
        out_sat      <= in_ovf;
        out_clear    <= in_ovf & tail_limit_hit;
        tail_count_q <= (in_ovf & ~tail_limit_hit) ? tail_count_inc : {CNT_W{1'b0}};
      end else begin
        out_sat      <= 1'b0;
        out_clear    <= 1'b0;
        tail_count_q <= {CNT_W{1'b0}};
      end
    end
  end

  // OUTPUT ROUNDING
  // rnd(g s, 17 - B) is (floor(g s / 2^(16 - B)) + 1) / 2 rounded down. g s_high
  // sits 16 bits up, so floor(g s / 2^(16 - B)) is g s_high 2^B plus g s_low
  // shifted down by 16 - B.
  reg [OH_W-1:0] tail_oh_q;  // g s_high

  always @(posedge clk) begin
    if (in_high) begin
      tail_oh_q <= in_pp[OH_W-1:0];
    end
  end

  wire signed [OSUM_W-1:0] tail_oh_ext = {{(OSUM_W - OH_W) {tail_oh_q[OH_W-1]}}, tail_oh_q};
  wire signed [OSUM_W-1:0] tail_ol_ext = {{(OSUM_W - PP_W) {in_pp[PP_W-1]}}, in_pp};
  wire [LSH_W-1:0] tail_low_shift = LOW_SH - {{(LSH_W - PK_BQ_SHIFT_W) {1'b0}}, in_shift};
  wire signed [OSUM_W-1:0] tail_oh_up = tail_oh_ext <<< in_shift;
  wire signed [OSUM_W-1:0] tail_ol_down = tail_ol_ext >>> tail_low_shift;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OSUM_W-1:0] tail_osum = tail_oh_up + tail_ol_down + {{(OSUM_W - 1) {1'b0}}, 1'b1};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (in_low) begin
      out_value <= tail_osum[PK_TAIL_OUT_W:1];
    end
  end

endmodule
