// Strobe supervisor for the ADC and transmit streams.
module pk_seq_strobe #(
    parameter integer EC_ENABLE = 0
) (
    clk,
    rst_n,
    dp_restart,
    adc_strobe,
    adc_sample,
    tx_strobe,
    tx_symbol,
    seq_adc_valid_s1,
    seq_adc_sample_s1,
    seq_adc_missing_s1,
    seq_tx_valid_s1,
    seq_tx_level_s1,
    seq_adc_spacing_evt,
    seq_adc_missing_evt,
    seq_tx_spacing_evt,
    seq_tx_missing_evt,
    seq_adc_wdog_evt,
    seq_tx_wdog_evt,
    seq_adc_wdog_active,
    seq_tx_wdog_active,
    seq_adc_wdog_next,
    seq_tx_wdog_next
);

  `include "pk_defs.vh"
  `include "pk_regmap.vh"

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire dp_restart;
  input wire adc_strobe;
  input wire [PK_ADC_W-1:0] adc_sample;
  input wire tx_strobe;
  input wire [PK_SYM_W-1:0] tx_symbol;
  output wire seq_adc_valid_s1;
  output wire [PK_ADC_W-1:0] seq_adc_sample_s1;
  output wire seq_adc_missing_s1;
  output wire seq_tx_valid_s1;
  output wire [PK_LEV_W-1:0] seq_tx_level_s1;
  output wire seq_adc_spacing_evt;
  output wire seq_adc_missing_evt;
  output wire seq_tx_spacing_evt;
  output wire seq_tx_missing_evt;
  output wire seq_adc_wdog_evt;
  output wire seq_tx_wdog_evt;
  output wire seq_adc_wdog_active;
  output wire seq_tx_wdog_active;
  output wire seq_adc_wdog_next;
  output wire seq_tx_wdog_next;

  // ADC GRID
  pk_seq_grid #(
      .PERIOD(PK_ADC_PERIOD),
      .WDOG  (PK_ADC_WDOG),
      .DATA_W(PK_ADC_W)
  ) u_adc_grid (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_restart     (dp_restart),
      .in_strobe      (adc_strobe),
      .in_data        (adc_sample),
      .seq_valid_s1   (seq_adc_valid_s1),
      .seq_data_s1    (seq_adc_sample_s1),
      .seq_missing_s1 (seq_adc_missing_s1),
      .seq_spacing_evt(seq_adc_spacing_evt),
      .seq_missing_evt(seq_adc_missing_evt),
      .seq_wdog_evt   (seq_adc_wdog_evt),
      .seq_wdog_active(seq_adc_wdog_active),
      .seq_wdog_next  (seq_adc_wdog_next)
  );

  // TRANSMIT GRID
  generate
    if (EC_ENABLE != 0) begin : g_tx
      wire [PK_LEV_W-1:0] tx_level;
      wire                tx_unused_missing_s1;  // the level is already zero

      // Level 2d - 7 in four bits is 2d + 1 with the sign bit inverted.
      assign tx_level = {~tx_symbol[PK_SYM_W-1], tx_symbol[PK_SYM_W-2:0], 1'b1};

      pk_seq_grid #(
          .PERIOD(PK_TX_PERIOD),
          .WDOG  (PK_TX_WDOG),
          .DATA_W(PK_LEV_W)
      ) u_tx_grid (
          .clk            (clk),
          .rst_n          (rst_n),
          .dp_restart     (dp_restart),
          .in_strobe      (tx_strobe),
          .in_data        (tx_level),
          .seq_valid_s1   (seq_tx_valid_s1),
          .seq_data_s1    (seq_tx_level_s1),
          .seq_missing_s1 (tx_unused_missing_s1),
          .seq_spacing_evt(seq_tx_spacing_evt),
          .seq_missing_evt(seq_tx_missing_evt),
          .seq_wdog_evt   (seq_tx_wdog_evt),
          .seq_wdog_active(seq_tx_wdog_active),
          .seq_wdog_next  (seq_tx_wdog_next)
      );
    end else begin : g_no_tx
      // Without the echo canceller the transmit inputs are ignored.
      wire tx_unused = tx_strobe ^ (^tx_symbol);

      assign seq_tx_valid_s1    = 1'b0;
      assign seq_tx_level_s1    = {PK_LEV_W{1'b0}};
      assign seq_tx_spacing_evt = 1'b0;
      assign seq_tx_missing_evt = 1'b0;
      assign seq_tx_wdog_evt    = 1'b0;
      assign seq_tx_wdog_active = 1'b0;
      assign seq_tx_wdog_next   = 1'b0;
    end
  endgenerate

endmodule
