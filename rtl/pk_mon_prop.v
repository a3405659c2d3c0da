// Region test, projection and retest of the poles of an adaptation proposal.
module pk_mon_prop #(
    parameter integer POLE_W = 24,  // reduced only in the proofs
    parameter integer POLE_F = 22  // pole fraction bits, also the rmax width
) (
    clk,
    rst_n,
    in_clear,
    in_start,
    in_poles,
    in_rmax,
    in_rsq,
    in_k2m1,
    in_inv,
    out_ready,
    out_pass,
    out_fix,
    out_poles
);

  `include "pk_defs.vh"
  `include "pk_regmap.vh"

  localparam integer RMAX_W = POLE_F;
  localparam integer INV_W = POLE_W;

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire in_clear;
  input wire in_start;
  input wire [PK_POLES*POLE_W-1:0] in_poles;
  input wire [RMAX_W-1:0] in_rmax;
  input wire [2*RMAX_W-1:0] in_rsq;
  input wire [RMAX_W-1:0] in_k2m1;
  input wire [INV_W-1:0] in_inv;
  output reg out_ready;
  output reg out_pass;
  output reg out_fix;
  output reg [PK_POLES*POLE_W-1:0] out_poles;

  // Latencies of pk_mon_region and pk_mon_project, input cycle to result cycle
  localparam integer REGION_LAT = 4;
  localparam integer PROJECT_LAT = 5;
  localparam integer RETEST_LAT = PROJECT_LAT + REGION_LAT;

  // STAGES
  // Bit i is set i cycles after the cycle in which the units see the poles.
  // The start is taken one cycle late, so a pole written in the start cycle
  // itself is still part of the tested set.
  reg  [          RETEST_LAT:0] mon_stage_q;
  wire                          mon_pass;
  wire                          mon_retest_pass;
  wire [PK_POLES*POLE_W-1:0] mon_proj_poles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_stage_q <= {(RETEST_LAT + 1) {1'b0}};
    end else if (in_clear) begin
      mon_stage_q <= {(RETEST_LAT + 1) {1'b0}};
    end else begin
      mon_stage_q <= {mon_stage_q[RETEST_LAT-1:0], in_start};
    end
  end

  // REGION TEST OF THE PROPOSED POLES
  pk_mon_region #(
      .POLE_W(POLE_W),
      .POLE_F(POLE_F)
  ) u_test (
      .clk     (clk),
      .in_rmax (in_rmax),
      .in_rsq  (in_rsq),
      .in_p1   (in_poles[0*POLE_W+:POLE_W]),
      .in_p2   (in_poles[1*POLE_W+:POLE_W]),
      .in_a1   (in_poles[2*POLE_W+:POLE_W]),
      .in_a2   (in_poles[3*POLE_W+:POLE_W]),
      .out_pass(mon_pass)
  );

  // PROJECTION AND RETEST
  pk_mon_project #(
      .POLE_W(POLE_W),
      .POLE_F(POLE_F)
  ) u_project (
      .clk    (clk),
      .in_rmax(in_rmax),
      .in_rsq (in_rsq),
      .in_k2m1(in_k2m1),
      .in_inv (in_inv),
      .in_p1  (in_poles[0*POLE_W+:POLE_W]),
      .in_p2  (in_poles[1*POLE_W+:POLE_W]),
      .in_a1  (in_poles[2*POLE_W+:POLE_W]),
      .in_a2  (in_poles[3*POLE_W+:POLE_W]),
      .out_p1 (mon_proj_poles[0*POLE_W+:POLE_W]),
      .out_p2 (mon_proj_poles[1*POLE_W+:POLE_W]),
      .out_a1 (mon_proj_poles[2*POLE_W+:POLE_W]),
      .out_a2 (mon_proj_poles[3*POLE_W+:POLE_W])
  );

  pk_mon_region #(
      .POLE_W(POLE_W),
      .POLE_F(POLE_F)
  ) u_retest (
      .clk     (clk),
      .in_rmax (in_rmax),
      .in_rsq  (in_rsq),
      .in_p1   (mon_proj_poles[0*POLE_W+:POLE_W]),
      .in_p2   (mon_proj_poles[1*POLE_W+:POLE_W]),
      .in_a1   (mon_proj_poles[2*POLE_W+:POLE_W]),
      .in_a2   (mon_proj_poles[3*POLE_W+:POLE_W]),
      .out_pass(mon_retest_pass)
  );

  // RESULTS
  // The units run freely on the poles of P, which hold still until the
  // boundary, so each result is picked off at its own stage.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
      out_pass  <= 1'b0;
      out_fix   <= 1'b0;
      out_poles <= {(PK_POLES * POLE_W) {1'b0}};
    end else if (in_clear) begin
      out_ready <= 1'b0;
    end else begin
      if (mon_stage_q[REGION_LAT]) begin
        out_pass <= mon_pass;
      end
      if (mon_stage_q[PROJECT_LAT]) begin
        out_poles <= mon_proj_poles;
      end
      if (mon_stage_q[RETEST_LAT]) begin
        out_fix   <= mon_retest_pass;
        out_ready <= 1'b1;
      end
    end
  end

endmodule
