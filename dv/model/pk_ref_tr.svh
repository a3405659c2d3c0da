    // TIMING RECOVERY STATE
    localparam int TR_RING = 256;
    localparam longint NCO_ONE = 64'sd1 <<< 32;  // one sample, U32F32
    localparam longint TR_I_MAX = 1717987;
    localparam longint TR_DELTA_MAX = 64'sd1 <<< 24;
    localparam int TR_SLIP_GAP = 63;  // a slip within this many interpolants of the last is held
    localparam int TR_LEAVE = 4;  // cycles from the newest sample to the interpolant leaving

    longint tr_u[TR_RING];  // conditioned samples by number
    longint tr_b[TR_RING];  // basepoint of each interpolant
    longint tr_mu[TR_RING];  // phase of each interpolant
    int tr_adv[TR_RING];  // basepoint advance into each interpolant
    longint tr_n_next;  // next interpolant to place
    longint tr_b_next;  // its basepoint
    longint tr_mu_next;  // its phase
    int tr_adv_next;
    longint tr_n_form;  // oldest interpolant not yet formed
    longint tr_integ;  // I
    longint tr_delta;  // step correction in force
    bit tr_delta_pend;
    longint tr_delta_new;
    longint tr_delta_at;  // first cycle of the new step correction
    longint tr_z_prev;
    int tr_d_prev;
    longint tr_r_prev;  // cursor interpolant of the symbol before
    longint tr_dec_count;  // dec_strobes since restart
    bit tr_acq_done;  // acquisition gear ended
    bit tr_slip_seen;
    longint tr_last_slip;
    longint tr_sym_base[64];  // strobe of the cursor basepoint, by symbol
    longint tr_due_cyc[$];  // delayed counter events of leaving interpolants
    int tr_due_cnt[$];

    // STATISTICS FOR THE TESTS
    longint tr_slips;
    longint tr_slips_up;
    longint tr_slips_down;
    longint tr_min_slip_gap;
    longint tr_one_sided_count;
    longint tr_sat_count;
    longint tr_updates;
    longint tr_last_slip_cyc;
    real tr_tau_sum;  // detector output summed since the tests last cleared it
    longint tr_tau_count;
    real tr_rho_sum;
    longint tr_acq_end;  // decision that ended the acquisition gear, or -1

    // LOOP REGISTER FIELDS
    function bit tr_en();
      return cfg[R_TR_CFG][16];
    endfunction

    function bit tr_gear_en();
      return cfg[R_TR_GEAR][16];
    endfunction

    function longint tr_gear_len();
      return longint'(cfg[R_TR_GEAR][31:20]);
    endfunction

    function bit tr_anchor_en();
      return cfg[R_TR_ANCHOR][16];
    endfunction

    function int tr_anchor_shift();
      return int'(cfg[R_TR_ANCHOR][4:0]);
    endfunction

    // Loop shifts of the current symbol, acquisition or tracking
    function int tr_kp();
      if (tr_gear_en() && !tr_acq_done) return int'(cfg[R_TR_GEAR][4:0]);
      return int'(cfg[R_TR_CFG][4:0]);
    endfunction

    function int tr_ki();
      if (tr_gear_en() && !tr_acq_done) return int'(cfg[R_TR_GEAR][12:8]);
      return int'(cfg[R_TR_CFG][12:8]);
    endfunction

    // c_K and b1 adapt only while the anchor holds the sampling phase
    function bit tr_hold_taps();
      return tr_enable != 0 && !tr_anchor_en();
    endfunction

    function bit [31:0] tr_status_word();
      return 32'(tr_integ);
    endfunction

    // RESET AND RESTART
    function void tr_reset();
      tr_slips = 0;
      tr_slips_up = 0;
      tr_slips_down = 0;
      tr_min_slip_gap = 1 << 30;
      tr_one_sided_count = 0;
      tr_sat_count = 0;
      tr_updates = 0;
      tr_last_slip_cyc = -1;
      tr_tau_sum = 0.0;
      tr_tau_count = 0;
      tr_rho_sum = 0.0;
      tr_acq_end = -1;
    endfunction

    function void tr_restart();
      tr_n_next = 0;
      tr_b_next = 0;
      tr_mu_next = 0;
      tr_adv_next = 1;
      tr_n_form = 0;
      tr_integ = 0;
      tr_delta = 0;
      tr_delta_pend = 0;
      tr_z_prev = 0;
      tr_d_prev = 0;
      tr_r_prev = 0;
      tr_dec_count = 0;
      tr_acq_done = 0;
      tr_acq_end = -1;
      tr_slip_seen = 0;
      tr_last_slip = 0;
      tr_due_cyc.delete();
      tr_due_cnt.delete();
    endfunction

    function void tr_release();
      tr_mu_next = longint'(cfg[R_TR_CFG][31:24]) <<< 24;
    endfunction

    // Strobe cycle of the cursor basepoint of symbol k, for the latency checker
    function longint tr_base_of_symbol(int k);
      return tr_sym_base[k%64];
    endfunction

    // Last window cycle of the first scheduled symbol whose boundary is at or after c, or -1
    function longint sym_bound_after(longint c);
      foreach (syms[i]) if (syms[i].t_bound >= c) return syms[i].t_bound;
      return -1;
    endfunction

    // INTERPOLATOR
    function longint tr_x(longint m);
      if (m < 0 || m >= samp_num || m < samp_num - TR_RING) return 0;
      return tr_u[m%TR_RING];
    endfunction

    function void tr_form(longint n, bit one_sided);
      longint m = tr_b[n%TR_RING];
      longint mm = tr_mu[n%TR_RING] >>> 20;
      longint a = rnd(mm * (mm - 4096), 9);
      longint c = rnd(a * mm, 12);
      longint f2 = rnd((c + a) * 5461, 15);
      longint g1 = rnd((c + 4 * a) * 5461, 15) + 8 * mm;
      longint h[4];
      longint w[4];
      longint acc = 0;
      longint vr;
      longint v;
      if (one_sided) begin
        h[0] = -f2;
        h[1] = rnd(c, 1) + a;
        h[3] = g1;
        h[2] = 32768 - h[0] - h[1] - h[3];
        for (int i = 0; i < 4; i++) w[i] = tr_x(m - 2 + i);
      end else begin
        h[0] = rnd(a, 1) - f2;
        h[2] = 8 * mm - rnd(c, 1);
        h[3] = f2;
        h[1] = 32768 - h[0] - h[2] - h[3];
        for (int i = 0; i < 4; i++) w[i] = tr_x(m - 1 + i);
      end
      for (int i = 0; i < 4; i++) acc += h[i] * w[i];
      vr = rnd(acc, 15);
      v = sat(vr, 16);
      v_ring[n%64] = v;
      if (one_sided) tr_one_sided_count++;
      if (v != vr) begin
        tr_sat_count++;
        tr_due_cyc.push_back(cyc + TR_LEAVE);
        tr_due_cnt.push_back(CNT_SAT_TR);
      end
      if (tr_adv[n%TR_RING] != 1 && n > 0) begin
        tr_due_cyc.push_back(cyc + TR_LEAVE);
        tr_due_cnt.push_back(CNT_SLIP);
      end
      if (verbose > 2)
        $display("[model] cyc %0d interpolant %0d base %0d M %0d %s v %0d", cyc, n, m, mm,
                 one_sided ? "one-sided" : "usual", v);
    endfunction

    // One-sided rule of the latency section, in its general form
    function bit tr_is_one_sided(longint n);
      longint k = n / 2;
      int t = (n % 2 == 1) ? 0 : 1;
      longint c = 2 * k + 1 - cursor_k;
      longint bc;
      if (c < 0) return 0;
      if (c == tr_n_next) bc = tr_b_next;
      else bc = tr_b[c%TR_RING];
      return tr_b[n%TR_RING] - bc > cursor_k - t;
    endfunction

    // NCO, at the arrival of sample m
    function void tr_place(longint m);
      while (tr_b_next == m) begin
        longint n = tr_n_next;
        longint p;
        tr_b[n%TR_RING] = m;
        tr_mu[n%TR_RING] = tr_mu_next;
        tr_adv[n%TR_RING] = tr_adv_next;
        if (tr_adv_next != 1 && n > 0) begin
          if (tr_slip_seen && n - tr_last_slip < tr_min_slip_gap)
            tr_min_slip_gap = n - tr_last_slip;
          tr_slip_seen = 1;
          tr_last_slip = n;
          tr_slips++;
          if (tr_adv_next == 2) tr_slips_up++;
          else tr_slips_down++;
          tr_last_slip_cyc = cyc;
          if (verbose > 0)
            $display("[model] cyc %0d interpolant %0d slips by %0d, I %0d", cyc, n, tr_adv_next,
                     tr_integ);
        end
        tr_n_next++;

        // symbol whose cursor this interpolant is
        if ((n + cursor_k) % 2 == 1) begin
          pk_ref_sym s = new();
          s.k = int'((n + cursor_k - 1) / 2);
          s.t_base = cyc;
          s.t_new = cyc + 16 * cursor_k;
          s.t_bound = cyc + 16 * cursor_k + T_BOUND;
          s.t_dec = cyc + 16 * cursor_k + LAT;
          s.windowed = 0;
          tr_sym_base[s.k%64] = cyc;
          syms.push_back(s);
        end

        // step to the next interpolant, with the loop in force now
        p = tr_mu[n%TR_RING] + tr_delta;
        tr_adv_next = 1;
        tr_mu_next = p;
        if (p >= NCO_ONE || p < 0) begin
          bit held = tr_slip_seen && (n + 1 - tr_last_slip <= TR_SLIP_GAP);
          if (p >= NCO_ONE) begin
            tr_mu_next = held ? NCO_ONE - 1 : p - NCO_ONE;
            tr_adv_next = held ? 1 : 2;
          end else begin
            tr_mu_next = held ? 0 : p + NCO_ONE;
            tr_adv_next = held ? 1 : 0;
          end
        end
        tr_b_next = m + tr_adv_next;
      end
    endfunction

    function void tr_apply_delta();
      if (tr_delta_pend && cyc >= tr_delta_at) begin
        tr_delta = tr_delta_new;
        tr_delta_pend = 0;
      end
    endfunction

    function void tr_sample(longint u);
      longint m = samp_num - 1;
      tr_u[m%TR_RING] = u;
      tr_apply_delta();
      tr_place(m);

      // form every interpolant whose newest sample is here
      while (tr_n_form < tr_n_next) begin
        longint n = tr_n_form;
        bit one_sided = tr_is_one_sided(n);
        if (m < tr_b[n%TR_RING] + (one_sided ? 1 : 2)) break;
        tr_form(n, one_sided);
        tr_n_form++;
      end
    endfunction

    // Counter events of interpolants leaving the interpolator
    function void tr_cycle();
      while (tr_due_cyc.size() > 0 && tr_due_cyc[0] <= cyc) begin
        int id = tr_due_cnt.pop_front();
        void'(tr_due_cyc.pop_front());
        cnt_inc[id]++;
        if (id == CNT_SAT_TR) ev_set[EV_SAT] = 1;
      end
    endfunction

    // MUELLER-MULLER DETECTORS AND PI LOOP, once per decision
    // st is the sequencer state in the dec_strobe cycle, the one that set the mode of symbol k.
    function void tr_decision(pk_ref_sym s, longint z, int dlev, int st);
      longint r = vget(2 * longint'(s.k) + 1 - cursor_k);
      longint tau = z * tr_d_prev - tr_z_prev * longint'(dlev);
      longint rho = r * tr_d_prev - tr_r_prev * longint'(dlev);
      longint theta = tau;
      int kp;
      int ki;

      // gear of this symbol
      if (!tr_acq_done) begin
        if (tr_gear_len() == 0) tr_acq_done = st == SEQ_TRAIN || st == SEQ_DATA || st == SEQ_FAIL;
        else tr_acq_done = tr_dec_count >= 64 * tr_gear_len();
        if (tr_acq_done) begin
          tr_acq_end = n_dec;
          if (verbose > 0)
            $display("[model] cyc %0d symbol %0d ends the acquisition gear, I %0d", cyc, s.k,
                     tr_integ);
        end
      end
      kp = tr_kp();
      ki = tr_ki();
      tr_dec_count++;

      if (tr_anchor_en()) theta = tau + rnd(rho * 64, tr_anchor_shift());
      tr_tau_sum += real'(tau);
      tr_rho_sum += real'(rho);
      tr_tau_count++;
      tr_apply_delta();
      if (tr_en()) begin
        longint ir = tr_integ + ((theta * 65536) >>> ki);
        longint i = sat_range(ir, TR_I_MAX);
        longint dr = i + ((theta * 65536) >>> kp);
        longint d = sat_range(dr, TR_DELTA_MAX);
        if (i != ir || d != dr) begin
          cnt_inc[CNT_SAT_TR]++;
          ev_set[EV_SAT] = 1;
          tr_sat_count++;
        end
        tr_integ = i;
        tr_delta_new = d;
        tr_updates++;
      end else begin
        tr_delta_new = tr_integ;
      end
      // the step taken at a later sample's arrival uses this decision
      tr_delta_pend = 1;
      tr_delta_at = cyc + 1;
      tr_z_prev = z;
      tr_d_prev = dlev;
      tr_r_prev = r;
    endfunction

    function longint sat_range(longint v, longint lim);
      if (v > lim) return lim;
      if (v < -lim) return -lim;
      return v;
    endfunction
