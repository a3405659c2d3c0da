// Unit testbench of pk_regs, compared every cycle with an independent register model.
module tb_pk_regs;

  parameter integer EC_ENABLE = 0;
  parameter integer TR_ENABLE = 0;
  parameter integer BIQUAD_ENABLE = 1;
  parameter integer SEED = 1;
  parameter integer RANDOM_CYCLES = 40000;

  import "DPI-C" function void exit(input int code);
  import "DPI-C" function void pk_tb_write_coverage();

  // CONSTANTS
  localparam integer HALF = 5;
  localparam integer WORDS = 55;
  localparam integer WORD_W = 24;
  localparam integer BANK_W = WORDS * WORD_W;
  localparam integer NCNT = 16;
  localparam integer MAP_WORDS = 1024;
  localparam integer REPORT_LIMIT = 20;

  // Register kinds of the model
  localparam int K_NONE = 0;
  localparam int K_RW = 1;
  localparam int K_RO = 2;
  localparam int K_WO = 3;
  localparam int K_W1C = 4;
  localparam int K_CNT = 5;
  localparam int K_SHADOW = 6;
  localparam int K_EC = 7;
  localparam integer EC_WORDS = 192;

  // Offsets used by name
  localparam logic [11:0] A_BUILD = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_CMD = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_EVENT = 12'h010;
  localparam logic [11:0] A_CAUSE = 12'h014;
  localparam logic [11:0] A_MASK = 12'h018;
  localparam logic [11:0] A_CURSOR = 12'h01C;
  localparam logic [11:0] A_FFE_MASK = 12'h020;
  localparam logic [11:0] A_DFE_MASK = 12'h024;
  localparam logic [11:0] A_TAIL_CFG = 12'h028;
  localparam logic [11:0] A_RMAX = 12'h02C;
  localparam logic [11:0] A_AGC_TARGET = 12'h030;
  localparam logic [11:0] A_AGC_GEAR = 12'h034;
  localparam logic [11:0] A_AGC_GAIN = 12'h038;
  localparam logic [11:0] A_BLW_CFG = 12'h03C;
  localparam logic [11:0] A_BLW_EST = 12'h040;
  localparam logic [11:0] A_MSE_CFG = 12'h044;
  localparam logic [11:0] A_THR_BLIND = 12'h048;
  localparam logic [11:0] A_THR_HANDOVER = 12'h04C;
  localparam logic [11:0] A_THR_LOCK_ON = 12'h050;
  localparam logic [11:0] A_THR_LOCK_OFF = 12'h054;
  localparam logic [11:0] A_THR_ROLLBACK = 12'h058;
  localparam logic [11:0] A_THR_SNAP = 12'h05C;
  localparam logic [11:0] A_SNAP_COUNT = 12'h060;
  localparam logic [11:0] A_ROLLBACK_CFG = 12'h064;
  localparam logic [11:0] A_AGC_LEN = 12'h068;
  localparam logic [11:0] A_TRAIN_CFG = 12'h06C;
  localparam logic [11:0] A_BUDGET = 12'h070;
  localparam logic [11:0] A_ADAPT_CFG = 12'h0A0;
  localparam logic [11:0] A_GEAR_FFE = 12'h0A4;
  localparam logic [11:0] A_GEAR_LEN = 12'h0B4;
  localparam logic [11:0] A_FREEZE = 12'h0B8;
  localparam logic [11:0] A_EC_CFG = 12'h0BC;
  localparam logic [11:0] A_TR_CFG = 12'h0C0;
  localparam logic [11:0] A_TR_STATUS = 12'h0C4;
  localparam logic [11:0] A_TR_GEAR = 12'h0C8;
  localparam logic [11:0] A_TR_ANCHOR = 12'h0CC;
  localparam logic [11:0] A_EC_ERR = 12'h0D0;
  localparam logic [11:0] A_EC_ERR_GEAR = 12'h0D4;
  localparam logic [11:0] A_MSE = 12'h100;
  localparam logic [11:0] A_SNR = 12'h104;
  localparam logic [11:0] A_GOOD_MSE = 12'h108;
  localparam logic [11:0] A_CNT = 12'h140;
  localparam logic [11:0] A_SHADOW = 12'h200;
  localparam logic [11:0] A_EC = 12'h400;

  // Event inputs
  localparam integer E_ADC_SPACING = 0;
  localparam integer E_ADC_MISSING = 1;
  localparam integer E_TX_SPACING = 2;
  localparam integer E_TX_MISSING = 3;
  localparam integer E_SAT_LC = 4;
  localparam integer E_SAT_FFE = 5;
  localparam integer E_SAT_DFE = 6;
  localparam integer E_SAT_TAIL = 7;
  localparam integer E_SAT_EC = 8;
  localparam integer E_SAT_TR = 9;
  localparam integer E_SAT_ADAPT = 10;
  localparam integer E_PROJECT = 11;
  localparam integer E_REJECT = 12;
  localparam integer E_SLIP = 13;
  localparam integer E_ADC_WDOG = 14;
  localparam integer E_TX_WDOG = 15;
  localparam integer E_SEQ_TIMEOUT = 16;
  localparam integer E_RELOCK = 17;
  localparam integer E_ROLLBACK_LIMIT = 18;
  localparam integer NEVT = 19;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire regs_restart;
  wire regs_restart_next;
  wire [31:0] regs_ctrl;
  wire regs_commit_req;
  wire regs_capture_req;
  wire regs_rollback_req;
  wire regs_rmax_wr;
  wire [21:0] regs_rmax;
  wire [BANK_W-1:0] regs_shadow;
  wire [4:0] regs_cursor;
  wire [31:0] regs_ffe_mask;
  wire [15:0] regs_dfe_mask;
  wire [31:0] regs_tail_cfg;
  wire [15:0] regs_agc_target;
  wire [31:0] regs_agc_gear;
  wire regs_agc_gain_wr;
  wire [15:0] regs_agc_gain;
  wire [31:0] regs_blw_cfg;
  wire [3:0] regs_mse_shift;
  wire [23:0] regs_thr_blind;
  wire [23:0] regs_thr_handover;
  wire [23:0] regs_thr_lock_on;
  wire [23:0] regs_thr_lock_off;
  wire [23:0] regs_thr_rollback;
  wire [23:0] regs_thr_snap;
  wire [15:0] regs_snap_count;
  wire [7:0] regs_rollback_limit;
  wire [19:0] regs_agc_len;
  wire [31:0] regs_train_cfg;
  wire [119:0] regs_budget;
  wire [31:0] regs_adapt_cfg;
  wire [31:0] regs_gear_ffe;
  wire [31:0] regs_gear_dfe;
  wire [31:0] regs_gear_gain;
  wire [31:0] regs_gear_pole;
  wire [31:0] regs_gear_len;
  wire [31:0] regs_freeze;
  wire [31:0] regs_ec_cfg;
  wire [31:0] regs_tr_cfg;
  wire [31:0] regs_tr_gear;
  wire [31:0] regs_tr_anchor;
  wire [31:0] regs_ec_err;
  wire [31:0] regs_ec_err_gear;
  wire regs_ec_rd;
  wire regs_ec_wr;
  wire [7:0] regs_ec_idx;
  wire [23:0] regs_ec_wdata;
  logic [23:0] ec_rdata;
  logic [31:0] tr_status;
  logic mon_capture_take;
  logic [BANK_W-1:0] mon_bank_a;
  logic mon_commit_pend;
  logic mon_capture_pend;
  logic mon_rollback_pend;
  logic mon_rmax_pend;
  logic mon_commit_done;
  logic mon_commit_refused;
  logic mon_capture_done;
  logic mon_rollback_done;
  logic mon_rmax_done;
  logic mon_snap_valid;
  logic [23:0] mon_good_mse;
  logic [2:0] seq_state;
  logic [23:0] seq_mse;
  logic [15:0] seq_snr;
  logic seq_lock;
  logic seq_hold;
  logic seq_armed;
  logic [15:0] lc_agc_gain;
  logic [23:0] lc_blw_est;
  logic [NEVT-1:0] evt;
  wire alarm;

  always #HALF clk = ~clk;

  pk_regs #(
      .EC_ENABLE    (EC_ENABLE),
      .TR_ENABLE    (TR_ENABLE),
      .BIQUAD_ENABLE(BIQUAD_ENABLE)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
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
      .mon_capture_take   (mon_capture_take),
      .mon_capture_bank   (mon_bank_a),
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
      .evt_adc_spacing    (evt[E_ADC_SPACING]),
      .evt_adc_missing    (evt[E_ADC_MISSING]),
      .evt_tx_spacing     (evt[E_TX_SPACING]),
      .evt_tx_missing     (evt[E_TX_MISSING]),
      .evt_adc_wdog       (evt[E_ADC_WDOG]),
      .evt_tx_wdog        (evt[E_TX_WDOG]),
      .evt_sat_lc         (evt[E_SAT_LC]),
      .evt_sat_ffe        (evt[E_SAT_FFE]),
      .evt_sat_dfe        (evt[E_SAT_DFE]),
      .evt_sat_tail       (evt[E_SAT_TAIL]),
      .evt_sat_ec         (evt[E_SAT_EC]),
      .evt_sat_tr         (evt[E_SAT_TR]),
      .evt_sat_adapt      (evt[E_SAT_ADAPT]),
      .evt_project        (evt[E_PROJECT]),
      .evt_reject         (evt[E_REJECT]),
      .evt_slip           (evt[E_SLIP]),
      .evt_seq_timeout    (evt[E_SEQ_TIMEOUT]),
      .evt_relock         (evt[E_RELOCK]),
      .evt_rollback_limit (evt[E_ROLLBACK_LIMIT]),
      .alarm              (alarm)
  );

  // MODEL STATE
  int m_kind[MAP_WORDS];
  logic [31:0] m_mask[MAP_WORDS];
  logic [31:0] m_reset[MAP_WORDS];
  logic [31:0] m_val[MAP_WORDS];
  logic [5:0] m_event;
  logic [7:0] m_cause;
  logic m_alarm;
  logic [15:0] m_cnt[NCNT];
  logic [23:0] m_shadow[WORDS];
  logic [23:0] m_ec[EC_WORDS];
  logic [23:0] ec_mem[EC_WORDS];  // stand-in echo canceller

  // Decode taken at the end of the setup phase
  bit m_decoded;
  logic [31:0] m_rdata_q;
  logic m_err_q;
  logic m_write_q;

  // Expected values of the current cycle
  logic e_ready;
  logic e_err;
  logic [31:0] e_prdata;
  logic e_commit;
  logic e_capture;
  logic e_rollback;
  logic e_rmax_wr;
  logic e_gain_wr;
  logic e_restart_next;
  logic e_ec_rd;
  logic e_ec_wr;

  // Observed values of the last checked cycle
  logic obs_pready;
  logic [31:0] obs_prdata;
  logic obs_pslverr;
  logic obs_commit;
  logic obs_capture;
  logic obs_rollback;
  logic obs_rmax_wr;
  logic [21:0] obs_rmax;
  logic obs_gain_wr;
  logic [15:0] obs_gain;

  // Bookkeeping
  int errors = 0;
  int n_pass = 0;
  int n_fail = 0;
  int test_errors;
  string test_name;

  // Stand-in monitor and stimulus controls
  bit mon_auto;
  int commit_wait;
  int capture_wait;
  int rmax_wait;
  int rollback_wait;
  int evt_rate;
  bit rand_inputs;
  int seen_commit;
  int seen_capture;
  int seen_rollback;
  int seen_rmax;
  int seen_errors;
  int seen_capture_done;

  // REPORTING
  function automatic void fail(input string what);
    errors++;
    if (errors <= REPORT_LIMIT) $display("[%0t] %s: %s", $time, test_name, what);
  endfunction

  function automatic void cmp(input string what, input logic [BANK_W-1:0] got,
                              input logic [BANK_W-1:0] exp);
    if (got !== exp) fail($sformatf("%s is %0h, expected %0h", what, got, exp));
  endfunction

  task automatic begin_test(input string name);
    test_name   = name;
    test_errors = errors;
  endtask

  task automatic end_test();
    if (errors == test_errors) begin
      n_pass++;
      $display("PASS %s", test_name);
    end else begin
      n_fail++;
      $display("FAIL %s (%0d mismatches)", test_name, errors - test_errors);
    end
  endtask

  // REGISTER TABLE
  function automatic void tbl(input logic [11:0] a, input int kind, input logic [31:0] mask,
                              input logic [31:0] rst);
    m_kind[a[11:2]]  = kind;
    m_mask[a[11:2]]  = mask;
    m_reset[a[11:2]] = rst;
  endfunction

  function automatic logic [31:0] build_word();
    logic [31:0] b;
    b = 32'h0000_0001;
    b[8] = EC_ENABLE != 0;
    b[9] = TR_ENABLE != 0;
    b[10] = BIQUAD_ENABLE != 0;
    b[23:16] = 8'd48;
    return b;
  endfunction

  task automatic table_init();
    for (int w = 0; w < MAP_WORDS; w++) begin
      m_kind[w]  = K_NONE;
      m_mask[w]  = '0;
      m_reset[w] = '0;
    end
    tbl(12'h000, K_RO, 0, build_word());
    tbl(12'h004, K_RW, 32'h0000_00FF, 32'h0000_0091);
    tbl(12'h008, K_WO, 0, 0);
    tbl(12'h00C, K_RO, 0, 32'h0000_0400);
    tbl(12'h010, K_W1C, 32'h0000_003F, 0);
    tbl(12'h014, K_W1C, 32'h0000_00FF, 0);
    tbl(12'h018, K_RW, 32'h0000_00FF, 32'h0000_00FF);
    tbl(12'h01C, K_RW, 32'h0000_001F, 0);
    tbl(12'h020, K_RW, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    tbl(12'h024, K_RW, 32'h0000_FFFF, 32'h0000_FFFF);
    tbl(12'h028, K_RW, 32'hFF07_FFFF, 0);
    tbl(12'h02C, K_RW, 32'h003F_FFFF, 32'h003F_FC00);
    tbl(12'h030, K_RW, 32'h0000_FFFF, 32'h0000_0800);
    tbl(12'h034, K_RW, 32'hFFFF_03FF, 32'h0040_01C8);
    tbl(12'h038, K_RW, 32'h0000_FFFF, 32'h0000_0100);
    tbl(12'h03C, K_RW, 32'h0000_1F1F, 32'h0000_0C0A);
    tbl(12'h040, K_RO, 0, 0);
    tbl(12'h044, K_RW, 32'h0000_000F, 32'h0000_0006);
    tbl(12'h048, K_RW, 32'h00FF_FFFF, 32'h0004_0000);
    tbl(12'h04C, K_RW, 32'h00FF_FFFF, 32'h0000_4000);
    tbl(12'h050, K_RW, 32'h00FF_FFFF, 32'h0000_2000);
    tbl(12'h054, K_RW, 32'h00FF_FFFF, 32'h0000_4000);
    tbl(12'h058, K_RW, 32'h00FF_FFFF, 32'h0000_8000);
    tbl(12'h05C, K_RW, 32'h00FF_FFFF, 32'h0000_2000);
    tbl(12'h060, K_RW, 32'h0000_FFFF, 32'h0000_0400);
    tbl(12'h064, K_RW, 32'h0000_00FF, 32'h0000_0004);
    tbl(12'h068, K_RW, 32'h000F_FFFF, 32'h0000_0400);
    tbl(12'h06C, K_RW, 32'hFFFF_FFFF, 32'h0040_0400);
    tbl(12'h070, K_RW, 32'h00FF_FFFF, 32'h0000_2000);
    tbl(12'h074, K_RW, 32'h00FF_FFFF, 32'h0001_0000);
    tbl(12'h078, K_RW, 32'h00FF_FFFF, 32'h0000_4000);
    tbl(12'h07C, K_RW, 32'h00FF_FFFF, 32'h0004_0000);
    tbl(12'h080, K_RW, 32'h00FF_FFFF, 32'h0001_0000);
    tbl(12'h0A0, K_RW, 32'h00FF_FFFF, 0);
    tbl(12'h0A4, K_RW, 32'h000F_FFFF, 0);
    tbl(12'h0A8, K_RW, 32'h000F_FFFF, 0);
    tbl(12'h0AC, K_RW, 32'h000F_FFFF, 0);
    tbl(12'h0B0, K_RW, 32'h000F_FFFF, 0);
    tbl(12'h0B4, K_RW, 32'h3FFF_FFFF, 0);
    tbl(12'h0B8, K_RW, 32'h0FFF_0FFF, 0);
    tbl(12'h0BC, K_RW, 32'hFFFF_FFF3, 0);
    tbl(12'h0C0, K_RW, 32'hFF01_1F1F, 0);
    tbl(12'h0C4, K_RO, 0, 0);
    tbl(12'h0C8, K_RW, 32'hFFF1_1F1F, 0);
    tbl(12'h0CC, K_RW, 32'hFFF1_1F1F, 0);
    tbl(12'h0D0, K_RW, 32'h0000_FF07, 0);
    tbl(12'h0D4, K_RW, 32'hFFFF_FFF0, 0);
    tbl(12'h100, K_RO, 0, 32'h003F_FFFF);
    tbl(12'h104, K_RO, 0, 0);
    tbl(12'h108, K_RO, 0, 32'h003F_FFFF);
    for (int i = 0; i < NCNT; i++) tbl(A_CNT + 12'(4 * i), K_CNT, 0, 0);
    for (int i = 0; i < WORDS; i++) tbl(A_SHADOW + 12'(4 * i), K_SHADOW, 0, 0);
    if (EC_ENABLE != 0) for (int i = 0; i < EC_WORDS; i++) tbl(A_EC + 12'(4 * i), K_EC, 0, 0);
  endtask

  // MODEL
  function automatic int widx(input logic [11:0] a);
    return int'(a[11:2]);
  endfunction

  function automatic bit word_kept(input int i);
    if (BIQUAD_ENABLE != 0) return 1'b1;
    return !((i == 50) || (i == 53) || (i == 54));
  endfunction

  task automatic model_reset();
    m_decoded = 1'b0;
    m_rdata_q = '0;
    m_err_q   = 1'b0;
    m_write_q = 1'b0;
    for (int w = 0; w < MAP_WORDS; w++) m_val[w] = (m_kind[w] == K_RW) ? m_reset[w] : '0;
    m_event = '0;
    m_cause = '0;
    m_alarm = 1'b0;
    for (int i = 0; i < NCNT; i++) m_cnt[i] = '0;
    for (int i = 0; i < WORDS; i++) m_shadow[i] = '0;
    for (int i = 0; i < EC_WORDS; i++) m_ec[i] = '0;
  endtask

  function automatic bit m_error(input bit wr, input logic [11:0] a, input logic [31:0] d,
                                 input logic [3:0] s);
    int kind;
    bit commit_busy;
    bit capture_busy;
    bit rmax_busy;
    logic [11:0] aligned;
    aligned = {a[11:2], 2'b00};
    kind = m_kind[widx(a)];
    commit_busy = mon_commit_pend;
    capture_busy = mon_capture_pend;
    rmax_busy = mon_rmax_pend;
    if (kind == K_NONE) return 1'b1;
    if ((kind == K_SHADOW) && capture_busy) return 1'b1;
    if (!wr) return 1'b0;
    if (s != 4'hF) return 1'b1;
    if (kind == K_RO) return 1'b1;
    if ((kind == K_SHADOW) && commit_busy) return 1'b1;
    case (aligned)
      A_CMD: begin
        if (d == 32'd1) return commit_busy || capture_busy || rmax_busy;
        if (d == 32'd2) return commit_busy || capture_busy;
        if (d == 32'd4) return !mon_snap_valid;
        return 1'b1;
      end
      A_RMAX: return (d < 32'h0020_0000) || (d > 32'h003F_FC00) || rmax_busy || commit_busy;
      A_CURSOR: return !m_val[widx(A_CTRL)][0];
      A_MSE_CFG: return (d[3:0] < 4'd4) || (d[3:0] > 4'd8);
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [31:0] status_word();
    logic [31:0] s;
    s = '0;
    s[0] = seq_lock;
    s[1] = m_alarm;
    s[4:2] = seq_state;
    s[5] = mon_commit_pend;
    s[6] = mon_capture_pend;
    s[7] = mon_rollback_pend;
    s[8] = mon_snap_valid;
    s[9] = mon_rmax_pend;
    s[10] = m_val[widx(A_CTRL)][0];
    s[11] = seq_hold;
    s[12] = seq_armed;
    return s;
  endfunction

  function automatic logic [31:0] m_read(input logic [11:0] a);
    int w;
    logic [11:0] aligned;
    w = widx(a);
    aligned = {a[11:2], 2'b00};
    case (m_kind[w])
      K_RW: begin
        if (w == widx(A_AGC_GAIN)) return {16'd0, lc_agc_gain};
        return m_val[w];
      end
      K_W1C: return (w == widx(A_EVENT)) ? {26'd0, m_event} : {24'd0, m_cause};
      K_CNT: return {16'd0, m_cnt[w-widx(A_CNT)]};
      K_SHADOW: return {{8{m_shadow[w-widx(A_SHADOW)][23]}}, m_shadow[w-widx(A_SHADOW)]};
      K_EC: return {{8{m_ec[w-widx(A_EC)][23]}}, m_ec[w-widx(A_EC)]};
      K_RO: begin
        case (aligned)
          A_BUILD: return build_word();
          A_STATUS: return status_word();
          A_BLW_EST: return {8'd0, lc_blw_est};
          A_MSE: return {8'd0, seq_mse};
          A_SNR: return {16'd0, seq_snr};
          A_GOOD_MSE: return {8'd0, mon_good_mse};
          A_TR_STATUS: return tr_status;
          default: return '0;
        endcase
      end
      default: return '0;
    endcase
  endfunction

  function automatic bit cnt_src(input int i);
    case (i)
      0: return evt[E_ADC_SPACING];
      1: return evt[E_ADC_MISSING];
      2: return evt[E_TX_SPACING];
      3: return evt[E_TX_MISSING];
      4: return evt[E_SAT_LC];
      5: return evt[E_SAT_FFE];
      6: return evt[E_SAT_DFE];
      7: return evt[E_SAT_TAIL];
      8: return evt[E_SAT_EC];
      9: return evt[E_SAT_TR];
      10: return evt[E_SAT_ADAPT];
      11: return mon_commit_refused;
      12: return mon_rollback_done;
      13: return evt[E_PROJECT];
      14: return evt[E_REJECT];
      default: return evt[E_SLIP];
    endcase
  endfunction

  function automatic logic [5:0] event_set();
    logic [5:0] s;
    s[0] = mon_commit_done;
    s[1] = mon_commit_refused;
    s[2] = mon_capture_done;
    s[3] = mon_rollback_done;
    s[4] = mon_rmax_done;
    s[5] = |evt[E_SAT_ADAPT:E_SAT_LC];
    return s;
  endfunction

  function automatic logic [7:0] cause_set();
    logic [7:0] s;
    s[0] = evt[E_ADC_SPACING] || evt[E_ADC_MISSING];
    s[1] = evt[E_TX_SPACING] || evt[E_TX_MISSING];
    s[2] = evt[E_ADC_WDOG];
    s[3] = evt[E_TX_WDOG];
    s[4] = evt[E_SEQ_TIMEOUT];
    s[5] = mon_rollback_done;
    s[6] = evt[E_ROLLBACK_LIMIT];
    s[7] = evt[E_RELOCK];
    return s;
  endfunction

  // Outputs of the current cycle. The response was decided at the end of the setup phase, and
  // an access phase without a decode waits one cycle.
  task automatic model_comb();
    bit complete;
    bit wr_ok;
    complete = rst_n && psel && penable && m_decoded;
    e_ready = rst_n && !(psel && penable && !m_decoded);
    e_err = m_err_q;
    e_prdata = m_rdata_q;
    wr_ok = complete && m_write_q;
    e_commit = wr_ok && ({paddr[11:2], 2'b00} == A_CMD) && (pwdata == 32'd1);
    e_capture = wr_ok && ({paddr[11:2], 2'b00} == A_CMD) && (pwdata == 32'd2);
    e_rollback = wr_ok && ({paddr[11:2], 2'b00} == A_CMD) && (pwdata == 32'd4) && mon_snap_valid;
    e_rmax_wr = wr_ok && ({paddr[11:2], 2'b00} == A_RMAX);
    e_gain_wr = wr_ok && ({paddr[11:2], 2'b00} == A_AGC_GAIN);
    e_restart_next = (wr_ok && ({paddr[11:2], 2'b00} == A_CTRL)) ? pwdata[0] :
        m_val[widx(A_CTRL)][0];
    e_ec_rd = rst_n && psel && (!penable || !m_decoded) && !pwrite && (m_kind[widx(paddr)] == K_EC);
    e_ec_wr = wr_ok && (m_kind[widx(paddr)] == K_EC);
  endtask

  // State update at the clock edge, from the inputs of the cycle that ends
  task automatic model_step();
    bit wr_ok;
    int w;
    logic [5:0] ev_clr;
    logic [7:0] ca_clr;
    bit alarm_next;
    bit decode;
    bit complete;
    logic dec_err;
    logic [31:0] dec_rdata;
    if (!rst_n) begin
      model_reset();
      return;
    end

    // The read and the checks see the state of the decode cycle, before this edge
    decode = psel && (!penable || !m_decoded);
    complete = psel && penable && m_decoded;
    dec_err = m_error(pwrite, paddr, pwdata, pstrb);
    dec_rdata = (!pwrite && !dec_err) ? m_read(paddr) : '0;

    wr_ok = complete && m_write_q;
    w = widx(paddr);
    ev_clr = (wr_ok && (w == widx(A_EVENT))) ? pwdata[5:0] : '0;
    ca_clr = (wr_ok && (w == widx(A_CAUSE))) ? pwdata[7:0] : '0;
    alarm_next = |(m_cause & m_val[widx(A_MASK)][7:0]);
    for (int i = 0; i < NCNT; i++) begin
      if (wr_ok && (w == widx(A_CNT) + i)) m_cnt[i] = {15'd0, cnt_src(i)};
      else if (cnt_src(i) && (m_cnt[i] != 16'hFFFF)) m_cnt[i] = m_cnt[i] + 16'd1;
    end
    if (wr_ok && (m_kind[w] == K_RW)) m_val[w] = pwdata & m_mask[w];
    if (wr_ok && (m_kind[w] == K_SHADOW) && word_kept(w - widx(A_SHADOW))) begin
      m_shadow[w-widx(A_SHADOW)] = pwdata[23:0];
    end
    if (wr_ok && (m_kind[w] == K_EC)) m_ec[w-widx(A_EC)] = pwdata[23:0];
    if (mon_capture_take) begin
      for (int i = 0; i < WORDS; i++) begin
        m_shadow[i] = word_kept(i) ? mon_bank_a[i*WORD_W+:WORD_W] : '0;
      end
    end
    m_event   = (m_event & ~ev_clr) | event_set();
    m_cause   = (m_cause & ~ca_clr) | cause_set();
    m_alarm   = alarm_next;

    m_decoded = decode;
    if (decode) begin
      m_rdata_q = dec_rdata;
      m_err_q   = dec_err;
      m_write_q = pwrite && !dec_err;
    end else begin
      m_rdata_q = '0;
      m_err_q   = 1'b0;
      m_write_q = 1'b0;
    end
  endtask

  function automatic logic [BANK_W-1:0] shadow_flat();
    logic [BANK_W-1:0] f;
    for (int i = 0; i < WORDS; i++) f[i*WORD_W+:WORD_W] = m_shadow[i];
    return f;
  endfunction

  // Compare every output with the model
  task automatic check_cycle();
    logic [119:0] budget;
    model_comb();
    obs_pready = pready;
    obs_prdata = prdata;
    obs_pslverr = pslverr;
    obs_commit = regs_commit_req;
    obs_capture = regs_capture_req;
    obs_rollback = regs_rollback_req;
    obs_rmax_wr = regs_rmax_wr;
    obs_rmax = regs_rmax;
    obs_gain_wr = regs_agc_gain_wr;
    obs_gain = regs_agc_gain;
    for (int i = 0; i < 5; i++) budget[i*24+:24] = m_val[widx(A_BUDGET)+i][23:0];
    cmp("pready", pready, e_ready);
    cmp("pslverr", pslverr, e_err);
    cmp("prdata", prdata, e_prdata);
    cmp("regs_commit_req", regs_commit_req, e_commit);
    cmp("regs_capture_req", regs_capture_req, e_capture);
    cmp("regs_rollback_req", regs_rollback_req, e_rollback);
    cmp("regs_rmax_wr", regs_rmax_wr, e_rmax_wr);
    cmp("regs_rmax", regs_rmax, e_rmax_wr ? pwdata[21:0] : m_val[widx(A_RMAX)][21:0]);
    cmp("regs_agc_gain_wr", regs_agc_gain_wr, e_gain_wr);
    if (e_gain_wr) cmp("regs_agc_gain", regs_agc_gain, pwdata[15:0]);
    cmp("regs_restart", regs_restart, m_val[widx(A_CTRL)][0]);
    cmp("regs_restart_next", regs_restart_next, e_restart_next);
    cmp("regs_adapt_cfg", regs_adapt_cfg, m_val[widx(A_ADAPT_CFG)]);
    cmp("regs_gear_ffe", regs_gear_ffe, m_val[widx(A_GEAR_FFE)]);
    cmp("regs_gear_dfe", regs_gear_dfe, m_val[widx(A_GEAR_FFE)+1]);
    cmp("regs_gear_gain", regs_gear_gain, m_val[widx(A_GEAR_FFE)+2]);
    cmp("regs_gear_pole", regs_gear_pole, m_val[widx(A_GEAR_FFE)+3]);
    cmp("regs_gear_len", regs_gear_len, m_val[widx(A_GEAR_LEN)]);
    cmp("regs_freeze", regs_freeze, m_val[widx(A_FREEZE)]);
    cmp("regs_ec_cfg", regs_ec_cfg, m_val[widx(A_EC_CFG)]);
    cmp("regs_tr_cfg", regs_tr_cfg, m_val[widx(A_TR_CFG)]);
    cmp("regs_tr_gear", regs_tr_gear, m_val[widx(A_TR_GEAR)]);
    cmp("regs_tr_anchor", regs_tr_anchor, m_val[widx(A_TR_ANCHOR)]);
    cmp("regs_ec_err", regs_ec_err, m_val[widx(A_EC_ERR)]);
    cmp("regs_ec_err_gear", regs_ec_err_gear, m_val[widx(A_EC_ERR_GEAR)]);
    cmp("regs_ec_rd", regs_ec_rd, e_ec_rd);
    cmp("regs_ec_wr", regs_ec_wr, e_ec_wr);
    if (e_ec_rd || e_ec_wr) cmp("regs_ec_idx", regs_ec_idx, paddr[9:2]);
    if (e_ec_wr) cmp("regs_ec_wdata", regs_ec_wdata, pwdata[23:0]);
    cmp("regs_ctrl", regs_ctrl, m_val[widx(A_CTRL)]);
    cmp("regs_cursor", regs_cursor, m_val[widx(A_CURSOR)][4:0]);
    cmp("regs_ffe_mask", regs_ffe_mask, m_val[widx(A_FFE_MASK)]);
    cmp("regs_dfe_mask", regs_dfe_mask, m_val[widx(A_DFE_MASK)][15:0]);
    cmp("regs_tail_cfg", regs_tail_cfg, m_val[widx(A_TAIL_CFG)]);
    cmp("regs_agc_target", regs_agc_target, m_val[widx(A_AGC_TARGET)][15:0]);
    cmp("regs_agc_gear", regs_agc_gear, m_val[widx(A_AGC_GEAR)]);
    cmp("regs_blw_cfg", regs_blw_cfg, m_val[widx(A_BLW_CFG)]);
    cmp("regs_mse_shift", regs_mse_shift, m_val[widx(A_MSE_CFG)][3:0]);
    cmp("regs_thr_blind", regs_thr_blind, m_val[widx(A_THR_BLIND)][23:0]);
    cmp("regs_thr_handover", regs_thr_handover, m_val[widx(A_THR_HANDOVER)][23:0]);
    cmp("regs_thr_lock_on", regs_thr_lock_on, m_val[widx(A_THR_LOCK_ON)][23:0]);
    cmp("regs_thr_lock_off", regs_thr_lock_off, m_val[widx(A_THR_LOCK_OFF)][23:0]);
    cmp("regs_thr_rollback", regs_thr_rollback, m_val[widx(A_THR_ROLLBACK)][23:0]);
    cmp("regs_thr_snap", regs_thr_snap, m_val[widx(A_THR_SNAP)][23:0]);
    cmp("regs_snap_count", regs_snap_count, m_val[widx(A_SNAP_COUNT)][15:0]);
    cmp("regs_rollback_limit", regs_rollback_limit, m_val[widx(A_ROLLBACK_CFG)][7:0]);
    cmp("regs_agc_len", regs_agc_len, m_val[widx(A_AGC_LEN)][19:0]);
    cmp("regs_train_cfg", regs_train_cfg, m_val[widx(A_TRAIN_CFG)]);
    cmp("regs_budget", regs_budget, budget);
    cmp("regs_shadow", regs_shadow, shadow_flat());
    cmp("alarm", alarm, m_alarm);
  endtask

  // STAND-IN MONITOR
  function automatic int wait_cycles(input int most);
    return 1 + int'($urandom % most);
  endfunction

  task automatic mon_clear();
    mon_commit_pend = 1'b0;
    mon_capture_pend = 1'b0;
    mon_rollback_pend = 1'b0;
    mon_rmax_pend = 1'b0;
    mon_commit_done = 1'b0;
    mon_commit_refused = 1'b0;
    mon_capture_done = 1'b0;
    mon_capture_take = 1'b0;
    mon_rollback_done = 1'b0;
    mon_rmax_done = 1'b0;
  endtask

  // Pending flags rise in the cycle after the request and fall in the cycle after the result.
  task automatic mon_step();
    if (!mon_auto) return;
    if (mon_commit_done || mon_commit_refused) mon_commit_pend = 1'b0;
    if (mon_capture_done) mon_capture_pend = 1'b0;
    if (mon_rmax_done) mon_rmax_pend = 1'b0;
    mon_commit_done = 1'b0;
    mon_commit_refused = 1'b0;
    mon_capture_done = 1'b0;
    mon_capture_take = 1'b0;
    mon_rmax_done = 1'b0;
    mon_rollback_done = 1'b0;

    if (e_commit) begin
      mon_commit_pend = 1'b1;
      commit_wait = wait_cycles(12);
    end else if (mon_commit_pend) begin
      commit_wait--;
      if (commit_wait == 0) begin
        if ($urandom % 2 == 0) mon_commit_done = 1'b1;
        else mon_commit_refused = 1'b1;
      end
    end

    // S takes A at the boundary edge, the cycle before the result pulse.
    if (e_capture) begin
      mon_capture_pend = 1'b1;
      capture_wait = 1 + wait_cycles(12);
    end else if (mon_capture_pend) begin
      capture_wait--;
      if (capture_wait == 1) mon_capture_take = 1'b1;
      if (capture_wait == 0) begin
        mon_capture_done = 1'b1;
        seen_capture_done++;
      end
    end

    if (e_rmax_wr) begin
      mon_rmax_pend = 1'b1;
      rmax_wait = wait_cycles(64);
    end else if (mon_rmax_pend) begin
      rmax_wait--;
      if (rmax_wait == 0) begin
        mon_rmax_done = 1'b1;
      end
    end

    if (e_rollback && !mon_rollback_pend) begin
      mon_rollback_pend = 1'b1;
      rollback_wait = wait_cycles(40);
    end else if (mon_rollback_pend) begin
      rollback_wait--;
      if (rollback_wait == 0) begin
        mon_rollback_done = 1'b1;
        mon_rollback_pend = 1'b0;
      end
    end else if ($urandom % 500 == 0) begin
      mon_rollback_done = 1'b1;
    end

    if (rand_inputs && ($urandom % 64 == 0)) mon_snap_valid = !mon_snap_valid;
  endtask

  function automatic logic [BANK_W-1:0] random_bank();
    logic [BANK_W-1:0] b;
    for (int i = 0; i < BANK_W; i += 32) begin
      logic [31:0] r;
      r = $urandom;
      for (int k = 0; k < 32; k++) if (i + k < BANK_W) b[i+k] = r[k];
    end
    return b;
  endfunction

  task automatic stim_step();
    if (evt_rate > 0) begin
      for (int i = 0; i < NEVT; i++) evt[i] = ($urandom % evt_rate) == 0;
    end
    if (rand_inputs) begin
      if ($urandom % 8 == 0) seq_state = 3'($urandom % 7);
      if ($urandom % 4 == 0) seq_mse = 24'($urandom);
      if ($urandom % 4 == 0) seq_snr = 16'($urandom);
      if ($urandom % 16 == 0) seq_lock = !seq_lock;
      if ($urandom % 16 == 0) seq_hold = !seq_hold;
      if ($urandom % 16 == 0) seq_armed = !seq_armed;
      if ($urandom % 4 == 0) lc_agc_gain = 16'($urandom);
      if ($urandom % 4 == 0) lc_blw_est = 24'($urandom);
      if ($urandom % 8 == 0) mon_good_mse = 24'($urandom);
      if ($urandom % 200 == 0) mon_bank_a = random_bank();
      if ($urandom % 8 == 0) tr_status = $urandom;
    end
  endtask

  // STAND-IN ECHO CANCELLER
  // The word read in the setup phase is on ec_rdata in the access phase.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < EC_WORDS; i++) ec_mem[i] <= '0;
      ec_rdata <= '0;
    end else begin
      if (regs_ec_wr && (regs_ec_idx < EC_WORDS)) ec_mem[regs_ec_idx] <= regs_ec_wdata;
      ec_rdata <= (regs_ec_rd && (regs_ec_idx < EC_WORDS)) ? ec_mem[regs_ec_idx] : 24'hDEAD;
    end
  end

  // CLOCK STEP
  // Inputs change one time unit after the edge, outputs are compared just before the next one.
  // The comparison runs in its own process, so the test tasks stay small when they are inlined.
  initial begin
    @(posedge clk);
    #1;
    forever begin
      #(2 * HALF - 2);
      check_cycle();
      @(posedge clk);
      model_step();
      #1;
      mon_step();
      stim_step();
    end
  end

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  task automatic idle(input int n);
    psel = 1'b0;
    penable = 1'b0;
    repeat (n) tick();
  endtask

  // APB MASTER
  task automatic apb(input bit wr, input logic [11:0] a, input logic [31:0] d, input logic [3:0] s,
                     output logic [31:0] rdata, output logic err);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = wr;
    paddr = a;
    pwdata = d;
    pstrb = wr ? s : 4'h0;
    pprot = 3'($urandom);
    tick();
    penable = 1'b1;
    tick();
    if (!obs_pready) tick();
    if (!obs_pready) fail($sformatf("access to %03h waited more than one cycle", a));
    rdata = obs_prdata;
    err   = obs_pslverr;
    if (err) seen_errors++;
    if (obs_commit) seen_commit++;
    if (obs_capture) seen_capture++;
    if (obs_rollback) seen_rollback++;
    if (obs_rmax_wr) seen_rmax++;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [11:0] a, input logic [31:0] d, input bit exp_err,
                    input logic [3:0] s = 4'hF);
    logic [31:0] r;
    logic e;
    apb(1'b1, a, d, s, r, e);
    if (e !== exp_err)
      fail($sformatf("write %03h <= %08h pslverr %0d, intended %0d", a, d, e, exp_err));
  endtask

  task automatic rd(input logic [11:0] a, input logic [31:0] exp, input bit exp_err = 1'b0);
    logic [31:0] r;
    logic e;
    apb(1'b0, a, 32'd0, 4'h0, r, e);
    if (e !== exp_err) fail($sformatf("read %03h pslverr %0d, intended %0d", a, e, exp_err));
    if (!exp_err && (r !== exp))
      fail($sformatf("read %03h returned %08h, intended %08h", a, r, exp));
  endtask

  task automatic wait_mon_idle();
    int guard;
    guard = 0;
    while ((mon_commit_pend || mon_capture_pend || mon_rmax_pend || mon_rollback_pend ||
            mon_capture_done) && (guard < 200)) begin
      tick();
      guard++;
    end
    if (guard >= 200) fail("stand-in monitor never went idle");
  endtask

  function automatic logic [31:0] sext24(input logic [23:0] v);
    return {{8{v[23]}}, v};
  endfunction

  // TESTS
  task automatic test_reset();
    begin_test("reset");
    rst_n = 1'b0;
    model_reset();
    psel = 1'b1;
    penable = 1'b1;
    pwrite = 1'b0;
    paddr = A_CTRL;
    repeat (3) tick();
    pwrite = 1'b1;
    pwdata = 32'h0000_0004;
    paddr  = A_CMD;
    pstrb  = 4'hF;
    repeat (2) tick();
    if (pready !== 1'b0) fail("pready high in reset");
    psel = 1'b0;
    penable = 1'b0;
    tick();
    rst_n = 1'b1;
    tick();
    if (pready !== 1'b1) fail("pready low after reset");
    end_test();
  endtask

  task automatic test_reset_values();
    begin_test("reset values");
    for (int w = 0; w < MAP_WORDS; w++) begin
      if (m_kind[w] != K_NONE) rd(12'(w * 4), m_reset[w]);
    end
    end_test();
  endtask

  task automatic test_unmapped();
    logic [31:0] old_value;
    begin_test("unmapped addresses");
    for (int w = 0; w < MAP_WORDS; w++) begin
      if (m_kind[w] == K_NONE) begin
        rd(12'(w * 4), 32'd0, 1'b1);
        wr(12'(w * 4), $urandom, 1'b1);
      end
    end
    // Byte offsets inside a word are not decoded
    wr(A_THR_SNAP + 12'd2, 32'h0000_1234, 1'b0);
    rd(A_THR_SNAP + 12'd1, 32'h0000_1234);
    wr(A_THR_SNAP, 32'h0000_2000, 1'b0);
    if (EC_ENABLE == 0) begin
      rd(A_EC, 32'd0, 1'b1);
      rd(A_EC + 12'h2FC, 32'd0, 1'b1);
      old_value = m_val[widx(A_CTRL)];
      wr(A_EC + 12'h004, 32'hFFFF_FFFF, 1'b1);
      rd(A_CTRL, old_value);
    end else begin
      // Both ends of the window, the low 24 bits kept and read sign-extended
      wr(A_EC, 32'h5A80_0001, 1'b0);
      wr(A_EC + 12'h2FC, 32'hA57F_FFFE, 1'b0);
      rd(A_EC, 32'hFF80_0001);
      rd(A_EC + 12'h2FC, 32'h007F_FFFE);
      rd(A_EC + 12'h300, 32'd0, 1'b1);
      wr(A_EC + 12'h004, 32'h0000_1234, 1'b1, 4'h3);
      rd(A_EC + 12'h004, 32'd0);
    end
    end_test();
  endtask

  task automatic test_rw_access();
    logic [31:0] pattern;
    begin_test("read-write registers");
    for (int w = 0; w < MAP_WORDS; w++) begin
      logic [11:0] a;
      a = 12'(w * 4);
      if ((m_kind[w] != K_RW) || (a == A_RMAX) || (a == A_MSE_CFG) || (a == A_AGC_GAIN)) continue;
      for (int p = 0; p < 4; p++) begin
        case (p)
          0: pattern = 32'hFFFF_FFFF;
          1: pattern = 32'h0000_0000;
          2: pattern = $urandom;
          default: pattern = $urandom;
        endcase
        // Keep restart set so that CURSOR stays writable
        if (a == A_CTRL) pattern[0] = 1'b1;
        wr(a, pattern, 1'b0);
        rd(a, pattern & m_mask[w]);
      end
      wr(a, m_reset[w], 1'b0);
      rd(a, m_reset[w]);
    end
    end_test();
  endtask

  task automatic test_read_only();
    logic [11:0] ro[7];
    begin_test("read-only registers");
    ro = '{A_BUILD, A_STATUS, A_BLW_EST, A_TR_STATUS, A_MSE, A_SNR, A_GOOD_MSE};
    lc_blw_est = 24'hA5_5A5A;
    seq_snr = 16'h8123;
    seq_mse = 24'h12_3456;
    mon_good_mse = 24'hFE_DCBA;
    tick();
    foreach (ro[i]) begin
      logic [31:0] old_value;
      old_value = m_read(ro[i]);
      wr(ro[i], ~old_value, 1'b1);
      wr(ro[i], 32'd0, 1'b1);
      rd(ro[i], old_value);
    end
    rd(A_BUILD, build_word());
    rd(A_BLW_EST, 32'h00A5_5A5A);
    rd(A_SNR, 32'h0000_8123);
    rd(A_MSE, 32'h0012_3456);
    rd(A_GOOD_MSE, 32'h00FE_DCBA);
    rd(A_TR_STATUS, 32'd0);
    for (int i = 0; i < 20; i++) begin
      lc_blw_est = 24'($urandom);
      seq_snr = 16'($urandom);
      seq_mse = 24'($urandom);
      mon_good_mse = 24'($urandom);
      rd(A_BLW_EST, {8'd0, lc_blw_est});
      rd(A_SNR, {16'd0, seq_snr});
      rd(A_MSE, {8'd0, seq_mse});
      rd(A_GOOD_MSE, {8'd0, mon_good_mse});
    end
    end_test();
  endtask

  task automatic test_strobes();
    begin_test("write strobes");
    for (int s = 0; s < 15; s++) begin
      wr(A_THR_BLIND, $urandom, 1'b1, 4'(s));
      wr(A_CTRL, 32'h0000_0000, 1'b1, 4'(s));
      wr(A_CMD, 32'd4, 1'b1, 4'(s));
      wr(A_SHADOW + 12'd8, $urandom, 1'b1, 4'(s));
      wr(A_EVENT, 32'hFFFF_FFFF, 1'b1, 4'(s));
      wr(A_CNT, 32'd0, 1'b1, 4'(s));
    end
    rd(A_THR_BLIND, 32'h0004_0000);
    rd(A_CTRL, 32'h0000_0091);
    rd(A_SHADOW + 12'd8, 32'd0);
    // Strobes do not matter on reads
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = A_CTRL;
    pstrb = 4'h3;
    tick();
    penable = 1'b1;
    tick();
    if (obs_pslverr !== 1'b0) fail("read with strobes refused");
    idle(1);
    end_test();
  endtask

  task automatic test_cmd();
    logic [31:0] bad[10];
    begin_test("CMD encoding");
    mon_auto = 1'b0;
    mon_clear();
    mon_snap_valid = 1'b1;
    bad = '{
        32'd0,
        32'd3,
        32'd5,
        32'd6,
        32'd7,
        32'd8,
        32'h10,
        32'h8000_0000,
        32'h101,
        32'hFFFF_FFFF
    };
    rd(A_CMD, 32'd0);
    foreach (bad[i]) begin
      wr(A_CMD, bad[i], 1'b1);
      if (obs_commit || obs_capture || obs_rollback) fail("request from a refused CMD");
    end
    wr(A_CMD, 32'd1, 1'b0);
    if (!obs_commit || obs_capture || obs_rollback)
      fail("CMD.COMMIT did not request exactly a commit");
    idle(1);
    wr(A_CMD, 32'd2, 1'b0);
    if (obs_commit || !obs_capture || obs_rollback)
      fail("CMD.CAPTURE did not request exactly a capture");
    idle(1);
    wr(A_CMD, 32'd4, 1'b0);
    if (obs_commit || obs_capture || !obs_rollback)
      fail("CMD.ROLLBACK did not request exactly a rollback");
    mon_snap_valid = 1'b0;
    wr(A_CMD, 32'd4, 1'b1);
    if (obs_rollback) fail("rollback requested without a snapshot");
    rd(A_CMD, 32'd0);
    // A snapshot lost between the decode and the access phase drops the rollback quietly
    idle(1);
    mon_snap_valid = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = A_CMD;
    pwdata = 32'd4;
    pstrb = 4'hF;
    tick();
    penable = 1'b1;
    mon_snap_valid = 1'b0;
    tick();
    if (obs_pslverr) fail("rollback refused on a snapshot lost after its decode");
    if (obs_rollback) fail("rollback requested after the snapshot was lost");
    idle(1);
    end_test();
  endtask

  task automatic test_pending_flags();
    begin_test("pending flags");
    mon_auto = 1'b0;
    mon_clear();
    for (int c = 0; c < 32; c++) begin
      bit commit;
      bit capture;
      bit rmax;
      bit snap;
      bit rollback;
      {rollback, snap, rmax, capture, commit} = 5'(c);
      mon_commit_pend = commit;
      mon_capture_pend = capture;
      mon_rmax_pend = rmax;
      mon_snap_valid = snap;
      mon_rollback_pend = rollback;
      idle(2);
      wr(A_CMD, 32'd1, commit || capture || rmax);
      idle(1);
      wr(A_CMD, 32'd2, commit || capture);
      idle(1);
      wr(A_CMD, 32'd4, !snap);
      idle(1);
      wr(A_RMAX, 32'h0030_0000 + 32'(c), commit || rmax);
      idle(1);
      wr(A_SHADOW + 12'(4 * (c % WORDS)), $urandom, commit || capture);
      idle(1);
      rd(A_SHADOW + 12'(4 * (c % WORDS)), m_read(A_SHADOW + 12'(4 * (c % WORDS))), capture);
      rd(A_STATUS, status_word());
    end
    mon_clear();
    idle(2);
    end_test();
  endtask

  task automatic test_back_to_back();
    begin_test("back-to-back requests");
    mon_auto = 1'b1;
    mon_clear();
    mon_snap_valid = 1'b1;
    for (int r = 0; r < 8; r++) begin
      wait_mon_idle();
      case (r)
        0: begin
          wr(A_CMD, 32'd1, 1'b0);
          wr(A_CMD, 32'd1, 1'b1);
        end
        1: begin
          wr(A_CMD, 32'd1, 1'b0);
          wr(A_CMD, 32'd2, 1'b1);
        end
        2: begin
          wr(A_CMD, 32'd2, 1'b0);
          wr(A_CMD, 32'd2, 1'b1);
        end
        3: begin
          wr(A_CMD, 32'd2, 1'b0);
          rd(A_SHADOW, 32'd0, 1'b1);
        end
        4: begin
          wr(A_CMD, 32'd2, 1'b0);
          wr(A_SHADOW, 32'd5, 1'b1);
        end
        5: begin
          wr(A_RMAX, 32'h0020_0000, 1'b0);
          wr(A_RMAX, 32'h0030_0000, 1'b1);
        end
        6: begin
          wr(A_RMAX, 32'h0020_0000, 1'b0);
          wr(A_CMD, 32'd1, 1'b1);
        end
        default: begin
          wr(A_CMD, 32'd1, 1'b0);
          wr(A_RMAX, 32'h0030_0000, 1'b1);
        end
      endcase
    end
    wait_mon_idle();
    // Two rollbacks in a row merge and are both accepted
    wr(A_CMD, 32'd4, 1'b0);
    wr(A_CMD, 32'd4, 1'b0);
    wait_mon_idle();
    mon_auto = 1'b0;
    mon_clear();
    idle(2);
    end_test();
  endtask

  // Consecutive access phases break the APB setup rule, so the checker is paused around them.
  // The second one finds no decode, waits one cycle and is decoded against the new request.
  task automatic consecutive(input logic [11:0] a1, input logic [31:0] d1, input bit w2,
                             input logic [11:0] a2, input logic [31:0] d2);
    $assertoff(0, tb_pk_regs.u_dut.u_pk_regs_chk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = a1;
    pwdata = d1;
    pstrb = 4'hF;
    tick();
    penable = 1'b1;
    tick();
    if (obs_pslverr) fail($sformatf("first of two consecutive accesses to %03h refused", a1));
    pwrite = w2;
    paddr  = a2;
    pwdata = d2;
    pstrb  = w2 ? 4'hF : 4'h0;
    tick();
    if (obs_pready) fail($sformatf("access to %03h without a setup phase did not wait", a2));
    tick();
    if (!obs_pready) fail($sformatf("access to %03h waited more than one cycle", a2));
    if (!obs_pslverr) fail($sformatf("access to %03h right after a request accepted", a2));
    idle(2);
    wait_mon_idle();
    $asserton(0, tb_pk_regs.u_dut.u_pk_regs_chk);
  endtask

  task automatic test_previous_cycle();
    begin_test("request of the previous cycle");
    mon_auto = 1'b1;
    mon_clear();
    mon_snap_valid = 1'b1;
    consecutive(A_CMD, 32'd1, 1'b1, A_CMD, 32'd1);
    consecutive(A_CMD, 32'd1, 1'b1, A_CMD, 32'd2);
    consecutive(A_CMD, 32'd1, 1'b1, A_RMAX, 32'h0030_0000);
    consecutive(A_CMD, 32'd1, 1'b1, A_SHADOW, 32'd1);
    consecutive(A_CMD, 32'd2, 1'b1, A_CMD, 32'd1);
    consecutive(A_CMD, 32'd2, 1'b1, A_CMD, 32'd2);
    consecutive(A_CMD, 32'd2, 1'b0, A_SHADOW, 32'd0);
    consecutive(A_CMD, 32'd2, 1'b1, A_SHADOW + 12'd4, 32'd1);
    consecutive(A_RMAX, 32'h0030_0000, 1'b1, A_RMAX, 32'h0030_0000);
    consecutive(A_RMAX, 32'h0030_0000, 1'b1, A_CMD, 32'd1);
    wait_mon_idle();
    mon_auto = 1'b0;
    mon_clear();
    idle(2);
    end_test();
  endtask

  task automatic test_rmax();
    logic [31:0] vals[12];
    bit errs[12];
    begin_test("RMAX");
    mon_auto = 1'b0;
    mon_clear();
    vals = '{
        32'h001F_FFFF,
        32'h0020_0000,
        32'h003F_FC00,
        32'h003F_FC01,
        32'h0040_0000,
        32'h8020_0000,
        32'h0060_0000,
        32'h0000_0000,
        32'h0028_1234,
        32'h0120_0000,
        32'h0030_0000,
        32'hFFFF_FFFF
    };
    errs = '{1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1};
    foreach (vals[i]) begin
      logic [31:0] last;
      last = m_val[widx(A_RMAX)];
      wr(A_RMAX, vals[i], errs[i]);
      if (errs[i] && obs_rmax_wr) fail("rmax pulse on a refused write");
      if (!errs[i] && (!obs_rmax_wr || (obs_rmax !== vals[i][21:0])))
        fail("rmax pulse or value wrong");
      idle(1);
      rd(A_RMAX, errs[i] ? last : vals[i]);
    end
    end_test();
  endtask

  task automatic test_cursor_restart();
    begin_test("CURSOR and restart");
    wr(A_CTRL, 32'h0000_0090, 1'b0);
    if (regs_restart !== 1'b0) fail("restart still set");
    rd(A_STATUS, status_word());
    wr(A_CURSOR, 32'd7, 1'b1);
    rd(A_CURSOR, 32'd0);
    wr(A_CTRL, 32'h0000_0091, 1'b0);
    wr(A_CURSOR, 32'd7, 1'b0);
    rd(A_CURSOR, 32'd7);
    wr(A_CURSOR, 32'hFFFF_FFFF, 1'b0);
    rd(A_CURSOR, 32'd31);
    wr(A_CURSOR, 32'd0, 1'b0);
    end_test();
  endtask

  task automatic test_mse_cfg();
    begin_test("MSE_CFG.SHIFT");
    for (int s = 0; s < 16; s++) begin
      wr(A_MSE_CFG, 32'(s) | 32'hABCD_0000, (s < 4) || (s > 8));
      rd(A_MSE_CFG, m_val[widx(A_MSE_CFG)]);
    end
    wr(A_MSE_CFG, 32'd6, 1'b0);
    rd(A_MSE_CFG, 32'd6);
    end_test();
  endtask

  task automatic test_shadow();
    logic [23:0] written[WORDS];
    begin_test("shadow bank");
    mon_auto = 1'b0;
    mon_clear();
    for (int i = 0; i < WORDS; i++) begin
      logic [31:0] d;
      d = $urandom;
      written[i] = word_kept(i) ? d[23:0] : 24'd0;
      wr(A_SHADOW + 12'(4 * i), d, 1'b0);
    end
    for (int i = 0; i < WORDS; i++) rd(A_SHADOW + 12'(4 * i), sext24(written[i]));
    wr(A_SHADOW + 12'(4 * 51), 32'h0080_0000, 1'b0);
    rd(A_SHADOW + 12'(4 * 51), 32'hFF80_0000);
    wr(A_SHADOW + 12'(4 * 51), 32'hFF7F_FFFF, 1'b0);
    rd(A_SHADOW + 12'(4 * 51), 32'h007F_FFFF);
    if (BIQUAD_ENABLE == 0) begin
      wr(A_SHADOW + 12'(4 * 50), 32'h0012_3456, 1'b0);
      wr(A_SHADOW + 12'(4 * 53), 32'h0012_3456, 1'b0);
      wr(A_SHADOW + 12'(4 * 54), 32'h00FF_FFFF, 1'b0);
      rd(A_SHADOW + 12'(4 * 50), 32'd0);
      rd(A_SHADOW + 12'(4 * 53), 32'd0);
      rd(A_SHADOW + 12'(4 * 54), 32'd0);
    end
    rd(A_SHADOW + 12'(4 * WORDS), 32'd0, 1'b1);
    // Reads of S during a commit return the set under test
    mon_commit_pend = 1'b1;
    idle(1);
    rd(A_SHADOW + 12'd4, sext24(written[1]));
    wr(A_SHADOW + 12'd4, 32'd0, 1'b1);
    mon_commit_pend = 1'b0;
    idle(1);
    end_test();
  endtask

  task automatic test_capture();
    begin_test("capture copy");
    mon_auto = 1'b0;
    mon_clear();
    for (int r = 0; r < 4; r++) begin
      mon_bank_a = random_bank();
      mon_capture_pend = 1'b1;
      idle(2);
      rd(A_SHADOW, 32'd0, 1'b1);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = r[1];
      paddr = A_SHADOW + 12'd12;
      pwdata = 32'h0000_0777;
      pstrb = r[1] ? 4'hF : 4'h0;
      // S takes A at the edge that ends this cycle, and the flag stays up through the result cycle.
      mon_capture_take = 1'b1;
      tick();
      mon_capture_take = 1'b0;
      penable = 1'b1;
      mon_capture_done = 1'b1;
      tick();
      if (!obs_pslverr) fail("access to S accepted in the result cycle");
      mon_capture_done = 1'b0;
      mon_capture_pend = 1'b0;
      idle(2);
      for (int i = 0; i < WORDS; i++) begin
        rd(A_SHADOW + 12'(4 * i), word_kept(i) ? sext24(mon_bank_a[i*WORD_W+:WORD_W]) : 32'd0);
      end
    end
    rd(A_EVENT, m_read(A_EVENT));
    if (!m_event[2]) fail("CAPTURE_DONE not set by the model");
    wr(A_EVENT, 32'hFFFF_FFFF, 1'b0);
    end_test();
  endtask

  task automatic pulse_mon(input int which);
    case (which)
      0: mon_commit_done = 1'b1;
      1: mon_commit_refused = 1'b1;
      2: mon_capture_done = 1'b1;
      3: mon_rollback_done = 1'b1;
      default: mon_rmax_done = 1'b1;
    endcase
  endtask

  task automatic test_event();
    begin_test("EVENT write one to clear");
    mon_auto = 1'b0;
    mon_clear();
    evt = '0;
    wr(A_EVENT, 32'hFFFF_FFFF, 1'b0);
    rd(A_EVENT, 32'd0);
    for (int b = 0; b < 6; b++) begin
      if (b < 5) pulse_mon(b);
      else evt[E_SAT_LC+($urandom%7)] = 1'b1;
      tick();
      mon_clear();
      evt = '0;
      rd(A_EVENT, 32'(1) << b);
      wr(A_EVENT, ~(32'(1) << b), 1'b0);
      rd(A_EVENT, 32'(1) << b);
      wr(A_EVENT, 32'(1) << b, 1'b0);
      rd(A_EVENT, 32'd0);
    end
    // Every saturation source sets SAT
    for (int e = E_SAT_LC; e <= E_SAT_ADAPT; e++) begin
      evt[e] = 1'b1;
      tick();
      evt = '0;
      rd(A_EVENT, 32'h20);
      wr(A_EVENT, 32'h20, 1'b0);
    end
    // A bit set in its clear cycle stays set
    for (int b = 0; b < 6; b++) begin
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b1;
      paddr = A_EVENT;
      pwdata = 32'h3F;
      pstrb = 4'hF;
      tick();
      penable = 1'b1;
      if (b < 5) pulse_mon(b);
      else evt[E_SAT_TR] = 1'b1;
      tick();
      mon_clear();
      evt = '0;
      idle(1);
      rd(A_EVENT, 32'(1) << b);
      wr(A_EVENT, 32'h3F, 1'b0);
    end
    rd(A_EVENT, 32'd0);
    end_test();
  endtask

  task automatic test_alarm();
    begin_test("alarm causes and mask");
    mon_auto = 1'b0;
    mon_clear();
    evt = '0;
    wr(A_CAUSE, 32'hFF, 1'b0);
    idle(2);
    if (alarm !== 1'b0) fail("alarm without a cause");
    for (int c = 0; c < 10; c++) begin
      int bitpos;
      case (c)
        0: begin
          evt[E_ADC_SPACING] = 1'b1;
          bitpos = 0;
        end
        1: begin
          evt[E_ADC_MISSING] = 1'b1;
          bitpos = 0;
        end
        2: begin
          evt[E_TX_SPACING] = 1'b1;
          bitpos = 1;
        end
        3: begin
          evt[E_TX_MISSING] = 1'b1;
          bitpos = 1;
        end
        4: begin
          evt[E_ADC_WDOG] = 1'b1;
          bitpos = 2;
        end
        5: begin
          evt[E_TX_WDOG] = 1'b1;
          bitpos = 3;
        end
        6: begin
          evt[E_SEQ_TIMEOUT] = 1'b1;
          bitpos = 4;
        end
        7: begin
          mon_rollback_done = 1'b1;
          bitpos = 5;
        end
        8: begin
          evt[E_ROLLBACK_LIMIT] = 1'b1;
          bitpos = 6;
        end
        default: begin
          evt[E_RELOCK] = 1'b1;
          bitpos = 7;
        end
      endcase
      tick();
      evt = '0;
      mon_clear();
      if (alarm !== 1'b0) fail("alarm rose in the cycle after the event");
      tick();
      if (alarm !== 1'b1) fail("alarm not raised by an unmasked cause");
      rd(A_CAUSE, 32'(1) << bitpos);
      rd(A_STATUS, status_word());
      wr(A_MASK, ~(32'(1) << bitpos), 1'b0);
      idle(2);
      if (alarm !== 1'b0) fail("masked cause raised the alarm");
      wr(A_MASK, 32'hFF, 1'b0);
      idle(2);
      if (alarm !== 1'b1) fail("unmasked cause did not raise the alarm");
      wr(A_CAUSE, ~(32'(1) << bitpos), 1'b0);
      rd(A_CAUSE, 32'(1) << bitpos);
      wr(A_CAUSE, 32'(1) << bitpos, 1'b0);
      rd(A_CAUSE, 32'd0);
      idle(2);
      if (alarm !== 1'b0) fail("alarm stayed after the clear");
    end
    // A cause set in its clear cycle stays set
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = A_CAUSE;
    pwdata = 32'hFF;
    pstrb = 4'hF;
    tick();
    penable = 1'b1;
    evt[E_ADC_WDOG] = 1'b1;
    evt[E_RELOCK] = 1'b1;
    tick();
    evt = '0;
    idle(1);
    rd(A_CAUSE, 32'h84);
    wr(A_CAUSE, 32'hFF, 1'b0);
    idle(2);
    end_test();
  endtask

  task automatic test_counters();
    begin_test("counters");
    mon_auto = 1'b0;
    mon_clear();
    evt = '0;
    for (int i = 0; i < NCNT; i++) wr(A_CNT + 12'(4 * i), 32'd0, 1'b0);
    // Each counter from its own source
    for (int i = 0; i < NCNT; i++) begin
      for (int n = 0; n < 3; n++) begin
        case (i)
          0: evt[E_ADC_SPACING] = 1'b1;
          1: evt[E_ADC_MISSING] = 1'b1;
          2: evt[E_TX_SPACING] = 1'b1;
          3: evt[E_TX_MISSING] = 1'b1;
          4: evt[E_SAT_LC] = 1'b1;
          5: evt[E_SAT_FFE] = 1'b1;
          6: evt[E_SAT_DFE] = 1'b1;
          7: evt[E_SAT_TAIL] = 1'b1;
          8: evt[E_SAT_EC] = 1'b1;
          9: evt[E_SAT_TR] = 1'b1;
          10: evt[E_SAT_ADAPT] = 1'b1;
          11: mon_commit_refused = 1'b1;
          12: mon_rollback_done = 1'b1;
          13: evt[E_PROJECT] = 1'b1;
          14: evt[E_REJECT] = 1'b1;
          default: evt[E_SLIP] = 1'b1;
        endcase
        tick();
        evt = '0;
        mon_clear();
      end
      for (int k = 0; k < NCNT; k++) rd(A_CNT + 12'(4 * k), (k <= i) ? 32'd3 : 32'd0);
    end
    // Refused clears keep the count
    wr(A_CNT + 12'd8, 32'd0, 1'b1, 4'h7);
    rd(A_CNT + 12'd8, 32'd3);
    // Any value clears
    wr(A_CNT + 12'd8, 32'hFFFF_FFFF, 1'b0);
    rd(A_CNT + 12'd8, 32'd0);
    // A count in the clear cycle leaves one
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = A_CNT + 12'd20;
    pwdata = 32'd0;
    pstrb = 4'hF;
    tick();
    penable = 1'b1;
    evt[E_SAT_FFE] = 1'b1;
    tick();
    evt = '0;
    idle(1);
    rd(A_CNT + 12'd20, 32'd1);
    // Saturation of every counter at once
    evt = '1;
    mon_commit_refused = 1'b1;
    mon_rollback_done = 1'b1;
    repeat (65540) tick();
    for (int i = 0; i < NCNT; i++) rd(A_CNT + 12'(4 * i), 32'h0000_FFFF);
    evt = '0;
    mon_clear();
    for (int i = 0; i < NCNT; i++) begin
      wr(A_CNT + 12'(4 * i), 32'd1, 1'b0);
      rd(A_CNT + 12'(4 * i), 32'd0);
    end
    wr(A_EVENT, 32'hFF, 1'b0);
    wr(A_CAUSE, 32'hFF, 1'b0);
    idle(2);
    end_test();
  endtask

  task automatic test_status();
    begin_test("STATUS");
    mon_auto = 1'b0;
    mon_clear();
    for (int r = 0; r < 64; r++) begin
      seq_lock = 1'($urandom);
      seq_state = 3'($urandom % 7);
      mon_commit_pend = 1'($urandom);
      mon_capture_pend = 1'($urandom);
      mon_rollback_pend = 1'($urandom);
      mon_snap_valid = 1'($urandom);
      mon_rmax_pend = 1'($urandom);
      seq_hold = 1'($urandom);
      seq_armed = 1'($urandom);
      rd(A_STATUS, status_word());
    end
    mon_clear();
    seq_lock = 1'b1;
    seq_state = 3'd5;
    seq_hold = 1'b0;
    seq_armed = 1'b1;
    mon_snap_valid = 1'b1;
    rd(A_STATUS, 32'h0000_1515);
    seq_lock = 1'b0;
    seq_state = 3'd0;
    seq_armed = 1'b0;
    mon_snap_valid = 1'b0;
    end_test();
  endtask

  task automatic test_agc_gain();
    begin_test("AGC_GAIN");
    lc_agc_gain = 16'h0123;
    rd(A_AGC_GAIN, 32'h0000_0123);
    wr(A_AGC_GAIN, 32'hDEAD_4567, 1'b0);
    if (!obs_gain_wr || (obs_gain !== 16'h4567)) fail("gain pulse or value wrong");
    rd(A_AGC_GAIN, 32'h0000_0123);
    wr(A_AGC_GAIN, 32'h0000_0100, 1'b1, 4'h1);
    if (obs_gain_wr) fail("gain pulse on a refused write");
    lc_agc_gain = 16'h0100;
    end_test();
  endtask

  task automatic test_random();
    logic [11:0] cfg_list[];
    begin_test("random traffic");
    cfg_list = '{
        A_CTRL,
        A_MASK,
        A_CURSOR,
        A_FFE_MASK,
        A_DFE_MASK,
        A_TAIL_CFG,
        A_AGC_TARGET,
        A_AGC_GEAR,
        A_AGC_GAIN,
        A_BLW_CFG,
        A_MSE_CFG,
        A_THR_BLIND,
        A_THR_LOCK_OFF,
        A_SNAP_COUNT,
        A_ROLLBACK_CFG,
        A_AGC_LEN,
        A_TRAIN_CFG,
        A_BUDGET + 12'd8,
        12'h0A0,
        12'h0A8,
        12'h0B4,
        12'h0B8,
        12'h0BC,
        12'h0C0,
        A_TR_GEAR,
        A_EC_ERR_GEAR,
        A_STATUS,
        A_BUILD,
        A_MSE,
        A_TR_STATUS
    };
    mon_auto = 1'b1;
    mon_clear();
    evt_rate = 40;
    rand_inputs = 1'b1;
    seen_commit = 0;
    seen_capture = 0;
    seen_rollback = 0;
    seen_rmax = 0;
    seen_errors = 0;
    seen_capture_done = 0;
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle += 2) begin
      logic [11:0] a;
      logic [31:0] d;
      logic [31:0] r;
      logic [3:0] s;
      logic e;
      bit w;
      int pick;
      pick = int'($urandom % 100);
      w = ($urandom % 2) == 0;
      d = $urandom;
      if (pick < 30) begin
        a = cfg_list[$urandom%cfg_list.size()];
        if (a == A_CTRL) d = {d[31:1], ($urandom % 4) != 0};
        if (a == A_MSE_CFG) d[3:0] = 4'($urandom % 11);
      end else if (pick < 45) begin
        a = A_CMD;
        d = ($urandom % 8 == 0) ? d : 32'(1) << ($urandom % 3);
        w = 1'b1;
      end else if (pick < 53) begin
        a = A_RMAX;
        if ($urandom % 8 != 0) d = 32'h0020_0000 + ($urandom % 32'h0020_0000);
      end else if (pick < 70) begin
        a = A_SHADOW + 12'(4 * ($urandom % WORDS));
      end else if (pick < 78) begin
        a = A_CNT + 12'(4 * ($urandom % NCNT));
      end else if (pick < 86) begin
        a = ($urandom % 2 == 0) ? A_EVENT : A_CAUSE;
      end else if (pick < 92) begin
        a = 12'($urandom);
      end else begin
        a = A_EC + 12'(4 * ($urandom % 192));
      end
      s = ($urandom % 20 == 0) ? 4'($urandom) : 4'hF;
      apb(w, a, d, s, r, e);
      if ($urandom % 3 == 0) begin
        idle(int'($urandom % 4));
        cycle += 1;
      end
    end
    evt_rate = 0;
    evt = '0;
    rand_inputs = 1'b0;
    idle(2);
    wait_mon_idle();
    mon_auto = 1'b0;
    mon_clear();
    idle(2);
    $display(
        "random traffic: %0d commits, %0d captures (%0d copies), %0d rollbacks, %0d rmax, %0d errors",
        seen_commit, seen_capture, seen_capture_done, seen_rollback, seen_rmax, seen_errors);
    if ((seen_commit == 0) || (seen_capture == 0) || (seen_capture_done == 0) ||
        (seen_rollback == 0) || (seen_rmax == 0) || (seen_errors == 0)) begin
      fail("random traffic missed a request kind");
    end
    end_test();
  endtask

  task automatic test_async_reset();
    begin_test("asynchronous reset");
    lc_agc_gain = 16'h0100;
    wr(A_MASK, 32'hFF, 1'b0);
    wr(A_THR_SNAP, 32'h0000_1111, 1'b0);
    wr(A_CTRL, 32'h0000_00FE, 1'b0);
    evt[E_ADC_WDOG] = 1'b1;
    tick();
    evt = '0;
    idle(3);
    if (alarm !== 1'b1) fail("alarm not raised before the reset");
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = A_CTRL;
    tick();
    penable = 1'b1;
    #2;
    rst_n = 1'b0;
    model_reset();
    #1;
    if ((pready !== 1'b0) || (pslverr !== 1'b0) || (prdata !== 32'd0) || (alarm !== 1'b0)) begin
      fail("outputs not cleared at once by the reset");
    end
    if (regs_ctrl !== 32'h91) fail("CTRL not reset at once");
    tick();
    psel = 1'b0;
    penable = 1'b0;
    tick();
    rst_n = 1'b1;
    tick();
    for (int w = 0; w < MAP_WORDS; w++) begin
      if ((m_kind[w] == K_RW) || (m_kind[w] == K_W1C) || (m_kind[w] == K_CNT)) begin
        rd(12'(w * 4), m_reset[w]);
      end
    end
    end_test();
  endtask

  // RESET AND RESTART AROUND THE SETUP PHASE
  // Setup phase in reset, access phase in the first cycle after it. The block must wait one
  // cycle, decode then and answer as a normal access would.
  task automatic setup_in_reset(input bit wr, input logic [11:0] a, input logic [31:0] d,
                                input int reset_setup_cycles, input logic [31:0] exp,
                                input bit exp_err);
    rst_n = 1'b0;
    model_reset();
    psel = 1'b0;
    penable = 1'b0;
    repeat (2) tick();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = wr;
    paddr = a;
    pwdata = d;
    pstrb = wr ? 4'hF : 4'h0;
    tick();
    // An access phase held in reset waits there, as pready is low
    penable = 1'b1;
    repeat (reset_setup_cycles) begin
      tick();
      if (obs_pready !== 1'b0) fail("pready high in reset");
    end
    rst_n = 1'b1;
    tick();
    if (obs_pready !== 1'b0) fail($sformatf("no wait state for %03h set up in reset", a));
    tick();
    if (obs_pready !== 1'b1) fail($sformatf("access to %03h waited more than one cycle", a));
    if (obs_pslverr !== exp_err)
      fail($sformatf(
           "access to %03h set up in reset: pslverr %0d, intended %0d", a, obs_pslverr, exp_err));
    if (!wr && !exp_err && (obs_prdata !== exp))
      fail($sformatf("read of %03h set up in reset returned %08h, intended %08h", a, obs_prdata, exp
           ));
    psel = 1'b0;
    penable = 1'b0;
    tick();
  endtask

  task automatic test_setup_in_reset();
    begin_test("setup phase in the last reset cycle");
    mon_auto = 1'b0;
    mon_clear();
    mon_snap_valid = 1'b0;
    for (int held = 0; held < 3; held++) begin
      setup_in_reset(1'b0, A_BUILD, 32'd0, held, build_word(), 1'b0);
      setup_in_reset(1'b0, A_CTRL, 32'd0, held, 32'h0000_0091, 1'b0);
      setup_in_reset(1'b0, A_STATUS, 32'd0, held, status_word(), 1'b0);
      setup_in_reset(1'b0, 12'h0F0, 32'd0, held, 32'd0, 1'b1);
      setup_in_reset(1'b1, 12'h0F0, 32'h1234_5678, held, 32'd0, 1'b1);
      setup_in_reset(1'b1, A_BUILD, 32'h1234_5678, held, 32'd0, 1'b1);
      setup_in_reset(1'b1, A_CMD, 32'd4, held, 32'd0, 1'b1);
      setup_in_reset(1'b1, A_THR_SNAP, 32'h0000_4321, held, 32'd0, 1'b0);
      rd(A_THR_SNAP, 32'h0000_4321);
      setup_in_reset(1'b1, A_CURSOR, 32'd9, held, 32'd0, 1'b0);
      rd(A_CURSOR, 32'd9);
      setup_in_reset(1'b0, A_EC + 12'h010, 32'd0, held, 32'd0, EC_ENABLE == 0);
      setup_in_reset(1'b1, A_EC + 12'h010, 32'h0000_0321, held, 32'd0, EC_ENABLE == 0);
      if (EC_ENABLE != 0) rd(A_EC + 12'h010, 32'h0000_0321);
    end
    wr(A_CURSOR, 32'd0, 1'b0);
    end_test();
  endtask

  // CTRL.RESTART ends only at the access phase of a write, so the earliest setup phase after
  // restart is the next cycle. Restart must not disturb the decode on either side.
  task automatic test_restart_edges();
    begin_test("setup phases around restart");
    wr(A_CTRL, 32'h0000_0090, 1'b0);
    wr(A_CTRL, 32'h0000_0091, 1'b0);
    rd(A_STATUS, status_word());
    rd(12'h0F0, 32'd0, 1'b1);
    wr(A_CURSOR, 32'd5, 1'b0);
    wr(A_CTRL, 32'h0000_0090, 1'b0);
    wr(A_CURSOR, 32'd6, 1'b1);
    wr(A_CTRL, 32'h0000_0091, 1'b0);
    rd(A_CURSOR, 32'd5);
    wr(A_CTRL, 32'h0000_0090, 1'b0);
    rd(A_STATUS, status_word());
    wr(A_CTRL, 32'h0000_0091, 1'b0);
    wr(A_CTRL, 32'h0000_0090, 1'b0);
    rd(12'h0F0, 32'd0, 1'b1);
    wr(A_CTRL, 32'h0000_0091, 1'b0);
    wr(A_CTRL, 32'h0000_0090, 1'b0);
    rd(A_BUILD, build_word());
    wr(A_CTRL, 32'h0000_0091, 1'b0);
    wr(A_CURSOR, 32'd0, 1'b0);
    end_test();
  endtask

  // READ AND EVENT AT EVERY OFFSET
  // An event lands at offset o from the decode cycle d of a read. The read value goes straight
  // back as the clear (setup d + 2, access d + 3), and a second read is set up in d + 5.
  localparam int SRC_EVENT = 0;
  localparam int SRC_CAUSE = 1;
  localparam int SRC_COUNT = 2;
  localparam int SRC_STATUS = 3;

  task automatic source_on(input int src);
    case (src)
      SRC_EVENT: mon_commit_refused = 1'b1;
      SRC_CAUSE: evt[E_ADC_WDOG] = 1'b1;
      SRC_COUNT: evt[E_SAT_DFE] = 1'b1;
      default:   mon_commit_pend = 1'b1;
    endcase
  endtask

  task automatic source_off(input int src);
    mon_commit_refused = 1'b0;
    evt = '0;
    if (src != SRC_STATUS) mon_commit_pend = 1'b0;
  endtask

  task automatic test_read_event_offsets();
    logic [11:0] a;
    logic [31:0] flag;
    logic [31:0] first;
    logic [31:0] second;
    bit first_has;
    bit second_has;
    begin_test("read, clear and event at every offset");
    mon_auto = 1'b0;
    mon_clear();
    evt = '0;
    for (int src = SRC_EVENT; src <= SRC_STATUS; src++) begin
      case (src)
        SRC_EVENT: begin
          a = A_EVENT;
          flag = 32'h2;
        end
        SRC_CAUSE: begin
          a = A_CAUSE;
          flag = 32'h4;
        end
        SRC_COUNT: begin
          a = A_CNT + 12'(4 * 6);
          flag = 32'h1;
        end
        default: begin
          a = A_STATUS;
          flag = 32'h20;
        end
      endcase
      for (int o = -3; o <= 6; o++) begin
        mon_clear();
        evt = '0;
        wr(A_EVENT, 32'hFF, 1'b0);
        wr(A_CAUSE, 32'hFF, 1'b0);
        wr(A_CNT + 12'(4 * 6), 32'd0, 1'b0);
        idle(1);
        for (int c = -3; c <= 6; c++) begin
          psel = 1'b0;
          penable = 1'b0;
          case (c)
            0, 5: begin
              psel   = 1'b1;
              pwrite = 1'b0;
              paddr  = a;
              pstrb  = 4'h0;
            end
            1, 6: begin
              psel = 1'b1;
              penable = 1'b1;
            end
            2: begin
              psel   = 1'b1;
              pwrite = 1'b1;
              paddr  = (src == SRC_STATUS) ? A_EVENT : a;
              pwdata = first;
              pstrb  = 4'hF;
            end
            3: begin
              psel = 1'b1;
              penable = 1'b1;
            end
            default: ;
          endcase
          if (c == o) source_on(src);
          else source_off(src);
          tick();
          if (!obs_pready) fail("wait state outside reset");
          if (c == 1) first = obs_prdata;
          if ((c == 3) && obs_pslverr) fail("clear refused");
          if (c == 6) second = obs_prdata;
        end
        source_off(src);
        mon_commit_pend = 1'b0;
        // Expected from the read timing alone: a pulse at offset o changes the register at the
        // edge that ends cycle d + o, a level set in cycle d + o shows from that cycle.
        first_has = (src == SRC_STATUS) ? (o <= 0) : (o <= -1);
        case (src)
          SRC_COUNT: second_has = (o >= 3) && (o <= 4);
          SRC_STATUS: second_has = (o <= 5);
          default: second_has = (o >= 0) && (o <= 4);
        endcase
        if (((first & flag) != 0) !== first_has)
          fail($sformatf("%03h read with event at offset %0d returned %08h", a, o, first));
        if (((second & flag) != 0) !== second_has)
          fail($sformatf("%03h second read with event at offset %0d returned %08h", a, o, second));
        idle(1);
      end
    end
    mon_clear();
    wr(A_EVENT, 32'hFF, 1'b0);
    wr(A_CAUSE, 32'hFF, 1'b0);
    idle(2);
    end_test();
  endtask

  // SEQUENCE
  initial begin
    int unsigned seed;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    mon_bank_a = '0;
    mon_capture_take = 1'b0;
    tr_status = '0;
    mon_snap_valid = 1'b0;
    mon_good_mse = 24'h3F_FFFF;
    seq_state = '0;
    seq_mse = 24'h3F_FFFF;
    seq_snr = '0;
    seq_lock = 1'b0;
    seq_hold = 1'b0;
    seq_armed = 1'b0;
    lc_agc_gain = 16'h0100;
    lc_blw_est = '0;
    evt = '0;
    mon_auto = 1'b0;
    evt_rate = 0;
    rand_inputs = 1'b0;
    commit_wait = 0;
    capture_wait = 0;
    rmax_wait = 0;
    rollback_wait = 0;
    mon_clear();
    table_init();
    model_reset();
    @(posedge clk);
    #1;

    $display("pk_regs unit test: EC_ENABLE=%0d TR_ENABLE=%0d BIQUAD_ENABLE=%0d seed=%0d",
             EC_ENABLE, TR_ENABLE, BIQUAD_ENABLE, seed);
    test_reset();
    test_reset_values();
    test_unmapped();
    test_rw_access();
    test_read_only();
    test_strobes();
    test_cmd();
    test_pending_flags();
    test_back_to_back();
    test_previous_cycle();
    test_rmax();
    test_cursor_restart();
    test_mse_cfg();
    test_shadow();
    test_capture();
    test_event();
    test_alarm();
    test_counters();
    test_status();
    test_agc_gain();
    test_random();
    test_async_reset();
    test_setup_in_reset();
    test_restart_edges();
    test_read_event_offsets();

    $display("%0d passed, %0d failed", n_pass, n_fail);
    $fflush();
    pk_tb_write_coverage();
    exit((n_fail == 0) ? 0 : 1);
  end

endmodule
