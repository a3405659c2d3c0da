// Checker of the matched delay: latency, data, numbering and symbol strobes.
module pk_tr_bypass_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        dp_restart,
    input logic [ 4:0] cfg_cursor,
    input logic        lc_valid,
    input logic [15:0] lc_sample,
    input logic        tr_ip_valid,
    input logic [15:0] tr_ip_value,
    input logic [ 7:0] tr_ip_num,
    input logic        tr_sym_pre,
    input logic        tr_sym_fin,
    input logic [ 7:0] tr_sym_num,
    input logic        tr_slot_busy
);

  localparam int DELAY = 36;
  localparam int SYM_GAP = 16;
  localparam logic [6:0] SEEN_MAX = 7'h7F;

  integer       chk_errors = 0;

  // The long $past depths are intended, the cost is a shift register in simulation only.
  /* verilator lint_off TICKCOUNT */

  // REFERENCE COUNT
  logic   [7:0] next_num;
  logic   [6:0] seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_num <= 8'h0;
      seen     <= 7'h0;
    end else if (dp_restart) begin
      next_num <= 8'h0;
      seen     <= 7'h0;
    end else if (tr_ip_valid) begin
      next_num <= tr_ip_num + 8'd1;
      if (seen != SEEN_MAX) begin
        seen <= seen + 7'd1;
      end
    end
  end

  // DELAY
  a_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lc_valid && !dp_restart) ##1 (!dp_restart) [* DELAY-1] |=>
      tr_ip_valid && tr_ip_value == $past(
      lc_sample, DELAY
  ))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_bypass_chk: interpolant missing or wrong 36 cycles after lc_valid");
  end

  a_delay_source :
  assert property (@(posedge clk) disable iff (!rst_n) tr_ip_valid |-> $past(lc_valid, DELAY))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_bypass_chk: interpolant without a sample 36 cycles earlier");
  end

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) lc_valid && !dp_restart |-> !tr_slot_busy)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_bypass_chk: sample written into a busy slot");
  end

  // NUMBERING
  a_numbers :
  assert property (@(posedge clk) disable iff (!rst_n) tr_ip_valid |-> tr_ip_num == next_num)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_bypass_chk: interpolant numbers not consecutive from 0");
  end

  // SYMBOL STROBES
  a_pre_to_fin :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tr_sym_pre && !dp_restart) ##1 (!dp_restart) [* SYM_GAP-1] |=>
      tr_sym_fin && tr_sym_num == $past(
      tr_sym_num, SYM_GAP
  ))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_bypass_chk: fin missing 16 cycles after pre");
  end

  a_fin_from_pre :
  assert property (@(posedge clk) disable iff (!rst_n) tr_sym_fin |-> $past(
      tr_sym_pre, SYM_GAP
  ) && tr_sym_num == $past(
      tr_sym_num, SYM_GAP
  ))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_bypass_chk: fin without pre 16 cycles earlier");
  end

  a_sym_number :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_sym_pre || tr_sym_fin |-> tr_ip_valid && tr_sym_num[0] && !(tr_sym_pre && tr_sym_fin) &&
      tr_sym_num == (tr_ip_num | 8'd1))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_bypass_chk: symbol strobe with a wrong number");
  end

  a_sym_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_ip_valid && (tr_sym_pre || tr_sym_fin) |-> tr_sym_fin == tr_ip_num[0])
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_bypass_chk: pre on an odd or fin on an even interpolant");
  end

  a_cursor :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_ip_valid |-> (tr_sym_pre || tr_sym_fin) == ((seen | 7'd1) >= {2'b00, $past(
      cfg_cursor
  )}))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_bypass_chk: symbol strobe against the cursor rule");
  end

  // RESTART
  a_restart_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_restart |=> !tr_ip_valid && !tr_sym_pre && !tr_sym_fin)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_bypass_chk: output during restart");
  end

  /* verilator lint_on TICKCOUNT */

endmodule
