// Signed multiplier in two register stages, split at the low half of the wide operand.
module pk_adapt_mul #(
    parameter integer A_W  = 12,
    parameter integer B_W  = 32,
    parameter integer LO_W = 16
) (
    clk,
    mul_a,
    mul_b,
    mul_p
);

  // PORTS
  input wire clk;
  input wire [A_W-1:0] mul_a;
  input wire [B_W-1:0] mul_b;
  output reg [A_W+B_W-1:0] mul_p;

  localparam integer HI_W = B_W - LO_W;
  localparam integer PHI_W = A_W + HI_W;
  localparam integer PLO_W = A_W + LO_W + 1;
  localparam integer P_W = A_W + B_W;

  // PARTIAL PRODUCTS
  wire signed [  A_W-1:0] mul_a_s1;
  wire signed [ HI_W-1:0] mul_bhi_s1;
  wire signed [   LO_W:0] mul_blo_s1;
  reg signed  [PHI_W-1:0] mul_phi_s2;
  reg signed  [PLO_W-1:0] mul_plo_s2;

  assign mul_a_s1   = mul_a;
  assign mul_bhi_s1 = mul_b[B_W-1:LO_W];
  assign mul_blo_s1 = {1'b0, mul_b[LO_W-1:0]};

  always @(posedge clk) begin
    mul_phi_s2 <= mul_a_s1 * mul_bhi_s1;
    mul_plo_s2 <= mul_a_s1 * mul_blo_s1;
  end

  // RECOMBINATION
  wire [P_W-1:0] mul_hi_ext_s2;
  wire [P_W-1:0] mul_lo_ext_s2;

  assign mul_hi_ext_s2 = {mul_phi_s2, {LO_W{1'b0}}};
  assign mul_lo_ext_s2 = {{(P_W - PLO_W) {mul_plo_s2[PLO_W-1]}}, mul_plo_s2};

  always @(posedge clk) begin
    mul_p <= mul_hi_ext_s2 + mul_lo_ext_s2;
  end

endmodule
