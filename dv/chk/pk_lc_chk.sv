// Checker of the line conditioner: latency, restart, gain integrator and saturation events.
module pk_lc_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        dp_restart,
    input logic        ec_valid,
    input logic        cfg_agc_gain_wr,
    input logic [15:0] cfg_agc_gain,
    input logic        cfg_blw_en,
    input logic        seq_agc_enable,
    input logic        dfe_err_valid,
    input logic        lc_valid,
    input logic [15:0] lc_sample,
    input logic [15:0] lc_agc_gain,
    input logic [23:0] lc_blw_est,
    input logic        lc_sat_evt,
    input logic [23:0] lc_agc_acc
);

  localparam logic [15:0] SMP_MAX = 16'h7FFF;
  localparam logic [15:0] SMP_MIN = 16'h8000;
  localparam logic [23:0] BLW_MAX = 24'h7F_FFFF;
  localparam logic [23:0] BLW_MIN = 24'h80_0000;
  localparam logic [23:0] ACC_MAX = 24'hFF_FFFF;

  integer chk_errors = 0;

  logic   sample_at_limit;
  logic   blw_at_limit;
  logic   acc_at_limit;

  assign sample_at_limit = (lc_sample == SMP_MAX) || (lc_sample == SMP_MIN);
  assign blw_at_limit = (lc_blw_est == BLW_MAX) || (lc_blw_est == BLW_MIN);
  assign acc_at_limit = (lc_agc_acc == 24'h0) || (lc_agc_acc == ACC_MAX);

  // LATENCY
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ec_valid && !dp_restart) ##1 (!dp_restart) [* 2] |=> lc_valid)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_lc_chk: lc_valid missing 3 cycles after ec_valid");
  end

  a_latency_source :
  assert property (@(posedge clk) disable iff (!rst_n) lc_valid |-> $past(
      ec_valid, 3
  ) && !$past(
      dp_restart, 1
  ) && !$past(
      dp_restart, 2
  ) && !$past(
      dp_restart, 3
  ))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_lc_chk: lc_valid without ec_valid 3 cycles earlier");
  end

  // RESTART
  a_restart_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_restart |=> !lc_valid && !lc_sat_evt && lc_blw_est == 24'h0)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_lc_chk: output or BLW estimate not cleared by restart");
  end

  a_restart_keeps_gain :
  assert property (@(posedge clk) disable iff (!rst_n) dp_restart && !cfg_agc_gain_wr |=> $stable(
      lc_agc_acc
  ))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_lc_chk: gain integrator moved during restart");
  end

  // GAIN INTEGRATOR
  a_gain_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      !seq_agc_enable && !cfg_agc_gain_wr |=> $stable(
      lc_agc_acc
  ))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_lc_chk: gain integrator moved while frozen");
  end

  a_gain_write :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_agc_gain_wr |=> lc_agc_acc == {$past(
      cfg_agc_gain
  ), 8'h00})
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_lc_chk: gain write not loaded");
  end

  a_gain_port :
  assert property (@(posedge clk) disable iff (!rst_n) lc_agc_gain == lc_agc_acc[23:8])
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_lc_chk: lc_agc_gain is not the gain in use");
  end

  // BLW ESTIMATE
  a_blw_source :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      lc_blw_est
  ) |-> $past(
      dfe_err_valid && cfg_blw_en, 2
  ) || $past(
      dp_restart
  ))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_lc_chk: BLW estimate changed without a decision");
  end

  // SATURATION EVENT
  a_sat_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      lc_sat_evt |-> sample_at_limit || blw_at_limit || acc_at_limit)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_lc_chk: saturation event with no value at a limit");
  end

endmodule
