// Unit testbench of pk_dfe against a behavioural model of the loop and tail formulas.

// The reference arithmetic mixes 32-bit and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_pk_dfe #(
    parameter int BIQUAD = 1
);

  import "DPI-C" function void tb_dfe_exit(input int code);

  `include "pk_defs.vh"
  `include "pk_regmap.vh"

  localparam int unsigned SEED = 32'h1d2f_e0a5;
  localparam int PHASE_SYMS = 2500;
  localparam int N_PHASES = 9;
  localparam longint CYCLE_LIMIT = 3_000_000;
  localparam int RING = 64;
  localparam int ORD_RING = 64;
  localparam int SLOTS = 8;
  localparam int MAX_PRINT = 20;
  localparam int RND_SHIFT = PK_LOOP_F - PK_SOFT_F;
  localparam longint LU = longint'(1) <<< PK_LOOP_F;
  localparam longint LOOP_MAX = (longint'(1) <<< (PK_LOOP_W - 1)) - 1;
  localparam longint LOOP_MIN = -(longint'(1) <<< (PK_LOOP_W - 1));
  localparam longint POLE_ONE = longint'(1) <<< PK_POLE_F;
  localparam int TAIL_SPAN = 15;  // tail events of symbol k lie in pre .. pre + 15
  localparam int RB_FIRST = 8;  // a rollback request must land at boundary k + 1
  localparam int RB_LAST = 14;

  typedef enum int {
    COEF_SMALL,
    COEF_FULL,
    COEF_EXTREME,
    COEF_MIXED
  } coef_kind_e;

  typedef enum int {
    Z_LEVELS,
    Z_RANDOM,
    Z_CORNER
  } z_kind_e;

  typedef enum int {
    TAIL_OFF,
    TAIL_STABLE,
    TAIL_NEAR,
    TAIL_SAT,
    TAIL_MIXED
  } tail_kind_e;

  // DUT
  logic                             clk = 1'b0;
  logic                             rst_n;
  logic                             dp_restart;
  logic                             dp_restart_next;
  logic                             tr_sym_pre;
  logic                             tr_sym_fin;
  logic                             ffe_valid;
  logic [            PK_LOOP_W-1:0] ffe_y;
  logic [             PK_NUM_W-1:0] ffe_num;
  logic [            PK_REG_W-1:0] cfg_tail;
  logic [          PK_DFE_TAPS-1:0] cfg_mask;
  logic [PK_DFE_TAPS*PK_DFE_CW-1:0] bank_coef;
  logic [  PK_TAILS*PK_GAIN_CW-1:0] bank_gain;
  logic [   PK_POLES*PK_POLE_W-1:0] bank_pole;
  logic [            PK_MODE_W-1:0] seq_mode;
  logic [             PK_SYM_W-1:0] seq_ref_sym;
  wire                              dec_strobe;
  wire  [             PK_SYM_W-1:0] dec_symbol;
  wire  [            PK_SOFT_W-1:0] dec_soft;
  wire  [            PK_SOFT_W-1:0] dec_error;
  wire  [            PK_LOOP_W-1:0] dfe_err_loop;
  wire  [            PK_LOOP_W-1:0] dfe_z_loop;
  wire  [             PK_LEV_W-1:0] dfe_fb_level;
  wire                              dfe_sat_evt;
  wire                              dfe_tail_valid;
  wire  [  PK_TAILS*PK_STATE_W-1:0] dfe_tail_state;
  wire  [             PK_TAILS-1:0] dfe_tail_clear;
  wire                              dfe_tail_sat_evt;
  wire                              dfe_tail_rb_req;

  always #1.5 clk = ~clk;

  pk_dfe #(
      .BIQUAD_ENABLE(BIQUAD)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .dp_restart      (dp_restart),
      .dp_restart_next (dp_restart_next),
      .tr_sym_pre      (tr_sym_pre),
      .tr_sym_fin      (tr_sym_fin),
      .ffe_valid       (ffe_valid),
      .ffe_y           (ffe_y),
      .ffe_num         (ffe_num),
      .cfg_tail        (cfg_tail),
      .cfg_mask        (cfg_mask),
      .bank_coef       (bank_coef),
      .bank_gain       (bank_gain),
      .bank_pole       (bank_pole),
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
      .dfe_tail_valid  (dfe_tail_valid),
      .dfe_tail_state  (dfe_tail_state),
      .dfe_tail_clear  (dfe_tail_clear),
      .dfe_tail_sat_evt(dfe_tail_sat_evt),
      .dfe_tail_rb_req (dfe_tail_rb_req)
  );

  bind pk_dfe pk_dfe_chk #(.BIQUAD_ENABLE(BIQUAD_ENABLE)) u_chk (.*);

  // MODEL STATE
  typedef struct packed {
    logic [PK_DFE_TAPS*PK_DFE_CW-1:0] coef;
    logic [PK_DFE_TAPS-1:0]           mask;
    logic [PK_TAILS*PK_GAIN_CW-1:0]   gain;
    logic [PK_POLES*PK_POLE_W-1:0]    pole;
    logic [PK_REG_W-1:0]             tail_cfg;
    longint                           tail;      // T_k
    int                               ord;       // symbol number since reset or restart
  } slot_t;

  typedef struct packed {
    longint      due;
    logic [2:0]  symbol;
    logic [11:0] soft_port;
    logic [11:0] error;
    logic [23:0] err_loop;
    logic [23:0] z_loop;
    logic [3:0]  level;
    logic        sat;
  } exp_t;

  typedef struct packed {
    longint                         pre;
    logic [PK_TAILS*PK_STATE_W-1:0] state;
    logic [PK_TAILS-1:0]            clear;
    logic                           sat;
    logic                           rb;
    int                             seen_valid;
    int                             seen_sat;
    int                             seen_rb;
  } tail_exp_t;

  slot_t slot[SLOTS];
  exp_t exp_q[$];
  tail_exp_t tail_q[$];
  exp_t held;
  int model_history[PK_DFE_TAPS];  // D(k-1) first
  int level_by_ord[ORD_RING];  // D by symbol number, 0 until decided
  longint tail_s[PK_TAILS];  // s[k-1] as kept for the next symbol
  longint tail_s_old;  // biquad s[k-2] as kept
  int tail_run[PK_TAILS];  // saturated symbols in a row
  int ord_next;
  int event_pre[RING];  // slot + 1, 0 for none
  int event_fin[RING];
  int event_ffe[RING];
  bit event_boundary[RING];
  logic [14:0] prbs;
  int sym_index;
  int lead_skip;  // symbols after reset or restart with no cursor yet

  // STIMULUS STATE
  longint cyc;
  longint next_pre;
  longint last_pre;
  longint restart_from;
  longint restart_to;
  int reset_left;
  bit reset_req;
  bit running;
  bit done;
  bit last_short;
  int slot_next;
  int phase;
  int symbols_scheduled;
  logic [PK_DFE_TAPS*PK_DFE_CW-1:0] coef_now;
  logic [PK_DFE_TAPS-1:0] mask_now;
  logic [PK_TAILS*PK_GAIN_CW-1:0] gain_now;
  logic [PK_POLES*PK_POLE_W-1:0] pole_now;
  logic [PK_REG_W-1:0] tail_cfg_now;

  // PHASE KNOBS
  bit spacing_mix;
  coef_kind_e coef_kind;
  bit mask_random;
  z_kind_e z_kind;
  bit modes_mixed;
  int restart_permille;
  int change_percent;
  tail_kind_e tail_kind;
  bit gain_full;

  // RESULTS AND COVERAGE
  int n_pass;
  int n_fail;
  int n_print;
  int n_dec;
  int n_tail;
  int cov_mode[3];
  int cov_d8[8];
  int cov_qsat;
  int cov_zsat;
  int cov_esat;
  int cov_short;
  int cov_long;
  int cov_restart;
  int cov_restart_busy;
  int cov_reset;
  int cov_masked;
  int cov_uncomputed;
  int cov_b1_level[8];
  int cov_tail_on[PK_TAILS];
  int cov_tail_start[PK_DFE_TAPS];
  int cov_tail_short;
  int cov_tail_sat;
  int cov_tail_sat_watch_off;
  int cov_tail_clear[PK_TAILS];
  int cov_tail_clear_first;  // limit 1
  int cov_tail_run_broken;  // a run ended below a non-zero limit
  int cov_tail_outside;  // enabled first-order pole with |p| > 1
  int cov_tail_restart_busy;
  int cov_tail_shift[16];  // biquad updates by input shift
  int cov_tail_shift_sat;  // biquad saturation with a shift

  // ARITHMETIC OF THE SPECIFICATION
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
    logic signed [PK_DFE_CW-1:0] word;
    word = bank[(tap-1)*PK_DFE_CW+:PK_DFE_CW];
    return longint'(word);
  endfunction

  function automatic longint gain_of(logic [PK_TAILS*PK_GAIN_CW-1:0] gains, int section);
    logic signed [PK_GAIN_CW-1:0] word;
    word = gains[section*PK_GAIN_CW+:PK_GAIN_CW];
    return longint'(word);
  endfunction

  function automatic longint pole_of(logic [PK_POLES*PK_POLE_W-1:0] poles, int index);
    logic signed [PK_POLE_W-1:0] word;
    word = poles[index*PK_POLE_W+:PK_POLE_W];
    return longint'(word);
  endfunction

  function automatic int level_of(int sym);
    return 2 * sym - 7;
  endfunction

  function automatic int rand_int(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic longint rand_long(longint low, longint high);
    longint span;
    span = high - low + 1;
    return low + longint'({$urandom, $urandom} % span);
  endfunction

  // D(i) of symbol number i, zero before the first symbol
  function automatic int level_at(int number);
    if (number < 0) return 0;
    return level_by_ord[number%ORD_RING];
  endfunction

  // Sum of taps 2..16 with the model history, before the tail
  function automatic longint fb_sum(int id);
    longint sum;
    sum = 0;
    for (int tap = 2; tap <= PK_DFE_TAPS; tap++) begin
      if (slot[id].mask[tap-1]) begin
        sum += 2 * coef_of(slot[id].coef, tap) * longint'(model_history[tap-1]);
      end
    end
    return sum;
  endfunction

  function automatic longint model_q(int id);
    return sat_to(fb_sum(id) + slot[id].tail, PK_LOOP_W);
  endfunction

  function automatic longint model_b1(int id);
    if (!slot[id].mask[0]) return 0;
    return 2 * coef_of(slot[id].coef, 1) * longint'(model_history[0]);
  endfunction

  // TAIL MODEL
  // One update per symbol with the window values of its slot:
  //   s = sat(rnd(p s[k-1], 22) + X 2^16, 32) or sat(rnd(-a1 s[k-1] - a2 s[k-2], 22) + X 2^(16 - B), 32)
  //   o = rnd(g s, 17), for the biquad rnd(g s, 17 - B), T = sum of o
  function automatic void model_tails(int id, longint pre_cycle, bit short_spacing);
    tail_exp_t x;
    longint raw, s, acc, total;
    int start, level, limit, shift;
    bit enabled, hit;
    logic [PK_REG_W-1:0] config_word;

    config_word = slot[id].tail_cfg;
    limit = int'(config_word[PK_TAIL_SAT_LIMIT_LSB+:PK_TAIL_SAT_LIMIT_W]);
    total = 0;
    x = '0;
    x.pre = pre_cycle;

    for (int i = 0; i < PK_TAILS; i++) begin
      enabled = config_word[PK_TAIL_T1_EN+i];
      if (i == PK_TAILS - 1 && BIQUAD == 0) enabled = 0;
      start = int'(config_word[PK_TAIL_N1_LSB+PK_TAIL_N_W*i+:PK_TAIL_N_W]) + 1;
      if (!enabled) begin
        tail_s[i] = 0;
        if (i == PK_TAILS - 1) tail_s_old = 0;
        tail_run[i] = 0;
        continue;
      end

      cov_tail_on[i]++;
      cov_tail_start[start-1]++;
      if (short_spacing) cov_tail_short++;
      level = level_at(slot[id].ord - start - 1);
      shift = 0;
      if (i == PK_TAILS - 1) begin
        shift = int'(config_word[PK_TAIL_BQ_SHIFT_LSB+:PK_BQ_SHIFT_W]);
        cov_tail_shift[shift]++;
      end
      if (i < PK_TAILS - 1) begin
        acc = pole_of(slot[id].pole, i) * tail_s[i];
        if (pole_of(slot[id].pole, i) > POLE_ONE || pole_of(slot[id].pole, i) < -POLE_ONE) begin
          cov_tail_outside++;
        end
      end else begin
        acc = -pole_of(slot[id].pole, 2) * tail_s[i] - pole_of(slot[id].pole, 3) * tail_s_old;
      end
      raw = rnd_by(acc, PK_POLE_F) + longint'(level) * (longint'(1) <<< (PK_STATE_F - shift));
      s = sat_to(raw, PK_STATE_W);
      x.state[i*PK_STATE_W+:PK_STATE_W] = PK_STATE_W'(s);
      total += rnd_by(gain_of(slot[id].gain, i) * s, PK_GAIN_CF - shift);

      hit = 0;
      if (s != raw) begin
        x.sat = 1;
        if (shift != 0) cov_tail_shift_sat++;
        tail_run[i] = (tail_run[i] < 255) ? tail_run[i] + 1 : 255;
        if (limit == 0) cov_tail_sat_watch_off++;
        if (limit != 0 && tail_run[i] >= limit) begin
          hit = 1;
          tail_run[i] = 0;
          x.clear[i] = 1'b1;
          x.rb = 1;
          cov_tail_clear[i]++;
          if (limit == 1) cov_tail_clear_first++;
        end
      end else begin
        if (tail_run[i] > 0 && limit != 0) cov_tail_run_broken++;
        tail_run[i] = 0;
      end

      if (i == PK_TAILS - 1) tail_s_old = hit ? 0 : tail_s[i];
      tail_s[i] = hit ? 0 : s;
    end

    if (x.sat) cov_tail_sat++;
    slot[id].tail = total;
    tail_q.push_back(x);
  endfunction

  // Decides symbol slot id with y, mode and reference, and queues the port values
  function automatic void model_symbol(int id, longint y, logic [1:0] mode, logic [2:0] ref_sym,
                                       longint due);
    longint q_raw, q, b1_term, z_raw, z, e_raw, e, d8;
    int d2, sym, ref_level;
    exp_t x;

    q_raw = fb_sum(id) + slot[id].tail;
    q = sat_to(q_raw, PK_LOOP_W);
    b1_term = model_b1(id);
    z_raw = y - q - b1_term;
    z = sat_to(z_raw, PK_LOOP_W);

    d8 = (z + 8 * LU) >>> (PK_LOOP_F + 1);
    if (d8 < 0) d8 = 0;
    if (d8 > 7) d8 = 7;
    d2 = (z >= 0) ? 6 : 1;

    case (mode)
      PK_MODE_DATA: begin
        sym = int'(d8);
        ref_level = level_of(int'(d8));
      end
      PK_MODE_TRAIN: begin
        sym = d2;
        ref_level = level_of(int'(ref_sym));
      end
      default: begin
        sym = d2;
        ref_level = level_of(d2);
      end
    endcase

    e_raw = z - longint'(ref_level) * LU;
    e = sat_to(e_raw, PK_LOOP_W);

    x.due = due;
    x.symbol = 3'(sym);
    x.soft_port = 12'(sat_to(rnd_by(z, RND_SHIFT), PK_SOFT_W));
    x.error = 12'(sat_to(rnd_by(e, RND_SHIFT), PK_SOFT_W));
    x.err_loop = 24'(e);
    x.z_loop = 24'(z);
    x.level = 4'(ref_level);
    x.sat = (q != q_raw) || (z != z_raw) || (e != e_raw);
    exp_q.push_back(x);

    if (model_history[0] != 0) cov_b1_level[(model_history[0]+7)/2]++;
    for (int i = PK_DFE_TAPS - 1; i > 0; i--) model_history[i] = model_history[i-1];
    model_history[0] = ref_level;
    level_by_ord[slot[id].ord%ORD_RING] = ref_level;

    cov_mode[mode]++;
    if (mode == PK_MODE_DATA) cov_d8[int'(d8)]++;
    if (q != q_raw) cov_qsat++;
    if (z != z_raw) cov_zsat++;
    if (e != e_raw) cov_esat++;
    if (slot[id].mask != 16'hffff) cov_masked++;
  endfunction

  function automatic bit symbols_pending();
    for (int i = 0; i < RING; i++) begin
      if (event_pre[i] != 0 || event_fin[i] != 0 || event_ffe[i] != 0) return 1;
    end
    return 0;
  endfunction

  function automatic void clear_model();
    exp_q.delete();
    tail_q.delete();
    for (int i = 0; i < PK_DFE_TAPS; i++) model_history[i] = 0;
    for (int i = 0; i < ORD_RING; i++) level_by_ord[i] = 0;
    for (int i = 0; i < PK_TAILS; i++) begin
      tail_s[i]   = 0;
      tail_run[i] = 0;
    end
    tail_s_old = 0;
    ord_next   = 0;
    for (int i = 0; i < RING; i++) begin
      event_pre[i] = 0;
      event_fin[i] = 0;
      event_ffe[i] = 0;
      event_boundary[i] = 0;
    end
    sym_index  = 0;
    last_short = 0;
    last_pre   = -1000;
    lead_skip  = rand_int(0, 3);
  endfunction

  // STIMULUS CHOICES
  function automatic logic [17:0] new_coef(coef_kind_e kind);
    coef_kind_e use_kind;
    int pick;
    use_kind = kind;
    if (kind == COEF_MIXED) use_kind = coef_kind_e'($urandom_range(2));
    case (use_kind)
      COEF_SMALL: return 18'(rand_int(-4096, 4095));
      COEF_FULL:  return 18'($urandom);
      default: begin
        pick = $urandom_range(6);
        case (pick)
          0: return 18'h20000;
          1: return 18'h1ffff;
          2: return 18'h00000;
          3: return 18'h3ffff;
          4: return 18'h00001;
          default: return 18'($urandom);
        endcase
      end
    endcase
  endfunction

  function automatic longint signed_pick(longint magnitude);
    return ($urandom_range(1) == 0) ? magnitude : -magnitude;
  endfunction

  // First-order pole in S24F22
  function automatic logic [23:0] new_pole(tail_kind_e kind);
    int pick;
    case (kind)
      TAIL_STABLE: return 24'(signed_pick(rand_long(0, POLE_ONE - (POLE_ONE >> 10))));
      TAIL_SAT: return 24'(signed_pick(rand_long(POLE_ONE + (POLE_ONE >> 1), 2 * POLE_ONE - 1)));
      default: begin
        pick = $urandom_range(7);
        case (pick)
          0: return 24'(signed_pick(POLE_ONE - rand_long(0, 64)));
          1: return 24'(signed_pick(POLE_ONE + rand_long(0, 64)));
          2: return 24'h3F_FC00;
          3: return 24'h7F_FFFF;
          4: return 24'h80_0000;
          5: return 24'(signed_pick(rand_long(POLE_ONE - (POLE_ONE >> 6), POLE_ONE)));
          default: return 24'($urandom);
        endcase
      end
    endcase
  endfunction

  // Biquad a1 and a2 (z^2 + a1 z + a2) in S24F22, a1 in the upper half
  function automatic logic [47:0] new_biquad(tail_kind_e kind);
    longint a1, a2, bound;
    int pick;
    case (kind)
      TAIL_STABLE: begin
        a2 = rand_long(-(POLE_ONE * 15) / 16, (POLE_ONE * 15) / 16);
        bound = ((POLE_ONE + a2) * 63) / 64;
        a1 = rand_long(-bound, bound);
      end
      TAIL_SAT: begin
        pick = $urandom_range(1);
        if (pick == 0) begin
          a2 = rand_long(POLE_ONE + (POLE_ONE >> 1), 2 * POLE_ONE - 1);
          a1 = rand_long(-POLE_ONE, POLE_ONE);
        end else begin
          a2 = rand_long(-(POLE_ONE >> 2), POLE_ONE >> 2);
          a1 = signed_pick(rand_long(POLE_ONE + (POLE_ONE >> 1), 2 * POLE_ONE - 1));
        end
      end
      default: begin
        pick = $urandom_range(5);
        case (pick)
          0: begin
            a2 = POLE_ONE - rand_long(1, 64);
            a1 = signed_pick(POLE_ONE + a2 - rand_long(0, 64));
          end
          1: begin
            a2 = POLE_ONE - rand_long(0, 4096);
            a1 = signed_pick(rand_long(0, 2 * POLE_ONE - 1));
          end
          2: begin
            a2 = -(POLE_ONE - rand_long(1, 64));
            a1 = signed_pick(rand_long(0, 64));
          end
          3: begin
            a2 = longint'($signed(24'h7F_FFFF));
            a1 = longint'($signed(24'h80_0000));
          end
          default: begin
            a2 = longint'($signed(24'($urandom)));
            a1 = longint'($signed(24'($urandom)));
          end
        endcase
      end
    endcase
    return {24'(a2), 24'(a1)};
  endfunction

  function automatic logic [17:0] new_gain();
    int pick;
    if (gain_full) begin
      pick = $urandom_range(5);
      case (pick)
        0: return 18'h20000;
        1: return 18'h1ffff;
        default: return 18'($urandom);
      endcase
    end
    return 18'(rand_int(-4096, 4095));
  endfunction

  function automatic logic [7:0] new_limit(tail_kind_e kind);
    int pick;
    pick = $urandom_range(9);
    if (kind == TAIL_SAT) begin
      case (pick)
        0, 1: return 8'd0;
        2: return 8'd1;
        3: return 8'd2;
        4: return 8'd3;
        5: return 8'd5;
        6: return 8'd8;
        7: return 8'd255;
        default: return 8'(rand_int(2, 12));
      endcase
    end
    case (pick)
      0, 1, 2: return 8'd0;
      3: return 8'd1;
      4: return 8'd255;
      default: return 8'(rand_int(1, 20));
    endcase
  endfunction

  function automatic tail_kind_e section_kind(tail_kind_e kind);
    if (kind == TAIL_SAT && $urandom_range(4) == 0) return TAIL_STABLE;
    return kind;
  endfunction

  function automatic void new_tails();
    tail_kind_e kind;
    logic [PK_REG_W-1:0] word;
    kind = tail_kind;
    if (kind == TAIL_MIXED) kind = tail_kind_e'(rand_int(TAIL_STABLE, TAIL_SAT));
    for (int i = 0; i < PK_TAILS; i++) gain_now[i*PK_GAIN_CW+:PK_GAIN_CW] = new_gain();
    // A stable section now and then ends a saturation run below the limit
    pole_now[0*PK_POLE_W+:PK_POLE_W] = new_pole(section_kind(kind));
    pole_now[1*PK_POLE_W+:PK_POLE_W] = new_pole(section_kind(kind));
    pole_now[2*PK_POLE_W+:2*PK_POLE_W] = new_biquad(section_kind(kind));
    word = '0;
    for (int i = 0; i < PK_TAILS; i++)
    word[PK_TAIL_N1_LSB+PK_TAIL_N_W*i+:PK_TAIL_N_W] = 4'($urandom);
    if ($urandom_range(2) == 0) word[PK_TAIL_N1_LSB+:PK_TAIL_N_W] = 4'hf;
    if (tail_kind != TAIL_OFF) begin
      word[PK_TAIL_T1_EN] = $urandom_range(7) != 0;
      word[PK_TAIL_T2_EN] = $urandom_range(7) != 0;
      word[PK_TAIL_TB_EN] = $urandom_range(7) != 0;
    end
    word[PK_TAIL_SAT_LIMIT_LSB+:PK_TAIL_SAT_LIMIT_W] = new_limit(kind);
    if ($urandom_range(2) != 0) word[PK_TAIL_BQ_SHIFT_LSB+:PK_BQ_SHIFT_W] = 4'($urandom);
    tail_cfg_now = word;
  endfunction

  function automatic void new_bank();
    int pick;
    for (int tap = 1; tap <= PK_DFE_TAPS; tap++) begin
      coef_now[(tap-1)*PK_DFE_CW+:PK_DFE_CW] = new_coef(coef_kind);
    end
    if (!mask_random) begin
      mask_now = 16'hffff;
    end else begin
      pick = $urandom_range(9);
      case (pick)
        0, 1, 2: mask_now = 16'hffff;
        3: mask_now = 16'h0000;
        4: mask_now = 16'(1) << $urandom_range(15);
        default: mask_now = 16'($urandom);
      endcase
    end
    new_tails();
  endfunction

  function automatic int next_spacing();
    int pick;
    if (!spacing_mix) return 32;
    pick = $urandom_range(3);
    if (pick == 0 && !last_short) begin
      last_short = 1;
      cov_short++;
      return 16;
    end
    last_short = 0;
    if (pick == 1) begin
      cov_long++;
      return 48;
    end
    return 32;
  endfunction

  function automatic longint corner_z(logic [1:0] mode, int ref_level);
    int pick;
    pick = $urandom_range(7);
    case (pick)
      0: return longint'(2 * rand_int(1, 7) - 8) * LU + rand_int(-1, 1);
      1: return longint'(rand_int(-2100, 2100)) * 256 + rand_int(-129, -127);
      2: return longint'(rand_int(-2100, 2100)) * 256 + rand_int(126, 128);
      3: begin
        if ($urandom_range(1) == 0) return LOOP_MAX + rand_int(-1, 1);
        return LOOP_MIN + rand_int(-1, 1);
      end
      4: begin
        if (mode != PK_MODE_TRAIN || ref_level == 0) return LOOP_MAX;
        if (ref_level < 0) return LOOP_MAX + 1 + longint'(ref_level) * LU - rand_int(0, 1);
        return LOOP_MIN + longint'(ref_level) * LU - rand_int(0, 1);
      end
      5: return longint'(rand_int(-1, 1));
      6: begin
        if ($urandom_range(1) == 0) return longint'(2047) * 256 + rand_int(126, 129);
        return -longint'(2048) * 256 + rand_int(-130, -126);
      end
      default: return longint'($signed(24'($urandom)));
    endcase
  endfunction

  function automatic logic [2:0] prbs_symbol();
    logic bit_next;
    bit_next = prbs[14] ^ prbs[13];
    prbs = {prbs[13:0], bit_next};
    return bit_next ? 3'd6 : 3'd1;
  endfunction

  function automatic void set_phase(int number);
    phase = number;
    spacing_mix = 1;
    coef_kind = COEF_SMALL;
    mask_random = 1;
    z_kind = Z_LEVELS;
    modes_mixed = 1;
    restart_permille = 2;
    change_percent = 100;
    tail_kind = TAIL_MIXED;
    gain_full = 0;
    case (number)
      0: begin
        spacing_mix = 0;
        mask_random = 0;
        modes_mixed = 0;
        restart_permille = 0;
        change_percent = 20;
        tail_kind = TAIL_OFF;
      end
      1: tail_kind = TAIL_STABLE;
      2: begin
        coef_kind = COEF_FULL;
        z_kind = Z_RANDOM;
        gain_full = 1;
      end
      3: begin
        coef_kind = COEF_MIXED;
        z_kind = Z_CORNER;
        tail_kind = TAIL_NEAR;
      end
      4: begin
        coef_kind = COEF_MIXED;
        z_kind = Z_RANDOM;
        restart_permille = 100;
      end
      5: begin
        reset_req = 1;
        restart_permille = 20;
        change_percent = 30;
        tail_kind = TAIL_SAT;
      end
      6: begin
        coef_kind = COEF_MIXED;
        z_kind = Z_CORNER;
        restart_permille = 20;
        change_percent = 50;
        tail_kind = TAIL_SAT;
        gain_full = 1;
      end
      7: begin
        change_percent = 10;
        tail_kind = TAIL_SAT;
      end
      default: begin
        change_percent = 30;
        tail_kind = TAIL_NEAR;
        gain_full = 1;
      end
    endcase
    $display("phase %0d from cycle %0d", number, cyc);
  endfunction

  // CHECKS
  function automatic void fail(string what);
    n_fail++;
    if (n_print < MAX_PRINT) begin
      n_print++;
      $display("FAIL cycle %0d: %s", cyc, what);
    end
  endfunction

  function automatic exp_t port_sample();
    exp_t x;
    x.due = cyc;
    x.symbol = dec_symbol;
    x.soft_port = dec_soft;
    x.error = dec_error;
    x.err_loop = dfe_err_loop;
    x.z_loop = dfe_z_loop;
    x.level = dfe_fb_level;
    x.sat = dfe_sat_evt;
    return x;
  endfunction

  function automatic string values_text(exp_t x);
    int soft_int, error_int, e_int, z_int, level_int;
    soft_int  = int'($signed(x.soft_port));
    error_int = int'($signed(x.error));
    e_int     = int'($signed(x.err_loop));
    z_int     = int'($signed(x.z_loop));
    level_int = int'($signed(x.level));
    return $sformatf(
        "d %0d soft %0d error %0d e %0d z %0d level %0d sat %0d",
        x.symbol,
        soft_int,
        error_int,
        e_int,
        z_int,
        level_int,
        x.sat
    );
  endfunction

  function automatic bit ports_equal(exp_t x);
    return dec_symbol == x.symbol && dec_soft == x.soft_port && dec_error == x.error
        && dfe_err_loop == x.err_loop && dfe_z_loop == x.z_loop && dfe_fb_level == x.level;
  endfunction

  function automatic string states_text(logic [PK_TAILS*PK_STATE_W-1:0] states,
                                        logic [PK_TAILS-1:0] clears);
    return $sformatf(
        "s1 %0d s2 %0d sb %0d clear %03b",
        $signed(
            states[0+:PK_STATE_W]
        ),
        $signed(
            states[PK_STATE_W+:PK_STATE_W]
        ),
        $signed(
            states[2*PK_STATE_W+:PK_STATE_W]
        ),
        clears
    );
  endfunction

  // Tail events of a symbol whose span has passed
  function automatic void tail_retire(longint now);
    tail_exp_t x;
    while (tail_q.size() > 0 && now > tail_q[0].pre + TAIL_SPAN) begin
      x = tail_q.pop_front();
      if (x.seen_valid != 1)
        fail($sformatf("%0d tail valid pulses for pre %0d", x.seen_valid, x.pre));
      if (x.seen_sat != int'(x.sat)) begin
        fail($sformatf(
             "%0d tail saturation events for pre %0d, expected %0d", x.seen_sat, x.pre, x.sat));
      end
      if (x.seen_rb != int'(x.rb)) begin
        fail($sformatf("%0d rollback requests for pre %0d, expected %0d", x.seen_rb, x.pre, x.rb));
      end
    end
  endfunction

  function automatic void tail_monitor();
    bit active;
    tail_retire(cyc);
    active = tail_q.size() > 0 && cyc >= tail_q[0].pre;
    if (dfe_tail_valid) begin
      if (!active) begin
        fail("dfe_tail_valid outside a symbol span");
      end else begin
        tail_q[0].seen_valid++;
        if (dfe_tail_state == tail_q[0].state && dfe_tail_clear == tail_q[0].clear) begin
          n_pass++;
          n_tail++;
        end else begin
          fail({
               "tail ",
               states_text(dfe_tail_state, dfe_tail_clear),
               ", expected ",
               states_text(tail_q[0].state, tail_q[0].clear)
               });
        end
      end
    end
    if (dfe_tail_sat_evt) begin
      if (!active) fail("dfe_tail_sat_evt outside a symbol span");
      else tail_q[0].seen_sat++;
    end
    if (dfe_tail_rb_req) begin
      if (!active) begin
        fail("dfe_tail_rb_req outside a symbol span");
      end else begin
        tail_q[0].seen_rb++;
        if (cyc < tail_q[0].pre + RB_FIRST || cyc > tail_q[0].pre + RB_LAST) begin
          fail($sformatf("dfe_tail_rb_req %0d cycles after pre", cyc - tail_q[0].pre));
        end
      end
    end
  endfunction

  function automatic void monitor();
    exp_t x;
    if (cyc == 0) return;
    if (!rst_n) begin
      if (dec_strobe || dec_symbol != 0 || dec_soft != 0 || dec_error != 0) begin
        fail("decision ports not low in reset");
      end
      if (dfe_tail_valid || dfe_tail_sat_evt || dfe_tail_rb_req || dfe_tail_state != 0) begin
        fail("tail ports not low in reset");
      end
      return;
    end
    if (dec_strobe) begin
      if (exp_q.size() == 0 || exp_q[0].due != cyc) begin
        fail("unexpected dec_strobe");
      end else begin
        x = exp_q.pop_front();
        if (ports_equal(x) && dfe_sat_evt == x.sat) begin
          n_pass++;
          n_dec++;
        end else begin
          fail({"ports ", values_text(port_sample()), ", expected ", values_text(x)});
        end
        held = x;
      end
    end else begin
      if (exp_q.size() > 0 && exp_q[0].due == cyc) begin
        fail("dec_strobe missing");
        void'(exp_q.pop_front());
      end
      if (dfe_sat_evt) fail("dfe_sat_evt without dec_strobe");
      if (!ports_equal(held)) fail("decision ports changed without dec_strobe");
    end
    if (exp_q.size() > 0 && exp_q[0].due <= cyc) begin
      fail("expected decision overdue");
      void'(exp_q.pop_front());
    end
    tail_monitor();
    if (dp_restart) held = '0;
  endfunction

  // PER-CYCLE DRIVER
  // At each edge the cycle that ends is checked and the inputs of the next one
  // are chosen. The tail model runs when a pre is driven and the loop model
  // when its ffe_valid is driven.
  always @(posedge clk) begin
    longint n;
    int r, id;
    logic rst_n_next, restart_next, restart_after, pre_next, fin_next, ffe_next;
    logic [23:0] y_next;
    logic [7:0] number_next;
    logic [1:0] mode_next;
    logic [2:0] ref_next;
    longint y_target;

    if (!done) begin
      monitor();

      n = cyc + 1;
      r = int'(n % RING);
      rst_n_next = 1'b1;
      restart_next = 1'b0;
      pre_next = 1'b0;
      fin_next = 1'b0;
      ffe_next = 1'b0;
      y_next = 24'($urandom);
      number_next = 8'($urandom);
      mode_next = 2'($urandom);
      ref_next = 3'($urandom);

      if (reset_req) begin
        reset_req  = 0;
        reset_left = rand_int(2, 5);
        cov_reset++;
      end

      if (reset_left > 0) begin
        reset_left--;
        rst_n_next = 1'b0;
        clear_model();
        held = '0;
        restart_from = 0;
        restart_to = 0;
        if (reset_left == 0) begin
          if ($urandom_range(1) == 0) begin
            restart_from = n + 1;
            restart_to = n + 1 + rand_int(1, 4);
            next_pre = restart_to + rand_int(0, 20);
          end else begin
            next_pre = n + rand_int(1, 20);
          end
        end
      end else begin
        restart_next = (n >= restart_from) && (n < restart_to);
        if (restart_next && n == restart_from) begin
          cov_restart++;
          if (exp_q.size() > 0 || symbols_pending()) cov_restart_busy++;
          if (tail_q.size() > 0 && tail_cfg_now[PK_TAIL_TB_EN:PK_TAIL_T1_EN] != 0) begin
            cov_tail_restart_busy++;
          end
          pre_next = event_pre[r] != 0;
          fin_next = event_fin[r] != 0;
          ffe_next = event_ffe[r] != 0;
          clear_model();
        end
        if (restart_next) begin
          if ($urandom_range(3) == 0) new_bank();
          next_pre = restart_to + rand_int(0, 40);
        end else begin
          if (event_boundary[r] && $urandom_range(99) < change_percent) new_bank();
          event_boundary[r] = 0;

          if (running && n == next_pre) begin
            id = slot_next;
            slot_next = (slot_next + 1) % SLOTS;
            event_pre[r] = id + 1;
            event_fin[(n+PK_T_PRE)%RING] = id + 1;
            if (lead_skip > 0) begin
              lead_skip--;
              cov_uncomputed++;
            end else begin
              event_ffe[(n+PK_T_PRE+4)%RING] = id + 1;
            end
            event_boundary[(n+PK_WIN_LEN)%RING] = 1;
            next_pre = n + next_spacing();
            if (restart_to <= n && $urandom_range(999) < restart_permille) begin
              restart_from = n + rand_int(1, 30);
              restart_to   = restart_from + rand_int(1, 6);
            end
            symbols_scheduled++;
            if (symbols_scheduled % PHASE_SYMS == 0) begin
              if (phase + 1 < N_PHASES) set_phase(phase + 1);
              else running = 0;
            end
          end

          if (event_pre[r] != 0) begin
            id = event_pre[r] - 1;
            pre_next = 1'b1;
            slot[id].coef = coef_now;
            slot[id].mask = mask_now;
            slot[id].gain = gain_now;
            slot[id].pole = pole_now;
            slot[id].tail_cfg = tail_cfg_now;
            slot[id].ord = ord_next;
            level_by_ord[ord_next%ORD_RING] = 0;
            ord_next++;
            model_tails(id, n, n - last_pre == PK_T_PRE);
            last_pre = n;
          end

          if (event_fin[r] != 0) begin
            fin_next = 1'b1;
          end

          if (event_ffe[r] != 0) begin
            id = event_ffe[r] - 1;
            ffe_next = 1'b1;
            if (modes_mixed) mode_next = 2'($urandom_range(2));
            else mode_next = PK_MODE_DATA;
            if (mode_next == PK_MODE_TRAIN) begin
              if ($urandom_range(9) < 7) ref_next = prbs_symbol();
              else ref_next = 3'($urandom);
            end
            case (z_kind)
              Z_LEVELS: begin
                y_target = longint'(level_of($urandom_range(7))) * LU + rand_int(-40000, 40000);
              end
              Z_CORNER: begin
                if ($urandom_range(3) == 0) y_target = longint'(level_of($urandom_range(7))) * LU;
                else y_target = corner_z(mode_next, level_of(int'(ref_next)));
              end
              default: y_target = LOOP_MIN - 1;
            endcase
            if (y_target < LOOP_MIN) begin
              y_next = 24'($urandom);
            end else begin
              y_target = y_target + model_q(id) + model_b1(id);
              y_next   = 24'(sat_to(y_target, PK_LOOP_W));
            end
            number_next = 8'(2 * sym_index + 1);
            sym_index++;
            model_symbol(id, longint'($signed(y_next)), mode_next, ref_next, n + PK_T_DFE);
          end
        end
      end

      event_pre[r]  = 0;
      event_fin[r]  = 0;
      event_ffe[r]  = 0;

      // Restart is decided at least one edge ahead, so this is exact
      restart_after = (reset_left == 0) && (n + 1 >= restart_from) && (n + 1 < restart_to);

      rst_n <= rst_n_next;
      dp_restart <= restart_next;
      dp_restart_next <= restart_after;
      tr_sym_pre <= pre_next;
      tr_sym_fin <= fin_next;
      ffe_valid <= ffe_next;
      ffe_y <= y_next;
      ffe_num <= number_next;
      seq_mode <= mode_next;
      seq_ref_sym <= ref_next;
      bank_coef <= coef_now;
      cfg_mask <= mask_now;
      bank_gain <= gain_now;
      bank_pole <= pole_now;
      cfg_tail <= tail_cfg_now;

      cyc++;
      if (!running && exp_q.size() == 0 && tail_q.size() == 0 && n > next_pre + 64) finish_test();
      if (cyc > CYCLE_LIMIT) begin
        fail("cycle watchdog expired");
        finish_test();
      end
    end
  end

  // END OF TEST
  function automatic void require(string what, int count, int minimum);
    if (count < minimum) fail($sformatf("coverage: %s %0d, need %0d", what, count, minimum));
  endfunction

  function automatic void finish_test();
    done = 1;
    tail_retire(cyc + TAIL_SPAN + 1);
    $display("coverage: modes %0d/%0d/%0d, q/z/e saturation %0d/%0d/%0d, 16/48 spacings %0d/%0d",
             cov_mode[0], cov_mode[1], cov_mode[2], cov_qsat, cov_zsat, cov_esat, cov_short,
             cov_long);
    $display("coverage: restarts %0d (%0d in flight), resets %0d, masked symbols %0d", cov_restart,
             cov_restart_busy, cov_reset, cov_masked);
    $display("coverage: symbols not computed %0d", cov_uncomputed);
    $display("coverage: tail sections on %0d/%0d/%0d, at 16-cycle spacing %0d, poles outside %0d",
             cov_tail_on[0], cov_tail_on[1], cov_tail_on[2], cov_tail_short, cov_tail_outside);
    $display("coverage: tail saturation %0d (watch off %0d), runs below the limit %0d",
             cov_tail_sat, cov_tail_sat_watch_off, cov_tail_run_broken);
    $display("coverage: tail clears %0d/%0d/%0d, at limit 1 %0d", cov_tail_clear[0],
             cov_tail_clear[1], cov_tail_clear[2], cov_tail_clear_first);
    $display("coverage: restarts with tails on %0d, tail checks %0d, decisions %0d",
             cov_tail_restart_busy, n_tail, n_dec);
    $display("coverage: biquad updates at shifts 0, 1, 15: %0d/%0d/%0d, saturated with a shift %0d",
             cov_tail_shift[0], cov_tail_shift[1], cov_tail_shift[15], cov_tail_shift_sat);
    require("BLIND symbols", cov_mode[0], 1000);
    require("TRAIN symbols", cov_mode[1], 1000);
    require("DATA symbols", cov_mode[2], 1000);
    for (int d = 0; d < 8; d++) require($sformatf("DATA decisions %0d", d), cov_d8[d], 50);
    for (int i = 0; i < 8; i++) require($sformatf("b1 level %0d", 2 * i - 7), cov_b1_level[i], 50);
    require("q saturations", cov_qsat, 20);
    require("z saturations", cov_zsat, 20);
    require("e saturations", cov_esat, 20);
    require("16-cycle spacings", cov_short, 500);
    require("48-cycle spacings", cov_long, 500);
    require("restarts", cov_restart, 50);
    require("restarts with symbols in flight", cov_restart_busy, 200);
    require("resets", cov_reset, 2);
    require("masked symbols", cov_masked, 1000);
    require("symbols not computed", cov_uncomputed, 100);
    require("first-order section 1 on", cov_tail_on[0], 2000);
    require("first-order section 2 on", cov_tail_on[1], 2000);
    if (BIQUAD != 0) require("biquad on", cov_tail_on[2], 2000);
    for (int i = 0; i < PK_DFE_TAPS; i++)
    require($sformatf("start count %0d", i + 1), cov_tail_start[i], 50);
    require("tail updates at 16-cycle spacing", cov_tail_short, 500);
    require("first-order poles outside the unit circle", cov_tail_outside, 200);
    require("symbols with tail saturation", cov_tail_sat, 500);
    require("tail saturation with the watch off", cov_tail_sat_watch_off, 100);
    require("section 1 clears", cov_tail_clear[0], 20);
    require("section 2 clears", cov_tail_clear[1], 20);
    if (BIQUAD != 0) require("biquad clears", cov_tail_clear[2], 20);
    if (BIQUAD != 0) begin
      for (int b = 0; b < 16; b++)
      require($sformatf("biquad updates at shift %0d", b), cov_tail_shift[b], 100);
      require("biquad saturation with a shift", cov_tail_shift_sat, 50);
    end
    require("clears at limit 1", cov_tail_clear_first, 5);
    require("saturation runs ended below the limit", cov_tail_run_broken, 20);
    require("restarts with tails on", cov_tail_restart_busy, 20);
    require("checked decisions", n_dec, N_PHASES * PHASE_SYMS / 2);
    require("checked tail states", n_tail, N_PHASES * PHASE_SYMS / 2);
    if (u_dut.u_chk.chk_fail_count != 0) begin
      fail($sformatf("%0d checker assertion failures", u_dut.u_chk.chk_fail_count));
    end
    $display("%0d passed, %0d failed", n_pass, n_fail);
    tb_dfe_exit(n_fail == 0 ? 0 : 1);
  endfunction

  initial begin
    void'($urandom(SEED));
    rst_n = 1'b0;
    dp_restart = 1'b0;
    dp_restart_next = 1'b0;
    tr_sym_pre = 1'b0;
    tr_sym_fin = 1'b0;
    ffe_valid = 1'b0;
    ffe_y = '0;
    ffe_num = '0;
    cfg_tail = '0;
    cfg_mask = '0;
    bank_coef = '0;
    bank_gain = '0;
    bank_pole = '0;
    seq_mode = '0;
    seq_ref_sym = '0;
    cyc = 0;
    done = 0;
    running = 1;
    slot_next = 0;
    symbols_scheduled = 0;
    n_pass = 0;
    n_fail = 0;
    n_print = 0;
    n_dec = 0;
    n_tail = 0;
    held = '0;
    prbs = 15'h7fff;
    restart_from = 0;
    restart_to = 0;
    reset_req = 1;
    reset_left = 0;
    next_pre = 0;
    clear_model();
    for (int i = 0; i < 3; i++) cov_mode[i] = 0;
    for (int i = 0; i < 8; i++) begin
      cov_d8[i] = 0;
      cov_b1_level[i] = 0;
    end
    cov_qsat = 0;
    cov_zsat = 0;
    cov_esat = 0;
    cov_short = 0;
    cov_long = 0;
    cov_restart = 0;
    cov_restart_busy = 0;
    cov_reset = 0;
    cov_masked = 0;
    cov_uncomputed = 0;
    for (int i = 0; i < PK_TAILS; i++) begin
      cov_tail_on[i] = 0;
      cov_tail_clear[i] = 0;
    end
    for (int i = 0; i < PK_DFE_TAPS; i++) cov_tail_start[i] = 0;
    cov_tail_short = 0;
    cov_tail_sat = 0;
    cov_tail_sat_watch_off = 0;
    cov_tail_clear_first = 0;
    cov_tail_run_broken = 0;
    cov_tail_outside = 0;
    cov_tail_restart_busy = 0;
    for (int b = 0; b < 16; b++) cov_tail_shift[b] = 0;
    cov_tail_shift_sat = 0;
    set_phase(0);
    new_bank();
  end

endmodule
