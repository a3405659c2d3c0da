// Unit testbench of timing recovery against an implementation of its specification.

// The reference arithmetic mixes 32-bit and 64-bit integers on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_pk_tr;

  `include "pk_defs.vh"
  `include "pk_regmap.vh"

  localparam int MAXN = 1 << 17;  // interpolants, samples and symbols per run
  localparam longint ONE32 = longint'(1) <<< 32;
  localparam longint INT_MAX = 1717987;
  localparam longint STEP_MAX = longint'(1) <<< 24;
  localparam longint LU = longint'(1) <<< PK_LOOP_F;
  localparam int MAX_PRINT = 12;
  localparam longint CYCLE_LIMIT = 40_000_000;

  typedef enum int {
    SRC_RANDOM,
    SRC_FULL,
    SRC_SIGNAL
  } src_kind_e;

  typedef enum int {
    DEC_ZERO,
    DEC_RANDOM,
    DEC_PUSH_UP,
    DEC_PUSH_DOWN,
    DEC_SIGNAL
  } dec_kind_e;

  // DUT
  logic        clk = 1'b0;
  logic        rst_n;
  logic        dp_restart;
  logic [ 4:0] cfg_cursor;
  logic [31:0] cfg_tr;
  logic [31:0] cfg_tr_gear;
  logic [31:0] cfg_tr_anchor;
  logic [ 2:0] seq_state;
  logic [23:0] seq_mse;
  logic        lc_valid;
  logic [15:0] lc_sample;
  logic        dec_strobe;
  logic [23:0] dfe_z_loop;
  logic [ 3:0] dfe_fb_level;
  wire         tr_ip_valid;
  wire  [15:0] tr_ip_value;
  wire  [ 7:0] tr_ip_num;
  wire         tr_sym_pre;
  wire         tr_sym_fin;
  wire  [ 7:0] tr_sym_num;
  wire  [31:0] tr_status;
  wire         tr_slip_evt;
  wire         tr_sat_evt;
  wire         tr_cur_valid;
  wire         tr_cur_half;

  always #1.5 clk = ~clk;

  pk_tr u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .dp_restart  (dp_restart),
      .cfg_cursor  (cfg_cursor),
      .cfg_tr      (cfg_tr),
      .cfg_tr_gear (cfg_tr_gear),
      .cfg_tr_anchor(cfg_tr_anchor),
      .seq_state   (seq_state),
      .seq_mse     (seq_mse),
      .lc_valid    (lc_valid),
      .lc_sample   (lc_sample),
      .dec_strobe  (dec_strobe),
      .dfe_z_loop  (dfe_z_loop),
      .dfe_fb_level(dfe_fb_level),
      .tr_ip_valid (tr_ip_valid),
      .tr_ip_value (tr_ip_value),
      .tr_ip_num   (tr_ip_num),
      .tr_sym_pre  (tr_sym_pre),
      .tr_sym_fin  (tr_sym_fin),
      .tr_sym_num  (tr_sym_num),
      .tr_status   (tr_status),
      .tr_slip_evt (tr_slip_evt),
      .tr_sat_evt  (tr_sat_evt),
      .tr_cur_valid(tr_cur_valid),
      .tr_cur_half (tr_cur_half)
  );

  bind pk_tr pk_tr_chk u_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .dp_restart (dp_restart),
      .lc_valid   (lc_valid),
      .tr_ip_valid(tr_ip_valid),
      .tr_ip_num  (tr_ip_num),
      .tr_sym_pre (tr_sym_pre),
      .tr_sym_fin (tr_sym_fin),
      .tr_sym_num (tr_sym_num),
      .tr_slip_evt(tr_slip_evt),
      .dec_strobe (dec_strobe),
      .cfg_cursor (cfg_cursor)
  );

  // RUN CONTROL
  longint    cyc = 0;
  int        errors = 0;
  int        printed = 0;
  int        n_pass = 0;
  int        n_fail = 0;
  bit        running = 0;
  longint    t0 = 0;  // cycle of the lc_valid of sample 0
  int        rs_left = 0;  // restart cycles still to drive
  int        rs_gap = 0;  // cycles from the end of restart to sample 0
  bit        rs_quiet = 0;  // outputs must be quiet this cycle
  bit        sat_check = 1;  // compare the CNT_SAT_TR events at the end of the test
  bit        rs_hold = 1;  // checks off from a restart request to the end of restart
  longint    rz = 0;  // ramp of the random decisions
  int        rz_dir = 1;
  src_kind_e src_kind = SRC_RANDOM;
  dec_kind_e dec_kind = DEC_ZERO;
  int        src_amp = 4096;
  real       src_eps = 0.0;
  real       src_tau0 = 0.0;

  function automatic void fail(input string msg);
    errors++;
    if (printed < MAX_PRINT) begin
      printed++;
      $display("[%0d] ERROR %s", cyc, msg);
    end
  endfunction

  // REFERENCE MODEL
  int     xs                                               [MAXN];  // conditioned samples
  int     src_sym                                          [MAXN];  // transmitted levels
  int     n_smp;
  int     m_k;  // cursor in force
  longint m_mu0;
  bit     m_en;
  int     m_kp;
  int     m_ki;
  longint m_mu                                             [MAXN];
  longint m_b                                              [MAXN];
  int     m_adv                                            [MAXN];
  bit     m_one                                            [MAXN];
  longint m_newest                                         [MAXN];
  int     m_n;  // interpolants placed
  longint m_mu_next;
  longint m_b_next;
  int     m_adv_next;
  longint m_last_slip;
  longint m_delta;  // step correction in force for the NCO
  longint s_anchor                                         [MAXN];
  int     s_nk                                             [MAXN];
  longint s_delta                                          [MAXN];
  int     s_count;  // symbols scheduled
  int     s_dec;  // symbols decided
  int     s_applied;  // decisions seen by the NCO
  longint l_int;
  longint l_z_prev;
  longint l_d_prev;
  longint l_r_prev;
  bit     l_trk;  // acquisition over
  int     l_acq_count;  // updates made in the acquisition gear
  int     m_val                                            [MAXN];  // interpolant values
  int     st_init;  // sequencer state before the first decision
  int     st_after                                         [MAXN];  // state after decision k
  int     mse_init;  // M before the first decision
  int     mse_after                                        [MAXN];  // M after decision k
  bit     l_rel;  // hold released
  int     l_cnt;  // decisions from the release
  int     l_held_count;
  int     l_gate_count;
  int     l_rel_at;
  int     st_set_mse;
  int     dec_issued;
  longint st_set_cyc;
  int     st_set_val;
  longint pre_cyc                                          [   $];
  int     pre_num                                          [   $];
  longint fin_cyc                                          [   $];
  int     fin_num                                          [   $];
  longint dec_cyc                                          [   $];
  longint dec_z                                            [   $];
  longint dec_d                                            [   $];
  longint st_cyc                                           [   $];
  longint st_val                                           [   $];
  int     out_next;
  int     got_v                                            [MAXN];
  int     exp_sat;
  int     got_sat;
  int     n_slip_up;
  int     n_slip_down;
  int     n_one;
  int     n_pair;
  int     mu_seen                                          [4096];
  longint err_acc;
  int     err_cnt;
  int     sym_wrong;

  function automatic longint rnd(input longint x, input int n);
    return (x + (longint'(1) <<< (n - 1))) >>> n;
  endfunction

  function automatic longint clamp(input longint x, input longint lim, inout bit hit);
    if (x > lim) begin
      hit = 1;
      return lim;
    end
    if (x < -lim) begin
      hit = 1;
      return -lim;
    end
    return x;
  endfunction

  function automatic longint t_lc(input longint m);
    return t0 + 16 * m;
  endfunction

  function automatic longint xval(input longint m);
    return (m < 0) ? 0 : longint'(xs[m]);
  endfunction

  function automatic longint bb(input int n);
    return (n < m_n) ? m_b[n] : m_b_next;
  endfunction

  function automatic void model_reset();
    m_n = 0;
    m_mu_next = longint'(cfg_tr[PK_TR_MU0_LSB+:PK_TR_MU0_W]) <<< PK_TR_MU0_SH;
    m_b_next = 0;
    m_adv_next = 1;
    m_last_slip = -1000;
    m_delta = 0;
    m_k = cfg_cursor;
    s_count = 0;
    s_dec = 0;
    s_applied = 0;
    l_int = 0;
    l_z_prev = 0;
    l_d_prev = 0;
    l_r_prev = 0;
    l_trk = 0;
    l_acq_count = 0;
    l_rel = 0;
    l_cnt = 0;
    l_held_count = 0;
    l_gate_count = 0;
    l_rel_at = -1;
    dec_issued = 0;
    st_set_cyc = -1;
    n_smp = 0;
    out_next = 0;
    pre_cyc.delete();
    pre_num.delete();
    fin_cyc.delete();
    fin_num.delete();
    dec_cyc.delete();
    dec_z.delete();
    dec_d.delete();
    st_cyc.delete();
    st_val.delete();
  endfunction

  // Form and hand-out cycle of interpolant n, by the one-sided rule of the latency section
  function automatic void model_form(input int n);
    int nk;
    int t;
    int c;
    bit one;
    nk = n | 1;
    t  = nk - n;
    c  = nk - m_k;
    if (c > n) one = bb(n + 1) == m_b[n];
    else if (c < 0) one = 0;
    else one = (m_b[n] - m_b[c]) > (m_k - t);
    m_one[n] = one;
    m_newest[n] = m_b[n] + (one ? 1 : 2);
    if (one) n_one++;
  endfunction

  // Hand-out cycle: 4 cycles after the newest sample, one less for the first of two that share it.
  // Called once the newest sample has arrived, when interpolant n + 1 is placed if it shares it.
  function automatic longint model_tout(input int n);
    bit first;
    first = (n + 1 < m_n) && (m_newest[n+1] == m_newest[n]);
    return t_lc(m_newest[n]) + 4 - (first ? 1 : 0);
  endfunction

  // NCO steps for every interpolant on basepoint r, when sample r arrives
  function automatic void model_round(input longint r);
    int first_n;
    first_n = m_n;
    while (m_b_next == r) begin
      int n;
      longint p;
      longint mu;
      int adv;
      n = m_n;
      m_mu[n] = m_mu_next;
      m_b[n] = r;
      m_adv[n] = m_adv_next;
      mu_seen[m_mu_next>>>20]++;
      if ((n + m_k) % 2 == 1) begin
        s_anchor[s_count] = r + m_k;
        s_nk[s_count] = n + m_k;
        pre_cyc.push_back(t_lc(r + m_k + 1) + 4);
        pre_num.push_back((n + m_k) % 256);
        fin_cyc.push_back(t_lc(r + m_k + 2) + 4);
        fin_num.push_back((n + m_k) % 256);
        s_count++;
      end
      while (s_applied < s_count && s_anchor[s_applied] + 4 <= r) begin
        if (s_applied >= s_dec) begin
          fail($sformatf("model: symbol %0d needed by the NCO before its decision", s_applied));
          break;
        end
        m_delta = s_delta[s_applied];
        s_applied++;
      end
      p   = m_mu_next + m_delta;
      adv = 1;
      mu  = p;
      if (p >= ONE32) begin
        if (n + 1 - m_last_slip <= 63) mu = ONE32 - 1;
        else begin
          mu  = p - ONE32;
          adv = 2;
        end
      end else if (p < 0) begin
        if (n + 1 - m_last_slip <= 63) mu = 0;
        else begin
          mu  = p + ONE32;
          adv = 0;
        end
      end
      if (adv != 1) begin
        m_last_slip = n + 1;
        if (adv == 2) n_slip_up++;
        else n_slip_down++;
      end
      m_mu_next  = mu;
      m_adv_next = adv;
      m_b_next   = r + adv;
      m_n++;
    end
    for (int n = first_n; n < m_n; n++) model_form(n);
  endfunction

  function automatic int model_value(input int n, output bit saturated);
    longint mm;
    longint a;
    longint c;
    longint f2;
    longint g1;
    longint h[4];
    longint w[4];
    longint sum;
    longint v;
    longint m;
    mm = m_mu[n] >>> 20;
    m  = m_b[n];
    a  = rnd(mm * (mm - 4096), 9);
    c  = rnd(a * mm, 12);
    f2 = rnd((c + a) * 5461, 15);
    g1 = rnd((c + 4 * a) * 5461, 15) + 8 * mm;
    if (!m_one[n]) begin
      h[0] = rnd(a, 1) - f2;
      h[2] = 8 * mm - rnd(c, 1);
      h[3] = f2;
      h[1] = 32768 - h[0] - h[2] - h[3];
      for (int i = 0; i < 4; i++) w[i] = xval(m - 1 + i);
    end else begin
      h[0] = -f2;
      h[1] = rnd(c, 1) + a;
      h[3] = g1;
      h[2] = 32768 - h[0] - h[1] - h[3];
      for (int i = 0; i < 4; i++) w[i] = xval(m - 2 + i);
    end
    sum = 0;
    for (int i = 0; i < 4; i++) sum += h[i] * w[i];
    v = rnd(sum, 15);
    saturated = 0;
    if (v > 32767) begin
      v = 32767;
      saturated = 1;
    end else if (v < -32768) begin
      v = -32768;
      saturated = 1;
    end
    return int'(v);
  endfunction

  // Loop update of one decision
  function automatic longint rnd0(input longint x, input int n);
    return (n == 0) ? x : rnd(x, n);
  endfunction

  function automatic bit trk_state(input int st);
    return st == PK_SEQ_TRAIN || st == PK_SEQ_DATA || st == PK_SEQ_FAIL;
  endfunction

  function automatic void model_decide(input longint z, input longint d);
    longint tau;
    longint rho;
    longint theta;
    longint r;
    int st;
    int len;
    int kp;
    int ki;
    int hold;
    int gate;
    int m;
    bit hit;
    bit skip;
    tau = z * l_d_prev - l_z_prev * d;
    r = m_val[s_nk[s_dec] - m_k];
    rho = r * l_d_prev - l_r_prev * d;
    theta = tau;
    if (cfg_tr_anchor[PK_TR_ANCHOR_EN])
      theta = tau + rnd0(rho <<< 6, int'(cfg_tr_anchor[PK_TR_ANCHOR_SHIFT_LSB+:PK_TR_SHIFT_W]));

    // hold and error gate
    hold = int'(cfg_tr_anchor[PK_TR_ANCHOR_HOLD_LSB+:PK_TR_SHIFT_W]);
    gate = int'(cfg_tr_anchor[PK_TR_ANCHOR_GATE_LSB+:PK_TR_ANCHOR_GATE_W]);
    m = (s_dec == 0) ? mse_init : mse_after[s_dec-1];
    if (!l_rel && (hold == 0 || hold >= 24 || m < (1 << hold))) begin
      l_rel = 1;
      l_rel_at = s_dec;
    end
    skip = 0;
    if (!l_rel) begin
      skip = 1;
      l_held_count++;
    end else if (gate != 0 && (z - d * LU > longint'(gate) * 256 ||
                               d * LU - z > longint'(gate) * 256)) begin
      skip = 1;
      l_gate_count++;
    end
    if (skip) theta = 0;

    // gear of this symbol
    st  = (s_dec == 0) ? st_init : st_after[s_dec-1];
    len = int'(cfg_tr_gear[PK_TR_GEAR_LEN_LSB+:PK_TR_GEAR_LEN_W]);
    if (len == 0 ? trk_state(st) : (l_rel && ((l_cnt < (1 << 18) ? l_cnt : (1 << 18) - 1) >> 6) >= len))
      l_trk = 1;
    kp = m_kp;
    ki = m_ki;
    if (cfg_tr_gear[PK_TR_GEAR_EN] && !l_trk) begin
      kp = int'(cfg_tr_gear[PK_TR_GEAR_KP_LSB+:PK_TR_SHIFT_W]);
      ki = int'(cfg_tr_gear[PK_TR_GEAR_KI_LSB+:PK_TR_SHIFT_W]);
      l_acq_count++;
    end

    hit = 0;
    if (m_en) begin
      longint delta;
      l_int = clamp(l_int + ((theta <<< 16) >>> ki), INT_MAX, hit);
      delta = clamp(l_int + ((theta <<< 16) >>> kp), STEP_MAX, hit);
      s_delta[s_dec] = delta;
    end else begin
      s_delta[s_dec] = l_int;
    end
    if (hit) exp_sat++;
    if (l_rel) l_cnt++;
    l_z_prev = z;
    l_d_prev = d;
    l_r_prev = r;
    s_dec++;
  endfunction

  // STIMULUS
  function automatic real rc_pulse(input real t);
    real beta;
    real x;
    real den;
    real s;
    beta = 0.35;
    x = t / 2.0;
    s = (x == 0.0) ? 1.0 : $sin(3.141592653589793 * x) / (3.141592653589793 * x);
    den = 1.0 - (2.0 * beta * x) * (2.0 * beta * x);
    if (den < 1e-6 && den > -1e-6) return 0.25 * 3.141592653589793 * s;
    return s * $cos(3.141592653589793 * beta * x) / den;
  endfunction

  function automatic int make_sample(input int m);
    case (src_kind)
      SRC_FULL: begin
        return $signed(16'($urandom));
      end
      SRC_SIGNAL: begin
        real acc;
        real period;
        int  i_lo;
        int  i_hi;
        period = 2.0 * (1.0 + src_eps);
        i_lo   = int'($floor((m - 16.0 - src_tau0) / period));
        i_hi   = int'($floor((m + 16.0 - src_tau0) / period)) + 1;
        if (i_lo < 0) i_lo = 0;
        acc = 0.0;
        for (int i = i_lo; i <= i_hi; i++) begin
          acc += src_sym[i] * rc_pulse(m - src_tau0 - i * period);
        end
        return int'($floor(acc * 1024.0 + 0.5));
      end
      default: begin
        return int'($urandom_range(2 * src_amp)) - src_amp;
      end
    endcase
  endfunction

  function automatic int rand_level();
    return 2 * int'($urandom_range(7)) - 7;
  endfunction

  // Decision inputs for symbol index k
  function automatic void make_decision(input int k, output longint z, output longint d);
    case (dec_kind)
      DEC_RANDOM: begin
        // A bouncing ramp of z with D = 1 gives long runs of one sign of tau, so the step
        // correction swings between its limits and the phase wraps both ways.
        rz = rz + rz_dir * longint'($urandom_range(1 << 17));
        if (rz > (1 << 22)) rz_dir = -1;
        if (rz < -(1 << 22)) rz_dir = 1;
        z = rz;
        d = ($urandom_range(7) == 0) ? rand_level() : 1;
      end
      DEC_PUSH_UP, DEC_PUSH_DOWN: begin
        // z = (Z, 0, 0) and D = (1, 1, 3) give a net tau of 2 Z every three symbols
        z = (k % 3 == 0) ? ((dec_kind == DEC_PUSH_UP) ? 8 * LU : -8 * LU) : 0;
        d = (k % 3 == 2) ? 3 : 1;
      end
      DEC_SIGNAL: begin
        int c;
        longint v;
        c = s_nk[k] - m_k;
        if (c >= out_next) begin
          fail($sformatf("tb: cursor %0d of symbol %0d not handed out at its fin", c, k));
          v = 0;
        end else begin
          v = got_v[c];
        end
        z = v <<< (PK_LOOP_F - PK_SMP_F);
        d = (v >= 0) ? 5 : -5;
      end
      default: begin
        z = 0;
        d = 0;
      end
    endcase
  endfunction

  // CYCLE PROCESS
  // Checks the outputs of cycle cyc, then drives the inputs of cycle cyc + 1.
  always @(posedge clk) begin
    longint nxt;
    bit exp_pre;
    bit exp_fin;
    nxt = cyc + 1;

    // interpolants
    if (rs_hold) begin
      if (rs_quiet && (tr_ip_valid || tr_sym_pre || tr_sym_fin || tr_slip_evt))
        fail("output during restart");
    end else begin
      if (tr_ip_valid) begin
        if (out_next >= m_n) begin
          fail($sformatf("interpolant %0d not placed by the model", out_next));
        end else begin
          bit sat;
          int v;
          v = model_value(out_next, sat);
          if (sat) exp_sat++;
          m_val[out_next] = v;
          got_v[out_next] = $signed(tr_ip_value);
          if (tr_ip_num != 8'(out_next))
            fail($sformatf("interpolant number %0d, expected %0d", tr_ip_num, out_next % 256));
          if (cyc != model_tout(out_next)) begin
            fail($sformatf(
                 "interpolant %0d at cycle %0d, expected %0d (b %0d, one-sided %0d)",
                 out_next,
                 cyc,
                 model_tout(
                     out_next
                 ),
                 m_b[out_next],
                 m_one[out_next]
                 ));
          end
          if (model_tout(out_next) == t_lc(m_newest[out_next]) + 3) n_pair++;
          if ($signed(tr_ip_value) != v)
            fail($sformatf(
                 "interpolant %0d value %0d, expected %0d (mu %0d, b %0d, one-sided %0d)",
                 out_next,
                 $signed(
                     tr_ip_value
                 ),
                 v,
                 m_mu[out_next] >>> 20,
                 m_b[out_next],
                 m_one[out_next]
                 ));
          if (tr_slip_evt != (m_adv[out_next] != 1))
            fail(
                $sformatf(
                "interpolant %0d slip flag %0d, advance %0d", out_next, tr_slip_evt, m_adv[out_next]
                ));
        end
        out_next++;
      end else begin
        if (tr_slip_evt) fail("slip event without an interpolant");
        if (out_next < m_n && t_lc(m_newest[out_next]) + 4 < cyc) begin
          fail($sformatf(
               "interpolant %0d missing at cycle %0d", out_next, t_lc(m_newest[out_next]) + 4));
          out_next++;
        end
      end

      // symbol strobes
      exp_pre = pre_cyc.size() > 0 && pre_cyc[0] == cyc;
      exp_fin = fin_cyc.size() > 0 && fin_cyc[0] == cyc;
      if (tr_sym_pre != exp_pre) fail($sformatf("pre %0d, expected %0d", tr_sym_pre, exp_pre));
      if (tr_sym_fin != exp_fin) fail($sformatf("fin %0d, expected %0d", tr_sym_fin, exp_fin));
      if (exp_pre && tr_sym_pre && tr_sym_num != 8'(pre_num[0]))
        fail($sformatf("pre number %0d, expected %0d", tr_sym_num, pre_num[0]));
      if (!exp_pre && exp_fin && tr_sym_fin && tr_sym_num != 8'(fin_num[0]))
        fail($sformatf("fin number %0d, expected %0d", tr_sym_num, fin_num[0]));
      if (exp_pre) begin
        void'(pre_cyc.pop_front());
        void'(pre_num.pop_front());
      end
      if (exp_fin) begin
        longint z;
        longint d;
        make_decision(s_dec, z, d);
        if (s_nk[s_dec] % 256 != fin_num[0]) fail("tb: decision out of step with the symbols");
        if (dec_kind == DEC_SIGNAL) begin
          err_acc += (z - d * LU) * (z - d * LU) / 256;
          err_cnt++;
        end
        model_decide(z, d);
        dec_cyc.push_back(cyc + 7);
        dec_z.push_back(z);
        dec_d.push_back(d);
        st_cyc.push_back(cyc + 7 + 9);
        st_val.push_back(l_int);
        void'(fin_cyc.pop_front());
        void'(fin_num.pop_front());
      end
      if (pre_cyc.size() > 0 && pre_cyc[0] < cyc) begin
        fail($sformatf("pre of symbol %0d missing at cycle %0d", pre_num[0], pre_cyc[0]));
        void'(pre_cyc.pop_front());
        void'(pre_num.pop_front());
      end

      // integrator readout
      if (st_cyc.size() > 0 && st_cyc[0] == cyc) begin
        if ($signed(tr_status) != st_val[0])
          fail($sformatf("TR_STATUS %0d, expected %0d", $signed(tr_status), st_val[0]));
        void'(st_cyc.pop_front());
        void'(st_val.pop_front());
      end
    end
    if (tr_sat_evt && !rs_hold) got_sat++;

    // restart
    rs_quiet <= dp_restart;
    if (rs_left > 0) begin
      dp_restart <= 1'b1;
      rs_left = rs_left - 1;
      if (rs_left == 0) begin
        t0 = nxt + 1 + rs_gap;
        running = 1;
        rs_hold = 0;
      end
    end else begin
      dp_restart <= 1'b0;
    end

    // samples
    lc_valid <= 1'b0;
    if (running && rs_left == 0 && nxt >= t0 && (nxt - t0) % 16 == 0) begin
      longint r;
      r = (nxt - t0) / 16;
      if (r >= MAXN - 8) begin
        fail("tb: run longer than the model arrays");
        running = 0;
      end else begin
        xs[r] = make_sample(int'(r));
        n_smp = int'(r) + 1;
        lc_valid  <= 1'b1;
        lc_sample <= 16'(xs[r]);
        model_round(r);
      end
    end

    // sequencer state, set two cycles after each decision as the sequencer does
    if (nxt == st_set_cyc) begin
      seq_state <= 3'(st_set_val);
      seq_mse   <= 24'(st_set_mse);
    end

    // decisions
    dec_strobe <= 1'b0;
    if (dec_cyc.size() > 0 && dec_cyc[0] == nxt) begin
      st_set_cyc = nxt + 2;
      st_set_val = st_after[dec_issued];
      st_set_mse = mse_after[dec_issued];
      dec_issued++;
      dec_strobe   <= 1'b1;
      dfe_z_loop   <= 24'(dec_z[0]);
      dfe_fb_level <= 4'(dec_d[0]);
      void'(dec_cyc.pop_front());
      void'(dec_z.pop_front());
      void'(dec_d.pop_front());
    end

    cyc <= nxt;
    if (cyc > CYCLE_LIMIT) begin
      $display("tb: cycle limit reached");
      $finish;
    end
  end

  // SEQUENCES
  // Restart with a new cursor and TR_CFG; samples start gap cycles after restart ends.
  task automatic restart(input int k, input bit en, input int kp, input int ki, input int mu0,
                         input int gap);
    @(negedge clk);
    running = 0;
    rs_hold = 1;
    cfg_cursor = 5'(k);
    cfg_tr = 0;
    cfg_tr[PK_TR_KP_LSB+:PK_TR_SHIFT_W] = 5'(kp);
    cfg_tr[PK_TR_KI_LSB+:PK_TR_SHIFT_W] = 5'(ki);
    cfg_tr[PK_TR_EN] = en;
    cfg_tr[PK_TR_MU0_LSB+:PK_TR_MU0_W] = 8'(mu0);
    m_en = en;
    m_kp = kp;
    m_ki = ki;
    seq_state = 3'(st_init);
    seq_mse = 24'(mse_init);
    model_reset();
    rs_gap  = gap;
    rs_left = 4;
    @(negedge clk);
    while (rs_left > 0) @(negedge clk);
  endtask

  task automatic run_interpolants(input int count);
    while (m_n < count) @(negedge clk);
  endtask

  // Lets the placed interpolants leave, then stops the samples and the checks until the next restart.
  task automatic drain();
    int last;
    // Zero detector input leaves the loop unchanged, so no loop saturation is in flight at the end
    dec_kind = DEC_ZERO;
    repeat (100) @(negedge clk);
    last = m_n - 3;
    while (out_next < last) @(negedge clk);
    rs_hold = 1;
    running = 0;
    repeat (100) @(negedge clk);
  endtask

  task automatic begin_test(input string name);
    errors = 0;
    printed = 0;
    exp_sat = 0;
    got_sat = 0;
    n_slip_up = 0;
    n_slip_down = 0;
    n_one = 0;
    n_pair = 0;
    err_acc = 0;
    err_cnt = 0;
    for (int i = 0; i < 4096; i++) mu_seen[i] = 0;
    $display("--- %s", name);
  endtask

  task automatic end_test(input string name);
    if (sat_check && exp_sat != got_sat)
      fail($sformatf("CNT_SAT_TR events %0d, expected %0d", got_sat, exp_sat));
    if (errors == 0) n_pass++;
    else n_fail++;
    $display(
        "%s: %s (%0d interpolants, slips +%0d -%0d, one-sided %0d, pairs %0d, saturations %0d)",
        name, errors == 0 ? "PASS" : "FAIL", out_next, n_slip_up, n_slip_down, n_one, n_pair,
        got_sat);
  endtask

  function automatic int mu_coverage();
    int n;
    n = 0;
    for (int i = 0; i < 4096; i++) if (mu_seen[i] != 0) n++;
    return n;
  endfunction

  // TESTS
  task automatic t_matched();
    begin_test("matched_delay");
    src_kind = SRC_FULL;
    dec_kind = DEC_RANDOM;
    restart(3, 0, 0, 0, 0, 0);
    run_interpolants(3000);
    // With mu = 0 and the loop off, interpolant n is sample n, 36 cycles after it arrived
    for (int n = 0; n < 2990; n++) begin
      bit sat;
      if (model_value(n, sat) != xs[n] || model_tout(n) != t_lc(n) + 36) begin
        fail($sformatf("interpolant %0d differs from the matched delay", n));
        break;
      end
    end
    drain();
    end_test("matched_delay");
  endtask

  task automatic t_fixed_mu();
    int mus[5] = '{1, 8'h40, 8'h80, 8'hAB, 8'hFF};
    begin_test("fixed_mu");
    src_kind = SRC_FULL;
    dec_kind = DEC_RANDOM;
    foreach (mus[i]) begin
      restart(i * 7, 0, 0, 0, mus[i], i);
      run_interpolants(1500);
      drain();
    end
    end_test("fixed_mu");
  endtask

  task automatic t_drift(input bit up, input int k);
    string name;
    name = $sformatf("drift_%0s_k%0d", up ? "up" : "dn", k);
    begin_test(name);
    src_kind = SRC_RANDOM;
    src_amp  = 6000;
    dec_kind = up ? DEC_PUSH_UP : DEC_PUSH_DOWN;
    restart(k, 1, 31, 24, 8'h80, 2);
    // Drive the integrator to its limit, then hold it there with zero detector output
    while (l_int != (up ? INT_MAX : -INT_MAX)) @(negedge clk);
    dec_kind = DEC_ZERO;
    run_interpolants(m_n + 11000);
    drain();
    if (mu_coverage() < 3000) fail($sformatf("only %0d of 4096 fractions reached", mu_coverage()));
    if ((up ? n_slip_up : n_slip_down) < 3) fail("too few slips");
    end_test(name);
  endtask

  task automatic t_random_loop(input int k, input int kp);
    string name;
    name = $sformatf("random_loop_k%0d_kp%0d", k, kp);
    begin_test(name);
    src_kind = SRC_RANDOM;
    src_amp  = 12000;
    dec_kind = DEC_RANDOM;
    restart(k, 1, kp, 8, $urandom_range(255), $urandom_range(3));
    run_interpolants(8000);
    src_kind = SRC_FULL;
    run_interpolants(9000);
    drain();
    if (n_slip_up == 0 || n_slip_down == 0) fail("slips of both signs expected");
    end_test(name);
  endtask

  // Integrator mean over interpolants 16,000 to 24,000 against the offset, and the settled error
  task automatic settle_check(input string name);
    longint target;
    longint i_acc;
    int i_cnt;
    run_interpolants(16000);
    err_acc = 0;
    err_cnt = 0;
    i_acc   = 0;
    i_cnt   = 0;
    while (m_n < 24000) begin
      @(negedge clk);
      if (cyc % 32 == 0) begin
        i_acc += l_int;
        i_cnt++;
      end
    end
    drain();
    target = longint'(src_eps * 4294967296.0);
    $display("%s: integrator mean %0d (target %0d), mean squared error %0.5f LU^2", name,
             i_acc / i_cnt, target, (err_cnt > 0) ? (err_acc * 256.0 / err_cnt / LU / LU) : -1.0);
    if (i_acc / i_cnt - target > 43000 || target - i_acc / i_cnt > 43000)
      fail("integrator not within 10 ppm of the offset");
    if (err_cnt == 0 || err_acc * 256.0 / err_cnt / LU / LU > 0.1)
      fail("loop did not settle on the symbol phase");
  endtask

  task automatic t_acquire(input real ppm, input real tau0, input int k);
    string name;
    name = $sformatf("acquire_%0dppm_k%0d", int'(ppm), k);
    begin_test(name);
    for (int i = 0; i < MAXN; i++) src_sym[i] = ($urandom_range(1) != 0) ? 5 : -5;
    src_kind = SRC_SIGNAL;
    src_eps  = ppm * 1e-6;
    src_tau0 = tau0;
    dec_kind = DEC_SIGNAL;
    restart(k, 1, 12, 19, 0, 0);
    settle_check(name);
    end_test(name);
  endtask

  // Acquisition gear until the first TRAIN symbol, or for LEN * 64 decisions; a later return
  // of the state to SYNC must not bring the acquisition gear back
  task automatic t_gear(input int k, input int len);
    string name;
    int expect_acq;
    name = $sformatf("gear_len%0d_k%0d", len, k);
    begin_test(name);
    src_kind = SRC_RANDOM;
    src_amp  = 9000;
    dec_kind = DEC_RANDOM;
    st_init  = PK_SEQ_AGC;
    for (int j = 0; j < MAXN; j++) begin
      if (j < 150) st_after[j] = PK_SEQ_AGC;
      else if (j < 400) st_after[j] = PK_SEQ_BLIND;
      else if (j < 700) st_after[j] = PK_SEQ_SYNC;
      else if (j < 900) st_after[j] = PK_SEQ_TRAIN;
      else if (j < 1200) st_after[j] = PK_SEQ_SYNC;
      else st_after[j] = PK_SEQ_DATA;
    end
    cfg_tr_gear = 0;
    cfg_tr_gear[PK_TR_GEAR_KP_LSB+:PK_TR_SHIFT_W] = 5'd4;
    cfg_tr_gear[PK_TR_GEAR_KI_LSB+:PK_TR_SHIFT_W] = 5'd12;
    cfg_tr_gear[PK_TR_GEAR_EN] = 1'b1;
    cfg_tr_gear[PK_TR_GEAR_LEN_LSB+:PK_TR_GEAR_LEN_W] = 12'(len);
    cfg_tr_anchor = 0;
    restart(k, 1, 7, 15, $urandom_range(255), $urandom_range(3));
    run_interpolants(3600);
    drain();
    // symbol j takes the state after decision j - 1, so TRAIN reaches symbol 701 first
    expect_acq = (len == 0) ? 701 : 64 * len;
    if (l_acq_count != expect_acq)
      fail($sformatf("%0d updates in the acquisition gear, expected %0d", l_acq_count, expect_acq));
    cfg_tr_gear = 0;
    st_init = PK_SEQ_IDLE;
    for (int j = 0; j < MAXN; j++) st_after[j] = PK_SEQ_IDLE;
    end_test(name);
  endtask

  // Reference detector added to the loop at several gains, with slips of both signs
  task automatic t_anchor(input int k, input int shift);
    string name;
    name = $sformatf("anchor_s%0d_k%0d", shift, k);
    begin_test(name);
    src_kind = SRC_RANDOM;
    src_amp  = 14000;
    dec_kind = DEC_RANDOM;
    cfg_tr_anchor = 0;
    cfg_tr_anchor[PK_TR_ANCHOR_SHIFT_LSB+:PK_TR_SHIFT_W] = 5'(shift);
    cfg_tr_anchor[PK_TR_ANCHOR_EN] = 1'b1;
    restart(k, 1, 2, 9, $urandom_range(255), $urandom_range(3));
    run_interpolants(8000);
    src_kind = SRC_FULL;
    run_interpolants(10000);
    drain();
    // At a shift of 0 the reference term of the random samples outweighs the ramp of z
    if (shift > 0 && (n_slip_up == 0 || n_slip_down == 0)) fail("slips of both signs expected");
    cfg_tr_anchor = 0;
    end_test(name);
  endtask

  // Acquisition on a clean two-level signal with both gears and the anchor on
  task automatic t_acquire_geared(input real ppm, input real tau0, input int k);
    string name;
    name = $sformatf("acquire_geared_%0dppm_k%0d", int'(ppm), k);
    begin_test(name);
    for (int i = 0; i < MAXN; i++) src_sym[i] = ($urandom_range(1) != 0) ? 5 : -5;
    src_kind = SRC_SIGNAL;
    src_eps  = ppm * 1e-6;
    src_tau0 = tau0;
    dec_kind = DEC_SIGNAL;
    cfg_tr_gear = 0;
    cfg_tr_gear[PK_TR_GEAR_KP_LSB+:PK_TR_SHIFT_W] = 5'd10;
    cfg_tr_gear[PK_TR_GEAR_KI_LSB+:PK_TR_SHIFT_W] = 5'd16;
    cfg_tr_gear[PK_TR_GEAR_EN] = 1'b1;
    cfg_tr_gear[PK_TR_GEAR_LEN_LSB+:PK_TR_GEAR_LEN_W] = 12'd40;
    cfg_tr_anchor = 0;
    cfg_tr_anchor[PK_TR_ANCHOR_SHIFT_LSB+:PK_TR_SHIFT_W] = 5'd4;
    cfg_tr_anchor[PK_TR_ANCHOR_EN] = 1'b1;
    restart(k, 1, 12, 21, 0, 0);
    settle_check(name);
    if (l_acq_count != 2560) fail($sformatf("%0d acquisition updates, expected 2560", l_acq_count));
    cfg_tr_gear   = 0;
    cfg_tr_anchor = 0;
    end_test(name);
  endtask

  // Hold until the MSE falls below 2^HOLD, error gate, and the gear counted from the release
  task automatic t_hold_gate(input int k, input int hold, input int gate, input int len);
    string name;
    int rel;
    name = $sformatf("hold%0d_gate%0d_len%0d_k%0d", hold, gate, len, k);
    begin_test(name);
    src_kind = SRC_RANDOM;
    src_amp  = 9000;
    dec_kind = DEC_RANDOM;
    rel = 300 + $urandom_range(400);
    mse_init = (1 << 22) - 1;
    for (int j = 0; j < MAXN; j++) begin
      if (j < rel - 1) mse_after[j] = (1 << hold) + $urandom_range((1 << 22) - (1 << hold) - 1);
      else if (j == rel - 1) mse_after[j] = $urandom_range((1 << hold) - 1);
      else mse_after[j] = $urandom_range((1 << 23) - 1);
    end
    cfg_tr_gear = 0;
    cfg_tr_gear[PK_TR_GEAR_KP_LSB+:PK_TR_SHIFT_W] = 5'd4;
    cfg_tr_gear[PK_TR_GEAR_KI_LSB+:PK_TR_SHIFT_W] = 5'd12;
    cfg_tr_gear[PK_TR_GEAR_EN] = 1'b1;
    cfg_tr_gear[PK_TR_GEAR_LEN_LSB+:PK_TR_GEAR_LEN_W] = 12'(len);
    cfg_tr_anchor = 0;
    cfg_tr_anchor[PK_TR_ANCHOR_SHIFT_LSB+:PK_TR_SHIFT_W] = 5'd3;
    cfg_tr_anchor[PK_TR_ANCHOR_EN] = 1'b1;
    cfg_tr_anchor[PK_TR_ANCHOR_HOLD_LSB+:PK_TR_SHIFT_W] = 5'(hold);
    cfg_tr_anchor[PK_TR_ANCHOR_GATE_LSB+:PK_TR_ANCHOR_GATE_W] = 12'(gate);
    restart(k, 1, 7, 15, $urandom_range(255), $urandom_range(3));
    run_interpolants(5000);
    drain();
    if (l_rel_at != rel) fail($sformatf("release at symbol %0d, expected %0d", l_rel_at, rel));
    if (l_held_count != rel) fail($sformatf("%0d held updates, expected %0d", l_held_count, rel));
    if (gate != 0 && (l_gate_count == 0 || l_gate_count + rel >= s_dec))
      fail($sformatf("%0d gated updates of %0d, expected some of each", l_gate_count, s_dec));
    if (l_acq_count != rel + 64 * len)
      fail($sformatf("%0d acquisition updates, expected %0d", l_acq_count, rel + 64 * len));
    $display("%s: %0d decisions, %0d held, %0d gated", name, s_dec, l_held_count, l_gate_count);
    cfg_tr_gear = 0;
    cfg_tr_anchor = 0;
    mse_init = 0;
    for (int j = 0; j < MAXN; j++) mse_after[j] = 0;
    end_test(name);
  endtask

  task automatic t_restart_mid();
    begin_test("restart_mid_traffic");
    // A restart may cut a loop saturation event short, so this test compares values only
    sat_check = 0;
    src_kind  = SRC_RANDOM;
    src_amp   = 8000;
    dec_kind  = DEC_RANDOM;
    for (int i = 0; i < 6; i++) begin
      restart($urandom_range(31), 1, $urandom_range(3), 9, $urandom_range(255), (i == 0) ? 0 : i);
      run_interpolants(300 + $urandom_range(2500));
      repeat ($urandom_range(15)) @(negedge clk);
    end
    // Reset under traffic, with restart held as after a real reset
    @(negedge clk);
    rs_hold = 1;
    rst_n   = 1'b0;
    running = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    restart(0, 1, 2, 9, 8'h33, 0);
    run_interpolants(3000);
    drain();
    end_test("restart_mid_traffic");
    sat_check = 1;
  endtask

  initial begin
    rst_n = 1'b0;
    dp_restart = 1'b1;
    cfg_cursor = 5'd0;
    cfg_tr = 32'd0;
    cfg_tr_gear = 32'd0;
    cfg_tr_anchor = 32'd0;
    st_init = PK_SEQ_IDLE;
    seq_state = 3'd0;
    seq_mse = 24'd0;
    mse_init = 0;
    for (int j = 0; j < MAXN; j++) mse_after[j] = 0;
    lc_valid = 1'b0;
    lc_sample = 16'd0;
    dec_strobe = 1'b0;
    dfe_z_loop = 24'd0;
    dfe_fb_level = 4'd0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    t_matched();
    t_fixed_mu();
    t_drift(1, 0);
    t_drift(0, 1);
    t_drift(1, 31);
    t_drift(0, 5);
    t_random_loop(0, 0);
    t_random_loop(1, 1);
    t_random_loop(2, 0);
    t_random_loop(7, 2);
    t_random_loop(16, 0);
    t_random_loop(31, 3);
    t_acquire(200.0, 0.4, 4);
    t_acquire(-200.0, 1.3, 9);
    t_acquire(0.0, 0.9, 0);
    t_gear(6, 0);
    t_gear(17, 5);
    t_anchor(3, 0);
    t_anchor(12, 5);
    t_anchor(31, 31);
    t_acquire_geared(200.0, 0.7, 8);
    t_acquire_geared(-200.0, 0.2, 3);
    t_restart_mid();
    t_hold_gate(5, 18, 128, 4);
    t_hold_gate(20, 12, 2000, 2);
    t_hold_gate(0, 20, 0, 1);

    if (u_dut.u_chk.chk_errors != 0) begin
      $display("checker: %0d assertion failures", u_dut.u_chk.chk_errors);
      n_fail++;
    end
    $display("%0d passed, %0d failed", n_pass, n_fail);
    $finish;
  end

endmodule
