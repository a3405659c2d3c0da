// Checker of the echo canceller: residual latency, update sweep, store traffic, window writes and saturation.
module pk_ec_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         dp_restart,
    input logic         in_valid,
    input logic         in_missing,
    input logic         tx_valid,
    input logic         regs_ec_wr,
    input logic         ec_wr_busy,
    input logic         ec_valid,
    input logic [ 15:0] ec_resid,
    input logic         ec_sat_evt,
    input logic         ec_smp_take,
    input logic         ec_res_sat,
    input logic         ec_swp_act_q,
    input logic         ec_swp_off_q,
    input logic         ec_tx_take,
    input logic         ec_issue,
    input logic [  4:0] ec_issue_row,
    input logic         ec_s1_valid_q,
    input logic [  4:0] ec_s1_row_q,
    input logic         ec_s1_write,
    input logic         ec_s1_last,
    input logic [  5:0] ec_s1_sat,
    input logic         ec_swp_sat_q,
    input logic         ec_land,
    input logic         ec_tx_seen_q,
    input logic         ec_pend_q,
    input logic [  7:0] ec_pend_idx_q,
    input logic [ 15:0] ec_upd_step_q,
    input logic         ec_upd_en_q,
    input logic [ 23:0] ec_s1_reg_q,
    input logic         ec_sw_q,
    input logic         ec_issue_src,
    input logic [  6:0] ec_issue_fbase,
    input logic         ec_sym_new_q,
    input logic         ec_dec_take,
    input logic [143:0] ec_s1_coef,
    input logic [143:0] ec_s1_new,
    input logic [  7:0] ec_s1_base
);

  localparam int STEPS = 16;
  localparam int LANES = 6;
  localparam int CW = 24;  // coefficient S24F23
  localparam int LEV_W = 4;
  localparam int COEF_MAX = 2 ** (CW - 1) - 1;
  localparam int COEF_MIN = -(2 ** (CW - 1));

  // A lane moves by its level's magnitude times the step of its sample or not at all, clamped
  // at the S24F23 bounds, unless a window write to its tap lands at the same edge.
  function automatic bit update_in_bounds(input logic [143:0] old_row, input logic [143:0] new_row,
                                          input logic [23:0] levels, input logic [15:0] step,
                                          input bit enable, input bit land,
                                          input logic [7:0] land_idx, input logic [7:0] base);
    bit ok = 1;
    for (int lane = 0; lane < LANES; lane++) begin
      int old_value = int'($signed(old_row[lane*CW+:CW]));
      int new_value = int'($signed(new_row[lane*CW+:CW]));
      int level = int'($signed(levels[lane*LEV_W+:LEV_W]));
      int move = (level < 0 ? -level : level) * int'(step);
      int delta = new_value - old_value;
      int up = old_value + move;
      int down = old_value - move;
      if (land && (land_idx == base + 8'(lane))) continue;
      if (!enable) begin
        ok &= delta == 0;
      end else begin
        if (up > COEF_MAX) up = COEF_MAX;
        if (down < COEF_MIN) down = COEF_MIN;
        ok &= (new_value == old_value) || (new_value == up) || (new_value == down);
      end
    end
    return ok;
  endfunction

  integer chk_errors = 0;
  int rows_since_sample;

  // ROWS ISSUED PER SAMPLE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_since_sample <= 0;
    end else if (ec_smp_take) begin
      rows_since_sample <= 1;
    end else if (ec_issue) begin
      rows_since_sample <= rows_since_sample + 1;
    end
  end

  // RESIDUAL LATENCY
  a_resid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ec_smp_take |=> ec_valid)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ec_chk: no residual one cycle after the sample");
  end

  a_resid_source :
  assert property (@(posedge clk) disable iff (!rst_n) ec_valid |-> $past(ec_smp_take))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ec_chk: residual without a sample one cycle earlier");
  end

  a_missing_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      ec_smp_take && in_missing |=> ec_resid == 16'h0000)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ec_chk: missing sample with a non-zero residual");
  end

  a_restart_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) dp_restart |=> !ec_valid && !ec_s1_valid_q)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ec_chk: residual or update in the cycle after a restart cycle");
  end

  // UPDATE SWEEP
  a_sweep_free :
  assert property (@(posedge clk) disable iff (!rst_n) ec_smp_take |-> !ec_swp_act_q)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ec_chk: sample taken while the sweep of the previous one still runs");
  end

  a_one_late_symbol :
  assert property (@(posedge clk) disable iff (!rst_n) !(ec_swp_act_q && ec_swp_off_q && ec_tx_take))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ec_chk: two transmit symbols during one sweep");
  end

  // STORE TRAFFIC
  // One row of six words is read per cycle and written back in the next, sixteen rows per sample.
  a_rows_per_sample :
  assert property (@(posedge clk) disable iff (!rst_n) ec_issue |-> rows_since_sample < STEPS || ec_smp_take)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ec_chk: more than sixteen rows read for one sample");
  end

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) ec_s1_write |-> $past(
      ec_issue
  ) && ec_s1_row_q == $past(
      ec_issue_row
  ))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ec_chk: row written without being read in the cycle before");
  end

  // UPDATE STEP AND BOUNDS
  a_step_power :
  assert property (@(posedge clk) disable iff (!rst_n) ec_upd_en_q |-> $onehot(ec_upd_step_q))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ec_chk: update step is not a power of two from 2^0 to 2^15");
  end

  a_update_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) ec_s1_write |-> update_in_bounds(
      ec_s1_coef, ec_s1_new, ec_s1_reg_q, ec_upd_step_q, ec_upd_en_q, ec_land, ec_pend_idx_q,
      ec_s1_base
  ))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ec_chk: a tap moved by other than its level times the step of its sample");
  end

  // WINDOW WRITES
  a_write_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) ec_land |-> tx_valid || dp_restart || !ec_tx_seen_q)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ec_chk: window write landed off a transmit boundary");
  end

  a_write_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ec_wr |-> !ec_wr_busy)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ec_chk: window write accepted while another is pending");
  end

  a_busy_is_pending :
  assert property (@(posedge clk) disable iff (!rst_n) ec_wr_busy == ec_pend_q)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ec_chk: busy flag differs from the pending write");
  end

  a_write_lands :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ec_wr |=> ##[0:32] ec_land)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ec_chk: window write did not land within 33 cycles");
  end

  // SATURATION
  a_resid_sat_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      ec_smp_take && ec_res_sat ##1 (!dp_restart) [* 16] |=> ec_sat_evt)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ec_chk: saturated residual not counted");
  end

  a_coef_sat_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      ec_s1_write && ec_s1_last && (ec_swp_sat_q || (|ec_s1_sat)) |=> ec_sat_evt)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ec_chk: saturated update not counted");
  end

  // ERROR SOURCE
  a_switch_holds :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(ec_sw_q) |-> $past(dp_restart))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ec_chk: error source switched back outside restart");
  end

  // The deepest filtered level read is entry 97 of 98
  a_filtered_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ec_issue && ec_issue_src |-> ec_issue_fbase <= 7'd92)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ec_chk: filtered level read beyond the history");
  end

  // A decision lies on a sample grid point, so its sample is taken in the next cycle
  a_decision_on_grid :
  assert property (@(posedge clk) disable iff (!rst_n)
      ec_sym_new_q && !dp_restart |-> ec_smp_take)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ec_chk: decision not followed by a sample");
  end

  a_sat_cause :
  assert property (@(posedge clk) disable iff (!rst_n) ec_sat_evt |-> $past(
      ec_s1_valid_q && (ec_swp_sat_q || (|ec_s1_sat))
  ))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ec_chk: saturation count without a saturation");
  end

