// Reset of the synthesized block from unknown flops, with the control outputs checked for X.
`timescale 1ns / 1ps

module pk_gate_x_tb;

  localparam integer RESET_CYCLES = 8;
  localparam integer RUN_CYCLES = 400;
  localparam [7:0] BUILD_VERSION = 8'd1;

  // DUT PORTS
  reg         clk = 1'b0;
  reg         rst_n;
  reg         test_mode;
  reg         adc_strobe;
  reg  [11:0] adc_sample;
  reg         tx_strobe;
  reg  [ 2:0] tx_symbol;
  reg         psel;
  reg         penable;
  reg         pwrite;
  reg  [11:0] paddr;
  reg  [31:0] pwdata;
  reg  [ 3:0] pstrb;
  reg  [ 2:0] pprot;
  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  wire        dec_strobe;
  wire [ 2:0] dec_symbol;
  wire [11:0] dec_soft;
  wire [11:0] dec_error;
  wire        lock;
  wire        alarm;

  always #1.5 clk = ~clk;

  pk_dfe_top u_dut (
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

  // CONTROL OUTPUT CHECK
  wire [4:0] control = {lock, alarm, dec_strobe, pready, pslverr};
  integer errors = 0;
  integer cycle = 0;
  reg checking = 1'b0;
  integer wait_cycles;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (checking && ^control === 1'bx) begin
      errors = errors + 1;
      if (errors <= 10)
        $display("[gate_x] cycle %0d ERROR lock=%b alarm=%b dec_strobe=%b pready=%b pslverr=%b",
                 cycle, lock, alarm, dec_strobe, pready, pslverr);
    end
  end

  // STIMULUS
  // Strobes, bus selects and the scan bypass are idle, and every data input stays unknown until
  // it is used.
  initial begin
    rst_n = 1'b0;
    test_mode = 1'b0;
    adc_strobe = 1'b0;
    tx_strobe = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    adc_sample = 12'bx;
    tx_symbol = 3'bx;
    pwrite = 1'bx;
    paddr = 12'bx;
    pwdata = 32'bx;
    pstrb = 4'bx;
    pprot = 3'bx;

    // outputs during reset
    repeat (2) @(posedge clk);
    #0.5 checking = 1'b1;
    repeat (RESET_CYCLES - 2) @(posedge clk);

    // release and run idle
    @(negedge clk) rst_n = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk);

    // one read of BUILD
    @(negedge clk);
    psel = 1'b1;
    pwrite = 1'b0;
    paddr = 12'h000;
    pstrb = 4'b0000;
    pprot = 3'b000;
    @(negedge clk) penable = 1'b1;

    // sampled just before each rising edge of the access phase
    #1.4;
    wait_cycles = 0;
    while (pready !== 1'b1 && wait_cycles < 16) begin
      wait_cycles = wait_cycles + 1;
      #3;
    end
    if (pready !== 1'b1) begin
      $display("[gate_x] ERROR no pready on the BUILD read");
      errors = errors + 1;
    end else if (^prdata === 1'bx || pslverr !== 1'b0) begin
      $display("[gate_x] ERROR BUILD read prdata=%h pslverr=%b", prdata, pslverr);
      errors = errors + 1;
    end else if (prdata[7:0] !== BUILD_VERSION || prdata[10:8] !== 3'b111) begin
      $display("[gate_x] ERROR BUILD read %h, expected version %0d and build 1_1_1", prdata,
               BUILD_VERSION);
      errors = errors + 1;
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    repeat (20) @(posedge clk);

    $display("[gate_x] dec_symbol=%b dec_soft=%b dec_error=%b after %0d cycles", dec_symbol,
             dec_soft, dec_error, cycle);
    if (errors == 0) begin
      $display("PASS gate_x");
    end else begin
      $display("FAIL gate_x, %0d errors", errors);
    end
    $finish;
  end

endmodule
