// Unit testbench of the echo canceller against an integer model written from the specification.
module tb_ec;

  localparam int SEED = 20261220;
  localparam int TAPS = 96;
  localparam int COEF_W = 24;
  localparam int SUB_BITS = 8;  // coefficient bits below the estimate word
  localparam int COEF_MAX = (1 << (COEF_W - 1)) - 1;
  localparam int COEF_MIN = -(1 << (COEF_W - 1));
  localparam int WORDS = 192;
  localparam int LANES = 6;
  localparam int STEPS = 16;
  localparam int ADC_PERIOD = 16;
  localparam int TX_PERIOD = 32;
  localparam int GEAR_UNIT = 1024;
  localparam int GEAR_CNT_MAX = (1 << 19) - 1;
  localparam int ECHO_TAPS = 8;
  localparam int MAX_REPORTS = 30;
  localparam int CONV_SAMPLES = 14000;
  localparam real ERLE_MIN_DB = 20.0;
  localparam real SYM_GAIN_DB = 6.0;  // the symbol error must beat the residual by this much
  localparam int FFE_TAPS = 32;
  localparam int FFE_CW = 18;
  localparam int SEQ_DATA = 5;
  localparam int EMIT_LEAD = 6;  // samples from a cursor emission to its decision
  localparam int PATH_SWITCH = 6400;  // decisions on the residual before the switch
  localparam int PATH_DECISIONS = 14400;

  // CLOCK AND DUT PINS
  logic clk = 1'b0;
  longint cyc = 0;
  logic rst_n = 1'b0;
  logic dp_restart = 1'b1;
  logic in_valid = 1'b0;
  logic [11:0] in_sample = '0;
  logic in_missing = 1'b0;
  logic tx_valid = 1'b0;
  logic [3:0] tx_level = '0;
  logic [31:0] cfg_ec = '0;
  logic [31:0] cfg_ec_err = '0;
  logic [31:0] cfg_ec_err_gear = '0;
  logic dec_strobe = 1'b0;
  logic [11:0] dec_error = '0;
  logic [2:0] seq_state = '0;
  logic [FFE_TAPS*FFE_CW-1:0] ffe_coef = '0;
  logic [FFE_TAPS-1:0] ffe_mask = '0;
  logic tr_cur_valid = 1'b0;
  logic tr_cur_half = 1'b0;
  logic regs_ec_rd = 1'b0;
  logic regs_ec_wr = 1'b0;
  logic [7:0] regs_ec_idx = '0;
  logic [COEF_W-1:0] regs_ec_wdata = '0;
  wire [COEF_W-1:0] ec_rdata;
  wire ec_wr_busy;
  wire ec_valid;
  wire [15:0] ec_resid;
  wire ec_sat_evt;

  always #1 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  pk_ec u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dp_restart   (dp_restart),
      .in_valid     (in_valid),
      .in_sample    (in_sample),
      .in_missing   (in_missing),
      .tx_valid     (tx_valid),
      .tx_level     (tx_level),
      .cfg_ec       (cfg_ec),
      .cfg_ec_err   (cfg_ec_err),
      .cfg_ec_err_gear(cfg_ec_err_gear),
      .dec_strobe   (dec_strobe),
      .dec_error    (dec_error),
      .seq_state    (seq_state),
      .ffe_coef     (ffe_coef),
      .ffe_mask     (ffe_mask),
      .tr_cur_valid (tr_cur_valid),
      .tr_cur_half  (tr_cur_half),
      .regs_ec_rd   (regs_ec_rd),
      .regs_ec_wr   (regs_ec_wr),
      .regs_ec_idx  (regs_ec_idx),
      .regs_ec_wdata(regs_ec_wdata),
      .ec_rdata     (ec_rdata),
      .ec_wr_busy   (ec_wr_busy),
      .ec_valid     (ec_valid),
      .ec_resid     (ec_resid),
      .ec_sat_evt   (ec_sat_evt)
  );

  // RESULTS
  longint n_pass = 0;
  longint n_fail = 0;
  longint n_resid = 0;
  longint n_store = 0;
  longint n_reads = 0;
  longint n_writes = 0;
  longint n_refused = 0;
  longint n_same_edge = 0;
  longint n_late_write = 0;
  longint n_sat = 0;
  longint n_cut_sat = 0;
  longint n_missing_smp = 0;
  longint n_missing_sym = 0;
  longint n_restarts = 0;
  longint n_resets = 0;
  longint n_updates = 0;
  longint n_switches = 0;
  longint n_sym_updates = 0;
  longint n_sym_new = 0;
  longint n_sym_hold = 0;
  longint n_sym_none = 0;
  longint n_slips = 0;
  longint n_decisions = 0;
  real erle_db = 0.0;
  real erle_sym_db = 0.0;
  real erle_raw_db = 0.0;
  real echo_rms_final = 0.0;
  real echo_rms = 0.0;

  function automatic void fail(string text);
    n_fail++;
    if (n_fail <= MAX_REPORTS) $display("FAIL cycle %0d: %s", cyc, text);
  endfunction

  function automatic void pass();
    n_pass++;
  endfunction

  // ARITHMETIC OF THE SPECIFICATION
  function automatic int sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  function automatic int sat_coef(longint value);
    if (value > COEF_MAX) return COEF_MAX;
    if (value < COEF_MIN) return COEF_MIN;
    return int'(value);
  endfunction

  function automatic int sgn(longint value);
    return (value > 0) ? 1 : (value < 0) ? -1 : 0;
  endfunction

  function automatic logic [31:0] ec_cfg(bit en, bit freeze, int sh0, int sh1, int sh2, int len0,
                                         int len1);
    logic [31:0] word;
    word = '0;
    word[0] = en;
    word[1] = freeze;
    word[7:4] = sh0[3:0];
    word[11:8] = sh1[3:0];
    word[15:12] = sh2[3:0];
    word[23:16] = len0[7:0];
    word[31:24] = len1[7:0];
    return word;
  endfunction

  // MODEL STATE
  int m_h[WORDS];
  bit m_pend;
  int m_pend_idx;
  int m_pend_data;
  bit m_tx_seen;
  longint m_tx_cyc[$];
  int m_tx_lev[$];
  int m_smp_count;
  int m_v[2][TAPS];
  bit m_v_ok[2];
  int m_gcnt;
  bit sw_on;
  longint sw_in;
  int sw_p;
  int sw_dir;
  bit sw_upd;
  int sw_step;
  int sw_im;
  bit sw_sat;
  int sw_g[TAPS];  // regressor of the sweep
  bit m_sw;  // symbol-error source in force
  int m_sw_cnt;
  int m_half_q[$];
  int m_dec_dir[longint];  // decisions by cycle: error sign and cursor fraction
  int m_dec_half[longint];
  longint m_prev_take;
  int m_fl[2][$];  // filtered levels F_0(i), F_1(i) by symbol index
  bit exp_valid;
  int exp_resid;
  bit sat_due[longint];
  bit rd_due;
  longint rd_due_cyc;
  int rd_due_val;
  bit rd_setup_now;  // a read setup phase in this cycle, also under reset
  int rd_setup_idx;

  // STIMULUS STATE
  bit streams_on;
  longint adc_next;
  longint tx_next;
  int missing_smp_pct;
  int missing_sym_pct;
  int sym_script[$];  // levels sent before random ones
  longint st_tx_cyc[$];
  int st_tx_lev[$];
  int st_smp_count;
  real echo_g[2][ECHO_TAPS];
  real echo_gain;
  real fe_amp;
  real st_clean[longint];  // far end plus noise of the sample taken in a cycle
  real st_echo[longint];  // echo of the sample taken in a cycle
  real fe_sym[5];
  real fe_isi[5] = '{1.0, 0.6, -0.35, 0.2, -0.1};
  bit measure_on;
  int measure_count;
  real measure_a;
  real measure_b;
  int measure_na;
  int measure_nb;
  bit restart_cmd;
  bit reset_cmd;
  logic [31:0] cfg_cmd;
  logic [31:0] cfg_err_cmd;
  logic [31:0] cfg_err_gear_cmd;
  bit dec_on;  // decisions on sample grid points, with their cursor emissions
  bit half_on;  // cursor fractions at or above one half occur
  int slip_pct;
  int zero_err_pct;
  int seq_cmd;
  int plan_last;
  int plan_calm;
  int emit_s[$];
  int emit_half[$];
  int dec_s[$];
  int dec_half[$];
  bit path_on;  // decisions carry the residual echo through an FFE of the testbench
  real path_c[FFE_TAPS];
  real path_gain;
  real resid_echo[$];  // residual echo of every sample since restart, by sample number
  real full_echo[$];  // echo of every sample since restart
  int path_count;  // decisions since the path test began
  real path_res_pow;
  real path_echo_pow;
  real path_raw_res_pow;
  real path_raw_echo_pow;

  // APB OPERATIONS, one at a time, access phase at or after "at"
  typedef struct {
    bit write;
    int idx;
    int data;
    longint at;
  } apb_op_t;
  apb_op_t apb_q[$];
  apb_op_t apb_cur;
  bit apb_access;

  function automatic int m_level(int index);
    if (index < 0 || index >= m_tx_lev.size()) return 0;
    return m_tx_lev[index];
  endfunction

  function automatic int m_newest(longint limit);
    for (int i = m_tx_cyc.size() - 1; i >= 0; i--) begin
      if (m_tx_cyc[i] <= limit) return i;
    end
    return -1;
  endfunction

  function automatic void model_clear_datapath();
    m_tx_cyc.delete();
    m_tx_lev.delete();
    m_sw = 1'b0;
    m_sw_cnt = 0;
    m_half_q.delete();
    m_dec_dir.delete();
    m_dec_half.delete();
    m_prev_take = -100;
    m_fl[0].delete();
    m_fl[1].delete();
    m_tx_seen = 1'b0;
    m_smp_count = 0;
    m_v_ok[0] = 1'b0;
    m_v_ok[1] = 1'b0;
    m_gcnt = 0;
    sw_on = 1'b0;
  endfunction

  function automatic void model_reset();
    foreach (m_h[i]) m_h[i] = 0;
    m_pend = 1'b0;
    model_clear_datapath();
    exp_valid = 1'b0;
    sat_due.delete();
    rd_due = 1'b0;
  endfunction

  function automatic int gear_shift();
    logic [31:0] g = m_sw ? cfg_ec_err_gear : cfg_ec;
    int len0 = int'(g[23:16]);
    int len1 = int'(g[31:24]);
    if (m_gcnt < GEAR_UNIT * len0) return int'(g[7:4]);
    if (m_gcnt < GEAR_UNIT * (len0 + len1)) return int'(g[11:8]);
    return int'(g[15:12]);
  endfunction

  // Filtered level of symbol i through the FFE taps of one parity, from a bank and mask
  function automatic int filtered(int parity, int i, logic [FFE_TAPS*FFE_CW-1:0] coef,
                                  logic [FFE_TAPS-1:0] mask);
    int total = 0;
    for (int l = 0; l < 16; l++) begin
      int tap = 2 * l + parity;
      logic signed [FFE_CW-1:0] c = coef[tap*FFE_CW+:FFE_CW];
      int q = mask[tap] ? (int'(c) >>> 11) : 0;
      total += q * m_level(i - l);
    end
    return total;
  endfunction

  function automatic int f_sign(int parity, int i);
    if (i < 0 || i >= m_fl[parity].size()) return 0;
    return sgn(m_fl[parity][i]);
  endfunction

  // MODEL OF ONE CYCLE, ending with its clock edge
  function automatic void model_edge(longint y);
    bit pend_y;
    int pend_idx_y;
    int pend_data_y;
    bit row_now;
    int q;
    bit next_valid;
    int next_resid;

    if (!rst_n) begin
      model_reset();
      if (rd_setup_now) begin
        rd_due = 1'b1;
        rd_due_cyc = y + 1;
        rd_due_val = 0;
      end
      return;
    end

    pend_y = m_pend;
    pend_idx_y = m_pend_idx;
    pend_data_y = m_pend_data;
    next_valid = 1'b0;
    next_resid = 0;

    if (dp_restart) begin
      // restart cuts the update short and counts what saturated before it
      if (sw_on && y >= sw_in + 1 && y <= sw_in + STEPS) begin
        if (sw_sat) begin
          sat_due[y+1] = 1'b1;
          n_cut_sat++;
        end
      end
      if (m_pend) begin
        m_h[m_pend_idx] = m_pend_data;
        m_pend = 1'b0;
      end
      model_clear_datapath();
    end else begin
      // update of one row of six taps
      row_now = sw_on && y >= sw_in + 1 && y <= sw_in + STEPS;
      q = int'(y - sw_in - 1);
      if (row_now && sw_upd) begin
        for (int k = 0; k < LANES; k++) begin
          int j = LANES * q + k;
          int idx = TAPS * sw_p + j;
          longint sum = longint'(m_h[idx]) + sw_dir * sw_g[j] * sw_step;
          if (sum > COEF_MAX || sum < COEF_MIN) sw_sat = 1'b1;
          m_h[idx] = sat_coef(sum);
        end
        n_updates++;
      end

      // window write at a transmit boundary or without a transmit grid
      if (m_pend && (tx_valid || !m_tx_seen)) begin
        if (row_now && m_pend_idx >= TAPS * sw_p + LANES * q && m_pend_idx < TAPS * sw_p + LANES * q + LANES)
          n_same_edge++;
        m_h[m_pend_idx] = m_pend_data;
        m_pend = 1'b0;
      end

      // values for the estimate of the sample two later
      if (row_now) begin
        for (int k = 0; k < LANES; k++) begin
          int j = LANES * q + k;
          m_v[sw_p][j] = m_h[TAPS*sw_p+j] >>> SUB_BITS;
        end
        if (q == STEPS - 1) begin
          sw_on = 1'b0;
          m_v_ok[sw_p] = 1'b1;
          if (sw_sat) sat_due[y+1] = 1'b1;
        end
      end

      // sample
      if (in_valid) begin
        int p = m_smp_count % 2;
        int im = m_newest(y - 2);
        longint echo = 0;
        longint diff;
        int r;
        bit rsat;
        bit adapt;
        int shift;
        if (m_v_ok[p]) begin
          for (int j = 0; j < TAPS; j++) echo += longint'(m_v[p][j]) * m_level(im - j);
        end
        diff = 8 * longint'($signed(in_sample)) - (echo >>> 1);
        rsat = !in_missing && (diff > 32767 || diff < -32768);
        r = in_missing ? 0 : sat16(diff);
        next_valid = 1'b1;
        next_resid = r;
        adapt = cfg_ec[0] && !cfg_ec[1] && !in_missing;
        shift = gear_shift();
        sw_dir = sgn(r);
        for (int j = 0; j < TAPS; j++) sw_g[j] = m_level(im - j);
        if (m_sw) begin
          // the decision on this sample's grid point, else on the previous sample's
          longint grid = y - 1;
          int half;
          int dir;
          int parity;
          int delta;
          bit found = 1'b0;
          if (m_dec_dir.exists(grid)) begin
            dir = m_dec_dir[grid];
            half = m_dec_half[grid];
            parity = 1 - half;
            delta = half;
            found = 1'b1;
            n_sym_new++;
          end else if (m_prev_take == y - ADC_PERIOD && m_dec_dir.exists(m_prev_take - 1)) begin
            dir = m_dec_dir[m_prev_take-1];
            half = m_dec_half[m_prev_take-1];
            parity = half;
            delta = 0;
            found = 1'b1;
            n_sym_hold++;
          end else begin
            n_sym_none++;
          end
          adapt = adapt && found;
          if (found) begin
            sw_dir = dir;
            for (int j = 0; j < TAPS; j++) sw_g[j] = f_sign(parity, im - 2 + delta - j);
            if (adapt) n_sym_updates++;
          end
        end
        if (!cfg_ec[0]) m_gcnt = 0;
        else if (adapt && m_gcnt < GEAR_CNT_MAX) m_gcnt++;
        sw_on = 1'b1;
        sw_in = y;
        sw_p = p;
        sw_upd = adapt;
        sw_step = 1 << (15 - shift);
        sw_im = im;
        sw_sat = rsat;
        m_prev_take = y;
        m_smp_count++;
        if (measure_on && st_clean.exists(y)) begin
          real echo_left = real'(r) / 16384.0 - st_clean[y];
          measure_a += st_echo[y] * st_echo[y];
          measure_na++;
          if (measure_count >= CONV_SAMPLES - 2000) begin
            measure_b += echo_left * echo_left;
            measure_nb++;
          end
          measure_count++;
        end
      end

      // cursor fraction and decision
      if (tr_cur_valid) m_half_q.push_back(int'(tr_cur_half));
      if (dec_strobe) begin
        int half = (m_half_q.size() > 0) ? m_half_q.pop_front() : 0;
        int state = int'(seq_state);
        int stt = int'(cfg_ec_err[2:0]);
        int after = int'(cfg_ec_err[15:8]);
        m_dec_dir[y] = sgn(longint'($signed(dec_error)));
        m_dec_half[y] = half;
        n_decisions++;
        if (!m_sw && stt != 0 && state >= stt && state <= SEQ_DATA) begin
          m_sw_cnt++;
          if (m_sw_cnt >= 64 * after) begin
            m_sw = 1'b1;
            m_gcnt = 0;
            n_switches++;
          end
        end
      end

      // transmit symbol and its filtered levels, from the bank of the cycle it enters
      if (tx_valid) begin
        m_tx_cyc.push_back(y);
        m_tx_lev.push_back(int'($signed(tx_level)));
        m_fl[0].push_back(filtered(0, m_tx_lev.size() - 1, ffe_coef, ffe_mask));
        m_fl[1].push_back(filtered(1, m_tx_lev.size() - 1, ffe_coef, ffe_mask));
        m_tx_seen = 1'b1;
      end
    end

    exp_valid = next_valid;
    exp_resid = next_resid;

    // window accesses of this cycle
    if (regs_ec_wr) begin
      m_pend = 1'b1;
      m_pend_idx = int'(regs_ec_idx);
      m_pend_data = int'($signed(regs_ec_wdata));
    end
    if (rd_setup_now) begin
      rd_due = 1'b1;
      rd_due_cyc = y + 1;
      rd_due_val = (pend_y && pend_idx_y == rd_setup_idx) ? pend_data_y : m_h[rd_setup_idx];
    end
  endfunction

  // OUTPUT CHECKS OF ONE CYCLE
  function automatic void check_outputs(longint y);
    bit sat_exp;
    if (ec_valid !== exp_valid) begin
      fail($sformatf("ec_valid %b, model %b", ec_valid, exp_valid));
    end else begin
      pass();
      if (exp_valid) begin
        n_resid++;
        if (streams_on) begin
          resid_echo.push_back(st_clean.exists(y - 1) ?
                               real'($signed(ec_resid)) / 16384.0 - st_clean[y-1] : 0.0);
          full_echo.push_back(st_echo.exists(y - 1) ? st_echo[y-1] : 0.0);
        end
        if ($signed(ec_resid) !== exp_resid)
          fail($sformatf("residual %0d, model %0d", $signed(ec_resid), exp_resid));
        else pass();
      end
    end

    sat_exp = sat_due.exists(y);
    if (sat_exp) begin
      sat_due.delete(y);
      n_sat++;
    end
    if (ec_sat_evt !== sat_exp) fail($sformatf("ec_sat_evt %b, model %b", ec_sat_evt, sat_exp));
    else pass();

    if (ec_wr_busy !== m_pend) fail($sformatf("ec_wr_busy %b, model %b", ec_wr_busy, m_pend));
    else pass();

    if (rd_due && rd_due_cyc == y) begin
      rd_due = 1'b0;
      n_reads++;
      if ($signed(ec_rdata) !== rd_due_val)
        fail($sformatf("read %0d, model %0d", $signed(ec_rdata), rd_due_val));
      else pass();
    end

    for (int w = 0; w < WORDS; w++) begin
      logic signed [COEF_W-1:0] word = u_dut.u_store.store_q[w*COEF_W+:COEF_W];
      if (int'(word) !== m_h[w]) begin
        fail($sformatf("coefficient %0d is %0d, model %0d", w, word, m_h[w]));
        break;
      end
    end
    n_store++;
    pass();
  endfunction

  // STIMULUS
  function automatic int rand_level();
    return 2 * int'($urandom_range(7, 0)) - 7;
  endfunction

  function automatic real rand_unit();
    return (real'($urandom_range(1000000, 0)) / 500000.0) - 1.0;
  endfunction

  function automatic void streams_arm(longint y);
    adc_next = y + 2 + $urandom_range(39, 0);
    tx_next = y + 2 + $urandom_range(39, 0);
    st_smp_count = 0;
    plan_last = EMIT_LEAD;
    plan_calm = 0;
    emit_s.delete();
    emit_half.delete();
    dec_s.delete();
    dec_half.delete();
    resid_echo.delete();
    full_echo.delete();
  endfunction

  // Decisions every second sample, one or three apart at a slip, never two slips close together
  function automatic void plan_decisions();
    while (plan_last < st_smp_count + EMIT_LEAD + 4) begin
      int gap = 2;
      if (plan_calm == 0 && $urandom_range(99, 0) < slip_pct) begin
        gap = ($urandom_range(1, 0) != 0) ? 1 : 3;
        plan_calm = 8;
        n_slips++;
      end else if (plan_calm > 0) begin
        plan_calm--;
      end
      plan_last += gap;
      dec_s.push_back(plan_last);
      emit_s.push_back(plan_last - EMIT_LEAD);
      emit_half.push_back(half_on ? int'($urandom_range(1, 0)) : 0);
      dec_half.push_back(emit_half[$]);
    end
  endfunction

  function automatic void drive_streams(longint y);
    in_valid     = 1'b0;
    in_missing   = 1'b0;
    in_sample    = '0;
    tx_valid     = 1'b0;
    tx_level     = '0;
    dec_strobe   = 1'b0;
    tr_cur_valid = 1'b0;
    tr_cur_half  = 1'b0;
    seq_state    = 3'(seq_cmd);
    if (!path_on && $urandom_range(63, 0) == 0) begin
      for (int j = 0; j < FFE_TAPS; j++)
        ffe_coef[j*FFE_CW+:FFE_CW] = FFE_CW'($urandom_range(262143, 0));
      ffe_mask = ($urandom_range(3, 0) == 0) ? 32'($urandom) : '1;
    end
    if (!streams_on) return;

    if (dec_on && y == adc_next - 1 && dec_s.size() > 0 && dec_s[0] == st_smp_count) begin
      int half = dec_half.pop_front();
      void'(dec_s.pop_front());
      dec_strobe = 1'b1;
      dec_error = ($urandom_range(99, 0) < zero_err_pct) ? 12'd0 : 12'($urandom);
      if (path_on) begin
        // FFE tap j takes the sample j before the one nearest the newest interpolant
        int top = st_smp_count - 3 + half;
        real e = 0.0;
        real e_full = 0.0;
        int code;
        for (int j = 0; j < FFE_TAPS; j++) begin
          if (top - j >= 0 && top - j < resid_echo.size()) begin
            e += path_c[j] * resid_echo[top-j];
            e_full += path_c[j] * full_echo[top-j];
          end
        end
        path_count++;
        if (path_count > PATH_DECISIONS - 1000) begin
          path_res_pow += e * e;
          path_echo_pow += e_full * e_full;
        end else if (path_count > PATH_SWITCH - 1000 && path_count <= PATH_SWITCH) begin
          path_raw_res_pow += e * e;
          path_raw_echo_pow += e_full * e_full;
        end
        code = int'($floor(256.0 * (path_gain * e + 0.02 * rand_unit()) + 0.5));
        if (code > 2047) code = 2047;
        if (code < -2048) code = -2048;
        dec_error = 12'(code);
      end
    end
    if (dec_on && y == adc_next) begin
      plan_decisions();
      if (emit_s.size() > 0 && emit_s[0] == st_smp_count) begin
        void'(emit_s.pop_front());
        tr_cur_valid = 1'b1;
        tr_cur_half  = 1'(emit_half.pop_front());
      end
    end

    if (y == tx_next) begin
      int level = ($urandom_range(99, 0) < missing_sym_pct) ? 0 : rand_level();
      if (sym_script.size() > 0) level = sym_script.pop_front();
      tx_valid = 1'b1;
      tx_level = 4'(level);
      if (level == 0) n_missing_sym++;
      st_tx_cyc.push_back(y);
      st_tx_lev.push_back(level);
      if (st_tx_cyc.size() > 200) begin
        void'(st_tx_cyc.pop_front());
        void'(st_tx_lev.pop_front());
      end
      tx_next += TX_PERIOD;
    end

    if (y == adc_next) begin
      int  p = st_smp_count % 2;
      int  newest = -1;
      real echo = 0.0;
      real clean;
      int  x;
      for (int i = st_tx_cyc.size() - 1; i >= 0; i--) begin
        if (st_tx_cyc[i] <= y - 2) begin
          newest = i;
          break;
        end
      end
      for (int k = 0; k < ECHO_TAPS; k++) begin
        if (newest - k >= 0) echo += echo_gain * echo_g[p][k] * real'(st_tx_lev[newest-k]);
      end
      for (int k = 4; k > 0; k--) fe_sym[k] = fe_sym[k-1];
      fe_sym[0] = real'(rand_level());
      clean = 0.004 * rand_unit();
      for (int k = 0; k < 5; k++) clean += fe_amp * fe_isi[k] * fe_sym[k];
      x = int'($floor((echo + clean) * 2048.0 + 0.5));
      if (x > 2047) x = 2047;
      if (x < -2048) x = -2048;
      in_valid = 1'b1;
      if ($urandom_range(99, 0) < missing_smp_pct) begin
        in_missing = 1'b1;
        n_missing_smp++;
      end else begin
        in_sample   = 12'(x);
        st_clean[y] = clean;
        st_echo[y]  = echo;
      end
      st_smp_count++;
      adc_next += ADC_PERIOD;
    end
  endfunction

  function automatic void drive_apb(longint y);
    regs_ec_rd   = 1'b0;
    regs_ec_wr   = 1'b0;
    rd_setup_now = 1'b0;
    if (apb_access) begin
      apb_access = 1'b0;
      if (apb_cur.write && rst_n) begin
        if (ec_wr_busy) begin
          n_refused++;
        end else begin
          regs_ec_wr = 1'b1;
          regs_ec_idx = 8'(apb_cur.idx);
          regs_ec_wdata = COEF_W'(apb_cur.data);
          n_writes++;
        end
      end
    end else if (apb_q.size() > 0 && y >= apb_q[0].at - 1) begin
      apb_cur = apb_q.pop_front();
      apb_access = 1'b1;
      if (!apb_cur.write) begin
        // the register block issues no read while in reset, and the store then reads zero
        regs_ec_rd   = rst_n;
        regs_ec_idx  = 8'(apb_cur.idx);
        rd_setup_now = 1'b1;
        rd_setup_idx = apb_cur.idx;
      end
    end
  endfunction

  // ONE CYCLE
  task automatic tick();
    longint y;
    logic [31:0] cfg_prev;
    bit restart_prev;
    @(negedge clk);
    y = cyc;
    check_outputs(y);
    restart_prev = dp_restart;
    rst_n = !reset_cmd;
    dp_restart = restart_cmd;
    cfg_ec = cfg_cmd;
    cfg_ec_err = cfg_err_cmd;
    cfg_ec_err_gear = cfg_err_gear_cmd;
    if (!rst_n) begin
      apb_access = 1'b0;
    end
    // strobes stop after the first restart cycle and come back on a new grid
    if ((restart_prev && dp_restart) || !rst_n) begin
      streams_arm(y);
    end

    // Timing recovery restarts with the canceller, so no decision outlives its cursor emission
    if (dp_restart) begin
      plan_last = st_smp_count + EMIT_LEAD;
      emit_s.delete();
      emit_half.delete();
      dec_s.delete();
      dec_half.delete();
    end
    drive_streams(y);
    drive_apb(y);
    model_edge(y);
  endtask

  task automatic run(int cycles);
    repeat (cycles) tick();
  endtask

  task automatic wr(int idx, int data, longint at);
    apb_op_t op;
    op.write = 1'b1;
    op.idx = idx;
    op.data = data;
    op.at = at;
    apb_q.push_back(op);
  endtask

  task automatic rd(int idx, longint at);
    apb_op_t op;
    op.write = 1'b0;
    op.idx = idx;
    op.data = 0;
    op.at = at;
    apb_q.push_back(op);
  endtask

  task automatic drain();
    while (apb_q.size() > 0 || apb_access) tick();
  endtask

  task automatic do_reset(int cycles);
    reset_cmd = 1'b1;
    run(cycles);
    reset_cmd = 1'b0;
    n_resets++;
  endtask

  task automatic do_restart(int cycles);
    restart_cmd = 1'b1;
    run(cycles);
    restart_cmd = 1'b0;
    n_restarts++;
  endtask

  // Cycle in which the transmit boundary after cycle y falls
  function automatic longint next_boundary(longint y);
    longint b = tx_next;
    while (b <= y) b += TX_PERIOD;
    return b;
  endfunction

  // Index of a tap whose update lands at the end of cycle u, or -1
  function automatic int tap_updated_at(longint u);
    longint c = u - 1 - ((u - 1 - adc_next) % ADC_PERIOD + ADC_PERIOD) % ADC_PERIOD;
    longint n = m_smp_count + (c - adc_next) / ADC_PERIOD;
    int q = int'(u - c - 1);
    if (q < 0 || q >= STEPS || n < 0) return -1;
    return TAPS * int'(n % 2) + LANES * q + int'($urandom_range(LANES - 1, 0));
  endfunction

  // SCENARIO
  initial scenario();

  task automatic scenario();
    int seed = SEED;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    restart_cmd = 1'b1;
    reset_cmd = 1'b1;
    cfg_cmd = '0;
    cfg_err_cmd = '0;
    cfg_err_gear_cmd = '0;
    dec_on = 1'b0;
    half_on = 1'b0;
    slip_pct = 0;
    zero_err_pct = 10;
    seq_cmd = 1;
    streams_on = 1'b0;
    missing_smp_pct = 1;
    missing_sym_pct = 1;
    echo_gain = 1.0;
    fe_amp = 0.01;
    foreach (fe_sym[k]) fe_sym[k] = 0.0;
    measure_on = 1'b0;
    apb_access = 1'b0;
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < ECHO_TAPS; k++) begin
        // a strong direct leak through the hybrid and a short tail
        echo_g[p][k] = (k == 0) ? 0.1 + 0.01 * rand_unit() : 0.03 * rand_unit() / real'(k + 1);
      end
    end
    model_reset();

    // RESET, WRITES AND READS IN RESTART
    run(4);
    rd(5, cyc + 4);  // setup phase in the last reset cycle
    run(3);
    reset_cmd = 1'b0;
    n_resets++;
    run(2);
    for (int i = 0; i < 24; i++) begin
      int idx = $urandom_range(WORDS - 1, 0);
      wr(idx, $urandom_range(COEF_MAX - COEF_MIN, 0), 0);
      rd(idx, 0);
      rd($urandom_range(WORDS - 1, 0), 0);
    end
    drain();

    // CONVERGENCE FROM ZERO COEFFICIENTS, WITH MISSING SAMPLES AND SYMBOLS
    do_reset(3);
    restart_cmd = 1'b1;
    run(3);
    cfg_cmd = ec_cfg(1'b1, 1'b0, 2, 5, 9, 1, 3);
    streams_on = 1'b1;
    measure_on = 1'b1;
    measure_count = 0;
    restart_cmd = 1'b0;
    n_restarts++;
    while (measure_count < CONV_SAMPLES) tick();
    measure_on = 1'b0;
    if (measure_na > 0 && measure_nb > 0) begin
      erle_db = 10.0 * $log10((measure_a / measure_na) / (measure_b / measure_nb));
      echo_rms_final = $sqrt(measure_b / measure_nb);
      echo_rms = $sqrt(measure_a / measure_na);
    end
    if (erle_db < ERLE_MIN_DB)
      fail($sformatf("echo reduced by %.1f dB, below %.1f dB", erle_db, ERLE_MIN_DB));
    else pass();

    // WINDOW WRITES AND READS AT EVERY OFFSET FROM A TRANSMIT BOUNDARY
    for (int d = 0; d < TX_PERIOD; d++) begin
      longint b = next_boundary(cyc + 4);
      int idx = $urandom_range(WORDS - 1, 0);
      int data = ($urandom_range(4000, 0) - 2000) * 256 + $urandom_range(255, 0);
      rd(idx, b + d - 2);
      wr(idx, data, b + d);
      rd(idx, b + d + 2);
      wr($urandom_range(WORDS - 1, 0), 1234, b + d + 4);  // refused while the first is pending
      rd($urandom_range(WORDS - 1, 0), b + d + 6);
      drain();
      run($urandom_range(40, 0));
    end

    // A WRITE LANDING WITH THE UPDATE OF ITS OWN TAP
    for (int i = 0; i < 60; i++) begin
      longint t = cyc + 4 + $urandom_range(20, 0);
      longint u = next_boundary(t);
      int idx = tap_updated_at(u);
      if (idx >= 0) begin
        wr(idx, ($urandom_range(3000, 0) - 1500) * 256 + $urandom_range(255, 0), t);
        rd(idx, u + 2);
      end
      drain();
      run($urandom_range(50, 0));
    end

    // A WRITE AFTER THE UPDATE AND BEFORE THE NEXT ESTIMATE
    for (int i = 0; i < 40; i++) begin
      longint t = cyc + 4 + $urandom_range(30, 0);
      wr($urandom_range(WORDS - 1, 0), ($urandom_range(2000, 0) - 1000) * 256, t);
      n_late_write++;
      drain();
      run($urandom_range(20, 0));
    end

    // FREEZE, ADAPTATION OFF AND GEAR CHANGES
    cfg_cmd = ec_cfg(1'b1, 1'b1, 1, 3, 5, 2, 4);
    run(3000);
    cfg_cmd = ec_cfg(1'b1, 1'b0, 0, 3, 7, 1, 3);
    run(2000);
    cfg_cmd = ec_cfg(1'b0, 1'b0, 1, 3, 5, 2, 4);
    run(800);
    cfg_cmd = ec_cfg(1'b1, 1'b0, 0, 4, 6, 0, 1);
    run(4000);
    for (int i = 0; i < 30; i++) begin
      bit en = $urandom_range(1, 0) != 0;
      bit freeze = $urandom_range(3, 0) == 0;
      cfg_cmd = ec_cfg(en, freeze, $urandom_range(15, 0), $urandom_range(15, 0),
                       $urandom_range(15, 0), $urandom_range(2, 0), $urandom_range(2, 0));
      run($urandom_range(400, 1));
    end

    // MISSING SAMPLES AND SYMBOLS IN BURSTS
    missing_smp_pct = 40;
    missing_sym_pct = 40;
    run(3000);
    missing_smp_pct = 1;
    missing_sym_pct = 1;

    // SATURATION OF RESIDUALS AND COEFFICIENTS
    cfg_cmd = ec_cfg(1'b1, 1'b0, 0, 1, 2, 1, 1);
    for (int i = 0; i < 24; i++) begin
      wr($urandom_range(WORDS - 1, 0), ($urandom_range(1, 0) != 0) ? COEF_MAX : COEF_MIN, cyc + 3);
      drain();
    end
    run(2000);
    cfg_cmd = ec_cfg(1'b1, 1'b0, 0, 3, 7, 1, 3);

    // TWO NON-ZERO SYMBOLS WALK THROUGH TAPS AT ALTERNATE FULL SCALE, SO EACH ROW SATURATES ALONE
    // Opposite taps cancel in the estimate, so the residual follows the far end and an update
    // of either sign pushes one of the pair past full scale.
    do_reset(2);
    restart_cmd = 1'b1;
    run(2);
    for (int w = 0; w < WORDS; w++) begin
      wr(w, (w % 2 == 0) ? COEF_MAX : COEF_MIN, 0);
      drain();
    end
    cfg_cmd = ec_cfg(1'b1, 1'b0, 0, 0, 0, 0, 0);
    sym_script.push_back(7);
    sym_script.push_back(7);
    for (int i = 0; i < 110; i++) sym_script.push_back(0);
    restart_cmd = 1'b0;
    n_restarts++;
    run(110 * TX_PERIOD);
    cfg_cmd = ec_cfg(1'b1, 1'b0, 0, 3, 7, 1, 3);

    // RESTART IN MID-TRAFFIC, ACCESS IN THE FIRST CYCLE AFTER
    for (int i = 0; i < 40; i++) begin
      int len = $urandom_range(4, 1);
      if (i % 4 == 0) begin
        cfg_cmd = ec_cfg(1'b1, 1'b0, 0, 0, 0, 0, 0);
        for (int k = 0; k < 6; k++) begin
          wr($urandom_range(WORDS - 1, 0), COEF_MAX, cyc + 3);
          drain();
        end
      end
      run($urandom_range(60, 18));
      if (i % 3 == 0) begin
        // pending when restart begins
        wr($urandom_range(WORDS - 1, 0), $urandom_range(500, 0), cyc + 1);
        run(2);
      end
      if (i % 2 == 0) rd($urandom_range(WORDS - 1, 0), cyc + len + 1);
      else wr($urandom_range(WORDS - 1, 0), $urandom_range(COEF_MAX - COEF_MIN, 0), cyc + len + 1);
      do_restart(len);
      drain();
      cfg_cmd = ec_cfg(1'b1, 1'b0, 0, 3, 7, 1, 3);
      run($urandom_range(200, 40));
    end

    // SYMBOL-ERROR SOURCE: SWITCH, SLIPS, CURSOR FRACTIONS AND GEARS
    do_reset(2);
    restart_cmd = 1'b1;
    run(3);
    cfg_cmd = ec_cfg(1'b1, 1'b0, 2, 5, 9, 1, 3);
    cfg_err_cmd = 32'h0000_0102;  // BLIND, after 64 decisions
    cfg_err_gear_cmd = ec_cfg(1'b0, 1'b0, 3, 6, 8, 1, 1);
    dec_on = 1'b1;
    half_on = 1'b1;
    slip_pct = 6;
    seq_cmd = 1;
    restart_cmd = 1'b0;
    n_restarts++;
    run(3000);
    if (m_sw) fail("switch in AGC with STATE = BLIND");
    seq_cmd = 2;
    run(64 * 2 * ADC_PERIOD - 200);
    if (m_sw) fail("switch before 64 decisions");
    run(600);
    if (!m_sw) fail("no switch after 64 decisions in BLIND");
    run(5000);
    for (int i = 0; i < 24; i++) begin
      bit en = $urandom_range(7, 0) != 0;
      bit freeze = $urandom_range(5, 0) == 0;
      cfg_cmd = ec_cfg(en, freeze, 2, 5, 9, 1, 3);
      cfg_err_gear_cmd = ec_cfg(1'b0, 1'b0, $urandom_range(15, 0), $urandom_range(15, 0),
                                $urandom_range(15, 0), $urandom_range(2, 0), $urandom_range(2, 0));
      seq_cmd = $urandom_range(6, 0);
      run($urandom_range(600, 20));
    end
    missing_smp_pct = 20;
    missing_sym_pct = 20;
    run(2000);
    missing_smp_pct = 1;
    missing_sym_pct = 1;
    cfg_cmd = ec_cfg(1'b1, 1'b0, 2, 5, 9, 1, 3);
    for (int i = 0; i < 12; i++) begin
      // restart clears the switch, which then comes back from the state and count in force
      int after = $urandom_range(2, 0);
      int stt = (i == 3) ? 0 : (i == 7) ? 6 : $urandom_range(3, 1);
      cfg_err_cmd = {16'd0, 8'(after), 5'd0, 3'(stt)};
      seq_cmd = $urandom_range(5, 3);
      do_restart($urandom_range(3, 1));
      run($urandom_range(5000, 300));
      if (stt == 0 && m_sw) fail("switch with STATE = 0");
    end
    cfg_err_cmd = '0;
    dec_on = 1'b0;
    do_restart(2);
    run(200);

    // CONVERGENCE ON THE SYMBOL ERROR AFTER THE RESIDUAL
    // The far end talks throughout. The error is the residual echo through a long-line FFE of
    // alternating taps, so only a regressor aligned with that path pulls the taps further.
    do_reset(2);
    restart_cmd = 1'b1;
    run(3);
    foreach (path_c[j]) path_c[j] = 0.0;
    path_c[4] = 0.12;
    path_c[5] = -0.3;
    path_c[6] = 1.0;
    path_c[7] = -0.62;
    path_c[8] = 0.35;
    path_c[9] = -0.18;
    path_c[10] = 0.08;
    for (int j = 0; j < FFE_TAPS; j++)
      ffe_coef[j*FFE_CW+:FFE_CW] = FFE_CW'($rtoi($floor(path_c[j] * 32768.0 + 0.5)));
    ffe_mask = '1;
    path_gain = 20.0;
    path_on = 1'b1;
    fe_amp = 0.03;
    echo_gain = 0.5;  // no clipping, which no canceller removes
    cfg_cmd = ec_cfg(1'b1, 1'b0, 2, 5, 9, 1, 3);
    cfg_err_cmd = {16'd0, 8'(PATH_SWITCH / 64), 8'd1};  // counted from AGC
    cfg_err_gear_cmd = ec_cfg(1'b0, 1'b0, 8, 10, 12, 2, 14);
    seq_cmd = 1;
    dec_on = 1'b1;
    half_on = 1'b1;
    slip_pct = 4;
    zero_err_pct = 0;
    streams_on = 1'b1;
    path_count = 0;
    path_res_pow = 0.0;
    path_echo_pow = 0.0;
    path_raw_res_pow = 0.0;
    path_raw_echo_pow = 0.0;
    restart_cmd = 1'b0;
    n_restarts++;
    while (path_count < PATH_DECISIONS) tick();
    path_on = 1'b0;
    if (!m_sw) fail("no switch for the convergence on the symbol error");
    if (path_res_pow > 0.0) erle_sym_db = 10.0 * $log10(path_echo_pow / path_res_pow);
    if (path_raw_res_pow > 0.0)
      erle_raw_db = 10.0 * $log10(path_raw_echo_pow / path_raw_res_pow);
    if (erle_sym_db < erle_raw_db + SYM_GAIN_DB)
      fail($sformatf("echo at the slicer reduced by %.1f dB on the symbol error, %.1f dB before",
                     erle_sym_db, erle_raw_db));
    else pass();
    fe_amp = 0.01;
    echo_gain = 1.0;
    cfg_err_cmd = '0;
    dec_on = 1'b0;
    half_on = 1'b0;
    zero_err_pct = 10;
    do_restart(2);
    run(200);

    // RESET IN MID-TRAFFIC, ACCESS IN THE FIRST CYCLE AFTER
    for (int i = 0; i < 8; i++) begin
      int len = $urandom_range(3, 1);
      run($urandom_range(300, 20));
      if (i % 2 == 0) wr($urandom_range(WORDS - 1, 0), $urandom_range(COEF_MAX - COEF_MIN, 0), cyc + len + 1);
      else rd($urandom_range(WORDS - 1, 0), cyc + len + 1);
      do_reset(len);
      restart_cmd = 1'b1;
      drain();
      run(2);
      restart_cmd = 1'b0;
      n_restarts++;
      run($urandom_range(300, 50));
    end

    run(40);

    // SUMMARY
    $display(
        "residuals checked %0d, store compared in %0d cycles, reads %0d, writes %0d, refused %0d",
        n_resid, n_store, n_reads, n_writes, n_refused);
    $display(
        "row updates %0d, writes landing with their tap's update %0d, saturation counts %0d (%0d cut by restart)",
        n_updates, n_same_edge, n_sat, n_cut_sat);
    $display("missing samples %0d, missing symbols %0d, restarts %0d, resets %0d", n_missing_smp,
             n_missing_sym, n_restarts, n_resets);
    $display(
        "decisions %0d, switches %0d, slips %0d, symbol updates %0d, from the sample's decision %0d, from the previous one %0d, without one %0d",
        n_decisions, n_switches, n_slips, n_sym_updates, n_sym_new, n_sym_hold, n_sym_none);
    $display("echo of %.3f rms reduced by %.1f dB after %0d samples, residual echo %.4f rms",
             echo_rms, erle_db, CONV_SAMPLES, echo_rms_final);
    $display(
        "echo at the slicer reduced by %.1f dB on the residual after %0d decisions, %.1f dB on the symbol error after %0d more",
        erle_raw_db, PATH_SWITCH, erle_sym_db, PATH_DECISIONS - PATH_SWITCH);
    if (u_dut.u_chk.chk_errors != 0) begin
      n_fail += u_dut.u_chk.chk_errors;
      $display("checker errors %0d", u_dut.u_chk.chk_errors);
    end
    if (n_same_edge == 0) fail("no write landed with the update of its tap");
    if (n_cut_sat == 0) fail("no saturation count cut short by restart");
    if (n_switches < 2) fail("the error source switched fewer than twice");
    if (n_sym_new == 0 || n_sym_hold == 0 || n_sym_none == 0)
      fail("a choice of decision for a sample was never made");
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "tb_ec failed");
    $finish;
  endtask

endmodule
