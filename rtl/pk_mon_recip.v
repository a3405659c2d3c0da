// Reciprocal INV = floor(2^44 / rmax) by restoring division, one quotient bit per cycle.
module pk_mon_recip #(
    parameter integer RMAX_W = 22,
    parameter integer INV_W = 24,
    parameter [INV_W-1:0] INV_RESET = {INV_W{1'b0}}
) (
    clk,
    rst_n,
    in_start,
    in_rmax,
    out_valid,
    out_inv
);

  localparam integer REM_W = RMAX_W + 1;
  localparam integer STEP_W = 5;
  localparam [REM_W-1:0] REM_START = {2'b01, {(REM_W - 2) {1'b0}}};  // 2^(2 RMAX_W) / 2^(INV_W - 1)

  input wire clk;
  input wire rst_n;
  input wire in_start;
  input wire [RMAX_W-1:0] in_rmax;
  output reg out_valid;
  output wire [INV_W-1:0] out_inv;

  reg mon_busy_q;
  reg [STEP_W-1:0] mon_step_q;
  reg [RMAX_W-1:0] mon_div_q;
  reg [REM_W-1:0] mon_rem_q;
  reg [INV_W-1:0] mon_quo_q;

  wire mon_bit;
  wire [RMAX_W-1:0] mon_rem_less;
  wire [RMAX_W-1:0] mon_rem_next;

  // TRIAL SUBTRACT
  // The remainder is below 2 * rmax, so after a subtraction it fits rmax's
  // width and the difference can be taken modulo 2^22.
  assign mon_bit = mon_rem_q >= {1'b0, mon_div_q};
  assign mon_rem_less = mon_rem_q[RMAX_W-1:0] - mon_div_q;
  assign mon_rem_next = mon_bit ? mon_rem_less : mon_rem_q[RMAX_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_busy_q <= 1'b0;
      mon_step_q <= {STEP_W{1'b0}};
      mon_div_q  <= {RMAX_W{1'b0}};
      mon_rem_q  <= {REM_W{1'b0}};
      mon_quo_q  <= INV_RESET;
      out_valid  <= 1'b0;
    end else if (in_start) begin
      mon_busy_q <= 1'b1;
      mon_step_q <= INV_W[STEP_W-1:0];
      mon_div_q  <= in_rmax;
      mon_rem_q  <= REM_START;
      mon_quo_q  <= {INV_W{1'b0}};
      out_valid  <= 1'b0;
    end else if (mon_busy_q) begin
      mon_step_q <= mon_step_q - 1'b1;
      mon_rem_q  <= {mon_rem_next, 1'b0};
      mon_quo_q  <= {mon_quo_q[INV_W-2:0], mon_bit};
      if (mon_step_q == 1) begin
        mon_busy_q <= 1'b0;
        out_valid  <= 1'b1;
      end
    end
  end

  assign out_inv = mon_quo_q;

endmodule
