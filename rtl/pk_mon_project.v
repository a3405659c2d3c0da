// Projection of one pole set into the stability region, five cycles from input to result.
module pk_mon_project #(
    parameter integer POLE_W = 24,  // reduced only in the proofs
    parameter integer POLE_F = 22  // pole fraction bits, also the rmax width
) (
    clk,
    in_rmax,
    in_rsq,
    in_k2m1,
    in_inv,
    in_p1,
    in_p2,
    in_a1,
    in_a2,
    out_p1,
    out_p2,
    out_a1,
    out_a2
);

  `include "pk_defs.vh"

  localparam integer RMAX_W = POLE_F;
  localparam integer RSQ_W = 2 * RMAX_W;
  localparam integer INV_W = POLE_W;
  localparam integer HALF_W = POLE_W / 2;
  localparam integer PART_W = HALF_W + RMAX_W;  // half of |a1| times rmax
  localparam integer PROD_W = POLE_W + RMAX_W;  // |a1| * rmax
  localparam integer BOUND_W = RSQ_W + 3;  // rmax^2 + a2 * 2^22, signed
  localparam integer INV_HALF_W = INV_W / 2;
  localparam integer QSUM_W = POLE_W + POLE_F;  // a2 * INV modulo 2^46
  localparam integer QHI_W = QSUM_W - INV_HALF_W;

  input wire clk;
  input wire [RMAX_W-1:0] in_rmax;
  input wire [RSQ_W-1:0] in_rsq;
  input wire [RMAX_W-1:0] in_k2m1;
  input wire [INV_W-1:0] in_inv;
  input wire [POLE_W-1:0] in_p1;
  input wire [POLE_W-1:0] in_p2;
  input wire [POLE_W-1:0] in_a1;
  input wire [POLE_W-1:0] in_a2;
  output wire [POLE_W-1:0] out_p1;
  output wire [POLE_W-1:0] out_p2;
  output wire [POLE_W-1:0] out_a1;
  output wire [POLE_W-1:0] out_a2;

  // DERIVED CONSTANTS
  // The constants stay unchanged for many cycles before a result is used, so
  // they are registered once here and read without stage alignment.
  reg [POLE_W-1:0] mon_rmax_pos_q;
  reg [POLE_W-1:0] mon_rmax_neg_q;
  reg [POLE_W-1:0] mon_k2m1_pos_q;
  reg [POLE_W-1:0] mon_k2m1_neg_q;
  reg [POLE_W-1:0] mon_rmax_m2_q;  // R - 2
  reg [POLE_W-1:0] mon_two_mr_q;  // 2 - R

  always @(posedge clk) begin
    mon_rmax_pos_q <= {2'b00, in_rmax};
    mon_rmax_neg_q <= ~{2'b00, in_rmax} + 1'b1;
    mon_k2m1_pos_q <= {2'b00, in_k2m1};
    mon_k2m1_neg_q <= ~{2'b00, in_k2m1} + 1'b1;
    mon_rmax_m2_q  <= {2'b00, in_rmax} - {{(POLE_W - 2) {1'b0}}, 2'd2};
    mon_two_mr_q   <= {{(POLE_W - 2) {1'b0}}, 2'd2} - {2'b00, in_rmax};
  end

  // STAGE 1: MAGNITUDES
  reg [POLE_W-1:0] mon_p1_s1;
  reg [POLE_W-1:0] mon_p2_s1;
  reg [POLE_W-1:0] mon_a1_s1;
  reg [POLE_W-1:0] mon_a2_s1;
  reg [POLE_W-1:0] mon_p1_mag_s1;
  reg [POLE_W-1:0] mon_p2_mag_s1;
  reg [POLE_W-1:0] mon_a1_mag_s1;
  reg [POLE_W-1:0] mon_a2_mag_s1;

  always @(posedge clk) begin
    mon_p1_s1     <= in_p1;
    mon_p2_s1     <= in_p2;
    mon_a1_s1     <= in_a1;
    mon_a2_s1     <= in_a2;
    mon_p1_mag_s1 <= in_p1[POLE_W-1] ? (~in_p1 + 1'b1) : in_p1;
    mon_p2_mag_s1 <= in_p2[POLE_W-1] ? (~in_p2 + 1'b1) : in_p2;
    mon_a1_mag_s1 <= in_a1[POLE_W-1] ? (~in_a1 + 1'b1) : in_a1;
    mon_a2_mag_s1 <= in_a2[POLE_W-1] ? (~in_a2 + 1'b1) : in_a2;
  end

  // STAGE 2: CLAMP p1, p2, a2 AND |a1| PARTIAL PRODUCTS
  reg [POLE_W-1:0] mon_p1_s2;
  reg [POLE_W-1:0] mon_p2_s2;
  reg [POLE_W-1:0] mon_a1_s2;
  reg [POLE_W-1:0] mon_a2_s2;
  reg [PART_W-1:0] mon_part_hi_s2;
  reg [PART_W-1:0] mon_part_lo_s2;

  always @(posedge clk) begin
    if (mon_p1_mag_s1 > mon_rmax_pos_q) begin
      mon_p1_s2 <= mon_p1_s1[POLE_W-1] ? mon_rmax_neg_q : mon_rmax_pos_q;
    end else begin
      mon_p1_s2 <= mon_p1_s1;
    end
    if (mon_p2_mag_s1 > mon_rmax_pos_q) begin
      mon_p2_s2 <= mon_p2_s1[POLE_W-1] ? mon_rmax_neg_q : mon_rmax_pos_q;
    end else begin
      mon_p2_s2 <= mon_p2_s1;
    end

    // |a2| * 2^22 >= R^2 is |a2| >= ceil(R^2 / 2^22)
    if (mon_a2_mag_s1 > mon_k2m1_pos_q) begin
      mon_a2_s2 <= mon_a2_s1[POLE_W-1] ? mon_k2m1_neg_q : mon_k2m1_pos_q;
    end else begin
      mon_a2_s2 <= mon_a2_s1;
    end

    mon_a1_s2 <= mon_a1_s1;
    mon_part_hi_s2 <= {{RMAX_W{1'b0}}, mon_a1_mag_s1[POLE_W-1:HALF_W]} *
        {{HALF_W{1'b0}}, in_rmax};
    mon_part_lo_s2 <= {{RMAX_W{1'b0}}, mon_a1_mag_s1[HALF_W-1:0]} * {{HALF_W{1'b0}}, in_rmax};
  end

  // STAGE 3: |a1| * R, BOUND AND a2 * INV PARTIAL PRODUCTS
  wire [QHI_W-1:0] mon_a2_hi;
  wire [QSUM_W-1:0] mon_a2_lo;

  reg [POLE_W-1:0] mon_p1_s3;
  reg [POLE_W-1:0] mon_p2_s3;
  reg [POLE_W-1:0] mon_a1_s3;
  reg [POLE_W-1:0] mon_a2_s3;
  reg [PROD_W-1:0] mon_prod_s3;
  reg [BOUND_W-1:0] mon_bound_s3;
  reg [QHI_W-1:0] mon_qpart_hi_s3;
  reg [QSUM_W-1:0] mon_qpart_lo_s3;

  assign mon_a2_hi = {{(QHI_W - POLE_W) {mon_a2_s2[POLE_W-1]}}, mon_a2_s2};
  assign mon_a2_lo = {{(QSUM_W - POLE_W) {mon_a2_s2[POLE_W-1]}}, mon_a2_s2};

  // The new a1 fits 24 bits, so a2 * INV is needed only modulo 2^46 and the
  // signed products can be formed as unsigned ones of that width.
  always @(posedge clk) begin
    mon_p1_s3 <= mon_p1_s2;
    mon_p2_s3 <= mon_p2_s2;
    mon_a1_s3 <= mon_a1_s2;
    mon_a2_s3 <= mon_a2_s2;
    mon_prod_s3 <= {mon_part_hi_s2, {HALF_W{1'b0}}} + {{HALF_W{1'b0}}, mon_part_lo_s2};
    mon_bound_s3    <= {{(BOUND_W - RSQ_W) {1'b0}}, in_rsq} +
        {{(BOUND_W - POLE_W - POLE_F) {mon_a2_s2[POLE_W-1]}}, mon_a2_s2,
         {POLE_F{1'b0}}};
    mon_qpart_hi_s3 <= mon_a2_hi * {{(QHI_W - INV_HALF_W) {1'b0}}, in_inv[INV_W-1:INV_HALF_W]};
    mon_qpart_lo_s3 <= mon_a2_lo * {{(QSUM_W - INV_HALF_W) {1'b0}}, in_inv[INV_HALF_W-1:0]};
  end

  // STAGE 4: a1 CONDITION AND a2 * INV
  reg [POLE_W-1:0] mon_p1_s4;
  reg [POLE_W-1:0] mon_p2_s4;
  reg [POLE_W-1:0] mon_a1_s4;
  reg [POLE_W-1:0] mon_a2_s4;
  reg mon_a1_out_s4;
  // The floor drops the 22 fraction bits of a2 * INV.
  // verilator lint_off UNUSEDSIGNAL
  reg [QSUM_W-1:0] mon_qsum_s4;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    mon_p1_s4     <= mon_p1_s3;
    mon_p2_s4     <= mon_p2_s3;
    mon_a1_s4     <= mon_a1_s3;
    mon_a2_s4     <= mon_a2_s3;
    mon_a1_out_s4 <= $signed({1'b0, mon_prod_s3}) >= $signed(mon_bound_s3);
    mon_qsum_s4   <= {mon_qpart_hi_s3, {INV_HALF_W{1'b0}}} + mon_qpart_lo_s3;
  end

  // STAGE 5: NEW a1
  wire [POLE_W-1:0] mon_step;
  wire [POLE_W-1:0] mon_a1_pos;
  wire [POLE_W-1:0] mon_a1_neg;

  reg  [POLE_W-1:0] mon_p1_s5;
  reg  [POLE_W-1:0] mon_p2_s5;
  reg  [POLE_W-1:0] mon_a1_s5;
  reg  [POLE_W-1:0] mon_a2_s5;

  // |a1| becomes R + floor(a2 * INV / 2^22) - 2 and keeps the sign of a1.
  // With a2 at its negative bound that value can drop below zero, and a1 = 0
  // is taken instead, because it always passes there.
  assign mon_step   = mon_qsum_s4[QSUM_W-1:POLE_F];
  assign mon_a1_pos = mon_rmax_m2_q + mon_step;
  assign mon_a1_neg = mon_two_mr_q - mon_step;

  always @(posedge clk) begin
    mon_p1_s5 <= mon_p1_s4;
    mon_p2_s5 <= mon_p2_s4;
    mon_a2_s5 <= mon_a2_s4;
    if (mon_a1_out_s4 && mon_a1_pos[POLE_W-1]) begin
      mon_a1_s5 <= {POLE_W{1'b0}};
    end else if (mon_a1_out_s4) begin
      mon_a1_s5 <= mon_a1_s4[POLE_W-1] ? mon_a1_neg : mon_a1_pos;
    end else begin
      mon_a1_s5 <= mon_a1_s4;
    end
  end

  assign out_p1 = mon_p1_s5;
  assign out_p2 = mon_p2_s5;
  assign out_a1 = mon_a1_s5;
  assign out_a2 = mon_a2_s5;

endmodule
