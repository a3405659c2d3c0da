// Schedule, window and loop checks of pk_dfe.

// The reference arithmetic mixes 32-bit and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module pk_dfe_chk (
    input logic             clk,
    input logic             rst_n,
    input logic             dp_restart,
    input logic             tr_sym_pre,
    input logic             tr_sym_fin,
    input logic             ffe_valid,
    input logic [     23:0] ffe_y,
    input logic [     15:0] cfg_mask,
    input logic [16*18-1:0] bank_coef,
    input logic [     23:0] tail_sum,
    input logic [      1:0] seq_mode,
    input logic [      2:0] seq_ref_sym,
    input logic             dec_strobe,
    input logic [      2:0] dec_symbol,
    input logic [     11:0] dec_soft,
    input logic [     11:0] dec_error,
    input logic [     23:0] dfe_err_loop,
    input logic [     23:0] dfe_z_loop,
    input logic [      3:0] dfe_fb_level,
    input logic             dfe_sat_evt
);

  `include "pk_defs.vh"

  localparam int RND_SHIFT = PK_LOOP_F - PK_SOFT_F;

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

  function automatic longint coef_of(logic [16*18-1:0] bank, int tap);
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
  logic             ffe_live;
  logic [      3:0] fin_age;  // bit n: fin n + 1 cycles ago
  logic [      2:0] ffe_age;  // bit n: live ffe_valid n + 1 cycles ago
  logic [      1:0] restart_age;
  logic [16*18-1:0] coef_last;
  logic [     15:0] mask_last;
  logic             window_same;

  assign ffe_live = ffe_valid && !dp_restart;
  assign window_same = bank_coef == coef_last && cfg_mask == mask_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fin_age     <= '0;
      ffe_age     <= '0;
      restart_age <= '0;
      coef_last   <= '0;
      mask_last   <= '0;
    end else begin
      fin_age     <= {fin_age[2:0], tr_sym_fin};
      ffe_age     <= {ffe_age[1:0], ffe_live};
      restart_age <= {restart_age[0], dp_restart};
      coef_last   <= bank_coef;
      mask_last   <= cfg_mask;
    end
  end

  // SYMBOL CAPTURE
  // The window copy moves on at fin, because at 16-cycle spacing the next
  // window opens in the same cycle.
  logic [16*18-1:0] win_coef;
  logic [     15:0] win_mask;
  logic [16*18-1:0] sym_coef;
  logic [     15:0] sym_mask;
  logic [     23:0] sym_tail;
  logic [     23:0] sym_y;
  logic [      1:0] sym_mode;
  logic [      2:0] sym_ref;
  logic [      3:0] history  [PK_DFE_TAPS];  // D(k-1) first

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_coef <= '0;
      win_mask <= '0;
      sym_coef <= '0;
      sym_mask <= '0;
      sym_tail <= '0;
      sym_y    <= '0;
      sym_mode <= '0;
      sym_ref  <= '0;
      for (int i = 0; i < PK_DFE_TAPS; i++) history[i] <= '0;
    end else if (dp_restart) begin
      for (int i = 0; i < PK_DFE_TAPS; i++) history[i] <= '0;
    end else begin
      if (tr_sym_pre) begin
        win_coef <= bank_coef;
        win_mask <= cfg_mask;
      end
      if (tr_sym_fin) begin
        sym_coef <= win_coef;
        sym_mask <= win_mask;
        sym_tail <= tail_sum;
      end
      if (ffe_valid) begin
        sym_y    <= ffe_y;
        sym_mode <= seq_mode;
        sym_ref  <= seq_ref_sym;
      end
      if (dec_strobe) begin
        history[0] <= dfe_fb_level;
        for (int i = 1; i < PK_DFE_TAPS; i++) history[i] <= history[i-1];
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
    exp_q_raw = longint'($signed(sym_tail));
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
  assert property (@(posedge clk) disable iff (!rst_n) dp_restart |-> !dec_strobe)
  else begin
    chk_fail_count++;
    $error("dec_strobe during restart");
  end

  a_sat_with_dec :
  assert property (@(posedge clk) disable iff (!rst_n) dfe_sat_evt |-> dec_strobe)
  else begin
    chk_fail_count++;
    $error("dfe_sat_evt without dec_strobe");
  end

  // WINDOW
  a_window_stable :
  assert property (@(posedge clk) disable iff (!rst_n || dp_restart)
      tr_sym_pre |=> window_same [* (PK_WIN_LEN - 1)])
  else begin
    chk_fail_count++;
    $error("coefficients or mask changed inside the bank window");
  end

  a_z_from_window :
  assert property (@(posedge clk) disable iff (!rst_n) dec_strobe |-> z_ok)
  else begin
    chk_fail_count++;
    $error("z %0d differs from %0d formed with the window coefficients", port_z, exp_z);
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

endmodule
