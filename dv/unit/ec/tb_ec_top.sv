// Integration test of the echo coefficient window and EC_CFG through the APB slave of an EC_ENABLE = 1 build.
module tb_ec_top;

  localparam logic [11:0] A_BUILD = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_EVENT = 12'h010;
  localparam logic [11:0] A_EC_CFG = 12'h0BC;
  localparam logic [11:0] A_CNT_SAT_EC = 12'h160;
  localparam logic [11:0] A_EC = 12'h400;
  localparam logic [31:0] CTRL_RUN = 32'h0000_0090;  // restart released, BLW and snapshots on

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic adc_strobe = 1'b0;
  logic [11:0] adc_sample = '0;
  logic tx_strobe = 1'b0;
  logic [2:0] tx_symbol = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = 4'hF;
  logic [2:0] pprot = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire dec_strobe;
  wire [2:0] dec_symbol;
  wire [11:0] dec_soft;
  wire [11:0] dec_error;
  wire lock;
  wire alarm;

  longint cyc = 0;
  int n_pass = 0;
  int n_fail = 0;
  bit strobes_on = 1'b0;

  always #1 clk = ~clk;

  pk_dfe_top #(
      .EC_ENABLE    (1),
      .TR_ENABLE    (0),
      .BIQUAD_ENABLE(1)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .test_mode (1'b0),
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

  // STROBES, the ADC every 16 cycles and the transmitter every 32 at full level
  always @(negedge clk) begin
    cyc <= cyc + 1;
    adc_strobe <= strobes_on && (cyc % 16 == 3);
    tx_strobe <= strobes_on && (cyc % 32 == 9);
    tx_symbol <= ($urandom_range(1, 0) != 0) ? 3'd7 : 3'd0;
  end

  function automatic void expect_eq(string what, longint got, longint want);
    if (got == want) begin
      n_pass++;
    end else begin
      n_fail++;
      $display("FAIL %s: %0h, expected %0h", what, got, want);
    end
  endfunction

  // APB, zero wait states
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    rdata = prdata;
    err   = pslverr;
    if (pready !== 1'b1) begin
      n_fail++;
      $display("FAIL pready low in the access phase");
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(logic [11:0] addr, logic [31:0] data, bit want_err);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, rdata, err);
    expect_eq($sformatf("PSLVERR of write %03h", addr), err, want_err);
  endtask

  task automatic rd(logic [11:0] addr, logic [31:0] want, bit want_err);
    logic [31:0] rdata;
    bit err;
    apb(1'b0, addr, 32'h0, rdata, err);
    expect_eq($sformatf("PSLVERR of read %03h", addr), err, want_err);
    if (!want_err) expect_eq($sformatf("read %03h", addr), rdata, want);
  endtask

  function automatic logic [11:0] ec_addr(int phase, int tap);
    return A_EC + 12'(4 * (96 * phase + tap));
  endfunction

  logic [31:0] value;
  bit err;

  initial begin
    // A falling edge at time zero resets the synchronizer before the first clock edge
    rst_n = 1'b0;
    void'($urandom(7));
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // BUILD, EC_CFG FIELDS AND WINDOW BOUNDS
    apb(1'b0, A_BUILD, 32'h0, value, err);
    expect_eq("BUILD.EC_ENABLE", value[8], 1);
    wr(A_EC_CFG, 32'hFFFF_FFFF, 1'b0);
    rd(A_EC_CFG, 32'hFFFF_FFF3, 1'b0);
    wr(A_EC_CFG, 32'h0, 1'b0);
    rd(12'h6FC, 32'h0, 1'b0);
    rd(12'h700, 32'h0, 1'b1);
    wr(12'h700, 32'h1, 1'b1);

    // WRITES IN RESTART LAND AT ONCE, READS ARE SIGN-EXTENDED
    wr(ec_addr(0, 0), 32'h0080_0001, 1'b0);
    wr(ec_addr(0, 95), 32'hAB4D_1234, 1'b0);
    wr(ec_addr(1, 0), 32'h007F_FFFF, 1'b0);
    wr(ec_addr(1, 95), 32'h00FF_FFFF, 1'b0);
    wr(ec_addr(1, 94), 32'hFF00_8000, 1'b0);
    rd(ec_addr(0, 0), 32'hFF80_0001, 1'b0);
    rd(ec_addr(0, 95), 32'h004D_1234, 1'b0);
    rd(ec_addr(1, 0), 32'h007F_FFFF, 1'b0);
    rd(ec_addr(1, 95), 32'hFFFF_FFFF, 1'b0);
    rd(ec_addr(1, 94), 32'h0000_8000, 1'b0);
    pstrb = 4'h3;
    wr(ec_addr(0, 7), 32'h0000_0007, 1'b1);
    pstrb = 4'hF;
    rd(ec_addr(0, 7), 32'h0, 1'b0);

    // WITH A TRANSMIT GRID A WRITE WAITS FOR ITS BOUNDARY
    strobes_on = 1'b1;
    wr(A_CTRL, CTRL_RUN, 1'b0);
    repeat (80) @(negedge clk);
    @(posedge clk iff tx_strobe);
    wr(ec_addr(0, 10), 32'h0000_0123, 1'b0);
    rd(ec_addr(0, 10), 32'h0000_0123, 1'b0);  // pending value
    wr(ec_addr(0, 11), 32'h0000_0456, 1'b1);  // refused, a write is pending
    repeat (40) @(negedge clk);
    rd(ec_addr(0, 11), 32'h0, 1'b0);
    wr(ec_addr(0, 11), 32'h0000_0456, 1'b0);
    repeat (40) @(negedge clk);
    rd(ec_addr(0, 11), 32'h0000_0456, 1'b0);

    // SATURATED RESIDUALS COUNT IN CNT_SAT_EC AND SET EVENT.SAT
    wr(A_CNT_SAT_EC, 32'h0, 1'b0);
    repeat (400) @(negedge clk);
    apb(1'b0, A_CNT_SAT_EC, 32'h0, value, err);
    if (value > 0 && value < 32'h1_0000) n_pass++;
    else begin
      n_fail++;
      $display("FAIL CNT_SAT_EC %0d after saturating residuals", value);
    end
    apb(1'b0, A_EVENT, 32'h0, value, err);
    expect_eq("EVENT.SAT", value[5], 1);

    // RESET CLEARS THE COEFFICIENTS
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    rd(ec_addr(1, 0), 32'h0, 1'b0);

    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "tb_ec_top failed");
    $finish;
  end

endmodule
