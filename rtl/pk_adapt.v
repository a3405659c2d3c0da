// Adaptation engine: LMS updates of the FFE, DFE, tail gains and poles written into the pending bank.
module pk_adapt #(
    parameter integer TR_ENABLE = 0,
    parameter integer BIQUAD_ENABLE = 1
) (
    clk,
    rst_n,
    dp_restart,
    tr_sym_pre,
    ffe_valid,
    ffe_num,
    seq_state,
    dec_strobe,
    dec_error,
    dfe_fb_level,
    dfe_tail_valid,
    dfe_tail_state,
    dfe_tail_clear,
    mon_bank_a,
    mon_ffe_mask,
    mon_dfe_mask,
    mon_tail_cfg,
    mon_bnd,
    mon_rb_land,
    mon_prop_take,
    mon_a_reload,
    cfg_adapt_en,
    cfg_adapt,
    cfg_gear_ffe,
    cfg_gear_dfe,
    cfg_gear_gain,
    cfg_gear_pole,
    cfg_gear_len,
    cfg_freeze,
    cfg_cursor,
    cfg_tr_free,
    adapt_ffe_rd_num,
    ffe_adapt_rd_data,
    adapt_wr_en,
    adapt_wr_idx,
    adapt_wr_data,
    adapt_prop,
    adapt_sat_evt
);

  `include "pk_defs.vh"
  `include "pk_regmap.vh"

  localparam integer CFG_W = 32;
  localparam integer CURSOR_W = 5;
  localparam integer LANES = PK_ADAPT_LANES;
  localparam integer RD_LANES = PK_ADAPT_RD_LANES;
  localparam integer RD_LANE_AW = 2;
  localparam integer SLOTS = 10;
  localparam integer GEAR_W = PK_GEARS * PK_GEAR_SH_W;
  localparam integer GLEN_W = 3 * PK_GEAR_LEN_W;
  localparam integer S_W = PK_SENS_W;
  localparam integer TAIL_ST_W = PK_TAILS * PK_STATE_W;
  localparam integer POLES = 4;
  localparam integer X_EXT = PK_POLE_EXT;

  // Update schedule, cycles after the boundary that opens it
  localparam integer PH_W = 4;
  localparam [PH_W-1:0] PH_WEN = 4'd1;  // word enables formed
  localparam integer PH_BASE_INT = 3;  // slot s reads its bank word at s + 3
  localparam integer PH_KEEP_INT = 4;  // and decides its write at s + 4
  localparam [PH_W-1:0] PH_XCAP = 4'd5;  // pole words written
  localparam [PH_W-1:0] PH_SLIP = 4'd9;  // pre of the next window at 16-cycle spacing
  localparam [PH_W-1:0] PH_END = 4'd14;  // proposal and saturation registered
  localparam [PH_W-1:0] PH_LAST = 4'd15;
  localparam integer WIN_AW = 3;
  localparam [WIN_AW-1:0] WIN_RD = 3'd6;  // first interpolant address
  localparam [WIN_AW-1:0] WIN_LAST = 3'd7;
  localparam integer RD_BLK_AW = 3;

  localparam integer HIST = PK_DFE_TAPS + 1;  // D(k) .. D(k-16)
  localparam integer UNIT_W = 6;  // 64 decisions per gear and start unit
  localparam integer CU_W = PK_GEAR_LEN_W + 2;
  localparam integer TU_W = PK_ADAPT_START_W;
  localparam [UNIT_W-1:0] UNIT_LAST = {UNIT_W{1'b1}};
  localparam [CU_W-1:0] CU_MAX = {CU_W{1'b1}};
  localparam [TU_W-1:0] TU_MAX = {TU_W{1'b1}};
  localparam integer GEAR_AW = 2;

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire dp_restart;
  input wire tr_sym_pre;
  input wire ffe_valid;
  input wire [PK_NUM_W-1:0] ffe_num;
  input wire [PK_SEQ_W-1:0] seq_state;
  input wire dec_strobe;
  input wire [PK_ERR_W-1:0] dec_error;
  input wire [PK_LEV_W-1:0] dfe_fb_level;
  input wire dfe_tail_valid;
  input wire [TAIL_ST_W-1:0] dfe_tail_state;
  input wire [PK_TAILS-1:0] dfe_tail_clear;
  input wire [PK_BANK_W-1:0] mon_bank_a;
  input wire [PK_FFE_TAPS-1:0] mon_ffe_mask;
  input wire [PK_DFE_TAPS-1:0] mon_dfe_mask;
  input wire [CFG_W-1:0] mon_tail_cfg;
  input wire mon_bnd;
  input wire mon_rb_land;
  input wire mon_prop_take;
  input wire mon_a_reload;
  input wire cfg_adapt_en;
  input wire [CFG_W-1:0] cfg_adapt;
  input wire [GEAR_W-1:0] cfg_gear_ffe;
  input wire [GEAR_W-1:0] cfg_gear_dfe;
  input wire [GEAR_W-1:0] cfg_gear_gain;
  input wire [GEAR_W-1:0] cfg_gear_pole;
  input wire [GLEN_W-1:0] cfg_gear_len;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CFG_W-1:0] cfg_freeze;  // whole register, reserved bits unread
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CURSOR_W-1:0] cfg_cursor;
  input wire cfg_tr_free;  // timing anchor on, cursor tap and b1 adapt
  output wire [RD_LANES*PK_NUM_W-1:0] adapt_ffe_rd_num;
  input wire [RD_LANES*PK_SMP_W-1:0] ffe_adapt_rd_data;
  output wire [LANES-1:0] adapt_wr_en;
  output wire [LANES*PK_BANK_AW-1:0] adapt_wr_idx;
  output wire [LANES*PK_WORD_W-1:0] adapt_wr_data;
  output wire adapt_prop;
  output wire adapt_sat_evt;

  // SLOT TABLE
  // Lanes 0 to 3 take the poles, then the FFE taps 4 (s - 1) + lane in the
  // cycles the interpolant port serves them, then DFE taps 1 to 4. Lanes 4
  // and 5 take the gains and the other DFE taps. Poles come first, so the
  // monitor sees them early.
  function automatic integer slot_word;
    input integer lane;
    input integer slot;
    begin
      slot_word = -1;
      if (lane < RD_LANES) begin
        if (slot == 0) slot_word = PK_BK_P1 + lane;
        else if (slot <= 8) slot_word = PK_BK_FFE + RD_LANES * (slot - 1) + lane;
        else if (slot == 9) slot_word = PK_BK_DFE + lane;
      end else if (lane == RD_LANES) begin
        if (slot == 0) slot_word = PK_BK_GAIN;
        else if (slot <= 7) slot_word = PK_BK_DFE + 3 + slot;
      end else begin
        if (slot == 0) slot_word = PK_BK_GAIN + 1;
        else if (slot == 1) slot_word = PK_BK_GAIN + 2;
        else if (slot <= 6) slot_word = PK_BK_DFE + 9 + slot;
      end
    end
  endfunction

  function automatic [PK_ADAPT_KIND_W-1:0] word_kind;
    input integer word;
    begin
      if (word < PK_BK_DFE) word_kind = PK_ADAPT_KIND_FFE;
      else if (word < PK_BK_GAIN) word_kind = PK_ADAPT_KIND_DFE;
      else if (word < PK_BK_P1) word_kind = PK_ADAPT_KIND_GAIN;
      else word_kind = PK_ADAPT_KIND_POLE;
    end
  endfunction

  // WINDOW SEQUENCE
  // Symbols alternate between two tags, so the data of symbol k stays
  // readable while window k + 1 captures its own.
  reg win_act_q;
  reg [WIN_AW-1:0] win_cnt_q;
  reg win_tag_q;  // tag of the latest window
  wire win_bnd;
  wire win_new_tag;

  assign win_bnd = win_act_q & (win_cnt_q == WIN_LAST);
  assign win_new_tag = ~win_tag_q;

  // BOUNDARY OUTCOMES
  // The monitor flags count only with its boundary pulse, which falls on the
  // last window cycle.
  wire bnd_rb_land;
  wire bnd_prop_take;
  wire bnd_a_reload;

  assign bnd_rb_land   = win_bnd & mon_bnd & mon_rb_land;
  assign bnd_prop_take = win_bnd & mon_bnd & mon_prop_take;
  assign bnd_a_reload  = win_bnd & mon_bnd & mon_a_reload;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_act_q <= 1'b0;
      win_cnt_q <= {WIN_AW{1'b0}};
      win_tag_q <= 1'b0;
    end else if (dp_restart) begin
      win_act_q <= 1'b0;
      win_cnt_q <= {WIN_AW{1'b0}};
      win_tag_q <= 1'b0;
    end else if (tr_sym_pre) begin
      win_act_q <= 1'b1;
      win_cnt_q <= {{(WIN_AW - 1) {1'b0}}, 1'b1};
      win_tag_q <= win_new_tag;
    end else if (win_act_q) begin
      win_cnt_q <= win_cnt_q + 1'b1;
      if (win_cnt_q == WIN_LAST) begin
        win_act_q <= 1'b0;
      end
    end
  end

  // WINDOW CAPTURE
  reg [2*PK_FFE_TAPS-1:0] win_ffe_mask_st;
  reg [2*PK_DFE_TAPS-1:0] win_dfe_mask_st;
  reg [2*PK_TAILS-1:0] win_tail_en_st;
  reg [2*PK_BQ_SHIFT_W-1:0] win_bq_shift_st;
  wire [PK_TAILS-1:0] win_tail_en;
  wire [PK_BQ_SHIFT_W-1:0] win_bq_shift;

  assign win_tail_en = {
    mon_tail_cfg[PK_TAIL_TB_EN] & (BIQUAD_ENABLE != 0),
    mon_tail_cfg[PK_TAIL_T2_EN],
    mon_tail_cfg[PK_TAIL_T1_EN]
  };
  assign win_bq_shift = mon_tail_cfg[PK_TAIL_BQ_SHIFT_LSB+:PK_BQ_SHIFT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_ffe_mask_st <= {(2 * PK_FFE_TAPS) {1'b0}};
      win_dfe_mask_st <= {(2 * PK_DFE_TAPS) {1'b0}};
      win_tail_en_st  <= {(2 * PK_TAILS) {1'b0}};
      win_bq_shift_st <= {(2 * PK_BQ_SHIFT_W) {1'b0}};
    end else if (tr_sym_pre & ~dp_restart) begin
      win_ffe_mask_st[win_new_tag*PK_FFE_TAPS+:PK_FFE_TAPS] <= mon_ffe_mask;
      win_dfe_mask_st[win_new_tag*PK_DFE_TAPS+:PK_DFE_TAPS] <= mon_dfe_mask;
      win_tail_en_st[win_new_tag*PK_TAILS+:PK_TAILS] <= win_tail_en;
      win_bq_shift_st[win_new_tag*PK_BQ_SHIFT_W+:PK_BQ_SHIFT_W] <= win_bq_shift;
    end
  end

  // TAIL STATES
  // A pulse in the pre cycle already belongs to the window that opens.
  reg [2*TAIL_ST_W-1:0] tail_state_st;
  reg [2*PK_TAILS-1:0] tail_clear_st;
  wire tail_tag;
  wire [TAIL_ST_W-1:0] tail_prev_state;
  wire [PK_TAILS-1:0] tail_prev_clear;
  reg [TAIL_ST_W-1:0] tail_kept;

  assign tail_tag = tr_sym_pre ? win_new_tag : win_tag_q;
  assign tail_prev_state = tail_state_st[win_tag_q*TAIL_ST_W+:TAIL_ST_W];
  assign tail_prev_clear = tail_clear_st[win_tag_q*PK_TAILS+:PK_TAILS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_state_st <= {(2 * TAIL_ST_W) {1'b0}};
      tail_clear_st <= {(2 * PK_TAILS) {1'b0}};
    end else if (dp_restart) begin
      tail_state_st <= {(2 * TAIL_ST_W) {1'b0}};
      tail_clear_st <= {(2 * PK_TAILS) {1'b0}};
    end else if (dfe_tail_valid) begin
      tail_state_st[tail_tag*TAIL_ST_W+:TAIL_ST_W] <= dfe_tail_state;
      tail_clear_st[tail_tag*PK_TAILS+:PK_TAILS]   <= dfe_tail_clear;
    end
  end

  integer section;
  always @* begin
    for (section = 0; section < PK_TAILS; section = section + 1) begin
      tail_kept[section*PK_STATE_W+:PK_STATE_W] = tail_prev_clear[section] ?
          {PK_STATE_W{1'b0}} : tail_prev_state[section*PK_STATE_W+:PK_STATE_W];
    end
  end

  // SENSITIVITIES
  // A rollback zeroes the sensitivities that the next window starts from.
  reg rb_zero_q;
  wire [PK_TAILS-1:0] sens_zero;
  wire [PK_TAILS*PK_GAIN_CW-1:0] sens_gain;
  wire [POLES*S_W-1:0] sens_h;
  wire sens_sat;
  wire upd_tag;

  assign sens_zero = tail_prev_clear | {PK_TAILS{rb_zero_q}};

  genvar gain;
  generate
    for (gain = 0; gain < PK_TAILS; gain = gain + 1) begin : g_gain
      assign sens_gain[gain*PK_GAIN_CW+:PK_GAIN_CW] =
          mon_bank_a[(PK_BK_GAIN+gain)*PK_WORD_W+(PK_WORD_W-PK_GAIN_CW)+:PK_GAIN_CW];
    end
  endgenerate

  pk_adapt_sens #(
      .BIQUAD_ENABLE(BIQUAD_ENABLE)
  ) u_sens (
      .clk        (clk),
      .rst_n      (rst_n),
      .dp_restart (dp_restart),
      .sens_start (tr_sym_pre),
      .sens_tag   (win_new_tag),
      .sens_pole  (mon_bank_a[PK_BK_P1*PK_WORD_W+:POLES*PK_WORD_W]),
      .sens_gain  (sens_gain),
      .sens_en    (win_tail_en),
      .sens_shift (win_bq_shift),
      .sens_state (tail_kept),
      .sens_zero  (sens_zero),
      .sens_rd_tag(upd_tag),
      .sens_h     (sens_h),
      .sens_sat   (sens_sat)
  );

  // SYMBOL DATA AT FFE_VALID
  reg [PK_NUM_W-1:0] sym_num_q;
  reg [PK_SEQ_W-1:0] sym_state_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_num_q   <= {PK_NUM_W{1'b0}};
      sym_state_q <= PK_SEQ_IDLE;
    end else if (ffe_valid & ~dp_restart) begin
      sym_num_q   <= ffe_num;
      sym_state_q <= seq_state;
    end
  end

  // FEEDBACK HISTORY
  reg [HIST*PK_LEV_W-1:0] hist_q;  // D(k) in the low nibble

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_q <= {(HIST * PK_LEV_W) {1'b0}};
    end else if (dp_restart) begin
      hist_q <= {(HIST * PK_LEV_W) {1'b0}};
    end else if (dec_strobe) begin
      hist_q <= {hist_q[(HIST-1)*PK_LEV_W-1:0], dfe_fb_level};
    end
  end

  // GROUPS, GEARS AND FREEZE AT THE DECISION
  reg [UNIT_W-1:0] dec_run_lo_q;  // decisions in BLIND to DATA
  reg [CU_W-1:0] dec_run_q;  // in units of 64, saturating
  reg [UNIT_W-1:0] dec_train_lo_q;
  reg [TU_W-1:0] dec_train_q;
  reg [PK_FREEZE_HOLD_W-1:0] dec_hold_q;
  reg [PK_ERR_W-1:0] dec_e_q;
  reg dec_grp_ffe_q;
  reg dec_grp_dfe_q;
  reg dec_grp_gain_q;
  reg dec_grp_pole_q;
  reg [PK_GEAR_SH_W-1:0] dec_sh_ffe_q;
  reg [PK_GEAR_SH_W-1:0] dec_sh_dfe_q;
  reg [PK_GEAR_SH_W-1:0] dec_sh_gain_q;
  reg [PK_GEAR_SH_W-1:0] dec_sh_pole_q;
  reg dec_frozen_q;
  reg dec_tr_free_q;

  wire dec_run_state;
  wire dec_train_state;
  wire dec_blind_state;
  wire dec_data_state;
  wire dec_fir_ok;
  wire dec_dfe_ok;
  wire dec_gain_ok;
  wire dec_pole_ok;
  wire [CU_W-1:0] dec_len0;
  wire [CU_W-1:0] dec_len01;
  wire [CU_W-1:0] dec_len012;
  reg [GEAR_AW-1:0] dec_gear;
  wire [PK_ERR_W-1:0] dec_mag;
  wire [PK_FREEZE_THR_W-1:0] dec_thr;
  wire dec_hit;

  assign dec_blind_state = (sym_state_q == PK_SEQ_BLIND) | (sym_state_q == PK_SEQ_SYNC);
  assign dec_train_state = sym_state_q == PK_SEQ_TRAIN;
  assign dec_data_state = sym_state_q == PK_SEQ_DATA;
  assign dec_run_state = (dec_blind_state & ~cfg_adapt[PK_ADAPT_GEAR_TRAIN]) | dec_train_state |
      dec_data_state;

  assign dec_fir_ok = cfg_adapt_en & ((dec_blind_state & cfg_adapt[PK_ADAPT_BLIND]) |
      dec_train_state | (dec_data_state & cfg_adapt[PK_ADAPT_TRACK]));
  assign dec_dfe_ok = dec_fir_ok & cfg_adapt[PK_ADAPT_DFE] &
      ~(dec_blind_state & cfg_adapt[PK_ADAPT_DFE_HOLD]);
  assign dec_gain_ok = cfg_adapt_en & cfg_adapt[PK_ADAPT_GAIN] & ((dec_train_state &
      (dec_train_q >= cfg_adapt[PK_ADAPT_GAIN_START_LSB+:PK_ADAPT_START_W])) |
      (dec_data_state & cfg_adapt[PK_ADAPT_TRACK]));
  assign dec_pole_ok = cfg_adapt_en & cfg_adapt[PK_ADAPT_POLE] & ((dec_train_state &
      (dec_train_q >= cfg_adapt[PK_ADAPT_POLE_START_LSB+:PK_ADAPT_START_W])) |
      (dec_data_state & cfg_adapt[PK_ADAPT_TRACK]));

  assign dec_len0 = {2'b00, cfg_gear_len[0*PK_GEAR_LEN_W+:PK_GEAR_LEN_W]};
  assign dec_len01 = dec_len0 + {2'b00, cfg_gear_len[1*PK_GEAR_LEN_W+:PK_GEAR_LEN_W]};
  assign dec_len012 = dec_len01 + {2'b00, cfg_gear_len[2*PK_GEAR_LEN_W+:PK_GEAR_LEN_W]};

  always @* begin
    if (dec_run_q < dec_len0) dec_gear = 2'd0;
    else if (dec_run_q < dec_len01) dec_gear = 2'd1;
    else if (dec_run_q < dec_len012) dec_gear = 2'd2;
    else dec_gear = 2'd3;
  end

  assign dec_mag = dec_error[PK_ERR_W-1] ? ~dec_error + 1'b1 : dec_error;
  assign dec_thr = cfg_freeze[PK_FREEZE_THR_LSB+:PK_FREEZE_THR_W];
  assign dec_hit = (dec_thr != {PK_FREEZE_THR_W{1'b0}}) & (dec_mag > dec_thr);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_run_lo_q   <= {UNIT_W{1'b0}};
      dec_run_q      <= {CU_W{1'b0}};
      dec_train_lo_q <= {UNIT_W{1'b0}};
      dec_train_q    <= {TU_W{1'b0}};
      dec_hold_q     <= {PK_FREEZE_HOLD_W{1'b0}};
      dec_e_q        <= {PK_ERR_W{1'b0}};
      dec_grp_ffe_q  <= 1'b0;
      dec_grp_dfe_q  <= 1'b0;
      dec_grp_gain_q <= 1'b0;
      dec_grp_pole_q <= 1'b0;
      dec_sh_ffe_q   <= {PK_GEAR_SH_W{1'b0}};
      dec_sh_dfe_q   <= {PK_GEAR_SH_W{1'b0}};
      dec_sh_gain_q  <= {PK_GEAR_SH_W{1'b0}};
      dec_sh_pole_q  <= {PK_GEAR_SH_W{1'b0}};
      dec_frozen_q   <= 1'b0;
      dec_tr_free_q  <= 1'b0;
    end else if (dp_restart) begin
      dec_run_lo_q   <= {UNIT_W{1'b0}};
      dec_run_q      <= {CU_W{1'b0}};
      dec_train_lo_q <= {UNIT_W{1'b0}};
      dec_train_q    <= {TU_W{1'b0}};
      dec_hold_q     <= {PK_FREEZE_HOLD_W{1'b0}};
      dec_grp_ffe_q  <= 1'b0;
      dec_grp_dfe_q  <= 1'b0;
      dec_grp_gain_q <= 1'b0;
      dec_grp_pole_q <= 1'b0;
      dec_frozen_q   <= 1'b0;
    end else if (dec_strobe) begin
      dec_e_q        <= dec_error;
      dec_grp_ffe_q  <= dec_fir_ok & cfg_adapt[PK_ADAPT_FFE];
      dec_grp_dfe_q  <= dec_dfe_ok;
      dec_grp_gain_q <= dec_gain_ok;
      dec_grp_pole_q <= dec_pole_ok;
      dec_sh_ffe_q   <= cfg_gear_ffe[dec_gear*PK_GEAR_SH_W+:PK_GEAR_SH_W];
      dec_sh_dfe_q   <= cfg_gear_dfe[dec_gear*PK_GEAR_SH_W+:PK_GEAR_SH_W];
      dec_sh_gain_q  <= cfg_gear_gain[dec_gear*PK_GEAR_SH_W+:PK_GEAR_SH_W];
      dec_sh_pole_q  <= cfg_gear_pole[dec_gear*PK_GEAR_SH_W+:PK_GEAR_SH_W];
      dec_frozen_q   <= dec_hit | (dec_hold_q != {PK_FREEZE_HOLD_W{1'b0}});
      dec_tr_free_q  <= cfg_tr_free;

      // Freeze hold
      if (dec_hit) begin
        dec_hold_q <= cfg_freeze[PK_FREEZE_HOLD_LSB+:PK_FREEZE_HOLD_W];
      end else if (dec_hold_q != {PK_FREEZE_HOLD_W{1'b0}}) begin
        dec_hold_q <= dec_hold_q - 1'b1;
      end

      // Decision counts
      if (dec_run_state) begin
        dec_run_lo_q <= dec_run_lo_q + 1'b1;
        if (dec_run_lo_q == UNIT_LAST && dec_run_q != CU_MAX) begin
          dec_run_q <= dec_run_q + 1'b1;
        end
      end
      if (dec_train_state) begin
        dec_train_lo_q <= dec_train_lo_q + 1'b1;
        if (dec_train_lo_q == UNIT_LAST && dec_train_q != TU_MAX) begin
          dec_train_q <= dec_train_q + 1'b1;
        end
      end
    end
  end

  // UPDATE SEQUENCE
  // The update of symbol k runs from boundary k + 1 (phase 0) and issues
  // one slot per lane and cycle. Boundaries are at least 16 cycles apart,
  // so one update ends before the next begins.
  reg upd_pend_q;  // a decision waits for its boundary
  reg upd_act_q;
  reg [PH_W-1:0] upd_ph_q;
  reg upd_live_q;
  reg upd_tag_q;
  reg upd_drop_q;
  reg upd_drop_next_q;
  reg upd_skip_q;
  wire upd_act;
  wire [PH_W-1:0] upd_ph;
  wire upd_skip;

  assign upd_act  = win_bnd | upd_act_q;
  assign upd_ph   = win_bnd ? {PH_W{1'b0}} : upd_ph_q;
  assign upd_tag  = win_bnd ? win_new_tag : upd_tag_q;
  assign upd_skip = upd_skip_q | (upd_act & (upd_ph == PH_SLIP) & tr_sym_pre);

  // Phase numbers for the slot table loops
  wire [31:0] upd_ph_int;
  wire [31:0] upd_ph_q_int;

  assign upd_ph_int   = {{(32 - PH_W) {1'b0}}, upd_ph};
  assign upd_ph_q_int = {{(32 - PH_W) {1'b0}}, upd_ph_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_pend_q      <= 1'b0;
      upd_act_q       <= 1'b0;
      upd_ph_q        <= {PH_W{1'b0}};
      upd_live_q      <= 1'b0;
      upd_tag_q       <= 1'b0;
      upd_drop_q      <= 1'b0;
      upd_drop_next_q <= 1'b0;
      upd_skip_q      <= 1'b0;
      rb_zero_q       <= 1'b0;
    end else if (dp_restart) begin
      upd_pend_q      <= 1'b0;
      upd_act_q       <= 1'b0;
      upd_ph_q        <= {PH_W{1'b0}};
      upd_live_q      <= 1'b0;
      upd_drop_q      <= 1'b0;
      upd_drop_next_q <= 1'b0;
      upd_skip_q      <= 1'b0;
      rb_zero_q       <= 1'b0;
    end else begin
      if (win_bnd) begin
        upd_pend_q      <= 1'b0;
        upd_act_q       <= 1'b1;
        upd_ph_q        <= {{(PH_W - 1) {1'b0}}, 1'b1};
        upd_live_q      <= upd_pend_q | dec_strobe;
        upd_tag_q       <= win_new_tag;
        upd_drop_q      <= bnd_rb_land | upd_drop_next_q;
        upd_drop_next_q <= bnd_rb_land;
        upd_skip_q      <= 1'b0;
      end else begin
        if (dec_strobe) begin
          upd_pend_q <= 1'b1;
        end
        if (upd_act_q) begin
          upd_ph_q <= upd_ph_q + 1'b1;
          if (upd_ph_q == PH_LAST) begin
            upd_act_q <= 1'b0;
          end
        end
        if (upd_skip) begin
          upd_skip_q <= 1'b1;
        end
      end
      if (bnd_rb_land) begin
        rb_zero_q <= 1'b1;
      end else if (tr_sym_pre) begin
        rb_zero_q <= 1'b0;
      end
    end
  end

  // WORD ENABLES
  reg [PK_BANK_WORDS-1:0] upd_wen_q;
  reg upd_prop_want_q;
  reg upd_sens_sat_q;
  wire [PK_FFE_TAPS-1:0] upd_ffe_mask;
  wire [PK_DFE_TAPS-1:0] upd_dfe_mask;
  wire [PK_TAILS-1:0] upd_tail_en;
  wire [PK_FFE_TAPS-1:0] upd_cursor_hold;
  wire [PK_DFE_TAPS-1:0] upd_b1_hold;
  wire [PK_BANK_WORDS-1:0] upd_wen;
  wire upd_any;

  assign upd_ffe_mask = win_ffe_mask_st[upd_tag*PK_FFE_TAPS+:PK_FFE_TAPS];
  assign upd_dfe_mask = win_dfe_mask_st[upd_tag*PK_DFE_TAPS+:PK_DFE_TAPS];
  assign upd_tail_en = win_tail_en_st[upd_tag*PK_TAILS+:PK_TAILS];
  assign upd_cursor_hold = (TR_ENABLE != 0 && !dec_tr_free_q) ?
      ({{(PK_FFE_TAPS - 1) {1'b0}}, 1'b1} << cfg_cursor) : {PK_FFE_TAPS{1'b0}};
  assign upd_b1_hold = (TR_ENABLE != 0 && !dec_tr_free_q) ?
      {{(PK_DFE_TAPS - 1) {1'b0}}, 1'b1} : {PK_DFE_TAPS{1'b0}};
  assign upd_wen = {
    {2{upd_tail_en[2] & dec_grp_pole_q}},
    upd_tail_en[1] & dec_grp_pole_q,
    upd_tail_en[0] & dec_grp_pole_q,
    upd_tail_en & {PK_TAILS{dec_grp_gain_q}},
    upd_dfe_mask & ~upd_b1_hold & {PK_DFE_TAPS{dec_grp_dfe_q}},
    upd_ffe_mask & ~upd_cursor_hold & {PK_FFE_TAPS{dec_grp_ffe_q}}
  } & {PK_BANK_WORDS{upd_live_q & ~upd_drop_q & ~dec_frozen_q}};
  assign upd_any = |upd_wen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_wen_q       <= {PK_BANK_WORDS{1'b0}};
      upd_prop_want_q <= 1'b0;
      upd_sens_sat_q  <= 1'b0;
    end else if (dp_restart) begin
      upd_wen_q       <= {PK_BANK_WORDS{1'b0}};
      upd_prop_want_q <= 1'b0;
      upd_sens_sat_q  <= 1'b0;
    end else if (upd_act && upd_ph == PH_WEN) begin
      upd_wen_q       <= upd_wen;
      upd_prop_want_q <= upd_any;
      upd_sens_sat_q  <= upd_live_q & sens_sat;
    end
  end

  // INTERPOLANT READS
  // Lane l reads interpolant n_k - (4 p + l) in phase p, one cycle before
  // its FFE slot p + 1. The buffer keeps 64 interpolants and the newest one
  // written by phase 7 is at most a few past n_k + 2, far from n_k + 33,
  // which would overwrite the oldest tap.
  reg rd_act_q;
  reg [RD_BLK_AW-1:0] rd_blk_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_act_q <= 1'b0;
      rd_blk_q <= {RD_BLK_AW{1'b0}};
    end else if (dp_restart) begin
      rd_act_q <= 1'b0;
      rd_blk_q <= {RD_BLK_AW{1'b0}};
    end else if (win_act_q && win_cnt_q == WIN_RD) begin
      rd_act_q <= 1'b1;
      rd_blk_q <= {RD_BLK_AW{1'b0}};
    end else if (rd_act_q) begin
      rd_blk_q <= rd_blk_q + 1'b1;
      if (rd_blk_q == {RD_BLK_AW{1'b1}}) begin
        rd_act_q <= 1'b0;
      end
    end
  end

  genvar rd_lane;
  generate
    for (rd_lane = 0; rd_lane < RD_LANES; rd_lane = rd_lane + 1) begin : g_rd
      localparam [RD_LANE_AW-1:0] LANE_ID = rd_lane;
      assign adapt_ffe_rd_num[rd_lane*PK_NUM_W+:PK_NUM_W] =
          sym_num_q - {{(PK_NUM_W - RD_BLK_AW - RD_LANE_AW) {1'b0}}, rd_blk_q, LANE_ID};
    end
  endgenerate

  // EXTRA POLE PRECISION
  reg [POLES*X_EXT-1:0] x_q;  // fraction bits below the poles of A
  reg [POLES*X_EXT-1:0] x_prop_q;  // those of the latest proposal
  reg [POLES*PK_WORD_W-1:0] x_word_q;  // pole words of the latest proposal
  reg x_check_q;  // a proposal was taken at the last boundary
  wire [LANES-1:0] lane_wr_en;
  wire [LANES*PK_BANK_AW-1:0] lane_wr_idx;
  wire [LANES*PK_WORD_W-1:0] lane_wr_data;
  wire [LANES*X_EXT-1:0] lane_wr_x;
  wire [LANES-1:0] lane_wr_sat;

  // A taken proposal may carry projected poles. In the cycle after the
  // boundary, a pole of A that differs from the proposed word was moved by
  // the projection and loses its extra bits. The poles are first read three
  // cycles after the boundary, so the clear is in time.
  integer pole;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_q       <= {(POLES * X_EXT) {1'b0}};
      x_prop_q  <= {(POLES * X_EXT) {1'b0}};
      x_word_q  <= {(POLES * PK_WORD_W) {1'b0}};
      x_check_q <= 1'b0;
    end else if (dp_restart) begin
      x_q       <= {(POLES * X_EXT) {1'b0}};
      x_prop_q  <= {(POLES * X_EXT) {1'b0}};
      x_check_q <= 1'b0;
    end else begin
      x_check_q <= bnd_prop_take;
      if (bnd_a_reload) begin
        x_q <= {(POLES * X_EXT) {1'b0}};
      end else if (bnd_prop_take) begin
        x_q <= x_prop_q;
      end else if (x_check_q) begin
        for (pole = 0; pole < POLES; pole = pole + 1) begin
          if (mon_bank_a[(PK_BK_P1+pole)*PK_WORD_W+:PK_WORD_W] !=
              x_word_q[pole*PK_WORD_W+:PK_WORD_W]) begin
            x_q[pole*X_EXT+:X_EXT] <= {X_EXT{1'b0}};
          end
        end
      end

      // Proposed pole words, as written or as A holds them
      if (upd_act && upd_ph == PH_XCAP) begin
        for (pole = 0; pole < POLES; pole = pole + 1) begin
          x_prop_q[pole*X_EXT+:X_EXT] <= lane_wr_en[pole] ? lane_wr_x[pole*X_EXT+:X_EXT] :
              x_q[pole*X_EXT+:X_EXT];
          x_word_q[pole*PK_WORD_W+:PK_WORD_W] <= lane_wr_en[pole] ?
              lane_wr_data[pole*PK_WORD_W+:PK_WORD_W] :
              mon_bank_a[(PK_BK_P1+pole)*PK_WORD_W+:PK_WORD_W];
        end
      end
    end
  end

  // UPDATE LANES
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg issue_s0;
      reg [PK_ADAPT_KIND_W-1:0] kind_s0;
      reg [PK_BANK_AW-1:0] idx_s0;
      reg [S_W-1:0] m_s0;
      reg [PK_BQ_SHIFT_W-1:0] less_s0;
      reg [PK_WORD_W-1:0] base_w_s3;
      reg [X_EXT-1:0] base_x_s3;
      reg en_s4;
      reg [PK_SMP_W-1:0] value;
      reg [PK_LEV_W-1:0] level;
      integer issue_slot;
      integer issue_word;
      integer base_slot;
      integer base_word;
      integer keep_slot;
      integer keep_word;

      // Issue
      always @* begin
        issue_s0 = 1'b0;
        kind_s0 = PK_ADAPT_KIND_FFE;
        idx_s0 = {PK_BANK_AW{1'b0}};
        m_s0 = {S_W{1'b0}};
        less_s0 = {PK_BQ_SHIFT_W{1'b0}};
        value = {PK_SMP_W{1'b0}};
        level = {PK_LEV_W{1'b0}};
        for (issue_slot = 0; issue_slot < SLOTS; issue_slot = issue_slot + 1) begin
          issue_word = slot_word(lane, issue_slot);
          if (issue_word >= 0 && upd_act && upd_ph_int == issue_slot) begin
            issue_s0 = 1'b1;
            idx_s0   = issue_word[PK_BANK_AW-1:0];
            kind_s0  = word_kind(issue_word);
            case (word_kind(
                issue_word
            ))
              PK_ADAPT_KIND_FFE: begin
                value = ffe_adapt_rd_data[(lane%RD_LANES)*PK_SMP_W+:PK_SMP_W];
                m_s0  = {{(S_W - PK_SMP_W) {value[PK_SMP_W-1]}}, value};
              end
              PK_ADAPT_KIND_DFE: begin
                level = hist_q[(issue_word-PK_BK_DFE+1)*PK_LEV_W+:PK_LEV_W];
                m_s0  = {{(S_W - PK_LEV_W) {level[PK_LEV_W-1]}}, level};
              end
              PK_ADAPT_KIND_GAIN: begin
                m_s0 = tail_state_st[upd_tag*TAIL_ST_W+(issue_word-PK_BK_GAIN)*PK_STATE_W+:
                    PK_STATE_W];
                if (issue_word == PK_BK_GAIN + 2) begin
                  less_s0 = win_bq_shift_st[upd_tag*PK_BQ_SHIFT_W+:PK_BQ_SHIFT_W];
                end
              end
              default: begin
                m_s0 = sens_h[(issue_word-PK_BK_P1)*S_W+:S_W];
              end
            endcase
          end
        end
      end

      // Bank word and pole fraction of the slot in phase s + 3
      always @* begin
        base_w_s3 = {PK_WORD_W{1'b0}};
        base_x_s3 = {X_EXT{1'b0}};
        for (base_slot = 0; base_slot < SLOTS; base_slot = base_slot + 1) begin
          base_word = slot_word(lane, base_slot);
          if (base_word >= 0 && upd_act_q && upd_ph_q_int == base_slot + PH_BASE_INT) begin
            base_w_s3 = mon_bank_a[base_word*PK_WORD_W+:PK_WORD_W];
            if (base_word >= PK_BK_P1) begin
              base_x_s3 = x_q[(base_word-PK_BK_P1)*X_EXT+:X_EXT];
            end
          end
        end
      end

      // Write decision of the slot in phase s + 4
      always @* begin
        en_s4 = 1'b0;
        for (keep_slot = 0; keep_slot < SLOTS; keep_slot = keep_slot + 1) begin
          keep_word = slot_word(lane, keep_slot);
          if (keep_word >= 0 && upd_act_q && upd_ph_q_int == keep_slot + PH_KEEP_INT) begin
            en_s4 = upd_wen_q[keep_word] & ~upd_skip;
          end
        end
      end

      pk_adapt_lane u_lane (
          .clk           (clk),
          .rst_n         (rst_n),
          .lane_clear    (dp_restart),
          .lane_issue    (issue_s0),
          .lane_kind_s0  (kind_s0),
          .lane_idx_s0   (idx_s0),
          .lane_m_s0     (m_s0),
          .lane_less_s0  (less_s0),
          .lane_sh_ffe   (dec_sh_ffe_q),
          .lane_sh_dfe   (dec_sh_dfe_q),
          .lane_sh_gain  (dec_sh_gain_q),
          .lane_sh_pole  (dec_sh_pole_q),
          .lane_e        (dec_e_q),
          .lane_base_w_s3(base_w_s3),
          .lane_base_x_s3(base_x_s3),
          .lane_en_s4    (en_s4),
          .lane_wr_en    (lane_wr_en[lane]),
          .lane_wr_idx   (lane_wr_idx[lane*PK_BANK_AW+:PK_BANK_AW]),
          .lane_wr_data  (lane_wr_data[lane*PK_WORD_W+:PK_WORD_W]),
          .lane_wr_x     (lane_wr_x[lane*X_EXT+:X_EXT]),
          .lane_wr_sat   (lane_wr_sat[lane])
      );
    end
  endgenerate

  // PROPOSAL AND SATURATION EVENT
  reg upd_word_sat_q;
  reg adapt_prop_q;
  reg adapt_sat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_word_sat_q <= 1'b0;
      adapt_prop_q   <= 1'b0;
      adapt_sat_q    <= 1'b0;
    end else if (dp_restart) begin
      upd_word_sat_q <= 1'b0;
      adapt_prop_q   <= 1'b0;
      adapt_sat_q    <= 1'b0;
    end else begin
      if (win_bnd) begin
        upd_word_sat_q <= 1'b0;
      end else if (|lane_wr_sat) begin
        upd_word_sat_q <= 1'b1;
      end
      adapt_prop_q <= upd_act_q & (upd_ph_q == PH_END) & upd_prop_want_q & ~upd_skip_q;
      adapt_sat_q <= upd_act_q & (upd_ph_q == PH_END) & (upd_sens_sat_q |
          ((upd_word_sat_q | (|lane_wr_sat)) & ~upd_skip_q));
    end
  end

  // OUTPUTS
  // Write strobes are masked in the first restart cycle, which the
  // registers have not yet seen.
  assign adapt_wr_en = lane_wr_en & {LANES{~dp_restart}};
  assign adapt_wr_idx = lane_wr_idx;
  assign adapt_wr_data = lane_wr_data;
  assign adapt_prop = adapt_prop_q & ~dp_restart;
  assign adapt_sat_evt = adapt_sat_q & ~dp_restart;

endmodule
