// Unit testbench of the front end: echo bypass, line conditioner and matched delay.
module tb_lc;

  import "DPI-C" function void tb_lc_exit(input int code);

  // RUN LENGTH AND SEEDS
  localparam int SEED = 20240611;
  localparam int EPISODES = 15;
  localparam int RESET_EPISODE = 7;
  localparam longint MAX_CYCLES = 300000;
  localparam longint MAX_REPORTS = 20;

  // CYCLE CONTRACT, counted from in_valid
  localparam longint AGE_EC = 1;  // ec_valid, the sample enters the multiplier
  localparam longint AGE_LC = 4;  // lc_valid
  localparam longint AGE_UPDATE = 8;  // detector and integrator update lands at the end of this cycle
  localparam longint TR_DELAY = 36;
  localparam longint BLW_LAND = 1;  // BLW update lands at the end of the cycle after the decision

  localparam int RING = 64;
  localparam longint RING_L = 64;
  localparam int SLOTS = 16;

  // CLOCK AND STIMULUS
  longint cyc;
  logic clk;
  logic rst_n = 1'b0;
  logic dp_restart = 1'b1;
  logic in_valid = 1'b0;
  logic [11:0] in_sample = '0;
  logic [15:0] cfg_agc_target = 16'h0800;
  logic [4:0] cfg_agc_sh0 = 5'd8;
  logic [4:0] cfg_agc_sh1 = 5'd9;
  logic [15:0] cfg_agc_len0 = 16'h0040;
  logic cfg_agc_gain_wr = 1'b0;
  logic [15:0] cfg_agc_gain = 16'h0100;
  logic cfg_blw_en = 1'b1;
  logic [4:0] cfg_blw_mu = 5'd10;
  logic [4:0] cfg_blw_leak = 5'd12;
  logic seq_agc_enable = 1'b0;
  logic seq_agc_start = 1'b0;
  logic dfe_err_valid = 1'b0;
  logic [23:0] dfe_err_loop = '0;
  logic [4:0] cfg_cursor = '0;

  initial begin : clock
    cyc = 0;
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DESIGN UNDER TEST
  logic ec_valid;
  logic [15:0] ec_resid;
  logic lc_valid;
  logic [15:0] lc_sample;
  logic [15:0] lc_agc_gain;
  logic [23:0] lc_blw_est;
  logic lc_sat_evt;
  logic tr_ip_valid;
  logic [15:0] tr_ip_value;
  logic [7:0] tr_ip_num;
  logic tr_sym_pre;
  logic tr_sym_fin;
  logic [7:0] tr_sym_num;

  pk_ec_bypass u_ec (
      .clk       (clk),
      .rst_n     (rst_n),
      .dp_restart(dp_restart),
      .in_valid  (in_valid),
      .in_sample (in_sample),
      .ec_valid  (ec_valid),
      .ec_resid  (ec_resid)
  );

  pk_lc u_lc (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_restart     (dp_restart),
      .ec_valid       (ec_valid),
      .ec_resid       (ec_resid),
      .cfg_agc_target (cfg_agc_target),
      .cfg_agc_sh0    (cfg_agc_sh0),
      .cfg_agc_sh1    (cfg_agc_sh1),
      .cfg_agc_len0   (cfg_agc_len0),
      .cfg_agc_gain_wr(cfg_agc_gain_wr),
      .cfg_agc_gain   (cfg_agc_gain),
      .cfg_blw_en     (cfg_blw_en),
      .cfg_blw_mu     (cfg_blw_mu),
      .cfg_blw_leak   (cfg_blw_leak),
      .seq_agc_enable (seq_agc_enable),
      .seq_agc_start  (seq_agc_start),
      .dfe_err_valid  (dfe_err_valid),
      .dfe_err_loop   (dfe_err_loop),
      .lc_valid       (lc_valid),
      .lc_sample      (lc_sample),
      .lc_agc_gain    (lc_agc_gain),
      .lc_blw_est     (lc_blw_est),
      .lc_sat_evt     (lc_sat_evt)
  );

  pk_tr_bypass u_tr (
      .clk        (clk),
      .rst_n      (rst_n),
      .dp_restart (dp_restart),
      .cfg_cursor (cfg_cursor),
      .lc_valid   (lc_valid),
      .lc_sample  (lc_sample),
      .tr_ip_valid(tr_ip_valid),
      .tr_ip_value(tr_ip_value),
      .tr_ip_num  (tr_ip_num),
      .tr_sym_pre (tr_sym_pre),
      .tr_sym_fin (tr_sym_fin),
      .tr_sym_num (tr_sym_num)
  );

  bind pk_lc pk_lc_chk u_chk (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_restart     (dp_restart),
      .ec_valid       (ec_valid),
      .cfg_agc_gain_wr(cfg_agc_gain_wr),
      .cfg_agc_gain   (cfg_agc_gain),
      .cfg_blw_en     (cfg_blw_en),
      .seq_agc_enable (seq_agc_enable),
      .dfe_err_valid  (dfe_err_valid),
      .lc_valid       (lc_valid),
      .lc_sample      (lc_sample),
      .lc_agc_gain    (lc_agc_gain),
      .lc_blw_est     (lc_blw_est),
      .lc_sat_evt     (lc_sat_evt),
      .lc_agc_acc     (lc_agc_acc_q)
  );

  bind pk_tr_bypass pk_tr_bypass_chk u_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .dp_restart  (dp_restart),
      .cfg_cursor  (cfg_cursor),
      .lc_valid    (lc_valid),
      .lc_sample   (lc_sample),
      .tr_ip_valid (tr_ip_valid),
      .tr_ip_value (tr_ip_value),
      .tr_ip_num   (tr_ip_num),
      .tr_sym_pre  (tr_sym_pre),
      .tr_sym_fin  (tr_sym_fin),
      .tr_sym_num  (tr_sym_num),
      .tr_slot_busy(tr_busy_q[tr_wr_ptr_q])
  );

  // RESULTS
  longint passed = 0;
  longint failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_REPORTS) begin
        $display("FAIL cycle %0d: %s", cyc, what);
      end
    end
  endfunction

  // ARITHMETIC OF THE SPECIFICATION
  function automatic longint fl(input longint x, input int n);
    return x >>> n;
  endfunction

  function automatic longint rnd(input longint x, input int n);
    return (x + (longint'(1) <<< (n - 1))) >>> n;
  endfunction

  function automatic longint sat(input longint x, input int w);
    longint hi, lo;
    hi = (longint'(1) <<< (w - 1)) - 1;
    lo = -(longint'(1) <<< (w - 1));
    if (x > hi) return hi;
    if (x < lo) return lo;
    return x;
  endfunction

  function automatic longint usat(input longint x, input int w);
    longint hi;
    hi = (longint'(1) <<< w) - 1;
    if (x > hi) return hi;
    if (x < 0) return 0;
    return x;
  endfunction

  function automatic longint sx(input longint x, input int w);
    longint m;
    m = longint'(1) <<< w;
    x = x & (m - 1);
    if (x >= (m >>> 1)) x = x - m;
    return x;
  endfunction

  // REFERENCE MODEL
  longint m_acc, m_pwr, m_blw, m_count, m_tr_n;
  bit m_wpend;
  longint m_wpend_at, m_wpend_val;
  bit m_wpend_clip;
  longint m_wland_at;
  longint m_cursor;  // cursor of the previous cycle, when the strobes were formed

  bit s_live[SLOTS];
  longint s_tin[SLOTS], s_x[SLOTS], s_u[SLOTS];
  bit s_usat[SLOTS], s_keep[SLOTS];
  int s_head;

  bit e_ec_v[RING], e_lc_v[RING], e_sat[RING], e_tr_v[RING];
  longint e_ec_val[RING], e_lc_val[RING], e_tr_val[RING];

  // COVERAGE
  longint cov_usat = 0, cov_wsat = 0, cov_asat_hi = 0, cov_asat_lo = 0;
  longint cov_write_drop = 0, cov_write_same = 0;
  longint cov_sh1 = 0, cov_frozen = 0, cov_blw_new = 0, cov_restart_busy = 0;
  longint cov_pre = 0, cov_fin = 0;
  longint cov_cursor_skip = 0, cov_wrap = 0, cov_reset_mid = 0;
  longint cov_restart_update = 0, cov_restart_blw = 0, cov_start_mid = 0;

  task automatic model_reset();
    m_acc = 256 * 256;
    m_pwr = 0;
    m_blw = 0;
    m_count = 0;
    m_tr_n = 0;
    m_wpend = 0;
    m_wland_at = -10;
    for (int i = 0; i < SLOTS; i++) s_live[i] = 0;
    for (int i = 0; i < RING; i++) begin
      e_ec_v[i] = 0;
      e_lc_v[i] = 0;
      e_sat[i]  = 0;
      e_tr_v[i] = 0;
    end
  endtask

  task automatic model_check();
    int r;
    longint n;
    bit pre, fin;
    r = int'(cyc % RING_L);

    check(ec_valid == e_ec_v[r], "ec_valid");
    if (e_ec_v[r]) check(longint'($signed(ec_resid)) == e_ec_val[r], "ec_resid");

    check(lc_valid == e_lc_v[r], "lc_valid");
    if (e_lc_v[r]) begin
      check(longint'($signed(lc_sample)) == e_lc_val[r], $sformatf(
            "lc_sample %0d expected %0d", $signed(lc_sample), e_lc_val[r]));
    end

    check(longint'(u_lc.lc_agc_acc_q) == m_acc, $sformatf(
          "A_agc %0h expected %0h", u_lc.lc_agc_acc_q, m_acc));
    check(longint'(lc_agc_gain) == (m_acc >>> 8), "lc_agc_gain");
    check(longint'($signed(lc_blw_est)) == m_blw, $sformatf(
          "lc_blw_est %0d expected %0d", $signed(lc_blw_est), m_blw));
    check(lc_sat_evt == e_sat[r], $sformatf("lc_sat_evt %0b expected %0b", lc_sat_evt, e_sat[r]));

    if (e_tr_v[r]) begin
      n = m_tr_n;
      m_tr_n++;
      pre = (n % 2 == 0) && (n + 1 >= m_cursor);
      fin = (n % 2 == 1) && (n >= m_cursor);
      check(tr_ip_valid == 1'b1, "tr_ip_valid missing");
      check(longint'($signed(tr_ip_value)) == e_tr_val[r], "tr_ip_value");
      check(longint'(tr_ip_num) == n % 256, $sformatf(
            "tr_ip_num %0d expected %0d", tr_ip_num, n % 256));
      check(tr_sym_pre == pre, "tr_sym_pre");
      check(tr_sym_fin == fin, "tr_sym_fin");
      if (pre || fin) check(longint'(tr_sym_num) == (n | 1) % 256, "tr_sym_num");
      if (pre) cov_pre++;
      if (fin) cov_fin++;
      if (!pre && !fin) cov_cursor_skip++;
      if (n >= 256) cov_wrap++;
    end else begin
      check(!tr_ip_valid && !tr_sym_pre && !tr_sym_fin, "tr strobe not expected");
    end

    e_ec_v[r] = 0;
    e_lc_v[r] = 0;
    e_sat[r]  = 0;
    e_tr_v[r] = 0;
  endtask

  task automatic model_restart();
    bit busy;
    busy = m_wpend;
    for (int i = 0; i < SLOTS; i++) begin
      if (s_live[i] && cyc - s_tin[i] == AGE_UPDATE) cov_restart_update++;
      busy |= s_live[i];
      s_live[i] = 0;
    end
    for (int i = 0; i < RING; i++) begin
      busy |= e_tr_v[i];
      e_ec_v[i] = 0;
      e_lc_v[i] = 0;
      e_sat[i]  = 0;
      e_tr_v[i] = 0;
    end
    if (busy) cov_restart_busy++;
    if (m_wpend) cov_restart_blw++;
    m_wpend = 0;
    m_pwr   = 0;
    m_blw   = 0;
    m_count = 0;
    m_tr_n  = 0;
  endtask

  task automatic model_step();
    longint age, r, a, v, d, na, e, step, leak, nw, acc_now, blw_now;
    int shift;
    bit clip;
    acc_now = m_acc;
    blw_now = m_blw;

    // the multiplier reads the gain and estimate in force in this cycle
    for (int i = 0; i < SLOTS; i++) begin
      if (s_live[i] && cyc - s_tin[i] == AGE_EC) begin
        r = s_x[i] * 8;
        a = rnd(r * (acc_now >>> 8), 12);
        v = a - rnd(blw_now, 8);
        s_u[i] = sat(v, 16);
        s_usat[i] = (s_u[i] != v);
        s_keep[i] = !cfg_agc_gain_wr;
        e_lc_v[int'((s_tin[i]+AGE_LC)%RING_L)] = 1;
        e_lc_val[int'((s_tin[i]+AGE_LC)%RING_L)] = s_u[i];
        if (m_wland_at == cyc - 1) cov_blw_new++;
      end
    end

    for (int i = 0; i < SLOTS; i++) begin
      if (s_live[i]) begin
        age = cyc - s_tin[i];
        if (age > AGE_EC && age < AGE_UPDATE && cfg_agc_gain_wr) s_keep[i] = 0;
        if (age == AGE_LC) begin
          e_tr_v[int'((cyc+TR_DELAY)%RING_L)]   = 1;
          e_tr_val[int'((cyc+TR_DELAY)%RING_L)] = s_u[i];
        end
        if (age == AGE_UPDATE) begin
          m_pwr = m_pwr + fl((s_u[i] < 0 ? -s_u[i] : s_u[i]) * 256 - m_pwr, 6);
          shift = (m_count < longint'(cfg_agc_len0) * 16) ? int'(cfg_agc_sh0) : int'(cfg_agc_sh1);
          if (m_count >= longint'(cfg_agc_len0) * 16 && cfg_agc_sh0 != cfg_agc_sh1) cov_sh1++;
          m_count++;
          clip = 0;
          if (!seq_agc_enable) cov_frozen++;
          if (seq_agc_enable && !s_keep[i]) cov_write_drop++;
          if (seq_agc_enable && cfg_agc_gain_wr) cov_write_same++;
          if (s_keep[i] && seq_agc_enable && !cfg_agc_gain_wr) begin
            d = fl(longint'(cfg_agc_target) * 256 - m_pwr, shift);
            na = usat(m_acc + d, 24);
            clip = (na != m_acc + d);
            if (clip && na == 0) cov_asat_lo++;
            if (clip && na != 0) cov_asat_hi++;
            m_acc = na;
          end
          if (s_usat[i]) cov_usat++;
          if (s_usat[i] || clip) e_sat[int'((cyc+1)%RING_L)] = 1;
          s_live[i] = 0;
        end
      end
    end

    // new sample
    if (in_valid) begin
      s_live[s_head] = 1;
      s_tin[s_head] = cyc;
      s_x[s_head] = sx(longint'(in_sample), 12);
      e_ec_v[int'((cyc+1)%RING_L)] = 1;
      e_ec_val[int'((cyc+1)%RING_L)] = sx(longint'(in_sample), 12) * 8;
      s_head = (s_head + 1) % SLOTS;
    end

    // a gain write wins over any update of this cycle
    if (cfg_agc_gain_wr) m_acc = longint'(cfg_agc_gain) * 256;
    if (seq_agc_start && m_count > 0) cov_start_mid++;
    if (seq_agc_start) m_count = 0;

    // BLW
    if (dfe_err_valid && cfg_blw_en) begin
      e = sx(longint'(dfe_err_loop), 24);
      step = fl(e * 4, int'(cfg_blw_mu));
      leak = (cfg_blw_leak == 0) ? 0 : fl(blw_now, int'(cfg_blw_leak));
      v = blw_now + step - leak;
      nw = sat(v, 24);
      m_wpend = 1;
      m_wpend_at = cyc + BLW_LAND;
      m_wpend_val = nw;
      m_wpend_clip = (nw != v);
    end
    if (m_wpend && m_wpend_at == cyc) begin
      m_blw = m_wpend_val;
      m_wland_at = cyc;
      if (m_wpend_clip) begin
        e_sat[int'((cyc+1)%RING_L)] = 1;
        cov_wsat++;
      end
      m_wpend = 0;
    end
  endtask

  always @(posedge clk) begin : model
    if (!rst_n) begin
      model_reset();
    end else begin
      model_check();
      if (dp_restart) begin
        model_restart();
        if (cfg_agc_gain_wr) m_acc = longint'(cfg_agc_gain) * 256;
      end else begin
        model_step();
      end
    end
    m_cursor = longint'(cfg_cursor);
    cyc++;
    if (cyc > MAX_CYCLES) begin
      check(0, "cycle watchdog expired");
      finish_run();
    end
  end

  // STIMULUS
  int kind;
  int sample_amp;
  longint err_amp;
  int write_rate;
  int enable_rate;
  int dec_phase;

  function automatic logic [11:0] pick_sample();
    int v;
    if ($urandom_range(0, 15) == 0) return ($urandom_range(0, 1) != 0) ? 12'h7FF : 12'h800;
    v = int'($urandom_range(0, 2 * sample_amp)) - sample_amp;
    if (v > 2047) v = 2047;
    if (v < -2048) v = -2048;
    return v[11:0];
  endfunction

  function automatic logic [23:0] pick_error();
    longint v;
    if ($urandom_range(0, 31) == 0) return ($urandom_range(0, 1) != 0) ? 24'h7F_FFFF : 24'h80_0000;
    v = longint'({$urandom(), $urandom()} % (2 * err_amp + 1)) - err_amp;
    v = sat(v, 24);
    return v[23:0];
  endfunction

  function automatic logic [15:0] pick_gain();
    case (kind)
      1: return 16'(32'h2000 + $urandom_range(0, 32'hDFFF));
      2: return 16'($urandom_range(32'hF000, 32'hFFFF));
      default: return 16'($urandom_range(1, 32'h0400));
    endcase
  endfunction

  task automatic configure(input int ep);
    kind = ep % 5;
    cfg_agc_len0 = 16'($urandom_range(1, 3));
    cfg_agc_sh0 = 5'($urandom_range(2, 6));
    cfg_agc_sh1 = cfg_agc_sh0 + 5'($urandom_range(1, 6));
    cfg_agc_target = 16'($urandom_range(32'h0400, 32'h1000));
    cfg_blw_mu = 5'($urandom_range(4, 12));
    cfg_blw_leak = ($urandom_range(0, 2) == 0) ? 5'd0 : 5'($urandom_range(6, 14));
    sample_amp = int'($urandom_range(200, 2047));
    err_amp = longint'($urandom_range(1 << 14, 1 << 18));
    write_rate = 600;
    enable_rate = 200;
    dec_phase = (ep >= 5) ? int'($urandom_range(0, 15)) : 0;
    case (kind)
      1: begin
        write_rate  = 120;
        sample_amp  = 2047;
        cfg_agc_sh0 = 5'($urandom_range(10, 14));
        cfg_agc_sh1 = cfg_agc_sh0 + 5'd2;
      end
      2: begin
        cfg_agc_target = 16'($urandom_range(32'hF000, 32'hFFFF));
        sample_amp = int'($urandom_range(0, 20));
        cfg_agc_sh0 = 5'($urandom_range(0, 3));
        cfg_agc_sh1 = 5'($urandom_range(0, 3));
        enable_rate = 2000;
      end
      3: begin
        cfg_agc_target = 16'($urandom_range(0, 16));
        sample_amp = 2047;
        cfg_agc_sh0 = 5'($urandom_range(0, 3));
        cfg_agc_sh1 = 5'($urandom_range(0, 3));
        enable_rate = 2000;
      end
      4: begin
        err_amp = 64'h7F_FFFF;
        cfg_blw_mu = 5'($urandom_range(0, 4));
        cfg_blw_leak = 5'd0;
      end
      default: ;
    endcase
  endtask

  task automatic run_episode(input int ep);
    int restart_len, run_len, next_dec, last_dec, burst;
    bit start_next;
    restart_len = int'($urandom_range(2, 12));
    run_len = 16 * int'($urandom_range(150, 400)) + int'($urandom_range(0, 15));

    // RESTART, CONFIGURATION AND RESET
    for (int k = 0; k < restart_len; k++) begin
      @(negedge clk);
      dp_restart = 1'b1;
      in_valid = ($urandom_range(0, 3) == 0);
      in_sample = pick_sample();
      dfe_err_valid = ($urandom_range(0, 3) == 0);
      dfe_err_loop = pick_error();
      seq_agc_start = 1'b0;
      if (k == 0) configure(ep);
      if (k == 1) cfg_cursor = 5'($urandom_range(0, 31));
      cfg_agc_gain = pick_gain();
      cfg_agc_gain_wr = ($urandom_range(0, 3) == 0);
      if (ep == RESET_EPISODE && k == 0) begin
        rst_n = 1'b0;
        cov_reset_mid++;
      end else begin
        rst_n = 1'b1;
      end
    end

    // TRAFFIC WITH SHORT RESTARTS
    next_dec = 48 + 16 * int'($urandom_range(0, 4)) + dec_phase;
    last_dec = -100;
    seq_agc_enable = 1'b1;
    burst = 0;
    start_next = 1'b1;
    for (int k = 0; k < run_len; k++) begin
      @(negedge clk);
      rst_n = 1'b1;
      if (burst == 0 && k > 64 && ep % 2 == 1) begin
        if ($urandom_range(1, 8000) == 1) burst = int'($urandom_range(1, 4));
        if (k % 16 == 9 && $urandom_range(1, 600) == 1) burst = 1;
        if (k == last_dec + 1 && $urandom_range(1, 40) == 1) burst = 1;
      end
      if (burst > 0) begin
        dp_restart = 1'b1;
        in_valid = ($urandom_range(0, 3) == 0);
        dfe_err_valid = ($urandom_range(0, 3) == 0);
        seq_agc_start = 1'b0;
        cfg_agc_gain_wr = 1'b0;
        burst--;
        start_next = 1'b1;
        continue;
      end

      dp_restart = 1'b0;
      seq_agc_start = start_next || (k % 16 == 12 && $urandom_range(1, 400) == 1);
      start_next = 1'b0;
      in_valid = (k % 16 == 1);
      if (in_valid) in_sample = pick_sample();
      while (next_dec < k) next_dec += 16;
      dfe_err_valid = (k == next_dec);
      if (dfe_err_valid) begin
        dfe_err_loop = pick_error();
        last_dec = k;
        next_dec += 16 * (($urandom_range(0, 3) == 0) ? int'($urandom_range(1, 3)) : 2);
      end
      cfg_agc_gain_wr = ($urandom_range(1, write_rate) == 1);
      if (cfg_agc_gain_wr) cfg_agc_gain = pick_gain();
      if ($urandom_range(1, enable_rate) == 1) seq_agc_enable = !seq_agc_enable;
      if ($urandom_range(1, 800) == 1) cfg_blw_en = !cfg_blw_en;
    end
  endtask

  task automatic cover_item(input longint count, input string what);
    check(count > 0, $sformatf("coverage: %s never seen", what));
    $display("cover %-34s %0d", what, count);
  endtask

  task automatic finish_run();
    check(u_lc.u_chk.chk_errors == 0, "pk_lc_chk assertions");
    check(u_tr.u_chk.chk_errors == 0, "pk_tr_bypass_chk assertions");
    $display("%0d passed, %0d failed", passed, failed);
    tb_lc_exit((failed == 0) ? 0 : 1);
  endtask

  initial begin : stimulus
    int seed;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    s_head = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int ep = 0; ep < EPISODES; ep++) begin
      run_episode(ep);
    end
    @(negedge clk);
    dp_restart = 1'b1;
    in_valid = 1'b0;
    dfe_err_valid = 1'b0;
    cfg_agc_gain_wr = 1'b0;
    repeat (4) @(negedge clk);

    cover_item(cov_usat, "u saturated");
    cover_item(cov_wsat, "w saturated");
    cover_item(cov_asat_hi, "A_agc saturated high");
    cover_item(cov_asat_lo, "A_agc saturated low");
    cover_item(cov_write_drop, "gain write cancels an update");
    cover_item(cov_write_same, "gain write in the update cycle");
    cover_item(cov_sh1, "gear SH1 after LEN0");
    cover_item(cov_frozen, "update while frozen");
    cover_item(cov_blw_new, "sample strobed on a decision");
    cover_item(cov_restart_busy, "restart with data in flight");
    cover_item(cov_pre, "pre strobe");
    cover_item(cov_fin, "fin strobe");
    cover_item(cov_cursor_skip, "interpolant before the cursor");
    cover_item(cov_wrap, "interpolant number wrap");
    cover_item(cov_reset_mid, "reset between episodes");
    cover_item(cov_restart_update, "restart in an update cycle");
    cover_item(cov_restart_blw, "restart with a BLW update pending");
    cover_item(cov_start_mid, "AGC start without restart");
    finish_run();
  end

endmodule