endmodule

bind pk_ec pk_ec_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .dp_restart   (dp_restart),
    .in_valid     (in_valid),
    .in_missing   (in_missing),
    .tx_valid     (tx_valid),
    .regs_ec_wr   (regs_ec_wr),
    .ec_wr_busy   (ec_wr_busy),
    .ec_valid     (ec_valid),
    .ec_resid     (ec_resid),
    .ec_sat_evt   (ec_sat_evt),
    .ec_smp_take  (ec_smp_take),
    .ec_res_sat   (ec_res_sat),
    .ec_swp_act_q (ec_swp_act_q),
    .ec_swp_off_q (ec_swp_off_q),
    .ec_tx_take   (ec_tx_take),
    .ec_issue     (ec_issue),
    .ec_issue_row ({ec_issue_phase, ec_issue_step}),
    .ec_s1_valid_q(ec_s1_valid_q),
    .ec_s1_row_q  (ec_s1_row_q),
    .ec_s1_write  (ec_s1_write),
    .ec_s1_last   (ec_s1_last),
    .ec_s1_sat    (ec_s1_sat),
    .ec_swp_sat_q (ec_swp_sat_q),
    .ec_land      (ec_land),
    .ec_tx_seen_q (ec_tx_seen_q),
    .ec_pend_q    (ec_pend_q),
    .ec_pend_idx_q(ec_pend_idx_q),
    .ec_upd_step_q(ec_upd_step_q),
    .ec_upd_en_q  (ec_upd_en_q),
    .ec_s1_reg_q  (ec_s1_reg_q),
    .ec_sw_q      (ec_sw_q),
    .ec_issue_src (ec_issue_src),
    .ec_issue_fbase(ec_issue_fbase),
    .ec_sym_new_q (ec_sym_new_q),
    .ec_dec_take  (ec_dec_take),
    .ec_s1_coef   (ec_s1_coef),
    .ec_s1_new    (ec_s1_new),
    .ec_s1_base   (ec_s1_base)
);
