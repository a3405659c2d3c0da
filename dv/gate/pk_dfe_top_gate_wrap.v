// The flattened netlist of one build under the name and parameters of the RTL top.
module pk_dfe_top #(
    parameter integer EC_ENABLE = 0,
    parameter integer TR_ENABLE = 0,
    parameter integer BIQUAD_ENABLE = 1
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_mode,
    input  wire        adc_strobe,
    input  wire [11:0] adc_sample,
    input  wire        tx_strobe,
    input  wire [ 2:0] tx_symbol,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output wire        dec_strobe,
    output wire [ 2:0] dec_symbol,
    output wire [11:0] dec_soft,
    output wire [11:0] dec_error,
    output wire        lock,
    output wire        alarm
);

  // The netlist was synthesized for one build, so the testbench must ask for the same one.
  initial begin
    if (EC_ENABLE != `PK_GATE_EC || TR_ENABLE != `PK_GATE_TR || BIQUAD_ENABLE != `PK_GATE_BQ) begin
      $display("ERROR testbench build %0d_%0d_%0d on the netlist of build %0d_%0d_%0d", EC_ENABLE,
               TR_ENABLE, BIQUAD_ENABLE, `PK_GATE_EC, `PK_GATE_TR, `PK_GATE_BQ);
      $finish;
    end
  end

  pk_dfe_top_gate u_gate (
      .clk       (clk),
      .rst_n     (rst_n),
      .test_mode (test_mode),
      .adc_strobe(adc_strobe),
      .adc_sample(adc_sample),
      .tx_strobe (tx_strobe),
      .tx_symbol (tx_symbol),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .dec_strobe(dec_strobe),
      .dec_symbol(dec_symbol),
      .dec_soft  (dec_soft),
      .dec_error (dec_error),
      .lock      (lock),
      .alarm     (alarm)
  );

endmodule
