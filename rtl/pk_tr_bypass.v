// Timing recovery bypass: a delay matched to the interpolator, with interpolant and symbol strobes.
module pk_tr_bypass (
    clk,
    rst_n,
    dp_restart,
    cfg_cursor,
    lc_valid,
    lc_sample,
    tr_ip_valid,
    tr_ip_value,
    tr_ip_num,
    tr_sym_pre,
    tr_sym_fin,
    tr_sym_num
);

  `include "pk_defs.vh"

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire dp_restart;
  input wire [PK_CURSOR_W-1:0] cfg_cursor;
  input wire lc_valid;
  input wire [PK_SMP_W-1:0] lc_sample;
  output wire tr_ip_valid;
  output wire [PK_SMP_W-1:0] tr_ip_value;
  output wire [PK_NUM_W-1:0] tr_ip_num;
  output wire tr_sym_pre;
  output wire tr_sym_fin;
  output wire [PK_NUM_W-1:0] tr_sym_num;

  // Samples are at least 16 cycles apart, so three slots cover the 36-cycle delay.
  localparam integer TR_SLOTS = 3;
  localparam integer TR_PTR_W = 2;
  localparam integer TR_TIME_W = 6;
  localparam integer TR_HOLD = PK_T_TR - 1;  // capture to launch, one more to the port
  localparam integer TR_COUNT_W = 6;  // saturating interpolant count, above the largest cursor
  localparam [TR_COUNT_W-1:0] TR_COUNT_MAX = {TR_COUNT_W{1'b1}};
  localparam integer TR_PTR_LAST = TR_SLOTS - 1;

  // DELAY SLOTS
  reg [TR_TIME_W-1:0] tr_time_q;
  reg [TR_SLOTS-1:0] tr_busy_q;
  reg [TR_SLOTS*TR_TIME_W-1:0] tr_due_q;
  reg [PK_SMP_W-1:0] tr_data_q[0:TR_SLOTS-1];
  reg [TR_PTR_W-1:0] tr_wr_ptr_q;
  reg [TR_PTR_W-1:0] tr_rd_ptr_q;

  // NUMBERING
  reg [PK_NUM_W-1:0] tr_num_q;  // number of the next interpolant
  reg [TR_COUNT_W-1:0] tr_count_q;  // interpolants since restart, saturating

  // OUTPUT REGISTERS
  reg tr_ip_valid_q;
  reg [PK_SMP_W-1:0] tr_ip_value_q;
  reg [PK_NUM_W-1:0] tr_ip_num_q;
  reg tr_sym_pre_q;
  reg tr_sym_fin_q;
  reg [PK_NUM_W-1:0] tr_sym_num_q;

  wire tr_capture;
  wire tr_launch;
  wire tr_pre;
  wire tr_fin;
  wire [TR_PTR_W-1:0] tr_wr_ptr_next;
  wire [TR_PTR_W-1:0] tr_rd_ptr_next;
  wire [TR_SLOTS-1:0] tr_fill_sel;
  wire [TR_SLOTS-1:0] tr_done_sel;

  // CAPTURE AND LAUNCH
  assign tr_capture = lc_valid & ~dp_restart;
  assign tr_launch = tr_busy_q[tr_rd_ptr_q] &
      (tr_due_q[tr_rd_ptr_q*TR_TIME_W+:TR_TIME_W] == tr_time_q) & ~dp_restart;
  assign tr_wr_ptr_next = (tr_wr_ptr_q == TR_PTR_LAST[TR_PTR_W-1:0]) ? {TR_PTR_W{1'b0}} :
      tr_wr_ptr_q + 1'b1;
  assign tr_rd_ptr_next = (tr_rd_ptr_q == TR_PTR_LAST[TR_PTR_W-1:0]) ? {TR_PTR_W{1'b0}} :
      tr_rd_ptr_q + 1'b1;

  assign tr_fill_sel = {{(TR_SLOTS - 1) {1'b0}}, tr_capture} << tr_wr_ptr_q;
  assign tr_done_sel = {{(TR_SLOTS - 1) {1'b0}}, tr_launch} << tr_rd_ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_time_q   <= {TR_TIME_W{1'b0}};
      tr_busy_q   <= {TR_SLOTS{1'b0}};
      tr_wr_ptr_q <= {TR_PTR_W{1'b0}};
      tr_rd_ptr_q <= {TR_PTR_W{1'b0}};
      tr_due_q    <= {(TR_SLOTS * TR_TIME_W) {1'b0}};
    end else begin
      tr_time_q <= tr_time_q + 1'b1;
      if (dp_restart) begin
        tr_busy_q   <= {TR_SLOTS{1'b0}};
        tr_wr_ptr_q <= {TR_PTR_W{1'b0}};
        tr_rd_ptr_q <= {TR_PTR_W{1'b0}};
      end else begin
        tr_busy_q <= (tr_busy_q & ~tr_done_sel) | tr_fill_sel;
        if (tr_capture) begin
          tr_due_q[tr_wr_ptr_q*TR_TIME_W+:TR_TIME_W] <= tr_time_q + TR_HOLD[TR_TIME_W-1:0];
          tr_wr_ptr_q <= tr_wr_ptr_next;
        end
        if (tr_launch) begin
          tr_rd_ptr_q <= tr_rd_ptr_next;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (tr_capture) begin
      tr_data_q[tr_wr_ptr_q] <= lc_sample;
    end
  end

  // SYMBOL STROBES
  // Interpolant n closes symbol (n - 1) / 2 when odd and opens symbol n / 2 when even. Either
  // strobe needs the cursor interpolant, that is (n | 1) >= K.
  assign tr_pre = ~tr_num_q[0] & ({1'b0, tr_count_q} + 1'b1 >= {2'b00, cfg_cursor});
  assign tr_fin = tr_num_q[0] & (tr_count_q >= {1'b0, cfg_cursor});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_num_q      <= {PK_NUM_W{1'b0}};
      tr_count_q    <= {TR_COUNT_W{1'b0}};
      tr_ip_valid_q <= 1'b0;
      tr_ip_value_q <= {PK_SMP_W{1'b0}};
      tr_ip_num_q   <= {PK_NUM_W{1'b0}};
      tr_sym_pre_q  <= 1'b0;
      tr_sym_fin_q  <= 1'b0;
      tr_sym_num_q  <= {PK_NUM_W{1'b0}};
    end else if (dp_restart) begin
      tr_num_q      <= {PK_NUM_W{1'b0}};
      tr_count_q    <= {TR_COUNT_W{1'b0}};
      tr_ip_valid_q <= 1'b0;
      tr_sym_pre_q  <= 1'b0;
      tr_sym_fin_q  <= 1'b0;
    end else begin
      tr_ip_valid_q <= tr_launch;
      tr_sym_pre_q  <= tr_launch & tr_pre;
      tr_sym_fin_q  <= tr_launch & tr_fin;
      if (tr_launch) begin
        tr_num_q      <= tr_num_q + 1'b1;
        tr_ip_value_q <= tr_data_q[tr_rd_ptr_q];
        tr_ip_num_q   <= tr_num_q;
        if (tr_count_q != TR_COUNT_MAX) begin
          tr_count_q <= tr_count_q + 1'b1;
        end
        if (tr_pre || tr_fin) begin
          tr_sym_num_q <= {tr_num_q[PK_NUM_W-1:1], 1'b1};
        end
      end
    end
  end

  assign tr_ip_valid = tr_ip_valid_q;
  assign tr_ip_value = tr_ip_value_q;
  assign tr_ip_num   = tr_ip_num_q;
  assign tr_sym_pre  = tr_sym_pre_q;
  assign tr_sym_fin  = tr_sym_fin_q;
  assign tr_sym_num  = tr_sym_num_q;

endmodule
