// Bit-exact per-symbol reference of the equalizer in every shipped build.
package pk_ref_pkg;

  // REGISTER OFFSETS
  localparam int unsigned R_BUILD = 'h000;
  localparam int unsigned R_CTRL = 'h004;
  localparam int unsigned R_CMD = 'h008;
  localparam int unsigned R_STATUS = 'h00C;
  localparam int unsigned R_EVENT = 'h010;
  localparam int unsigned R_ALARM_CAUSE = 'h014;
  localparam int unsigned R_ALARM_MASK = 'h018;
  localparam int unsigned R_CURSOR = 'h01C;
  localparam int unsigned R_FFE_MASK = 'h020;
  localparam int unsigned R_DFE_MASK = 'h024;
  localparam int unsigned R_TAIL_CFG = 'h028;
  localparam int unsigned R_RMAX = 'h02C;
  localparam int unsigned R_AGC_TARGET = 'h030;
  localparam int unsigned R_AGC_GEAR = 'h034;
  localparam int unsigned R_AGC_GAIN = 'h038;
  localparam int unsigned R_BLW_CFG = 'h03C;
  localparam int unsigned R_BLW_EST = 'h040;
  localparam int unsigned R_MSE_CFG = 'h044;
  localparam int unsigned R_THR_BLIND = 'h048;
  localparam int unsigned R_THR_HANDOVER = 'h04C;
  localparam int unsigned R_THR_LOCK_ON = 'h050;
  localparam int unsigned R_THR_LOCK_OFF = 'h054;
  localparam int unsigned R_THR_ROLLBACK = 'h058;
  localparam int unsigned R_THR_SNAP = 'h05C;
  localparam int unsigned R_SNAP_COUNT = 'h060;
  localparam int unsigned R_ROLLBACK_CFG = 'h064;
  localparam int unsigned R_AGC_LEN = 'h068;
  localparam int unsigned R_TRAIN_CFG = 'h06C;
  localparam int unsigned R_BUDGET_AGC = 'h070;
  localparam int unsigned R_BUDGET_BLIND = 'h074;
  localparam int unsigned R_BUDGET_SYNC = 'h078;
  localparam int unsigned R_BUDGET_TRAIN = 'h07C;
  localparam int unsigned R_BUDGET_DATA = 'h080;
  localparam int unsigned R_ADAPT_CFG = 'h0A0;
  localparam int unsigned R_GEAR_FFE = 'h0A4;
  localparam int unsigned R_GEAR_DFE = 'h0A8;
  localparam int unsigned R_GEAR_GAIN = 'h0AC;
  localparam int unsigned R_GEAR_POLE = 'h0B0;
  localparam int unsigned R_GEAR_LEN = 'h0B4;
  localparam int unsigned R_FREEZE = 'h0B8;
  localparam int unsigned R_EC_CFG = 'h0BC;
  localparam int unsigned R_TR_CFG = 'h0C0;
  localparam int unsigned R_TR_STATUS = 'h0C4;
  localparam int unsigned R_TR_GEAR = 'h0C8;
  localparam int unsigned R_TR_ANCHOR = 'h0CC;
  localparam int unsigned R_EC_ERR = 'h0D0;
  localparam int unsigned R_EC_ERR_GEAR = 'h0D4;
  localparam int unsigned R_MSE = 'h100;
  localparam int unsigned R_SNR = 'h104;
  localparam int unsigned R_GOOD_MSE = 'h108;
  localparam int unsigned R_CNT = 'h140;
  localparam int unsigned R_SHADOW = 'h200;
  localparam int unsigned R_EC_COEF = 'h400;

  // FIELDS
  localparam int CTRL_RESTART = 0;
  localparam int CTRL_AUTO_RESTART = 1;
  localparam int CTRL_AGC_TRACK = 2;
  localparam int CTRL_AGC_FREEZE = 3;
  localparam int CTRL_BLW_EN = 4;
  localparam int CTRL_REJECT_MODE = 5;
  localparam int CTRL_ADAPT_EN = 6;
  localparam int CTRL_SNAP_EN = 7;

  localparam int CMD_COMMIT = 0;
  localparam int CMD_CAPTURE = 1;
  localparam int CMD_ROLLBACK = 2;

  localparam int ST_LOCK = 0;
  localparam int ST_ALARM = 1;
  localparam int ST_SEQ = 2;
  localparam int ST_COMMIT_PEND = 5;
  localparam int ST_CAPTURE_PEND = 6;
  localparam int ST_ROLLBACK_PEND = 7;
  localparam int ST_SNAP_VALID = 8;
  localparam int ST_RMAX_PEND = 9;
  localparam int ST_RESTART = 10;
  localparam int ST_HOLD = 11;
  localparam int ST_ARMED = 12;

  localparam int EV_COMMIT_DONE = 0;
  localparam int EV_COMMIT_REFUSED = 1;
  localparam int EV_CAPTURE_DONE = 2;
  localparam int EV_ROLLBACK_DONE = 3;
  localparam int EV_RMAX_DONE = 4;
  localparam int EV_SAT = 5;

  localparam int AL_ADC_STROBE = 0;
  localparam int AL_TX_STROBE = 1;
  localparam int AL_ADC_WDOG = 2;
  localparam int AL_TX_WDOG = 3;
  localparam int AL_SEQ_TIMEOUT = 4;
  localparam int AL_ROLLBACK = 5;
  localparam int AL_ROLLBACK_LIMIT = 6;
  localparam int AL_RELOCK = 7;

  localparam int CNT_ADC_SPACING = 0;
  localparam int CNT_ADC_MISSING = 1;
  localparam int CNT_TX_SPACING = 2;
  localparam int CNT_TX_MISSING = 3;
  localparam int CNT_SAT_LC = 4;
  localparam int CNT_SAT_FFE = 5;
  localparam int CNT_SAT_DFE = 6;
  localparam int CNT_SAT_TAIL = 7;
  localparam int CNT_SAT_EC = 8;
  localparam int CNT_SAT_TR = 9;
  localparam int CNT_SAT_ADAPT = 10;
  localparam int CNT_COMMIT_REFUSED = 11;
  localparam int CNT_ROLLBACK = 12;
  localparam int CNT_PROJECT = 13;
  localparam int CNT_REJECT = 14;
  localparam int CNT_SLIP = 15;

  localparam int SEQ_IDLE = 0;
  localparam int SEQ_AGC = 1;
  localparam int SEQ_BLIND = 2;
  localparam int SEQ_SYNC = 3;
  localparam int SEQ_TRAIN = 4;
  localparam int SEQ_DATA = 5;
  localparam int SEQ_FAIL = 6;

  localparam int MODE_BLIND = 0;
  localparam int MODE_TRAIN = 1;
  localparam int MODE_DATA = 2;

  // BANK WORDS
  localparam int BANK_WORDS = 55;
  localparam int W_DFE = 32;
  localparam int W_G1 = 48;
  localparam int W_G2 = 49;
  localparam int W_GB = 50;
  localparam int W_P1 = 51;
  localparam int W_P2 = 52;
  localparam int W_A1 = 53;
  localparam int W_A2 = 54;

  // SCHEDULE
  localparam int LAT = 48;
  localparam int T_PRE = 25;
  localparam int T_BOUND = 32;  // last window cycle after the newest sample strobe
  localparam int T_FIN = 41;
  localparam int ADC_WDOG = 32;
  localparam int RMAX_WORK = 64;  // projection time assumed for an rmax change
  localparam int RELOCK_SYMS = 2000;
  localparam longint MSE_START = (64'sd1 <<< 22) - 1;
  localparam int RMAX_LO = 'h200000;
  localparam int RMAX_HI = 'h3FFC00;

  // Registers the specification lets follow their events within 8 cycles
  localparam int LEN_STATUS = 0;
  localparam int LEN_EVENT = 1;
  localparam int LEN_CAUSE = 2;
  localparam int LEN_AGC_GAIN = 3;
  localparam int LEN_BLW_EST = 4;
  localparam int LEN_MSE = 5;
  localparam int LEN_SNR = 6;
  localparam int LEN_GOOD_MSE = 7;
  localparam int LEN_CNT = 8;
  localparam int LEN_NUM = 24;
  localparam int HIST = 64;
  localparam int LEN_LAG = 8;  // cycles a lenient register may lag its event

  typedef int bank_t[BANK_WORDS];

  typedef struct packed {
    bit in_reset;
    bit adc_strobe;
    bit [11:0] adc_sample;
    bit tx_strobe;
    bit [2:0] tx_symbol;
    bit apb_sel;
    bit apb_enable;
    bit apb_write;
    bit [11:0] apb_addr;
    bit [31:0] apb_wdata;
    bit [3:0] apb_strb;
  } pk_in_t;

  typedef struct packed {
    bit dec_strobe;
    bit [2:0] dec_symbol;
    bit [11:0] dec_soft;
    bit [11:0] dec_error;
    bit lock;
    bit alarm;
    bit restart;
    bit apb_ready;
    bit apb_done;  // completing access phase
    bit apb_err;
    bit [31:0] apb_rdata;
    bit [31:0] apb_exact;  // bits of the read compared exactly
    int apb_len_id;  // lenient register, or -1
    longint apb_dec_cyc;  // decode cycle of the completing access
  } pk_out_t;

  // NUMBER OPERATORS
  function automatic longint sat(longint x, int w);
    longint hi = (64'sd1 <<< (w - 1)) - 1;
    longint lo = -(64'sd1 <<< (w - 1));
    if (x > hi) return hi;
    if (x < lo) return lo;
    return x;
  endfunction

  function automatic longint usat(longint x, int w);
    longint hi = (64'sd1 <<< w) - 1;
    if (x > hi) return hi;
    if (x < 0) return 0;
    return x;
  endfunction

  function automatic longint rnd(longint x, int n);
    if (n == 0) return x;
    return (x + (64'sd1 <<< (n - 1))) >>> n;
  endfunction

  function automatic longint sext(longint x, int w);
    longint m = (64'sd1 <<< w) - 1;
    longint v = x & m;
    if (v >= (64'sd1 <<< (w - 1))) v = v - (64'sd1 <<< w);
    return v;
  endfunction

  function automatic longint labs(longint x);
    return (x < 0) ? -x : x;
  endfunction

  function automatic int level(int d);
    return 2 * d - 7;
  endfunction

  // SNR TABLE
  function automatic int snr_of(longint m);
    int log2f[16] = '{0, 22, 44, 63, 82, 100, 118, 134, 150, 165, 179, 193, 207, 220, 232, 244};
    int l;
    int f;
    longint l8;
    if (m == 0) return 32767;
    l = 0;
    for (int i = 0; i < 40; i++) if (m[i]) l = i;
    if (l >= 4) f = int'((m >> (l - 4)) & 15);
    else f = int'((m << (4 - l)) & 15);
    l8 = longint'(l - 16) * 256 + log2f[f];
    return int'(3385 - ((l8 * 771) >>> 8));
  endfunction

  // REGION TEST AND PROJECTION
  function automatic bit region_ok(int p1, int p2, int a1, int a2, int rmax, bit biquad);
    longint r = rmax;
    longint r2 = r * r;
    if (labs(p1) > r || labs(p2) > r) return 0;
    if (biquad) begin
      if (!(labs(a2) * (64'sd1 <<< 22) < r2)) return 0;
      if (!(labs(a1) * r < r2 + longint'(a2) * (64'sd1 <<< 22))) return 0;
    end
    return 1;
  endfunction

  function automatic longint inv_of(int rmax);
    return (64'sd1 <<< 44) / rmax;
  endfunction

  // Projects the poles of a set that failed and returns the retest
  function automatic bit project_poles(ref bank_t b, input int rmax, input bit biquad);
    longint r = rmax;
    longint r2 = r * r;
    longint inv = inv_of(rmax);
    longint p;
    longint a1;
    longint a2;
    for (int i = W_P1; i <= W_P2; i++) begin
      p = b[i];
      if (labs(p) > r) b[i] = int'((p < 0) ? -r : r);
    end
    if (biquad) begin
      a2 = b[W_A2];
      if (labs(a2) * (64'sd1 <<< 22) >= r2) begin
        longint mag = ((r2 + (64'sd1 <<< 22) - 1) >>> 22) - 1;
        a2 = (a2 < 0) ? -mag : mag;
      end
      a1 = b[W_A1];
      if (labs(a1) * r >= r2 + a2 * (64'sd1 <<< 22)) begin
        longint mag = r + ((a2 * inv) >>> 22) - 2;
        if (mag < 0) mag = 0;
        a1 = (a1 < 0) ? -mag : mag;
      end
      b[W_A1] = int'(a1);
      b[W_A2] = int'(a2);
    end
    return region_ok(b[W_P1], b[W_P2], b[W_A1], b[W_A2], rmax, biquad);
  endfunction

  // Projects the poles of a bank under rmax, then zeroes them when the set still fails
  function automatic void project_bank(ref bank_t b, input int rmax, input bit biquad);
    if (region_ok(b[W_P1], b[W_P2], b[W_A1], b[W_A2], rmax, biquad)) return;
    if (!project_poles(b, rmax, biquad)) begin
      b[W_P1] = 0;
      b[W_P2] = 0;
      b[W_A1] = 0;
      b[W_A2] = 0;
    end
  endfunction

  // ONE SCHEDULED SYMBOL
  class pk_ref_sym;
    int k;
    longint t_new;  // strobe of the newest sample
    longint t_bound;  // last window cycle
    longint t_dec;
    bit windowed;
    bank_t bank;
    bit [31:0] ffe_mask;
    bit [15:0] dfe_mask;
    longint t_base;  // strobe of the cursor basepoint

    bit [31:0] tail_cfg;
    longint tail_sum;  // T_k
    bit tail_sat;
    longint ts[3];  // tail states s[k]
    longint h[4];  // gradient factors h_1, h_2, h_a1, h_a2
    bit adapt_sat;
    bit upd_any;
    bit [BANK_WORDS-1:0] upd_mask;
    longint delta[BANK_WORDS];  // step of each updated word, in E units for the poles
  endclass

  class pk_ref_model;
    int biquad_enable;
    int ec_enable;
    int tr_enable;
    int verbose;
    longint cyc;

    // REGISTER FILE
    bit [31:0] cfg[int unsigned];
    bit [31:0] cfg_mask[int unsigned];
    bit [31:0] cfg_reset[int unsigned];
    bit [5:0] event_r;
    bit [7:0] cause;

    // A clear that meets a lenient bit set less than 8 cycles before it leaves that bit open,
    // because the design may still be showing the set when the write arrives
    longint ev_set_cyc[6];
    longint cause_set_cyc[8];
    bit [5:0] event_open;
    bit [7:0] cause_open;
    int unsigned cnt[16];
    bank_t bank_s;

    // BANKS AND REQUESTS
    bank_t bank_a;
    bank_t bank_p;
    bank_t bank_c;
    bank_t bank_g;
    bit c_valid;
    bit g_valid;
    int snap_cnt;
    bit snap_stop;
    bit commit_pend;
    longint commit_t;
    bit capture_pend;
    longint capture_t;
    bit rb_armed;
    // A resolved request stays pending for software through the cycle after its edge
    bit commit_fin;
    bit commit_ok;
    bit capture_fin;
    bit rb_fin;
    bit rmax_fin;
    longint rb_t;
    bit rb_req;
    bit rb_req_stage;
    bit rmax_pend;
    longint rmax_t;
    int rmax_new;
    int rmax_cur;
    bit [31:0] ffe_mask_dp;
    bit [15:0] dfe_mask_dp;

    // STROBE SUPERVISOR
    bit restart_q;
    bit grid_valid;
    longint next_grid;
    longint grid0;
    longint last_taken;
    bit wdog_exp;

    // DATAPATH
    longint samp_num;
    longint v_ring[64];
    int d_ring[32];
    int k_first;
    pk_ref_sym syms[$];
    longint blw_w;
    longint agc_p;
    longint agc_a;
    longint agc_in_use;  // gain applied to the latest sample, as AGC_GAIN reads it
    longint agc_samples;
    int cursor_k;

    // SEQUENCER AND MONITOR
    int seq_state;
    longint seq_count;
    longint state_entry;
    bit data_budget_on;
    bit [14:0] gen;
    int sync_seeded;
    int sync_ok;  // predictions made on the current seed
    int sync_fail;  // of them failed
    bit sync_inv;  // seed polarity inverted
    longint mse;
    longint good_mse;
    bit lock;
    bit armed;
    bit hold;
    int hold_cnt;
    bit relock_on;
    int relock_cnt;
    int rb_count;
    bit alarm_q;

    // PER-CYCLE STAGING
    bit [5:0] ev_set;
    bit [7:0] cause_set;
    int cnt_inc[16];
    bit wr_pend;
    int unsigned wr_addr;
    bit [31:0] wr_data;
    bit auto_rst_next;

    // APB SLAVE
    bit apb_decoded;  // set by a decode outside reset, cleared when the access completes
    bit apb_dec_err;
    bit apb_dec_write;
    bit apb_dec_ec;  // echo coefficient read, taken after the decode edge
    int unsigned apb_dec_addr;
    bit [31:0] apb_dec_wdata;
    bit [31:0] apb_dec_rdata;
    bit [31:0] apb_dec_exact;
    int apb_dec_len_id;
    longint apb_dec_cyc;

    // HISTORY OF LENIENT REGISTERS AND PORTS
    bit [31:0] hist_val[HIST][LEN_NUM];
    bit [31:0] hist_open[HIST][LEN_NUM];
    bit hist_lock[HIST];
    bit hist_alarm[HIST];
    bit hist_alarm_open[HIST];
    longint hist_cyc[HIST];

    // STATISTICS
    longint n_dec;

`include "pk_ref_adapt.svh"

    function new(int biquad, int ec = 0, int tr = 0);
      biquad_enable = biquad;
      ec_enable = ec;
      tr_enable = tr;
      verbose = 0;
      cyc = 0;
      adapt_init_stats();
      init_cfg();
      for (int i = 0; i < HIST; i++) hist_cyc[i] = -1;
      do_reset();
    endfunction

    // CONFIGURATION TABLE
    function void add_cfg(int unsigned a, bit [31:0] rst, bit [31:0] mask);
      cfg_reset[a] = rst;
      cfg_mask[a] = mask;
    endfunction

    function void init_cfg();
      add_cfg(R_CTRL, 32'h91, 32'hFF);
      add_cfg(R_ALARM_MASK, 32'hFF, 32'hFF);
      add_cfg(R_CURSOR, 0, 32'h1F);
      add_cfg(R_FFE_MASK, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
      add_cfg(R_DFE_MASK, 32'hFFFF, 32'hFFFF);
      add_cfg(R_TAIL_CFG, 0, 32'hFF07_FFFF);
      add_cfg(R_RMAX, RMAX_HI, 32'h3F_FFFF);
      add_cfg(R_AGC_TARGET, 32'h800, 32'hFFFF);
      add_cfg(R_AGC_GEAR, 32'h0040_01C8, 32'hFFFF_03FF);
      add_cfg(R_BLW_CFG, 32'h0C0A, 32'h1F1F);
      add_cfg(R_MSE_CFG, 6, 32'hF);
      add_cfg(R_THR_BLIND, 32'h40000, 32'hFF_FFFF);
      add_cfg(R_THR_HANDOVER, 32'h04000, 32'hFF_FFFF);
      add_cfg(R_THR_LOCK_ON, 32'h02000, 32'hFF_FFFF);
      add_cfg(R_THR_LOCK_OFF, 32'h04000, 32'hFF_FFFF);
      add_cfg(R_THR_ROLLBACK, 32'h08000, 32'hFF_FFFF);
      add_cfg(R_THR_SNAP, 32'h02000, 32'hFF_FFFF);
      add_cfg(R_SNAP_COUNT, 32'h400, 32'hFFFF);
      add_cfg(R_ROLLBACK_CFG, 4, 32'hFF);
      add_cfg(R_AGC_LEN, 32'h400, 32'hF_FFFF);
      add_cfg(R_TRAIN_CFG, 32'h0040_0400, 32'hFFFF_FFFF);
      add_cfg(R_BUDGET_AGC, 32'h2000, 32'hFF_FFFF);
      add_cfg(R_BUDGET_BLIND, 32'h10000, 32'hFF_FFFF);
      add_cfg(R_BUDGET_SYNC, 32'h4000, 32'hFF_FFFF);
      add_cfg(R_BUDGET_TRAIN, 32'h40000, 32'hFF_FFFF);
      add_cfg(R_BUDGET_DATA, 32'h10000, 32'hFF_FFFF);
      add_cfg(R_ADAPT_CFG, 0, 32'h00FF_FFFF);
      add_cfg(R_GEAR_FFE, 0, 32'hF_FFFF);
      add_cfg(R_GEAR_DFE, 0, 32'hF_FFFF);
      add_cfg(R_GEAR_GAIN, 0, 32'hF_FFFF);
      add_cfg(R_GEAR_POLE, 0, 32'hF_FFFF);
      add_cfg(R_GEAR_LEN, 0, 32'h3FFF_FFFF);
      add_cfg(R_FREEZE, 0, 32'h0FFF_0FFF);
      add_cfg(R_EC_CFG, 0, 32'hFFFF_FFFF);
      add_cfg(R_TR_CFG, 0, 32'hFFFF_FFFF);
      add_cfg(R_TR_GEAR, 0, 32'hFFF1_1F1F);
      add_cfg(R_TR_ANCHOR, 0, 32'hFFF1_1F1F);
      add_cfg(R_EC_ERR, 0, 32'h0000_FF07);
      add_cfg(R_EC_ERR_GEAR, 0, 32'hFFFF_FFF0);
    endfunction

    function bit [31:0] c(int unsigned a);
      return cfg[a];
    endfunction

    function bit ctrl_bit(int b);
      return cfg[R_CTRL][b];
    endfunction

    function int mse_shift();
      return int'(cfg[R_MSE_CFG][3:0]);
    endfunction

    // ADDRESS CLASSES
    function bit is_shadow(int unsigned a);
      return a >= R_SHADOW && a <= R_SHADOW + 4 * (BANK_WORDS - 1);
    endfunction

    function bit is_cnt(int unsigned a);
      return a >= R_CNT && a <= R_CNT + 4 * 15;
    endfunction

    function bit is_mapped(int unsigned a);
      if (a <= R_BUDGET_DATA) return 1;
      if (a >= R_ADAPT_CFG && a <= R_EC_ERR_GEAR) return 1;
      if (a >= R_MSE && a <= R_GOOD_MSE) return 1;
      if (is_cnt(a) || is_shadow(a)) return 1;
      if (ec_enable != 0 && is_ec_coef(a)) return 1;
      return 0;
    endfunction

    function bit is_read_only(int unsigned a);
      return a == R_BUILD || a == R_STATUS || a == R_BLW_EST || a == R_TR_STATUS ||
             a == R_MSE || a == R_SNR || a == R_GOOD_MSE;
    endfunction

    function bit shadow_dead(int i);
      return biquad_enable == 0 && (i == W_GB || i == W_A1 || i == W_A2);
    endfunction

    function int lenient_id(int unsigned a);
      case (a)
        R_STATUS: return LEN_STATUS;
        R_EVENT: return LEN_EVENT;
        R_ALARM_CAUSE: return LEN_CAUSE;
        R_AGC_GAIN: return LEN_AGC_GAIN;
        R_BLW_EST: return LEN_BLW_EST;
        R_MSE: return LEN_MSE;
        R_SNR: return LEN_SNR;
        R_GOOD_MSE: return LEN_GOOD_MSE;
        default: if (is_cnt(a)) return LEN_CNT + int'((a - R_CNT) >> 2);
      endcase
      return -1;
    endfunction

    // Bits compared in the access cycle, the rest against the history window
    function bit [31:0] exact_mask(int id);
      case (id)
        -1: return 32'hFFFF_FFFF;
        LEN_STATUS:
        return ~32'h1FFF | (32'd1 << ST_COMMIT_PEND) | (32'd1 << ST_CAPTURE_PEND) |
            (32'd1 << ST_ROLLBACK_PEND) | (32'd1 << ST_RESTART);
        LEN_EVENT: return ~32'h3F | 32'h0F;
        LEN_CAUSE: return ~32'hFF;
        LEN_AGC_GAIN, LEN_SNR: return ~32'hFFFF;
        LEN_BLW_EST, LEN_MSE, LEN_GOOD_MSE: return ~32'hFF_FFFF;
        default: return ~32'hFFFF;
      endcase
    endfunction

    // RESET AND RESTART
    function void do_reset();
      foreach (cfg_reset[a]) cfg[a] = cfg_reset[a];
      event_r = 0;
      cause = 0;
      event_open = 0;
      cause_open = 0;
      foreach (ev_set_cyc[i]) ev_set_cyc[i] = -1000;
      foreach (cause_set_cyc[i]) cause_set_cyc[i] = -1000;
      foreach (cnt[i]) cnt[i] = 0;
      foreach (bank_s[i]) begin
        bank_s[i] = 0;
        bank_a[i] = 0;
        bank_p[i] = 0;
        bank_c[i] = 0;
        bank_g[i] = 0;
      end
      commit_pend = 0;
      capture_pend = 0;
      commit_fin = 0;
      capture_fin = 0;
      rb_fin = 0;
      rmax_fin = 0;
      rmax_pend = 0;
      rmax_cur = RMAX_HI;
      ffe_mask_dp = cfg[R_FFE_MASK];
      dfe_mask_dp = cfg[R_DFE_MASK][15:0];
      tail_cfg_dp = cfg[R_TAIL_CFG];
      agc_a = 64'h100 << 8;
      agc_in_use = 64'h100;
      good_mse = MSE_START;
      alarm_q = 0;
      restart_q = 1;
      auto_rst_next = 0;
      wr_pend = 0;
      ec_reset();
      tr_reset();
      restart_clear();
    endfunction

    function void restart_clear();
      grid_valid = 0;
      wdog_exp = 0;
      samp_num = 0;
      syms.delete();
      k_first = 1 << 30;
      blw_w = 0;
      agc_p = 0;
      mse = MSE_START;
      seq_state = SEQ_IDLE;
      seq_count = 0;
      data_budget_on = 0;
      gen = 0;
      sync_seeded = 0;
      sync_ok = 0;
      sync_fail = 0;
      sync_inv = 0;
      lock = 0;
      hold = 0;
      hold_cnt = 0;
      armed = 0;
      relock_on = 0;
      relock_cnt = 0;
      rb_count = 0;
      c_valid = 0;
      g_valid = 0;
      snap_cnt = 0;
      snap_stop = 0;
      rb_armed = 0;
      rb_req = 0;
      rb_req_stage = 0;
      ec_restart();
      tr_restart();

      adapt_clear();
    endfunction

    function void restart_release();
      seq_state = SEQ_AGC;
      seq_count = 0;
      state_entry = cyc + 1;
      last_taken = cyc;
      grid_valid = 0;
      agc_samples = 0;
      cursor_k = int'(cfg[R_CURSOR][4:0]);
      k_first = (cursor_k <= 1) ? 0 : (cursor_k / 2);
      ec_release();
      tr_release();
    endfunction

    // SCHEDULE QUERIES FOR THE TESTS
    function int kmin();
      int kk = int'(cfg[R_CURSOR][4:0]);
      return (kk <= 1) ? 0 : (kk / 2);
    endfunction

    // Last window cycle of symbol k, assuming the grid keeps running
    function longint bound_of(int k);
      return grid0 + 16 * (2 * k + 1) + T_BOUND;
    endfunction

    function longint next_bound(longint at_or_after);
      int k;
      if (!grid_valid) return -1;
      k = k_first;
      if (bound_of(k) < at_or_after) k = int'((at_or_after - grid0 - T_BOUND - 16 + 31) / 32);
      if (k < k_first) k = k_first;
      while (bound_of(k) < at_or_after) k++;
      return bound_of(k);
    endfunction

    function bit in_restart();
      return restart_q;
    endfunction

    // REGISTER READ
    function bit [31:0] status_word();
      bit [31:0] s = 0;
      s[ST_LOCK] = lock;
      s[ST_ALARM] = alarm_q;
      s[ST_SEQ+:3] = 3'(seq_state);
      s[ST_COMMIT_PEND] = commit_pend;
      s[ST_CAPTURE_PEND] = capture_pend;
      s[ST_ROLLBACK_PEND] = rb_armed || rb_fin;
      s[ST_SNAP_VALID] = g_valid;
      s[ST_RMAX_PEND] = rmax_pend;
      s[ST_RESTART] = restart_q;
      s[ST_HOLD] = hold;
      s[ST_ARMED] = armed;
      return s;
    endfunction

    function bit [31:0] read_reg(int unsigned a);
      if (is_shadow(a)) return 32'(bank_s[(a-R_SHADOW)>>2]);
      if (is_cnt(a)) return cnt[(a-R_CNT)>>2];
      if (is_ec_coef(a)) return ec_read(a);
      case (a)
        R_BUILD:
        return 32'h0030_0001 | (32'(ec_enable) << 8) | (32'(tr_enable) << 9) |
            (32'(biquad_enable) << 10);
        R_CMD: return 0;
        R_STATUS: return status_word();
        R_EVENT: return 32'(event_r);
        R_ALARM_CAUSE: return 32'(cause);
        R_AGC_GAIN: return 32'(agc_in_use);
        R_BLW_EST: return 32'(blw_w) & 32'hFF_FFFF;
        R_TR_STATUS: return tr_status_word();
        R_MSE: return 32'(mse);
        R_SNR: return 32'(snr_of(mse)) & 32'hFFFF;
        R_GOOD_MSE: return 32'(good_mse);
        default: if (cfg.exists(a)) return cfg[a];
      endcase
      return 0;
    endfunction

    function void record_hist();
      int h = int'(cyc % HIST);
      hist_cyc[h] = cyc;
      for (int i = 0; i < LEN_NUM; i++) hist_open[h][i] = 0;
      hist_open[h][LEN_EVENT] = 32'(event_open);
      hist_open[h][LEN_CAUSE] = 32'(cause_open);
      hist_val[h][LEN_STATUS] = read_reg(R_STATUS);
      hist_val[h][LEN_EVENT] = read_reg(R_EVENT);
      hist_val[h][LEN_CAUSE] = read_reg(R_ALARM_CAUSE);
      hist_val[h][LEN_AGC_GAIN] = read_reg(R_AGC_GAIN);
      hist_val[h][LEN_BLW_EST] = read_reg(R_BLW_EST);
      hist_val[h][LEN_MSE] = read_reg(R_MSE);
      hist_val[h][LEN_SNR] = read_reg(R_SNR);
      hist_val[h][LEN_GOOD_MSE] = read_reg(R_GOOD_MSE);
      for (int i = 0; i < 16; i++) hist_val[h][LEN_CNT+i] = cnt[i];
      hist_lock[h] = lock;
      hist_alarm[h] = alarm_q;
      hist_alarm_open[h] = |(cause_open & cfg[R_ALARM_MASK][7:0]);
      if (hist_alarm_open[h]) hist_open[h][LEN_STATUS] = 32'd1 << ST_ALARM;
    endfunction

    // True when value v of register id was the model value in some cycle of [c0, c1]. Events of
    // two classes that the model counts in one cycle may reach a counter in different cycles,
    // so a counter may also read any value inside one upward step of the model.
    function bit hist_match(int id, bit [31:0] v, longint c0, longint c1);
      bit [31:0] lm = ~exact_mask(id);
      bit is_counter = id >= LEN_CNT && id < LEN_CNT + 16;
      for (longint t = c0; t <= c1; t++) begin
        int h = int'(t % HIST);
        int g = int'((t + 1) % HIST);
        bit [31:0] m;
        if (t < 0 || hist_cyc[h] != t) continue;
        m = lm & ~hist_open[h][id];
        if ((hist_val[h][id] & m) == (v & m)) return 1;
        if (is_counter && t < c1 && hist_cyc[g] == t + 1 && v > hist_val[h][id] &&
            v < hist_val[g][id])
          return 1;
      end
      return 0;
    endfunction

    function bit hist_port(bit is_alarm, bit v, longint c0, longint c1);
      for (longint t = c0; t <= c1; t++) begin
        int h = int'(t % HIST);
        if (t < 0 || hist_cyc[h] != t) continue;
        if ((is_alarm ? hist_alarm[h] : hist_lock[h]) == v) return 1;
        if (is_alarm && hist_alarm_open[h]) return 1;
      end
      return 0;
    endfunction

    // APB DECODE
    // Runs in the decode cycle before any state of the cycle changes, so a read returns every
    // register as it stands in that cycle and the refusal sees the requests pending in it.
    function void apb_decode(input pk_in_t in);
      int unsigned a = {20'd0, in.apb_addr & 12'hFFC};
      bit err = 0;
      apb_decoded = 1;
      apb_dec_cyc = cyc;
      apb_dec_write = in.apb_write;
      apb_dec_addr = a;
      apb_dec_wdata = in.apb_wdata;
      apb_dec_rdata = 0;
      apb_dec_ec = 0;
      apb_dec_len_id = -1;
      apb_dec_exact = 32'hFFFF_FFFF;
      if (!is_mapped(a)) err = 1;
      else if (!in.apb_write) begin
        if (is_shadow(a) && capture_pend) err = 1;
        else if (is_ec_coef(a)) apb_dec_ec = 1;
        else begin
          apb_dec_rdata = read_reg(a);
          apb_dec_len_id = lenient_id(a);
          apb_dec_exact = exact_mask(apb_dec_len_id);
          // the cycle in which a tail saturation arms its rollback is not fixed
          if (a == R_STATUS && rb_tail_k >= 0) apb_dec_exact[ST_ROLLBACK_PEND] = 0;
        end
      end else begin
        bit [31:0] d = in.apb_wdata;
        if (in.apb_strb != 4'hF || is_read_only(a)) err = 1;
        else if (a == R_CMD) begin
          if (d != 1 && d != 2 && d != 4) err = 1;
          else if (d[CMD_COMMIT] && (commit_pend || capture_pend || rmax_pend)) err = 1;
          else if (d[CMD_CAPTURE] && (commit_pend || capture_pend)) err = 1;
          else if (d[CMD_ROLLBACK] && !g_valid) err = 1;
        end else if (a == R_CURSOR) begin
          if (!cfg[R_CTRL][CTRL_RESTART]) err = 1;
        end else if (a == R_MSE_CFG) begin
          if (d[3:0] < 4 || d[3:0] > 8) err = 1;
        end else if (a == R_RMAX) begin
          if (d < RMAX_LO || d > RMAX_HI || commit_pend || rmax_pend) err = 1;
        end else if (is_shadow(a)) begin
          if (commit_pend || capture_pend) err = 1;
        end else if (is_ec_coef(a)) begin
          if (!ec_write_ok(a, d)) err = 1;
        end
      end
      apb_dec_err = err;
    endfunction

    // APB ACCESS PHASE
    // An echo coefficient read is answered with the word as it stands after the decode edge,
    // which is the word of the access cycle.
    function void apb_complete(inout pk_out_t o);
      apb_decoded = 0;
      o.apb_done = 1;
      o.apb_err = apb_dec_err;
      o.apb_dec_cyc = apb_dec_cyc;
      o.apb_len_id = apb_dec_len_id;
      o.apb_exact = apb_dec_exact;
      o.apb_rdata = 0;
      if (apb_dec_err) return;
      if (apb_dec_write) begin
        wr_pend = 1;
        wr_addr = apb_dec_addr;
        wr_data = apb_dec_wdata;
      end else if (apb_dec_ec) o.apb_rdata = ec_read(apb_dec_addr);
      else o.apb_rdata = apb_dec_rdata;
    endfunction

    function void apply_write();
      int unsigned a = wr_addr;
      bit [31:0] d = wr_data;
      wr_pend = 0;
      if (is_shadow(a)) begin
        int i = int'((a - R_SHADOW) >> 2);
        if (!shadow_dead(i)) bank_s[i] = int'(sext(longint'(d[23:0]), 24));
        return;
      end
      if (is_cnt(a)) begin
        cnt[(a-R_CNT)>>2] = 0;
        return;
      end
      if (is_ec_coef(a)) begin
        ec_write(a, d);
        return;
      end
      case (a)
        R_CMD: begin
          if (d[CMD_COMMIT]) begin
            commit_pend = 1;
            commit_t = cyc;
          end
          if (d[CMD_CAPTURE]) begin
            capture_pend = 1;
            capture_t = cyc;
          end
          // a restart between decode and access has dropped the snapshot, so nothing is armed
          if (d[CMD_ROLLBACK] && !rb_armed && g_valid) begin
            rb_armed = 1;
            rb_t = cyc;
          end
        end
        R_EVENT: begin
          bit [5:0] lenient = ~exact_mask(LEN_EVENT);
          for (int i = 0; i < 6; i++) begin
            if (!d[i]) continue;
            event_open[i] = lenient[i] && (cyc - ev_set_cyc[i] <= LEN_LAG);
            if (verbose > 1 && event_open[i])
              $display("[model] cyc %0d EVENT bit %0d cleared %0d cycles after its set", cyc, i,
                       cyc - ev_set_cyc[i]);
          end
          event_r &= ~d[5:0];
        end
        R_ALARM_CAUSE: begin
          for (int i = 0; i < 8; i++) if (d[i]) cause_open[i] = (cyc - cause_set_cyc[i] <= LEN_LAG);
          cause &= ~d[7:0];
        end
        R_AGC_GAIN: begin
          agc_a = longint'(d[15:0]) << 8;
          agc_in_use = longint'(d[15:0]);
        end
        R_RMAX: begin
          cfg[R_RMAX] = d & cfg_mask[R_RMAX];
          rmax_pend = 1;
          rmax_t = cyc;
          rmax_new = int'(d[21:0]);
        end
        default: if (cfg.exists(a)) cfg[a] = d & cfg_mask[a];
      endcase
    endfunction

    // SAMPLE PATH
    function bit agc_frozen();
      if (ctrl_bit(CTRL_AGC_FREEZE)) return 1;
      if (seq_state == SEQ_IDLE || seq_state == SEQ_FAIL) return 1;
      if (seq_state == SEQ_DATA && !ctrl_bit(CTRL_AGC_TRACK)) return 1;
      return 0;
    endfunction

    function void process_sample(longint x);
      longint r = (ec_enable != 0) ? ec_residual(x) : x * 8;
      longint g = agc_a >> 8;
      longint a = rnd(r * g, 12);
      longint ur = a - rnd(blw_w, 8);
      longint u = sat(ur, 16);
      bit satf = (u != ur);
      longint n = samp_num;
      agc_in_use = g;
      agc_p = agc_p + (((labs(u) << 8) - agc_p) >>> 6);
      if (!agc_frozen()) begin
        longint len0 = longint'(cfg[R_AGC_GEAR][31:16]) * 16;
        int sh = (agc_samples < len0) ? int'(cfg[R_AGC_GEAR][4:0]) : int'(cfg[R_AGC_GEAR][9:5]);
        longint an = agc_a + ((longint'(cfg[R_AGC_TARGET][15:0]) * 256 - agc_p) >>> sh);
        agc_a = usat(an, 24);
        if (agc_a != an) satf = 1;
      end
      agc_samples++;
      if (satf) begin
        cnt_inc[CNT_SAT_LC]++;
        ev_set[EV_SAT] = 1;
      end
      samp_num++;
      if (tr_enable != 0) begin
        tr_sample(u);
        return;
      end
      v_ring[n%64] = u;
      if (n[0] && n - cursor_k >= 0) begin
        pk_ref_sym s = new();
        s.k = int'((n - 1) / 2);
        s.t_new = cyc;
        s.t_bound = cyc + T_BOUND;
        s.t_dec = cyc + LAT;
        s.t_base = cyc - 16 * cursor_k;
        s.windowed = 0;
        syms.push_back(s);
      end
    endfunction

    // Grid, missing samples and watchdog, with the sample itself processed after the decisions
    function void supervise(input bit stb, input bit [11:0] smp, output bit take, output longint x);
      take = 0;
      x = 0;
      adc_missing = 0;
      if (!grid_valid) begin
        if (stb) begin
          grid_valid = 1;
          grid0 = cyc;
          next_grid = cyc + 16;
          take = 1;
          x = sext(longint'(smp), 12);
          last_taken = cyc;
          wdog_exp = 0;
        end
      end else if (cyc == next_grid) begin
        next_grid += 16;
        take = 1;
        if (stb) begin
          x = sext(longint'(smp), 12);
          last_taken = cyc;
          wdog_exp = 0;
        end else begin
          cnt_inc[CNT_ADC_MISSING]++;
          cause_set[AL_ADC_STROBE] = 1;
          adc_missing = 1;
          if (verbose > 0) $display("[model] cyc %0d missing sample %0d", cyc, samp_num);
        end
      end else if (stb) begin
        cnt_inc[CNT_ADC_SPACING]++;
        cause_set[AL_ADC_STROBE] = 1;
        if (verbose > 0) $display("[model] cyc %0d strobe off the grid", cyc);
      end
      if (!wdog_exp && cyc >= last_taken + ADC_WDOG + 1) begin
        wdog_exp = 1;
        cause_set[AL_ADC_WDOG] = 1;
        lock = 0;
        if (verbose > 0) $display("[model] cyc %0d ADC watchdog", cyc);
      end
    endfunction

    // SYMBOL PATH
    function longint vget(longint n);
      if (n < 0) return 0;
      return v_ring[n%64];
    endfunction

    function int dget(int k);
      if (k < k_first) return 0;
      return d_ring[k%32];
    endfunction

    function void decide(pk_ref_sym s, inout pk_out_t o);
      longint sum = 0;
      longint y;
      longint qs = 0;
      longint q;
      longint b1t;
      longint zr;
      longint z;
      longint er;
      longint e;
      longint soft_v;
      longint err;
      longint prev_mse = mse;
      longint ep;
      bit sat_dfe = 0;
      int d8;
      int d2;
      int mode;
      int dsym;
      int dlev;
      int rlev;
      int st = seq_state;
      bit pbit = 0;
      bit held;
      int m = mse_shift();

      // FFE
      for (int j = 0; j < 32; j++) begin
        if (s.ffe_mask[j]) sum += (vget(2 * s.k + 1 - j) * longint'(s.bank[j] >>> 6)) >>> 9;
      end
      y = sat(sum, 24);
      if (y != sum) begin
        cnt_inc[CNT_SAT_FFE]++;
        ev_set[EV_SAT] = 1;
      end

      // DFE AND SLICER
      for (int j = 2; j <= 16; j++) begin
        if (s.dfe_mask[j-1]) qs += 2 * longint'(s.bank[W_DFE+j-1] >>> 6) * dget(s.k - j);
      end
      qs += s.tail_sum;
      q = sat(qs, 24);
      if (q != qs) sat_dfe = 1;
      b1t = s.dfe_mask[0] ? 2 * longint'(s.bank[W_DFE] >>> 6) * dget(s.k - 1) : 0;
      zr = y - q - b1t;
      z = sat(zr, 24);
      if (z != zr) sat_dfe = 1;
      d8 = int'((z + 8 * 65536) >>> 17);
      if (d8 < 0) d8 = 0;
      if (d8 > 7) d8 = 7;
      d2 = (z >= 0) ? 6 : 1;

      // REFERENCE
      mode = (st == SEQ_TRAIN) ? MODE_TRAIN : (st == SEQ_DATA) ? MODE_DATA : MODE_BLIND;
      case (mode)
        MODE_TRAIN: begin
          pbit = gen[13] ^ gen[14];
          dsym = d2;
          dlev = pbit ? 5 : -5;
          rlev = dlev;
        end
        MODE_DATA: begin
          dsym = d8;
          dlev = level(d8);
          rlev = dlev;
        end
        default: begin
          dsym = d2;
          dlev = level(d2);
          rlev = dlev;
        end
      endcase
      er = z - longint'(rlev) * 65536;
      e = sat(er, 24);
      if (e != er) sat_dfe = 1;
      if (sat_dfe) begin
        cnt_inc[CNT_SAT_DFE]++;
        ev_set[EV_SAT] = 1;
      end
      soft_v = sat(rnd(z, 8), 12);
      err = sat(rnd(e, 8), 12);
      d_ring[s.k%32] = dlev;
      if (tr_enable != 0) tr_decision(s, z, dlev, st);
      if (ec_enable != 0) ec_decision(s, err, st);

      adapt_symbol(s, err, st);

      o.dec_strobe = 1;
      o.dec_symbol = 3'(dsym);
      o.dec_soft = 12'(soft_v);
      o.dec_error = 12'(err);
      n_dec++;
      if (verbose > 1)
        $display("[model] cyc %0d k %0d mode %0d st %0d y %0d z %0d sym %0d soft %0d err %0d mse %0d",
                 cyc, s.k, mode, st, y, z, dsym, soft_v, err, mse);

      // BASELINE WANDER
      if (ctrl_bit(CTRL_BLW_EN)) begin
        int mu = int'(cfg[R_BLW_CFG][4:0]);
        int lk = int'(cfg[R_BLW_CFG][12:8]);
        longint wn = blw_w + ((e * 4) >>> mu) - ((lk != 0) ? (blw_w >>> lk) : 0);
        blw_w = sat(wn, 24);
        if (blw_w != wn) begin
          cnt_inc[CNT_SAT_LC]++;
          ev_set[EV_SAT] = 1;
        end
      end

      // MSE AND SNR
      ep = sext(err, 12);
      mse = mse + ((ep * ep - mse) >>> m);

      // SEQUENCER
      seq_count++;
      case (st)
        SEQ_AGC: if (seq_count >= longint'(cfg[R_AGC_LEN][19:0])) enter_state(SEQ_BLIND);
        SEQ_BLIND:
        if (seq_count >= (64'sd4 <<< m) && mse < longint'(cfg[R_THR_BLIND][23:0]))
          enter_state(SEQ_SYNC);
        SEQ_SYNC: begin
          bit x = (d2 == 6) ^ sync_inv;
          int verify = int'(cfg[R_TRAIN_CFG][23:16]);
          int tolerate = int'(cfg[R_TRAIN_CFG][31:24]);
          bit drop = 0;
          if (sync_seeded < 15) begin
            gen = {gen[13:0], x};
            sync_seeded++;
            if (sync_seeded == 15) begin
              if (gen == 0) drop = 1;
              else if (verify == 0) enter_state(SEQ_TRAIN);
            end
          end else begin
            // after the seed the generator runs on its own
            bit nb = gen[13] ^ gen[14];
            gen = {gen[13:0], nb};
            sync_ok++;
            if (nb != x) sync_fail++;
            if (sync_fail > tolerate) drop = 1;
            else if (sync_ok >= verify) enter_state(SEQ_TRAIN);
          end
          if (drop) begin
            if (verbose > 0)
              $display("[model] cyc %0d seed dropped after %0d predictions, %0d failed", cyc,
                       sync_ok, sync_fail);
            sync_seeded = 0;
            sync_ok = 0;
            sync_fail = 0;
            sync_inv = !sync_inv;
            n_seed_drops++;
          end
        end
        SEQ_TRAIN: begin
          gen = {gen[13:0], pbit};
          if (seq_count >= longint'(cfg[R_TRAIN_CFG][15:0]) &&
              mse < longint'(cfg[R_THR_HANDOVER][23:0]))
            enter_state(SEQ_DATA);
        end
        default: ;
      endcase

      // LOCK AND HOLD
      held = hold;
      if (hold) begin
        hold_cnt++;
        if (hold_cnt >= (4 << m)) hold = 0;
      end
      if (st == SEQ_DATA && !held && !wdog_exp && !tx_wdog_exp) begin
        if (!lock && mse < longint'(cfg[R_THR_LOCK_ON][23:0])) begin
          lock = 1;
          armed = 1;
          rb_count = 0;
          snap_stop = 0;
          relock_on = 0;
          data_budget_on = 0;
        end else if (lock && mse > longint'(cfg[R_THR_LOCK_OFF][23:0])) begin
          lock = 0;
        end
      end
      if (relock_on) begin
        relock_cnt++;
        if (lock) relock_on = 0;
        else if (relock_cnt >= RELOCK_SYMS) begin
          cause_set[AL_RELOCK] = 1;
          relock_on = 0;
        end
      end

      // MSE ROLLBACK CAUSE
      if (armed && !held) begin
        longint thr = longint'(cfg[R_THR_ROLLBACK][23:0]);
        if (prev_mse <= thr && mse > thr) rb_req = 1;
      end

      // SNAPSHOT COUNT
      if (snap_running() && c_valid) begin
        if (mse < longint'(cfg[R_THR_SNAP][23:0])) snap_cnt++;
        else c_valid = 0;
      end
    endfunction

    function void enter_state(int st);
      seq_state = st;
      seq_count = 0;
      state_entry = cyc + 1;
      if (st == SEQ_DATA) data_budget_on = 1;
      if (st == SEQ_SYNC) begin
        sync_seeded = 0;
        sync_ok = 0;
        sync_fail = 0;
        sync_inv = 0;
      end
    endfunction

    function bit snap_running();
      return ctrl_bit(CTRL_SNAP_EN) && seq_state == SEQ_DATA && !snap_stop && !rb_armed;
    endfunction

    // BANK EVENTS
    function void resolve_commit();
      commit_fin = 1;
      commit_ok = region_ok(
          bank_s[W_P1], bank_s[W_P2], bank_s[W_A1], bank_s[W_A2], rmax_cur, biquad_enable != 0
      );
      if (commit_ok) begin
        bank_a = bank_s;
        bank_p = bank_s;
        commit_landed = 1;
      end
    endfunction

    function void resolve_capture();
      capture_fin = 1;
      bank_s = bank_a;
    endfunction

    // Outcome of requests resolved at the edge before this cycle
    function void finish_requests();
      if (commit_fin) begin
        commit_fin = 0;
        commit_pend = 0;
        if (commit_ok) ev_set[EV_COMMIT_DONE] = 1;
        else begin
          ev_set[EV_COMMIT_REFUSED] = 1;
          cnt_inc[CNT_COMMIT_REFUSED]++;
        end
      end
      if (capture_fin) begin
        capture_fin = 0;
        capture_pend = 0;
        ev_set[EV_CAPTURE_DONE] = 1;
      end
      if (rb_fin) begin
        rb_fin = 0;
        ev_set[EV_ROLLBACK_DONE] = 1;
      end
      if (rmax_fin) begin
        rmax_fin = 0;
        rmax_pend = 0;
        ev_set[EV_RMAX_DONE] = 1;
      end
    endfunction

    function void apply_rmax();
      bit bq = biquad_enable != 0;
      rmax_fin = 1;
      rmax_landed = 1;
      rmax_cur = rmax_new;
      project_bank(bank_a, rmax_cur, bq);
      project_bank(bank_p, rmax_cur, bq);
      if (c_valid) project_bank(bank_c, rmax_cur, bq);
      if (g_valid) project_bank(bank_g, rmax_cur, bq);
    endfunction

    function void land_rollback();
      int lim = int'(cfg[R_ROLLBACK_CFG][7:0]);
      rb_armed = 0;
      rb_fin = 1;
      bank_a = bank_g;
      bank_p = bank_g;
      c_valid = 0;
      snap_stop = 1;
      cause_set[AL_ROLLBACK] = 1;
      cnt_inc[CNT_ROLLBACK]++;
      mse = good_mse;
      lock = 0;
      armed = 0;
      hold = 1;
      hold_cnt = 0;
      relock_on = 1;
      relock_cnt = 0;
      rb_count++;
      if (lim != 0 && rb_count >= lim) cause_set[AL_ROLLBACK_LIMIT] = 1;
      adapt_rollback();
    endfunction

    function void boundary(pk_ref_sym s);
      bank_t a_pre = bank_a;
      bit rb_landed = 0;
      int m = mse_shift();
      s.bank = bank_a;
      s.ffe_mask = ffe_mask_dp;
      s.dfe_mask = dfe_mask_dp;
      s.tail_cfg = tail_cfg_dp;
      s.windowed = 1;
      ffe_mask_dp = cfg[R_FFE_MASK];
      dfe_mask_dp = cfg[R_DFE_MASK][15:0];
      tail_cfg_dp = cfg[R_TAIL_CFG];
      tail_symbol(s);
      bound_begin(s.k);
      if (rmax_pend && !rmax_fin && cyc >= rmax_t + RMAX_WORK) apply_rmax();
      if (rb_armed && cyc >= rb_t + 1) begin
        land_rollback();
        rb_landed = 1;
      end
      if (commit_pend && !commit_fin && cyc >= commit_t + 8) begin
        if (rb_landed) n_commit_behind_rb++;
        else begin
          resolve_commit();
          last_commit_k = s.k;
        end
      end
      if (capture_pend && !capture_fin && cyc >= capture_t + 1) resolve_capture();
      resolve_proposal();
      if (snap_running()) begin
        int need = int'(cfg[R_SNAP_COUNT][15:0]);
        if (need < (4 << m)) need = 4 << m;
        if (c_valid && snap_cnt >= need) begin
          bank_g = bank_c;
          g_valid = 1;
          good_mse = mse;
          c_valid = 0;
        end else if (!c_valid && mse < longint'(cfg[R_THR_SNAP][23:0])) begin
          bank_c = a_pre;
          c_valid = 1;
          snap_cnt = 0;
        end
      end
      bound_end();
      if (verbose > 0 && (rb_landed || ev_set[3:0] != 0 || commit_pend || capture_pend))
        $display("[model] cyc %0d boundary of k %0d events %b", cyc, s.k, ev_set);
    endfunction

    // BUDGETS
    function void budget();
      longint b;
      longint ticks;
      case (seq_state)
        SEQ_AGC: b = cfg[R_BUDGET_AGC][23:0];
        SEQ_BLIND: b = cfg[R_BUDGET_BLIND][23:0];
        SEQ_SYNC: b = cfg[R_BUDGET_SYNC][23:0];
        SEQ_TRAIN: b = cfg[R_BUDGET_TRAIN][23:0];
        SEQ_DATA: b = data_budget_on ? longint'(cfg[R_BUDGET_DATA][23:0]) : 0;
        default: b = 0;
      endcase
      if (b == 0 || cyc < state_entry) return;
      ticks = (cyc - state_entry + 1) / 32;
      if (ticks >= b) begin
        if (verbose > 0) $display("[model] cyc %0d budget of state %0d ran out", cyc, seq_state);
        cause_set[AL_SEQ_TIMEOUT] = 1;
        if (ctrl_bit(CTRL_AUTO_RESTART)) auto_rst_next = 1;
        else enter_state(SEQ_FAIL);
      end
    endfunction

    // ONE CLOCK CYCLE
    function void step(input longint c, input pk_in_t in, output pk_out_t o);
      bit restart_now;
      bit restart_next;
      bit alarm_next;
      bit take;
      longint x;
      cyc = c;
      o = '0;
      o.apb_len_id = -1;
      o.apb_exact = 32'hFFFF_FFFF;
      if (in.in_reset) begin
        do_reset();
        apb_decoded = 0;
        record_hist();
        return;
      end
      record_hist();
      o.lock = lock;
      o.alarm = alarm_q;
      restart_now = restart_q;
      o.restart = restart_now;
      if (ec_enable != 0 && !restart_now) ec_filter_levels();
      ev_set = 0;
      cause_set = 0;
      foreach (cnt_inc[i]) cnt_inc[i] = 0;
      auto_rst_next = 0;
      rb_req_stage = 0;
      o.apb_ready = 1;
      if (in.apb_sel && in.apb_enable && apb_decoded) apb_complete(o);
      else if (in.apb_sel) begin
        // an access phase that finds no decode waits one cycle and is decoded in it
        o.apb_ready = !in.apb_enable;
        apb_decode(in);
      end
      finish_requests();

      if (!restart_now) begin
        // A strobe taken in a decision cycle ends a watchdog expiry before that decision is
        // judged for lock, and the sample of that cycle sees the decision's BLW update.
        supervise(in.adc_strobe, in.adc_sample, take, x);
        if (ec_enable != 0) tx_supervise(in.tx_strobe, in.tx_symbol);
        if (rb_req) begin
          rb_req = 0;
          rb_req_stage = 1;
        end
        while (syms.size() > 0 && syms[0].t_dec <= cyc) begin
          pk_ref_sym s = syms.pop_front();
          if (s.t_dec == cyc && s.windowed) decide(s, o);
        end
        if (take) process_sample(x);
        if (tr_enable != 0) tr_cycle();
        foreach (syms[i]) if (syms[i].t_bound == cyc) boundary(syms[i]);
        tail_count();
        adapt_sat_count();
        budget();
      end else begin
        if (commit_pend && !commit_fin && cyc >= commit_t + 8) resolve_commit();
        if (capture_pend && !capture_fin && cyc >= capture_t + 1) resolve_capture();
        if (rmax_pend && !rmax_fin && cyc >= rmax_t + RMAX_WORK) apply_rmax();
      end
      if (ec_enable != 0) ec_cycle(restart_now);

      alarm_next = |(cause & cfg[R_ALARM_MASK][7:0]);
      if (wr_pend) apply_write();
      for (int i = 0; i < 6; i++) begin
        if (!ev_set[i]) continue;
        ev_set_cyc[i] = cyc;
        event_open[i] = 0;
        if (verbose > 1 && i == EV_SAT) $display("[model] cyc %0d EVENT.SAT set", cyc);
      end
      for (int i = 0; i < 8; i++) begin
        if (!cause_set[i]) continue;
        cause_set_cyc[i] = cyc;
        cause_open[i] = 0;
      end
      event_r |= ev_set;
      cause |= cause_set;
      foreach (cnt_inc[i]) begin
        longint nv = longint'(cnt[i]) + cnt_inc[i];
        cnt[i] = (nv > 'hFFFF) ? 'hFFFF : int'(nv);
      end
      if (rb_req_stage && g_valid && !rb_armed) begin
        rb_armed = 1;
        rb_t = cyc;
      end
      alarm_q = alarm_next;

      // restart transitions at the end of this cycle
      restart_next = cfg[R_CTRL][CTRL_RESTART] || auto_rst_next;
      if (restart_next) begin
        restart_clear();
        if (restart_now || auto_rst_next) begin
          ffe_mask_dp = cfg[R_FFE_MASK];
          dfe_mask_dp = cfg[R_DFE_MASK][15:0];
          tail_cfg_dp = cfg[R_TAIL_CFG];
        end
      end else if (restart_now) begin
        ffe_mask_dp = cfg[R_FFE_MASK];
        dfe_mask_dp = cfg[R_DFE_MASK][15:0];
        tail_cfg_dp = cfg[R_TAIL_CFG];
        restart_release();
      end
      restart_q = restart_next;
    endfunction

    // ECHO CANCELLER AND TIMING RECOVERY
`include "pk_ref_ec.svh"
`include "pk_ref_tr.svh"

  endclass

endpackage
