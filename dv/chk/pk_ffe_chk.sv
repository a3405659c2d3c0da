// Slot, window, arithmetic and output assertions of the feedforward equalizer.
module pk_ffe_chk (
    clk,
    rst_n,
    dp_restart,
    tr_ip_valid,
    tr_ip_value,
    tr_ip_num,
    tr_sym_pre,
    tr_sym_fin,
    tr_sym_num,
    cfg_mask,
    bank_coef,
    ffe_valid,
    ffe_y,
    ffe_num,
    ffe_sat_evt,
    ffe_lane_act_s0,
    ffe_tap0_s0,
    ffe_lane_num_s0,
    ffe_lane_act_s1,
    ffe_tap0_s1,
    ffe_lane_v_s1,
    ffe_lane_c_s1,
    ffe_lane_act_s3,
    ffe_tap0_s3,
    ffe_lane_prod_s3
);

  `include "pk_defs.vh"

  // rst_n both resets the shadow state and disables the properties.
  /* verilator lint_off SYNCASYNCNET */

  localparam int LANES = 4;
  localparam int PROD_W = PK_SMP_W + PK_FFE_CW - PK_FFE_PSH;
  localparam int NUM_VALUES = 1 << PK_NUM_W;
  localparam int FIN_TO_OUT = 4;
  localparam logic [PK_NUM_W-1:0] SYM_STEP = 2;
  localparam logic [PK_LOOP_W-1:0] Y_MAX = {1'b0, {(PK_LOOP_W - 1) {1'b1}}};
  localparam logic [PK_LOOP_W-1:0] Y_MIN = {1'b1, {(PK_LOOP_W - 1) {1'b0}}};

  // PORTS
  input logic clk;
  input logic rst_n;
  input logic dp_restart;
  input logic tr_ip_valid;
  input logic [PK_SMP_W-1:0] tr_ip_value;
  input logic [PK_NUM_W-1:0] tr_ip_num;
  input logic tr_sym_pre;
  input logic tr_sym_fin;
  input logic [PK_NUM_W-1:0] tr_sym_num;
  input logic [PK_FFE_TAPS-1:0] cfg_mask;
  input logic [PK_FFE_TAPS*PK_FFE_CW-1:0] bank_coef;
  input logic ffe_valid;
  input logic [PK_LOOP_W-1:0] ffe_y;
  input logic [PK_NUM_W-1:0] ffe_num;
  input logic ffe_sat_evt;
  input logic [LANES-1:0] ffe_lane_act_s0;
  input logic ffe_tap0_s0;
  input logic [LANES*PK_NUM_W-1:0] ffe_lane_num_s0;
  input logic [LANES-1:0] ffe_lane_act_s1;
  input logic ffe_tap0_s1;
  input logic [LANES*PK_SMP_W-1:0] ffe_lane_v_s1;
  input logic [LANES*PK_FFE_CW-1:0] ffe_lane_c_s1;
  input logic [LANES-1:0] ffe_lane_act_s3;
  input logic ffe_tap0_s3;
  input logic [LANES*PROD_W-1:0] ffe_lane_prod_s3;

  // Failures are counted as well as reported, so that the testbench can fold
  // them into its verdict.
  integer chk_errors = 0;

  // STROBE HISTORY
  // Bit i is a strobe i cycles ago with no restart since, so restart ends
  // every obligation that a strobe opened.
  logic [PK_T_PRE:1] chk_pre_hist;
  logic [FIN_TO_OUT:1] chk_fin_hist;
  logic [PK_NUM_W-1:0] chk_fin_num[FIN_TO_OUT+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_pre_hist <= '0;
      chk_fin_hist <= '0;
    end else if (dp_restart) begin
      chk_pre_hist <= '0;
      chk_fin_hist <= '0;
    end else begin
      chk_pre_hist <= {chk_pre_hist[PK_T_PRE-1:1], tr_sym_pre};
      chk_fin_hist <= {chk_fin_hist[FIN_TO_OUT-1:1], tr_sym_fin};
    end
  end

  // SYMBOL NUMBERS
  // With both strobes in one cycle the port may carry either number. The
  // pre then belongs to the symbol after the fin, two interpolants on.
  logic [PK_NUM_W-1:0] chk_sym_num;  // number of the latest pre
  logic [PK_NUM_W-1:0] chk_pre_num_now;

  assign chk_pre_num_now = tr_sym_fin ? chk_sym_num + SYM_STEP : tr_sym_num;
  assign chk_fin_num[0]  = chk_sym_num;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_sym_num <= '0;
    end else if (tr_sym_pre && !dp_restart) begin
      chk_sym_num <= chk_pre_num_now;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 1; i <= FIN_TO_OUT; i++) begin
      chk_fin_num[i] <= chk_fin_num[i-1];
    end
  end

  // WINDOW SNAPSHOT
  logic [PK_FFE_TAPS*PK_FFE_CW-1:0] chk_win_coef;
  logic [PK_FFE_TAPS-1:0] chk_win_mask;
  logic [PK_FFE_CW-1:0] chk_tap0_coef;

  always_ff @(posedge clk) begin
    if (tr_sym_pre) begin
      chk_win_coef <= bank_coef;
      chk_win_mask <= cfg_mask;
    end
    if (tr_sym_fin) begin
      chk_tap0_coef <= chk_win_mask[0] ? chk_win_coef[PK_FFE_CW-1:0] : '0;
    end
  end

  // INTERPOLANT SHADOW
  logic [PK_SMP_W-1:0] chk_ip_mem[NUM_VALUES];
  logic [NUM_VALUES-1:0] chk_ip_seen;
  logic [PK_NUM_W-1:0] chk_ip_next;
  logic chk_ip_any;
  logic [PK_NUM_W-1:0] chk_ip_newest;
  logic chk_ip_any_now;
  logic chk_pre_ready;
  logic chk_fin_ready;

  always_ff @(posedge clk) begin
    if (tr_ip_valid) begin
      chk_ip_mem[tr_ip_num] <= tr_ip_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_ip_seen <= '0;
      chk_ip_next <= '0;
      chk_ip_any  <= 1'b0;
    end else if (dp_restart) begin
      chk_ip_seen <= '0;
      chk_ip_next <= '0;
      chk_ip_any  <= 1'b0;
    end else if (tr_ip_valid) begin
      chk_ip_seen[tr_ip_num] <= 1'b1;
      chk_ip_next <= tr_ip_num + 1'b1;
      chk_ip_any <= 1'b1;
    end
  end

  assign chk_ip_newest  = tr_ip_valid ? tr_ip_num : chk_ip_next - 1'b1;
  assign chk_ip_any_now = tr_ip_valid || chk_ip_any;

  function automatic logic ip_arrived(logic [PK_NUM_W-1:0] num);
    logic [PK_NUM_W-1:0] age;
    age = chk_ip_newest - num;
    return chk_ip_any_now && !age[PK_NUM_W-1];
  endfunction

  assign chk_pre_ready = ip_arrived(chk_pre_num_now - 1'b1);
  assign chk_fin_ready = ip_arrived(chk_sym_num);

  // Operands and products each lane should see, from the numbers it used
  logic [PK_SMP_W-1:0] chk_exp_v_s0[LANES];
  logic [PK_SMP_W-1:0] chk_exp_v_s1[LANES];
  logic [PK_SMP_W-1:0] chk_v_s2[LANES];
  logic [PK_SMP_W-1:0] chk_v_s3[LANES];
  logic [PK_FFE_CW-1:0] chk_c_s2[LANES];
  logic [PK_FFE_CW-1:0] chk_c_s3[LANES];
  logic [PROD_W-1:0] chk_prod_s3[LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_shadow
    logic [PK_NUM_W-1:0] num;
    logic signed [63:0] full;

    assign num = ffe_lane_num_s0[l*PK_NUM_W+:PK_NUM_W];
    assign chk_exp_v_s0[l] = (tr_ip_valid && tr_ip_num == num) ? tr_ip_value :
        (chk_ip_seen[num] ? chk_ip_mem[num] : '0);
    assign full = 64'(signed'(chk_v_s3[l])) * 64'(signed'(chk_c_s3[l]));
    assign chk_prod_s3[l] = PROD_W'(full >>> PK_FFE_PSH);

    always_ff @(posedge clk) begin
      chk_exp_v_s1[l] <= chk_exp_v_s0[l];
      chk_v_s2[l] <= ffe_lane_v_s1[l*PK_SMP_W+:PK_SMP_W];
      chk_v_s3[l] <= chk_v_s2[l];
      chk_c_s2[l] <= ffe_lane_c_s1[l*PK_FFE_CW+:PK_FFE_CW];
      chk_c_s3[l] <= chk_c_s2[l];
    end
  end

  // ENVIRONMENT
  a_fin_after_pre :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_sym_fin && !dp_restart |-> chk_pre_hist[PK_T_PRE])
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ffe_chk: fin without a pre %0d cycles before", PK_T_PRE);
  end

  a_pre_then_fin :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_pre_hist[PK_T_PRE] && !dp_restart |-> tr_sym_fin)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ffe_chk: no fin %0d cycles after pre", PK_T_PRE);
  end

  a_fin_num :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_sym_fin && !dp_restart |->
      tr_sym_num == chk_sym_num || (tr_sym_pre && tr_sym_num == chk_sym_num + SYM_STEP))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ffe_chk: fin number %0d, its pre had %0d", tr_sym_num, chk_sym_num);
  end

  a_sym_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_sym_pre && !dp_restart |-> chk_pre_hist[PK_T_PRE-1:1] == '0)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ffe_chk: symbols closer than %0d cycles", PK_T_PRE);
  end

  a_bank_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_pre_hist[PK_WIN_LEN-1:1] != '0 |-> bank_coef == chk_win_coef && cfg_mask == chk_win_mask)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ffe_chk: bank or mask changed inside the window");
  end

  a_ip_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_ip_valid && !dp_restart |-> tr_ip_num == chk_ip_next)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ffe_chk: interpolant %0d out of sequence, %0d expected", tr_ip_num, chk_ip_next);
  end

  a_ip_ready_pre :
  assert property (@(posedge clk) disable iff (!rst_n) tr_sym_pre && !dp_restart |-> chk_pre_ready)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ffe_chk: interpolant %0d missing at pre", chk_pre_num_now - 1'b1);
  end

  a_ip_ready_fin :
  assert property (@(posedge clk) disable iff (!rst_n) tr_sym_fin && !dp_restart |-> chk_fin_ready)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ffe_chk: interpolant %0d missing at fin", chk_sym_num);
  end

  // SLOTS
  // Tap j of the symbol is read in window cycle j / 4 on lane j % 4, and its
  // coefficient reaches the multiplier one cycle later.
  for (genvar w = 0; w < PK_WIN_LEN; w++) begin : g_win
    for (genvar l = 0; l < LANES; l++) begin : g_slot
      localparam int TAP = w * LANES + l;
      localparam logic [PK_NUM_W-1:0] TAP_NUM = PK_NUM_W'(TAP);

      if (TAP != 0) begin : g_tap
        logic [ PK_NUM_W-1:0] num;
        logic [PK_FFE_CW-1:0] coef;
        logic [PK_FFE_CW-1:0] win_coef;

        assign num = ffe_lane_num_s0[l*PK_NUM_W+:PK_NUM_W];
        assign coef = ffe_lane_c_s1[l*PK_FFE_CW+:PK_FFE_CW];
        assign win_coef = chk_win_mask[TAP] ? chk_win_coef[TAP*PK_FFE_CW+:PK_FFE_CW] : '0;

        if (w == 0) begin : g_first
          a_slot_num :
          assert property (@(posedge clk) disable iff (!rst_n)
              tr_sym_pre && !dp_restart |->
              ffe_lane_act_s0[l] && num == chk_pre_num_now - TAP_NUM)
          else begin
            chk_errors = chk_errors + 1;
            $error("pk_ffe_chk: tap %0d read interpolant %0d", TAP, num);
          end
        end else begin : g_later
          a_slot_num :
          assert property (@(posedge clk) disable iff (!rst_n)
              chk_pre_hist[w] |-> ffe_lane_act_s0[l] && num == chk_sym_num - TAP_NUM)
          else begin
            chk_errors = chk_errors + 1;
            $error("pk_ffe_chk: tap %0d read interpolant %0d", TAP, num);
          end
        end

        a_slot_coef :
        assert property (@(posedge clk) disable iff (!rst_n) chk_pre_hist[w+1] |-> coef == win_coef)
        else begin
          chk_errors = chk_errors + 1;
          $error("pk_ffe_chk: tap %0d coefficient differs from the window", TAP);
        end
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_lane_in_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        ffe_lane_act_s0[l] |-> tr_sym_pre || chk_pre_hist[PK_WIN_LEN-1:1] != '0)
    else begin
      chk_errors = chk_errors + 1;
      $error("pk_ffe_chk: lane %0d busy outside a window", l);
    end

    a_operand :
    assert property (@(posedge clk) disable iff (!rst_n)
        ffe_lane_act_s1[l] || (l == 0 && ffe_tap0_s1) |->
        ffe_lane_v_s1[l*PK_SMP_W+:PK_SMP_W] == chk_exp_v_s1[l])
    else begin
      chk_errors = chk_errors + 1;
      $error("pk_ffe_chk: lane %0d operand differs from the interpolant", l);
    end

    a_product :
    assert property (@(posedge clk) disable iff (!rst_n)
        ffe_lane_act_s3[l] || (l == 0 && ffe_tap0_s3) |->
        ffe_lane_prod_s3[l*PROD_W+:PROD_W] == chk_prod_s3[l])
    else begin
      chk_errors = chk_errors + 1;
      $error("pk_ffe_chk: lane %0d product is not floor(v * c / 2^%0d)", l, PK_FFE_PSH);
    end
  end

  // TAP 0
  a_tap0_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_sym_fin && !dp_restart |-> ffe_tap0_s0 && ffe_lane_num_s0[PK_NUM_W-1:0] == chk_sym_num)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ffe_chk: tap 0 not issued at the fin of %0d", chk_sym_num);
  end

  a_lane0_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(ffe_tap0_s0 && ffe_lane_act_s0[0]))
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ffe_chk: lane 0 claimed by tap 0 and a window slot");
  end

  a_tap0_coef :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_fin_hist[1] |-> ffe_lane_c_s1[PK_FFE_CW-1:0] == chk_tap0_coef)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ffe_chk: tap 0 coefficient differs from the window");
  end

  // OUTPUT
  a_valid_after_fin :
  assert property (@(posedge clk) disable iff (!rst_n)
      ffe_valid |-> chk_fin_hist[FIN_TO_OUT] && ffe_num == chk_fin_num[FIN_TO_OUT])
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ffe_chk: ffe_valid without a fin %0d cycles before", FIN_TO_OUT);
  end

  a_fin_then_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_fin_hist[FIN_TO_OUT] && !dp_restart |-> ffe_valid)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ffe_chk: no ffe_valid %0d cycles after fin", FIN_TO_OUT);
  end

  a_sat_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ffe_sat_evt |-> ffe_valid)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ffe_chk: ffe_sat_evt without ffe_valid");
  end

  a_sat_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      ffe_sat_evt |-> ffe_y == Y_MAX || ffe_y == Y_MIN)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ffe_chk: ffe_sat_evt with an unclamped value");
  end

  a_restart_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) dp_restart |-> !ffe_valid)
  else begin
    chk_errors = chk_errors + 1;
    $error("pk_ffe_chk: ffe_valid during restart");
  end

endmodule
