// Saturating event counters, each cleared by a write of its register.
module pk_regs_cnt (
    clk,
    rst_n,
    cnt_inc,
    cnt_clr,
    cnt_value
);

  `include "pk_regmap.vh"

  localparam [PK_CNT_W-1:0] CNT_MAX = {PK_CNT_W{1'b1}};
  localparam [PK_CNT_W-1:0] CNT_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire [PK_CNT_NUM-1:0] cnt_inc;
  input wire [PK_CNT_NUM-1:0] cnt_clr;
  output wire [PK_CNT_NUM*PK_CNT_W-1:0] cnt_value;

  genvar idx;

  // COUNTERS
  generate
    for (idx = 0; idx < PK_CNT_NUM; idx = idx + 1) begin : g_cnt
      reg [PK_CNT_W-1:0] count_q;

      // A count in the clear cycle leaves the counter at one.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {PK_CNT_W{1'b0}};
        end else if (cnt_clr[idx]) begin
          count_q <= {{(PK_CNT_W - 1) {1'b0}}, cnt_inc[idx]};
        end else if (cnt_inc[idx] && (count_q != CNT_MAX)) begin
          count_q <= count_q + CNT_ONE;
        end
      end

      assign cnt_value[idx*PK_CNT_W+:PK_CNT_W] = count_q;
    end
  endgenerate

endmodule
