// TAIL SECTIONS, ADAPTATION ENGINE AND PROPOSALS, included into pk_ref_model

    // TAIL STATE
    bit [31:0] tail_cfg_dp;
    longint tail_s[3];  // state kept for the next symbol: s1, s2, biquad
    longint tail_s2;  // biquad state two symbols back
    int tail_run[3];  // symbols in a row with a saturated state
    longint sigma[2];  // sensitivities kept for the next symbol
    longint alpha1;  // alpha[k-1]
    longint alpha2;  // alpha[k-2]

    // ENGINE
    int pole_x[4];  // extra pole fraction bits of p1, p2, a1, a2
    longint adapt_c;  // decisions since restart in BLIND to DATA
    int freeze_left;
    pk_ref_sym upd_q[$];  // decided symbols waiting for the boundary that proposes them
    longint sat_adapt_t[$];  // cycles of pending CNT_SAT_ADAPT counts

    // BOUNDARY BOOKKEEPING
    int bound_k;  // symbol of the boundary being processed
    int rb_land_k;  // boundary of the last rollback that landed
    bit rmax_landed;
    bit commit_landed;
    bit prop_valid;
    int prop_k;
    bank_t prop_bank;
    int prop_x[4];

    // OBSERVATIONS FOR THE TESTS
    longint n_prop;
    longint n_accept;
    longint n_project;
    longint n_reject;
    longint n_frozen;
    longint n_tail_clear;
    longint n_seed_drops;
    int last_reject_k;  // boundary of the last rejected proposal
    int last_reject_prop_k;  // symbol that made it
    int last_reject_poles[4];  // its proposed p1, p2, a1, a2
    longint last_reject_cyc;
    int last_rb_k;
    longint last_rb_cyc;
    longint last_rb_dec;  // decisions made when the last rollback landed
    int last_commit_k;  // boundary of the last commit that resolved
    longint n_commit_behind_rb;  // commits that waited for a rollback at their boundary
    int last_tail_clear_k;
    int rb_tail_k;  // symbol whose tail saturation armed the pending rollback
    bit rb_from_reject;
    int model_errors;
    string model_error_msg;
    int disc_sign_changes;  // sign changes of a1^2 - 4 a2 in A
    int disc_adapt_changes;  // the same, at boundaries where A took a proposal and nothing else
    bit prop_landed;
    int disc_sign;
    longint rides;  // boundaries with a first-order pole of A exactly at rmax
    int trace_bank;

    function void adapt_init_stats();
      n_prop = 0;
      n_accept = 0;
      n_project = 0;
      n_reject = 0;
      n_frozen = 0;
      n_tail_clear = 0;
      n_seed_drops = 0;
      last_reject_k = -1;
      last_reject_prop_k = -1;
      last_reject_cyc = -1;
      last_rb_k = -1;
      last_rb_cyc = -1;
      last_rb_dec = -1;
      last_commit_k = -1;
      n_commit_behind_rb = 0;
      last_tail_clear_k = -1;
      model_errors = 0;
      model_error_msg = "";
      disc_sign_changes = 0;
      disc_adapt_changes = 0;
      disc_sign = 0;
      rides = 0;
      trace_bank = 0;
    endfunction

    function void model_error(string msg);
      model_errors++;
      if (model_error_msg == "") model_error_msg = msg;
      $display("[model] cyc %0d ERROR %s", cyc, msg);
    endfunction

    // Restart and reset clear the tail states, the sensitivities, x and the engine pipeline
    function void adapt_clear();
      foreach (tail_s[i]) begin
        tail_s[i] = 0;
        tail_run[i] = 0;
      end
      tail_s2 = 0;
      sens_clear();
      foreach (pole_x[i]) pole_x[i] = 0;
      adapt_c = 0;
      freeze_left = 0;
      upd_q.delete();
      prop_valid = 0;
      rb_land_k = -1000;
      rb_tail_k = -1;
      rb_from_reject = 0;
    endfunction

    function void sens_clear();
      sigma[0] = 0;
      sigma[1] = 0;
      alpha1 = 0;
      alpha2 = 0;
    endfunction

    function bit section_on(bit [31:0] tc, int i);
      if (i == 2 && biquad_enable == 0) return 0;
      return tc[16+i];
    endfunction

    function void adapt_sat_flag(pk_ref_sym s, longint v, longint vs);
      if (v != vs) s.adapt_sat = 1;
    endfunction

    // TAIL SECTIONS OF ONE SYMBOL
    // Runs at the boundary of the symbol's window. The inputs are decisions of symbol k - 2 or
    // older, all made before this boundary.
    function void tail_symbol(pk_ref_sym s);
      bit [31:0] tc = s.tail_cfg;
      int lim = int'(tc[31:24]);
      int bq_shift = int'(tc[15:12]);
      longint sum = 0;
      bit sat_any = 0;
      s.tail_sum = 0;
      s.adapt_sat = 0;
      for (int i = 0; i < 3; i++) begin
        int n_start = int'(tc[4*i+:4]) + 1;
        longint x_in;
        longint raw;
        longint sn;
        longint g;
        int out_shift = (i == 2) ? 17 - bq_shift : 17;
        longint prev = tail_s[i];
        s.ts[i] = 0;
        if (!section_on(tc, i)) begin
          tail_s[i] = 0;
          if (i == 2) tail_s2 = 0;
          tail_run[i] = 0;
          if (i < 2) begin
            sigma[i] = 0;
            s.h[i] = 0;
          end else begin
            alpha1 = 0;
            alpha2 = 0;
            s.h[2] = 0;
            s.h[3] = 0;
          end
          continue;
        end
        x_in = dget(s.k - n_start - 1);
        if (i < 2) begin
          longint p = s.bank[W_P1+i];
          longint sg;
          raw = rnd(p * prev, 22) + x_in * 65536;
          sg = (prev >>> 4) + rnd(p * sigma[i], 22);
          sigma[i] = sat(sg, 32);
          adapt_sat_flag(s, sg, sigma[i]);
        end else begin
          longint a1 = s.bank[W_A1];
          longint a2 = s.bank[W_A2];
          longint al;
          longint al_s;
          raw = rnd(-a1 * prev - a2 * tail_s2, 22) + x_in * (64'sd65536 >>> bq_shift);
          al = rnd(-a1 * alpha1 - a2 * alpha2, 22) - (prev >>> 4);
          al_s = sat(al, 32);
          adapt_sat_flag(s, al, al_s);
          alpha2 = alpha1;
          alpha1 = al_s;
        end
        sn = sat(raw, 32);
        s.ts[i] = sn;
        g = longint'(s.bank[W_G1+i] >>> 6);
        sum += rnd(g * sn, out_shift);

        // gradient factors of this symbol
        if (i < 2) begin
          longint hv = rnd(g * sigma[i], 17);
          s.h[i] = sat(hv, 32);
          adapt_sat_flag(s, hv, s.h[i]);
        end else begin
          longint h1 = rnd(g * alpha1, out_shift);
          longint h2 = rnd(g * alpha2, out_shift);
          s.h[2] = sat(h1, 32);
          s.h[3] = sat(h2, 32);
          adapt_sat_flag(s, h1, s.h[2]);
          adapt_sat_flag(s, h2, s.h[3]);
        end

        // state kept for the next symbol
        if (i == 2) tail_s2 = prev;
        tail_s[i] = sn;
        if (sn != raw) begin
          sat_any = 1;
          tail_run[i]++;
        end else tail_run[i] = 0;
        if (lim != 0 && tail_run[i] >= lim) begin
          tail_s[i] = 0;
          tail_run[i] = 0;
          if (i < 2) sigma[i] = 0;
          else begin
            tail_s2 = 0;
            alpha1 = 0;
            alpha2 = 0;
          end
          n_tail_clear++;
          last_tail_clear_k = s.k;
          if (verbose > 0)
            $display("[model] cyc %0d tail section %0d cleared in symbol %0d", cyc, i, s.k);
          if (g_valid) begin
            if (!rb_armed) begin
              rb_armed = 1;
              rb_t = cyc;
              rb_tail_k = s.k;
              rb_from_reject = 0;
            end
          end
        end
      end
      s.tail_sum = sum;
      s.tail_sat = sat_any;
    endfunction

    // The saturation of symbol k counts in the last cycle of its window
    function void tail_count();
      foreach (syms[i]) begin
        if (syms[i].windowed && syms[i].tail_sat && syms[i].t_bound == cyc) begin
          cnt_inc[CNT_SAT_TAIL]++;
          ev_set[EV_SAT] = 1;
          if (verbose > 1) $display("[model] cyc %0d tail saturation of symbol %0d", cyc, syms[i].k);
        end
      end
    endfunction

    // The adaptation saturation of symbol k counts 15 cycles after boundary k + 1
    function void adapt_sat_count();
      while (sat_adapt_t.size() > 0 && sat_adapt_t[0] <= cyc) begin
        if (sat_adapt_t.pop_front() != cyc) continue;
        cnt_inc[CNT_SAT_ADAPT]++;
        ev_set[EV_SAT] = 1;
      end
    endfunction

    // UPDATE OF ONE SYMBOL
    function int gear_shift(int unsigned reg_addr);
      longint l0 = 64 * longint'(cfg[R_GEAR_LEN][9:0]);
      longint l1 = 64 * longint'(cfg[R_GEAR_LEN][19:10]);
      longint l2 = 64 * longint'(cfg[R_GEAR_LEN][29:20]);
      int gear;
      if (adapt_c < l0) gear = 0;
      else if (adapt_c < l0 + l1) gear = 1;
      else if (adapt_c < l0 + l1 + l2) gear = 2;
      else gear = 3;
      return int'((cfg[reg_addr] >> (5 * gear)) & 32'h1F);
    endfunction

    // Called with the decision of symbol k, before the sequencer acts on it
    function void adapt_symbol(pk_ref_sym s, longint e, int st);
      bit [31:0] ac = cfg[R_ADAPT_CFG];
      bit on = ctrl_bit(CTRL_ADAPT_EN);
      bit g_ffe = 0;
      bit g_dfe = 0;
      bit g_gain = 0;
      bit g_pole = 0;
      bit frozen = 0;
      longint thr = longint'(cfg[R_FREEZE][11:0]);
      int sh_ffe = gear_shift(R_GEAR_FFE);
      int sh_dfe = gear_shift(R_GEAR_DFE);
      int sh_gain = gear_shift(R_GEAR_GAIN);
      int sh_pole = gear_shift(R_GEAR_POLE);
      s.upd_any = 0;
      s.upd_mask = '0;

      // groups by state
      case (st)
        SEQ_BLIND, SEQ_SYNC:
        if (ac[4]) begin
          g_ffe = 1;
          g_dfe = !ac[6];
        end
        SEQ_TRAIN: begin
          g_ffe = 1;
          g_dfe = 1;
          g_gain = seq_count >= 64 * longint'(ac[15:8]);
          g_pole = seq_count >= 64 * longint'(ac[23:16]);
        end
        SEQ_DATA:
        if (ac[5]) begin
          g_ffe = 1;
          g_dfe = 1;
          g_gain = 1;
          g_pole = 1;
        end
        default: ;
      endcase
      g_ffe &= on & ac[0];
      g_dfe &= on & ac[1];
      g_gain &= on & ac[2];
      g_pole &= on & ac[3];
      if (ac[7] ? (st == SEQ_TRAIN || st == SEQ_DATA) : (st >= SEQ_BLIND && st <= SEQ_DATA))
        adapt_c++;

      // freeze and hold
      if (thr != 0 && labs(e) > thr) begin
        freeze_left = int'(cfg[R_FREEZE][27:16]);
        frozen = 1;
      end else if (freeze_left > 0) begin
        freeze_left--;
        frozen = 1;
      end
      upd_q.push_back(s);
      if (frozen) begin
        if (g_ffe || g_dfe || g_gain || g_pole) n_frozen++;
        return;
      end

      // FFE and DFE taps
      for (int j = 0; j < 32; j++) begin
        if (!g_ffe || !s.ffe_mask[j]) continue;
        if (tr_hold_taps() && j == cursor_k) continue;
        s.delta[j] = -rnd(e * vget(2 * s.k + 1 - j) * 8, sh_ffe);
        s.upd_mask[j] = 1;
      end
      for (int j = 1; j <= 16; j++) begin
        if (!g_dfe || !s.dfe_mask[j-1]) continue;
        if (tr_hold_taps() && j == 1) continue;
        s.delta[W_DFE+j-1] = rnd(e * dget(s.k - j) * 16384, sh_dfe);
        s.upd_mask[W_DFE+j-1] = 1;
      end

      // gains and poles of the enabled sections
      for (int i = 0; i < 3; i++) begin
        if (!section_on(s.tail_cfg, i)) continue;
        if (g_gain) begin
          int b = (i == 2) ? int'(s.tail_cfg[15:12]) : 0;
          s.delta[W_G1+i] = rnd(e * s.ts[i] * (64'sd1 <<< b), sh_gain + 1);
          s.upd_mask[W_G1+i] = 1;
        end
        if (g_pole) begin
          if (i < 2) begin
            s.delta[W_P1+i] = rnd(e * s.h[i] * 1024, sh_pole);
            s.upd_mask[W_P1+i] = 1;
          end else begin
            s.delta[W_A1] = rnd(e * s.h[2] * 1024, sh_pole);
            s.delta[W_A2] = rnd(e * s.h[3] * 1024, sh_pole);
            s.upd_mask[W_A1] = 1;
            s.upd_mask[W_A2] = 1;
          end
        end
      end
      s.upd_any = (s.upd_mask != 0);
    endfunction

    // BOUNDARY HOOKS
    function void bound_begin(int k);
      bound_k = k;
      rmax_landed = 0;
      commit_landed = 0;
      prop_landed = 0;
    endfunction

    function void project_count();
      cnt_inc[CNT_PROJECT]++;
    endfunction

    // Event 5, the proposal of symbol k - 2
    function void resolve_proposal();
      bit bq = biquad_enable != 0;
      bank_t pb;
      if (!prop_valid) return;
      prop_valid = 0;
      if (rmax_landed || rb_land_k == bound_k || commit_landed) begin
        if (verbose > 1) $display("[model] cyc %0d proposal of %0d discarded", cyc, prop_k);
        return;
      end
      pb = prop_bank;
      if (region_ok(pb[W_P1], pb[W_P2], pb[W_A1], pb[W_A2], rmax_cur, bq)) begin
        bank_a = pb;
        pole_x = prop_x;
        n_accept++;
        prop_landed = 1;
        return;
      end
      if (!ctrl_bit(CTRL_REJECT_MODE) && project_poles(pb, rmax_cur, bq)) begin
        bank_a = pb;

        // x of a pole survives the projection only where its word did
        for (int q = 0; q < 4; q++) pole_x[q] = (pb[W_P1+q] == prop_bank[W_P1+q]) ? prop_x[q] : 0;
        cnt_inc[CNT_PROJECT]++;
        n_project++;
        prop_landed = 1;
        if (verbose > 0) $display("[model] cyc %0d proposal of %0d projected", cyc, prop_k);
        return;
      end
      // A keeps its poles and takes the other words of the proposal
      for (int q = 0; q < 4; q++) last_reject_poles[q] = prop_bank[W_P1+q];
      pb[W_P1] = bank_a[W_P1];
      pb[W_P2] = bank_a[W_P2];
      pb[W_A1] = bank_a[W_A1];
      pb[W_A2] = bank_a[W_A2];
      bank_a = pb;
      cnt_inc[CNT_REJECT]++;
      n_reject++;
      last_reject_k = bound_k;
      last_reject_prop_k = prop_k;
      last_reject_cyc = cyc;
      if (verbose > 0)
        $display("[model] cyc %0d proposal of %0d rejected, p1 %0h p2 %0h a1 %0h a2 %0h", cyc,
                 prop_k, pb[W_P1], pb[W_P2], pb[W_A1], pb[W_A2]);
      if (g_valid && !rb_armed) begin
        rb_armed = 1;
        rb_t = cyc;
        rb_from_reject = 1;
        rb_tail_k = -1;
      end
    endfunction

    function bit slip_after(int k);
      foreach (syms[i]) if (syms[i].k == k + 1) return (syms[i].t_bound - cyc == 16);
      return 0;
    endfunction

    function void make_proposal(pk_ref_sym u);
      bit satw = 0;
      prop_bank = bank_a;
      prop_x = pole_x;
      for (int i = 0; i < W_P1; i++) begin
        longint nv;
        if (!u.upd_mask[i]) continue;
        nv = longint'(bank_a[i]) + u.delta[i];
        prop_bank[i] = int'(sat(nv, 24));
        if (prop_bank[i] != nv) satw = 1;
      end
      for (int q = 0; q < 4; q++) begin
        longint ev;
        longint es;
        if (!u.upd_mask[W_P1+q]) continue;
        ev = longint'(bank_a[W_P1+q]) * 256 + pole_x[q] + u.delta[W_P1+q];
        es = sat(ev, 32);
        if (es != ev) satw = 1;
        prop_bank[W_P1+q] = int'(es >>> 8);
        prop_x[q] = int'(es & 255);
      end
      if (satw) u.adapt_sat = 1;
      prop_valid = 1;
      prop_k = u.k;
      bank_p = prop_bank;
      n_prop++;
    endfunction

    // After the events of boundary k: P takes A, x follows the landed events, then the update of
    // symbol k - 1 becomes the next proposal
    function void bound_end();
      bit bq = biquad_enable != 0;
      int m = bound_k - 1;
      bank_p = bank_a;
      if (rb_land_k == bound_k || commit_landed || rmax_landed) foreach (pole_x[i]) pole_x[i] = 0;
      while (upd_q.size() > 0 && upd_q[0].k < m) void'(upd_q.pop_front());
      if (upd_q.size() > 0 && upd_q[0].k == m) begin
        pk_ref_sym u = upd_q.pop_front();
        if (u.upd_any && rb_land_k != bound_k && rb_land_k != m && !slip_after(bound_k))
          make_proposal(u);
        if (u.adapt_sat) sat_adapt_t.push_back(cyc + 15);
      end

      // invariants of the active bank
      if (!region_ok(bank_a[W_P1], bank_a[W_P2], bank_a[W_A1], bank_a[W_A2], rmax_cur, bq))
        model_error($sformatf("poles of A outside the region at boundary %0d", bound_k));
      if (labs(bank_a[W_P1]) == rmax_cur || labs(bank_a[W_P2]) == rmax_cur) rides++;
      if (bq) begin
        longint a1 = bank_a[W_A1];
        longint a2 = bank_a[W_A2];
        longint disc = a1 * a1 - 4 * a2 * (64'sd1 <<< 22);
        int sg = (disc > 0) ? 1 : (disc < 0) ? -1 : 0;
        if (sg != 0 && disc_sign != 0 && sg != disc_sign) begin
          disc_sign_changes++;
          if (prop_landed) disc_adapt_changes++;
        end
        if (sg != 0) disc_sign = sg;
      end
      if (trace_bank != 0)
        $display("[model] bound %0d p1 %0d p2 %0d a1 %0d a2 %0d g %0d %0d %0d", bound_k,
                 bank_a[W_P1], bank_a[W_P2], bank_a[W_A1], bank_a[W_A2], bank_a[W_G1],
                 bank_a[W_G2], bank_a[W_GB]);
    endfunction

    // A landing rollback clears the sensitivities and drops the updates of symbols k - 1 and k
    function void adapt_rollback();
      sens_clear();
      rb_land_k = bound_k;
      last_rb_k = bound_k;
      last_rb_cyc = cyc;
      last_rb_dec = n_dec;
      if (rb_tail_k >= 0 && bound_k != rb_tail_k + 1)
        model_error($sformatf("tail rollback of symbol %0d landed at boundary %0d", rb_tail_k,
                              bound_k));
      if (rb_from_reject && bound_k != last_reject_k + 1)
        model_error($sformatf("reject rollback of boundary %0d landed at boundary %0d",
                              last_reject_k, bound_k));
      rb_tail_k = -1;
      rb_from_reject = 0;
    endfunction
