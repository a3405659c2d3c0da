// Unit testbench of pk_dfe against a behavioural model of the loop formulas.

// The reference arithmetic mixes 32-bit and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_pk_dfe;

  import "DPI-C" function void tb_dfe_exit(input int code);

  `include "pk_defs.vh"

  localparam int unsigned SEED = 32'h1d2f_e0a5;
  localparam int PHASE_SYMS = 2500;
  localparam int N_PHASES = 7;
  localparam longint CYCLE_LIMIT = 2_000_000;
  localparam int RING = 64;
  localparam int SLOTS = 8;
  localparam int MAX_PRINT = 20;
  localparam int RND_SHIFT = PK_LOOP_F - PK_SOFT_F;
  localparam longint LU = longint'(1) <<< PK_LOOP_F;
  localparam longint LOOP_MAX = (longint'(1) <<< (PK_LOOP_W - 1)) - 1;
  localparam longint LOOP_MIN = -(longint'(1) <<< (PK_LOOP_W - 1));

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

  // DUT
  logic             clk = 1'b0;
  logic             rst_n;
  logic             dp_restart;
  logic             tr_sym_pre;
  logic             tr_sym_fin;
  logic             ffe_valid;
  logic [     23:0] ffe_y;
  logic [      7:0] ffe_num;
  logic [     15:0] cfg_mask;
  logic [16*18-1:0] bank_coef;
  logic [     23:0] tail_sum;
  logic [      1:0] seq_mode;
  logic [      2:0] seq_ref_sym;
  wire              dec_strobe;
  wire  [      2:0] dec_symbol;
  wire  [     11:0] dec_soft;
  wire  [     11:0] dec_error;
  wire  [     23:0] dfe_err_loop;
  wire  [     23:0] dfe_z_loop;
  wire  [      3:0] dfe_fb_level;
  wire              dfe_sat_evt;

  always #1.5 clk = ~clk;

  pk_dfe u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .dp_restart  (dp_restart),
      .tr_sym_pre  (tr_sym_pre),
      .tr_sym_fin  (tr_sym_fin),
      .ffe_valid   (ffe_valid),
      .ffe_y       (ffe_y),
      .ffe_num     (ffe_num),
      .cfg_mask    (cfg_mask),
      .bank_coef   (bank_coef),
      .tail_sum    (tail_sum),
      .seq_mode    (seq_mode),
      .seq_ref_sym (seq_ref_sym),
      .dec_strobe  (dec_strobe),
      .dec_symbol  (dec_symbol),
      .dec_soft    (dec_soft),
      .dec_error   (dec_error),
      .dfe_err_loop(dfe_err_loop),
      .dfe_z_loop  (dfe_z_loop),
      .dfe_fb_level(dfe_fb_level),
      .dfe_sat_evt (dfe_sat_evt)
  );

  bind pk_dfe pk_dfe_chk u_chk (.*);

  // MODEL STATE
  typedef struct packed {
    logic [16*18-1:0] coef;
    logic [15:0]      mask;
    logic [23:0]      tail;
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

  slot_t slot[SLOTS];
  exp_t exp_q[$];
  exp_t held;
  int model_history[PK_DFE_TAPS];  // D(k-1) first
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
  logic [16*18-1:0] coef_now;
  logic [15:0] mask_now;

  // PHASE KNOBS
  bit spacing_mix;
  coef_kind_e coef_kind;
  bit mask_random;
  z_kind_e z_kind;
  bit q_corner;
  bit modes_mixed;
  int restart_permille;
  int change_percent;

  // RESULTS AND COVERAGE
  int n_pass;
  int n_fail;
  int n_print;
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

  function automatic longint coef_of(logic [16*18-1:0] bank, int tap);
    logic signed [17:0] word;
    word = bank[(tap-1)*18+:18];
    return longint'(word);
  endfunction

  function automatic int level_of(int sym);
    return 2 * sym - 7;
  endfunction

  function automatic int rand_int(int low, int high);
    return low + int'($urandom_range(high - low));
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
    return sat_to(fb_sum(id) + longint'($signed(slot[id].tail)), PK_LOOP_W);
  endfunction

  function automatic longint model_b1(int id);
    if (!slot[id].mask[0]) return 0;
    return 2 * coef_of(slot[id].coef, 1) * longint'(model_history[0]);
  endfunction

  // Decides symbol slot id with y, mode and reference, and queues the port values
  function automatic void model_symbol(int id, longint y, logic [1:0] mode, logic [2:0] ref_sym,
                                       longint due);
    longint q_raw, q, b1_term, z_raw, z, e_raw, e, d8;
    int d2, sym, ref_level;
    exp_t x;

    q_raw = fb_sum(id) + longint'($signed(slot[id].tail));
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
    for (int i = 0; i < PK_DFE_TAPS; i++) model_history[i] = 0;
    for (int i = 0; i < RING; i++) begin
      event_pre[i] = 0;
      event_fin[i] = 0;
      event_ffe[i] = 0;
      event_boundary[i] = 0;
    end
    sym_index  = 0;
    last_short = 0;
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

  function automatic void new_bank();
    int pick;
    for (int tap = 1; tap <= PK_DFE_TAPS; tap++) coef_now[(tap-1)*18+:18] = new_coef(coef_kind);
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

  function automatic logic [23:0] choose_tail(int id);
    longint target, tail;
    int pick;
    if (q_corner && $urandom_range(2) == 0) begin
      pick = $urandom_range(3);
      case (pick)
        0: target = LOOP_MAX;
        1: target = LOOP_MAX + 1;
        2: target = LOOP_MIN;
        default: target = LOOP_MIN - 1;
      endcase
      tail = target - fb_sum(id);
      if (tail >= LOOP_MIN && tail <= LOOP_MAX) return 24'(tail);
    end
    case (coef_kind)
      COEF_SMALL: return 24'(rand_int(-(1 << 19), 1 << 19));
      default: return 24'($urandom);
    endcase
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
    q_corner = 0;
    modes_mixed = 1;
    restart_permille = 2;
    change_percent = 100;
    case (number)
      0: begin
        spacing_mix = 0;
        mask_random = 0;
        modes_mixed = 0;
        restart_permille = 0;
        change_percent = 20;
      end
      1: ;
      2: begin
        coef_kind = COEF_FULL;
        z_kind = Z_RANDOM;
      end
      3: begin
        coef_kind = COEF_MIXED;
        z_kind = Z_CORNER;
        q_corner = 1;
      end
      4: begin
        coef_kind = COEF_MIXED;
        z_kind = Z_RANDOM;
        restart_permille = 100;
      end
      5: begin
        reset_req = 1;
        restart_permille = 20;
      end
      default: begin
        coef_kind = COEF_MIXED;
        z_kind = Z_CORNER;
        q_corner = 1;
        restart_permille = 20;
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

  function automatic void monitor();
    exp_t x;
    if (cyc == 0) return;
    if (!rst_n) begin
      if (dec_strobe || dec_symbol != 0 || dec_soft != 0 || dec_error != 0) begin
        fail("decision ports not low in reset");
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
      if (!dp_restart && !ports_equal(held)) fail("decision ports changed without dec_strobe");
    end
    if (exp_q.size() > 0 && exp_q[0].due <= cyc) begin
      fail("expected decision overdue");
      void'(exp_q.pop_front());
    end
    if (dp_restart) held = '0;
  endfunction

  // PER-CYCLE DRIVER
  // At each edge the cycle that ends is checked and the inputs of the next one
  // are chosen; the model decides a symbol when its ffe_valid is driven.
  always @(posedge clk) begin
    longint n;
    int r, id;
    logic rst_n_next, restart_next, pre_next, fin_next, ffe_next;
    logic [23:0] y_next, tail_next;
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
      tail_next = 24'($urandom);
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
          end

          if (event_fin[r] != 0) begin
            id = event_fin[r] - 1;
            fin_next = 1'b1;
            tail_next = choose_tail(id);
            slot[id].tail = tail_next;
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

      event_pre[r] = 0;
      event_fin[r] = 0;
      event_ffe[r] = 0;

      rst_n <= rst_n_next;
      dp_restart <= restart_next;
      tr_sym_pre <= pre_next;
      tr_sym_fin <= fin_next;
      ffe_valid <= ffe_next;
      ffe_y <= y_next;
      ffe_num <= number_next;
      tail_sum <= tail_next;
      seq_mode <= mode_next;
      seq_ref_sym <= ref_next;
      bank_coef <= coef_now;
      cfg_mask <= mask_now;

      cyc++;
      if (!running && exp_q.size() == 0 && n > next_pre + 64) finish_test();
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
    $display("coverage: modes %0d/%0d/%0d, q/z/e saturation %0d/%0d/%0d, 16/48 spacings %0d/%0d",
             cov_mode[0], cov_mode[1], cov_mode[2], cov_qsat, cov_zsat, cov_esat, cov_short,
             cov_long);
    $display("coverage: restarts %0d (%0d in flight), resets %0d, masked symbols %0d", cov_restart,
             cov_restart_busy, cov_reset, cov_masked);
    $display("coverage: symbols not computed %0d", cov_uncomputed);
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
    require("checked decisions", n_pass, N_PHASES * PHASE_SYMS / 2);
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
    tr_sym_pre = 1'b0;
    tr_sym_fin = 1'b0;
    ffe_valid = 1'b0;
    ffe_y = '0;
    ffe_num = '0;
    cfg_mask = '0;
    bank_coef = '0;
    tail_sum = '0;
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
    set_phase(0);
    new_bank();
  end

endmodule
