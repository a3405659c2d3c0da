// Active, pending, candidate and last-good coefficient banks of the monitor.
module pk_mon_bank #(
    parameter integer BIQUAD_ENABLE = 1,
    parameter integer WORD_W = 24
) (
    clk,
    rst_n,
    in_edge,
    in_rmax_land,
    in_rb_land,
    in_commit_take,
    in_prop_pass,
    in_prop_fix,
    in_prop_fail,
    in_snap_take,
    in_snap_promote,
    in_shadow,
    in_prop_poles,
    in_res_poles,
    in_res_pass,
    in_wr_en,
    in_wr_idx,
    in_wr_data,
    out_bank_a,
    out_p_poles,
    out_c_poles,
    out_g_poles,
    out_capture_bank
);

  `include "pk_defs.vh"

  localparam integer WR_LANES = PK_ADAPT_LANES;
  localparam integer BANK_W = PK_BANK_WORDS * WORD_W;
  localparam integer POLES_W = PK_POLES * WORD_W;
  localparam integer POLE_LSB = PK_BK_P1 * WORD_W;
  localparam integer BK_GB = PK_BK_GAIN + 2;

  // Result slots of the projection lane
  localparam integer LANE_A = 0;
  localparam integer LANE_C = 1;
  localparam integer LANE_G = 2;
  localparam integer LANE_BANKS = 3;

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire in_edge;
  input wire in_rmax_land;
  input wire in_rb_land;
  input wire in_commit_take;
  input wire in_prop_pass;
  input wire in_prop_fix;
  input wire in_prop_fail;
  input wire in_snap_take;
  input wire in_snap_promote;
  input wire [BANK_W-1:0] in_shadow;
  input wire [POLES_W-1:0] in_prop_poles;
  input wire [LANE_BANKS*POLES_W-1:0] in_res_poles;
  input wire [LANE_BANKS-1:0] in_res_pass;
  input wire [WR_LANES-1:0] in_wr_en;
  input wire [WR_LANES*PK_BANK_AW-1:0] in_wr_idx;
  input wire [WR_LANES*WORD_W-1:0] in_wr_data;
  output wire [BANK_W-1:0] out_bank_a;
  output wire [POLES_W-1:0] out_p_poles;
  output wire [POLES_W-1:0] out_c_poles;
  output wire [POLES_W-1:0] out_g_poles;
  output reg [BANK_W-1:0] out_capture_bank;

  // Biquad words read as zero in every bank of a build without the biquad
  localparam [BANK_W-1:0] WORD_ONES = {{(BANK_W - WORD_W) {1'b0}}, {WORD_W{1'b1}}};
  localparam [BANK_W-1:0] BIQUAD_WORDS = (WORD_ONES << (BK_GB * WORD_W)) |
      (WORD_ONES << (PK_BK_A1 * WORD_W)) | (WORD_ONES << (PK_BK_A2 * WORD_W));
  localparam [BANK_W-1:0] BANK_KEEP = (BIQUAD_ENABLE != 0) ? {BANK_W{1'b1}} : ~BIQUAD_WORDS;

  reg [BANK_W-1:0] mon_bank_a;
  reg [BANK_W-1:0] mon_bank_p;
  reg [BANK_W-1:0] mon_bank_c;
  reg [BANK_W-1:0] mon_bank_g;
  reg [BANK_W-1:0] mon_a_proj;
  reg [BANK_W-1:0] mon_c_proj;
  reg [BANK_W-1:0] mon_g_proj;
  reg [BANK_W-1:0] mon_a_next;
  reg [BANK_W-1:0] mon_p_write;
  wire [BANK_W-1:0] mon_c_next;
  wire [BANK_W-1:0] mon_g_next;
  wire mon_c_load;
  wire mon_g_load;

  // BANK EVENTS IN ORDER
  // Event 1: a copy that failed its retest gets zero poles.
  always @(*) begin
    mon_a_proj = mon_bank_a;
    mon_c_proj = mon_bank_c;
    mon_g_proj = mon_bank_g;
    if (in_rmax_land) begin
      mon_a_proj[POLE_LSB+:POLES_W] = in_res_pass[LANE_A] ?
          in_res_poles[LANE_A*POLES_W+:POLES_W] : {POLES_W{1'b0}};
      mon_c_proj[POLE_LSB+:POLES_W] = in_res_pass[LANE_C] ?
          in_res_poles[LANE_C*POLES_W+:POLES_W] : {POLES_W{1'b0}};
      mon_g_proj[POLE_LSB+:POLES_W] = in_res_pass[LANE_G] ?
          in_res_poles[LANE_G*POLES_W+:POLES_W] : {POLES_W{1'b0}};
    end
  end

  // Events 2 to 5. S takes A at the boundary edge itself, as it stands
  // before the proposal, and P takes A after all of them.
  always @(*) begin
    out_capture_bank = mon_a_proj;
    if (in_rb_land) begin
      out_capture_bank = mon_g_proj;
    end
    if (in_commit_take) begin
      out_capture_bank = in_shadow;
    end
  end

  always @(*) begin
    mon_a_next = out_capture_bank;
    if (in_prop_pass) begin
      mon_a_next = mon_bank_p;
    end
    if (in_prop_fix) begin
      mon_a_next = mon_bank_p;
      mon_a_next[POLE_LSB+:POLES_W] = in_prop_poles;
    end
    if (in_prop_fail) begin
      mon_a_next = mon_bank_p;
      mon_a_next[POLE_LSB+:POLES_W] = out_capture_bank[POLE_LSB+:POLES_W];
    end
  end

  // Event 6: a snapshot takes A as it was before the boundary, after a projection.
  assign mon_c_next = in_snap_take ? mon_a_proj : mon_c_proj;
  assign mon_g_next = in_snap_promote ? mon_c_proj : mon_g_proj;
  assign mon_c_load = in_rmax_land || in_snap_take;
  assign mon_g_load = in_rmax_land || in_snap_promote;

  // ADAPTATION WRITES INTO P
  // A later lane wins when two lanes write one word.
  always @(*) begin : p_write
    integer lane;
    reg [PK_BANK_AW-1:0] index;
    mon_p_write = mon_bank_p;
    for (lane = 0; lane < WR_LANES; lane = lane + 1) begin
      index = in_wr_idx[lane*PK_BANK_AW+:PK_BANK_AW];
      if (in_wr_en[lane] && (index < PK_BANK_WORDS[PK_BANK_AW-1:0])) begin
        mon_p_write[index*WORD_W+:WORD_W] = in_wr_data[lane*WORD_W+:WORD_W];
      end
    end
  end

  // BANK REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_bank_a <= {BANK_W{1'b0}};
    end else if (in_edge) begin
      mon_bank_a <= mon_a_next & BANK_KEEP;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_bank_p <= {BANK_W{1'b0}};
    end else if (in_edge) begin
      mon_bank_p <= mon_a_next & BANK_KEEP;
    end else begin
      mon_bank_p <= mon_p_write & BANK_KEEP;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_bank_c <= {BANK_W{1'b0}};
    end else if (mon_c_load) begin
      mon_bank_c <= mon_c_next & BANK_KEEP;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_bank_g <= {BANK_W{1'b0}};
    end else if (mon_g_load) begin
      mon_bank_g <= mon_g_next & BANK_KEEP;
    end
  end

  assign out_bank_a = mon_bank_a;
  assign out_p_poles = mon_bank_p[POLE_LSB+:POLES_W];
  assign out_c_poles = mon_bank_c[POLE_LSB+:POLES_W];
  assign out_g_poles = mon_bank_g[POLE_LSB+:POLES_W];

endmodule
