// Exact stability region test of one pole set, four cycles from input to result.
module pk_mon_region #(
    parameter integer POLE_W = 24,  // reduced only in the proofs
    parameter integer POLE_F = 22  // pole fraction bits, also the rmax width
) (
    clk,
    in_rmax,
    in_rsq,
    in_p1,
    in_p2,
    in_a1,
    in_a2,
    out_pass
);

  `include "pk_defs.vh"

  localparam integer RMAX_W = POLE_F;
  localparam integer RSQ_W = 2 * RMAX_W;
  localparam integer HALF_W = POLE_W / 2;
  localparam integer PART_W = HALF_W + RMAX_W;  // half of |a1| times rmax
  localparam integer PROD_W = POLE_W + RMAX_W;  // |a1| * rmax
  localparam integer BOUND_W = RSQ_W + 3;  // rmax^2 + a2 * 2^22, signed

  input wire clk;
  input wire [RMAX_W-1:0] in_rmax;
  input wire [RSQ_W-1:0] in_rsq;
  input wire [POLE_W-1:0] in_p1;
  input wire [POLE_W-1:0] in_p2;
  input wire [POLE_W-1:0] in_a1;
  input wire [POLE_W-1:0] in_a2;
  output wire out_pass;

  // STAGE 1: MAGNITUDES AND BOUND
  wire [POLE_W-1:0] mon_p1_mag;
  wire [POLE_W-1:0] mon_p2_mag;
  wire [POLE_W-1:0] mon_a1_mag;
  wire [POLE_W-1:0] mon_a2_mag;
  wire [BOUND_W-1:0] mon_bound;

  reg [POLE_W-1:0] mon_p1_mag_s1;
  reg [POLE_W-1:0] mon_p2_mag_s1;
  reg [POLE_W-1:0] mon_a1_mag_s1;
  reg [POLE_W-1:0] mon_a2_mag_s1;
  reg [BOUND_W-1:0] mon_bound_s1;
  reg [RMAX_W-1:0] mon_rmax_s1;
  reg [RSQ_W-1:0] mon_rsq_s1;

  // A magnitude of -2^23 is 2^23, which still fits the unsigned word.
  assign mon_p1_mag = in_p1[POLE_W-1] ? (~in_p1 + 1'b1) : in_p1;
  assign mon_p2_mag = in_p2[POLE_W-1] ? (~in_p2 + 1'b1) : in_p2;
  assign mon_a1_mag = in_a1[POLE_W-1] ? (~in_a1 + 1'b1) : in_a1;
  assign mon_a2_mag = in_a2[POLE_W-1] ? (~in_a2 + 1'b1) : in_a2;
  assign mon_bound = {{(BOUND_W - RSQ_W) {1'b0}}, in_rsq} +
      {{(BOUND_W - POLE_W - POLE_F) {in_a2[POLE_W-1]}}, in_a2, {POLE_F{1'b0}}};

  always @(posedge clk) begin
    mon_p1_mag_s1 <= mon_p1_mag;
    mon_p2_mag_s1 <= mon_p2_mag;
    mon_a1_mag_s1 <= mon_a1_mag;
    mon_a2_mag_s1 <= mon_a2_mag;
    mon_bound_s1  <= mon_bound;
    mon_rmax_s1   <= in_rmax;
    mon_rsq_s1    <= in_rsq;
  end

  // STAGE 2: PARTIAL PRODUCTS AND FIRST-ORDER TESTS
  reg [PART_W-1:0] mon_part_hi_s2;
  reg [PART_W-1:0] mon_part_lo_s2;
  reg [BOUND_W-1:0] mon_bound_s2;
  reg mon_p_ok_s2;
  reg mon_a2_ok_s2;

  always @(posedge clk) begin
    mon_part_hi_s2 <= {{RMAX_W{1'b0}}, mon_a1_mag_s1[POLE_W-1:HALF_W]} *
        {{HALF_W{1'b0}}, mon_rmax_s1};
    mon_part_lo_s2 <= {{RMAX_W{1'b0}}, mon_a1_mag_s1[HALF_W-1:0]} * {{HALF_W{1'b0}}, mon_rmax_s1};
    mon_bound_s2 <= mon_bound_s1;
    mon_p_ok_s2    <= (mon_p1_mag_s1 <= {2'b00, mon_rmax_s1}) &&
        (mon_p2_mag_s1 <= {2'b00, mon_rmax_s1});
    mon_a2_ok_s2 <= {mon_a2_mag_s1, {POLE_F{1'b0}}} < {2'b00, mon_rsq_s1};
  end

  // STAGE 3: PRODUCT SUM
  reg [PROD_W-1:0] mon_prod_s3;
  reg [BOUND_W-1:0] mon_bound_s3;
  reg mon_ok_s3;

  always @(posedge clk) begin
    mon_prod_s3  <= {mon_part_hi_s2, {HALF_W{1'b0}}} + {{HALF_W{1'b0}}, mon_part_lo_s2};
    mon_bound_s3 <= mon_bound_s2;
    mon_ok_s3    <= mon_p_ok_s2 && mon_a2_ok_s2;
  end

  // STAGE 4: BIQUAD TEST AND RESULT
  reg mon_pass_s4;

  always @(posedge clk) begin
    mon_pass_s4 <= mon_ok_s3 && ($signed({1'b0, mon_prod_s3}) < $signed(mon_bound_s3));
  end

  assign out_pass = mon_pass_s4;

endmodule
