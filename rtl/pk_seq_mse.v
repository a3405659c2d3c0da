// Leaky mean of the squared decision error and the SNR derived from it.
module pk_seq_mse (
    clk,
    rst_n,
    seq_restart,
    seq_update,
    dec_error,
    cfg_mse_shift,
    mon_rollback_done,
    mon_good_mse,
    seq_mse,
    seq_mse_valid,
    seq_snr
);

  // The shared include carries constants of every unit.
  // verilator lint_off UNUSEDPARAM
  `include "pk_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire seq_restart;
  input wire seq_update;
  input wire [PK_SOFT_W-1:0] dec_error;
  input wire [PK_MSE_SHIFT_W-1:0] cfg_mse_shift;
  input wire mon_rollback_done;
  input wire [PK_MSE_W-1:0] mon_good_mse;
  output reg [PK_MSE_W-1:0] seq_mse;
  output reg seq_mse_valid;
  output reg [PK_SNR_W-1:0] seq_snr;

  localparam integer SHIFT_W = 4;
  localparam integer SHIFT_MAX = 8;  // MSE_CFG.SHIFT is 4 to 8
  localparam [SHIFT_W-1:0] SHIFT_RESET = 4'd6;
  localparam integer SQ_W = 2 * PK_SOFT_W;
  localparam integer ACC_W = PK_MSE_W + SHIFT_MAX + 1;
  localparam [PK_MSE_W-1:0] MSE_INIT = 24'h3F_FFFF;
  localparam [ACC_W-1:0] INIT_WIDE = {{(ACC_W - PK_MSE_W) {1'b0}}, MSE_INIT};
  localparam [ACC_W-1:0] SCALED_RESET = (INIT_WIDE << SHIFT_RESET) - INIT_WIDE;
  localparam integer POS_W = 5;
  localparam integer FRAC_W = 4;
  localparam integer LEVEL_W = 14;  // (l - 16) * 256 + LOG2F[f], S14F8
  localparam integer PROD_W = 24;
  localparam signed [PROD_W-1:0] SNR_SLOPE = 771;  // 256 * 10 log10(2)
  localparam signed [PK_SNR_W-1:0] SNR_OFFSET = 3385;  // 256 * 10 log10(21)
  localparam signed [PK_SNR_W-1:0] SNR_ZERO = 32767;
  localparam signed [POS_W:0] POS_UNITY = 16;  // leading one of 1.0 in U24F16
  localparam [POS_W-1:0] INIT_POS = 21;  // leading one and fraction of MSE_INIT
  localparam [FRAC_W-1:0] INIT_FRAC = 15;
  localparam [PK_SNR_W-1:0] SNR_INIT = 16'hFB4C;  // SNR of the MSE reset value

  // SQUARED ERROR
  wire signed [PK_SOFT_W-1:0] err = dec_error;
  wire signed [SQ_W-1:0] err_sq = err * err;

  // RELOAD ORDER
  // A rollback that meets a decision is applied one cycle later, so the
  // decision is averaged and compared first and the good MSE still wins.
  reg reload_pend_q;
  reg [PK_MSE_W-1:0] reload_mse_q;
  wire reload_now = (mon_rollback_done && !seq_update) || reload_pend_q;
  wire [PK_MSE_W-1:0] reload_value = reload_pend_q ? reload_mse_q : mon_good_mse;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reload_pend_q <= 1'b0;
      reload_mse_q  <= {PK_MSE_W{1'b0}};
    end else begin
      reload_pend_q <= !seq_restart && mon_rollback_done && seq_update;
      reload_mse_q  <= mon_good_mse;
    end
  end

  // AVERAGE
  // M + floor((e^2 - M) / 2^m) equals floor((M * (2^m - 1) + e^2) / 2^m). The
  // product term is formed a cycle ahead from the value M keeps when no decision
  // arrives, so only one add and one shift follow the square.
  reg [ACC_W-1:0] mse_scaled_q;
  reg [SHIFT_W-1:0] mse_shift_q;
  wire [PK_MSE_W-1:0] mse_hold = seq_restart ? MSE_INIT : reload_now ? reload_value : seq_mse;
  wire [ACC_W-1:0] mse_hold_wide = {{(ACC_W - PK_MSE_W) {1'b0}}, mse_hold};
  wire [ACC_W-1:0] mse_sum = mse_scaled_q + {{(ACC_W - SQ_W) {1'b0}}, err_sq};
  // The quotient is an average of values below 2^24, so its upper bits are zero.
  // verilator lint_off UNUSEDSIGNAL
  wire [ACC_W-1:0] mse_sum_shifted = mse_sum >> mse_shift_q;
  // verilator lint_on UNUSEDSIGNAL
  wire mse_take_update = seq_update && !seq_restart && !reload_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_mse       <= MSE_INIT;
      seq_mse_valid <= 1'b0;
      mse_scaled_q  <= SCALED_RESET;
      mse_shift_q   <= SHIFT_RESET;
    end else begin
      seq_mse       <= mse_take_update ? mse_sum_shifted[PK_MSE_W-1:0] : mse_hold;
      seq_mse_valid <= seq_update && !seq_restart;
      mse_scaled_q  <= (mse_hold_wide << cfg_mse_shift) - mse_hold_wide;
      mse_shift_q   <= cfg_mse_shift;
    end
  end

  // LEADING ONE
  function [POS_W-1:0] lead_one;
    input [PK_MSE_W-1:0] value;
    integer bit_index;
    begin
      lead_one = {POS_W{1'b0}};
      for (bit_index = 0; bit_index < PK_MSE_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) lead_one = bit_index[POS_W-1:0];
      end
    end
  endfunction

  wire [POS_W-1:0] lead_pos = lead_one(seq_mse);
  wire [PK_MSE_W+FRAC_W-1:0] mse_ext = {seq_mse, {FRAC_W{1'b0}}};

  reg snr_zero_s1;
  reg [POS_W-1:0] snr_pos_s1;
  reg [FRAC_W-1:0] snr_frac_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_zero_s1 <= 1'b0;
      snr_pos_s1  <= INIT_POS;
      snr_frac_s1 <= INIT_FRAC;
    end else begin
      snr_zero_s1 <= (seq_mse == {PK_MSE_W{1'b0}});
      snr_pos_s1  <= lead_pos;
      snr_frac_s1 <= mse_ext[lead_pos+:FRAC_W];
    end
  end

  // LOG TABLE
  // 256 log2(1 + f/16), rounded
  function [7:0] log_frac_of;
    input [FRAC_W-1:0] frac;
    begin
      case (frac)
        4'd0: log_frac_of = 8'd0;
        4'd1: log_frac_of = 8'd22;
        4'd2: log_frac_of = 8'd44;
        4'd3: log_frac_of = 8'd63;
        4'd4: log_frac_of = 8'd82;
        4'd5: log_frac_of = 8'd100;
        4'd6: log_frac_of = 8'd118;
        4'd7: log_frac_of = 8'd134;
        4'd8: log_frac_of = 8'd150;
        4'd9: log_frac_of = 8'd165;
        4'd10: log_frac_of = 8'd179;
        4'd11: log_frac_of = 8'd193;
        4'd12: log_frac_of = 8'd207;
        4'd13: log_frac_of = 8'd220;
        4'd14: log_frac_of = 8'd232;
        default: log_frac_of = 8'd244;
      endcase
    end
  endfunction

  wire [7:0] log_frac = log_frac_of(snr_frac_s1);

  // SNR
  wire signed [POS_W:0] snr_octave = $signed({1'b0, snr_pos_s1}) - POS_UNITY;
  wire signed [LEVEL_W-1:0] snr_level = $signed({snr_octave, log_frac});
  wire signed [PROD_W-1:0] snr_prod = snr_level * SNR_SLOPE;
  // The shifted product of a 24-bit MSE fits the 16-bit SNR.
  // verilator lint_off UNUSEDSIGNAL
  wire signed [PROD_W-1:0] snr_prod_shifted = snr_prod >>> 8;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [PK_SNR_W-1:0] snr_db = SNR_OFFSET - snr_prod_shifted[PK_SNR_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_snr <= SNR_INIT;
    end else begin
      seq_snr <= snr_zero_s1 ? SNR_ZERO : snr_db;
    end
  end

endmodule
