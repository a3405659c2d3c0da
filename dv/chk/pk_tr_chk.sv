// Checker of timing recovery: numbering, symbol spacing, slip spacing and the look-ahead.
module pk_tr_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       dp_restart,
    input logic       lc_valid,
    input logic       tr_ip_valid,
    input logic [7:0] tr_ip_num,
    input logic       tr_sym_pre,
    input logic       tr_sym_fin,
    input logic [7:0] tr_sym_num,
    input logic       tr_slip_evt,
    input logic       dec_strobe,
    input logic [4:0] cfg_cursor
);

  localparam int SYM_GAP = 16;  // pre to fin, and the shortest symbol spacing
  localparam int SLIP_GAP = 64;
  localparam int OUT_LATE = 4;  // cycles from a round start to an interpolant or strobe
  localparam int SPACE_MAX = 63;
  localparam int REF_DEPTH = 32;  // cursor interpolants the loop can hold

  integer       chk_errors = 0;

  // RUNNING STATE
  logic   [7:0] next_num;
  logic         seen_any;
  logic   [7:0] last_num;  // newest interpolant handed out
  logic   [7:0] pre_num;  // number of the latest pre
  logic         pre_seen;
  logic   [5:0] pre_space;  // cycles since the latest pre, saturating
  logic         short_last;  // the latest spacing was 16 cycles
  logic   [6:0] slip_age;  // interpolants since the latest slip, saturating
  logic         slip_seen;
  logic   [3:0] since_lc;  // cycles since lc_valid, saturating

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_num   <= 8'd0;
      seen_any   <= 1'b0;
      last_num   <= 8'd0;
      pre_num    <= 8'd0;
      pre_seen   <= 1'b0;
      pre_space  <= 6'd0;
      short_last <= 1'b0;
      slip_age   <= 7'd0;
      slip_seen  <= 1'b0;
      since_lc   <= 4'hF;
    end else if (dp_restart) begin
      next_num   <= 8'd0;
      seen_any   <= 1'b0;
      pre_seen   <= 1'b0;
      pre_space  <= 6'd0;
      short_last <= 1'b0;
      slip_seen  <= 1'b0;
      since_lc   <= 4'hF;
    end else begin
      since_lc <= lc_valid ? 4'd1 : (since_lc == 4'hF) ? since_lc : since_lc + 4'd1;
      if (tr_ip_valid) begin
        next_num <= tr_ip_num + 8'd1;
        seen_any <= 1'b1;
        last_num <= tr_ip_num;
        if (tr_slip_evt) begin
          slip_age  <= 7'd0;
          slip_seen <= 1'b1;
        end else if (slip_age != 7'h7F) begin
          slip_age <= slip_age + 7'd1;
        end
      end
      if (tr_sym_pre) begin
        pre_num    <= tr_sym_num;
        pre_seen   <= 1'b1;
        pre_space  <= 6'd1;
        short_last <= pre_seen && (pre_space == 6'(SYM_GAP));
      end else if (pre_space != 6'(SPACE_MAX)) begin
        pre_space <= pre_space + 6'd1;
      end
    end
  end

  // INTERPOLANTS
  a_numbers :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_ip_valid && !dp_restart |-> tr_ip_num == next_num)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_chk: interpolant numbers not consecutive from 0");
  end

  a_ip_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_ip_valid && !dp_restart |-> since_lc == 4'(OUT_LATE) || since_lc == 4'(OUT_LATE - 1))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_chk: interpolant outside cycles 3 and 4 of its sample round");
  end

  a_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_ip_valid && !dp_restart && since_lc == 4'(OUT_LATE - 1) |=> tr_ip_valid || dp_restart)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_chk: early interpolant without a second one from its basepoint");
  end

  a_slip_with_ip :
  assert property (@(posedge clk) disable iff (!rst_n) tr_slip_evt |-> tr_ip_valid)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_chk: slip event without an interpolant");
  end

  a_slip_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_slip_evt && !dp_restart && slip_seen |-> slip_age >= 7'(SLIP_GAP - 1))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_chk: two slips less than 64 interpolants apart");
  end

  // SYMBOL STROBES
  a_sym_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tr_sym_pre || tr_sym_fin) && !dp_restart |-> since_lc == 4'(OUT_LATE))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_chk: symbol strobe outside cycle 4 of a sample round");
  end

  a_sym_odd :
  assert property (@(posedge clk) disable iff (!rst_n) tr_sym_pre || tr_sym_fin |-> tr_sym_num[0])
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_chk: even symbol number");
  end

  a_pre_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_sym_pre && !dp_restart && pre_seen |-> tr_sym_num == pre_num + 8'd2)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_chk: symbol numbers of consecutive pre strobes not two apart");
  end

  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_sym_pre && !dp_restart && pre_seen |->
      pre_space == 6'(SYM_GAP) || pre_space == 6'(2 * SYM_GAP) || pre_space == 6'(3 * SYM_GAP))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_chk: symbol spacing other than 16, 32 or 48 cycles");
  end

  a_no_two_short :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_sym_pre && !dp_restart && pre_seen && short_last |-> pre_space != 6'(SYM_GAP))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_chk: two 16-cycle symbol spacings in a row");
  end

  a_fin_after_pre :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_sym_fin && !dp_restart |-> pre_seen && pre_space == 6'(SYM_GAP) &&
      (tr_sym_pre || tr_sym_num == pre_num))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_chk: fin not 16 cycles after the pre of its symbol");
  end

  a_pre_to_fin :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_sym_pre && !dp_restart ##1 !dp_restart [* SYM_GAP - 1] |=> tr_sym_fin || dp_restart)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_chk: pre without its fin 16 cycles later");
  end

  // LOOK-AHEAD
  // Interpolant n_k - 1 is handed out by pre and n_k by fin, so the FFE never reads a missing tap.
  logic [7:0] newest_num;
  logic       newest_seen;
  logic [7:0] fin_need;

  assign newest_num  = tr_ip_valid ? tr_ip_num : last_num;
  assign newest_seen = tr_ip_valid || seen_any;
  assign fin_need    = tr_sym_pre ? pre_num : tr_sym_num;

  a_lookahead_pre :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_sym_pre && !dp_restart |->
      newest_seen && 8'(newest_num - (tr_sym_num - 8'd1)) < 8'd128)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_chk: pre before interpolant n_k - 1 was formed");
  end

  a_lookahead_fin :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_sym_fin && !dp_restart |-> newest_seen && 8'(newest_num - fin_need) < 8'd128)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_chk: fin before interpolant n_k was formed");
  end

  // CURSOR INTERPOLANTS AWAITING THEIR DECISION
  // Every interpolant n_k - K is the cursor of exactly one decided symbol, and decisions come
  // in symbol order, so the count of cursors formed less decisions made stays in 0..REF_DEPTH.
  logic       ref_push;
  logic [6:0] ref_held;

  assign ref_push = tr_ip_valid && !dp_restart && (tr_ip_num[0] ^ cfg_cursor[0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_held <= 7'd0;
    end else if (dp_restart) begin
      ref_held <= 7'd0;
    end else begin
      ref_held <= ref_held + 7'(ref_push) - 7'(dec_strobe);
    end
  end

  a_ref_formed :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_strobe && !dp_restart |-> ref_held != 7'd0 || ref_push)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_chk: decision before the cursor interpolant of its symbol");
  end

  a_ref_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_push && !dec_strobe |-> ref_held < 7'(REF_DEPTH))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_chk: more cursor interpolants waiting than the loop holds");
  end

  // RESTART
  a_restart_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_restart |=> !tr_ip_valid && !tr_sym_pre && !tr_sym_fin && !tr_slip_evt)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_tr_chk: output during restart");
  end

endmodule
