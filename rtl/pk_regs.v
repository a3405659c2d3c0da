// APB4 register slave with a registered read, holding configuration, events and bank S.
module pk_regs #(
    parameter integer EC_ENABLE = 0,
    parameter integer TR_ENABLE = 0,
    parameter integer BIQUAD_ENABLE = 1
) (
    clk,
    rst_n,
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
    regs_restart,
    regs_restart_next,
    regs_ctrl,
    regs_commit_req,
    regs_capture_req,
    regs_rollback_req,
    regs_rmax_wr,
    regs_rmax,
    regs_shadow,
    regs_cursor,
    regs_ffe_mask,
    regs_dfe_mask,
    regs_tail_cfg,
    regs_agc_target,
    regs_agc_gear,
    regs_agc_gain_wr,
    regs_agc_gain,
    regs_blw_cfg,
    regs_mse_shift,
    regs_thr_blind,
    regs_thr_handover,
    regs_thr_lock_on,
    regs_thr_lock_off,
    regs_thr_rollback,
    regs_thr_snap,
    regs_snap_count,
    regs_rollback_limit,
    regs_agc_len,
    regs_train_cfg,
    regs_budget,
    regs_adapt_cfg,
    regs_gear_ffe,
    regs_gear_dfe,
    regs_gear_gain,
    regs_gear_pole,
    regs_gear_len,
    regs_freeze,
    regs_ec_cfg,
    regs_tr_cfg,
    regs_tr_gear,
    regs_tr_anchor,
    regs_ec_err,
    regs_ec_err_gear,
    regs_ec_rd,
    regs_ec_wr,
    regs_ec_idx,
    regs_ec_wdata,
    ec_rdata,
    ec_wr_busy,
    mon_capture_take,
    mon_capture_bank,
    mon_commit_pend,
    mon_capture_pend,
    mon_rollback_pend,
    mon_rmax_pend,
    mon_commit_done,
    mon_commit_refused,
    mon_capture_done,
    mon_rollback_done,
    mon_rmax_done,
    mon_snap_valid,
    mon_good_mse,
    seq_state,
    seq_mse,
    seq_snr,
    seq_lock,
    seq_hold,
    seq_armed,
    lc_agc_gain,
    lc_blw_est,
    tr_status,
    evt_adc_spacing,
    evt_adc_missing,
    evt_tx_spacing,
    evt_tx_missing,
    evt_adc_wdog,
    evt_tx_wdog,
    evt_sat_lc,
    evt_sat_ffe,
    evt_sat_dfe,
    evt_sat_tail,
    evt_sat_ec,
    evt_sat_tr,
    evt_sat_adapt,
    evt_project,
    evt_reject,
    evt_slip,
    evt_seq_timeout,
    evt_relock,
    evt_rollback_limit,
    alarm
);

  `include "pk_defs.vh"
  `include "pk_regmap.vh"

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  // Address bits [1:0] are not decoded.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PK_APB_AW-1:0] paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PK_REG_W-1:0] pwdata;
  input wire [PK_APB_STRB_W-1:0] pstrb;
  // Protection has no effect on this slave.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PK_APB_PROT_W-1:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [PK_REG_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // CONFIGURATION AND REQUESTS
  output wire regs_restart;
  output wire regs_restart_next;
  output wire [PK_REG_W-1:0] regs_ctrl;
  output wire regs_commit_req;
  output wire regs_capture_req;
  output wire regs_rollback_req;
  output wire regs_rmax_wr;
  output wire [PK_RMAX_W-1:0] regs_rmax;
  output wire [PK_BANK_W-1:0] regs_shadow;
  output wire [PK_CURSOR_W-1:0] regs_cursor;
  output wire [PK_FFE_TAPS-1:0] regs_ffe_mask;
  output wire [PK_DFE_TAPS-1:0] regs_dfe_mask;
  output wire [PK_REG_W-1:0] regs_tail_cfg;
  output wire [PK_AGC_TARGET_W-1:0] regs_agc_target;
  output wire [PK_REG_W-1:0] regs_agc_gear;
  output wire regs_agc_gain_wr;
  output wire [PK_AGC_GW-1:0] regs_agc_gain;
  output wire [PK_REG_W-1:0] regs_blw_cfg;
  output wire [PK_MSE_SHIFT_W-1:0] regs_mse_shift;
  output wire [PK_MSE_W-1:0] regs_thr_blind;
  output wire [PK_MSE_W-1:0] regs_thr_handover;
  output wire [PK_MSE_W-1:0] regs_thr_lock_on;
  output wire [PK_MSE_W-1:0] regs_thr_lock_off;
  output wire [PK_MSE_W-1:0] regs_thr_rollback;
  output wire [PK_MSE_W-1:0] regs_thr_snap;
  output wire [PK_SNAP_COUNT_W-1:0] regs_snap_count;
  output wire [PK_ROLLBACK_LIMIT_W-1:0] regs_rollback_limit;
  output wire [PK_AGC_LEN_W-1:0] regs_agc_len;
  output wire [PK_REG_W-1:0] regs_train_cfg;
  output wire [PK_BUDGETS*PK_BUDGET_W-1:0] regs_budget;
  output wire [PK_REG_W-1:0] regs_adapt_cfg;
  output wire [PK_REG_W-1:0] regs_gear_ffe;
  output wire [PK_REG_W-1:0] regs_gear_dfe;
  output wire [PK_REG_W-1:0] regs_gear_gain;
  output wire [PK_REG_W-1:0] regs_gear_pole;
  output wire [PK_REG_W-1:0] regs_gear_len;
  output wire [PK_REG_W-1:0] regs_freeze;
  output wire [PK_REG_W-1:0] regs_ec_cfg;
  output wire [PK_REG_W-1:0] regs_tr_cfg;
  output wire [PK_REG_W-1:0] regs_tr_gear;
  output wire [PK_REG_W-1:0] regs_tr_anchor;
  output wire [PK_REG_W-1:0] regs_ec_err;
  output wire [PK_REG_W-1:0] regs_ec_err_gear;

  // ECHO COEFFICIENT WINDOW
  output wire regs_ec_rd;
  output wire regs_ec_wr;
  output wire [PK_EC_IDX_W-1:0] regs_ec_idx;
  output wire [PK_EC_CW-1:0] regs_ec_wdata;
  input wire [PK_EC_CW-1:0] ec_rdata;
  input wire ec_wr_busy;

  // MONITOR
  input wire mon_capture_take;
  input wire [PK_BANK_W-1:0] mon_capture_bank;
  input wire mon_commit_pend;
  input wire mon_capture_pend;
  input wire mon_rollback_pend;
  input wire mon_rmax_pend;
  input wire mon_commit_done;
  input wire mon_commit_refused;
  input wire mon_capture_done;
  input wire mon_rollback_done;
  input wire mon_rmax_done;
  input wire mon_snap_valid;
  input wire [PK_MSE_W-1:0] mon_good_mse;

  // SEQUENCER, LINE CONDITIONER AND TIMING RECOVERY
  input wire [PK_SEQ_W-1:0] seq_state;
  input wire [PK_MSE_W-1:0] seq_mse;
  input wire [PK_SNR_W-1:0] seq_snr;
  input wire seq_lock;
  input wire seq_hold;
  input wire seq_armed;
  input wire [PK_AGC_GW-1:0] lc_agc_gain;
  input wire [PK_BLW_W-1:0] lc_blw_est;
  input wire [PK_REG_W-1:0] tr_status;

  // EVENTS
  input wire evt_adc_spacing;
  input wire evt_adc_missing;
  input wire evt_tx_spacing;
  input wire evt_tx_missing;
  input wire evt_adc_wdog;
  input wire evt_tx_wdog;
  input wire evt_sat_lc;
  input wire evt_sat_ffe;
  input wire evt_sat_dfe;
  input wire evt_sat_tail;
  input wire evt_sat_ec;
  input wire evt_sat_tr;
  input wire evt_sat_adapt;
  input wire evt_project;
  input wire evt_reject;
  input wire evt_slip;
  input wire evt_seq_timeout;
  input wire evt_relock;
  input wire evt_rollback_limit;
  output wire alarm;

  // WIDTHS
  localparam integer SHADOW_INDEX_W = $clog2(PK_BANK_WORDS);
  localparam integer CNT_INDEX_W = $clog2(PK_CNT_NUM);
  localparam integer VERSION_W = 8;
  localparam integer LAT_W = 8;

  // CONSTANTS
  localparam [PK_APB_STRB_W-1:0] STRB_ALL = {PK_APB_STRB_W{1'b1}};
  localparam [PK_REG_W-1:0] CMD_COMMIT_WORD = 1 << PK_CMD_COMMIT;
  localparam [PK_REG_W-1:0] CMD_CAPTURE_WORD = 1 << PK_CMD_CAPTURE;
  localparam [PK_REG_W-1:0] CMD_ROLLBACK_WORD = 1 << PK_CMD_ROLLBACK;
  localparam [SHADOW_INDEX_W-1:0] SHADOW_LAST = PK_BANK_WORDS[SHADOW_INDEX_W-1:0] - 1'b1;
  localparam integer EC_END = PK_EC_WORDS - 1;
  localparam [PK_EC_IDX_W-1:0] EC_LAST = EC_END[PK_EC_IDX_W-1:0];
  localparam integer EC_WIN_LSB = PK_EC_IDX_W + 2;  // the window is 1 KiB aligned
  localparam [PK_CNT_NUM-1:0] CNT_FIRST = 1;
  localparam [LAT_W-1:0] BUILD_LAT = PK_LAT[LAT_W-1:0];

  // ACCESS DECODE
  wire [PK_APB_AW-1:0] regs_addr;
  wire regs_decode;
  wire regs_complete;
  wire regs_wr_ok;
  reg regs_mapped;
  reg regs_read_only;
  reg [PK_REG_W-1:0] regs_rd_word;
  wire regs_err;

  // RESPONSE
  reg regs_decoded_q;
  reg regs_write_q;  // accepted write, lands in the access phase
  reg regs_err_q;
  reg regs_ec_read_q;
  reg [PK_REG_W-1:0] regs_rdata_q;

  // REGISTER SELECTS
  wire regs_sel_cmd;
  wire regs_sel_event;
  wire regs_sel_alarm_cause;
  wire regs_sel_cursor;
  wire regs_sel_rmax;
  wire regs_sel_agc_gain;
  wire regs_sel_mse_cfg;
  wire regs_sel_shadow;
  wire regs_sel_ec;
  wire regs_sel_cnt;
  wire regs_sel_ctrl;
  wire [SHADOW_INDEX_W-1:0] regs_shadow_index;
  wire regs_ec_hit;
  wire [CNT_INDEX_W-1:0] regs_cnt_index;

  // CHECKS
  wire regs_commit_busy;
  wire regs_capture_busy;
  wire regs_rmax_busy;
  wire regs_shadow_locked;
  wire regs_cmd_commit;
  wire regs_cmd_capture;
  wire regs_cmd_rollback;
  wire regs_cmd_err;
  wire regs_rmax_range_err;
  wire regs_rmax_err;
  wire regs_mse_err;
  wire regs_write_err;

  // STORED REGISTERS
  reg [PK_CTRL_W-1:0] regs_ctrl_q;
  reg [PK_ALM_W-1:0] regs_alarm_mask_q;
  reg [PK_CURSOR_W-1:0] regs_cursor_q;
  reg [PK_FFE_TAPS-1:0] regs_ffe_mask_q;
  reg [PK_DFE_TAPS-1:0] regs_dfe_mask_q;
  reg [PK_REG_W-1:0] regs_tail_cfg_q;
  reg [PK_RMAX_W-1:0] regs_rmax_q;
  reg [PK_AGC_TARGET_W-1:0] regs_agc_target_q;
  reg [PK_REG_W-1:0] regs_agc_gear_q;
  reg [PK_REG_W-1:0] regs_blw_cfg_q;
  reg [PK_MSE_SHIFT_W-1:0] regs_mse_shift_q;
  reg [PK_MSE_W-1:0] regs_thr_blind_q;
  reg [PK_MSE_W-1:0] regs_thr_handover_q;
  reg [PK_MSE_W-1:0] regs_thr_lock_on_q;
  reg [PK_MSE_W-1:0] regs_thr_lock_off_q;
  reg [PK_MSE_W-1:0] regs_thr_rollback_q;
  reg [PK_MSE_W-1:0] regs_thr_snap_q;
  reg [PK_SNAP_COUNT_W-1:0] regs_snap_count_q;
  reg [PK_ROLLBACK_LIMIT_W-1:0] regs_rollback_limit_q;
  reg [PK_AGC_LEN_W-1:0] regs_agc_len_q;
  reg [PK_REG_W-1:0] regs_train_cfg_q;
  reg [PK_BUDGET_W-1:0] regs_budget_agc_q;
  reg [PK_BUDGET_W-1:0] regs_budget_blind_q;
  reg [PK_BUDGET_W-1:0] regs_budget_sync_q;
  reg [PK_BUDGET_W-1:0] regs_budget_train_q;
  reg [PK_BUDGET_W-1:0] regs_budget_data_q;
  reg [PK_REG_W-1:0] regs_adapt_cfg_q;
  reg [PK_REG_W-1:0] regs_gear_ffe_q;
  reg [PK_REG_W-1:0] regs_gear_dfe_q;
  reg [PK_REG_W-1:0] regs_gear_gain_q;
  reg [PK_REG_W-1:0] regs_gear_pole_q;
  reg [PK_REG_W-1:0] regs_gear_len_q;
  reg [PK_REG_W-1:0] regs_freeze_q;
  reg [PK_REG_W-1:0] regs_ec_cfg_q;
  reg [PK_REG_W-1:0] regs_tr_cfg_q;
  reg [PK_REG_W-1:0] regs_tr_gear_q;
  reg [PK_REG_W-1:0] regs_tr_anchor_q;
  reg [PK_REG_W-1:0] regs_ec_err_q;
  reg [PK_REG_W-1:0] regs_ec_err_gear_q;

  // EVENTS, CAUSES AND REQUEST HISTORY
  reg [PK_EVT_W-1:0] regs_event_q;
  reg [PK_EVT_W-1:0] regs_event_set;
  wire [PK_EVT_W-1:0] regs_event_clr;
  reg [PK_ALM_W-1:0] regs_alarm_cause_q;
  reg [PK_ALM_W-1:0] regs_alarm_cause_set;
  wire [PK_ALM_W-1:0] regs_alarm_cause_clr;
  reg regs_alarm_q;

  // READ VIEWS
  reg [PK_REG_W-1:0] regs_build_word;
  reg [PK_REG_W-1:0] regs_status_word;
  wire [PK_WORD_W-1:0] regs_shadow_word;
  wire [PK_CNT_W-1:0] regs_cnt_word;
  reg [PK_CNT_NUM-1:0] regs_cnt_inc;
  wire [PK_CNT_NUM-1:0] regs_cnt_clr;
  wire [PK_CNT_NUM*PK_CNT_W-1:0] regs_cnt_value;
  wire regs_sat_any;

  // DECODE AND RESPONSE
  // A transfer is decoded at the end of its setup phase, as APB holds the
  // address into the access phase, so PRDATA and PSLVERR leave flops. A setup
  // edge in reset decodes nothing, and the access phase then waits one cycle
  // and decodes itself.
  assign regs_addr = {paddr[PK_APB_AW-1:2], 2'b00};
  assign regs_decode = psel & (~penable | ~regs_decoded_q);
  assign regs_complete = psel & penable & regs_decoded_q;
  assign regs_wr_ok = regs_complete & regs_write_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_decoded_q <= 1'b0;
      regs_write_q <= 1'b0;
      regs_err_q <= 1'b0;
      regs_ec_read_q <= 1'b0;
      regs_rdata_q <= {PK_REG_W{1'b0}};
    end else begin
      regs_decoded_q <= regs_decode;
      if (regs_decode) begin
        regs_write_q <= pwrite & ~regs_err;
        regs_err_q <= regs_err;
        regs_ec_read_q <= ~pwrite & ~regs_err & regs_sel_ec;
        regs_rdata_q <= (pwrite | regs_err) ? {PK_REG_W{1'b0}} : regs_rd_word;
      end else begin
        regs_write_q <= 1'b0;
        regs_err_q <= 1'b0;
        regs_ec_read_q <= 1'b0;
        regs_rdata_q <= {PK_REG_W{1'b0}};
      end
    end
  end

  assign pready = rst_n & ~(psel & penable & ~regs_decoded_q);
  assign pslverr = regs_err_q;

  // The echo word arrives from the store in the access phase.
  assign prdata = regs_ec_read_q ?
      {{(PK_REG_W - PK_EC_CW) {ec_rdata[PK_EC_CW-1]}}, ec_rdata} : regs_rdata_q;

  // REGISTER SELECTS
  assign regs_sel_ctrl = regs_addr == PK_REG_CTRL;
  assign regs_sel_cmd = regs_addr == PK_REG_CMD;
  assign regs_sel_event = regs_addr == PK_REG_EVENT;
  assign regs_sel_alarm_cause = regs_addr == PK_REG_ALARM_CAUSE;
  assign regs_sel_cursor = regs_addr == PK_REG_CURSOR;
  assign regs_sel_rmax = regs_addr == PK_REG_RMAX;
  assign regs_sel_agc_gain = regs_addr == PK_REG_AGC_GAIN;
  assign regs_sel_mse_cfg = regs_addr == PK_REG_MSE_CFG;

  assign regs_shadow_index = regs_addr[SHADOW_INDEX_W+1:2];
  assign regs_sel_shadow =
      (regs_addr[PK_APB_AW-1:SHADOW_INDEX_W+2] == PK_REG_SHADOW[PK_APB_AW-1:SHADOW_INDEX_W+2]) &&
      (regs_shadow_index <= SHADOW_LAST);

  // Echo coefficient window, mapped only with the echo canceller
  assign regs_ec_idx = regs_addr[EC_WIN_LSB-1:2];
  assign regs_ec_hit =
      (regs_addr[PK_APB_AW-1:EC_WIN_LSB] == PK_REG_EC_COEF[PK_APB_AW-1:EC_WIN_LSB]) &&
      (regs_ec_idx <= EC_LAST);
  assign regs_sel_ec = (EC_ENABLE != 0) && regs_ec_hit;

  assign regs_cnt_index = regs_addr[CNT_INDEX_W+1:2];
  assign regs_sel_cnt =
      regs_addr[PK_APB_AW-1:CNT_INDEX_W+2] == PK_REG_CNT_BASE[PK_APB_AW-1:CNT_INDEX_W+2];

  // PENDING REQUESTS
  // The monitor's flags rise in the cycle after a request, which is the
  // earliest setup phase of the next transfer, so they refuse a request
  // right behind it.
  assign regs_commit_busy = mon_commit_pend;
  assign regs_capture_busy = mon_capture_pend;
  assign regs_rmax_busy = mon_rmax_pend;
  assign regs_shadow_locked = mon_capture_pend;

  // WRITE CHECKS
  assign regs_cmd_commit = pwdata == CMD_COMMIT_WORD;
  assign regs_cmd_capture = pwdata == CMD_CAPTURE_WORD;
  assign regs_cmd_rollback = pwdata == CMD_ROLLBACK_WORD;
  assign regs_cmd_err =
      ~(regs_cmd_commit | regs_cmd_capture | regs_cmd_rollback) |
      (regs_cmd_commit & (regs_commit_busy | regs_capture_busy | regs_rmax_busy)) |
      (regs_cmd_capture & (regs_commit_busy | regs_capture_busy)) |
      (regs_cmd_rollback & ~mon_snap_valid);

  assign regs_rmax_range_err =
      (|pwdata[PK_REG_W-1:PK_RMAX_W]) |
      (pwdata[PK_RMAX_W-1:0] < PK_RMAX_MIN) |
      (pwdata[PK_RMAX_W-1:0] > PK_RMAX_MAX);
  assign regs_rmax_err = regs_rmax_range_err | regs_rmax_busy | regs_commit_busy;

  assign regs_mse_err =
      (pwdata[PK_MSE_SHIFT_W-1:0] < PK_MSE_SHIFT_MIN) | (pwdata[PK_MSE_SHIFT_W-1:0] > PK_MSE_SHIFT_MAX);

  assign regs_write_err =
      (pstrb != STRB_ALL) |
      regs_read_only |
      (regs_sel_shadow & regs_commit_busy) |
      (regs_sel_ec & ec_wr_busy) |
      (regs_sel_cmd & regs_cmd_err) |
      (regs_sel_rmax & regs_rmax_err) |
      (regs_sel_cursor & ~regs_ctrl_q[PK_CTRL_RESTART]) |
      (regs_sel_mse_cfg & regs_mse_err);

  assign regs_err =
      ~regs_mapped | (regs_sel_shadow & regs_shadow_locked) | (pwrite & regs_write_err);

  // READ MUX AND MAP
  assign regs_shadow_word = regs_shadow[regs_shadow_index*PK_WORD_W+:PK_WORD_W];
  assign regs_cnt_word = regs_cnt_value[regs_cnt_index*PK_CNT_W+:PK_CNT_W];

  always @(*) begin
    regs_mapped = 1'b1;
    regs_read_only = 1'b0;
    regs_rd_word = {PK_REG_W{1'b0}};
    case (regs_addr)
      PK_REG_BUILD: begin
        regs_read_only = 1'b1;
        regs_rd_word   = regs_build_word;
      end
      PK_REG_CTRL: regs_rd_word = regs_ctrl;
      PK_REG_CMD: regs_rd_word = {PK_REG_W{1'b0}};
      PK_REG_STATUS: begin
        regs_read_only = 1'b1;
        regs_rd_word   = regs_status_word;
      end
      PK_REG_EVENT: regs_rd_word = {{(PK_REG_W - PK_EVT_W) {1'b0}}, regs_event_q};
      PK_REG_ALARM_CAUSE: regs_rd_word = {{(PK_REG_W - PK_ALM_W) {1'b0}}, regs_alarm_cause_q};
      PK_REG_ALARM_MASK: regs_rd_word = {{(PK_REG_W - PK_ALM_W) {1'b0}}, regs_alarm_mask_q};
      PK_REG_CURSOR: regs_rd_word = {{(PK_REG_W - PK_CURSOR_W) {1'b0}}, regs_cursor_q};
      PK_REG_FFE_MASK: regs_rd_word = regs_ffe_mask_q;
      PK_REG_DFE_MASK: regs_rd_word = {{(PK_REG_W - PK_DFE_TAPS) {1'b0}}, regs_dfe_mask_q};
      PK_REG_TAIL_CFG: regs_rd_word = regs_tail_cfg_q;
      PK_REG_RMAX: regs_rd_word = {{(PK_REG_W - PK_RMAX_W) {1'b0}}, regs_rmax_q};
      PK_REG_AGC_TARGET: regs_rd_word = {{(PK_REG_W - PK_AGC_TARGET_W) {1'b0}}, regs_agc_target_q};
      PK_REG_AGC_GEAR: regs_rd_word = regs_agc_gear_q;
      PK_REG_AGC_GAIN: regs_rd_word = {{(PK_REG_W - PK_AGC_GW) {1'b0}}, lc_agc_gain};
      PK_REG_BLW_CFG: regs_rd_word = regs_blw_cfg_q;
      PK_REG_BLW_EST: begin
        regs_read_only = 1'b1;
        regs_rd_word   = {{(PK_REG_W - PK_BLW_W) {1'b0}}, lc_blw_est};
      end
      PK_REG_MSE_CFG: regs_rd_word = {{(PK_REG_W - PK_MSE_SHIFT_W) {1'b0}}, regs_mse_shift_q};
      PK_REG_THR_BLIND: regs_rd_word = {{(PK_REG_W - PK_MSE_W) {1'b0}}, regs_thr_blind_q};
      PK_REG_THR_HANDOVER: regs_rd_word = {{(PK_REG_W - PK_MSE_W) {1'b0}}, regs_thr_handover_q};
      PK_REG_THR_LOCK_ON: regs_rd_word = {{(PK_REG_W - PK_MSE_W) {1'b0}}, regs_thr_lock_on_q};
      PK_REG_THR_LOCK_OFF: regs_rd_word = {{(PK_REG_W - PK_MSE_W) {1'b0}}, regs_thr_lock_off_q};
      PK_REG_THR_ROLLBACK: regs_rd_word = {{(PK_REG_W - PK_MSE_W) {1'b0}}, regs_thr_rollback_q};
      PK_REG_THR_SNAP: regs_rd_word = {{(PK_REG_W - PK_MSE_W) {1'b0}}, regs_thr_snap_q};
      PK_REG_SNAP_COUNT: regs_rd_word = {{(PK_REG_W - PK_SNAP_COUNT_W) {1'b0}}, regs_snap_count_q};
      PK_REG_ROLLBACK_CFG:
      regs_rd_word = {{(PK_REG_W - PK_ROLLBACK_LIMIT_W) {1'b0}}, regs_rollback_limit_q};
      PK_REG_AGC_LEN: regs_rd_word = {{(PK_REG_W - PK_AGC_LEN_W) {1'b0}}, regs_agc_len_q};
      PK_REG_TRAIN_CFG: regs_rd_word = regs_train_cfg_q;
      PK_REG_BUDGET_AGC: regs_rd_word = {{(PK_REG_W - PK_BUDGET_W) {1'b0}}, regs_budget_agc_q};
      PK_REG_BUDGET_BLIND: regs_rd_word = {{(PK_REG_W - PK_BUDGET_W) {1'b0}}, regs_budget_blind_q};
      PK_REG_BUDGET_SYNC: regs_rd_word = {{(PK_REG_W - PK_BUDGET_W) {1'b0}}, regs_budget_sync_q};
      PK_REG_BUDGET_TRAIN: regs_rd_word = {{(PK_REG_W - PK_BUDGET_W) {1'b0}}, regs_budget_train_q};
      PK_REG_BUDGET_DATA: regs_rd_word = {{(PK_REG_W - PK_BUDGET_W) {1'b0}}, regs_budget_data_q};
      PK_REG_ADAPT_CFG: regs_rd_word = regs_adapt_cfg_q;
      PK_REG_GEAR_FFE: regs_rd_word = regs_gear_ffe_q;
      PK_REG_GEAR_DFE: regs_rd_word = regs_gear_dfe_q;
      PK_REG_GEAR_GAIN: regs_rd_word = regs_gear_gain_q;
      PK_REG_GEAR_POLE: regs_rd_word = regs_gear_pole_q;
      PK_REG_GEAR_LEN: regs_rd_word = regs_gear_len_q;
      PK_REG_FREEZE: regs_rd_word = regs_freeze_q;
      PK_REG_EC_CFG: regs_rd_word = regs_ec_cfg_q;
      PK_REG_TR_CFG: regs_rd_word = regs_tr_cfg_q;
      PK_REG_TR_GEAR: regs_rd_word = regs_tr_gear_q;
      PK_REG_TR_ANCHOR: regs_rd_word = regs_tr_anchor_q;
      PK_REG_EC_ERR: regs_rd_word = regs_ec_err_q;
      PK_REG_EC_ERR_GEAR: regs_rd_word = regs_ec_err_gear_q;
      PK_REG_TR_STATUS: begin
        regs_read_only = 1'b1;
        regs_rd_word   = tr_status;
      end
      PK_REG_MSE: begin
        regs_read_only = 1'b1;
        regs_rd_word   = {{(PK_REG_W - PK_MSE_W) {1'b0}}, seq_mse};
      end
      PK_REG_SNR: begin
        regs_read_only = 1'b1;
        regs_rd_word   = {{(PK_REG_W - PK_SNR_W) {1'b0}}, seq_snr};
      end
      PK_REG_GOOD_MSE: begin
        regs_read_only = 1'b1;
        regs_rd_word   = {{(PK_REG_W - PK_MSE_W) {1'b0}}, mon_good_mse};
      end
      default: begin
        if (regs_sel_shadow) begin
          regs_rd_word = {
            {(PK_REG_W - PK_WORD_W) {regs_shadow_word[PK_WORD_W-1]}}, regs_shadow_word
          };
        end else if (regs_sel_cnt) begin
          regs_rd_word = {{(PK_REG_W - PK_CNT_W) {1'b0}}, regs_cnt_word};
        end else if (!regs_sel_ec) begin
          regs_mapped = 1'b0;
        end
      end
    endcase
  end

  // BUILD AND STATUS
  always @(*) begin
    regs_build_word = {PK_REG_W{1'b0}};
    regs_build_word[VERSION_W-1:0] = PK_BUILD_VERSION;
    regs_build_word[PK_BUILD_EC] = EC_ENABLE != 0;
    regs_build_word[PK_BUILD_TR] = TR_ENABLE != 0;
    regs_build_word[PK_BUILD_BIQUAD] = BIQUAD_ENABLE != 0;
    regs_build_word[PK_BUILD_LAT_LSB+:LAT_W] = BUILD_LAT;
  end

  always @(*) begin
    regs_status_word = {PK_REG_W{1'b0}};
    regs_status_word[PK_STAT_LOCK] = seq_lock;
    regs_status_word[PK_STAT_ALARM] = regs_alarm_q;
    regs_status_word[PK_STAT_SEQ_LSB+:PK_SEQ_W] = seq_state;
    regs_status_word[PK_STAT_COMMIT_PEND] = mon_commit_pend;
    regs_status_word[PK_STAT_CAPTURE_PEND] = mon_capture_pend;
    regs_status_word[PK_STAT_ROLLBACK_PEND] = mon_rollback_pend;
    regs_status_word[PK_STAT_SNAP_VALID] = mon_snap_valid;
    regs_status_word[PK_STAT_RMAX_PEND] = mon_rmax_pend;
    regs_status_word[PK_STAT_RESTART] = regs_ctrl_q[PK_CTRL_RESTART];
    regs_status_word[PK_STAT_HOLD] = seq_hold;
    regs_status_word[PK_STAT_ARMED] = seq_armed;
  end

  // CONFIGURATION REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ctrl_q <= PK_CTRL_RESET[PK_CTRL_W-1:0];
      regs_alarm_mask_q <= PK_ALARM_MASK_RESET;
      regs_cursor_q <= {PK_CURSOR_W{1'b0}};
      regs_ffe_mask_q <= PK_FFE_MASK_RESET;
      regs_dfe_mask_q <= PK_DFE_MASK_RESET;
      regs_tail_cfg_q <= {PK_REG_W{1'b0}};
      regs_rmax_q <= PK_RMAX_MAX;
      regs_agc_target_q <= PK_AGC_TARGET_RESET;
      regs_agc_gear_q <= PK_AGC_GEAR_RESET;
      regs_blw_cfg_q <= PK_BLW_CFG_RESET;
      regs_mse_shift_q <= PK_MSE_SHIFT_RESET;
      regs_thr_blind_q <= PK_THR_BLIND_RESET;
      regs_thr_handover_q <= PK_THR_HANDOVER_RESET;
      regs_thr_lock_on_q <= PK_THR_LOCK_ON_RESET;
      regs_thr_lock_off_q <= PK_THR_LOCK_OFF_RESET;
      regs_thr_rollback_q <= PK_THR_ROLLBACK_RESET;
      regs_thr_snap_q <= PK_THR_SNAP_RESET;
      regs_snap_count_q <= PK_SNAP_COUNT_RESET;
      regs_rollback_limit_q <= PK_ROLLBACK_LIMIT_RESET;
      regs_agc_len_q <= PK_AGC_LEN_RESET;
      regs_train_cfg_q <= PK_TRAIN_CFG_RESET;
      regs_budget_agc_q <= PK_BUDGET_AGC_RESET;
      regs_budget_blind_q <= PK_BUDGET_BLIND_RESET;
      regs_budget_sync_q <= PK_BUDGET_SYNC_RESET;
      regs_budget_train_q <= PK_BUDGET_TRAIN_RESET;
      regs_budget_data_q <= PK_BUDGET_DATA_RESET;
      regs_adapt_cfg_q <= {PK_REG_W{1'b0}};
      regs_gear_ffe_q <= {PK_REG_W{1'b0}};
      regs_gear_dfe_q <= {PK_REG_W{1'b0}};
      regs_gear_gain_q <= {PK_REG_W{1'b0}};
      regs_gear_pole_q <= {PK_REG_W{1'b0}};
      regs_gear_len_q <= {PK_REG_W{1'b0}};
      regs_freeze_q <= {PK_REG_W{1'b0}};
      regs_ec_cfg_q <= {PK_REG_W{1'b0}};
      regs_tr_cfg_q <= {PK_REG_W{1'b0}};
      regs_tr_gear_q <= PK_TR_GEAR_RESET;
      regs_tr_anchor_q <= PK_TR_ANCHOR_RESET;
      regs_ec_err_q <= PK_EC_ERR_RESET;
      regs_ec_err_gear_q <= PK_EC_ERR_GEAR_RESET;
    end else if (regs_wr_ok) begin
      case (regs_addr)
        PK_REG_CTRL: regs_ctrl_q <= pwdata[PK_CTRL_W-1:0];
        PK_REG_ALARM_MASK: regs_alarm_mask_q <= pwdata[PK_ALM_W-1:0];
        PK_REG_CURSOR: regs_cursor_q <= pwdata[PK_CURSOR_W-1:0];
        PK_REG_FFE_MASK: regs_ffe_mask_q <= pwdata[PK_FFE_TAPS-1:0];
        PK_REG_DFE_MASK: regs_dfe_mask_q <= pwdata[PK_DFE_TAPS-1:0];
        PK_REG_TAIL_CFG: regs_tail_cfg_q <= pwdata & PK_TAIL_CFG_MASK;
        PK_REG_RMAX: regs_rmax_q <= pwdata[PK_RMAX_W-1:0];
        PK_REG_AGC_TARGET: regs_agc_target_q <= pwdata[PK_AGC_TARGET_W-1:0];
        PK_REG_AGC_GEAR: regs_agc_gear_q <= pwdata & PK_AGC_GEAR_MASK;
        PK_REG_BLW_CFG: regs_blw_cfg_q <= pwdata & PK_BLW_CFG_MASK;
        PK_REG_MSE_CFG: regs_mse_shift_q <= pwdata[PK_MSE_SHIFT_W-1:0];
        PK_REG_THR_BLIND: regs_thr_blind_q <= pwdata[PK_MSE_W-1:0];
        PK_REG_THR_HANDOVER: regs_thr_handover_q <= pwdata[PK_MSE_W-1:0];
        PK_REG_THR_LOCK_ON: regs_thr_lock_on_q <= pwdata[PK_MSE_W-1:0];
        PK_REG_THR_LOCK_OFF: regs_thr_lock_off_q <= pwdata[PK_MSE_W-1:0];
        PK_REG_THR_ROLLBACK: regs_thr_rollback_q <= pwdata[PK_MSE_W-1:0];
        PK_REG_THR_SNAP: regs_thr_snap_q <= pwdata[PK_MSE_W-1:0];
        PK_REG_SNAP_COUNT: regs_snap_count_q <= pwdata[PK_SNAP_COUNT_W-1:0];
        PK_REG_ROLLBACK_CFG: regs_rollback_limit_q <= pwdata[PK_ROLLBACK_LIMIT_W-1:0];
        PK_REG_AGC_LEN: regs_agc_len_q <= pwdata[PK_AGC_LEN_W-1:0];
        PK_REG_TRAIN_CFG: regs_train_cfg_q <= pwdata & PK_TRAIN_CFG_MASK;
        PK_REG_BUDGET_AGC: regs_budget_agc_q <= pwdata[PK_BUDGET_W-1:0];
        PK_REG_BUDGET_BLIND: regs_budget_blind_q <= pwdata[PK_BUDGET_W-1:0];
        PK_REG_BUDGET_SYNC: regs_budget_sync_q <= pwdata[PK_BUDGET_W-1:0];
        PK_REG_BUDGET_TRAIN: regs_budget_train_q <= pwdata[PK_BUDGET_W-1:0];
        PK_REG_BUDGET_DATA: regs_budget_data_q <= pwdata[PK_BUDGET_W-1:0];
        PK_REG_ADAPT_CFG: regs_adapt_cfg_q <= pwdata & PK_ADAPT_CFG_MASK;
        PK_REG_GEAR_FFE: regs_gear_ffe_q <= pwdata & PK_GEAR_MASK;
        PK_REG_GEAR_DFE: regs_gear_dfe_q <= pwdata & PK_GEAR_MASK;
        PK_REG_GEAR_GAIN: regs_gear_gain_q <= pwdata & PK_GEAR_MASK;
        PK_REG_GEAR_POLE: regs_gear_pole_q <= pwdata & PK_GEAR_MASK;
        PK_REG_GEAR_LEN: regs_gear_len_q <= pwdata & PK_GEAR_LEN_MASK;
        PK_REG_FREEZE: regs_freeze_q <= pwdata & PK_FREEZE_MASK;
        PK_REG_EC_CFG: regs_ec_cfg_q <= pwdata & PK_EC_CFG_MASK;
        PK_REG_TR_CFG: regs_tr_cfg_q <= pwdata & PK_TR_CFG_MASK;
        PK_REG_TR_GEAR: regs_tr_gear_q <= pwdata & PK_TR_GEAR_MASK;
        PK_REG_TR_ANCHOR: regs_tr_anchor_q <= pwdata & PK_TR_ANCHOR_MASK;
        PK_REG_EC_ERR: regs_ec_err_q <= pwdata & PK_EC_ERR_MASK;
        PK_REG_EC_ERR_GEAR: regs_ec_err_gear_q <= pwdata & PK_EC_ERR_GEAR_MASK;
        default: ;
      endcase
    end
  end

  // REQUESTS TO THE MONITOR AND THE LINE CONDITIONER
  assign regs_commit_req = regs_wr_ok & regs_sel_cmd & pwdata[PK_CMD_COMMIT];
  assign regs_capture_req = regs_wr_ok & regs_sel_cmd & pwdata[PK_CMD_CAPTURE];
  // A restart between the decode and the access phase takes the snapshot, and
  // the rollback is dropped as restart drops an armed one.
  assign regs_rollback_req = regs_wr_ok & regs_sel_cmd & pwdata[PK_CMD_ROLLBACK] & mon_snap_valid;

  // The new rmax and gain are passed on in the write cycle itself. The gain
  // is valid only with its strobe, and AGC_GAIN reads the gain in use.
  assign regs_rmax_wr = regs_wr_ok & regs_sel_rmax;
  assign regs_rmax = regs_rmax_wr ? pwdata[PK_RMAX_W-1:0] : regs_rmax_q;
  assign regs_agc_gain_wr = regs_wr_ok & regs_sel_agc_gain;
  assign regs_agc_gain = pwdata[PK_AGC_GW-1:0];

  // Restart as it will be after this edge, for ports that are registered
  assign regs_restart_next = (regs_wr_ok & regs_sel_ctrl) ? pwdata[PK_CTRL_RESTART] :
      regs_ctrl_q[PK_CTRL_RESTART];

  // ECHO COEFFICIENT ACCESS
  // The read starts in the decode cycle, so the word is there in the access phase.
  assign regs_ec_rd = regs_decode & ~pwrite & rst_n & regs_sel_ec;
  assign regs_ec_wr = regs_wr_ok & regs_sel_ec;
  assign regs_ec_wdata = pwdata[PK_EC_CW-1:0];

  // EVENTS
  assign regs_sat_any =
      evt_sat_lc | evt_sat_ffe | evt_sat_dfe | evt_sat_tail |
      evt_sat_ec | evt_sat_tr | evt_sat_adapt;

  always @(*) begin
    regs_event_set = {PK_EVT_W{1'b0}};
    regs_event_set[PK_EVT_COMMIT_DONE] = mon_commit_done;
    regs_event_set[PK_EVT_COMMIT_REFUSED] = mon_commit_refused;
    regs_event_set[PK_EVT_CAPTURE_DONE] = mon_capture_done;
    regs_event_set[PK_EVT_ROLLBACK_DONE] = mon_rollback_done;
    regs_event_set[PK_EVT_RMAX_DONE] = mon_rmax_done;
    regs_event_set[PK_EVT_SAT] = regs_sat_any;
  end

  assign regs_event_clr = (regs_wr_ok & regs_sel_event) ? pwdata[PK_EVT_W-1:0] : {PK_EVT_W{1'b0}};

  // ALARM CAUSES
  always @(*) begin
    regs_alarm_cause_set = {PK_ALM_W{1'b0}};
    regs_alarm_cause_set[PK_ALM_ADC_STROBE] = evt_adc_spacing | evt_adc_missing;
    regs_alarm_cause_set[PK_ALM_TX_STROBE] = evt_tx_spacing | evt_tx_missing;
    regs_alarm_cause_set[PK_ALM_ADC_WDOG] = evt_adc_wdog;
    regs_alarm_cause_set[PK_ALM_TX_WDOG] = evt_tx_wdog;
    regs_alarm_cause_set[PK_ALM_SEQ_TIMEOUT] = evt_seq_timeout;
    regs_alarm_cause_set[PK_ALM_ROLLBACK] = mon_rollback_done;
    regs_alarm_cause_set[PK_ALM_ROLLBACK_LIMIT] = evt_rollback_limit;
    regs_alarm_cause_set[PK_ALM_RELOCK] = evt_relock;
  end

  assign regs_alarm_cause_clr =
      (regs_wr_ok & regs_sel_alarm_cause) ? pwdata[PK_ALM_W-1:0] : {PK_ALM_W{1'b0}};

  // STICKY BITS AND ALARM
  // A bit set in its own clear cycle stays set.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_event_q <= {PK_EVT_W{1'b0}};
      regs_alarm_cause_q <= {PK_ALM_W{1'b0}};
      regs_alarm_q <= 1'b0;
    end else begin
      regs_event_q <= (regs_event_q & ~regs_event_clr) | regs_event_set;
      regs_alarm_cause_q <= (regs_alarm_cause_q & ~regs_alarm_cause_clr) | regs_alarm_cause_set;
      regs_alarm_q <= |(regs_alarm_cause_q & regs_alarm_mask_q);
    end
  end

  assign alarm = regs_alarm_q;

  // COUNTERS
  always @(*) begin
    regs_cnt_inc = {PK_CNT_NUM{1'b0}};
    regs_cnt_inc[PK_CNT_ADC_SPACING] = evt_adc_spacing;
    regs_cnt_inc[PK_CNT_ADC_MISSING] = evt_adc_missing;
    regs_cnt_inc[PK_CNT_TX_SPACING] = evt_tx_spacing;
    regs_cnt_inc[PK_CNT_TX_MISSING] = evt_tx_missing;
    regs_cnt_inc[PK_CNT_SAT_LC] = evt_sat_lc;
    regs_cnt_inc[PK_CNT_SAT_FFE] = evt_sat_ffe;
    regs_cnt_inc[PK_CNT_SAT_DFE] = evt_sat_dfe;
    regs_cnt_inc[PK_CNT_SAT_TAIL] = evt_sat_tail;
    regs_cnt_inc[PK_CNT_SAT_EC] = evt_sat_ec;
    regs_cnt_inc[PK_CNT_SAT_TR] = evt_sat_tr;
    regs_cnt_inc[PK_CNT_SAT_ADAPT] = evt_sat_adapt;
    regs_cnt_inc[PK_CNT_COMMIT_REFUSED] = mon_commit_refused;
    regs_cnt_inc[PK_CNT_ROLLBACK] = mon_rollback_done;
    regs_cnt_inc[PK_CNT_PROJECT] = evt_project;
    regs_cnt_inc[PK_CNT_REJECT] = evt_reject;
    regs_cnt_inc[PK_CNT_SLIP] = evt_slip;
  end

  assign regs_cnt_clr =
      (regs_wr_ok & regs_sel_cnt) ? (CNT_FIRST << regs_cnt_index) : {PK_CNT_NUM{1'b0}};

  pk_regs_cnt u_cnt (
      .clk      (clk),
      .rst_n    (rst_n),
      .cnt_inc  (regs_cnt_inc),
      .cnt_clr  (regs_cnt_clr),
      .cnt_value(regs_cnt_value)
  );

  // SHADOW BANK
  pk_regs_shadow #(
      .BIQUAD_ENABLE(BIQUAD_ENABLE)
  ) u_shadow (
      .clk            (clk),
      .rst_n          (rst_n),
      .shadow_wr_en   (regs_wr_ok & regs_sel_shadow),
      .shadow_wr_index(regs_shadow_index),
      .shadow_wr_data (pwdata[PK_WORD_W-1:0]),
      .shadow_capture (mon_capture_take),
      .shadow_bank_in (mon_capture_bank),
      .shadow_bank    (regs_shadow)
  );

  // CONFIGURATION OUTPUTS
  assign regs_restart = regs_ctrl_q[PK_CTRL_RESTART];
  assign regs_ctrl = {{(PK_REG_W - PK_CTRL_W) {1'b0}}, regs_ctrl_q};
  assign regs_cursor = regs_cursor_q;
  assign regs_ffe_mask = regs_ffe_mask_q;
  assign regs_dfe_mask = regs_dfe_mask_q;
  assign regs_tail_cfg = regs_tail_cfg_q;
  assign regs_agc_target = regs_agc_target_q;
  assign regs_agc_gear = regs_agc_gear_q;
  assign regs_blw_cfg = regs_blw_cfg_q;
  assign regs_mse_shift = regs_mse_shift_q;
  assign regs_thr_blind = regs_thr_blind_q;
  assign regs_thr_handover = regs_thr_handover_q;
  assign regs_thr_lock_on = regs_thr_lock_on_q;
  assign regs_thr_lock_off = regs_thr_lock_off_q;
  assign regs_thr_rollback = regs_thr_rollback_q;
  assign regs_thr_snap = regs_thr_snap_q;
  assign regs_snap_count = regs_snap_count_q;
  assign regs_rollback_limit = regs_rollback_limit_q;
  assign regs_agc_len = regs_agc_len_q;
  assign regs_train_cfg = regs_train_cfg_q;
  assign regs_adapt_cfg = regs_adapt_cfg_q;
  assign regs_gear_ffe = regs_gear_ffe_q;
  assign regs_gear_dfe = regs_gear_dfe_q;
  assign regs_gear_gain = regs_gear_gain_q;
  assign regs_gear_pole = regs_gear_pole_q;
  assign regs_gear_len = regs_gear_len_q;
  assign regs_freeze = regs_freeze_q;
  assign regs_ec_cfg = regs_ec_cfg_q;
  assign regs_tr_cfg = regs_tr_cfg_q;
  assign regs_tr_gear = regs_tr_gear_q;
  assign regs_tr_anchor = regs_tr_anchor_q;
  assign regs_ec_err = regs_ec_err_q;
  assign regs_ec_err_gear = regs_ec_err_gear_q;
  assign regs_budget = {
    regs_budget_data_q,
    regs_budget_train_q,
    regs_budget_sync_q,
    regs_budget_blind_q,
    regs_budget_agc_q
  };

endmodule
