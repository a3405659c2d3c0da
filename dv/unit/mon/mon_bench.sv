// Directed and random tests of pk_mon against a behavioural model of the bank rules.
module mon_bench #(
    parameter int BIQUAD_ENABLE = 1,
    parameter int unsigned SEED = 1,
    parameter int SOAK_CYCLES = 40000
) (
    input  logic clk,
    output logic finished,
    output int   passed,
    output int   failed
);

  `include "pk_defs.vh"
  `include "pk_regmap.vh"

  localparam int RMAX_W = 22;
  localparam int BK_GB = PK_BK_GAIN + 2;
  localparam longint SCALE = 64'sd4194304;  // 2^22
  localparam longint POLE_MAX = 64'sd8388607;
  localparam longint POLE_MIN = -64'sd8388608;
  localparam logic [RMAX_W-1:0] RMAX_MIN = 22'h20_0000;
  localparam logic [PK_MSE_W-1:0] MSE_RESET = 24'h3F_FFFF;
  localparam longint DEC_DELAY = 25;  // pre strobe to the MSE update of its symbol
  localparam longint COMMIT_CYCLES = 8;
  localparam longint RMAX_BUDGET = 64;
  localparam int MAX_REPORTS = 12;
  localparam int WR_LANES = PK_ADAPT_LANES;
  localparam longint PROP_READY = 11;  // adapt_prop to the first boundary that can apply it

  localparam int SYM_OFF = 0;
  localparam int SYM_32 = 1;
  localparam int SYM_MIX = 2;
  localparam int SYM_48 = 3;
  localparam int SYM_SHORT = 4;  // 16 and 48 in turn

  localparam int MSE_HIGH = 0;
  localparam int MSE_LOW = 1;
  localparam int MSE_MOSTLY_LOW = 2;
  localparam int MSE_RANDOM = 3;

  // Proposal stimulus of the stand-in adaptation engine
  localparam int ENG_OFF = 0;
  localparam int ENG_PASS = 1;
  localparam int ENG_PROJECT = 2;
  localparam int ENG_HARD = 3;  // fails its retest, which the a1 clamp rules out
  localparam int ENG_RANDOM = 4;
  localparam int ENG_WORDS = 5;  // no pole written
  localparam int ENG_BOUND = 6;  // a2 at or past its negative bound, a1 pushed out

  // Bank loads that can meet an rmax change
  localparam int LOAD_RB = 0;
  localparam int LOAD_COMMIT = 1;
  localparam int LOAD_TAKE = 2;
  localparam int LOAD_PROMOTE = 3;
  localparam int LOAD_PROP = 4;
  localparam int LOAD_KINDS = 5;

  typedef logic [PK_BANK_W-1:0] bank_t;

  // DUT PORTS
  logic rst_n;
  logic dp_restart;
  logic tr_sym_pre;
  bank_t regs_shadow;
  logic regs_commit_req;
  logic regs_capture_req;
  logic regs_rollback_req;
  logic regs_rmax_wr;
  logic [RMAX_W-1:0] regs_rmax;
  logic [PK_FFE_TAPS-1:0] regs_ffe_mask;
  logic [PK_DFE_TAPS-1:0] regs_dfe_mask;
  logic [31:0] regs_tail_cfg;
  logic cfg_snap_en;
  logic [PK_MSE_W-1:0] cfg_thr_snap;
  logic [15:0] cfg_snap_count;
  logic [3:0] cfg_mse_shift;
  logic [PK_SEQ_W-1:0] seq_state;
  logic [PK_MSE_W-1:0] seq_mse;
  logic seq_mse_valid;
  logic seq_lock;
  logic seq_rollback_req;
  logic cfg_reject_mode;
  logic dfe_tail_rb_req;
  logic [WR_LANES-1:0] adapt_wr_en;
  logic [WR_LANES*PK_BANK_AW-1:0] adapt_wr_idx;
  logic [WR_LANES*PK_WORD_W-1:0] adapt_wr_data;
  logic adapt_prop;
  bank_t mon_bank_a;
  logic [PK_FFE_TAPS-1:0] mon_ffe_mask;
  logic [PK_DFE_TAPS-1:0] mon_dfe_mask;
  logic [31:0] mon_tail_cfg;
  logic [RMAX_W-1:0] mon_rmax;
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
  logic [PK_MSE_W-1:0] mon_good_mse;
  logic mon_capture_take;
  bank_t mon_capture_bank;
  logic mon_bnd;
  logic mon_rb_land;
  logic mon_prop_take;
  logic mon_a_reload;
  logic evt_project;
  logic evt_reject;

  pk_mon #(
      .BIQUAD_ENABLE(BIQUAD_ENABLE)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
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
      .cfg_snap_en       (cfg_snap_en),
      .cfg_thr_snap      (cfg_thr_snap),
      .cfg_snap_count    (cfg_snap_count),
      .cfg_mse_shift     (cfg_mse_shift),
      .seq_state         (seq_state),
      .seq_mse           (seq_mse),
      .seq_mse_valid     (seq_mse_valid),
      .seq_lock          (seq_lock),
      .seq_rollback_req  (seq_rollback_req),
      .cfg_reject_mode   (cfg_reject_mode),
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
      .evt_project       (evt_project),
      .evt_reject        (evt_reject)
  );

  // BOOKKEEPING
  longint cyc = 0;  // number of the current cycle
  int errors = 0;
  int reports = 0;
  string test_name = "";

  task automatic fail_msg(input string msg);
    errors++;
    if (reports < MAX_REPORTS) begin
      reports++;
      $display("[bq%0d cycle %0d] %s: %s", BIQUAD_ENABLE, cyc, test_name, msg);
    end
  endtask

  function automatic int unsigned rnd(input int unsigned n);
    return (n <= 1) ? 0 : $urandom_range(n - 1, 0);
  endfunction

  // REFERENCE ARITHMETIC
  function automatic longint word_of(input bank_t bank, input int index);
    /* verilator no_inline_task */
    return longint'($signed(bank[index*PK_WORD_W+:PK_WORD_W]));
  endfunction

  function automatic bank_t with_word(input bank_t bank, input int index, input longint value);
    /* verilator no_inline_task */
    bank_t result;
    result = bank;
    result[index*PK_WORD_W+:PK_WORD_W] = value[PK_WORD_W-1:0];
    return result;
  endfunction

  function automatic bank_t with_poles(input bank_t bank, input longint p1, input longint p2,
                                       input longint a1, input longint a2);
    /* verilator no_inline_task */
    bank_t result;
    result = with_word(bank, PK_BK_P1, p1);
    result = with_word(result, PK_BK_P2, p2);
    result = with_word(result, PK_BK_A1, a1);
    result = with_word(result, PK_BK_A2, a2);
    return result;
  endfunction

  function automatic bank_t poles_of(input bank_t words, input bank_t poles);
    /* verilator no_inline_task */
    bank_t result;
    result = words;
    result[PK_BK_P1*PK_WORD_W+:PK_POLES*PK_WORD_W] = poles[PK_BK_P1*PK_WORD_W+:PK_POLES*PK_WORD_W];
    return result;
  endfunction

  function automatic longint mag(input longint value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic longint sign_of(input longint value);
    return (value < 0) ? -64'sd1 : ((value > 0) ? 64'sd1 : 64'sd0);
  endfunction

  function automatic longint floor_div(input longint num, input longint den);
    longint q;
    q = num / den;
    if ((num % den != 0) && (num < 0)) q = q - 1;
    return q;
  endfunction

  function automatic longint ceil_div(input longint num, input longint den);
    return -floor_div(-num, den);
  endfunction

  function automatic bank_t keep_words(input bank_t bank);
    /* verilator no_inline_task */
    bank_t result;
    result = bank;
    if (BIQUAD_ENABLE == 0) begin
      result = with_word(result, BK_GB, 0);
      result = with_word(result, PK_BK_A1, 0);
      result = with_word(result, PK_BK_A2, 0);
    end
    return result;
  endfunction

  function automatic bit ref_pass(input bank_t bank, input longint r);
    /* verilator no_inline_task */
    longint p1;
    longint p2;
    longint a1;
    longint a2;
    bit ok;
    p1 = word_of(bank, PK_BK_P1);
    p2 = word_of(bank, PK_BK_P2);
    a1 = word_of(bank, PK_BK_A1);
    a2 = word_of(bank, PK_BK_A2);
    ok = (mag(p1) <= r) && (mag(p2) <= r);
    if (BIQUAD_ENABLE != 0) begin
      ok = ok && (mag(a2) * SCALE < r * r);
      ok = ok && (mag(a1) * r < r * r + a2 * SCALE);
    end
    return ok;
  endfunction

  // Projection steps 1 to 3, before the retest
  function automatic bank_t ref_clamp(input bank_t bank, input longint r);
    /* verilator no_inline_task */
    longint p1;
    longint p2;
    longint a1;
    longint a2;
    longint inv;
    longint a1_mag;
    inv = (64'sd1 <<< 44) / r;
    p1  = word_of(bank, PK_BK_P1);
    p2  = word_of(bank, PK_BK_P2);
    a1  = word_of(bank, PK_BK_A1);
    a2  = word_of(bank, PK_BK_A2);
    if (mag(p1) > r) p1 = sign_of(p1) * r;
    if (mag(p2) > r) p2 = sign_of(p2) * r;
    if (BIQUAD_ENABLE != 0) begin
      if (mag(a2) * SCALE >= r * r) a2 = sign_of(a2) * (ceil_div(r * r, SCALE) - 1);
      if (mag(a1) * r >= r * r + a2 * SCALE) begin
        a1_mag = r + floor_div(a2 * inv, SCALE) - 2;
        if (a1_mag < 0) a1_mag = 0;
        a1 = sign_of(a1) * a1_mag;
      end
    end
    return with_poles(bank, p1, p2, a1, a2);
  endfunction

  function automatic bank_t ref_project(input bank_t bank, input longint r);
    /* verilator no_inline_task */
    bank_t result;
    result = ref_clamp(bank, r);
    if (!ref_pass(result, r)) result = with_poles(bank, 0, 0, 0, 0);
    return result;
  endfunction

  // STIMULUS HELPERS
  function automatic longint clamp_pole(input longint value);
    if (value > POLE_MAX) return POLE_MAX;
    if (value < POLE_MIN) return POLE_MIN;
    return value;
  endfunction

  function automatic longint rand_span(input longint lo, input longint hi);
    return lo + longint'($urandom_range(32'(hi - lo), 0));
  endfunction

  function automatic longint pick_pole(input longint limit);
    /* verilator no_inline_task */
    longint value;
    int unsigned choice;
    choice = rnd(6);
    case (choice)
      0: value = rand_span(-limit, limit);
      1: value = limit + rand_span(-2, 2);
      2: value = -limit + rand_span(-2, 2);
      3: value = rand_span(POLE_MIN, POLE_MAX);
      4: value = 0;
      default: value = rand_span(-limit / 2, limit / 2);
    endcase
    return clamp_pole(value);
  endfunction

  function automatic bank_t rand_bank();
    /* verilator no_inline_task */
    bank_t bank;
    for (int i = 0; i < PK_BANK_WORDS; i++) bank[i*PK_WORD_W+:PK_WORD_W] = 24'($urandom());
    return bank;
  endfunction

  // A bank with poles near the region edges of rmax r
  function automatic bank_t rand_edge_bank(input longint r);
    /* verilator no_inline_task */
    bank_t bank;
    longint k2;
    longint a2;
    longint a1;
    longint bound;
    int unsigned choice;
    bank = rand_bank();
    k2 = ceil_div(r * r, SCALE);
    a2 = pick_pole(k2);
    bound = floor_div(r * r + a2 * SCALE, r);
    choice = rnd(5);
    case (choice)
      0: a1 = bound + rand_span(-2, 2);
      1: a1 = -bound + rand_span(-2, 2);
      2: a1 = rand_span(-bound, bound);
      3: a1 = rand_span(POLE_MIN, POLE_MAX);
      default: a1 = 0;
    endcase
    return with_poles(bank, pick_pole(r), pick_pole(r), clamp_pole(a1), a2);
  endfunction

  // A passing bank whose biquad sits close to a2 = -R^2 / 2^22, where a
  // smaller rmax often leaves a projected set that fails its retest.
  function automatic bank_t corner_bank(input longint r);
    /* verilator no_inline_task */
    longint k2;
    longint a2;
    longint bound;
    longint p1;
    longint p2;
    longint a1;
    bank_t  bank;
    k2 = ceil_div(r * r, SCALE);
    a2 = -(k2 - 1) + longint'(rnd(3000));
    bound = floor_div(r * r + a2 * SCALE - 1, r);
    bank = rand_bank();
    p1 = r - longint'(rnd(3));
    p2 = -r + longint'(rnd(3));
    a1 = bound - longint'(rnd(4));
    if (rnd(2) != 0) a1 = -a1;
    return with_poles(bank, p1, p2, a1, a2);
  endfunction

  // |a1| that the projection formula gives with a2 = -(ceil(R^2 / 2^22) - 1),
  // before the clamp at zero
  function automatic longint bound_a1(input longint r);
    longint inv;
    inv = (64'sd1 <<< 44) / r;
    return r + floor_div(-(ceil_div(r * r, SCALE) - 1) * inv, SCALE) - 2;
  endfunction

  // a2 at or past -R^2 / 2^22 and a1 outside its bound. Without the biquad
  // p1 is pushed out instead, so the set still needs a projection.
  function automatic bank_t bound_bank(input longint r, input int variant);
    /* verilator no_inline_task */
    longint k2;
    longint a2;
    longint a1;
    longint p1;
    k2 = ceil_div(r * r, SCALE);
    case (variant % 3)
      0: a2 = -(k2 - 1);
      1: a2 = -k2 - longint'(rnd(100000));
      default: a2 = POLE_MIN;
    endcase
    a1 = 2 + longint'(rnd(4000000));
    if (rnd(2) != 0) a1 = -a1;
    p1 = rand_span(-r, r);
    if (BIQUAD_ENABLE == 0) p1 = clamp_pole(r + 1 + longint'(rnd(1000)));
    return keep_words(with_poles(rand_bank(), p1, rand_span(-r, r), clamp_pole(a1), a2));
  endfunction

  function automatic logic [RMAX_W-1:0] rand_rmax();
    int unsigned choice;
    choice = rnd(4);
    case (choice)
      0: return RMAX_MIN;
      1: return PK_RMAX_MAX;
      default: return RMAX_W'(rand_span(longint'(RMAX_MIN), longint'(PK_RMAX_MAX)));
    endcase
  endfunction

  // PROPOSAL POLES
  // What the monitor must do with a pole set under rmax r
  function automatic int prop_class(input bank_t bank, input longint r);
    /* verilator no_inline_task */
    if (ref_pass(bank, r)) return ENG_PASS;
    if (ref_pass(ref_clamp(bank, r), r)) return ENG_PROJECT;
    return ENG_HARD;
  endfunction

  function automatic bank_t prop_candidate(input longint r);
    /* verilator no_inline_task */
    bank_t  bank;
    longint k2;
    longint a2;
    longint a1;
    longint bound;
    int unsigned choice;
    choice = rnd(4);
    case (choice)
      0: bank = rand_edge_bank(r);
      1: bank = corner_bank(r);
      2: begin
        // a1 past the biquad bound with a2 close to -R^2 / 2^22
        k2 = ceil_div(r * r, SCALE);
        a2 = -(k2 - 1) + longint'(rnd(4000)) - 2000;
        bound = floor_div(r * r + a2 * SCALE, r);
        a1 = bound + longint'(rnd(3000000));
        if (rnd(2) != 0) a1 = -a1;
        bank = with_poles(rand_bank(), pick_pole(r), pick_pole(r), clamp_pole(a1), clamp_pole(a2));
      end
      default: bank = rand_bank();
    endcase
    return keep_words(bank);
  endfunction

  function automatic bank_t prop_poles(input int mode, input longint r);
    /* verilator no_inline_task */
    bank_t bank;
    int want;
    want = mode;
    if (want == ENG_BOUND) return bound_bank(r, int'(rnd(3)));
    if ((want == ENG_HARD) && (BIQUAD_ENABLE == 0)) want = ENG_PROJECT;
    bank = prop_candidate(r);
    for (int i = 0; i < 20000; i++) begin
      if ((want == ENG_RANDOM) || (want == ENG_WORDS) || (prop_class(bank, r) == want)) break;
      bank = prop_candidate(r);
    end
    return bank;
  endfunction

  // SYMBOL AND DECISION SOURCE
  int sym_mode = SYM_OFF;
  int sym_gap = 0;
  int sym_last = 32;
  int mse_mode = MSE_HIGH;
  longint dec_due[$];

  function automatic int next_spacing();
    int unsigned choice;
    case (sym_mode)
      SYM_48: return 48;
      SYM_SHORT: return (sym_last == 16) ? 48 : 16;
      SYM_MIX: begin
        choice = rnd(6);
        case (choice)
          0: return (sym_last == 16) ? 32 : 16;
          1: return 48;
          default: return 32;
        endcase
      end
      default: return 32;
    endcase
  endfunction

  function automatic logic [PK_MSE_W-1:0] next_mse();
    bit low;
    case (mse_mode)
      MSE_LOW: low = 1'b1;
      MSE_MOSTLY_LOW: low = (rnd(40) != 0);
      MSE_RANDOM: low = rnd(2) != 0;
      default: low = 1'b0;
    endcase
    if (low && (cfg_thr_snap != 0)) return PK_MSE_W'(rnd(cfg_thr_snap));
    return cfg_thr_snap + PK_MSE_W'(rnd(32'h1000));
  endfunction

  // Stand-in adaptation engine and tail sections
  int eng_mode = ENG_OFF;
  int eng_rate = 100;  // percent of symbols with a proposal
  bit eng_latest = 0;  // adapt_prop in the last cycle the monitor allows
  longint eng_b = -1;  // boundary after which the writes start
  longint eng_t = -1;  // cycle of adapt_prop
  int eng_reserve = 0;  // writes kept for the adapt_prop cycle itself
  int eng_idx[$];
  longint eng_data[$];
  int tail_rate = 0;  // percent of symbols with a tail rollback request
  int eng_words_min = 0;  // FFE, DFE and gain writes at least, one of each group first
  bit eng_fixed = 0;  // propose eng_fixed_bank instead of drawn poles
  bank_t eng_fixed_bank;
  longint tail_at = -1;

  // Writes for the symbol whose window opens now, after its boundary
  task automatic eng_plan(input longint p, input int spacing);
    bank_t bank;
    int extra;
    longint last;
    eng_b = p + longint'(PK_WIN_LEN) - 1;
    last  = p + longint'(spacing) + longint'(PK_WIN_LEN) - 1 - PROP_READY;
    eng_t = eng_latest ? last : eng_b + 10 + longint'(rnd(7));
    if (eng_t > last) eng_t = last;
    eng_idx.delete();
    eng_data.delete();
    bank  = eng_fixed ? eng_fixed_bank : prop_poles(eng_mode, longint'(mon_rmax));
    eng_reserve = (rnd(3) == 0) ? WR_LANES : 0;
    extra = int'(rnd(9));
    if (eng_words_min > 0) begin
      eng_idx.push_back(PK_BK_FFE + int'(rnd(PK_BK_DFE - PK_BK_FFE)));
      eng_data.push_back(longint'($urandom()));
      eng_idx.push_back(PK_BK_DFE + int'(rnd(PK_BK_GAIN - PK_BK_DFE)));
      eng_data.push_back(longint'($urandom()));
      eng_idx.push_back(PK_BK_GAIN + int'(rnd(PK_BK_P1 - PK_BK_GAIN)));
      eng_data.push_back(longint'($urandom()));
      if (extra < eng_words_min) extra = eng_words_min;
    end
    for (int i = 0; i < extra; i++) begin
      eng_idx.push_back((rnd(8) == 0) ? PK_BANK_WORDS + int'(rnd(64 - PK_BANK_WORDS)) :
                                        int'(rnd(PK_BK_P1)));
      eng_data.push_back(longint'($urandom()));
    end
    if ((eng_mode != ENG_WORDS) && !((eng_mode == ENG_RANDOM) && (rnd(6) == 0))) begin
      for (int w = PK_BK_P1; w <= PK_BK_A2; w++) begin
        // Sometimes an older value first, which a later lane or cycle overwrites
        if (rnd(4) == 0) begin
          eng_idx.push_back(w);
          eng_data.push_back(longint'($urandom()));
        end
        eng_idx.push_back(w);
        eng_data.push_back(word_of(bank, w));
      end
    end
  endtask

  always @(negedge clk) begin
    int avail;
    tr_sym_pre = 1'b0;
    seq_mse_valid = 1'b0;
    adapt_wr_en = '0;
    adapt_prop = 1'b0;
    dfe_tail_rb_req = 1'b0;
    if (!rst_n || dp_restart || (sym_mode == SYM_OFF)) begin
      sym_gap = 30 + rnd(8);
      dec_due.delete();
      if (!rst_n || dp_restart) seq_mse = MSE_RESET;
      eng_t = -1;
      eng_idx.delete();
      eng_data.delete();
      tail_at = -1;
    end else begin
      if (sym_gap == 0) begin
        tr_sym_pre = 1'b1;
        dec_due.push_back(cyc + DEC_DELAY);
        sym_last = next_spacing();
        sym_gap  = sym_last - 1;
        // The engine skips a symbol whose next window opens 16 cycles later.
        if ((eng_mode != ENG_OFF) && (eng_t < cyc) && (sym_last > 16) &&
            (rnd(100) < eng_rate))
          eng_plan(cyc, sym_last);
        if ((tail_rate > 0) && (rnd(100) < tail_rate)) tail_at = cyc + 8 + longint'(rnd(7));
      end else begin
        sym_gap--;
      end
      if ((dec_due.size() > 0) && (dec_due[0] == cyc)) begin
        void'(dec_due.pop_front());
        seq_mse_valid = 1'b1;
        seq_mse = next_mse();
      end
      if ((cyc > eng_b) && (cyc <= eng_t)) begin
        for (int lane = 0; lane < WR_LANES; lane++) begin
          avail = eng_idx.size() - ((cyc < eng_t) ? eng_reserve : 0);
          if ((avail > 0) && ((rnd(3) != 0) || (cyc == eng_t) ||
                              (longint'(avail) > 2 * (eng_t - cyc)))) begin
            adapt_wr_en[lane] = 1'b1;
            adapt_wr_idx[lane*PK_BANK_AW+:PK_BANK_AW] = PK_BANK_AW'(eng_idx.pop_front());
            adapt_wr_data[lane*PK_WORD_W+:PK_WORD_W] = PK_WORD_W'(eng_data.pop_front());
          end
        end
        if (cyc == eng_t) begin
          adapt_prop = 1'b1;
          if (eng_idx.size() > 0) fail_msg("bench: proposal writes left over");
        end
      end
      if (cyc == tail_at) dfe_tail_rb_req = 1'b1;
    end
  end

  // MODEL
  typedef struct {
    bit rst_n;
    bit restart;
    bit pre;
    bit commit;
    bit capture;
    bit rb_cmd;
    bit rmax_wr;
    logic [RMAX_W-1:0] rmax;
    bank_t shadow;
    logic [PK_FFE_TAPS-1:0] ffe_mask;
    logic [PK_DFE_TAPS-1:0] dfe_mask;
    logic [31:0] tail_cfg;
    bit snap_en;
    logic [PK_MSE_W-1:0] thr;
    logic [15:0] snap_count;
    logic [3:0] shift;
    logic [PK_SEQ_W-1:0] state;
    logic [PK_MSE_W-1:0] mse;
    bit mse_valid;
    bit lock;
    bit seq_rb;
    bit reject_mode;
    bit tail_rb;
    bit prop;
    logic [WR_LANES-1:0] wr_en;
    logic [WR_LANES*PK_BANK_AW-1:0] wr_idx;
    logic [WR_LANES*PK_WORD_W-1:0] wr_data;
  } inputs_t;

  // Outputs that the monitor forms within the cycle
  typedef struct {
    bit bnd;
    bit rb_land;
    bit take;
    bit reload;
    bit cap_take;
    bank_t cap_bank;
  } comb_t;

  bank_t md_a;
  bank_t md_p;
  bank_t md_c;
  bank_t md_g;
  bit md_c_full;
  longint md_count;
  bit md_snap_valid;
  logic [PK_MSE_W-1:0] md_good_mse;
  bit md_stop;
  bit md_lock_q;
  bit md_rb_armed;
  bit md_commit_act;
  longint md_commit_t;
  bit md_commit_pass;
  bank_t md_commit_set;
  bit md_capture_act;
  longint md_capture_t;
  bit md_rmax_act;
  longint md_rmax_t;
  bit md_rmax_late;
  logic [RMAX_W-1:0] md_rmax_new;
  logic [RMAX_W-1:0] md_rmax;
  logic [PK_FFE_TAPS-1:0] md_ffe_mask;
  logic [PK_DFE_TAPS-1:0] md_dfe_mask;
  logic [31:0] md_tail_cfg;
  bit md_commit_done;
  bit md_commit_refused;
  bit md_capture_done;
  bit md_rollback_done;
  bit md_rmax_done;
  bit md_pre_hist[PK_WIN_LEN];
  bit md_restart_hist[PK_WIN_LEN];
  bit md_bnd;
  bit md_prop_act;
  longint md_prop_t;
  bank_t md_prop_bank;
  bit md_project;
  bit md_reject;
  comb_t md_comb;

  // Proposal outcomes and the higher events they met
  int cov_take = 0;
  int cov_fix = 0;
  int cov_reject = 0;
  int cov_reject_rb = 0;
  int cov_drop_rmax = 0;
  int cov_drop_rb = 0;
  int cov_drop_commit = 0;
  int cov_prop_refused = 0;
  int cov_prop_capture = 0;
  int cov_tail_rb = 0;

  inputs_t prev_in;
  comb_t prev_comb;
  bit have_prev = 0;

  // Coverage of the rarer situations
  int cov_projected = 0;
  int cov_zeroed = 0;
  int cov_moved = 0;
  int cov_capture_rmax = 0;
  int cov_commit_waits = 0;
  int cov_short = 0;
  int cov_promotions = 0;
  int cov_late = 0;
  longint md_last_load = 0;
  longint md_last_bnd = 0;
  longint md_last_commit = -1000;
  int md_load_kinds = 0;  // kinds of bank load since the pending rmax write
  bit md_landing = 0;  // an rmax change lands in the cycle being stepped
  int cov_rmax_within[LOAD_KINDS] = '{default: 0};  // loads between write and landing
  int cov_rmax_same[LOAD_KINDS] = '{default: 0};  // loads at the landing boundary
  int cov_rmax_after_commit = 0;

  // Every change of A, C or G at a boundary starts the rmax projections again.
  function automatic void note_load(input int kind, input longint k);
    md_last_load = k;
    if (md_rmax_act) md_load_kinds = md_load_kinds | (1 << kind);
    if (md_landing) cov_rmax_same[kind]++;
    if (kind == LOAD_COMMIT) md_last_commit = k;
  endfunction

  function automatic void count_projection(input bank_t bank, input longint r);
    if (ref_clamp(bank, r) != bank) cov_projected++;
    if (!ref_pass(ref_clamp(bank, r), r)) cov_zeroed++;
  endfunction

  function automatic inputs_t sample_inputs();
    inputs_t x;
    x.rst_n = rst_n;
    x.restart = dp_restart;
    x.pre = tr_sym_pre;
    x.commit = regs_commit_req;
    x.capture = regs_capture_req;
    x.rb_cmd = regs_rollback_req;
    x.rmax_wr = regs_rmax_wr;
    x.rmax = regs_rmax;
    x.shadow = regs_shadow;
    x.ffe_mask = regs_ffe_mask;
    x.dfe_mask = regs_dfe_mask;
    x.tail_cfg = regs_tail_cfg;
    x.snap_en = cfg_snap_en;
    x.thr = cfg_thr_snap;
    x.snap_count = cfg_snap_count;
    x.shift = cfg_mse_shift;
    x.state = seq_state;
    x.mse = seq_mse;
    x.mse_valid = seq_mse_valid;
    x.lock = seq_lock;
    x.seq_rb = seq_rollback_req;
    x.reject_mode = cfg_reject_mode;
    x.tail_rb = dfe_tail_rb_req;
    x.prop = adapt_prop;
    x.wr_en = adapt_wr_en;
    x.wr_idx = adapt_wr_idx;
    x.wr_data = adapt_wr_data;
    return x;
  endfunction

  function automatic comb_t sample_comb();
    comb_t y;
    y.bnd = mon_bnd;
    y.rb_land = mon_rb_land;
    y.take = mon_prop_take;
    y.reload = mon_a_reload;
    y.cap_take = mon_capture_take;
    y.cap_bank = mon_capture_bank;
    return y;
  endfunction

  task automatic md_reset();
    md_a = '0;
    md_p = '0;
    md_c = '0;
    md_g = '0;
    md_c_full = 0;
    md_count = 0;
    md_snap_valid = 0;
    md_good_mse = MSE_RESET;
    md_stop = 0;
    md_lock_q = 0;
    md_rb_armed = 0;
    md_commit_act = 0;
    md_commit_t = 0;
    md_commit_pass = 0;
    md_commit_set = '0;
    md_capture_act = 0;
    md_capture_t = 0;
    md_rmax_act = 0;
    md_rmax_t = 0;
    md_rmax_late = 0;
    md_rmax_new = PK_RMAX_MAX;
    md_rmax = PK_RMAX_MAX;
    md_ffe_mask = '1;
    md_dfe_mask = '1;
    md_tail_cfg = '0;
    md_commit_done = 0;
    md_commit_refused = 0;
    md_capture_done = 0;
    md_rollback_done = 0;
    md_rmax_done = 0;
    md_bnd = 0;
    md_prop_act = 0;
    md_prop_t = 0;
    md_prop_bank = '0;
    md_project = 0;
    md_reject = 0;
    md_comb = '{default: '0};
    for (int i = 0; i < PK_WIN_LEN; i++) begin
      md_pre_hist[i] = 0;
      md_restart_hist[i] = 0;
    end
  endtask

  // One cycle k of the bank rules. The landing cycle of an rmax change is
  // only bounded, so the model takes it from the result pulse and checks it.
  task automatic md_step(input inputs_t x, input longint k, input bit rmax_landed);
    bit edge_k;
    bit run;
    bit c_full_0;
    bit snap_valid_0;
    bit rb_land;
    bit commit_take;
    bit commit_refuse;
    bit reject_now;
    longint goal;
    longint rmax_from;
    longint index;
    logic [RMAX_W-1:0] rmax_k;
    bank_t a_before;

    for (int i = PK_WIN_LEN - 1; i > 0; i--) begin
      md_pre_hist[i] = md_pre_hist[i-1];
      md_restart_hist[i] = md_restart_hist[i-1];
    end
    md_pre_hist[0] = x.pre;
    md_restart_hist[0] = x.restart;
    md_bnd = md_pre_hist[PK_WIN_LEN-1];
    for (int i = 0; i < PK_WIN_LEN; i++) if (md_restart_hist[i]) md_bnd = 0;
    edge_k = md_bnd || x.restart;

    md_commit_done = 0;
    md_commit_refused = 0;
    md_capture_done = 0;
    md_rollback_done = 0;
    md_rmax_done = 0;
    md_project = 0;
    md_reject = 0;
    md_comb = '{default: '0};
    md_comb.bnd = md_bnd;
    commit_take = 0;
    commit_refuse = 0;
    reject_now = 0;
    rmax_k = md_rmax;
    c_full_0 = md_c_full;
    snap_valid_0 = md_snap_valid;
    goal = longint'(x.snap_count);
    if ((64'sd4 <<< x.shift) > goal) goal = 64'sd4 <<< x.shift;
    run = x.snap_en && (x.state == PK_SEQ_DATA) && !md_stop && !md_rb_armed;

    // 1: rmax change, due 64 cycles after its write or the last bank load
    md_landing = rmax_landed;
    rmax_from  = (md_last_load > md_rmax_t) ? md_last_load : md_rmax_t;
    if (rmax_landed) begin
      if (!md_rmax_act) fail_msg("rmax change landed without a pending write");
      else if (!edge_k) fail_msg("rmax change landed away from a boundary");
      md_rmax = md_rmax_new;
      count_projection(md_a, longint'(md_rmax));
      if (md_last_load > md_rmax_t) cov_moved++;
      if (md_capture_act && (k >= md_capture_t + 1)) cov_capture_rmax++;
      md_a = ref_project(md_a, longint'(md_rmax));
      if (md_c_full) md_c = ref_project(md_c, longint'(md_rmax));
      if (md_snap_valid) md_g = ref_project(md_g, longint'(md_rmax));
      for (int kind = 0; kind < LOAD_KINDS; kind++)
        if (md_load_kinds[kind]) cov_rmax_within[kind]++;
      md_load_kinds = 0;
      md_rmax_act  = 0;
      md_rmax_done = 1;
    end else if (md_rmax_act && edge_k && (k - rmax_from >= RMAX_BUDGET) && !md_rmax_late) begin
      md_rmax_late = 1;
      fail_msg($sformatf("rmax change still pending %0d cycles after the write, %0d after a load",
                         k - md_rmax_t, k - md_last_load));
    end
    a_before = md_a;

    // 2: rollback
    rb_land  = md_rb_armed && md_bnd;
    md_comb.rb_land = rb_land;
    if (rb_land) begin
      md_a = md_g;
      md_c_full = 0;
      md_stop = 1;
      md_rollback_done = 1;
    end

    if (rb_land) note_load(LOAD_RB, k);
    if (md_bnd) begin
      if (k - md_last_bnd == 16) cov_short++;
      md_last_bnd = k;
    end

    // 3: commit
    if (md_commit_act && rb_land && (k >= md_commit_t + COMMIT_CYCLES)) cov_commit_waits++;
    if (md_commit_act && (k >= md_commit_t + COMMIT_CYCLES) &&
        ((md_bnd && !rb_land) || x.restart)) begin
      if (md_commit_pass) begin
        note_load(LOAD_COMMIT, k);
        md_a = md_commit_set;
        md_commit_done = 1;
        commit_take = 1;
      end else begin
        md_commit_refused = 1;
        commit_refuse = 1;
      end
      md_commit_act = 0;
    end

    // 4: capture, S takes A before the proposal
    if (md_capture_act && (k >= md_capture_t + 1) && edge_k) begin
      md_capture_done = 1;
      md_capture_act  = 0;
      md_comb.cap_take = 1;
      md_comb.cap_bank = md_a;
    end

    // 5: adaptation proposal, tested under the rmax in force before the boundary
    if (md_bnd && md_prop_act) begin
      if (k < md_prop_t + PROP_READY) fail_msg("bench: proposal issued too close to its boundary");
      if (rmax_landed || rb_land || commit_take) begin
        if (rmax_landed) cov_drop_rmax++;
        if (rb_land) cov_drop_rb++;
        if (commit_take) cov_drop_commit++;
      end else begin
        if (commit_refuse) cov_prop_refused++;
        if (md_capture_done) cov_prop_capture++;
        if (ref_pass(md_prop_bank, longint'(rmax_k))) begin
          md_a = md_p;
          md_comb.take = 1;
          cov_take++;
        end else if (!x.reject_mode &&
                     ref_pass(ref_clamp(md_prop_bank, longint'(rmax_k)), longint'(rmax_k))) begin
          // The engine keeps x of the poles the projection left alone, so this is a take.
          md_a = ref_clamp(md_p, longint'(rmax_k));
          md_project = 1;
          md_comb.take = 1;
          cov_fix++;
        end else begin
          // A keeps its poles and takes the other words of P.
          md_a = poles_of(md_p, md_a);
          note_load(LOAD_PROP, k);
          md_reject = 1;
          reject_now = 1;
          cov_reject++;
          if (snap_valid_0) cov_reject_rb++;
        end
      end
    end
    if (md_comb.take) note_load(LOAD_PROP, k);
    md_comb.reload = md_bnd && (rmax_landed || rb_land || commit_take);

    // 6: snapshot
    if (md_bnd && run) begin
      if (!c_full_0 && (x.mse < x.thr)) begin
        md_c = a_before;
        md_c_full = 1;
        md_count = 0;
        note_load(LOAD_TAKE, k);
      end else if (c_full_0 && (md_count >= goal)) begin
        md_g = md_c;
        note_load(LOAD_PROMOTE, k);
        cov_promotions++;
        md_good_mse = x.mse;
        md_snap_valid = 1;
        md_c_full = 0;
      end
    end
    if (x.mse_valid && run && c_full_0 && (md_count >= goal) && !(md_bnd && run)) cov_late++;
    if (x.mse_valid && run && c_full_0 && (md_count < goal)) begin
      if (x.mse < x.thr) md_count++;
      else md_c_full = 0;
    end

    // Bank P: A after every boundary, engine writes in between
    if (edge_k) begin
      md_p = md_a;
      md_prop_act = 0;
    end else begin
      for (int lane = 0; lane < WR_LANES; lane++) begin
        index = longint'(x.wr_idx[lane*PK_BANK_AW+:PK_BANK_AW]);
        if (x.wr_en[lane] && (index < longint'(PK_BANK_WORDS)))
          md_p = keep_words(with_word(md_p, int'(index),
                                      longint'(x.wr_data[lane*PK_WORD_W+:PK_WORD_W])));
      end
      if (x.prop) begin
        md_prop_act  = 1;
        md_prop_t    = k;
        md_prop_bank = md_p;
      end
    end

    // Rollback requests and the snapshot stop
    if (x.tail_rb && snap_valid_0 && !x.restart) cov_tail_rb++;
    if (x.restart) begin
      md_rb_armed = 0;
    end else begin
      md_rb_armed = (md_rb_armed && !rb_land) || x.rb_cmd ||
          (snap_valid_0 && (x.seq_rb || x.tail_rb || reject_now));
    end
    if (x.restart) md_stop = 0;
    else if (!rb_land && x.lock && !md_lock_q) md_stop = 0;
    md_lock_q = x.lock;

    if (x.restart) begin
      md_c_full = 0;
      md_count = 0;
      md_snap_valid = 0;
    end

    if (edge_k) begin
      md_ffe_mask = x.ffe_mask;
      md_dfe_mask = x.dfe_mask;
      md_tail_cfg = x.tail_cfg;
    end

    // New requests
    if (x.commit) begin
      md_commit_act = 1;
      md_commit_t = k;
      md_commit_set = keep_words(x.shadow);
      md_commit_pass = ref_pass(md_commit_set, longint'(rmax_k));
    end
    if (x.capture) begin
      md_capture_act = 1;
      md_capture_t   = k;
    end
    if (x.rmax_wr) begin
      if (k - md_last_commit <= 8) cov_rmax_after_commit++;
      md_load_kinds = 0;
      md_rmax_act = 1;
      md_rmax_t = k;
      md_rmax_late = 0;
      md_rmax_new = x.rmax;
    end
  endtask

  task automatic expect_bit(input string what, input logic got, input bit want);
    if (got !== want) fail_msg($sformatf("%s is %b, model %b", what, got, want));
  endtask

  task automatic md_compare();
    if (mon_bank_a !== md_a) fail_msg("bank A differs from the model");
    if (u_dut.u_bank.mon_bank_p !== md_p) fail_msg("bank P differs from the model");
    if (md_c_full && (u_dut.u_bank.mon_bank_c !== md_c)) fail_msg("bank C differs from the model");
    if (md_snap_valid && (u_dut.u_bank.mon_bank_g !== md_g)) fail_msg("bank G differs from the model");
    if (mon_rmax !== md_rmax) fail_msg($sformatf("rmax %h, model %h", mon_rmax, md_rmax));
    if (mon_good_mse !== md_good_mse) fail_msg("GOOD_MSE differs from the model");
    if (mon_ffe_mask !== md_ffe_mask) fail_msg("FFE mask differs from the model");
    if (mon_dfe_mask !== md_dfe_mask) fail_msg("DFE mask differs from the model");
    if (mon_tail_cfg !== md_tail_cfg) fail_msg("tail configuration differs from the model");
    expect_bit("commit_done", mon_commit_done, md_commit_done);
    expect_bit("commit_refused", mon_commit_refused, md_commit_refused);
    expect_bit("capture_done", mon_capture_done, md_capture_done);
    expect_bit("rollback_done", mon_rollback_done, md_rollback_done);
    expect_bit("rmax_done", mon_rmax_done, md_rmax_done);
    expect_bit("commit_pend", mon_commit_pend,
               md_commit_act || md_commit_done || md_commit_refused);
    expect_bit("capture_pend", mon_capture_pend, md_capture_act || md_capture_done);
    expect_bit("rollback_pend", mon_rollback_pend, md_rb_armed || md_rollback_done);
    expect_bit("rmax_pend", mon_rmax_pend, md_rmax_act || md_rmax_done);
    expect_bit("snap_valid", mon_snap_valid, md_snap_valid);
    expect_bit("evt_project", evt_project, md_project);
    expect_bit("evt_reject", evt_reject, md_reject);
  endtask

  // Outputs formed within the cycle that the model has just stepped
  task automatic md_compare_comb(input comb_t y);
    expect_bit("mon_bnd", y.bnd, md_comb.bnd);
    expect_bit("mon_rb_land", y.rb_land, md_comb.rb_land);
    expect_bit("mon_prop_take", y.take, md_comb.take);
    expect_bit("mon_a_reload", y.reload, md_comb.reload);
    expect_bit("mon_capture_take", y.cap_take, md_comb.cap_take);
    if (md_comb.cap_take && (y.cap_bank !== md_comb.cap_bank))
      fail_msg("capture bank differs from the model");
  endtask

  // Observed events, for the directed checks
  int n_commit_done = 0;
  int n_commit_refused = 0;
  int n_capture_done = 0;
  int n_rollback_done = 0;
  int n_rmax_done = 0;
  int n_snap_promote = 0;
  longint at_commit = 0;
  longint at_capture = 0;
  longint at_rollback = 0;
  longint at_rmax = 0;
  longint at_pre = 0;

  // Shadow bank as the register block keeps it
  bit shadow_wr = 0;
  bank_t shadow_wr_value;

  longint bnd_cycles[$];  // boundary cycles seen, newest last
  int n_project = 0;
  int n_reject = 0;
  int n_take = 0;
  longint at_reject = 0;
  int n_reject_words = 0;  // rejections whose P differed from A outside the poles
  bank_t seen_a_q = '0;  // A and P in the cycle before
  bank_t seen_p_q = '0;

  always @(posedge clk) begin
    inputs_t cur;
    comb_t cur_comb;
    cur = sample_inputs();
    cur_comb = sample_comb();
    if (have_prev) begin
      if (!prev_in.rst_n) md_reset();
      else begin
        md_step(prev_in, cyc - 1, mon_rmax_done);
        if (rst_n) md_compare_comb(prev_comb);
      end
      if (rst_n) md_compare();
    end
    prev_in   = cur;
    prev_comb = cur_comb;
    have_prev = 1;

    if (rst_n) begin
      if (mon_bnd) begin
        bnd_cycles.push_back(cyc);
        if (bnd_cycles.size() > 8) void'(bnd_cycles.pop_front());
      end
      if (mon_prop_take) n_take++;
      if (evt_project) n_project++;
      if (evt_reject) begin
        n_reject++;
        at_reject = cyc;
        if (mon_bank_a !== poles_of(seen_p_q, seen_a_q))
          fail_msg("rejected proposal: bank A is not P with the poles of A");
        if (poles_of(seen_p_q, seen_a_q) != seen_a_q) n_reject_words++;
      end
    end
    seen_a_q = mon_bank_a;
    seen_p_q = u_dut.u_bank.mon_bank_p;

    if (rst_n) begin
      if (mon_commit_done) begin
        n_commit_done++;
        at_commit = cyc;
      end
      if (mon_commit_refused) begin
        n_commit_refused++;
        at_commit = cyc;
      end
      if (mon_capture_done) begin
        n_capture_done++;
        at_capture = cyc;
      end
      if (mon_rollback_done) begin
        n_rollback_done++;
        at_rollback = cyc;
      end
      if (mon_rmax_done) begin
        n_rmax_done++;
        at_rmax = cyc;
      end
      if (u_dut.mon_snap_promote) n_snap_promote++;
      if (tr_sym_pre) at_pre = cyc;
    end

    if (mon_capture_done && shadow_wr) fail_msg("shadow write met a capture result");
    if (mon_capture_take) regs_shadow <= mon_capture_bank;
    else if (shadow_wr) regs_shadow <= shadow_wr_value;

    cyc++;
  end

  // DRIVER TASKS
  // Every task starts and ends just after a falling edge.
  task automatic step(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_cycle(input longint target);
    while (cyc < target) step();
  endtask

  task automatic wait_free(input bit for_shadow, input bit for_commit, input bit for_capture,
                           input bit for_rmax);
    int guard;
    guard = 0;
    while (((for_shadow || for_commit || for_capture) && (mon_commit_pend || mon_capture_pend)) ||
           ((for_commit || for_rmax) && mon_rmax_pend) || (for_rmax && mon_commit_pend)) begin
      step();
      guard++;
      if (guard > 1000) begin
        fail_msg("request stayed pending for 1000 cycles");
        return;
      end
    end
  endtask

  task automatic write_shadow(input bank_t value);
    wait_free(1, 0, 0, 0);
    shadow_wr_value = value;
    shadow_wr = 1;
    step();
    shadow_wr = 0;
    step();
  endtask

  task automatic command_commit();
    wait_free(0, 1, 0, 0);
    regs_commit_req = 1;
    step();
    regs_commit_req = 0;
    step();
  endtask

  task automatic command_capture();
    wait_free(0, 0, 1, 0);
    regs_capture_req = 1;
    step();
    regs_capture_req = 0;
    step();
  endtask

  // Refused by the register block without a valid snapshot
  task automatic command_rollback();
    if (mon_snap_valid) regs_rollback_req = 1;
    step();
    regs_rollback_req = 0;
    step();
  endtask

  task automatic write_rmax(input logic [RMAX_W-1:0] value);
    wait_free(0, 0, 0, 1);
    regs_rmax = value;
    regs_rmax_wr = 1;
    step();
    regs_rmax_wr = 0;
    step();
  endtask

  task automatic pulse_seq_rollback();
    seq_rollback_req = 1;
    step();
    seq_rollback_req = 0;
  endtask

  task automatic restart_for(input int cycles);
    dp_restart = 1;
    seq_state  = PK_SEQ_IDLE;
    seq_lock   = 0;
    step(cycles);
    dp_restart = 0;
  endtask

  task automatic wait_quiet(input int timeout);
    int guard;
    guard = 0;
    while (mon_commit_pend || mon_capture_pend || mon_rollback_pend || mon_rmax_pend) begin
      step();
      guard++;
      if (guard > timeout) begin
        fail_msg("requests still pending");
        return;
      end
    end
  endtask

  task automatic wait_rmax_done(input int seen);
    int guard;
    guard = 0;
    while (n_rmax_done == seen) begin
      step();
      guard++;
      if (guard > 400) begin
        fail_msg("rmax change never landed");
        return;
      end
    end
  endtask

  task automatic set_rmax(input logic [RMAX_W-1:0] value);
    int seen;
    seen = n_rmax_done;
    write_rmax(value);
    wait_rmax_done(seen);
    step();
  endtask

  task automatic commit_expect(input bank_t bank, input bit want_pass, input string what);
    int done_0;
    int refused_0;
    int guard;
    done_0 = n_commit_done;
    refused_0 = n_commit_refused;
    write_shadow(bank);
    command_commit();
    guard = 0;
    while ((n_commit_done == done_0) && (n_commit_refused == refused_0) && (guard < 400)) begin
      step();
      guard++;
    end
    if (guard >= 400) fail_msg($sformatf("commit of %s never resolved", what));
    else if ((n_commit_done != done_0) != want_pass)
      fail_msg($sformatf("commit of %s: expected %s", what, want_pass ? "pass" : "refusal"));
    step();
  endtask

  task automatic defaults();
    dp_restart = 0;
    shadow_wr = 0;
    shadow_wr_value = '0;
    regs_commit_req = 0;
    regs_capture_req = 0;
    regs_rollback_req = 0;
    regs_rmax_wr = 0;
    regs_rmax = PK_RMAX_MAX;
    regs_ffe_mask = '1;
    regs_dfe_mask = '1;
    regs_tail_cfg = '0;
    cfg_snap_en = 1;
    cfg_thr_snap = 24'h00_2000;
    cfg_snap_count = 16'd0;
    cfg_mse_shift = 4'd4;
    seq_state = PK_SEQ_DATA;
    seq_lock = 0;
    seq_rollback_req = 0;
    cfg_reject_mode = 0;
    sym_mode = SYM_32;
    mse_mode = MSE_HIGH;
    eng_mode = ENG_OFF;
    eng_rate = 100;
    eng_latest = 0;
    eng_words_min = 0;
    eng_fixed = 0;
    tail_rate = 0;
  endtask

  task automatic reset_dut();
    rst_n = 0;
    defaults();
    step(4);
    rst_n = 1;
    step(2);
  endtask

  // TESTS
  int errors_at_start;

  task automatic begin_test(input string name);
    test_name = name;
    errors_at_start = errors;
  endtask

  task automatic end_test();
    if (errors == errors_at_start) begin
      passed++;
      $display("PASS bq%0d %s", BIQUAD_ENABLE, test_name);
    end else begin
      failed++;
      $display("FAIL bq%0d %s (%0d errors)", BIQUAD_ENABLE, test_name, errors - errors_at_start);
    end
  endtask

  task automatic t_reset();
    begin_test("reset values");
    reset_dut();
    step(100);
    if (mon_bank_a !== '0) fail_msg("bank A not zero after reset");
    if (mon_rmax !== PK_RMAX_MAX) fail_msg("rmax not at its reset value");
    if (mon_good_mse !== MSE_RESET) fail_msg("GOOD_MSE not at its reset value");
    if ((mon_ffe_mask !== '1) || (mon_dfe_mask !== '1) || (mon_tail_cfg !== '0))
      fail_msg("datapath configuration not at its reset value");
    end_test();
  endtask

  // Region edge cases, each with the outcome expected in a build with the biquad
  typedef struct {
    longint p1;
    longint p2;
    longint a1;
    longint a2;
    bit pass;
    bit biquad_only;
    string what;
  } edge_case_t;

  edge_case_t cases[$];

  function automatic void add_case(input longint p1, input longint p2, input longint a1,
                                   input longint a2, input bit pass, input string what);
    edge_case_t c;
    c.p1 = p1;
    c.p2 = p2;
    c.a1 = a1;
    c.a2 = a2;
    c.pass = pass;
    c.biquad_only = (p1 == 0) && (p2 == 0);
    c.what = what;
    cases.push_back(c);
  endfunction

  // Without the biquad only the first-order poles decide.
  task automatic run_cases(input bank_t base);
    edge_case_t c;
    bit want;
    for (int i = 0; i < cases.size(); i++) begin
      c = cases[i];
      want = c.pass || ((BIQUAD_ENABLE == 0) && c.biquad_only);
      commit_expect(with_poles(base, c.p1, c.p2, c.a1, c.a2), want, c.what);
    end
    cases.delete();
  endtask

  // Region edges for rmax = 1 - 2^-12. R^2 / 2^22 is not an integer here,
  // and |a1| R = R^2 + a2 2^22 holds exactly for a2 = -100 (2^12 - 1).
  task automatic t_edges_max();
    longint r;
    longint k2;
    longint a2;
    longint a1;
    begin_test("commit region edges, rmax max");
    r = longint'(PK_RMAX_MAX);
    k2 = 64'sd4192257;  // ceil(R^2 / 2^22)
    a2 = -64'sd409500;
    a1 = r - 64'sd409600;
    sym_mode = SYM_32;
    add_case(0, 0, 0, 0, 1, "zero poles");
    add_case(r, 0, 0, 0, 1, "p1 = R");
    add_case(r + 1, 0, 0, 0, 0, "p1 = R + 1");
    add_case(-r, 0, 0, 0, 1, "p1 = -R");
    add_case(-r - 1, 0, 0, 0, 0, "p1 = -R - 1");
    add_case(0, r, 0, 0, 1, "p2 = R");
    add_case(0, r + 1, 0, 0, 0, "p2 = R + 1");
    add_case(0, -r, 0, 0, 1, "p2 = -R");
    add_case(0, -r - 1, 0, 0, 0, "p2 = -R - 1");
    add_case(0, 0, 0, k2 - 1, 1, "a2 = K - 1");
    add_case(0, 0, 0, k2, 0, "a2 = K");
    add_case(0, 0, 0, -k2 + 1, 1, "a2 = -K + 1");
    add_case(0, 0, 0, -k2, 0, "a2 = -K");
    add_case(0, 0, a1, a2, 0, "|a1| R = R^2 + a2 2^22");
    add_case(0, 0, -a1, a2, 0, "|a1| R = R^2 + a2 2^22, a1 < 0");
    add_case(0, 0, a1 - 1, a2, 1, "|a1| one below the edge");
    add_case(0, 0, -a1 + 1, a2, 1, "|a1| one below the edge, a1 < 0");
    add_case(0, 0, r, 0, 0, "a1 = R, a2 = 0");
    add_case(0, 0, r - 1, 0, 1, "a1 = R - 1, a2 = 0");
    add_case(r, -r, r - 1, 0, 1, "all poles on the edge");
    run_cases(rand_bank());
    end_test();
  endtask

  // Region edges for rmax = 0.5, where R^2 / 2^22 = 2^20 exactly
  task automatic t_edges_half();
    longint r;
    begin_test("commit region edges, rmax 0.5");
    add_case(64'sd4000000, -64'sd4000000, 64'sd3000000, 64'sd1000000, 1,
             "poles inside the old region");
    run_cases(rand_bank());
    set_rmax(RMAX_MIN);
    r = longint'(RMAX_MIN);
    if (mon_rmax !== RMAX_MIN) fail_msg("rmax 0.5 not applied");
    if (word_of(mon_bank_a, PK_BK_P1) != r) fail_msg("p1 not projected to R");
    if (word_of(mon_bank_a, PK_BK_P2) != -r) fail_msg("p2 not projected to -R");
    add_case(r, -r, 0, 0, 1, "p = R and -R");
    add_case(r + 1, 0, 0, 0, 0, "p1 = R + 1");
    add_case(0, -r - 1, 0, 0, 0, "p2 = -R - 1");
    add_case(0, 0, 0, -64'sd1048576, 0, "a2 2^22 = -R^2");
    add_case(0, 0, 0, -64'sd1048575, 1, "a2 one inside -R^2");
    add_case(0, 0, 0, 64'sd1048576, 0, "a2 2^22 = R^2");
    add_case(0, 0, 0, 64'sd1048575, 1, "a2 one inside R^2");
    add_case(0, 0, r, 0, 0, "|a1| = R, a2 = 0");
    add_case(0, 0, -r + 1, 0, 1, "|a1| = R - 1, a2 = 0");
    add_case(0, 0, 64'sd3145728, 64'sd524288, 0, "|a1| R = R^2 + a2 2^22, a2 > 0");
    add_case(0, 0, -64'sd3145727, 64'sd524288, 1, "|a1| one inside, a2 > 0");
    add_case(0, 0, -64'sd1048576, -64'sd524288, 0, "|a1| R = R^2 + a2 2^22, a2 < 0");
    add_case(0, 0, 64'sd1048575, -64'sd524288, 1, "|a1| one inside, a2 < 0");
    run_cases(rand_bank());
    end_test();
  endtask

  task automatic t_commit_random();
    begin_test("random commits and rmax changes");
    sym_mode = SYM_MIX;
    for (int i = 0; i < 40; i++) begin
      if (rnd(5) == 0) set_rmax(rand_rmax());
      write_shadow(rand_edge_bank(longint'(mon_rmax)));
      command_commit();
      step(rnd(60));
    end
    wait_quiet(400);
    end_test();
  endtask

  task automatic t_capture();
    int seen;
    begin_test("capture");
    sym_mode = SYM_32;
    for (int i = 0; i < 6; i++) begin
      write_shadow(rand_bank());
      seen = n_capture_done;
      command_capture();
      wait_quiet(200);
      step();
      if (n_capture_done != seen + 1) fail_msg("capture did not complete once");
      if (regs_shadow !== md_a) fail_msg("shadow differs from bank A after capture");
      if (i == 3) sym_mode = SYM_48;
    end
    end_test();
  endtask

  task automatic wait_snapshot(input int seen, input int timeout);
    int guard;
    guard = 0;
    while ((n_snap_promote == seen) && (guard < timeout)) begin
      step();
      guard++;
    end
    if (guard >= timeout) fail_msg("no snapshot promotion");
  endtask

  task automatic t_snapshot();
    int seen;
    int guard;
    longint t0;
    begin_test("snapshot promotion");
    sym_mode = SYM_32;
    seq_state = PK_SEQ_DATA;
    cfg_snap_en = 1;
    cfg_snap_count = 0;
    cfg_mse_shift = 4;
    write_shadow(rand_edge_bank(longint'(mon_rmax)));
    command_commit();
    wait_quiet(200);
    mse_mode = MSE_LOW;
    seen = n_snap_promote;
    t0 = cyc;
    wait_snapshot(seen, 6000);
    if (cyc - t0 < 64 * 32) fail_msg("promotion seen 64 decisions");
    if (mon_good_mse !== seq_mse) fail_msg("GOOD_MSE is not the MSE of the promotion");
    if (u_dut.u_bank.mon_bank_g !== md_a) fail_msg("G is not the bank in use");

    // A bad decision discards the candidate
    cfg_snap_count = 100;
    seen = n_snap_promote;
    guard = 0;
    while (!(md_c_full && (md_count >= 30)) && (guard < 8000)) begin
      step();
      guard++;
    end
    mse_mode = MSE_HIGH;
    while (md_c_full && (guard < 8000)) begin
      step();
      guard++;
    end
    mse_mode = MSE_LOW;
    step(2);
    if (guard >= 8000) fail_msg("no candidate to discard");
    if (u_dut.mon_snap_full || (n_snap_promote != seen)) fail_msg("candidate not discarded");
    wait_snapshot(seen, 8000);
    step(200);
    end_test();
  endtask

  // With spacings of 16 and 48, a decision can fall between the one that
  // reaches the count and the boundary that promotes. Make that decision bad.
  task automatic t_snapshot_late_decision();
    int seen;
    int guard;
    begin_test("snapshot with a bad decision after the count is reached");
    sym_mode = SYM_SHORT;
    cfg_snap_count = 0;
    cfg_mse_shift = 0;
    seq_lock = 1;
    step(2);
    seq_lock = 0;
    for (int i = 0; i < 8; i++) begin
      cfg_snap_count = 16'(4 + (i % 2));
      mse_mode = MSE_LOW;
      guard = 0;
      while (!(md_c_full && (md_count >= longint'(cfg_snap_count))) && (guard < 4000)) begin
        step();
        guard++;
      end
      seen = n_snap_promote;
      mse_mode = MSE_HIGH;
      while ((n_snap_promote == seen) && md_c_full && (guard < 4000)) begin
        step();
        guard++;
      end
      if (guard >= 4000) fail_msg("no snapshot candidate reached its count");
      else if (n_snap_promote == seen) fail_msg("candidate with a reached count was discarded");
      step(2);
    end
    mse_mode = MSE_LOW;
    cfg_mse_shift = 4;
    sym_mode = SYM_32;
    step(100);
    end_test();
  endtask

  task automatic t_rollback_command();
    bank_t good;
    int seen;
    begin_test("rollback by command");
    if (!mon_snap_valid) fail_msg("no valid snapshot to start from");
    good = u_dut.u_bank.mon_bank_g;
    mse_mode = MSE_LOW;
    commit_expect(with_poles(rand_bank(), 0, 0, 0, 0), 1, "a bank to roll back from");
    seen = n_rollback_done;
    command_rollback();
    wait_quiet(200);
    if (n_rollback_done != seen + 1) fail_msg("rollback did not land once");
    if (mon_bank_a !== good) fail_msg("bank A is not G after the rollback");

    // Snapshots stay stopped until lock rises again
    seen = n_snap_promote;
    step(64 * 32 + 400);
    if (u_dut.mon_snap_full) fail_msg("snapshot taken seen lock returned");
    seq_lock = 1;
    step(40);
    seq_lock = 0;
    wait_snapshot(seen, 6000);
    end_test();
  endtask

  task automatic t_rollback_mse();
    int seen;
    begin_test("rollback by the MSE cause");
    if (!mon_snap_valid) begin
      mse_mode = MSE_LOW;
      wait_snapshot(n_snap_promote, 6000);
    end
    commit_expect(with_poles(rand_bank(), 0, 0, 0, 0), 1, "a bank to roll back from");
    seen = n_rollback_done;
    pulse_seq_rollback();
    if (!mon_rollback_pend) fail_msg("MSE cause did not arm a rollback");
    wait_quiet(200);
    if (n_rollback_done != seen + 1) fail_msg("MSE rollback did not land");

    // Without a valid snapshot the cause is ignored
    restart_for(20);
    seq_state = PK_SEQ_DATA;
    step(50);
    if (mon_snap_valid) fail_msg("snapshot still valid after restart");
    seen = n_rollback_done;
    pulse_seq_rollback();
    if (mon_rollback_pend) fail_msg("MSE cause armed without a valid snapshot");
    step(200);
    if (n_rollback_done != seen) fail_msg("rollback landed without a valid snapshot");
    end_test();
  endtask

  task automatic get_snapshot();
    if (!mon_snap_valid) begin
      seq_lock = 1;
      step(2);
      seq_lock = 0;
      mse_mode = MSE_LOW;
      cfg_snap_count = 0;
      wait_snapshot(n_snap_promote, 8000);
    end
  endtask

  // With 32-cycle spacing from a pre strobe at p, the boundaries are
  // p + 7, p + 39 and p + 71.
  task automatic t_commit_meets_rollback();
    longint p;
    begin_test("commit and rollback at one boundary");
    sym_mode = SYM_32;
    get_snapshot();
    write_shadow(with_poles(rand_bank(), 0, 0, 0, 0));
    wait_quiet(200);
    wait_cycle(at_pre + 40);
    p = at_pre;
    wait_cycle(p + 9);
    regs_commit_req = 1;
    step();
    regs_commit_req = 0;
    wait_cycle(p + 12);
    regs_rollback_req = 1;
    step();
    regs_rollback_req = 0;
    wait_quiet(200);
    if (at_rollback != p + 40) fail_msg($sformatf("rollback result at p + %0d", at_rollback - p));
    if (at_commit != p + 72) fail_msg($sformatf("commit result at p + %0d", at_commit - p));
    end_test();
  endtask

  task automatic t_capture_meets_rollback();
    longint p;
    begin_test("capture and rollback at one boundary");
    sym_mode = SYM_32;
    get_snapshot();
    commit_expect(with_poles(rand_bank(), 0, 0, 0, 0), 1, "a bank to roll back from");
    write_shadow(rand_bank());
    wait_cycle(at_pre + 40);
    p = at_pre;
    wait_cycle(p + 12);
    regs_capture_req = 1;
    step();
    regs_capture_req = 0;
    wait_cycle(p + 14);
    regs_rollback_req = 1;
    step();
    regs_rollback_req = 0;
    wait_quiet(200);
    step();
    if ((at_rollback != p + 40) || (at_capture != p + 40))
      fail_msg("capture and rollback did not land at the same boundary");
    if (regs_shadow !== u_dut.u_bank.mon_bank_g) fail_msg("capture did not see the restored bank");
    end_test();
  endtask

  task automatic t_restart_pending();
    longint t;
    int seen;
    begin_test("restart with pending requests");

    // Commit resolves at the edge ending t + 8
    sym_mode = SYM_OFF;
    step(50);
    write_shadow(rand_edge_bank(longint'(mon_rmax)));
    t = cyc;
    regs_commit_req = 1;
    step();
    regs_commit_req = 0;
    dp_restart = 1;
    step(30);
    dp_restart = 0;
    if (at_commit != t + 9)
      fail_msg($sformatf("commit result in restart at t + %0d", at_commit - t));

    // Capture pending when restart begins resolves at once
    t = cyc;
    regs_capture_req = 1;
    step();
    regs_capture_req = 0;
    step(10);
    if (!mon_capture_pend) fail_msg("capture resolved without a boundary");
    dp_restart = 1;
    step(5);
    dp_restart = 0;
    if (at_capture != t + 12) fail_msg($sformatf("capture result at t + %0d", at_capture - t));

    // Capture requested in restart resolves at the edge ending t + 1
    dp_restart = 1;
    step(3);
    t = cyc;
    regs_capture_req = 1;
    step();
    regs_capture_req = 0;
    step(5);
    dp_restart = 0;
    if (at_capture != t + 2) fail_msg($sformatf("capture in restart at t + %0d", at_capture - t));

    // An armed rollback is discarded
    seq_state = PK_SEQ_DATA;
    sym_mode  = SYM_32;
    get_snapshot();
    sym_mode = SYM_OFF;
    step(50);
    seen = n_rollback_done;
    command_rollback();
    if (!mon_rollback_pend) fail_msg("rollback not armed");
    dp_restart = 1;
    step(10);
    dp_restart = 0;
    if (mon_rollback_pend) fail_msg("restart kept the armed rollback");
    if (n_rollback_done != seen) fail_msg("rollback landed in restart");

    // An rmax change completes in restart
    seen = n_rmax_done;
    write_rmax(rand_rmax());
    dp_restart = 1;
    step(100);
    dp_restart = 0;
    if (n_rmax_done != seen + 1) fail_msg("rmax change did not complete in restart");
    seq_state = PK_SEQ_DATA;
    sym_mode  = SYM_32;
    step(100);
    end_test();
  endtask

  task automatic t_spacing();
    begin_test("16, 32 and 48 cycle spacing");
    for (int m = 0; m < 3; m++) begin
      sym_mode = (m == 0) ? SYM_SHORT : ((m == 1) ? SYM_48 : SYM_MIX);
      for (int i = 0; i < 8; i++) begin
        write_shadow(rand_edge_bank(longint'(mon_rmax)));
        if (rnd(2) != 0) command_commit();
        else command_capture();
        step(rnd(40));
        regs_ffe_mask = $urandom();
        regs_dfe_mask = 16'($urandom());
        regs_tail_cfg = $urandom();
        step(rnd(40));
      end
      wait_quiet(400);
    end
    end_test();
  endtask

  task automatic t_rmax_projection();
    int seen;
    logic [RMAX_W-1:0] next_rmax;
    begin_test("rmax change with projection");
    sym_mode = SYM_32;
    mse_mode = MSE_LOW;
    for (int i = 0; i < 36; i++) begin
      get_snapshot();
      set_rmax(RMAX_W'(rand_span(64'sh30_0000, longint'(PK_RMAX_MAX))));
      if (i % 2 == 0) write_shadow(corner_bank(longint'(mon_rmax)));
      else write_shadow(rand_edge_bank(longint'(mon_rmax)));
      command_commit();
      wait_quiet(400);
      seen = n_rmax_done;
      next_rmax = RMAX_W'(rand_span(longint'(RMAX_MIN), longint'(mon_rmax)));
      write_rmax(next_rmax);
      case (i % 3)
        0: command_rollback();
        1: begin
          step(38 + rnd(8));
          command_capture();
        end
        default: step(rnd(20));
      endcase
      wait_rmax_done(seen);
      wait_quiet(400);
      step();
      if ((i % 3 == 1) && (at_capture == at_rmax) && (regs_shadow !== md_a))
        fail_msg("capture at the rmax boundary missed the projected bank");
    end
    end_test();
  endtask

  // In restart the change lands as soon as its copies are ready, so stale
  // copies would reach bank A here.
  task automatic t_rmax_restart();
    int seen;
    begin_test("rmax change in restart");
    sym_mode = SYM_32;
    for (int i = 0; i < 12; i++) begin
      set_rmax(RMAX_W'(rand_span(64'sh30_0000, longint'(PK_RMAX_MAX))));
      write_shadow(corner_bank(longint'(mon_rmax)));
      command_commit();
      wait_quiet(400);
      dp_restart = 1;
      step(rnd(4));
      seen = n_rmax_done;
      write_rmax(RMAX_W'(rand_span(longint'(RMAX_MIN), longint'(mon_rmax))));
      wait_rmax_done(seen);
      step(rnd(10));
      dp_restart = 0;
      seq_state  = PK_SEQ_DATA;
      step(40);
    end
    end_test();
  endtask

  task automatic t_masks();
    logic [31:0] held;
    longint p;
    begin_test("datapath configuration at boundaries");
    sym_mode = SYM_32;
    for (int i = 0; i < 20; i++) begin
      p = at_pre;
      while (at_pre == p) step();
      p = at_pre;
      wait_cycle(p + 8 + longint'(rnd(20)));
      held = mon_ffe_mask;
      regs_ffe_mask = $urandom();
      regs_dfe_mask = 16'($urandom());
      regs_tail_cfg = $urandom();
      wait_cycle(p + 39);
      if (mon_ffe_mask !== held) fail_msg("FFE mask changed away from a boundary");
      step();
      if (mon_ffe_mask !== regs_ffe_mask) fail_msg("FFE mask not applied at the boundary");
    end
    dp_restart = 1;
    regs_ffe_mask = $urandom();
    step(3);
    if (mon_ffe_mask !== regs_ffe_mask) fail_msg("mask not applied in restart");
    dp_restart = 0;
    step(50);
    end_test();
  endtask

  // PROPOSALS
  task automatic wait_pre();
    longint p;
    p = at_pre;
    while (at_pre == p) step();
  endtask

  task automatic run_proposals(input int mode, input int want, input int most_symbols,
                               input string what);
    int take_0;
    int fix_0;
    int reject_0;
    int got;
    int expect_class;
    expect_class = mode;
    if ((mode == ENG_HARD) && (BIQUAD_ENABLE == 0)) expect_class = ENG_PROJECT;
    if (mode == ENG_WORDS) expect_class = ENG_PASS;
    if (mode == ENG_BOUND) expect_class = ENG_PROJECT;
    if (cfg_reject_mode && (expect_class != ENG_PASS)) expect_class = ENG_HARD;
    eng_mode = mode;
    take_0 = cov_take;
    fix_0 = cov_fix;
    reject_0 = cov_reject;
    for (int i = 0; i < most_symbols; i++) begin
      wait_pre();
      got = (expect_class == ENG_PASS) ? cov_take - take_0 :
          (expect_class == ENG_PROJECT) ? cov_fix - fix_0 : cov_reject - reject_0;
      if (got >= want) break;
    end
    eng_mode = ENG_OFF;
    step(80);
    if (got < want) fail_msg($sformatf("%s: %0d of %0d outcomes seen", what, got, want));
  endtask

  task automatic t_prop_outcomes();
    int rollbacks_0;
    int reject_0;
    begin_test("proposals that pass, project and fail");
    // At the largest rmax some projected biquads still fail their retest.
    set_rmax(PK_RMAX_MAX);
    restart_for(20);
    seq_state = PK_SEQ_DATA;
    cfg_snap_en = 0;
    sym_mode = SYM_MIX;
    step(50);
    rollbacks_0 = n_rollback_done;
    reject_0 = cov_reject;
    run_proposals(ENG_PASS, 20, 200, "passing poles");
    run_proposals(ENG_PROJECT, 20, 200, "poles inside after projection");
    // These sets failed their retest before a1 was clamped at zero.
    run_proposals(ENG_BOUND, 10, 300, "a2 on its negative bound with a1 pushed out");
    if (cov_reject != reject_0) fail_msg("proposal rejected in project mode");
    cfg_reject_mode = 1;
    run_proposals(ENG_BOUND, 10, 200, "a2 on its negative bound in reject mode");
    run_proposals(ENG_PROJECT, 10, 200, "projectable poles in reject mode");
    run_proposals(ENG_PASS, 10, 200, "passing poles in reject mode");
    cfg_reject_mode = 0;

    // The latest adapt_prop the monitor still applies at the next boundary
    eng_latest = 1;
    run_proposals(ENG_PROJECT, 10, 200, "projected proposals issued late");
    run_proposals(ENG_PASS, 10, 200, "passing proposals issued late");
    eng_latest = 0;
    run_proposals(ENG_WORDS, 10, 200, "proposals without pole writes");
    if (n_rollback_done != rollbacks_0) fail_msg("rejection without a snapshot armed a rollback");
    if ((n_take != cov_take + cov_fix) || (n_project != cov_fix) || (n_reject != cov_reject))
      fail_msg("proposal outcome counts differ from the model");
    cfg_snap_en = 1;
    sym_mode = SYM_32;
    end_test();
  endtask

  // A rejection with a valid snapshot arms a rollback for the next boundary.
  task automatic t_prop_reject_rollback();
    int seen;
    int guard;
    longint rejected;
    longint next_bnd;
    begin_test("rejected proposal with and without a snapshot");
    for (int m = 0; m < 2; m++) begin
      sym_mode = (m == 0) ? SYM_32 : SYM_48;
      get_snapshot();
      mse_mode = MSE_HIGH;
      cfg_reject_mode = 1;
      set_rmax(PK_RMAX_MAX);
      for (int i = 0; i < 4; i++) begin
        seen = n_rollback_done;
        rejected = at_reject;
        eng_mode = (m == 0) ? ENG_PROJECT : ENG_BOUND;
        guard = 0;
        while ((at_reject == rejected) && (guard < 2000)) begin
          step();
          guard++;
        end
        eng_mode = ENG_OFF;
        if (guard >= 2000) begin
          fail_msg("no proposal was rejected");
          break;
        end
        rejected = at_reject;
        while ((n_rollback_done == seen) && (guard < 4000)) begin
          step();
          guard++;
        end
        next_bnd = -1;
        foreach (bnd_cycles[j]) if ((next_bnd < 0) && (bnd_cycles[j] >= rejected)) next_bnd = bnd_cycles[j];
        if (at_rollback != next_bnd + 1)
          fail_msg($sformatf("rollback result %0d cycles after the rejection, next boundary %0d",
                             at_rollback - rejected, next_bnd - rejected + 1));
        if (mon_bank_a !== u_dut.u_bank.mon_bank_g) fail_msg("bank A is not G after the rollback");
        wait_quiet(400);
        step(40);
      end
    end

    // Without a valid snapshot A simply stays
    restart_for(20);
    seq_state = PK_SEQ_DATA;
    sym_mode = SYM_32;
    step(40);
    seen = n_rollback_done;
    rejected = at_reject;
    cfg_reject_mode = 1;
    run_proposals(ENG_PROJECT, 6, 200, "rejections without a snapshot");
    if (mon_rollback_pend || (n_rollback_done != seen))
      fail_msg("rejection without a snapshot armed a rollback");
    cfg_reject_mode = 0;
    end_test();
  endtask

  // Commits, captures, rollbacks and rmax changes at the boundary of a proposal
  task automatic t_prop_meets();
    longint p;
    int unsigned choice;
    begin_test("proposals meeting higher events");
    sym_mode = SYM_32;
    get_snapshot();
    mse_mode = MSE_HIGH;
    eng_mode = ENG_RANDOM;
    for (int i = 0; i < 400; i++) begin
      if ((cov_drop_rmax >= 3) && (cov_drop_rb >= 3) && (cov_drop_commit >= 3) &&
          (cov_prop_refused >= 2) && (cov_prop_capture >= 3))
        break;
      cfg_reject_mode = (rnd(3) == 0);
      wait_pre();
      p = at_pre;
      choice = rnd(6);
      case (choice)
        0: begin
          write_shadow(rand_edge_bank(longint'(mon_rmax)));
          wait_cycle(p + 9);
          if (!mon_commit_pend && !mon_capture_pend && !mon_rmax_pend) begin
            regs_commit_req = 1;
            step();
            regs_commit_req = 0;
          end
        end
        1: begin
          wait_cycle(p + 9 + longint'(rnd(10)));
          if (!mon_commit_pend && !mon_capture_pend) begin
            regs_capture_req = 1;
            step();
            regs_capture_req = 0;
          end
        end
        2: begin
          wait_cycle(p + 9 + longint'(rnd(20)));
          if (mon_snap_valid) begin
            regs_rollback_req = 1;
            step();
            regs_rollback_req = 0;
          end
        end
        3: begin
          if (!mon_commit_pend && !mon_rmax_pend) begin
            regs_rmax = RMAX_W'(rand_span(longint'(RMAX_MIN) + 64'sh8_0000, longint'(PK_RMAX_MAX)));
            regs_rmax_wr = 1;
            step();
            regs_rmax_wr = 0;
          end
        end
        default: ;
      endcase
    end
    eng_mode = ENG_OFF;
    cfg_reject_mode = 0;
    wait_quiet(400);
    step(100);
    if ((cov_drop_rmax < 3) || (cov_drop_rb < 3) || (cov_drop_commit < 3) ||
        (cov_prop_refused < 2) || (cov_prop_capture < 3))
      fail_msg($sformatf(
               "meetings seen: %0d rmax, %0d rollback, %0d commit, %0d refused, %0d capture",
               cov_drop_rmax,
               cov_drop_rb,
               cov_drop_commit,
               cov_prop_refused,
               cov_prop_capture
               ));
    end_test();
  endtask

  // A tail request in [pre + 8, pre + 14] lands at the boundary of the next window.
  task automatic t_tail_rollback();
    int seen;
    longint p;
    longint req;
    longint next_bnd;
    begin_test("tail saturation rollback");
    sym_mode = SYM_32;
    for (int i = 0; i < 8; i++) begin
      sym_mode = (i % 2 == 0) ? SYM_32 : SYM_48;
      get_snapshot();
      mse_mode = MSE_HIGH;
      wait_pre();
      p = at_pre;
      req = p + 8 + longint'(rnd(7));
      tail_at = req;
      seen = n_rollback_done;
      wait_cycle(req + 1);
      wait_quiet(400);
      if (n_rollback_done != seen + 1) fail_msg("tail request did not land one rollback");
      next_bnd = -1;
      foreach (bnd_cycles[j]) if ((next_bnd < 0) && (bnd_cycles[j] > req)) next_bnd = bnd_cycles[j];
      if (at_rollback != next_bnd + 1)
        fail_msg($sformatf("tail rollback result at pre + %0d", at_rollback - p));
      step(40);
    end

    // Without a snapshot the request only clears its section
    restart_for(20);
    seq_state = PK_SEQ_DATA;
    step(40);
    wait_pre();
    tail_at = at_pre + 10;
    seen = n_rollback_done;
    step(20);
    if (mon_rollback_pend) fail_msg("tail request armed a rollback without a snapshot");
    step(60);
    if (n_rollback_done != seen) fail_msg("tail rollback landed without a snapshot");
    end_test();
  endtask

  // REJECTED PROPOSALS
  // Reject mode only. With the a1 clamp every projected set passes its
  // retest, so project mode never rejects and is checked for that.
  task automatic t_prop_reject_words();
    int reject_0;
    int words_0;
    int rollbacks_0;
    int guard;
    begin_test("rejected proposals land their other words");
    sym_mode = SYM_32;
    eng_words_min = 3;
    for (int m = 0; m < 2; m++) begin
      for (int s = 0; s < 2; s++) begin
        eng_mode = ENG_OFF;
        if (s == 0) begin
          restart_for(20);
          seq_state = PK_SEQ_DATA;
          cfg_snap_en = 0;
          step(40);
        end else begin
          cfg_snap_en = 1;
          get_snapshot();
        end
        mse_mode = MSE_HIGH;
        step(100);
        reject_0 = n_reject;
        words_0 = n_reject_words;
        rollbacks_0 = n_rollback_done;
        cfg_reject_mode = 1;
        eng_mode = (m == 0) ? ENG_PROJECT : ENG_BOUND;
        guard = 0;
        while ((n_reject - reject_0 < 6) && (guard < 8000)) begin
          step();
          guard++;
        end
        eng_mode = ENG_OFF;
        step(120);
        if (n_reject - reject_0 < 6)
          fail_msg($sformatf("%0d of 6 rejections seen", n_reject - reject_0));
        if (n_reject_words - words_0 < 3)
          fail_msg($sformatf("only %0d rejections carried other words", n_reject_words - words_0));
        if ((s == 0) && (n_rollback_done != rollbacks_0))
          fail_msg("rejection without a snapshot armed a rollback");
        if ((s == 1) && (n_rollback_done - rollbacks_0 < n_reject - reject_0))
          fail_msg($sformatf("%0d rejections with a snapshot, %0d rollbacks",
                             n_reject - reject_0, n_rollback_done - rollbacks_0));

        // The same sets in project mode
        reject_0 = n_reject;
        cfg_reject_mode = 0;
        eng_mode = (m == 0) ? ENG_PROJECT : ENG_BOUND;
        guard = 0;
        while ((guard < 600) && (n_reject == reject_0)) begin
          step();
          guard++;
        end
        eng_mode = ENG_OFF;
        step(120);
        if (n_reject != reject_0) fail_msg("proposal rejected in project mode");
      end
    end
    eng_words_min = 0;
    cfg_reject_mode = 0;
    cfg_snap_en = 1;
    wait_quiet(400);
    end_test();
  endtask

  // A1 CLAMP
  // On the negative a2 bound the formula for |a1| falls to -2 or -1 for most
  // R, and the projection must give a1 = 0 and pass. The first radius is the
  // reset rmax, before any RMAX write.
  task automatic t_a1_clamp();
    logic [RMAX_W-1:0] radii[10];
    longint r;
    longint k2;
    longint a1;
    bank_t bank;
    bank_t want;
    int fix_0;
    int guard;
    int below_zero;
    int by_rmax;
    begin_test("a1 clamped at zero on the negative a2 bound");
    radii = '{PK_RMAX_MAX, 22'h3F_FBFF, 22'h3C_0001, 22'h33_3333, 22'h30_0000, 22'h2F_FFFF,
              22'h2A_AAAA, 22'h25_D2F1, 22'h20_0001, RMAX_MIN};
    if ((n_rmax_done != 0) || (mon_rmax !== PK_RMAX_MAX)) fail_msg("rmax not at its reset value");
    sym_mode = SYM_32;
    cfg_snap_en = 0;
    mse_mode = MSE_HIGH;
    cfg_reject_mode = 0;
    below_zero = 0;
    by_rmax = 0;
    step(100);
    for (int i = 0; i < 10; i++) begin
      r  = longint'(radii[i]);
      k2 = ceil_div(r * r, SCALE);
      if (bound_a1(r) < 0) below_zero++;

      // By an rmax change from the largest rmax: a2 = -(K - 1) and |a1| = 2
      // pass there and fail at R.
      if (i > 0) begin
        set_rmax(PK_RMAX_MAX);
        bank = keep_words(with_poles(rand_bank(), rand_span(-r, r), rand_span(-r, r),
                                     (rnd(2) != 0) ? 64'sd2 : -64'sd2, -(k2 - 1)));
        if (ref_pass(bank, longint'(PK_RMAX_MAX))) begin
          commit_expect(bank, 1, "a set on the bound of the next rmax");
          want = ref_project(bank, r);
          set_rmax(radii[i]);
          by_rmax++;
          if (mon_bank_a !== want) fail_msg($sformatf("rmax %h: projected A differs", radii[i]));
          if ((BIQUAD_ENABLE != 0) && (ref_clamp(bank, r) != want))
            fail_msg($sformatf("rmax %h: projected set zeroed", radii[i]));
          if ((BIQUAD_ENABLE != 0) && (word_of(mon_bank_a, PK_BK_A1) != 0))
            fail_msg($sformatf("rmax %h: a1 = %0d after the rmax change", radii[i],
                               word_of(mon_bank_a, PK_BK_A1)));
        end else begin
          set_rmax(radii[i]);
        end
      end
      if (mon_rmax !== radii[i]) fail_msg($sformatf("rmax %h not applied", radii[i]));

      // By proposals in project mode, three bound variants each
      for (int v = 0; v < 3; v++) begin
        bank = bound_bank(r, v);
        want = ref_clamp(bank, r);
        if (!ref_pass(want, r)) fail_msg("model: projected bound set fails its retest");
        fix_0 = n_project;
        eng_fixed_bank = bank;
        eng_fixed = 1;
        eng_mode = ENG_PASS;
        guard = 0;
        while ((n_project == fix_0) && (guard < 400)) begin
          step();
          guard++;
        end
        eng_fixed = 0;
        eng_mode  = ENG_OFF;
        if (n_project == fix_0) begin
          fail_msg($sformatf("rmax %h: bound set not projected", radii[i]));
        end else begin
          if (mon_bank_a[PK_BK_P1*PK_WORD_W+:PK_POLES*PK_WORD_W] !==
              want[PK_BK_P1*PK_WORD_W+:PK_POLES*PK_WORD_W])
            fail_msg($sformatf("rmax %h: projected poles differ", radii[i]));
          a1 = word_of(mon_bank_a, PK_BK_A1);
          if ((BIQUAD_ENABLE != 0) && ((a1 != 0) || (word_of(mon_bank_a, PK_BK_A2) != -(k2 - 1))))
            fail_msg($sformatf("rmax %h: a1 = %0d, a2 = %0d after projection", radii[i], a1,
                               word_of(mon_bank_a, PK_BK_A2)));
        end
        step(80);
      end
    end
    if (below_zero < 8) fail_msg($sformatf("only %0d radii reach the clamp", below_zero));
    if (by_rmax < 8) fail_msg($sformatf("only %0d radii checked by an rmax change", by_rmax));
    set_rmax(PK_RMAX_MAX);
    cfg_snap_en = 1;
    wait_quiet(400);
    end_test();
  endtask

  // RMAX CHANGE MEETING BANK LOADS
  // The model projects the banks as they stand at the landing boundary, so a
  // copy made before a later load shows up as a bank mismatch. A commit
  // cannot be pending with an rmax change, so it lands just before the write.
  function automatic bit rmax_meets_done(input int within_0[LOAD_KINDS],
                                         input int same_0[LOAD_KINDS], input int commit_0,
                                         input int drop_0);
    for (int kind = 0; kind < LOAD_KINDS; kind++) begin
      if ((kind != LOAD_COMMIT) && (cov_rmax_within[kind] - within_0[kind] < 3)) return 0;
      // A proposal at the landing boundary is dropped and counted apart.
      if ((kind != LOAD_COMMIT) && (kind != LOAD_PROP) && (cov_rmax_same[kind] - same_0[kind] < 1))
        return 0;
    end
    return (cov_rmax_after_commit - commit_0 >= 3) && (cov_drop_rmax - drop_0 >= 2);
  endfunction

  task automatic t_rmax_meets();
    int within_0[LOAD_KINDS];
    int same_0[LOAD_KINDS];
    int commit_0;
    int drop_0;
    int seen;
    longint w;
    begin_test("rmax change meeting bank loads");
    within_0 = cov_rmax_within;
    same_0 = cov_rmax_same;
    commit_0 = cov_rmax_after_commit;
    drop_0 = cov_drop_rmax;
    sym_mode = SYM_32;
    cfg_snap_en = 1;
    get_snapshot();
    cfg_snap_count = 4;
    cfg_mse_shift = 0;
    mse_mode = MSE_LOW;
    eng_rate = 100;
    for (int i = 0; i < 300; i++) begin
      if (rmax_meets_done(within_0, same_0, commit_0, drop_0)) break;
      sym_mode = (i % 4 == 3) ? SYM_MIX : SYM_32;
      // Lock rises again, so snapshots resume after a rollback
      seq_lock = 1;
      step(2);
      seq_lock = 0;
      cfg_reject_mode = (rnd(4) == 0);
      eng_mode = (rnd(5) == 0) ? ENG_OFF : ENG_RANDOM;
      if (rnd(3) == 0) begin
        write_shadow(rand_edge_bank(longint'(mon_rmax)));
        command_commit();
        while (mon_commit_pend) step();
      end
      seen = n_rmax_done;
      if (i % 2 == 0) write_rmax(RMAX_W'(rand_span(longint'(RMAX_MIN), longint'(mon_rmax))));
      else write_rmax(rand_rmax());
      w = cyc;
      if ((rnd(3) != 0) && mon_snap_valid) begin
        wait_cycle(w + longint'(rnd(70)));
        if (n_rmax_done == seen) begin
          regs_rollback_req = 1;
          step();
          regs_rollback_req = 0;
        end
      end
      wait_rmax_done(seen);
      step(rnd(40));
    end
    eng_mode = ENG_OFF;
    cfg_reject_mode = 0;
    cfg_snap_count = 0;
    cfg_mse_shift = 4;
    sym_mode = SYM_32;
    wait_quiet(400);
    step(100);
    if (!rmax_meets_done(within_0, same_0, commit_0, drop_0))
      fail_msg($sformatf(
               "loads within / at the landing: rollback %0d/%0d, take %0d/%0d, promote %0d/%0d, proposal %0d; commits before %0d, proposals dropped %0d",
               cov_rmax_within[LOAD_RB] - within_0[LOAD_RB],
               cov_rmax_same[LOAD_RB] - same_0[LOAD_RB],
               cov_rmax_within[LOAD_TAKE] - within_0[LOAD_TAKE],
               cov_rmax_same[LOAD_TAKE] - same_0[LOAD_TAKE],
               cov_rmax_within[LOAD_PROMOTE] - within_0[LOAD_PROMOTE],
               cov_rmax_same[LOAD_PROMOTE] - same_0[LOAD_PROMOTE],
               cov_rmax_within[LOAD_PROP] - within_0[LOAD_PROP],
               cov_rmax_after_commit - commit_0,
               cov_drop_rmax - drop_0
               ));
    end_test();
  endtask

  // Boundaries are at least 16 cycles apart, long enough for the projection
  // lane to see every bank again, so a stale copy can only land in restart,
  // where every cycle is an edge. Write RMAX 30 cycles before a boundary with
  // bank loads and start a restart right after it.
  function automatic bit restart_load_done(input int within_0[LOAD_KINDS], input int landed);
    for (int kind = 0; kind < LOAD_KINDS; kind++)
      if ((kind != LOAD_COMMIT) && (cov_rmax_within[kind] - within_0[kind] < 3)) return 0;
    return landed >= 12;
  endfunction

  task automatic t_rmax_restart_load();
    int within_0[LOAD_KINDS];
    int seen;
    int landed;
    longint p;
    begin_test("rmax change landing in restart after a bank load");
    within_0 = cov_rmax_within;
    landed = 0;
    cfg_snap_en = 1;
    cfg_snap_count = 4;
    cfg_mse_shift = 0;
    mse_mode = MSE_LOW;
    eng_rate = 100;
    for (int i = 0; i < 160; i++) begin
      if (restart_load_done(within_0, landed)) break;
      sym_mode = SYM_32;
      seq_state = PK_SEQ_DATA;
      eng_mode = ENG_RANDOM;
      cfg_reject_mode = (rnd(4) == 0);
      step(32 * int'(2 + rnd(6)));
      wait_quiet(400);
      wait_pre();
      p = at_pre;
      wait_cycle(p + 9);
      seen = n_rmax_done;
      if (i % 2 == 0) regs_rmax = RMAX_W'(rand_span(longint'(RMAX_MIN), longint'(mon_rmax)));
      else regs_rmax = rand_rmax();
      regs_rmax_wr = 1;
      step();
      regs_rmax_wr = 0;
      if ((rnd(3) == 0) && mon_snap_valid) begin
        wait_cycle(p + 12);
        regs_rollback_req = 1;
        step();
        regs_rollback_req = 0;
      end
      wait_cycle(p + 40);
      if (n_rmax_done == seen) landed++;
      dp_restart = 1;
      seq_state = PK_SEQ_IDLE;
      seq_lock = 0;
      step(60);
      dp_restart = 0;
      seq_state = PK_SEQ_DATA;
      if (n_rmax_done != seen + 1) fail_msg("rmax change did not land by the end of the restart");
    end
    eng_mode = ENG_OFF;
    cfg_reject_mode = 0;
    cfg_snap_count = 0;
    cfg_mse_shift = 4;
    wait_quiet(400);
    step(100);
    if (!restart_load_done(within_0, landed))
      fail_msg($sformatf(
               "%0d changes landed in restart; loads before: rollback %0d, take %0d, promote %0d, proposal %0d",
               landed,
               cov_rmax_within[LOAD_RB] - within_0[LOAD_RB],
               cov_rmax_within[LOAD_TAKE] - within_0[LOAD_TAKE],
               cov_rmax_within[LOAD_PROMOTE] - within_0[LOAD_PROMOTE],
               cov_rmax_within[LOAD_PROP] - within_0[LOAD_PROP]
               ));
    end_test();
  endtask

  task automatic t_soak();
    int restart_left;
    int unsigned choice;
    begin_test("random soak");
    sym_mode = SYM_MIX;
    restart_left = 0;
    for (int i = 0; i < SOAK_CYCLES; i++) begin
      if (restart_left > 0) begin
        restart_left--;
        if (restart_left == 0) begin
          dp_restart = 0;
          seq_state  = PK_SEQ_DATA;
        end
      end else if (rnd(4000) == 0) begin
        restart_left = 5 + rnd(40);
        dp_restart = 1;
        seq_state = PK_SEQ_IDLE;
        seq_lock = 0;
      end

      if (rnd(300) == 0) seq_rollback_req = 1;
      if (rnd(2500) == 0) eng_mode = (rnd(4) == 0) ? ENG_OFF : ENG_RANDOM;
      if (rnd(2500) == 0) cfg_reject_mode = !cfg_reject_mode;
      if (rnd(4000) == 0) tail_rate = (rnd(2) == 0) ? 0 : 2;
      if (rnd(700) == 0) seq_lock = !seq_lock;
      if (rnd(3000) == 0) seq_state = (rnd(4) == 0) ? PK_SEQ_TRAIN : PK_SEQ_DATA;
      if (rnd(5000) == 0) cfg_snap_en = !cfg_snap_en;
      if (rnd(2000) == 0) mse_mode = (rnd(3) == 0) ? MSE_RANDOM : MSE_MOSTLY_LOW;

      // One register access at most every other cycle
      if (((i % 2) == 0) && (rnd(6) == 0)) begin
        choice = rnd(10);
        case (choice)
          0, 1, 2: begin
            if (!mon_commit_pend && !mon_capture_pend) begin
              shadow_wr_value = (rnd(2) != 0) ? rand_edge_bank(longint'(mon_rmax)) :
                  rand_edge_bank(longint'(rand_rmax()));
              shadow_wr = 1;
            end
          end
          3, 4: if (!mon_commit_pend && !mon_capture_pend && !mon_rmax_pend) regs_commit_req = 1;
          5: if (!mon_commit_pend && !mon_capture_pend) regs_capture_req = 1;
          6: if (mon_snap_valid) regs_rollback_req = 1;
          7: begin
            if (!mon_commit_pend && !mon_rmax_pend) begin
              regs_rmax = rand_rmax();
              regs_rmax_wr = 1;
            end
          end
          8: begin
            regs_ffe_mask = $urandom();
            regs_dfe_mask = 16'($urandom());
            regs_tail_cfg = $urandom();
          end
          default: begin
            cfg_thr_snap   = 24'h00_1000 + 24'(rnd(32'h2000));
            cfg_snap_count = 16'(rnd(200));
            cfg_mse_shift  = 4'(rnd(4));
          end
        endcase
      end
      step();
      shadow_wr = 0;
      regs_commit_req = 0;
      regs_capture_req = 0;
      regs_rollback_req = 0;
      regs_rmax_wr = 0;
      seq_rollback_req = 0;
    end
    dp_restart = 0;
    seq_state  = PK_SEQ_DATA;
    eng_mode = ENG_OFF;
    tail_rate = 0;
    cfg_reject_mode = 0;
    wait_quiet(600);
    end_test();
  endtask

  task automatic t_checker();
    $display(
        "coverage bq%0d: %0d commits, %0d refused, %0d captures, %0d rollbacks, %0d rmax changes",
        BIQUAD_ENABLE, n_commit_done, n_commit_refused, n_capture_done, n_rollback_done,
        n_rmax_done);
    $display(
        "coverage bq%0d: %0d projected A, %0d zeroed A, %0d rmax after a bank load, %0d capture with rmax, %0d commits after a rollback, %0d short spacings, %0d promotions, %0d decisions after the count",
        BIQUAD_ENABLE, cov_projected, cov_zeroed, cov_moved, cov_capture_rmax, cov_commit_waits,
        cov_short, cov_promotions, cov_late);
    $display(
        "coverage bq%0d: proposals %0d taken, %0d projected, %0d rejected (%0d with a rollback), dropped by %0d rmax, %0d rollback, %0d commit; %0d with a refused commit, %0d with a capture, %0d tail rollback requests",
        BIQUAD_ENABLE, cov_take, cov_fix, cov_reject, cov_reject_rb, cov_drop_rmax, cov_drop_rb,
        cov_drop_commit, cov_prop_refused, cov_prop_capture, cov_tail_rb);
    $display(
        "coverage bq%0d: rmax changes meeting rollbacks %0d/%0d, snapshots %0d/%0d, promotions %0d/%0d (within the change/at its boundary), proposals %0d within, %0d right after a commit; %0d rejections with other words",
        BIQUAD_ENABLE, cov_rmax_within[LOAD_RB], cov_rmax_same[LOAD_RB], cov_rmax_within[LOAD_TAKE],
        cov_rmax_same[LOAD_TAKE], cov_rmax_within[LOAD_PROMOTE], cov_rmax_same[LOAD_PROMOTE],
        cov_rmax_within[LOAD_PROP], cov_rmax_after_commit,
        n_reject_words);
    begin_test("bound checker");
    if ((u_dut.u_mon_chk.chk_errors != 0) || (u_dut.u_mon_chk.chk_imm_errors != 0))
      fail_msg($sformatf(
               "%0d checker assertions and %0d one-expression forms failed",
               u_dut.u_mon_chk.chk_errors,
               u_dut.u_mon_chk.chk_imm_errors
               ));
    end_test();
  endtask

  initial begin
    finished = 0;
    passed = 0;
    failed = 0;
    rst_n = 0;
    defaults();
    regs_shadow = '0;
    seq_mse = MSE_RESET;
    seq_mse_valid = 0;
    tr_sym_pre = 0;
    void'($urandom(SEED));
    step();
    t_reset();
    t_a1_clamp();
    t_edges_max();
    t_edges_half();
    t_commit_random();
    t_capture();
    t_snapshot();
    t_snapshot_late_decision();
    t_rollback_command();
    t_rollback_mse();
    t_commit_meets_rollback();
    t_capture_meets_rollback();
    t_restart_pending();
    t_spacing();
    t_rmax_projection();
    t_rmax_restart();
    t_masks();
    t_prop_outcomes();
    t_prop_reject_rollback();
    t_prop_meets();
    t_tail_rollback();
    t_prop_reject_words();
    t_rmax_meets();
    t_rmax_restart_load();
    t_soak();
    t_checker();
    finished = 1;
  end

endmodule
