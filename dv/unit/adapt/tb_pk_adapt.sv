// Unit testbench of pk_adapt and the FFE read port against a per-symbol model of the adaptation rules.

// The reference arithmetic mixes 32-bit and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_pk_adapt #(
    parameter int TR_ENABLE = 0,
    parameter int BIQUAD_ENABLE = 1
);

  import "DPI-C" function void tb_adapt_exit(input int code);

  `include "pk_defs.vh"
  `include "pk_regmap.vh"

  localparam int WORDS = PK_BANK_WORDS;
  localparam int LANES = 6;
  localparam int MAXK = 4096;  // symbols per segment
  localparam int MAXN = 2 * MAXK + 8;
  localparam longint CYCLE_LIMIT = 4_000_000;
  localparam int MAX_PRINT = 30;
  localparam int N_PHASES = 11;
  localparam int PRE_TO_BND = PK_WIN_LEN - 1;
  localparam int PRE_TO_FIN = PK_T_PRE;
  localparam int PRE_TO_DEC = PK_T_PRE + PK_T_FFE + PK_T_DFE;
  localparam int PROP_FIRST = 10;
  localparam int PROP_LAST = 16;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n;
  logic dp_restart;
  logic tr_ip_valid;
  logic [PK_SMP_W-1:0] tr_ip_value;
  logic [PK_NUM_W-1:0] tr_ip_num;
  logic tr_sym_pre;
  logic tr_sym_fin;
  logic [PK_NUM_W-1:0] tr_sym_num;
  logic [PK_FFE_TAPS-1:0] mon_ffe_mask;
  logic [PK_DFE_TAPS-1:0] mon_dfe_mask;
  logic [31:0] mon_tail_cfg;
  logic [PK_BANK_W-1:0] mon_bank_a;
  logic [PK_FFE_TAPS*PK_FFE_CW-1:0] ffe_coef;
  wire ffe_valid;
  wire [PK_LOOP_W-1:0] ffe_y;
  wire [PK_NUM_W-1:0] ffe_num;
  wire ffe_sat_evt;
  wire [4*PK_NUM_W-1:0] adapt_ffe_rd_num;
  wire [4*PK_SMP_W-1:0] ffe_adapt_rd_data;
  logic [PK_SEQ_W-1:0] seq_state;
  logic dec_strobe;
  logic [PK_ERR_W-1:0] dec_error;
  logic [PK_LEV_W-1:0] dfe_fb_level;
  logic dfe_tail_valid;
  logic [3*PK_STATE_W-1:0] dfe_tail_state;
  logic [2:0] dfe_tail_clear;
  logic mon_bnd;
  logic mon_rb_land;
  logic mon_prop_take;
  logic mon_a_reload;
  logic cfg_adapt_en;
  logic [31:0] cfg_adapt;
  logic [19:0] cfg_gear_ffe;
  logic [19:0] cfg_gear_dfe;
  logic [19:0] cfg_gear_gain;
  logic [19:0] cfg_gear_pole;
  logic [29:0] cfg_gear_len;
  logic [31:0] cfg_freeze;
  logic [4:0] cfg_cursor;
  logic       cfg_tr_free;
  wire [LANES-1:0] adapt_wr_en;
  wire [LANES*PK_BANK_AW-1:0] adapt_wr_idx;
  wire [LANES*PK_WORD_W-1:0] adapt_wr_data;
  wire adapt_prop;
  wire adapt_sat_evt;

  always #1.5 clk = ~clk;

  genvar tap;
  generate
    for (tap = 0; tap < PK_FFE_TAPS; tap++) begin : g_coef
      assign ffe_coef[tap*PK_FFE_CW+:PK_FFE_CW] = mon_bank_a[tap*PK_WORD_W+6+:PK_FFE_CW];
    end
  endgenerate

  pk_ffe u_ffe (
      .clk              (clk),
      .rst_n            (rst_n),
      .dp_restart       (dp_restart),
      .tr_ip_valid      (tr_ip_valid),
      .tr_ip_value      (tr_ip_value),
      .tr_ip_num        (tr_ip_num),
      .tr_sym_pre       (tr_sym_pre),
      .tr_sym_fin       (tr_sym_fin),
      .tr_sym_num       (tr_sym_num),
      .cfg_mask         (mon_ffe_mask),
      .bank_coef        (ffe_coef),
      .ffe_valid        (ffe_valid),
      .ffe_y            (ffe_y),
      .ffe_num          (ffe_num),
      .ffe_sat_evt      (ffe_sat_evt),
      .adapt_ffe_rd_num (adapt_ffe_rd_num),
      .ffe_adapt_rd_data(ffe_adapt_rd_data)
  );

  pk_adapt #(
      .TR_ENABLE    (TR_ENABLE),
      .BIQUAD_ENABLE(BIQUAD_ENABLE)
  ) u_adapt (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .cfg_adapt_en     (cfg_adapt_en),
      .cfg_adapt        (cfg_adapt),
      .cfg_gear_ffe     (cfg_gear_ffe),
      .cfg_gear_dfe     (cfg_gear_dfe),
      .cfg_gear_gain    (cfg_gear_gain),
      .cfg_gear_pole    (cfg_gear_pole),
      .cfg_gear_len     (cfg_gear_len),
      .cfg_freeze       (cfg_freeze),
      .cfg_cursor       (cfg_cursor),
      .cfg_tr_free      (cfg_tr_free),
      .adapt_ffe_rd_num (adapt_ffe_rd_num),
      .ffe_adapt_rd_data(ffe_adapt_rd_data),
      .adapt_wr_en      (adapt_wr_en),
      .adapt_wr_idx     (adapt_wr_idx),
      .adapt_wr_data    (adapt_wr_data),
      .adapt_prop       (adapt_prop),
      .adapt_sat_evt    (adapt_sat_evt)
  );

  // RANDOM NUMBERS
  // xorshift64*, so the run does not depend on the simulator's generator.
  longint unsigned rng_state = 64'h2545_f491_4f6c_dd1d;

  function automatic longint unsigned rng();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return rng_state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function automatic int urange(int lo, int hi);
    return lo + int'(rng() % longint'(hi - lo + 1));
  endfunction

  function automatic bit chance(int permille);
    return urange(0, 999) < permille;
  endfunction

  // Uniform signed value of the given width
  function automatic longint sbits(int bits);
    longint value;
    value = longint'(rng() >> (64 - bits));
    if (value >= (longint'(1) <<< (bits - 1))) value -= longint'(1) <<< bits;
    return value;
  endfunction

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
    if (shift == 0) return value;
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint sx(longint value, int width);
    longint masked;
    masked = value & ((longint'(1) <<< width) - 1);
    if (masked >= (longint'(1) <<< (width - 1))) masked -= longint'(1) <<< width;
    return masked;
  endfunction

  function automatic bit is_biquad_word(int word);
    return word == PK_BK_GAIN + 2 || word == PK_BK_A1 || word == PK_BK_A2;
  endfunction

  // BANKS AND CONFIGURATION IN FORCE
  longint bank_a[WORDS];  // signed word values
  longint bank_p[WORDS];
  longint bank_g[WORDS];
  longint next_a[WORDS];
  bit bnd_now;
  logic [PK_FFE_TAPS-1:0] next_ffe_mask;
  logic [PK_DFE_TAPS-1:0] next_dfe_mask;
  logic [31:0] next_tail_cfg;

  // PHASE SETTINGS
  string ph_name;
  int ph_syms;
  int ph_p16;  // permille of 16-cycle spacing
  int ph_p48;
  int ph_state_mode;  // 0: DATA, 1: start-up runs, 2: random
  int ph_e_bits;
  int ph_e_spike;
  int ph_v_bits;
  int ph_s_bits;
  int ph_clear;
  int ph_ev_rb;
  int ph_ev_commit;
  int ph_ev_rmax;
  int ph_ev_project;
  int ph_ev_reject;
  int ph_cfg_change;  // permille per symbol
  int ph_mask_change;
  int ph_restart;  // permille per cycle
  int ph_bank;  // 0 normal, 1 extreme, 2 repeated root
  int ph_sh_lo;
  int ph_sh_hi;
  int ph_freeze;
  int ph_done;  // symbols opened in this phase, over every segment

  // SEGMENT TIMELINE
  bit seg_active;
  int restart_left;
  longint cyc;
  longint next_pre;
  int nk;  // symbols opened in this segment
  int last_spacing;
  longint sym_pre[MAXK];
  int sym_spacing[MAXK];  // to the next pre, fixed at this pre
  int sym_tail_off[MAXK];
  int sym_early[MAXK];  // interpolant 2k + 2 this many cycles before the next pre
  longint vals[MAXN];  // interpolant values by number
  int lev[MAXK];
  int sym_state[MAXK];
  longint sym_e[MAXK];
  logic [PK_FFE_TAPS-1:0] sym_ffe_mask[MAXK];
  logic [PK_DFE_TAPS-1:0] sym_dfe_mask[MAXK];
  logic [31:0] sym_tail_cfg[MAXK];
  longint sym_s[MAXK][3];
  logic [2:0] sym_clear[MAXK];
  longint sym_h[MAXK][4];
  bit sym_sens_sat[MAXK];
  bit sym_drop[MAXK];
  bit sym_dec[MAXK];
  // configuration and counts at the decision
  logic [31:0] sym_cfg_adapt[MAXK];
  bit sym_adapt_en[MAXK];
  bit sym_tr_free[MAXK];
  int sym_sh[MAXK][4];
  bit sym_frozen[MAXK];
  int sym_gear[MAXK];
  bit sym_group[MAXK][4];  // FFE, DFE, gain, pole

  // MODEL STATE
  longint m_sig1;
  longint m_sig2;
  longint m_alf1;
  longint m_alf2;
  bit m_rb_zero;
  longint m_run;  // decisions in BLIND to DATA
  longint m_train;
  int m_hold;
  longint m_x[4];
  int state_run_left;
  int state_cur;

  // EXPECTED UPDATE
  bit exp_active;
  int exp_k;
  longint exp_b;
  bit exp_writes;  // words may be written
  bit exp_make;  // a proposal is due
  bit exp_sat;
  bit exp_upd[WORDS];
  longint exp_val[WORDS];
  longint exp_xprop[4];
  bit exp_prop_seen;
  int exp_sat_count;
  bit prop_pending;
  longint prop_val[WORDS];
  longint prop_xprop[4];

  // RESULTS AND COVERAGE
  int n_pass;
  int n_fail;
  int n_print;
  int cov_props;
  int cov_take;
  int cov_take_x;
  int cov_reload_x;
  int cov_project;
  int cov_project_x;
  int cov_project_keep;
  int cov_reject;
  int cov_rollback;
  int cov_commit;
  int cov_rmax;
  int cov_skip;
  int cov_drop;
  int cov_frozen;
  int cov_hold;
  int cov_clear;
  int cov_restart_mid;
  int cov_gear[4];
  int cov_group[4];
  int cov_state_upd[8];
  int cov_sat_word[4];
  int cov_sat_sig;
  int cov_sat_alpha;
  int cov_bq_shift;  // biquad factors with an input shift
  int cov_sat_h;
  int cov_sat_evt;
  int cov_root_merge;
  int cov_root_split;
  int cov_writes;
  int cov_neg_interp;
  int cov_cursor_hold;
  int cov_b1_hold;
  int cov_cursor_free;
  int cov_early;

  task automatic fail(string what);
    n_fail++;
    if (n_print < MAX_PRINT) begin
      n_print++;
      $display("FAIL cycle %0d (%s): %s", cyc, ph_name, what);
    end
  endtask

  task automatic check_cover(string what, int count);
    if (count == 0) fail($sformatf("cover point not reached: %s", what));
    else n_pass++;
  endtask

  // PHASES
  task automatic set_phase(int number);
    ph_p16 = 0;
    ph_p48 = 0;
    ph_state_mode = 0;
    ph_e_bits = 9;
    ph_e_spike = 0;
    ph_v_bits = 14;
    ph_s_bits = 26;
    ph_clear = 0;
    ph_ev_rb = 0;
    ph_ev_commit = 0;
    ph_ev_rmax = 0;
    ph_ev_project = 0;
    ph_ev_reject = 0;
    ph_cfg_change = 0;
    ph_mask_change = 0;
    ph_restart = 0;
    ph_bank = 0;
    ph_sh_lo = 6;
    ph_sh_hi = 14;
    ph_freeze = 0;
    ph_syms = 300;
    ph_done = 0;
    case (number)
      0: ph_name = "basic";
      1: begin
        ph_name = "start-up groups and gears";
        ph_state_mode = 1;
        ph_syms = 900;
        ph_cfg_change = 5;
      end
      2: begin
        ph_name = "freeze and hold";
        ph_e_spike = 60;
        ph_freeze = 1;
        ph_syms = 500;
      end
      3: begin
        ph_name = "slips";
        ph_p16  = 250;
        ph_p48  = 150;
        ph_syms = 500;
      end
      4: begin
        ph_name = "bank events";
        ph_ev_rb = 60;
        ph_ev_commit = 40;
        ph_ev_rmax = 30;
        ph_ev_project = 150;
        ph_ev_reject = 150;
        ph_p16 = 100;
        ph_syms = 600;
      end
      5: begin
        ph_name = "section clear";
        ph_clear = 80;
        ph_ev_rb = 40;
        ph_mask_change = 60;
        ph_syms = 500;
      end
      6: begin
        ph_name = "saturation";
        ph_bank = 1;
        ph_e_bits = 12;
        ph_v_bits = 16;
        ph_s_bits = 32;
        ph_sh_lo = 0;
        ph_sh_hi = 4;
        ph_ev_commit = 80;
        ph_syms = 400;
      end
      7: begin
        ph_name = "biquad repeated root";
        ph_bank = 2;
        ph_ev_commit = 40;
        ph_sh_lo = 2;
        ph_sh_hi = 6;
        ph_e_bits = 11;
        ph_s_bits = 28;
        ph_syms = 400;
      end
      8: begin
        ph_name = "restart in traffic";
        ph_state_mode = 2;
        ph_p16 = 100;
        ph_p48 = 100;
        ph_restart = 1;
        ph_ev_rb = 30;
        ph_ev_project = 100;
        ph_ev_reject = 100;
        ph_cfg_change = 20;
        ph_mask_change = 40;
        ph_syms = 1500;
      end
      9: begin
        ph_name = "mixed";
        ph_state_mode = 2;
        ph_p16 = 120;
        ph_p48 = 80;
        ph_e_spike = 20;
        ph_freeze = 1;
        ph_clear = 30;
        ph_ev_rb = 30;
        ph_ev_commit = 20;
        ph_ev_rmax = 20;
        ph_ev_project = 80;
        ph_ev_reject = 80;
        ph_cfg_change = 30;
        ph_mask_change = 50;
        ph_sh_lo = 0;
        ph_sh_hi = 20;
        ph_syms = 1500;
      end
      default: begin
        ph_name = "extreme mixed";
        ph_bank = 1;
        ph_state_mode = 2;
        ph_e_bits = 12;
        ph_v_bits = 16;
        ph_s_bits = 32;
        ph_p16 = 150;
        ph_clear = 50;
        ph_ev_rb = 50;
        ph_ev_commit = 50;
        ph_ev_project = 80;
        ph_ev_reject = 80;
        ph_sh_lo = 0;
        ph_sh_hi = 31;
        ph_cfg_change = 30;
        ph_mask_change = 50;
        ph_restart = 1;
        ph_syms = 800;
      end
    endcase
  endtask

  // RANDOM BANKS AND CONFIGURATION
  task automatic random_bank(ref longint bank[WORDS], input int profile);
    longint radius;
    for (int word = 0; word < WORDS; word++) begin
      if (profile == 1) begin
        bank[word] = sbits(PK_WORD_W);
      end else if (word < PK_BK_DFE) begin
        bank[word] = sbits(21);
      end else if (word < PK_BK_GAIN) begin
        bank[word] = sbits(20);
      end else if (word < PK_BK_P1) begin
        bank[word] = sbits(22);
      end else begin
        bank[word] = sbits(22) * 3 / 4;
      end
    end
    if (profile == 2) begin
      // z^2 + a1 z + a2 with a double root at r = 1/2: a1 = -2 r, a2 = r^2
      radius = longint'(1) <<< (PK_POLE_F - 1);
      bank[PK_BK_A1] = -2 * radius;
      bank[PK_BK_A2] = (radius * radius) >>> PK_POLE_F;
    end
    if (BIQUAD_ENABLE == 0) begin
      for (int word = 0; word < WORDS; word++) begin
        if (is_biquad_word(word)) bank[word] = 0;
      end
    end
  endtask

  function automatic logic [19:0] random_gear();
    logic [19:0] gear;
    for (int g = 0; g < 4; g++) gear[g*5+:5] = 5'(urange(ph_sh_lo, ph_sh_hi));
    return gear;
  endfunction

  task automatic random_cfg();
    cfg_adapt_en = chance(950);
    cfg_adapt = '0;
    cfg_adapt[PK_ADAPT_FFE] = chance(850);
    cfg_adapt[PK_ADAPT_DFE] = chance(850);
    cfg_adapt[PK_ADAPT_GAIN] = chance(800);
    cfg_adapt[PK_ADAPT_POLE] = chance(800);
    cfg_adapt[PK_ADAPT_BLIND] = chance(600);
    cfg_adapt[PK_ADAPT_TRACK] = chance(800);
    cfg_adapt[PK_ADAPT_GAIN_START_LSB+:8] = 8'(urange(0, 2));
    cfg_adapt[PK_ADAPT_POLE_START_LSB+:8] = 8'(urange(0, 4));
    cfg_gear_ffe = random_gear();
    cfg_gear_dfe = random_gear();
    cfg_gear_gain = random_gear();
    cfg_gear_pole = random_gear();
    cfg_gear_len = {10'(urange(0, 3)), 10'(urange(0, 2)), 10'(urange(0, 2))};
    cfg_freeze = '0;
    if (ph_freeze != 0 || chance(100)) begin
      cfg_freeze[11:0]  = 12'(urange(200, 1200));
      cfg_freeze[27:16] = 12'(urange(0, 12));
    end
  endtask

  task automatic full_cfg();
    cfg_adapt_en = 1'b1;
    cfg_adapt = '0;
    cfg_adapt[5:0] = 6'b11_1111;
    cfg_adapt[PK_ADAPT_GAIN_START_LSB+:8] = 8'd1;
    cfg_adapt[PK_ADAPT_POLE_START_LSB+:8] = 8'd3;
    cfg_gear_ffe = random_gear();
    cfg_gear_dfe = random_gear();
    cfg_gear_gain = random_gear();
    cfg_gear_pole = random_gear();
    cfg_gear_len = {10'd2, 10'd1, 10'd1};
    cfg_freeze = '0;
    if (ph_freeze != 0) begin
      cfg_freeze[11:0]  = 12'(urange(300, 900));
      cfg_freeze[27:16] = 12'(urange(1, 10));
    end
  endtask

  function automatic logic [31:0] random_tail_cfg();
    logic [31:0] value;
    value = 32'(rng()) & PK_TAIL_CFG_MASK;
    value[PK_TAIL_T1_EN] = chance(800);
    value[PK_TAIL_T2_EN] = chance(800);
    value[PK_TAIL_TB_EN] = chance(800);
    return value;
  endfunction

  task automatic random_masks();
    next_ffe_mask = chance(500) ? '1 : 32'(rng()) | 32'(rng());
    next_dfe_mask = chance(500) ? '1 : 16'(rng()) | 16'(rng());
    next_tail_cfg = chance(300) ? (32'h7 << PK_TAIL_T1_EN) : random_tail_cfg();
  endtask

  // SEQUENCER STATE OF EACH SYMBOL
  function automatic int next_state();
    if (ph_state_mode == 0) return PK_SEQ_DATA;
    if (ph_state_mode == 2) begin
      if (state_run_left <= 0) begin
        state_cur = urange(0, 7);
        if (state_cur == 7) state_cur = PK_SEQ_DATA;
        state_run_left = urange(1, 80);
      end
      state_run_left--;
      return state_cur;
    end
    // start-up order with run lengths long enough for the start counts
    if (state_run_left <= 0) begin
      case (state_cur)
        PK_SEQ_IDLE: begin
          state_cur = PK_SEQ_AGC;
          state_run_left = 20;
        end
        PK_SEQ_AGC: begin
          state_cur = PK_SEQ_BLIND;
          state_run_left = 90;
        end
        PK_SEQ_BLIND: begin
          state_cur = PK_SEQ_SYNC;
          state_run_left = 30;
        end
        PK_SEQ_SYNC: begin
          state_cur = PK_SEQ_TRAIN;
          state_run_left = 330;
        end
        PK_SEQ_TRAIN: begin
          state_cur = PK_SEQ_DATA;
          state_run_left = 300;
        end
        PK_SEQ_DATA: begin
          state_cur = PK_SEQ_FAIL;
          state_run_left = 10;
        end
        default: begin
          state_cur = PK_SEQ_DATA;
          state_run_left = 1000;
        end
      endcase
    end
    state_run_left--;
    return state_cur;
  endfunction

  // SEGMENT START
  task automatic start_segment(longint first_pre);
    seg_active = 1'b1;
    nk = 0;
    next_pre = first_pre;
    last_spacing = 32;
    m_sig1 = 0;
    m_sig2 = 0;
    m_alf1 = 0;
    m_alf2 = 0;
    m_rb_zero = 1'b0;
    m_run = 0;
    m_train = 0;
    m_hold = 0;
    for (int p = 0; p < 4; p++) m_x[p] = 0;
    state_cur = PK_SEQ_IDLE;
    state_run_left = (ph_state_mode == 1) ? 5 : 0;
    exp_active = 1'b0;
    prop_pending = 1'b0;
    for (int n = 0; n < MAXN; n++) vals[n] = sbits(ph_v_bits);
  endtask

  // SENSITIVITY MODEL
  // sigma_i[k] = sat(floor(s_i[k-1] / 2^4) + rnd(p_i sigma_i[k-1], 22), 32) and the biquad pair,
  // zero for a disabled section, from zero after a rollback or a section clear.
  task automatic model_sens(int k);
    longint s_prev[3];
    bit zero[3];
    bit en[3];
    longint p1, p2, a1, a2, g1, g2, gb;
    longint sig1_prev, sig2_prev, alf1_prev, alf2_prev;
    longint raw, sig1, sig2, alpha;
    bit sat;
    int shift;
    logic [31:0] tail_cfg;
    tail_cfg = sym_tail_cfg[k];
    shift = int'(tail_cfg[PK_TAIL_BQ_SHIFT_LSB+:PK_BQ_SHIFT_W]);
    en[0] = tail_cfg[PK_TAIL_T1_EN];
    en[1] = tail_cfg[PK_TAIL_T2_EN];
    en[2] = tail_cfg[PK_TAIL_TB_EN] && BIQUAD_ENABLE != 0;
    for (int i = 0; i < 3; i++) begin
      if (k == 0) begin
        s_prev[i] = 0;
        zero[i]   = 1'b1;
      end else begin
        s_prev[i] = sym_clear[k-1][i] ? 0 : sym_s[k-1][i];
        zero[i]   = sym_clear[k-1][i] || m_rb_zero;
      end
    end
    m_rb_zero = 1'b0;
    p1 = bank_a[PK_BK_P1];
    p2 = bank_a[PK_BK_P2];
    a1 = bank_a[PK_BK_A1];
    a2 = bank_a[PK_BK_A2];
    g1 = bank_a[PK_BK_GAIN] >>> 6;
    g2 = bank_a[PK_BK_GAIN+1] >>> 6;
    gb = bank_a[PK_BK_GAIN+2] >>> 6;
    sig1_prev = zero[0] ? 0 : m_sig1;
    sig2_prev = zero[1] ? 0 : m_sig2;
    alf1_prev = zero[2] ? 0 : m_alf1;
    alf2_prev = zero[2] ? 0 : m_alf2;
    sat = 1'b0;

    sig1 = 0;
    if (en[0]) begin
      raw  = (s_prev[0] >>> 4) + rnd_by(p1 * sig1_prev, 22);
      sig1 = sat_to(raw, 32);
      if (sig1 != raw) begin
        sat = 1'b1;
        cov_sat_sig++;
      end
    end
    sig2 = 0;
    if (en[1]) begin
      raw  = (s_prev[1] >>> 4) + rnd_by(p2 * sig2_prev, 22);
      sig2 = sat_to(raw, 32);
      if (sig2 != raw) begin
        sat = 1'b1;
        cov_sat_sig++;
      end
    end
    alpha = 0;
    if (en[2]) begin
      raw   = rnd_by(-a1 * alf1_prev - a2 * alf2_prev, 22) - (s_prev[2] >>> 4);
      alpha = sat_to(raw, 32);
      if (alpha != raw) begin
        sat = 1'b1;
        cov_sat_alpha++;
      end
    end

    sym_h[k][0] = 0;
    sym_h[k][1] = 0;
    sym_h[k][2] = 0;
    sym_h[k][3] = 0;
    if (en[0]) begin
      raw = rnd_by(g1 * sig1, 17);
      sym_h[k][0] = sat_to(raw, 32);
      if (sym_h[k][0] != raw) sat = 1'b1;
      if (sym_h[k][0] != raw) cov_sat_h++;
    end
    if (en[1]) begin
      raw = rnd_by(g2 * sig2, 17);
      sym_h[k][1] = sat_to(raw, 32);
      if (sym_h[k][1] != raw) sat = 1'b1;
      if (sym_h[k][1] != raw) cov_sat_h++;
    end
    if (en[2]) begin
      if (shift != 0) cov_bq_shift++;
      raw = rnd_by(gb * alpha, 17 - shift);
      sym_h[k][2] = sat_to(raw, 32);
      if (sym_h[k][2] != raw) sat = 1'b1;
      if (sym_h[k][2] != raw) cov_sat_h++;
      raw = rnd_by(gb * alf1_prev, 17 - shift);
      sym_h[k][3] = sat_to(raw, 32);
      if (sym_h[k][3] != raw) sat = 1'b1;
      if (sym_h[k][3] != raw) cov_sat_h++;
    end
    sym_sens_sat[k] = sat;

    m_sig1 = sig1;
    m_sig2 = sig2;
    m_alf2 = en[2] ? alf1_prev : 0;
    m_alf1 = alpha;

    if (en[2]) begin
      if (a1 * a1 == 4 * a2 * (longint'(1) <<< PK_POLE_F)) cov_root_merge++;
      else if (cov_root_merge > 0 && ph_bank == 2) cov_root_split++;
    end
  endtask

  // DECISION MODEL
  task automatic model_decision(int k);
    longint mag;
    longint thr;
    bit hit;
    longint len0, len1, len2;
    int gear;
    mag = sym_e[k] < 0 ? -sym_e[k] : sym_e[k];
    thr = longint'(cfg_freeze[11:0]);
    hit = thr != 0 && mag > thr;
    sym_frozen[k] = hit || m_hold > 0;
    if (hit) begin
      m_hold = int'(cfg_freeze[27:16]);
    end else if (m_hold > 0) begin
      m_hold--;
      cov_hold++;
    end
    if (sym_frozen[k]) cov_frozen++;

    len0 = longint'(cfg_gear_len[9:0]);
    len1 = longint'(cfg_gear_len[19:10]);
    len2 = longint'(cfg_gear_len[29:20]);
    if (m_run < 64 * len0) gear = 0;
    else if (m_run < 64 * (len0 + len1)) gear = 1;
    else if (m_run < 64 * (len0 + len1 + len2)) gear = 2;
    else gear = 3;
    sym_gear[k] = gear;
    sym_sh[k][0] = int'((cfg_gear_ffe >> (5 * gear)) & 31);
    sym_sh[k][1] = int'((cfg_gear_dfe >> (5 * gear)) & 31);
    sym_sh[k][2] = int'((cfg_gear_gain >> (5 * gear)) & 31);
    sym_sh[k][3] = int'((cfg_gear_pole >> (5 * gear)) & 31);
    sym_cfg_adapt[k] = cfg_adapt;
    sym_tr_free[k] = cfg_tr_free;
    sym_adapt_en[k] = cfg_adapt_en;

    // groups need the TRAIN count before symbol k
    sym_dec[k] = 1'b1;
    begin
      bit train_gain;
      bit train_pole;
      int st;
      st = sym_state[k];
      train_gain = m_train >= 64 * longint'(cfg_adapt[PK_ADAPT_GAIN_START_LSB+:8]);
      train_pole = m_train >= 64 * longint'(cfg_adapt[PK_ADAPT_POLE_START_LSB+:8]);
      sym_group[k][0] = cfg_adapt_en && cfg_adapt[PK_ADAPT_FFE] &&
          (((st == PK_SEQ_BLIND || st == PK_SEQ_SYNC) && cfg_adapt[PK_ADAPT_BLIND]) ||
           st == PK_SEQ_TRAIN || (st == PK_SEQ_DATA && cfg_adapt[PK_ADAPT_TRACK]));
      sym_group[k][1] = cfg_adapt_en && cfg_adapt[PK_ADAPT_DFE] &&
          (((st == PK_SEQ_BLIND || st == PK_SEQ_SYNC) && cfg_adapt[PK_ADAPT_BLIND]) ||
           st == PK_SEQ_TRAIN || (st == PK_SEQ_DATA && cfg_adapt[PK_ADAPT_TRACK]));
      sym_group[k][2] = cfg_adapt_en && cfg_adapt[PK_ADAPT_GAIN] &&
          ((st == PK_SEQ_TRAIN && train_gain) || (st == PK_SEQ_DATA && cfg_adapt[PK_ADAPT_TRACK]));
      sym_group[k][3] = cfg_adapt_en && cfg_adapt[PK_ADAPT_POLE] &&
          ((st == PK_SEQ_TRAIN && train_pole) || (st == PK_SEQ_DATA && cfg_adapt[PK_ADAPT_TRACK]));
      if (st >= PK_SEQ_BLIND && st <= PK_SEQ_DATA) m_run++;
      if (st == PK_SEQ_TRAIN) m_train++;
    end
  endtask

  // UPDATE MODEL
  // The update of symbol k, applied to A as it stands after boundary k + 1.
  task automatic model_update(int k, longint bcyc);
    bit en_tail  [3];
    bit any;
    bit skip;
    bit word_sat;
    longint e, value, raw, ext;
    int sh;
    int shift;
    int n_k;
    logic [31:0] tail_cfg;
    tail_cfg = sym_tail_cfg[k];
    en_tail[0] = tail_cfg[PK_TAIL_T1_EN];
    en_tail[1] = tail_cfg[PK_TAIL_T2_EN];
    en_tail[2] = tail_cfg[PK_TAIL_TB_EN] && BIQUAD_ENABLE != 0;
    any = 1'b0;
    for (int word = 0; word < WORDS; word++) begin
      exp_upd[word] = 1'b0;
      if (word < PK_BK_DFE) begin
        exp_upd[word] = sym_group[k][0] && sym_ffe_mask[k][word] &&
            !(TR_ENABLE != 0 && !sym_tr_free[k] && word == int'(cfg_cursor));
        if (TR_ENABLE != 0 && word == int'(cfg_cursor) && sym_group[k][0] &&
            sym_ffe_mask[k][word]) begin
          if (sym_tr_free[k]) cov_cursor_free++;
          else cov_cursor_hold++;
        end
      end else if (word < PK_BK_GAIN) begin
        exp_upd[word] = sym_group[k][1] && sym_dfe_mask[k][word-PK_BK_DFE] &&
            !(TR_ENABLE != 0 && !sym_tr_free[k] && word == PK_BK_DFE);
        if (TR_ENABLE != 0 && !sym_tr_free[k] && word == PK_BK_DFE && sym_group[k][1] &&
            sym_dfe_mask[k][0]) begin
          cov_b1_hold++;
        end
      end else if (word < PK_BK_P1) begin
        exp_upd[word] = sym_group[k][2] && en_tail[word-PK_BK_GAIN];
      end else if (word == PK_BK_P1) begin
        exp_upd[word] = sym_group[k][3] && en_tail[0];
      end else if (word == PK_BK_P2) begin
        exp_upd[word] = sym_group[k][3] && en_tail[1];
      end else begin
        exp_upd[word] = sym_group[k][3] && en_tail[2];
      end
      if (exp_upd[word]) any = 1'b1;
    end
    for (int g = 0; g < 4; g++) if (sym_group[k][g]) cov_group[g]++;
    // only a window k + 2 that really opens 16 cycles after window k + 1 skips the update
    skip = sym_spacing[k+1] == 16 && ph_done < ph_syms && nk < MAXK - 2;
    exp_writes = any && !sym_frozen[k] && !sym_drop[k];
    exp_make = exp_writes && !skip;
    if (any && skip && !sym_frozen[k] && !sym_drop[k]) cov_skip++;
    if (any && sym_drop[k]) cov_drop++;
    if (exp_make) begin
      cov_gear[sym_gear[k]]++;
      cov_state_upd[sym_state[k]]++;
    end

    e = sym_e[k];
    n_k = 2 * k + 1;
    word_sat = 1'b0;
    for (int word = 0; word < WORDS; word++) exp_val[word] = bank_a[word];
    for (int p = 0; p < 4; p++) exp_xprop[p] = m_x[p];
    if (exp_writes) begin
      for (int word = 0; word < WORDS; word++) begin
        if (!exp_upd[word]) continue;
        if (word < PK_BK_DFE) begin
          sh = sym_sh[k][0];
          value = (n_k - word >= 0) ? vals[n_k-word] : 0;
          if (n_k - word < 0) cov_neg_interp++;
          raw = bank_a[word] - rnd_by(e * value * 8, sh);
          exp_val[word] = sat_to(raw, 24);
          if (exp_val[word] != raw) begin
            word_sat = 1'b1;
            if (exp_make) cov_sat_word[0]++;
          end
        end else if (word < PK_BK_GAIN) begin
          int tap;
          tap = word - PK_BK_DFE + 1;
          sh = sym_sh[k][1];
          value = (k - tap >= 0) ? longint'(lev[k-tap]) : 0;
          raw = bank_a[word] + rnd_by(e * value * (longint'(1) <<< 14), sh);
          exp_val[word] = sat_to(raw, 24);
          if (exp_val[word] != raw) begin
            word_sat = 1'b1;
            if (exp_make) cov_sat_word[1]++;
          end
        end else if (word < PK_BK_P1) begin
          sh = sym_sh[k][2];
          shift = (word == PK_BK_GAIN + 2) ?
              int'(sym_tail_cfg[k][PK_TAIL_BQ_SHIFT_LSB+:PK_BQ_SHIFT_W]) : 0;
          raw = bank_a[word] + rnd_by(e * sym_s[k][word-PK_BK_GAIN] * (longint'(1) <<< shift),
                                      sh + 1);
          exp_val[word] = sat_to(raw, 24);
          if (exp_val[word] != raw) begin
            word_sat = 1'b1;
            if (exp_make) cov_sat_word[2]++;
          end
        end else begin
          int pole;
          pole = word - PK_BK_P1;
          sh   = sym_sh[k][3];
          raw  = bank_a[word] * 256 + m_x[pole] + rnd_by(e * sym_h[k][pole] * 1024, sh);
          ext  = sat_to(raw, 32);
          if (ext != raw) begin
            word_sat = 1'b1;
            if (exp_make) cov_sat_word[3]++;
          end
          exp_val[word]   = ext >>> 8;
          exp_xprop[pole] = ext & 255;
        end
      end
    end
    exp_sat = sym_sens_sat[k] || (exp_make && word_sat);
    exp_active = 1'b1;
    exp_k = k;
    exp_b = bcyc;
    exp_prop_seen = 1'b0;
    exp_sat_count = 0;
  endtask

  task automatic close_update();
    if (!exp_active) return;
    if (exp_make && !exp_prop_seen) fail($sformatf("symbol %0d: proposal missing", exp_k));
    else n_pass++;
    if (exp_sat_count != (exp_sat ? 1 : 0)) begin
      fail($sformatf(
           "symbol %0d: %0d saturation events, expected %0d", exp_k, exp_sat_count, exp_sat ? 1 : 0
           ));
    end else begin
      n_pass++;
    end
    exp_active = 1'b0;
  endtask

  // BOUNDARY EVENTS
  // The bank manager is modelled here: it picks one outcome per boundary and
  // drives the flags that the engine sees with mon_bnd.
  task automatic boundary(int j);
    int pick;
    bit rollback;
    bit reload;
    bit take;
    bit projected;
    close_update();
    for (int word = 0; word < WORDS; word++) next_a[word] = bank_a[word];
    rollback = 1'b0;
    reload = 1'b0;
    take = 1'b0;
    projected = 1'b0;
    pick = urange(0, 999);
    if (pick < ph_ev_rb) begin
      rollback = 1'b1;
      reload   = 1'b1;
      for (int word = 0; word < WORDS; word++) next_a[word] = bank_g[word];
      cov_rollback++;
    end else if (pick < ph_ev_rb + ph_ev_commit) begin
      reload = 1'b1;
      random_bank(next_a, ph_bank);
      cov_commit++;
    end else if (pick < ph_ev_rb + ph_ev_commit + ph_ev_rmax) begin
      reload = 1'b1;
      for (int word = PK_BK_P1; word < WORDS; word++) next_a[word] = (bank_a[word] * 7) >>> 3;
      cov_rmax++;
    end else if (prop_pending) begin
      pick = urange(0, 999);
      if (pick < ph_ev_project) begin
        // A projection moves only the poles outside the region, so some keep their words.
        take = 1'b1;
        projected = 1'b1;
        for (int word = 0; word < WORDS; word++) next_a[word] = prop_val[word];
        for (int word = PK_BK_P1; word < WORDS; word++) begin
          if (BIQUAD_ENABLE == 0 && is_biquad_word(word)) continue;
          if (chance(500)) next_a[word] = prop_val[word] / 2;
        end
        cov_project++;
      end else if (pick < ph_ev_project + ph_ev_reject) begin
        cov_reject++;
      end else begin
        take = 1'b1;
        for (int word = 0; word < WORDS; word++) next_a[word] = prop_val[word];
        cov_take++;
      end
    end
    prop_pending = 1'b0;

    mon_bnd = 1'b1;
    mon_rb_land = rollback;
    mon_prop_take = take;
    mon_a_reload = reload;

    // extra pole precision
    if (reload) begin
      for (int p = 0; p < 4; p++) if (m_x[p] != 0) cov_reload_x++;
      for (int p = 0; p < 4; p++) m_x[p] = 0;
    end else if (take) begin
      for (int p = 0; p < 4; p++) begin
        if (next_a[PK_BK_P1+p] == prop_val[PK_BK_P1+p]) begin
          m_x[p] = prop_xprop[p];
          if (m_x[p] != 0) cov_take_x++;
          if (m_x[p] != 0 && projected) cov_project_keep++;
        end else begin
          if (prop_xprop[p] != 0) cov_project_x++;
          m_x[p] = 0;
        end
      end
    end

    if (rollback) begin
      if (j >= 1) sym_drop[j-1] = 1'b1;
      sym_drop[j] = 1'b1;
      m_rb_zero   = 1'b1;
    end

    // the new A is in force from the next cycle, the update reads it
    for (int word = 0; word < WORDS; word++) begin
      if (BIQUAD_ENABLE == 0 && is_biquad_word(word)) next_a[word] = 0;
    end
    if (j >= 1 && sym_dec[j-1]) begin
      longint keep[WORDS];
      for (int word = 0; word < WORDS; word++) keep[word] = bank_a[word];
      for (int word = 0; word < WORDS; word++) bank_a[word] = next_a[word];
      model_update(j - 1, cyc);
      for (int word = 0; word < WORDS; word++) bank_a[word] = keep[word];
    end
    bnd_now = 1'b1;

    // configuration applied at this boundary
    next_ffe_mask = mon_ffe_mask;
    next_dfe_mask = mon_dfe_mask;
    next_tail_cfg = mon_tail_cfg;
    if (chance(ph_mask_change)) random_masks();
    if (chance(20)) begin
      for (int word = 0; word < WORDS; word++) bank_g[word] = next_a[word];
    end
  endtask

  // SYMBOL OPEN
  task automatic open_symbol();
    int k;
    int spacing;
    k = nk;
    sym_pre[k] = cyc;
    sym_ffe_mask[k] = mon_ffe_mask;
    sym_dfe_mask[k] = mon_dfe_mask;
    sym_tail_cfg[k] = mon_tail_cfg;
    sym_drop[k] = 1'b0;
    sym_dec[k] = 1'b0;
    sym_state[k] = next_state();
    lev[k] = 2 * urange(0, 7) - 7;
    if (chance(ph_e_spike)) sym_e[k] = chance(500) ? 2047 - urange(0, 300) : -2048 + urange(0, 300);
    else sym_e[k] = sbits(ph_e_bits);
    for (int i = 0; i < 3; i++) begin
      bit en;
      en = (i == 0) ? mon_tail_cfg[PK_TAIL_T1_EN] : (i == 1) ? mon_tail_cfg[PK_TAIL_T2_EN] :
          (mon_tail_cfg[PK_TAIL_TB_EN] && BIQUAD_ENABLE != 0);
      sym_s[k][i] = en ? sbits(ph_s_bits) : 0;
      sym_clear[k][i] = en && chance(ph_clear);
      if (sym_clear[k][i]) cov_clear++;
    end
    sym_tail_off[k] = urange(1, 15);
    model_sens(k);

    spacing = 32;
    if (last_spacing != 16 && chance(ph_p16)) spacing = 16;
    else if (chance(ph_p48)) spacing = 48;
    sym_spacing[k] = spacing;
    last_spacing = spacing;
    next_pre = cyc + spacing;
    sym_early[k] = (spacing >= 32 && chance(300)) ? urange(1, spacing - PRE_TO_FIN - 1) : 0;

    tr_sym_pre = 1'b1;
    tr_sym_num = 8'(2 * k + 1);
    if (k == 0 || sym_early[k-1] == 0) begin
      tr_ip_valid = 1'b1;
      tr_ip_num   = 8'(2 * k);
      tr_ip_value = 16'(vals[2*k]);
    end
    nk++;
    ph_done++;
  endtask

  // CYCLE DRIVE
  task automatic drive_cycle();
    tr_sym_pre = 1'b0;
    tr_sym_fin = 1'b0;
    tr_ip_valid = 1'b0;
    dec_strobe = 1'b0;
    dfe_tail_valid = 1'b0;
    mon_bnd = 1'b0;
    mon_rb_land = 1'b0;
    mon_prop_take = 1'b0;
    mon_a_reload = 1'b0;
    bnd_now = 1'b0;
    if (restart_left > 0) begin
      dp_restart = 1'b1;
      restart_left--;
      if (restart_left == 0) start_segment(cyc + urange(20, 60));
      return;
    end
    dp_restart = 1'b0;
    if (!seg_active) return;

    // events of open symbols, decisions before boundaries
    for (int k = (nk > 4 ? nk - 4 : 0); k < nk; k++) begin
      longint offset;
      offset = cyc - sym_pre[k];
      if (offset == PRE_TO_DEC) begin
        dec_strobe = 1'b1;
        dec_error = 12'(sym_e[k]);
        dfe_fb_level = 4'(lev[k]);
        model_decision(k);
      end
      if (offset == sym_tail_off[k]) begin
        dfe_tail_valid = 1'b1;
        dfe_tail_state = {32'(sym_s[k][2]), 32'(sym_s[k][1]), 32'(sym_s[k][0])};
        dfe_tail_clear = sym_clear[k];
      end
      if (offset == PRE_TO_FIN) begin
        tr_sym_fin = 1'b1;
        tr_sym_num = 8'(2 * k + 1);
        seq_state  = 3'(sym_state[k]);
      end
      if (offset == PRE_TO_FIN - 1) begin
        tr_ip_valid = 1'b1;
        tr_ip_num   = 8'(2 * k + 1);
        tr_ip_value = 16'(vals[2*k+1]);
      end
      if (sym_early[k] > 0 && offset == sym_spacing[k] - sym_early[k]) begin
        // an early interpolant waits in the FFE buffer
        tr_ip_valid = 1'b1;
        tr_ip_num   = 8'(2 * k + 2);
        tr_ip_value = 16'(vals[2*k+2]);
        cov_early++;
      end
    end
    for (int k = (nk > 4 ? nk - 4 : 0); k < nk; k++) begin
      if (cyc - sym_pre[k] == PRE_TO_BND) boundary(k);
    end
    if (cyc == next_pre && ph_done < ph_syms && nk < MAXK - 2) begin
      if (chance(ph_cfg_change * 10)) random_cfg();
      open_symbol();
    end
    if ((ph_done >= ph_syms || nk >= MAXK - 2) && cyc > sym_pre[nk-1] + 80) seg_active = 1'b0;
    if (ph_restart > 0 && chance(ph_restart) && nk > 2) begin
      // restart in traffic: the update in flight is abandoned
      if (exp_active) cov_restart_mid++;
      exp_active = 1'b0;
      prop_pending = 1'b0;
      restart_left = urange(1, 4);
      seg_active = 1'b0;
      dp_restart = 1'b1;
      tr_sym_pre = 1'b0;
      tr_sym_fin = 1'b0;
      tr_ip_valid = 1'b0;
      dec_strobe = 1'b0;
      dfe_tail_valid = 1'b0;
      mon_bnd = 1'b0;
      mon_rb_land = 1'b0;
      mon_prop_take = 1'b0;
      mon_a_reload = 1'b0;
      bnd_now = 1'b0;
      restart_left--;
      if (restart_left == 0) start_segment(cyc + urange(20, 60));
    end
  endtask

  // OBSERVATION
  task automatic observe_cycle();
    if (adapt_wr_en != '0) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int word;
        longint data;
        if (!adapt_wr_en[lane]) continue;
        word = int'(adapt_wr_idx[lane*PK_BANK_AW+:PK_BANK_AW]);
        data = sx(longint'(adapt_wr_data[lane*PK_WORD_W+:PK_WORD_W]), PK_WORD_W);
        cov_writes++;
        if (word >= WORDS) begin
          fail($sformatf("write to word %0d", word));
          continue;
        end
        if (!exp_active || !exp_writes) begin
          fail($sformatf("unexpected write of word %0d", word));
        end else if (data != exp_val[word]) begin
          fail($sformatf(
               "symbol %0d word %0d written %0d, expected %0d (A %0d, e %0d)",
               exp_k,
               word,
               data,
               exp_val[word],
               bank_a[word],
               sym_e[exp_k]
               ));
        end else begin
          n_pass++;
        end
        bank_p[word] = data;
      end
    end
    if (adapt_prop) begin
      if (!exp_active || !exp_make) begin
        fail($sformatf(
             "unexpected proposal (symbol %0d, active %0d, writes %0d, frozen %0d, drop %0d, spacing %0d)",
             exp_k,
             exp_active,
             exp_writes,
             sym_frozen[exp_k],
             sym_drop[exp_k],
             sym_spacing[exp_k+1]
             ));
      end else if (exp_prop_seen) begin
        fail("second proposal");
      end else if (cyc < exp_b + PROP_FIRST || cyc > exp_b + PROP_LAST) begin
        fail($sformatf("proposal %0d cycles after the boundary", cyc - exp_b));
      end else begin
        bit same;
        same = 1'b1;
        for (int word = 0; word < WORDS; word++) begin
          if (bank_p[word] != exp_val[word]) begin
            same = 1'b0;
            fail($sformatf(
                 "symbol %0d proposal word %0d is %0d, expected %0d",
                 exp_k,
                 word,
                 bank_p[word],
                 exp_val[word]
                 ));
          end
        end
        if (same) n_pass++;
        exp_prop_seen = 1'b1;
        prop_pending  = 1'b1;
        for (int word = 0; word < WORDS; word++) prop_val[word] = exp_val[word];
        for (int p = 0; p < 4; p++) prop_xprop[p] = exp_xprop[p];
        cov_props++;
      end
    end
    if (adapt_sat_evt) begin
      cov_sat_evt++;
      if (!exp_active) fail("saturation event outside an update");
      else exp_sat_count++;
    end
    if (exp_active && cyc == exp_b + PROP_LAST + 1) close_update();
  endtask

  // END OF CYCLE
  task automatic end_cycle();
    if (dp_restart) begin
      exp_active   = 1'b0;
      prop_pending = 1'b0;
    end
    if (bnd_now) begin
      for (int word = 0; word < WORDS; word++) begin
        bank_a[word] = next_a[word];
        bank_p[word] = next_a[word];
      end
      mon_ffe_mask = next_ffe_mask;
      mon_dfe_mask = next_dfe_mask;
      mon_tail_cfg = next_tail_cfg;
    end
  endtask

  function automatic logic [PK_BANK_W-1:0] pack_bank();
    logic [PK_BANK_W-1:0] packed_bank;
    for (int word = 0; word < WORDS; word++) begin
      packed_bank[word*PK_WORD_W+:PK_WORD_W] = 24'(bank_a[word]);
    end
    return packed_bank;
  endfunction

  // MAIN
  initial begin
    int chk_fails;
    rst_n = 1'b0;
    dp_restart = 1'b1;
    tr_ip_valid = 1'b0;
    tr_ip_value = '0;
    tr_ip_num = '0;
    tr_sym_pre = 1'b0;
    tr_sym_fin = 1'b0;
    tr_sym_num = '0;
    seq_state = '0;
    dec_strobe = 1'b0;
    dec_error = '0;
    dfe_fb_level = '0;
    dfe_tail_valid = 1'b0;
    dfe_tail_state = '0;
    dfe_tail_clear = '0;
    mon_bnd = 1'b0;
    mon_rb_land = 1'b0;
    mon_prop_take = 1'b0;
    mon_a_reload = 1'b0;
    mon_ffe_mask = '1;
    mon_dfe_mask = '1;
    mon_tail_cfg = 32'h7 << PK_TAIL_T1_EN;
    cfg_cursor = 5'd8;
    cfg_tr_free = 1'b0;
    n_pass = 0;
    n_fail = 0;
    n_print = 0;
    cyc = 0;
    seg_active = 1'b0;
    restart_left = 0;
    set_phase(0);
    random_bank(bank_a, 0);
    for (int word = 0; word < WORDS; word++) begin
      bank_p[word] = bank_a[word];
      bank_g[word] = bank_a[word];
    end
    full_cfg();
    mon_bank_a = pack_bank();
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1'b1;

    for (int number = 0; number < N_PHASES; number++) begin
      set_phase(number);
      $display("phase %0d (%s) from cycle %0d", number, ph_name, cyc);
      if (number == 1 || number == 8 || number >= 9) random_cfg();
      else full_cfg();
      if (number == 5 || number >= 8) random_masks();
      else begin
        next_ffe_mask = '1;
        next_dfe_mask = '1;
        next_tail_cfg = 32'h7 << PK_TAIL_T1_EN;
      end
      mon_ffe_mask = next_ffe_mask;
      mon_dfe_mask = next_dfe_mask;
      mon_tail_cfg = next_tail_cfg;
      random_bank(bank_a, ph_bank);
      for (int word = 0; word < WORDS; word++) begin
        bank_p[word] = bank_a[word];
        bank_g[word] = bank_a[word];
      end
      if (TR_ENABLE != 0) cfg_cursor = 5'(urange(0, 31));
      // the timing anchor frees the cursor tap and b1 in about a third of the phases
      cfg_tr_free = urange(0, 2) == 0;
      // every phase starts from a restart
      restart_left = 3;
      seg_active   = 1'b0;
      do begin
        @(posedge clk);
        #0.2;
        cyc++;
        drive_cycle();
        mon_bank_a = pack_bank();
        #1.0;
        observe_cycle();
        end_cycle();
        if (cyc > CYCLE_LIMIT) begin
          fail("cycle limit");
          break;
        end
      end while (seg_active || restart_left > 0 || exp_active);
    end

    // reset in traffic, then a short run
    set_phase(9);
    ph_syms = 200;
    restart_left = 2;
    fork
      begin
        repeat (1500) @(posedge clk);
        #0.7 rst_n = 1'b0;
        #4 rst_n = 1'b1;
      end
    join_none
    do begin
      @(posedge clk);
      #0.2;
      cyc++;
      if (!rst_n) begin
        if (exp_active) cov_restart_mid++;
        exp_active   = 1'b0;
        prop_pending = 1'b0;
        for (int p = 0; p < 4; p++) m_x[p] = 0;
        restart_left = 3;
        seg_active   = 1'b0;
      end
      drive_cycle();
      mon_bank_a = pack_bank();
      #1.0;
      observe_cycle();
      end_cycle();
    end while ((seg_active || restart_left > 0 || exp_active) && cyc < CYCLE_LIMIT);

    chk_fails = int'(u_adapt.u_chk.chk_fail_count);
    $display("coverage: proposals %0d, taken %0d (x kept %0d), projected %0d, rejected %0d",
             cov_props, cov_take, cov_take_x, cov_project, cov_reject);
    $display("coverage: rollbacks %0d, commits %0d, rmax %0d, x cleared %0d", cov_rollback,
             cov_commit, cov_rmax, cov_reload_x);
    $display("coverage: projected poles with x cleared %0d, unchanged poles of a projection %0d",
             cov_project_x, cov_project_keep);
    $display("coverage: slip skips %0d, rollback drops %0d, frozen %0d (hold %0d), clears %0d",
             cov_skip, cov_drop, cov_frozen, cov_hold, cov_clear);
    $display("coverage: gears %0d/%0d/%0d/%0d, groups %0d/%0d/%0d/%0d", cov_gear[0], cov_gear[1],
             cov_gear[2], cov_gear[3], cov_group[0], cov_group[1], cov_group[2], cov_group[3]);
    $display("coverage: proposals by state BLIND %0d SYNC %0d TRAIN %0d DATA %0d, others %0d",
             cov_state_upd[2], cov_state_upd[3], cov_state_upd[4], cov_state_upd[5],
             cov_state_upd[0] + cov_state_upd[1] + cov_state_upd[6] + cov_state_upd[7]);
    $display(
        "coverage: word saturation ffe %0d dfe %0d gain %0d pole %0d, sigma %0d alpha %0d h %0d",
        cov_sat_word[0], cov_sat_word[1], cov_sat_word[2], cov_sat_word[3], cov_sat_sig,
        cov_sat_alpha, cov_sat_h);
    $display("coverage: saturation events %0d, repeated root windows %0d, split after %0d",
             cov_sat_evt, cov_root_merge, cov_root_split);
    $display(
        "coverage: writes %0d, negative interpolants %0d, cursor holds %0d, b1 holds %0d, restarts mid-update %0d",
        cov_writes, cov_neg_interp, cov_cursor_hold, cov_b1_hold, cov_restart_mid);
    check_cover("proposals", cov_props);
    check_cover("taken proposals", cov_take);
    check_cover("taken proposals with extra pole bits", cov_take_x);
    check_cover("projected proposals", cov_project);
    check_cover("projected poles with extra bits cleared", cov_project_x);
    check_cover("poles keeping their extra bits through a projection", cov_project_keep);
    check_cover("rejected proposals", cov_reject);
    check_cover("rollbacks", cov_rollback);
    check_cover("commits", cov_commit);
    check_cover("rmax changes", cov_rmax);
    check_cover("extra pole bits cleared", cov_reload_x);
    check_cover("slip skips", cov_skip);
    check_cover("rollback drops", cov_drop);
    check_cover("frozen symbols", cov_frozen);
    check_cover("hold symbols", cov_hold);
    check_cover("section clears", cov_clear);
    for (int g = 0; g < 4; g++) check_cover($sformatf("gear %0d", g), cov_gear[g]);
    for (int g = 0; g < 4; g++) check_cover($sformatf("group %0d", g), cov_group[g]);
    for (int st = PK_SEQ_BLIND; st <= PK_SEQ_DATA; st++) begin
      check_cover($sformatf("proposals in state %0d", st), cov_state_upd[st]);
    end
    for (int g = 0; g < 4; g++) check_cover($sformatf("word saturation %0d", g), cov_sat_word[g]);
    check_cover("sigma saturation", cov_sat_sig);
    check_cover("h saturation", cov_sat_h);
    check_cover("saturation events", cov_sat_evt);
    check_cover("restarts mid-update", cov_restart_mid);
    check_cover("negative interpolant numbers", cov_neg_interp);
    check_cover("early interpolants", cov_early);
    if (BIQUAD_ENABLE != 0) begin
      check_cover("alpha saturation", cov_sat_alpha);
      check_cover("biquad factors with an input shift", cov_bq_shift);
      check_cover("repeated root windows", cov_root_merge);
      check_cover("split roots after a repeated root", cov_root_split);
    end
    if (TR_ENABLE != 0) check_cover("cursor holds", cov_cursor_hold);
    if (TR_ENABLE != 0) check_cover("b1 holds", cov_b1_hold);
    if (TR_ENABLE != 0) check_cover("cursor taps freed by the anchor", cov_cursor_free);
    if (chk_fails != 0) begin
      n_fail += chk_fails;
      $display("checker failures: %0d", chk_fails);
    end
    $display("%0d passed, %0d failed", n_pass, n_fail);
    tb_adapt_exit(n_fail == 0 ? 0 : 1);
  end

endmodule
