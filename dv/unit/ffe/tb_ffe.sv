// Unit testbench of the feedforward equalizer against a behavioural model.
module tb_ffe;

  `include "pk_defs.vh"

  // RUN SIZE
  localparam int SEED = 11;
  localparam int RST_CYCLES = 4;
  localparam int MAX_CYC = 100000;
  localparam int WDOG_CYC = MAX_CYC - 10;
  localparam int MAX_SEG_SYMS = 256;
  localparam int MAX_BANKS = 4096;
  localparam int FIN_TO_OUT = 4;
  localparam int LEAD = 40;  // cycles from segment start to the first pre
  localparam int MAX_EARLY = 24;

  // Stimulus modes
  localparam int TM_MATCHED = 0;  // matched delay, 32-cycle symbols
  localparam int TM_RECOVER = 1;  // occasional 16/48 spacing, early interpolants
  localparam int TM_SLIPPY = 2;  // frequent 16/48 spacing
  localparam int VM_SMALL = 0;
  localparam int VM_FULL = 1;
  localparam int VM_EXTREME = 2;
  localparam int VM_MIXED = 3;
  localparam int VM_MAX_NEG = 4;
  localparam int CM_SMALL = 0;
  localparam int CM_FULL = 1;
  localparam int CM_EXTREME = 2;
  localparam int CM_MAX_NEG = 3;
  localparam int CM_MAX_POS = 4;

  localparam logic signed [PK_LOOP_W-1:0] Y_MAX = {1'b0, {(PK_LOOP_W - 1) {1'b1}}};
  localparam logic signed [PK_LOOP_W-1:0] Y_MIN = {1'b1, {(PK_LOOP_W - 1) {1'b0}}};

  // DUT SIGNALS
  logic clk;
  logic rst_n;
  logic dp_restart;
  logic tr_ip_valid;
  logic [PK_SMP_W-1:0] tr_ip_value;
  logic [PK_NUM_W-1:0] tr_ip_num;
  logic tr_sym_pre;
  logic tr_sym_fin;
  logic [PK_NUM_W-1:0] tr_sym_num;
  logic [PK_FFE_TAPS-1:0] cfg_mask;
  logic [PK_FFE_TAPS*PK_FFE_CW-1:0] bank_coef;
  wire ffe_valid;
  wire [PK_LOOP_W-1:0] ffe_y;
  wire [PK_NUM_W-1:0] ffe_num;
  wire ffe_sat_evt;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    dp_restart = 1'b0;
    tr_ip_valid = 1'b0;
    tr_ip_value = '0;
    tr_ip_num = '0;
    tr_sym_pre = 1'b0;
    tr_sym_fin = 1'b0;
    tr_sym_num = '0;
    cfg_mask = '0;
    bank_coef = '0;
    forever #1.5 clk = ~clk;
  end

  pk_ffe u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .dp_restart (dp_restart),
      .tr_ip_valid(tr_ip_valid),
      .tr_ip_value(tr_ip_value),
      .tr_ip_num  (tr_ip_num),
      .tr_sym_pre (tr_sym_pre),
      .tr_sym_fin (tr_sym_fin),
      .tr_sym_num (tr_sym_num),
      .cfg_mask   (cfg_mask),
      .bank_coef  (bank_coef),
      .ffe_valid  (ffe_valid),
      .ffe_y      (ffe_y),
      .ffe_num    (ffe_num),
      .ffe_sat_evt(ffe_sat_evt),
      .adapt_ffe_rd_num ('0),
      .ffe_adapt_rd_data()
  );

  bind pk_ffe pk_ffe_chk u_ffe_chk (
      .clk             (clk),
      .rst_n           (rst_n),
      .dp_restart      (dp_restart),
      .tr_ip_valid     (tr_ip_valid),
      .tr_ip_value     (tr_ip_value),
      .tr_ip_num       (tr_ip_num),
      .tr_sym_pre      (tr_sym_pre),
      .tr_sym_fin      (tr_sym_fin),
      .tr_sym_num      (tr_sym_num),
      .cfg_mask        (cfg_mask),
      .bank_coef       (bank_coef),
      .ffe_valid       (ffe_valid),
      .ffe_y           (ffe_y),
      .ffe_num         (ffe_num),
      .ffe_sat_evt     (ffe_sat_evt),
      .ffe_lane_act_s0 (ffe_lane_act_s0),
      .ffe_tap0_s0     (ffe_tap0_s0),
      .ffe_lane_num_s0 (ffe_lane_num_s0),
      .ffe_lane_act_s1 (ffe_lane_act_s1),
      .ffe_tap0_s1     (ffe_tap0_s1),
      .ffe_lane_v_s1   (ffe_lane_v_s1),
      .ffe_lane_c_s1   (ffe_lane_c_s1),
      .ffe_lane_act_s3 (ffe_lane_act_s3),
      .ffe_tap0_s3     (ffe_tap0_s3),
      .ffe_lane_prod_s3(ffe_lane_prod_s3)
  );

  // CALENDAR
  // Every input of every cycle and the expected output are planned before
  // the clock starts. Cycle c runs between rising edges c and c + 1.
  bit cal_ip_valid[MAX_CYC];
  logic [PK_SMP_W-1:0] cal_ip_value[MAX_CYC];
  logic [PK_NUM_W-1:0] cal_ip_num[MAX_CYC];
  bit cal_pre[MAX_CYC];
  bit cal_fin[MAX_CYC];
  logic [PK_NUM_W-1:0] cal_sym_num[MAX_CYC];
  bit cal_restart[MAX_CYC];
  int cal_bank[MAX_CYC];
  bit exp_valid[MAX_CYC];
  logic [PK_LOOP_W-1:0] exp_y[MAX_CYC];
  logic [PK_NUM_W-1:0] exp_num[MAX_CYC];
  bit exp_sat[MAX_CYC];

  logic [PK_FFE_TAPS*PK_FFE_CW-1:0] bank_tab[MAX_BANKS];
  logic [PK_FFE_TAPS-1:0] mask_tab[MAX_BANKS];
  int bank_count = 0;
  int end_cycle = 0;
  bit plan_done = 1'b0;

  // Segment scratch, indexed by symbol or interpolant number
  int seg_pre[MAX_SEG_SYMS];
  int seg_bank[MAX_SEG_SYMS];
  int seg_deadline[2*MAX_SEG_SYMS];
  int seg_arrive[2*MAX_SEG_SYMS];
  logic signed [PK_SMP_W-1:0] seg_value[2*MAX_SEG_SYMS];

  // Plan coverage
  int cov_sp16 = 0;
  int cov_sp48 = 0;
  int cov_early = 0;
  int cov_bypass = 0;
  int cov_abort = 0;
  int cov_abort_window = 0;  // restart inside a bank window
  int cov_abort_tap0 = 0;  // restart between a fin and its output
  int cov_wrap = 0;
  int cov_exp_sat = 0;
  int cov_exp_plain = 0;
  int cov_mask_zero = 0;
  int cov_both_fin = 0;  // both strobes, port carries the fin's number
  int cov_both_pre = 0;  // both strobes, port carries the pre's number

  // Results
  int passed;
  int failed;
  int seen_sat;
  int cyc;

  // REFERENCE MODEL
  // y = sat(sum over enabled taps of floor(v[n - j] * c_j / 2^9), 24), with
  // v zero before interpolant 0.
  function automatic void model_symbol(input int n, input logic [PK_FFE_TAPS*PK_FFE_CW-1:0] coef,
                                       input logic [PK_FFE_TAPS-1:0] mask,
                                       output logic [PK_LOOP_W-1:0] y, output bit sat);
    longint sum;
    longint v;
    longint c;
    sum = 0;
    for (int j = 0; j < PK_FFE_TAPS; j++) begin
      if (mask[j]) begin
        v = (n - j < 0) ? 0 : longint'(seg_value[n-j]);
        c = longint'(signed'(coef[j*PK_FFE_CW+:PK_FFE_CW]));
        sum += (v * c) >>> PK_FFE_PSH;
      end
    end
    if (sum > longint'(Y_MAX)) begin
      y   = Y_MAX;
      sat = 1'b1;
    end else if (sum < longint'(Y_MIN)) begin
      y   = Y_MIN;
      sat = 1'b1;
    end else begin
      y   = PK_LOOP_W'(sum);
      sat = 1'b0;
    end
  endfunction

  // RANDOM WORDS
  function automatic int rand_range(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic logic [PK_SMP_W-1:0] rand_value(input int mode);
    int m;
    m = mode;
    if (m == VM_MIXED) m = rand_range(VM_SMALL, VM_EXTREME);
    case (m)
      VM_SMALL: return PK_SMP_W'(rand_range(-2048, 2047));
      VM_FULL: return PK_SMP_W'($urandom);
      VM_EXTREME: return ($urandom % 2) != 0 ? 16'h7fff : 16'h8000;
      default: return 16'h8000;
    endcase
  endfunction

  function automatic logic [PK_FFE_CW-1:0] rand_coef(input int mode);
    case (mode)
      CM_SMALL: return PK_FFE_CW'(rand_range(-8192, 8191));
      CM_FULL: return PK_FFE_CW'($urandom);
      CM_EXTREME: return ($urandom % 2) != 0 ? 18'h1ffff : 18'h20000;
      CM_MAX_NEG: return 18'h20000;
      default: return 18'h1ffff;
    endcase
  endfunction

  function automatic logic [PK_FFE_TAPS-1:0] rand_mask(input int mode);
    if (mode == CM_MAX_NEG || mode == CM_MAX_POS) return '1;
    case ($urandom % 8)
      0: return '1;
      1: return 32'h0000_0001;
      2: return '0;
      3: return 32'h8000_0000;
      default: return $urandom;
    endcase
  endfunction

  function automatic int new_bank(input int coef_mode);
    int b;
    b = bank_count;
    if (b >= MAX_BANKS) $fatal(1, "bank table full");
    bank_count++;
    for (int j = 0; j < PK_FFE_TAPS; j++) begin
      bank_tab[b][j*PK_FFE_CW+:PK_FFE_CW] = rand_coef(coef_mode);
    end
    mask_tab[b] = rand_mask(coef_mode);
    if (mask_tab[b] == '0) cov_mask_zero++;
    return b;
  endfunction

  // SEGMENT PLANNER
  // A segment starts with interpolant 0 after reset or restart. It ends with
  // a restart, either after its last output or in mid-traffic, abort_offset
  // cycles after the pre of abort_sym.
  task automatic plan_segment(input int start, input int syms, input int timing, input int vmode,
                              input int cmode, input int abort_sym, input int abort_offset,
                              output int next_start);
    int ips;
    int spacing;
    bit prev16;
    int stop;
    int last_out;
    int rst_len;
    int n;
    logic [PK_LOOP_W-1:0] y;
    bit sat;

    if (syms > MAX_SEG_SYMS) $fatal(1, "segment too long");
    ips = 2 * syms;

    // Symbol schedule
    prev16 = 1'b0;
    seg_pre[0] = start + LEAD;
    for (int k = 1; k < syms; k++) begin
      int r;
      spacing = PK_SYM_PERIOD;
      r = rand_range(0, 99);
      if (timing == TM_RECOVER) begin
        if (r < 12 && !prev16) spacing = PK_T_PRE;
        else if (r >= 88) spacing = 3 * PK_T_PRE;
      end else if (timing == TM_SLIPPY) begin
        if (r < 45 && !prev16) spacing = PK_T_PRE;
        else if (r >= 60) spacing = 3 * PK_T_PRE;
      end
      if (spacing == PK_T_PRE) cov_sp16++;
      if (spacing == 3 * PK_T_PRE) cov_sp48++;
      prev16 = (spacing == PK_T_PRE);
      seg_pre[k] = seg_pre[k-1] + spacing;
    end

    // Interpolant deadlines and arrivals, one per cycle at most, in order
    for (int k = 0; k < syms; k++) begin
      seg_deadline[2*k]   = seg_pre[k];
      seg_deadline[2*k+1] = seg_pre[k] + PK_T_PRE;
    end
    for (int i = 0; i < ips; i++) begin
      if (timing == TM_MATCHED || ($urandom % 3) == 0) seg_arrive[i] = seg_deadline[i];
      else seg_arrive[i] = seg_deadline[i] - rand_range(1, MAX_EARLY);
    end
    for (int i = ips - 2; i >= 0; i--) begin
      if (seg_arrive[i] >= seg_arrive[i+1]) seg_arrive[i] = seg_arrive[i+1] - 1;
    end
    if (seg_arrive[0] < start) $fatal(1, "interpolant 0 planned before the segment");
    for (int i = 0; i < ips; i++) begin
      seg_value[i] = rand_value(vmode);
    end

    // Stop cycle
    last_out = seg_pre[syms-1] + PK_T_PRE + FIN_TO_OUT;
    if (abort_sym >= 0) begin
      stop = seg_pre[abort_sym] + abort_offset;
      cov_abort++;
      for (int k = 0; k < syms; k++) begin
        if (stop >= seg_pre[k] && stop < seg_pre[k] + PK_WIN_LEN) cov_abort_window++;
        if (stop > seg_pre[k] + PK_T_PRE && stop <= seg_pre[k] + PK_T_PRE + FIN_TO_OUT)
          cov_abort_tap0++;
      end
    end else begin
      stop = last_out + rand_range(1, 5);
    end
    if (stop + 8 >= MAX_CYC) $fatal(1, "plan exceeds the calendar");

    // Banks, each in force from the boundary of the window before
    for (int k = 0; k < syms; k++) begin
      int at;
      seg_bank[k] = new_bank(cmode);
      at = (k == 0) ? start : seg_pre[k-1] + PK_WIN_LEN;
      if (at < stop) cal_bank[at] = seg_bank[k];
    end

    // Interpolants and strobes before the stop
    for (int i = 0; i < ips; i++) begin
      if (seg_arrive[i] < stop) begin
        cal_ip_valid[seg_arrive[i]] = 1'b1;
        cal_ip_value[seg_arrive[i]] = seg_value[i];
        cal_ip_num[seg_arrive[i]]   = PK_NUM_W'(i);
        if (seg_arrive[i] != seg_deadline[i]) cov_early++;
        else if (timing != TM_MATCHED) cov_bypass++;
      end
    end
    if (ips > (1 << PK_NUM_W) && seg_arrive[(1<<PK_NUM_W)] < stop) cov_wrap++;

    for (int k = 0; k < syms; k++) begin
      int pre;
      int fin;
      int out;
      pre = seg_pre[k];
      fin = pre + PK_T_PRE;
      out = fin + FIN_TO_OUT;
      n   = 2 * k + 1;
      // The fin of the symbol before may share the pre cycle. The port then
      // carries either number, chosen at random.
      if (pre < stop) begin
        cal_pre[pre] = 1'b1;
        if (!cal_fin[pre]) begin
          cal_sym_num[pre] = PK_NUM_W'(n);
        end else if (($urandom % 2) != 0) begin
          cal_sym_num[pre] = PK_NUM_W'(n);
          cov_both_pre++;
        end else begin
          cov_both_fin++;
        end
      end
      if (fin < stop) begin
        cal_fin[fin] = 1'b1;
        cal_sym_num[fin] = PK_NUM_W'(n);
      end
      if (out < stop) begin
        model_symbol(n, bank_tab[seg_bank[k]], mask_tab[seg_bank[k]], y, sat);
        exp_valid[out] = 1'b1;
        exp_y[out] = y;
        exp_num[out] = PK_NUM_W'(n);
        exp_sat[out] = sat;
        if (sat) cov_exp_sat++;
        else cov_exp_plain++;
      end
    end

    rst_len = rand_range(1, 6);
    for (int c = stop; c < stop + rst_len; c++) begin
      cal_restart[c] = 1'b1;
    end
    next_start = stop + rst_len;
  endtask

  // PLAN
  initial begin
    int at;
    void'($urandom(SEED));
    for (int c = 0; c < MAX_CYC; c++) begin
      cal_bank[c] = -1;
    end

    at = RST_CYCLES + 2;
    plan_segment(at, 150, TM_MATCHED, VM_SMALL, CM_FULL, -1, 0, at);
    plan_segment(at, 160, TM_RECOVER, VM_MIXED, CM_FULL, 100, 9, at);
    plan_segment(at, 140, TM_SLIPPY, VM_FULL, CM_FULL, -1, 0, at);
    plan_segment(at, 40, TM_MATCHED, VM_EXTREME, CM_EXTREME, -1, 0, at);
    plan_segment(at, 40, TM_RECOVER, VM_MAX_NEG, CM_MAX_NEG, -1, 0, at);
    plan_segment(at, 40, TM_RECOVER, VM_MAX_NEG, CM_MAX_POS, -1, 0, at);
    for (int s = 0; s < 40; s++) begin
      int syms;
      syms = rand_range(20, 40);
      plan_segment(at, syms, (s % 2) != 0 ? TM_SLIPPY : TM_RECOVER, rand_range(VM_SMALL, VM_MIXED),
                   rand_range(CM_SMALL, CM_EXTREME), rand_range(1, syms - 2), rand_range(0, 24),
                   at);
    end
    plan_segment(at, 50, TM_MATCHED, VM_SMALL, CM_SMALL, 2, 3, at);
    plan_segment(at, 130, TM_RECOVER, VM_MIXED, CM_FULL, -1, 0, at);
    end_cycle = at + 8;
    plan_done = 1'b1;
  end

  // DRIVE AND CHECK
  initial begin
    passed = 0;
    failed = 0;
    seen_sat = 0;
    cyc = 0;
    forever begin
      @(posedge clk);
      drive_and_check();
    end
  end

  task automatic drive_and_check();
    int next;
    next = cyc + 1;

    // Inputs of the next cycle, noise on idle fields
    if (next < MAX_CYC) begin
      rst_n <= (next >= RST_CYCLES);
      dp_restart <= cal_restart[next];
      tr_ip_valid <= cal_ip_valid[next];
      tr_ip_value <= cal_ip_valid[next] ? cal_ip_value[next] : PK_SMP_W'($urandom);
      tr_ip_num <= cal_ip_valid[next] ? cal_ip_num[next] : PK_NUM_W'($urandom);
      tr_sym_pre <= cal_pre[next];
      tr_sym_fin <= cal_fin[next];
      tr_sym_num <= (cal_pre[next] || cal_fin[next]) ? cal_sym_num[next] : PK_NUM_W'($urandom);
      if (cal_bank[next] >= 0) begin
        bank_coef <= bank_tab[cal_bank[next]];
        cfg_mask  <= mask_tab[cal_bank[next]];
      end
    end

    // Outputs of this cycle
    if (plan_done && rst_n && cyc < MAX_CYC) begin
      if (ffe_valid !== exp_valid[cyc]) begin
        failed++;
        $display("cycle %0d: ffe_valid %b, expected %b", cyc, ffe_valid, exp_valid[cyc]);
      end else if (ffe_valid) begin
        if (ffe_y !== exp_y[cyc] || ffe_num !== exp_num[cyc] || ffe_sat_evt !== exp_sat[cyc]) begin
          failed++;
          $display("cycle %0d: y %h num %0d sat %b, expected y %h num %0d sat %b", cyc, ffe_y,
                   ffe_num, ffe_sat_evt, exp_y[cyc], exp_num[cyc], exp_sat[cyc]);
        end else begin
          passed++;
          if (ffe_sat_evt) seen_sat++;
        end
      end else if (ffe_sat_evt !== 1'b0) begin
        failed++;
        $display("cycle %0d: ffe_sat_evt without ffe_valid", cyc);
      end
    end

    if (plan_done && cyc == end_cycle) finish_run();
    if (cyc >= WDOG_CYC) begin
      failed++;
      $display("watchdog: no verdict after %0d cycles", cyc);
      finish_run();
    end
    cyc = next;
  endtask

  // VERDICT
  task automatic cover_item(input string name, input int count, input int least);
    if (count >= least) begin
      passed++;
    end else begin
      failed++;
      $display("coverage: %s reached %0d of %0d", name, count, least);
    end
  endtask

  task automatic finish_run();
    cover_item("16-cycle spacing", cov_sp16, 20);
    cover_item("48-cycle spacing", cov_sp48, 20);
    cover_item("early interpolant", cov_early, 100);
    cover_item("interpolant at its deadline", cov_bypass, 100);
    cover_item("restart in traffic", cov_abort, 30);
    cover_item("restart in a window", cov_abort_window, 5);
    cover_item("restart before a tap 0 output", cov_abort_tap0, 3);
    cover_item("number wrap", cov_wrap, 2);
    cover_item("saturated output", seen_sat, 50);
    cover_item("unsaturated output", cov_exp_plain, 200);
    cover_item("empty mask", cov_mask_zero, 10);
    cover_item("shared cycle, fin number", cov_both_fin, 10);
    cover_item("shared cycle, pre number", cov_both_pre, 10);
    if (u_dut.u_ffe_chk.chk_errors != 0) begin
      failed += u_dut.u_ffe_chk.chk_errors;
      $display("checker: %0d assertion failures", u_dut.u_ffe_chk.chk_errors);
    end
    $display("symbols %0d (saturated %0d), restarts in traffic %0d, cycles %0d",
             cov_exp_sat + cov_exp_plain, cov_exp_sat, cov_abort, cyc);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ffe failed");
    $finish;
  endtask

endmodule
