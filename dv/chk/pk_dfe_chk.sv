// Schedule, window, loop and tail section checks of pk_dfe.

// The reference arithmetic mixes 32-bit and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

`include "pk_unit.vh"

module pk_dfe_chk #(
    parameter int BIQUAD_ENABLE = 1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             dp_restart,
    input logic                             dp_restart_next,
    input logic                             tr_sym_pre,
    input logic                             tr_sym_fin,
    input logic                             ffe_valid,
    input logic [            PK_LOOP_W-1:0] ffe_y,
    input logic [            PK_REG_W-1:0] cfg_tail,
    input logic [          PK_DFE_TAPS-1:0] cfg_mask,
    input logic [PK_DFE_TAPS*PK_DFE_CW-1:0] bank_coef,
    input logic [  PK_TAILS*PK_GAIN_CW-1:0] bank_gain,
    input logic [   PK_POLES*PK_POLE_W-1:0] bank_pole,
    input logic [            PK_MODE_W-1:0] seq_mode,
    input logic [             PK_SYM_W-1:0] seq_ref_sym,
    input logic                             dec_strobe,
    input logic [             PK_SYM_W-1:0] dec_symbol,
    input logic [            PK_SOFT_W-1:0] dec_soft,
    input logic [            PK_SOFT_W-1:0] dec_error,
    input logic [            PK_LOOP_W-1:0] dfe_err_loop,
    input logic [            PK_LOOP_W-1:0] dfe_z_loop,
    input logic [             PK_LEV_W-1:0] dfe_fb_level,
    input logic                             dfe_sat_evt,
    input logic                             dfe_tail_valid,
    input logic [  PK_TAILS*PK_STATE_W-1:0] dfe_tail_state,
    input logic [             PK_TAILS-1:0] dfe_tail_clear,
    input logic                             dfe_tail_sat_evt,
    input logic                             dfe_tail_rb_req
);

  localparam int RND_SHIFT = PK_LOOP_F - PK_SOFT_F;
  localparam int HISTORY_LEN = PK_DFE_TAPS + 1;
  localparam int SPAN = 16;  // a symbol's tail events lie in pre .. pre + 15
  localparam int RB_FIRST = 8;
  localparam int RB_LAST = 14;

  int unsigned chk_fail_count = 0;

  // REFERENCE ARITHMETIC
  function automatic longint sat_to(longint value, int width);
    longint high;
    longint low;
    high = (longint'(1) <<< (width - 1)) - 1;
    low  = -(longint'(1) <<< (width - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic longint rnd_by(longint value, int shift);
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint coef_of(logic [PK_DFE_TAPS*PK_DFE_CW-1:0] bank, int tap);
    return longint'($signed(bank[(tap-1)*PK_DFE_CW+:PK_DFE_CW]));
  endfunction

  function automatic int level_of(logic [2:0] sym);
    return 2 * int'(sym) - 7;
  endfunction

  function automatic logic [2:0] slice8(longint z);
    longint d;
    d = (z + (longint'(8) <<< PK_LOOP_F)) >>> (PK_LOOP_F + 1);
    if (d < 0) return 3'd0;
    if (d > 7) return 3'd7;
    return 3'(d);
  endfunction

  // SCHEDULE HELPERS
  logic                             pre_live;
  logic                             ffe_live;
  logic [                      3:0] fin_age;  // bit n: fin n + 1 cycles ago
  logic [                      2:0] ffe_age;  // bit n: live ffe_valid n + 1 cycles ago
  logic [                      1:0] restart_age;
  logic [                 SPAN-1:0] pre_age;  // bit n: live pre n + 1 cycles ago
  logic                             restart_last;
  logic [PK_DFE_TAPS*PK_DFE_CW-1:0] coef_last;
  logic [          PK_DFE_TAPS-1:0] mask_last;
  logic [            PK_REG_W-1:0] tail_cfg_last;
  logic [  PK_TAILS*PK_GAIN_CW-1:0] gain_last;
  logic [   PK_POLES*PK_POLE_W-1:0] pole_last;
  logic                             window_same;
  logic [PK_SYM_W+2*PK_SOFT_W+2*PK_LOOP_W+PK_LEV_W-1:0] port_values;

  assign port_values = {dec_symbol, dec_soft, dec_error, dfe_err_loop, dfe_z_loop, dfe_fb_level};
  assign pre_live = tr_sym_pre && !dp_restart;
  assign ffe_live = ffe_valid && !dp_restart;
  assign window_same = bank_coef == coef_last && cfg_mask == mask_last &&
      cfg_tail == tail_cfg_last && bank_gain == gain_last && bank_pole == pole_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fin_age       <= '0;
      ffe_age       <= '0;
      restart_age   <= '0;
      pre_age       <= '0;
      restart_last  <= 1'b0;
      coef_last     <= '0;
      mask_last     <= '0;
      tail_cfg_last <= '0;
      gain_last     <= '0;
      pole_last     <= '0;
    end else begin
      fin_age       <= {fin_age[2:0], tr_sym_fin};
      ffe_age       <= {ffe_age[1:0], ffe_live};
      restart_age   <= {restart_age[0], dp_restart};
      pre_age       <= dp_restart ? '0 : {pre_age[SPAN-2:0], pre_live};
      restart_last  <= dp_restart_next;
      coef_last     <= bank_coef;
      mask_last     <= cfg_mask;
      tail_cfg_last <= cfg_tail;
      gain_last     <= bank_gain;
      pole_last     <= bank_pole;
    end
  end

  // TAIL MODEL
  // The sections run once per pre with the window values. At 16-cycle spacing
  // the decision of the previous symbol is still in flight at pre, so the
  // newest history entry is then D(k-2).
  logic [PK_LEV_W-1:0] history[HISTORY_LEN];  // D(k-1) first
  longint tail_kept[PK_TAILS];
  longint tail_older;  // biquad s[k-2] as kept
  int tail_run[PK_TAILS];
  longint tail_exp[PK_TAILS];  // s[k] as used in o[k]
  logic [PK_TAILS-1:0] tail_exp_clear;
  logic tail_exp_sat;
  logic [PK_TAILS-1:0] tail_on;  // sections enabled in the window
  longint tail_input[PK_TAILS];  // X 2^16
  logic [PK_TAILS-1:0] tail_cleared_before;  // cleared in the previous symbol
  longint win_tail;
  logic tail_exp_valid;

  function automatic bit section_on(logic [PK_REG_W-1:0] word, int section);
    if (section == PK_TAILS - 1 && BIQUAD_ENABLE == 0) return 0;
    return word[PK_TAIL_T1_EN+section];
  endfunction

  always_ff @(posedge clk) begin
    longint raw, s, acc, total, pole, coef_a1, coef_a2;
    int start, level, limit, shift;
    bit hit;
    if (!rst_n || dp_restart) begin
      for (int i = 0; i < PK_TAILS; i++) begin
        tail_kept[i] <= 0;
        tail_run[i]  <= 0;
        tail_exp[i]  <= 0;
      end
      tail_older <= 0;
      tail_exp_clear <= '0;
      tail_exp_sat <= 1'b0;
      tail_exp_valid <= 1'b0;
      tail_on <= '0;
      tail_cleared_before <= '0;
      win_tail <= 0;
    end else if (tr_sym_pre) begin
      limit = int'(cfg_tail[PK_TAIL_SAT_LIMIT_LSB+:PK_TAIL_SAT_LIMIT_W]);
      total = 0;
      tail_exp_sat <= 1'b0;
      tail_cleared_before <= tail_exp_clear;
      for (int i = 0; i < PK_TAILS; i++) begin
        start = int'(cfg_tail[PK_TAIL_N1_LSB+PK_TAIL_N_W*i+:PK_TAIL_N_W]) + 1;
        level = int'($signed(history[tr_sym_fin?start-1 : start]));
        tail_on[i] <= section_on(cfg_tail, i);
        shift = (i == PK_TAILS - 1) ? int'(cfg_tail[PK_TAIL_BQ_SHIFT_LSB+:PK_BQ_SHIFT_W]) : 0;
        tail_input[i] <= longint'(level) <<< (PK_STATE_F - shift);
        tail_exp_clear[i] <= 1'b0;
        if (!section_on(cfg_tail, i)) begin
          tail_kept[i] <= 0;
          tail_run[i]  <= 0;
          tail_exp[i]  <= 0;
          if (i == PK_TAILS - 1) tail_older <= 0;
        end else begin
          if (i < PK_TAILS - 1) begin
            pole = longint'($signed(bank_pole[i*PK_POLE_W+:PK_POLE_W]));
            acc  = pole * tail_kept[i];
          end else begin
            coef_a1 = longint'($signed(bank_pole[2*PK_POLE_W+:PK_POLE_W]));
            coef_a2 = longint'($signed(bank_pole[3*PK_POLE_W+:PK_POLE_W]));
            acc = -coef_a1 * tail_kept[i] - coef_a2 * tail_older;
          end
          raw = rnd_by(acc, PK_POLE_F) + (longint'(level) <<< (PK_STATE_F - shift));
          s   = sat_to(raw, PK_STATE_W);
          total += rnd_by(longint'($signed(bank_gain[i*PK_GAIN_CW+:PK_GAIN_CW])) * s,
                          PK_GAIN_CF - shift);
          tail_exp[i] <= s;
          hit = 0;
          if (s != raw) begin
            tail_exp_sat <= 1'b1;
            if (limit != 0 && (tail_run[i] + 1 >= limit || tail_run[i] == 255)) begin
              hit = 1;
              tail_run[i] <= 0;
            end else begin
              tail_run[i] <= (tail_run[i] == 255) ? 255 : tail_run[i] + 1;
            end
          end else begin
            tail_run[i] <= 0;
          end
          tail_exp_clear[i] <= hit;
          if (i == PK_TAILS - 1) tail_older <= hit ? 0 : tail_kept[i];
          tail_kept[i] <= hit ? 0 : s;
        end
      end
      win_tail <= total;
      tail_exp_valid <= 1'b1;
    end
  end

  // SYMBOL CAPTURE
  // The window copy moves on at fin, because at 16-cycle spacing the next
  // window opens in the same cycle.
  logic   [PK_DFE_TAPS*PK_DFE_CW-1:0] win_coef;
  logic   [          PK_DFE_TAPS-1:0] win_mask;
  logic   [PK_DFE_TAPS*PK_DFE_CW-1:0] sym_coef;
  logic   [          PK_DFE_TAPS-1:0] sym_mask;
  longint                             sym_tail;
  logic   [            PK_LOOP_W-1:0] sym_y;
  logic   [            PK_MODE_W-1:0] sym_mode;
  logic   [             PK_SYM_W-1:0] sym_ref;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_coef <= '0;
      win_mask <= '0;
      sym_coef <= '0;
      sym_mask <= '0;
      sym_tail <= 0;
      sym_y    <= '0;
      sym_mode <= '0;
      sym_ref  <= '0;
      for (int i = 0; i < HISTORY_LEN; i++) history[i] <= '0;
    end else if (dp_restart) begin
      for (int i = 0; i < HISTORY_LEN; i++) history[i] <= '0;
    end else begin
      if (tr_sym_pre) begin
        win_coef <= bank_coef;
        win_mask <= cfg_mask;
      end
      if (tr_sym_fin) begin
        sym_coef <= win_coef;
        sym_mask <= win_mask;
        sym_tail <= win_tail;
      end
      if (ffe_valid) begin
        sym_y    <= ffe_y;
        sym_mode <= seq_mode;
        sym_ref  <= seq_ref_sym;
      end
      if (dec_strobe) begin
        history[0] <= dfe_fb_level;
        for (int i = 1; i < HISTORY_LEN; i++) history[i] <= history[i-1];
      end
    end
  end

  // EXPECTED VALUES OF THE SYMBOL AT THE PORT
  longint exp_q_raw;
  longint exp_q;
  longint exp_z_raw;
  longint exp_z;
  longint port_z;
  longint port_e_raw;
  longint port_e;
  int     ref_level;
  int     soft_value;
  int     soft_low;
  int     soft_high;
  logic   exp_sat;
  logic   exp_data;
  logic   z_ok;
  logic   d8_ok;
  logic   d2_ok;
  logic   region_ok;
  logic   level_ok;
  logic   soft_ok;
  logic   error_ok;

  always_comb begin
    exp_q_raw = sym_tail;
    for (int tap = 2; tap <= PK_DFE_TAPS; tap++) begin
      if (sym_mask[tap-1]) begin
        exp_q_raw += 2 * coef_of(sym_coef, tap) * longint'($signed(history[tap-1]));
      end
    end
    exp_q = sat_to(exp_q_raw, PK_LOOP_W);
    exp_z_raw = longint'($signed(sym_y)) - exp_q;
    if (sym_mask[0]) exp_z_raw -= 2 * coef_of(sym_coef, 1) * longint'($signed(history[0]));
    exp_z = sat_to(exp_z_raw, PK_LOOP_W);
    exp_data = sym_mode == PK_MODE_DATA;

    port_z = longint'($signed(dfe_z_loop));
    ref_level = (sym_mode == PK_MODE_TRAIN) ? level_of(sym_ref) : level_of(dec_symbol);
    port_e_raw = port_z - (longint'(ref_level) <<< PK_LOOP_F);
    port_e = sat_to(port_e_raw, PK_LOOP_W);
    exp_sat = (exp_q != exp_q_raw) || (exp_z != exp_z_raw) || (port_e != port_e_raw);

    // A DATA decision d lies between the soft boundaries 512 d - 2048 and
    // 512 d - 1536, each reachable by rounding from either side.
    soft_value = int'($signed(dec_soft));
    soft_low = 512 * int'(dec_symbol) - 2048;
    soft_high = soft_low + 512;
    region_ok = (dec_symbol == 3'd0 || soft_value >= soft_low) &&
        (dec_symbol == 3'd7 || soft_value <= soft_high);

    z_ok = port_z == exp_z;
    d8_ok = dec_symbol == slice8(port_z);
    d2_ok = dec_symbol == (port_z < 0 ? 3'd1 : 3'd6);
    level_ok = int'($signed(dfe_fb_level)) == ref_level;
    soft_ok = longint'($signed(dec_soft)) == sat_to(rnd_by(port_z, RND_SHIFT), PK_SOFT_W);
    error_ok = longint'($signed(dfe_err_loop)) == port_e &&
        longint'($signed(dec_error)) == sat_to(rnd_by(port_e, RND_SHIFT), PK_SOFT_W);
  end

  // EXPECTED TAIL PORT VALUES
  logic tail_state_ok;
  logic tail_clear_ok;
  logic tail_zero_ok;  // disabled sections read zero
  logic tail_restart_ok;  // a cleared section restarts from zero
  logic tail_pre_recent;
  logic tail_rb_slot;

  always_comb begin
    tail_state_ok = 1'b1;
    tail_zero_ok = 1'b1;
    tail_restart_ok = 1'b1;
    for (int i = 0; i < PK_TAILS; i++) begin
      if (longint'($signed(dfe_tail_state[i*PK_STATE_W+:PK_STATE_W])) != tail_exp[i]) begin
        tail_state_ok = 1'b0;
      end
      if (!tail_on[i] && dfe_tail_state[i*PK_STATE_W+:PK_STATE_W] != '0) tail_zero_ok = 1'b0;
      // s = rnd(0, 22) + X 2^16, for either section kind
      if (tail_on[i] && tail_cleared_before[i] && longint'($signed(
              dfe_tail_state[i*PK_STATE_W+:PK_STATE_W]
          )) != tail_input[i]) begin
        tail_restart_ok = 1'b0;
      end
    end
    tail_clear_ok = dfe_tail_clear == tail_exp_clear;
    tail_pre_recent = |pre_age[SPAN-2:0] || pre_live;
    tail_rb_slot = |pre_age[RB_LAST-1:RB_FIRST-1];
  end

  // SCHEDULE
  a_fin_after_pre :
  assert property (@(posedge clk) disable iff (!rst_n || dp_restart)
      tr_sym_pre |-> ##(PK_T_PRE) tr_sym_fin)
  else begin
    chk_fail_count++;
    $error("fin missing 16 cycles after pre");
  end

  a_fin_before_valid :
  assert property (@(posedge clk) disable iff (!rst_n || dp_restart) ffe_valid |-> fin_age[3])
  else begin
    chk_fail_count++;
    $error("ffe_valid without fin 4 cycles before");
  end

  a_pre_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || dp_restart)
      tr_sym_pre |=> !tr_sym_pre [* 15])
  else begin
    chk_fail_count++;
    $error("pre strobes closer than 16 cycles");
  end

  a_no_double_short :
  assert property (@(posedge clk) disable iff (!rst_n || dp_restart)
      tr_sym_pre ##16 tr_sym_pre |-> ##16 !tr_sym_pre)
  else begin
    chk_fail_count++;
    $error("two 16-cycle symbol spacings in a row");
  end

  a_restart_next :
  assert property (@(posedge clk) disable iff (!rst_n) dp_restart == restart_last || $past(!rst_n))
  else begin
    chk_fail_count++;
    $error("dp_restart differs from dp_restart_next of the cycle before");
  end

  a_dec_after_valid :
  assert property (@(posedge clk) disable iff (!rst_n || dp_restart)
      ffe_valid |-> ##(PK_T_DFE) dec_strobe)
  else begin
    chk_fail_count++;
    $error("dec_strobe missing 3 cycles after ffe_valid");
  end

  a_valid_before_dec :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_strobe |-> ffe_age[PK_T_DFE-1] && restart_age == 2'b00)
  else begin
    chk_fail_count++;
    $error("dec_strobe without ffe_valid 3 cycles before, or across a restart");
  end

  a_no_dec_in_restart :
  assert property (@(posedge clk) disable iff (!rst_n) dp_restart |-> !dec_strobe && !dfe_sat_evt)
  else begin
    chk_fail_count++;
    $error("dec_strobe or dfe_sat_evt during restart");
  end

  a_sat_with_dec :
  assert property (@(posedge clk) disable iff (!rst_n) dfe_sat_evt |-> dec_strobe)
  else begin
    chk_fail_count++;
    $error("dfe_sat_evt without dec_strobe");
  end

  // HELD VALUES
  // The first restart cycle still shows the last decision, and the restart
  // clears the values at its end.
  a_values_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dec_strobe && !restart_age[0] |-> $stable(port_values))
  else begin
    chk_fail_count++;
    $error("decision ports or loop values changed without dec_strobe");
  end

  a_values_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) restart_age[0] |-> port_values == '0)
  else begin
    chk_fail_count++;
    $error("decision ports or loop values not zero after a restart cycle");
  end

  // WINDOW
  a_window_stable :
  assert property (@(posedge clk) disable iff (!rst_n || dp_restart)
      tr_sym_pre |=> window_same [* (PK_WIN_LEN - 1)])
  else begin
    chk_fail_count++;
    $error("coefficients, gains, poles or configuration changed inside the bank window");
  end

  a_z_from_window :
  assert property (@(posedge clk) disable iff (!rst_n) dec_strobe |-> z_ok)
  else begin
    chk_fail_count++;
    $error("z %0d differs from %0d formed with the window coefficients and tails", port_z, exp_z);
  end

  // SLICER AND PORT VALUES
  a_symbol_data :
  assert property (@(posedge clk) disable iff (!rst_n) dec_strobe && exp_data |-> d8_ok)
  else begin
    chk_fail_count++;
    $error("DATA decision %0d does not slice z %0d", dec_symbol, port_z);
  end

  a_symbol_soft_region :
  assert property (@(posedge clk) disable iff (!rst_n) dec_strobe && exp_data |-> region_ok)
  else begin
    chk_fail_count++;
    $error("DATA decision %0d outside the region of soft value %0d", dec_symbol, soft_value);
  end

  a_symbol_two_level :
  assert property (@(posedge clk) disable iff (!rst_n) dec_strobe && !exp_data |-> d2_ok)
  else begin
    chk_fail_count++;
    $error("two-level decision %0d for z %0d", dec_symbol, port_z);
  end

  a_fb_level :
  assert property (@(posedge clk) disable iff (!rst_n) dec_strobe |-> level_ok)
  else begin
    chk_fail_count++;
    $error("feedback level %0d, reference %0d", $signed(dfe_fb_level), ref_level);
  end

  a_soft :
  assert property (@(posedge clk) disable iff (!rst_n) dec_strobe |-> soft_ok)
  else begin
    chk_fail_count++;
    $error("soft value %0d for z %0d", $signed(dec_soft), port_z);
  end

  a_error :
  assert property (@(posedge clk) disable iff (!rst_n) dec_strobe |-> error_ok)
  else begin
    chk_fail_count++;
    $error("errors %0d and %0d for z %0d", $signed(dfe_err_loop), $signed(dec_error), port_z);
  end

  a_sat_value :
  assert property (@(posedge clk) disable iff (!rst_n) dec_strobe |-> dfe_sat_evt == exp_sat)
  else begin
    chk_fail_count++;
    $error("dfe_sat_evt %0b, saturation seen %0b", dfe_sat_evt, exp_sat);
  end

  // TAIL SECTIONS
  a_tail_valid_per_pre :
  assert property (@(posedge clk) disable iff (!rst_n || dp_restart)
      tr_sym_pre |-> ##[0:SPAN-1] dfe_tail_valid)
  else begin
    chk_fail_count++;
    $error("no dfe_tail_valid within 15 cycles of pre");
  end

  a_tail_valid_once :
  assert property (@(posedge clk) disable iff (!rst_n || dp_restart)
      dfe_tail_valid |-> tail_pre_recent ##1 !dfe_tail_valid [* (SPAN - 1)])
  else begin
    chk_fail_count++;
    $error("dfe_tail_valid without a pre in the 15 cycles before, or twice for one symbol");
  end

  a_tail_no_pulse_in_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_restart |-> !dfe_tail_valid && !dfe_tail_sat_evt && !dfe_tail_rb_req)
  else begin
    chk_fail_count++;
    $error("tail event during restart");
  end

  a_tail_state :
  assert property (@(posedge clk) disable iff (!rst_n) dfe_tail_valid |-> tail_state_ok)
  else begin
    chk_fail_count++;
    $error("tail states %0d %0d %0d, expected %0d %0d %0d", $signed(dfe_tail_state[0+:PK_STATE_W]),
           $signed(dfe_tail_state[PK_STATE_W+:PK_STATE_W]),
           $signed(dfe_tail_state[2*PK_STATE_W+:PK_STATE_W]), tail_exp[0], tail_exp[1],
           tail_exp[2]);
  end

  a_tail_clear :
  assert property (@(posedge clk) disable iff (!rst_n) dfe_tail_valid |-> tail_clear_ok)
  else begin
    chk_fail_count++;
    $error("tail clear %03b, expected %03b", dfe_tail_clear, tail_exp_clear);
  end

  a_tail_disabled_zero :
  assert property (@(posedge clk) disable iff (!rst_n) dfe_tail_valid |-> tail_zero_ok)
  else begin
    chk_fail_count++;
    $error("a disabled tail section has a non-zero state");
  end

  a_tail_cleared_zero :
  assert property (@(posedge clk) disable iff (!rst_n) dfe_tail_valid |-> tail_restart_ok)
  else begin
    chk_fail_count++;
    $error("a section cleared in the symbol before did not restart from a zero state");
  end

  a_tail_sat_evt :
  assert property (@(posedge clk) disable iff (!rst_n)
      dfe_tail_sat_evt |-> tail_pre_recent && tail_exp_sat && tail_exp_valid)
  else begin
    chk_fail_count++;
    $error("dfe_tail_sat_evt without a saturated tail update in this symbol");
  end

  a_tail_sat_evt_once :
  assert property (@(posedge clk) disable iff (!rst_n || dp_restart)
      dfe_tail_sat_evt |=> !dfe_tail_sat_evt [* (SPAN - 1)])
  else begin
    chk_fail_count++;
    $error("two tail saturation events for one symbol");
  end

  a_tail_rb_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      dfe_tail_rb_req |-> tail_rb_slot && (|dfe_tail_clear))
  else begin
    chk_fail_count++;
    $error("dfe_tail_rb_req outside pre + 8 .. pre + 14, or without a cleared section");
  end

  a_tail_rb_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n || dp_restart)
      dfe_tail_valid && (|dfe_tail_clear) |-> ##[0:RB_LAST] dfe_tail_rb_req)
  else begin
    chk_fail_count++;
    $error("a section clear without a rollback request");
  end

endmodule
