// Top level of the long-line receive equalizer.
module pk_dfe_top #(
    parameter integer EC_ENABLE = 0,
    parameter integer TR_ENABLE = 0,
    parameter integer BIQUAD_ENABLE = 1
) (
    clk,
    rst_n,
    test_mode,
    adc_strobe,
    adc_sample,
    tx_strobe,
    tx_symbol,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    dec_strobe,
    dec_symbol,
    dec_soft,
    dec_error,
    lock,
    alarm
);

  `include "pk_defs.vh"
  `include "pk_regmap.vh"

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire test_mode;
  input wire adc_strobe;
  input wire [PK_ADC_W-1:0] adc_sample;
  input wire tx_strobe;
  input wire [PK_SYM_W-1:0] tx_symbol;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [PK_APB_AW-1:0] paddr;
  input wire [PK_REG_W-1:0] pwdata;
  input wire [PK_APB_STRB_W-1:0] pstrb;
  input wire [PK_APB_PROT_W-1:0] pprot;
  output wire [PK_REG_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire dec_strobe;
  output wire [PK_SYM_W-1:0] dec_symbol;
  output wire [PK_SOFT_W-1:0] dec_soft;
  output wire [PK_SOFT_W-1:0] dec_error;
  output wire lock;
  output wire alarm;

  // Write lanes from the adaptation engine into bank P
  localparam integer ADAPT_RD_LANES = 4;  // FFE interpolant reads per cycle

  // RESET
  wire                                 rst_n_sync;

  // STROBE SUPERVISOR
  wire                                 seq_adc_valid_s1;
  wire [                 PK_ADC_W-1:0] seq_adc_sample_s1;
  wire                                 seq_adc_missing_s1;
  wire                                 seq_tx_valid_s1;
  wire [                 PK_LEV_W-1:0] seq_tx_level_s1;
  wire                                 seq_adc_spacing_evt;
  wire                                 seq_adc_missing_evt;
  wire                                 seq_tx_spacing_evt;
  wire                                 seq_tx_missing_evt;
  wire                                 seq_adc_wdog_evt;
  wire                                 seq_tx_wdog_evt;
  wire                                 seq_adc_wdog_active;
  wire                                 seq_tx_wdog_active;
  wire                                 seq_adc_wdog_next;
  wire                                 seq_tx_wdog_next;

  // DATAPATH
  wire                                 ec_valid;
  wire [                 PK_RES_W-1:0] ec_resid;
  wire                                 ec_sat_evt;
  wire [                 PK_EC_CW-1:0] ec_rdata;
  wire                                 ec_wr_busy;
  wire                                 lc_valid;
  wire [                 PK_SMP_W-1:0] lc_sample;
  wire [                PK_AGC_GW-1:0] lc_agc_gain;
  wire [                 PK_BLW_W-1:0] lc_blw_est;
  wire                                 lc_sat_evt;
  wire                                 tr_ip_valid;
  wire [                 PK_SMP_W-1:0] tr_ip_value;
  wire [                 PK_NUM_W-1:0] tr_ip_num;
  wire                                 tr_sym_pre;
  wire                                 tr_sym_fin;
  wire [                 PK_NUM_W-1:0] tr_sym_num;
  wire                                 tr_slip_evt;
  wire                                 tr_cur_valid;
  wire                                 tr_cur_half;
  wire                                 tr_sat_evt;
  wire [                 PK_REG_W-1:0] tr_status;
  wire                                 ffe_valid;
  wire [                PK_LOOP_W-1:0] ffe_y;
  wire [                 PK_NUM_W-1:0] ffe_num;
  wire                                 ffe_sat_evt;
  wire [  ADAPT_RD_LANES*PK_SMP_W-1:0] ffe_adapt_rd_data;
  wire [                PK_LOOP_W-1:0] dfe_err_loop;
  wire [                PK_LOOP_W-1:0] dfe_z_loop;
  wire [                 PK_LEV_W-1:0] dfe_fb_level;
  wire                                 dfe_sat_evt;
  wire                                 dfe_ffe_sat_evt;
  wire                                 dfe_tail_valid;
  wire [      PK_TAILS*PK_STATE_W-1:0] dfe_tail_state;
  wire [                 PK_TAILS-1:0] dfe_tail_clear;
  wire                                 dfe_tail_sat_evt;
  wire                                 dfe_tail_rb_req;

  // ADAPTATION
  wire [  ADAPT_RD_LANES*PK_NUM_W-1:0] adapt_ffe_rd_num;
  wire [           PK_ADAPT_LANES-1:0] adapt_wr_en;
  wire [PK_ADAPT_LANES*PK_BANK_AW-1:0] adapt_wr_idx;
  wire [ PK_ADAPT_LANES*PK_WORD_W-1:0] adapt_wr_data;
  wire                                 adapt_prop;
  wire                                 adapt_sat_evt;

  // COEFFICIENTS AND LIVE CONFIGURATION
  wire [                PK_BANK_W-1:0] mon_bank_a;
  wire [    PK_FFE_TAPS*PK_FFE_CW-1:0] ffe_coef;
  wire [    PK_DFE_TAPS*PK_DFE_CW-1:0] dfe_coef;
  wire [      PK_TAILS*PK_GAIN_CW-1:0] tail_gain;
  wire [       PK_POLES*PK_POLE_W-1:0] tail_pole;
  wire [              PK_FFE_TAPS-1:0] mon_ffe_mask;
  wire [              PK_DFE_TAPS-1:0] mon_dfe_mask;
  wire [                 PK_REG_W-1:0] mon_tail_cfg;
  wire [                PK_RMAX_W-1:0] mon_rmax;
  wire                                 mon_commit_pend;
  wire                                 mon_capture_pend;
  wire                                 mon_rollback_pend;
  wire                                 mon_rmax_pend;
  wire                                 mon_commit_done;
  wire                                 mon_commit_refused;
  wire                                 mon_capture_done;
  wire                                 mon_rollback_done;
  wire                                 mon_rmax_done;
  wire                                 mon_snap_valid;
  wire [                 PK_MSE_W-1:0] mon_good_mse;
  wire                                 mon_capture_take;
  wire [                PK_BANK_W-1:0] mon_capture_bank;
  wire                                 mon_bnd;
  wire                                 mon_rb_land;
  wire                                 mon_prop_take;
  wire                                 mon_a_reload;
  wire                                 mon_project_evt;
  wire                                 mon_reject_evt;

  // REGISTERS
  wire                                 regs_restart;
  wire                                 regs_restart_next;
  wire [                 PK_REG_W-1:0] regs_ctrl;
  wire                                 regs_commit_req;
  wire                                 regs_capture_req;
  wire                                 regs_rollback_req;
  wire                                 regs_rmax_wr;
  wire [                PK_RMAX_W-1:0] regs_rmax;
  wire [                PK_BANK_W-1:0] regs_shadow;
  wire [              PK_CURSOR_W-1:0] regs_cursor;
  wire [              PK_FFE_TAPS-1:0] regs_ffe_mask;
  wire [              PK_DFE_TAPS-1:0] regs_dfe_mask;
  wire [                 PK_REG_W-1:0] regs_tail_cfg;
  wire [          PK_AGC_TARGET_W-1:0] regs_agc_target;
  wire [                 PK_REG_W-1:0] regs_agc_gear;
  wire                                 regs_agc_gain_wr;
  wire [                PK_AGC_GW-1:0] regs_agc_gain;
  wire [                 PK_REG_W-1:0] regs_blw_cfg;
  wire [           PK_MSE_SHIFT_W-1:0] regs_mse_shift;
  wire [                 PK_MSE_W-1:0] regs_thr_blind;
  wire [                 PK_MSE_W-1:0] regs_thr_handover;
  wire [                 PK_MSE_W-1:0] regs_thr_lock_on;
  wire [                 PK_MSE_W-1:0] regs_thr_lock_off;
  wire [                 PK_MSE_W-1:0] regs_thr_rollback;
  wire [                 PK_MSE_W-1:0] regs_thr_snap;
  wire [          PK_SNAP_COUNT_W-1:0] regs_snap_count;
  wire [      PK_ROLLBACK_LIMIT_W-1:0] regs_rollback_limit;
  wire [             PK_AGC_LEN_W-1:0] regs_agc_len;
  wire [                 PK_REG_W-1:0] regs_train_cfg;
  wire [   PK_BUDGETS*PK_BUDGET_W-1:0] regs_budget;
  wire [                 PK_REG_W-1:0] regs_adapt_cfg;
  wire [                 PK_REG_W-1:0] regs_gear_ffe;
  wire [                 PK_REG_W-1:0] regs_gear_dfe;
  wire [                 PK_REG_W-1:0] regs_gear_gain;
  wire [                 PK_REG_W-1:0] regs_gear_pole;
  wire [                 PK_REG_W-1:0] regs_gear_len;
  wire [                 PK_REG_W-1:0] regs_freeze;
  wire [                 PK_REG_W-1:0] regs_ec_cfg;
  wire [                 PK_REG_W-1:0] regs_tr_cfg;
  wire [                 PK_REG_W-1:0] regs_tr_gear;
  wire [                 PK_REG_W-1:0] regs_tr_anchor;
  wire [                 PK_REG_W-1:0] regs_ec_err;
  wire [                 PK_REG_W-1:0] regs_ec_err_gear;
  wire                                 regs_ec_rd;
  wire                                 regs_ec_wr;
  wire [              PK_EC_IDX_W-1:0] regs_ec_idx;
  wire [                 PK_EC_CW-1:0] regs_ec_wdata;

  // SEQUENCER
  wire                                 dp_restart;
  wire                                 dp_restart_next;
  wire                                 seq_restart_pulse;
  wire                                 seq_restart_pulse_next;
  wire [                 PK_SEQ_W-1:0] seq_state;
  wire [                PK_MODE_W-1:0] seq_mode;
  wire [                 PK_SYM_W-1:0] seq_ref_sym;
  wire [                 PK_MSE_W-1:0] seq_mse;
  wire                                 seq_mse_valid;
  wire [                 PK_SNR_W-1:0] seq_snr;
  wire                                 seq_lock;
  wire                                 seq_hold;
  wire                                 seq_armed;
  wire                                 seq_rollback_req;
  wire                                 seq_agc_enable;
  wire                                 seq_agc_start;
  wire                                 seq_timeout_evt;
  wire                                 seq_relock_evt;
  wire                                 seq_rollback_limit_evt;

  // RESTART
  // The next-cycle form lets units register ports that must fall in the
  // first restart cycle.
  assign dp_restart = regs_restart | seq_restart_pulse;
  assign dp_restart_next = regs_restart_next | seq_restart_pulse_next;

  pk_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .test_mode (test_mode),
      .rst_n_sync(rst_n_sync)
  );

  pk_seq_strobe #(
      .EC_ENABLE(EC_ENABLE)
  ) u_strobe (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .dp_restart         (dp_restart),
      .adc_strobe         (adc_strobe),
      .adc_sample         (adc_sample),
      .tx_strobe          (tx_strobe),
      .tx_symbol          (tx_symbol),
      .seq_adc_valid_s1   (seq_adc_valid_s1),
      .seq_adc_sample_s1  (seq_adc_sample_s1),
      .seq_adc_missing_s1 (seq_adc_missing_s1),
      .seq_tx_valid_s1    (seq_tx_valid_s1),
      .seq_tx_level_s1    (seq_tx_level_s1),
      .seq_adc_spacing_evt(seq_adc_spacing_evt),
      .seq_adc_missing_evt(seq_adc_missing_evt),
      .seq_tx_spacing_evt (seq_tx_spacing_evt),
      .seq_tx_missing_evt (seq_tx_missing_evt),
      .seq_adc_wdog_evt   (seq_adc_wdog_evt),
      .seq_tx_wdog_evt    (seq_tx_wdog_evt),
      .seq_adc_wdog_active(seq_adc_wdog_active),
      .seq_tx_wdog_active (seq_tx_wdog_active),
      .seq_adc_wdog_next  (seq_adc_wdog_next),
      .seq_tx_wdog_next   (seq_tx_wdog_next)
  );

  // ECHO CANCELLER OR BYPASS
  generate
    if (EC_ENABLE != 0) begin : g_ec
      pk_ec u_ec (
          .clk          (clk),
          .rst_n        (rst_n_sync),
          .dp_restart   (dp_restart),
          .in_valid     (seq_adc_valid_s1),
          .in_sample    (seq_adc_sample_s1),
          .in_missing   (seq_adc_missing_s1),
          .tx_valid     (seq_tx_valid_s1),
          .tx_level     (seq_tx_level_s1),
          .cfg_ec       (regs_ec_cfg),
          .cfg_ec_err   (regs_ec_err),
          .cfg_ec_err_gear(regs_ec_err_gear),
          .dec_strobe   (dec_strobe),
          .dec_error    (dec_error),
          .seq_state    (seq_state),
          .ffe_coef     (ffe_coef),
          .ffe_mask     (mon_ffe_mask),
          .tr_cur_valid (tr_cur_valid),
          .tr_cur_half  (tr_cur_half),
          .regs_ec_rd   (regs_ec_rd),
          .regs_ec_wr   (regs_ec_wr),
          .regs_ec_idx  (regs_ec_idx),
          .regs_ec_wdata(regs_ec_wdata),
          .ec_rdata     (ec_rdata),
          .ec_wr_busy   (ec_wr_busy),
          .ec_valid     (ec_valid),
          .ec_resid     (ec_resid),
          .ec_sat_evt   (ec_sat_evt)
      );
    end else begin : g_ec_bypass
      pk_ec_bypass u_ec (
          .clk       (clk),
          .rst_n     (rst_n_sync),
          .dp_restart(dp_restart),
          .in_valid  (seq_adc_valid_s1),
          .in_sample (seq_adc_sample_s1),
          .ec_valid  (ec_valid),
          .ec_resid  (ec_resid)
      );
      assign ec_sat_evt = 1'b0;
      assign ec_rdata   = {PK_EC_CW{1'b0}};
      assign ec_wr_busy = 1'b0;
    end
  endgenerate

  pk_lc u_lc (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .dp_restart     (dp_restart),
      .ec_valid       (ec_valid),
      .ec_resid       (ec_resid),
      .cfg_agc_target (regs_agc_target),
      .cfg_agc_sh0    (regs_agc_gear[PK_AGC_GEAR_SH0_LSB+:PK_AGC_GEAR_SH_W]),
      .cfg_agc_sh1    (regs_agc_gear[PK_AGC_GEAR_SH1_LSB+:PK_AGC_GEAR_SH_W]),
      .cfg_agc_len0   (regs_agc_gear[PK_AGC_GEAR_LEN0_LSB+:PK_AGC_GEAR_LEN0_W]),
      .cfg_agc_gain_wr(regs_agc_gain_wr),
      .cfg_agc_gain   (regs_agc_gain),
      .cfg_blw_en     (regs_ctrl[PK_CTRL_BLW_EN]),
      .cfg_blw_mu     (regs_blw_cfg[PK_BLW_MU_LSB+:PK_BLW_MU_W]),
      .cfg_blw_leak   (regs_blw_cfg[PK_BLW_LEAK_LSB+:PK_BLW_LEAK_W]),
      .seq_agc_enable (seq_agc_enable),
      .seq_agc_start  (seq_agc_start),
      .dfe_err_valid  (dec_strobe),
      .dfe_err_loop   (dfe_err_loop),
      .lc_valid       (lc_valid),
      .lc_sample      (lc_sample),
      .lc_agc_gain    (lc_agc_gain),
      .lc_blw_est     (lc_blw_est),
      .lc_sat_evt     (lc_sat_evt)
  );

  // TIMING RECOVERY OR MATCHED DELAY
  generate
    if (TR_ENABLE != 0) begin : g_tr
      pk_tr u_tr (
          .clk         (clk),
          .rst_n       (rst_n_sync),
          .dp_restart  (dp_restart),
          .cfg_cursor  (regs_cursor),
          .lc_valid    (lc_valid),
          .lc_sample   (lc_sample),
          .dec_strobe  (dec_strobe),
          .dfe_z_loop  (dfe_z_loop),
          .dfe_fb_level(dfe_fb_level),
          .cfg_tr      (regs_tr_cfg),
          .cfg_tr_gear (regs_tr_gear),
          .cfg_tr_anchor(regs_tr_anchor),
          .seq_state   (seq_state),
          .seq_mse     (seq_mse),
          .tr_status   (tr_status),
          .tr_ip_valid (tr_ip_valid),
          .tr_ip_value (tr_ip_value),
          .tr_ip_num   (tr_ip_num),
          .tr_sym_pre  (tr_sym_pre),
          .tr_sym_fin  (tr_sym_fin),
          .tr_sym_num  (tr_sym_num),
          .tr_slip_evt (tr_slip_evt),
          .tr_sat_evt  (tr_sat_evt),
          .tr_cur_valid(tr_cur_valid),
          .tr_cur_half (tr_cur_half)
      );
    end else begin : g_tr_bypass
      pk_tr_bypass u_tr (
          .clk        (clk),
          .rst_n      (rst_n_sync),
          .dp_restart (dp_restart),
          .cfg_cursor (regs_cursor),
          .lc_valid   (lc_valid),
          .lc_sample  (lc_sample),
          .tr_ip_valid(tr_ip_valid),
          .tr_ip_value(tr_ip_value),
          .tr_ip_num  (tr_ip_num),
          .tr_sym_pre (tr_sym_pre),
          .tr_sym_fin (tr_sym_fin),
          .tr_sym_num (tr_sym_num)
      );
      assign tr_slip_evt = 1'b0;
      assign tr_sat_evt  = 1'b0;
      assign tr_cur_valid = 1'b0;
      assign tr_cur_half = 1'b0;
      assign tr_status   = {PK_REG_W{1'b0}};
    end
  endgenerate

  // DATAPATH COEFFICIENT SLICES
  // FIR taps and gains use the upper bits of their words, poles the whole word.
  genvar tap;
  generate
    for (tap = 0; tap < PK_FFE_TAPS; tap = tap + 1) begin : g_ffe_coef
      assign ffe_coef[tap*PK_FFE_CW+:PK_FFE_CW] =
          mon_bank_a[(PK_BK_FFE+tap)*PK_WORD_W+(PK_WORD_W-PK_FFE_CW)+:PK_FFE_CW];
    end
    for (tap = 0; tap < PK_DFE_TAPS; tap = tap + 1) begin : g_dfe_coef
      assign dfe_coef[tap*PK_DFE_CW+:PK_DFE_CW] =
          mon_bank_a[(PK_BK_DFE+tap)*PK_WORD_W+(PK_WORD_W-PK_DFE_CW)+:PK_DFE_CW];
    end
    for (tap = 0; tap < PK_TAILS; tap = tap + 1) begin : g_tail_gain
      assign tail_gain[tap*PK_GAIN_CW+:PK_GAIN_CW] =
          mon_bank_a[(PK_BK_GAIN+tap)*PK_WORD_W+(PK_WORD_W-PK_GAIN_CW)+:PK_GAIN_CW];
    end
  endgenerate

  assign tail_pole = mon_bank_a[PK_BK_P1*PK_WORD_W+:PK_POLES*PK_POLE_W];

  pk_ffe u_ffe (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .dp_restart       (dp_restart),
      .tr_ip_valid      (tr_ip_valid),
      .tr_ip_value      (tr_ip_value),
      .tr_ip_num        (tr_ip_num),
      .tr_sym_pre       (tr_sym_pre),
      .tr_sym_fin       (tr_sym_fin),
      .tr_sym_num       (tr_sym_num),
      .cfg_mask         (mon_ffe_mask),
      .bank_coef        (ffe_coef),
      .adapt_ffe_rd_num (adapt_ffe_rd_num),
      .ffe_adapt_rd_data(ffe_adapt_rd_data),
      .ffe_valid        (ffe_valid),
      .ffe_y            (ffe_y),
      .ffe_num          (ffe_num),
      .ffe_sat_evt      (ffe_sat_evt)
  );

  pk_dfe #(
      .BIQUAD_ENABLE(BIQUAD_ENABLE)
  ) u_dfe (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .dp_restart      (dp_restart),
      .dp_restart_next (dp_restart_next),
      .tr_sym_pre      (tr_sym_pre),
      .tr_sym_fin      (tr_sym_fin),
      .ffe_valid       (ffe_valid),
      .ffe_y           (ffe_y),
      .ffe_sat         (ffe_sat_evt),
      .ffe_num         (ffe_num),
      .cfg_mask        (mon_dfe_mask),
      .cfg_tail        (mon_tail_cfg),
      .bank_coef       (dfe_coef),
      .bank_gain       (tail_gain),
      .bank_pole       (tail_pole),
      .seq_mode        (seq_mode),
      .seq_ref_sym     (seq_ref_sym),
      .dec_strobe      (dec_strobe),
      .dec_symbol      (dec_symbol),
      .dec_soft        (dec_soft),
      .dec_error       (dec_error),
      .dfe_err_loop    (dfe_err_loop),
      .dfe_z_loop      (dfe_z_loop),
      .dfe_fb_level    (dfe_fb_level),
      .dfe_sat_evt     (dfe_sat_evt),
      .dfe_ffe_sat_evt (dfe_ffe_sat_evt),
      .dfe_tail_valid  (dfe_tail_valid),
      .dfe_tail_state  (dfe_tail_state),
      .dfe_tail_clear  (dfe_tail_clear),
      .dfe_tail_sat_evt(dfe_tail_sat_evt),
      .dfe_tail_rb_req (dfe_tail_rb_req)
  );

  pk_adapt #(
      .TR_ENABLE    (TR_ENABLE),
      .BIQUAD_ENABLE(BIQUAD_ENABLE)
  ) u_adapt (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .dp_restart       (dp_restart),
      .tr_sym_pre       (tr_sym_pre),
      .ffe_valid        (ffe_valid),
      .ffe_num          (ffe_num),
      .seq_state        (seq_state),
      .dec_strobe       (dec_strobe),
      .dec_error        (dec_error),
      .dfe_fb_level     (dfe_fb_level),
      .dfe_tail_valid   (dfe_tail_valid),
      .dfe_tail_state   (dfe_tail_state),
      .dfe_tail_clear   (dfe_tail_clear),
      .mon_bank_a       (mon_bank_a),
      .mon_ffe_mask     (mon_ffe_mask),
      .mon_dfe_mask     (mon_dfe_mask),
      .mon_tail_cfg     (mon_tail_cfg),
      .mon_bnd          (mon_bnd),
      .mon_rb_land      (mon_rb_land),
      .mon_prop_take    (mon_prop_take),
      .mon_a_reload     (mon_a_reload),
      .cfg_adapt_en     (regs_ctrl[PK_CTRL_ADAPT_EN]),
      .cfg_adapt        (regs_adapt_cfg),
      .cfg_gear_ffe     (regs_gear_ffe[PK_GEARS*PK_GEAR_SH_W-1:0]),
      .cfg_gear_dfe     (regs_gear_dfe[PK_GEARS*PK_GEAR_SH_W-1:0]),
      .cfg_gear_gain    (regs_gear_gain[PK_GEARS*PK_GEAR_SH_W-1:0]),
      .cfg_gear_pole    (regs_gear_pole[PK_GEARS*PK_GEAR_SH_W-1:0]),
      .cfg_gear_len     (regs_gear_len[PK_GEAR_LENS*PK_GEAR_LEN_W-1:0]),
      .cfg_freeze       (regs_freeze),
      .cfg_cursor       (regs_cursor),
      .cfg_tr_free      (regs_tr_anchor[PK_TR_ANCHOR_EN]),
      .adapt_ffe_rd_num (adapt_ffe_rd_num),
      .ffe_adapt_rd_data(ffe_adapt_rd_data),
      .adapt_wr_en      (adapt_wr_en),
      .adapt_wr_idx     (adapt_wr_idx),
      .adapt_wr_data    (adapt_wr_data),
      .adapt_prop       (adapt_prop),
      .adapt_sat_evt    (adapt_sat_evt)
  );

  pk_mon #(
      .BIQUAD_ENABLE(BIQUAD_ENABLE)
  ) u_mon (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .dp_restart        (dp_restart),
      .tr_sym_pre        (tr_sym_pre),
      .regs_shadow       (regs_shadow),
      .regs_commit_req   (regs_commit_req),
      .regs_capture_req  (regs_capture_req),
      .regs_rollback_req (regs_rollback_req),
      .regs_rmax_wr      (regs_rmax_wr),
      .regs_rmax         (regs_rmax),
      .regs_ffe_mask     (regs_ffe_mask),
      .regs_dfe_mask     (regs_dfe_mask),
      .regs_tail_cfg     (regs_tail_cfg),
      .cfg_snap_en       (regs_ctrl[PK_CTRL_SNAP_EN]),
      .cfg_thr_snap      (regs_thr_snap),
      .cfg_snap_count    (regs_snap_count),
      .cfg_mse_shift     (regs_mse_shift),
      .cfg_reject_mode   (regs_ctrl[PK_CTRL_REJECT_MODE]),
      .seq_state         (seq_state),
      .seq_mse           (seq_mse),
      .seq_mse_valid     (seq_mse_valid),
      .seq_lock          (seq_lock),
      .seq_rollback_req  (seq_rollback_req),
      .dfe_tail_rb_req   (dfe_tail_rb_req),
      .adapt_wr_en       (adapt_wr_en),
      .adapt_wr_idx      (adapt_wr_idx),
      .adapt_wr_data     (adapt_wr_data),
      .adapt_prop        (adapt_prop),
      .mon_bank_a        (mon_bank_a),
      .mon_ffe_mask      (mon_ffe_mask),
      .mon_dfe_mask      (mon_dfe_mask),
      .mon_tail_cfg      (mon_tail_cfg),
      .mon_rmax          (mon_rmax),
      .mon_commit_pend   (mon_commit_pend),
      .mon_capture_pend  (mon_capture_pend),
      .mon_rollback_pend (mon_rollback_pend),
      .mon_rmax_pend     (mon_rmax_pend),
      .mon_commit_done   (mon_commit_done),
      .mon_commit_refused(mon_commit_refused),
      .mon_capture_done  (mon_capture_done),
      .mon_rollback_done (mon_rollback_done),
      .mon_rmax_done     (mon_rmax_done),
      .mon_snap_valid    (mon_snap_valid),
      .mon_good_mse      (mon_good_mse),
      .mon_capture_take  (mon_capture_take),
      .mon_capture_bank  (mon_capture_bank),
      .mon_bnd           (mon_bnd),
      .mon_rb_land       (mon_rb_land),
      .mon_prop_take     (mon_prop_take),
      .mon_a_reload      (mon_a_reload),
      .evt_project       (mon_project_evt),
      .evt_reject        (mon_reject_evt)
  );

  pk_seq u_seq (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .regs_restart          (regs_restart),
      .regs_restart_next     (regs_restart_next),
      .cfg_auto_restart      (regs_ctrl[PK_CTRL_AUTO_RESTART]),
      .cfg_agc_track         (regs_ctrl[PK_CTRL_AGC_TRACK]),
      .cfg_agc_freeze        (regs_ctrl[PK_CTRL_AGC_FREEZE]),
      .cfg_mse_shift         (regs_mse_shift),
      .cfg_thr_blind         (regs_thr_blind),
      .cfg_thr_handover      (regs_thr_handover),
      .cfg_thr_lock_on       (regs_thr_lock_on),
      .cfg_thr_lock_off      (regs_thr_lock_off),
      .cfg_thr_rollback      (regs_thr_rollback),
      .cfg_rollback_limit    (regs_rollback_limit),
      .cfg_agc_len           (regs_agc_len),
      .cfg_train_min         (regs_train_cfg[PK_TRAIN_MIN_LSB+:PK_TRAIN_MIN_W]),
      .cfg_train_verify      (regs_train_cfg[PK_TRAIN_VERIFY_LSB+:PK_TRAIN_VERIFY_W]),
      .cfg_train_mismatch    (regs_train_cfg[PK_TRAIN_MISMATCH_LSB+:PK_TRAIN_MISMATCH_W]),
      .cfg_budget            (regs_budget),
      .dec_strobe            (dec_strobe),
      .dec_symbol            (dec_symbol),
      .dec_error             (dec_error),
      .adc_wdog_active       (seq_adc_wdog_active),
      .adc_wdog_next         (seq_adc_wdog_next),
      .tx_wdog_active        (seq_tx_wdog_active),
      .tx_wdog_next          (seq_tx_wdog_next),
      .mon_rollback_done     (mon_rollback_done),
      .mon_good_mse          (mon_good_mse),
      .seq_restart_pulse     (seq_restart_pulse),
      .seq_restart_pulse_next(seq_restart_pulse_next),
      .seq_state             (seq_state),
      .seq_mode              (seq_mode),
      .seq_ref_sym           (seq_ref_sym),
      .seq_mse               (seq_mse),
      .seq_mse_valid         (seq_mse_valid),
      .seq_snr               (seq_snr),
      .seq_lock              (seq_lock),
      .seq_hold              (seq_hold),
      .seq_armed             (seq_armed),
      .seq_rollback_req      (seq_rollback_req),
      .seq_agc_enable        (seq_agc_enable),
      .seq_agc_start         (seq_agc_start),
      .seq_timeout_evt       (seq_timeout_evt),
      .seq_relock_evt        (seq_relock_evt),
      .seq_rollback_limit_evt(seq_rollback_limit_evt)
  );

  pk_regs #(
      .EC_ENABLE    (EC_ENABLE),
      .TR_ENABLE    (TR_ENABLE),
      .BIQUAD_ENABLE(BIQUAD_ENABLE)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (pprot),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .regs_restart       (regs_restart),
      .regs_restart_next  (regs_restart_next),
      .regs_ctrl          (regs_ctrl),
      .regs_commit_req    (regs_commit_req),
      .regs_capture_req   (regs_capture_req),
      .regs_rollback_req  (regs_rollback_req),
      .regs_rmax_wr       (regs_rmax_wr),
      .regs_rmax          (regs_rmax),
      .regs_shadow        (regs_shadow),
      .regs_cursor        (regs_cursor),
      .regs_ffe_mask      (regs_ffe_mask),
      .regs_dfe_mask      (regs_dfe_mask),
      .regs_tail_cfg      (regs_tail_cfg),
      .regs_agc_target    (regs_agc_target),
      .regs_agc_gear      (regs_agc_gear),
      .regs_agc_gain_wr   (regs_agc_gain_wr),
      .regs_agc_gain      (regs_agc_gain),
      .regs_blw_cfg       (regs_blw_cfg),
      .regs_mse_shift     (regs_mse_shift),
      .regs_thr_blind     (regs_thr_blind),
      .regs_thr_handover  (regs_thr_handover),
      .regs_thr_lock_on   (regs_thr_lock_on),
      .regs_thr_lock_off  (regs_thr_lock_off),
      .regs_thr_rollback  (regs_thr_rollback),
      .regs_thr_snap      (regs_thr_snap),
      .regs_snap_count    (regs_snap_count),
      .regs_rollback_limit(regs_rollback_limit),
      .regs_agc_len       (regs_agc_len),
      .regs_train_cfg     (regs_train_cfg),
      .regs_budget        (regs_budget),
      .regs_adapt_cfg     (regs_adapt_cfg),
      .regs_gear_ffe      (regs_gear_ffe),
      .regs_gear_dfe      (regs_gear_dfe),
      .regs_gear_gain     (regs_gear_gain),
      .regs_gear_pole     (regs_gear_pole),
      .regs_gear_len      (regs_gear_len),
      .regs_freeze        (regs_freeze),
      .regs_ec_cfg        (regs_ec_cfg),
      .regs_tr_cfg        (regs_tr_cfg),
      .regs_tr_gear       (regs_tr_gear),
      .regs_tr_anchor     (regs_tr_anchor),
      .regs_ec_err        (regs_ec_err),
      .regs_ec_err_gear   (regs_ec_err_gear),
      .regs_ec_rd         (regs_ec_rd),
      .regs_ec_wr         (regs_ec_wr),
      .regs_ec_idx        (regs_ec_idx),
      .regs_ec_wdata      (regs_ec_wdata),
      .ec_rdata           (ec_rdata),
      .ec_wr_busy         (ec_wr_busy),
      .mon_capture_take   (mon_capture_take),
      .mon_capture_bank   (mon_capture_bank),
      .mon_commit_pend    (mon_commit_pend),
      .mon_capture_pend   (mon_capture_pend),
      .mon_rollback_pend  (mon_rollback_pend),
      .mon_rmax_pend      (mon_rmax_pend),
      .mon_commit_done    (mon_commit_done),
      .mon_commit_refused (mon_commit_refused),
      .mon_capture_done   (mon_capture_done),
      .mon_rollback_done  (mon_rollback_done),
      .mon_rmax_done      (mon_rmax_done),
      .mon_snap_valid     (mon_snap_valid),
      .mon_good_mse       (mon_good_mse),
      .seq_state          (seq_state),
      .seq_mse            (seq_mse),
      .seq_snr            (seq_snr),
      .seq_lock           (seq_lock),
      .seq_hold           (seq_hold),
      .seq_armed          (seq_armed),
      .lc_agc_gain        (lc_agc_gain),
      .lc_blw_est         (lc_blw_est),
      .tr_status          (tr_status),
      .evt_adc_spacing    (seq_adc_spacing_evt),
      .evt_adc_missing    (seq_adc_missing_evt),
      .evt_tx_spacing     (seq_tx_spacing_evt),
      .evt_tx_missing     (seq_tx_missing_evt),
      .evt_adc_wdog       (seq_adc_wdog_evt),
      .evt_tx_wdog        (seq_tx_wdog_evt),
      .evt_sat_lc         (lc_sat_evt),
      .evt_sat_ffe        (dfe_ffe_sat_evt),
      .evt_sat_dfe        (dfe_sat_evt),
      .evt_sat_tail       (dfe_tail_sat_evt),
      .evt_sat_ec         (ec_sat_evt),
      .evt_sat_tr         (tr_sat_evt),
      .evt_sat_adapt      (adapt_sat_evt),
      .evt_project        (mon_project_evt),
      .evt_reject         (mon_reject_evt),
      .evt_slip           (tr_slip_evt),
      .evt_seq_timeout    (seq_timeout_evt),
      .evt_relock         (seq_relock_evt),
      .evt_rollback_limit (seq_rollback_limit_evt),
      .alarm              (alarm)
  );

  assign lock = seq_lock;

endmodule
