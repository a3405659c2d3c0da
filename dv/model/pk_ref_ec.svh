    // ECHO CANCELLER STATE
    localparam int EC_TAPS = 96;
    localparam int EC_COEF_W = 24;
    localparam int EC_SUB_BITS = 8;  // bits of h below the estimate
    localparam int EC_LANES = 6;  // taps updated at one edge
    localparam int EC_TX_LEAD = 2;  // a transmit symbol serves samples from this many cycles on
    localparam int EC_COUNT_AT = 18;  // saturation count, cycles after the strobe
    localparam int EC_JOBS = 4;
    localparam int TX_WDOG = 64;
    localparam int TX_RING = 256;

    int ec_h[2][EC_TAPS];  // the store, S24F23
    int ec_v[2][EC_TAPS];  // estimate words, S16F15, as the last update of each phase left them
    int tx_level_ring[TX_RING];
    longint tx_cycle_ring[TX_RING];
    longint tx_count;  // transmit symbols since restart
    bit tx_grid_valid;
    longint tx_first;  // strobe cycle of symbol 0
    longint tx_next_grid;
    longint tx_last_taken;
    bit tx_wdog_exp;
    bit adc_missing;  // the sample of this cycle was inserted by the supervisor
    longint ec_samples;  // ADC samples since restart
    longint ec_gear_count;
    bit ec_wr_pend;
    int ec_wr_index;
    int ec_wr_value;

    // SYMBOL-ERROR SOURCE
    localparam int EC_ERR_COUNT_MAX = 16383;
    bit ec_err_src;  // the switch has happened
    int ec_err_count;  // counting decisions before the switch
    int ec_f_sign[2][TX_RING];  // sgn F_0 and F_1 by transmit symbol
    longint ec_f_count;  // symbols whose filtered levels are formed
    longint ec_dec_cyc[$];  // decisions waiting for a sample: dec_strobe cycle,
    int ec_dec_sign[$];  // sign of dec_error
    bit ec_dec_half[$];  // and h_k

    // update of one sample, from its residual to its saturation count
    bit job_on[EC_JOBS];
    longint job_a[EC_JOBS];  // strobe cycle
    int job_phase[EC_JOBS];
    longint job_newest[EC_JOBS];  // i_m
    longint job_r[EC_JOBS];
    bit job_missing[EC_JOBS];
    bit job_update[EC_JOBS];
    bit job_err[EC_JOBS];  // symbol-error source
    int job_sign[EC_JOBS];  // sgn of dec_error of the chosen symbol
    bit job_own[EC_JOBS];  // the chosen symbol has d_k = m
    bit job_half[EC_JOBS];  // its h_k
    int job_shift[EC_JOBS];
    bit job_sat[EC_JOBS];
    bit job_cut[EC_JOBS];
    longint job_count_at[EC_JOBS];

    // STATISTICS FOR THE TESTS
    longint ec_updates;
    longint ec_sat_count;
    longint ec_wr_landed;
    longint ec_err_updates;
    longint ec_switch_dec;  // decision number of the switch, -1 before it
    longint ec_switch_cyc;

    function bit is_ec_coef(int unsigned a);
      return ec_enable != 0 && a >= R_EC_COEF && a <= R_EC_COEF + 4 * (2 * EC_TAPS - 1);
    endfunction

    // EC_CFG FIELDS
    function bit ec_adapt_en();
      return cfg[R_EC_CFG][0];
    endfunction

    function bit ec_freeze();
      return cfg[R_EC_CFG][1];
    endfunction

    // Gears of EC_CFG for the residual source, of EC_ERR_GEAR after the switch
    function int ec_gear_shift();
      bit [31:0] g = ec_err_src ? cfg[R_EC_ERR_GEAR] : cfg[R_EC_CFG];
      longint len0 = longint'(g[23:16]) * 1024;
      longint len1 = longint'(g[31:24]) * 1024;
      if (ec_gear_count < len0) return int'(g[7:4]);
      if (ec_gear_count < len0 + len1) return int'(g[11:8]);
      return int'(g[15:12]);
    endfunction

    // EC_ERR FIELDS
    function int ec_err_state();
      return int'(cfg[R_EC_ERR][2:0]);
    endfunction

    function int ec_err_after();
      return int'(cfg[R_EC_ERR][15:8]);
    endfunction

    // RESET AND RESTART
    function void ec_reset();
      foreach (ec_h[p, j]) begin
        ec_h[p][j] = 0;
        ec_v[p][j] = 0;
      end
      ec_wr_pend = 0;
      ec_updates = 0;
      ec_sat_count = 0;
      ec_wr_landed = 0;
      ec_err_updates = 0;
      tx_wdog_exp = 0;
      foreach (job_on[i]) job_on[i] = 0;
    endfunction

    function void ec_restart();
      tx_grid_valid = 0;
      tx_wdog_exp = 0;
      tx_count = 0;
      ec_samples = 0;
      ec_gear_count = 0;
      adc_missing = 0;
      ec_err_src = 0;
      ec_err_count = 0;
      ec_f_count = 0;
      ec_switch_dec = -1;
      ec_switch_cyc = -1;
      ec_dec_cyc.delete();
      ec_dec_sign.delete();
      ec_dec_half.delete();
    endfunction

    function void ec_release();
      tx_last_taken = cyc;
      tx_grid_valid = 0;
    endfunction

    // TRANSMIT STROBE SUPERVISOR
    function void tx_slot(int lev);
      if (tx_count == 0) tx_first = cyc;
      tx_level_ring[tx_count%TX_RING] = lev;
      tx_cycle_ring[tx_count%TX_RING] = cyc;
      tx_count++;
    endfunction

    function void tx_supervise(input bit stb, input bit [2:0] sym);
      if (!tx_grid_valid) begin
        if (stb) begin
          tx_grid_valid = 1;
          tx_next_grid = cyc + 32;
          tx_last_taken = cyc;
          tx_wdog_exp = 0;
          tx_slot(level(int'(sym)));
        end
      end else if (cyc == tx_next_grid) begin
        tx_next_grid += 32;
        if (stb) begin
          tx_last_taken = cyc;
          tx_wdog_exp = 0;
          tx_slot(level(int'(sym)));
        end else begin
          cnt_inc[CNT_TX_MISSING]++;
          cause_set[AL_TX_STROBE] = 1;
          tx_slot(0);
          if (verbose > 0) $display("[model] cyc %0d missing transmit symbol", cyc);
        end
      end else if (stb) begin
        cnt_inc[CNT_TX_SPACING]++;
        cause_set[AL_TX_STROBE] = 1;
        if (verbose > 0) $display("[model] cyc %0d transmit strobe off the grid", cyc);
      end
      if (!tx_wdog_exp && cyc >= tx_last_taken + TX_WDOG + 1) begin
        tx_wdog_exp = 1;
        cause_set[AL_TX_WDOG] = 1;
        lock = 0;
        if (verbose > 0) $display("[model] cyc %0d transmit watchdog", cyc);
      end
    endfunction

    // Level of transmit symbol i, zero before the first
    function int tx_level(longint i);
      if (i < 0 || i < tx_count - TX_RING) return 0;
      return tx_level_ring[i%TX_RING];
    endfunction

    // Newest symbol whose strobe is at least EC_TX_LEAD cycles before this cycle, -1 when none
    function longint tx_newest();
      longint i = tx_count - 1;
      while (i >= 0 && i >= tx_count - TX_RING && tx_cycle_ring[i%TX_RING] > cyc - EC_TX_LEAD) i--;
      return i;
    endfunction

    function int sgn(longint v);
      return (v > 0) ? 1 : (v < 0) ? -1 : 0;
    endfunction

    // FILTERED LEVELS
    // Called at the start of a cycle, so bank A and the mask are the values standing in it.
    // Symbol i takes them in the cycle before the grid point of symbol i + 1.
    function void ec_filter_levels();
      longint i = tx_count - 1;
      if (!tx_grid_valid || cyc != tx_next_grid - 1 || i < ec_f_count) return;
      for (int par = 0; par < 2; par++) begin
        longint f = 0;
        for (int l = 0; l < 16; l++) begin
          int j = 2 * l + par;
          if (ffe_mask_dp[j]) f += longint'(bank_a[j] >>> 17) * tx_level(i - l);
        end
        ec_f_sign[par][i%TX_RING] = sgn(f);
      end
      ec_f_count = i + 1;
    endfunction

    function int ec_f(int par, longint i);
      if (i < 0 || i >= ec_f_count || i < ec_f_count - TX_RING) return 0;
      return ec_f_sign[par][i%TX_RING];
    endfunction

    // DECISIONS, in the dec_strobe cycle
    function void ec_decision(pk_ref_sym s, longint err, int st);
      bit half = 0;
      if (tr_enable != 0) begin
        longint c = 2 * longint'(s.k) + 1 - cursor_k;
        half = c >= 0 && tr_mu[c%TR_RING] >= (NCO_ONE >>> 1);
      end
      ec_dec_cyc.push_back(cyc);
      ec_dec_sign.push_back(sgn(err));
      ec_dec_half.push_back(half);
      while (ec_dec_cyc.size() > 0 && ec_dec_cyc[0] < cyc - 64) begin
        void'(ec_dec_cyc.pop_front());
        void'(ec_dec_sign.pop_front());
        void'(ec_dec_half.pop_front());
      end

      // switch count
      if (ec_err_src || ec_err_state() == 0 || st < ec_err_state() || st > SEQ_DATA) return;
      if (ec_err_count < EC_ERR_COUNT_MAX) ec_err_count++;
      if (ec_err_count >= 64 * ec_err_after()) begin
        ec_err_src = 1;
        ec_gear_count = 0;
        ec_switch_dec = n_dec;
        ec_switch_cyc = cyc;
        if (verbose > 0)
          $display("[model] cyc %0d echo canceller switches to the symbol error at k %0d", cyc,
                   s.k);
      end
    endfunction

    // Symbol for the sample of cycle a: d_k = m first, then d_k = m - 1
    function bit ec_choose(longint a, output int sign, output bit own, output bit half);
      foreach (ec_dec_cyc[i])
        if (ec_dec_cyc[i] == a) begin
          sign = ec_dec_sign[i];
          half = ec_dec_half[i];
          own = 1;
          return 1;
        end
      foreach (ec_dec_cyc[i])
        if (ec_dec_cyc[i] == a - 16) begin
          sign = ec_dec_sign[i];
          half = ec_dec_half[i];
          own = 0;
          return 1;
        end
      return 0;
    endfunction

    // ESTIMATE AND RESIDUAL OF ONE SAMPLE, in its strobe cycle
    function longint ec_residual(longint x);
      longint m = ec_samples;
      int ph = int'(m % 2);
      longint newest = tx_newest();
      longint echo = 0;
      longint rr;
      longint r;
      int slot = -1;
      if (m >= 2) for (int j = 0; j < EC_TAPS; j++) echo += longint'(ec_v[ph][j]) * tx_level(newest - j);
      rr = x * 8 - (echo >>> 1);
      r = adc_missing ? 0 : sat(rr, 16);
      for (int i = 0; i < EC_JOBS; i++) if (!job_on[i]) slot = i;
      if (slot < 0) $fatal(1, "pk_ref_model: echo canceller jobs overrun");
      job_on[slot] = 1;
      job_a[slot] = cyc;
      job_phase[slot] = ph;
      job_newest[slot] = newest;
      job_r[slot] = r;
      job_missing[slot] = adc_missing;
      job_update[slot] = 0;
      job_err[slot] = 0;
      job_shift[slot] = 0;
      job_sat[slot] = !adc_missing && (r != rr);
      job_cut[slot] = 0;
      job_count_at[slot] = cyc + EC_COUNT_AT;
      if (verbose > 2)
        $display("[model] cyc %0d ec sample %0d phase %0d tx %0d echo %0d r %0d", cyc, m, ph,
                 newest, echo, r);
      ec_samples++;
      return r;
    endfunction

    // Whether a window write may land at the edge that ends this cycle
    function bit ec_write_edge(bit restart_now);
      if (restart_now || !tx_grid_valid) return 1;
      if (cyc <= tx_first) return 1;
      return tx_count > 0 && cyc == tx_cycle_ring[(tx_count-1)%TX_RING] + 1;
    endfunction

    // Regressor of tap j for the symbol-error update of job i
    function int ec_regressor(int i, int j);
      longint base = job_newest[i] - 2 - j;
      int h = int'(job_half[i]);
      if (job_own[i]) return ec_f(1 - h, base + h);
      return ec_f(h, base);
    endfunction

    // UPDATES, WRITES AND COUNTS AT THE EDGE THAT ENDS THIS CYCLE
    function void ec_cycle(bit restart_now);
      int q;
      bit [EC_TAPS-1:0] landed;
      landed = '0;
      for (int i = 0; i < EC_JOBS; i++) begin
        if (!job_on[i]) continue;

        // a sample whose strobe came in the last cycle before restart is ignored
        if (cyc == job_a[i] + 1) begin
          if (restart_now) begin
            job_on[i] = 0;
            continue;
          end
          if (!job_missing[i] && ec_adapt_en() && !ec_freeze()) begin
            if (!ec_err_src) job_update[i] = 1;
            else if (ec_choose(job_a[i], job_sign[i], job_own[i], job_half[i])) begin
              job_update[i] = 1;
              job_err[i] = 1;
              ec_err_updates++;
            end
            if (job_update[i]) begin
              job_shift[i] = ec_gear_shift();
              ec_gear_count++;
              ec_updates++;
            end
          end else if (!ec_adapt_en()) begin
            ec_gear_count = 0;
          end
        end

        q = int'(cyc - job_a[i] - 2);
        if (q >= 0 && q < EC_TAPS / EC_LANES && !job_cut[i]) begin
          if (restart_now) begin
            job_cut[i] = 1;
            job_count_at[i] = cyc + 1;
          end else begin
            int p = job_phase[i];
            for (int j = EC_LANES * q; j < EC_LANES * q + EC_LANES; j++) begin
              if (job_update[i]) begin
                longint s = job_err[i] ? longint'(job_sign[i]) * ec_regressor(i, j) :
                    longint'(sgn(job_r[i])) * tx_level(job_newest[i] - j);
                if (s != 0) begin
                  longint hn = longint'(ec_h[p][j]) + s * (64'sd1 <<< (15 - job_shift[i]));
                  ec_h[p][j] = int'(sat(hn, EC_COEF_W));
                  if (ec_h[p][j] != hn) job_sat[i] = 1;
                end
              end
              landed[j] = 1;
            end
          end
        end

        if (cyc == job_count_at[i]) begin
          if (job_sat[i]) begin
            cnt_inc[CNT_SAT_EC]++;
            ev_set[EV_SAT] = 1;
            ec_sat_count++;
          end
          job_on[i] = 0;
        end
      end

      // a write lands after an update at the same edge and replaces its result
      if (ec_wr_pend && ec_write_edge(restart_now)) begin
        ec_h[ec_wr_index/EC_TAPS][ec_wr_index%EC_TAPS] = ec_wr_value;
        ec_wr_pend = 0;
        ec_wr_landed++;
        if (verbose > 1)
          $display("[model] cyc %0d window write of h[%0d][%0d] = %0d lands", cyc,
                   ec_wr_index / EC_TAPS, ec_wr_index % EC_TAPS, ec_wr_value);
      end

      // the estimate of the next sample of the phase takes the taps as they leave this edge
      for (int i = 0; i < EC_JOBS; i++) begin
        if (!job_on[i] || job_cut[i]) continue;
        q = int'(cyc - job_a[i] - 2);
        if (q >= 0 && q < EC_TAPS / EC_LANES)
          for (int j = EC_LANES * q; j < EC_LANES * q + EC_LANES; j++)
            ec_v[job_phase[i]][j] = ec_h[job_phase[i]][j] >>> EC_SUB_BITS;
      end
    endfunction

    // APB WINDOW
    function bit [31:0] ec_read(int unsigned a);
      int i = int'((a - R_EC_COEF) >> 2);
      if (ec_wr_pend && ec_wr_index == i) return 32'(ec_wr_value);
      return 32'(ec_h[i/EC_TAPS][i%EC_TAPS]);
    endfunction

    function bit ec_write_ok(int unsigned a, bit [31:0] d);
      return !ec_wr_pend;
    endfunction

    function void ec_write(int unsigned a, bit [31:0] d);
      ec_wr_pend = 1;
      ec_wr_index = int'((a - R_EC_COEF) >> 2);
      ec_wr_value = int'(sext(longint'(d[EC_COEF_W-1:0]), EC_COEF_W));
    endfunction

    // Sum of |h| over both phases in units of 2^-23, for the convergence checks of the tests
    function longint ec_norm();
      longint s = 0;
      foreach (ec_h[p, j]) s += labs(ec_h[p][j]);
      return s;
    endfunction
