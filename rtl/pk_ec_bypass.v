// Echo canceller bypass: the ADC sample moved to the residual format, one register later.
module pk_ec_bypass (
    clk,
    rst_n,
    dp_restart,
    in_valid,
    in_sample,
    ec_valid,
    ec_resid
);

  `include "pk_defs.vh"

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire dp_restart;
  input wire in_valid;
  input wire [PK_ADC_W-1:0] in_sample;
  output wire ec_valid;
  output wire [PK_RES_W-1:0] ec_resid;

  localparam integer EC_SHIFT = PK_RES_F - PK_ADC_F;
  localparam integer EC_EXT = PK_RES_W - PK_ADC_W - EC_SHIFT;

  reg                 ec_valid_q;
  reg  [PK_RES_W-1:0] ec_resid_q;

  wire [PK_RES_W-1:0] ec_resid_next;

  // S12F11 TO S16F14
  assign ec_resid_next = {{EC_EXT{in_sample[PK_ADC_W-1]}}, in_sample, {EC_SHIFT{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_valid_q <= 1'b0;
    end else begin
      ec_valid_q <= in_valid & ~dp_restart;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      ec_resid_q <= ec_resid_next;
    end
  end

  assign ec_valid = ec_valid_q;
  assign ec_resid = ec_resid_q;

endmodule
