// Echo canceller: shift-and-add estimate from past transmit symbols and sign-error LMS.
module pk_ec (
    clk,
    rst_n,
    dp_restart,
    in_valid,
    in_sample,
    in_missing,
    tx_valid,
    tx_level,
    cfg_ec,
    cfg_ec_err,
    cfg_ec_err_gear,
    dec_strobe,
    dec_error,
    seq_state,
    ffe_coef,
    ffe_mask,
    tr_cur_valid,
    tr_cur_half,
    regs_ec_rd,
    regs_ec_wr,
    regs_ec_idx,
    regs_ec_wdata,
    ec_rdata,
    ec_wr_busy,
    ec_valid,
    ec_resid,
    ec_sat_evt
);

  `include "pk_defs.vh"
  `include "pk_regmap.vh"

  // WIDTHS
  localparam integer CFG_W = 32;
  localparam integer HIST_BITS = PK_EC_HIST * PK_LEV_W;
  localparam integer HIST_IDX_W = 7;
  localparam integer ROW_BITS = PK_EC_LANES * PK_EC_CW;
  localparam integer EST_ROW_BITS = PK_EC_LANES * PK_EC_VW;
  localparam integer V_LSB = PK_EC_CW - PK_EC_VW;  // v = floor(h / 2^8)
  localparam integer DIFF_W = PK_EC_EST_W + 2;  // 16 x - estimate + 1
  localparam integer RES_FULL_W = DIFF_W - 1;
  localparam integer UPD_W = PK_EC_CW + 1;
  localparam integer MOVE_W = PK_EC_DELTA_W + PK_LEV_W - 1;  // |t| * 2^(15 - s), at most 7 * 2^15
  localparam integer UNIT_SH = $clog2(PK_EC_GEAR_UNIT);
  localparam integer LEN_SUM_W = PK_EC_CFG_LEN_W + 1;
  localparam integer FHIST_BITS = PK_EC_FHIST * 2;
  localparam integer MAC_W = 5;
  localparam integer AFTER_SH = $clog2(PK_EC_ERR_AFTER_UNIT);

  // CONSTANTS
  localparam integer STEP_END = PK_EC_STEPS - 1;
  localparam [PK_EC_STEP_W-1:0] STEP_LAST = STEP_END[PK_EC_STEP_W-1:0];
  localparam [PK_EC_STEP_W-1:0] STEP_FIRST = 1;
  localparam [PK_EC_GEAR_CNT_W-1:0] GEAR_CNT_MAX = {PK_EC_GEAR_CNT_W{1'b1}};
  localparam [PK_EC_GEAR_CNT_W-1:0] GEAR_CNT_ONE = 1;
  localparam [PK_RES_W-1:0] RES_MAX = {1'b0, {(PK_RES_W - 1) {1'b1}}};
  localparam [PK_RES_W-1:0] RES_MIN = {1'b1, {(PK_RES_W - 1) {1'b0}}};
  localparam [PK_EC_CW-1:0] COEF_MAX = {1'b0, {(PK_EC_CW - 1) {1'b1}}};
  localparam [PK_EC_CW-1:0] COEF_MIN = {1'b1, {(PK_EC_CW - 1) {1'b0}}};
  localparam [PK_EC_DELTA_W-1:0] STEP_TOP = {1'b1, {(PK_EC_DELTA_W - 1) {1'b0}}};  // 2^15, shift 0
  localparam signed [DIFF_W-1:0] DIFF_ONE = 1;
  localparam [PK_LEV_W-2:0] MAG_ONE = 1;
  localparam [PK_LEV_W-1:0] LEV_PLUS = 1;
  localparam [PK_LEV_W-1:0] LEV_MINUS = {PK_LEV_W{1'b1}};
  localparam [PK_EC_SW_CNT_W-1:0] SW_CNT_ONE = 1;
  localparam [PK_EC_HALF_PTR_W-1:0] HALF_PTR_ONE = 1;
  localparam [HIST_IDX_W-1:0] FIDX_ONE = 1;
  localparam integer MAC_IDLE_I = PK_EC_FTAPS;
  localparam integer MAC_LAST_I = PK_EC_FTAPS - 1;
  localparam [MAC_W-1:0] MAC_IDLE = MAC_IDLE_I[MAC_W-1:0];
  localparam [MAC_W-1:0] MAC_LAST = MAC_LAST_I[MAC_W-1:0];
  localparam [MAC_W-1:0] MAC_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire dp_restart;
  input wire in_valid;
  input wire [PK_ADC_W-1:0] in_sample;
  input wire in_missing;
  input wire tx_valid;
  input wire [PK_LEV_W-1:0] tx_level;
  // Bits [3:2] of EC_CFG are reserved.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CFG_W-1:0] cfg_ec;
  input wire [CFG_W-1:0] cfg_ec_err;
  input wire [CFG_W-1:0] cfg_ec_err_gear;
  input wire [PK_FFE_TAPS*PK_FFE_CW-1:0] ffe_coef;  // only the upper bits are used
  /* verilator lint_on UNUSEDSIGNAL */
  input wire dec_strobe;
  input wire [PK_SOFT_W-1:0] dec_error;
  input wire [PK_SEQ_W-1:0] seq_state;
  input wire [PK_FFE_TAPS-1:0] ffe_mask;
  input wire tr_cur_valid;
  input wire tr_cur_half;
  input wire regs_ec_rd;
  input wire regs_ec_wr;
  input wire [PK_EC_IDX_W-1:0] regs_ec_idx;
  input wire [PK_EC_CW-1:0] regs_ec_wdata;
  output wire [PK_EC_CW-1:0] ec_rdata;
  output wire ec_wr_busy;
  output wire ec_valid;
  output wire [PK_RES_W-1:0] ec_resid;
  output wire ec_sat_evt;

  // SHIFT-AND-ADD PRODUCT OF A COEFFICIENT AND A LEVEL
  function [PK_EC_PROD_W-1:0] ec_prod;
    input [PK_EC_VW-1:0] coef;
    input [PK_LEV_W-1:0] level;
    reg [PK_LEV_W-2:0] mag;
    reg [PK_EC_PROD_W-1:0] term;
    reg [PK_EC_PROD_W-1:0] acc;
    begin
      mag = level[PK_LEV_W-1] ? (~level[PK_LEV_W-2:0] + MAG_ONE) : level[PK_LEV_W-2:0];
      term = {{(PK_EC_PROD_W - PK_EC_VW) {coef[PK_EC_VW-1]}}, coef};
      acc = (mag[0] ? term : {PK_EC_PROD_W{1'b0}}) +
          (mag[1] ? (term << 1) : {PK_EC_PROD_W{1'b0}}) +
          (mag[2] ? (term << 2) : {PK_EC_PROD_W{1'b0}});
      ec_prod = level[PK_LEV_W-1] ? (~acc + 1'b1) : acc;
    end
  endfunction

  // SHIFT-AND-ADD PRODUCT OF A COARSE FFE TAP AND A LEVEL
  function [PK_EC_FPROD_W-1:0] ec_fprod;
    input [PK_EC_Q_W-1:0] coef;
    input [PK_LEV_W-1:0] level;
    reg [PK_LEV_W-2:0] mag;
    reg [PK_EC_FPROD_W-1:0] term;
    reg [PK_EC_FPROD_W-1:0] acc;
    begin
      mag = level[PK_LEV_W-1] ? (~level[PK_LEV_W-2:0] + MAG_ONE) : level[PK_LEV_W-2:0];
      term = {{(PK_EC_FPROD_W - PK_EC_Q_W) {coef[PK_EC_Q_W-1]}}, coef};
      acc = (mag[0] ? term : {PK_EC_FPROD_W{1'b0}}) +
          (mag[1] ? (term << 1) : {PK_EC_FPROD_W{1'b0}}) +
          (mag[2] ? (term << 2) : {PK_EC_FPROD_W{1'b0}});
      ec_fprod = level[PK_LEV_W-1] ? (~acc + 1'b1) : acc;
    end
  endfunction

  // TAP MOVEMENT, LEVEL MAGNITUDE TIMES THE STEP
  // The step is a single power of two, so the three shifted terms never overlap and OR adds them.
  function [MOVE_W-1:0] ec_move;
    input [PK_LEV_W-1:0] level;
    input [PK_EC_DELTA_W-1:0] step;
    reg [PK_LEV_W-2:0] mag;
    reg [MOVE_W-1:0] term;
    begin
      mag = level[PK_LEV_W-1] ? (~level[PK_LEV_W-2:0] + MAG_ONE) : level[PK_LEV_W-2:0];
      term = {{(MOVE_W - PK_EC_DELTA_W) {1'b0}}, step};
      ec_move = (mag[0] ? term : {MOVE_W{1'b0}}) |
          (mag[1] ? (term << 1) : {MOVE_W{1'b0}}) |
          (mag[2] ? (term << 2) : {MOVE_W{1'b0}});
    end
  endfunction

  // TRANSMIT HISTORY, newest level at index 0
  reg [HIST_BITS-1:0] ec_hist_q;
  wire [PK_LEV_W-1:0] ec_hist_lev[0:PK_EC_HIST-1];
  reg [HIST_IDX_W-1:0] ec_lev_idx;
  reg [PK_EC_LANES*PK_LEV_W-1:0] ec_issue_lev;
  reg ec_tx_seen_q;  // a transmit symbol was taken since restart
  reg ec_tx_prev_q;  // a transmit symbol was taken in the previous cycle
  wire ec_tx_take;

  // ERROR SOURCE SWITCH
  wire ec_dec_take;
  wire [PK_SEQ_W-1:0] ec_sw_state;
  wire ec_sw_counts;
  wire [PK_EC_SW_CNT_W-1:0] ec_sw_cnt_next;
  wire [PK_EC_SW_CNT_W-1:0] ec_sw_limit;
  wire ec_sw_set;
  reg ec_sw_q;  // symbol-error source in force
  reg [PK_EC_SW_CNT_W-1:0] ec_sw_cnt_q;

  // CURSOR FRACTIONS AND DECISIONS
  reg [PK_EC_HALF_N-1:0] ec_half_q;
  reg [PK_EC_HALF_PTR_W-1:0] ec_half_wr_q;
  reg [PK_EC_HALF_PTR_W-1:0] ec_half_rd_q;
  wire ec_dec_half;
  reg ec_sym_new_q;  // decision on the grid point of the sample being taken
  reg ec_sym_new_pos_q;
  reg ec_sym_new_neg_q;
  reg ec_sym_new_half_q;
  reg ec_sym_hold_q;  // decision on the grid point of the previous sample
  reg ec_sym_hold_pos_q;
  reg ec_sym_hold_neg_q;
  reg ec_sym_hold_half_q;
  wire ec_sym_avail;
  wire ec_sym_pos;
  wire ec_sym_neg;
  wire ec_sym_fsel;
  wire ec_sym_fdel;
  wire ec_upd_take;

  // FILTERED TRANSMIT LEVELS
  reg [PK_FFE_TAPS*PK_EC_Q_W-1:0] ec_fq_q;  // coarse FFE taps of the symbol being filtered
  reg [PK_FFE_TAPS*PK_EC_Q_W-1:0] ec_fq_load;
  reg [MAC_W-1:0] ec_fmac_q;  // lag of the next product, MAC_IDLE when done
  reg [PK_EC_FILT_W-1:0] ec_facc_even_q;
  reg [PK_EC_FILT_W-1:0] ec_facc_odd_q;
  wire [PK_LEV_W-1:0] ec_fmac_lev;
  wire [PK_EC_Q_W-1:0] ec_fmac_q_even;
  wire [PK_EC_Q_W-1:0] ec_fmac_q_odd;
  wire [PK_EC_FPROD_W-1:0] ec_fprod_even;
  wire [PK_EC_FPROD_W-1:0] ec_fprod_odd;
  wire ec_fmac_run;
  reg [FHIST_BITS-1:0] ec_fhist_even_q;
  reg [FHIST_BITS-1:0] ec_fhist_odd_q;
  wire [FHIST_BITS-1:0] ec_fhist_sel;
  reg [HIST_IDX_W-1:0] ec_fidx;

  // SAMPLE INTAKE AND RESIDUAL
  wire ec_smp_take;
  reg ec_phase_q;  // phase of the next sample
  reg [PK_EC_EST_W-1:0] ec_est_even_q;  // estimate over past symbols, per phase
  reg [PK_EC_EST_W-1:0] ec_est_odd_q;
  reg [PK_EC_VW-1:0] ec_tap0_even_q;  // v of tap 0 as updated by the last sweep of the phase
  reg [PK_EC_VW-1:0] ec_tap0_odd_q;
  reg [PK_EC_PROD_W-1:0] ec_newest_q;  // tap 0 times the newest level
  wire [PK_EC_EST_W-1:0] ec_est_sel;
  // The lowest bit of the difference is dropped by the halving.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DIFF_W-1:0] ec_diff;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RES_FULL_W-1:0] ec_res_full;
  wire ec_res_range;
  wire ec_res_sat;
  wire [PK_RES_W-1:0] ec_res_value;
  reg ec_valid_q;
  reg [PK_RES_W-1:0] ec_resid_q;

  // GEAR AND UPDATE PARAMETERS
  reg [PK_EC_GEAR_CNT_W-1:0] ec_gear_cnt_q;
  wire [PK_EC_GEAR_CNT_W-1:0] ec_gear_lim0;
  wire [PK_EC_GEAR_CNT_W-1:0] ec_gear_lim1;
  wire [LEN_SUM_W-1:0] ec_len_sum;
  reg [PK_EC_CFG_SH_W-1:0] ec_gear_shift;
  wire [PK_EC_DELTA_W-1:0] ec_gear_step;
  wire ec_adapt;
  reg ec_upd_en_q;
  reg ec_upd_pos_q;
  reg ec_upd_neg_q;
  reg [PK_EC_DELTA_W-1:0] ec_upd_step_q;
  // The enable and freeze bits always come from EC_CFG.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CFG_W-1:0] ec_gear_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // SWEEP ISSUE
  reg ec_swp_act_q;
  reg [PK_EC_STEP_W-1:0] ec_swp_step_q;
  reg ec_swp_phase_q;
  reg ec_swp_off_q;  // history shifts since the sweep's newest symbol
  reg ec_swp_src_q;  // sweep updates from a symbol error
  reg ec_swp_fsel_q;  // filtered levels of the odd FFE taps
  reg ec_swp_fdel_q;  // filtered levels one symbol newer
  wire ec_issue_src;
  wire ec_issue_fsel;
  wire ec_issue_fdel;
  wire [HIST_IDX_W-1:0] ec_issue_fbase;
  reg [PK_EC_LANES*PK_LEV_W-1:0] ec_issue_reg;
  wire ec_issue;
  wire [PK_EC_STEP_W-1:0] ec_issue_step;
  wire ec_issue_phase;
  wire ec_issue_off;
  wire [HIST_IDX_W-1:0] ec_issue_base;
  wire [PK_EC_DELTA_W-1:0] ec_issue_gear_step;
  reg [PK_EC_LANES*MOVE_W-1:0] ec_issue_move;

  // UPDATE STAGE
  reg ec_s1_valid_q;
  reg [PK_EC_ROW_W-1:0] ec_s1_row_q;
  reg [PK_EC_LANES*PK_LEV_W-1:0] ec_s1_lev_q;
  reg [PK_EC_LANES*PK_LEV_W-1:0] ec_s1_reg_q;  // regressor of the update
  reg [PK_LEV_W-1:0] ec_prev_lev_q;  // last level of the row before
  reg [PK_EC_LANES*MOVE_W-1:0] ec_s1_move_q;
  wire [ROW_BITS-1:0] ec_s1_coef;
  wire [PK_EC_IDX_W-1:0] ec_s1_base;
  wire ec_s1_first;
  wire ec_s1_last;
  wire ec_s1_write;
  reg [ROW_BITS-1:0] ec_s1_new;
  reg [EST_ROW_BITS-1:0] ec_s1_est_coef;
  reg [PK_EC_LANES-1:0] ec_s1_sat;
  reg [PK_EC_LANES*PK_LEV_W-1:0] ec_s1_est_lev;
  reg ec_swp_sat_q;  // saturation of the sample being updated

  // ESTIMATE PIPELINE
  reg ec_s2_valid_q;
  reg ec_s2_first_q;
  reg ec_s2_phase_q;
  reg [EST_ROW_BITS-1:0] ec_s2_coef_q;
  reg [PK_EC_LANES*PK_LEV_W-1:0] ec_s2_lev_q;
  reg ec_s3_valid_q;
  reg ec_s3_first_q;
  reg ec_s3_phase_q;
  reg [PK_EC_LANES*PK_EC_PROD_W-1:0] ec_s3_prod_q;
  reg ec_s4_valid_q;
  reg ec_s4_first_q;
  reg ec_s4_phase_q;
  reg [PK_EC_SUM_W-1:0] ec_s4_sum_q;
  reg [PK_EC_SUM_W-1:0] ec_s3_sum;
  wire [PK_EC_EST_W-1:0] ec_s4_sum_ext;
  reg ec_sat_evt_q;

  // APB WINDOW
  reg ec_pend_q;
  reg [PK_EC_IDX_W-1:0] ec_pend_idx_q;
  reg [PK_EC_CW-1:0] ec_pend_data_q;
  reg ec_rd_pend_q;
  reg [PK_EC_CW-1:0] ec_rd_pend_data_q;
  wire ec_land;
  wire [PK_EC_CW-1:0] ec_store_word;

  integer lane;
  genvar entry;

  // TRANSMIT HISTORY
  assign ec_tx_take = tx_valid & ~dp_restart;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_hist_q    <= {HIST_BITS{1'b0}};
      ec_tx_seen_q <= 1'b0;
      ec_tx_prev_q <= 1'b0;
    end else if (dp_restart) begin
      ec_hist_q    <= {HIST_BITS{1'b0}};
      ec_tx_seen_q <= 1'b0;
      ec_tx_prev_q <= 1'b0;
    end else begin
      if (ec_tx_take) begin
        ec_hist_q <= {ec_hist_q[HIST_BITS-PK_LEV_W-1:0], tx_level};
      end
      ec_tx_seen_q <= ec_tx_seen_q | ec_tx_take;
      ec_tx_prev_q <= ec_tx_take;
    end
  end

  generate
    for (entry = 0; entry < PK_EC_HIST; entry = entry + 1) begin : g_hist
      assign ec_hist_lev[entry] = ec_hist_q[entry*PK_LEV_W+:PK_LEV_W];
    end
  endgenerate

  // ERROR SOURCE SWITCH
  assign ec_dec_take = dec_strobe & ~dp_restart;
  assign ec_sw_state = cfg_ec_err[PK_EC_ERR_STATE_LSB+:PK_EC_ERR_STATE_W];
  assign ec_sw_counts = ec_dec_take & ~ec_sw_q & (ec_sw_state != {PK_SEQ_W{1'b0}}) &
      (seq_state >= ec_sw_state) & (seq_state <= PK_SEQ_DATA);
  assign ec_sw_cnt_next = ec_sw_cnt_q + SW_CNT_ONE;
  assign ec_sw_limit = {cfg_ec_err[PK_EC_ERR_AFTER_LSB+:PK_EC_ERR_AFTER_W], {AFTER_SH{1'b0}}};
  assign ec_sw_set = ec_sw_counts & (ec_sw_cnt_next >= ec_sw_limit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_sw_q     <= 1'b0;
      ec_sw_cnt_q <= {PK_EC_SW_CNT_W{1'b0}};
    end else if (dp_restart) begin
      ec_sw_q     <= 1'b0;
      ec_sw_cnt_q <= {PK_EC_SW_CNT_W{1'b0}};
    end else begin
      if (ec_sw_counts) begin
        ec_sw_cnt_q <= ec_sw_cnt_next;
      end
      if (ec_sw_set) begin
        ec_sw_q <= 1'b1;
      end
    end
  end

  // CURSOR FRACTIONS
  // Timing recovery emits the cursor interpolant of every computed symbol in decision order.
  assign ec_dec_half = ec_half_q[ec_half_rd_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_half_q    <= {PK_EC_HALF_N{1'b0}};
      ec_half_wr_q <= {PK_EC_HALF_PTR_W{1'b0}};
      ec_half_rd_q <= {PK_EC_HALF_PTR_W{1'b0}};
    end else if (dp_restart) begin
      ec_half_q    <= {PK_EC_HALF_N{1'b0}};
      ec_half_wr_q <= {PK_EC_HALF_PTR_W{1'b0}};
      ec_half_rd_q <= {PK_EC_HALF_PTR_W{1'b0}};
    end else begin
      if (tr_cur_valid) begin
        ec_half_q[ec_half_wr_q] <= tr_cur_half;
        ec_half_wr_q <= ec_half_wr_q + HALF_PTR_ONE;
      end
      if (ec_dec_take) begin
        ec_half_rd_q <= ec_half_rd_q + HALF_PTR_ONE;
      end
    end
  end

  // DECISIONS FOR THE NEXT TWO SAMPLES
  // A decision falls on a sample grid point, one cycle before that sample is taken.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_sym_new_q       <= 1'b0;
      ec_sym_new_pos_q   <= 1'b0;
      ec_sym_new_neg_q   <= 1'b0;
      ec_sym_new_half_q  <= 1'b0;
      ec_sym_hold_q      <= 1'b0;
      ec_sym_hold_pos_q  <= 1'b0;
      ec_sym_hold_neg_q  <= 1'b0;
      ec_sym_hold_half_q <= 1'b0;
    end else if (dp_restart) begin
      ec_sym_new_q  <= 1'b0;
      ec_sym_hold_q <= 1'b0;
    end else begin
      ec_sym_new_q <= ec_dec_take;
      if (ec_dec_take) begin
        ec_sym_new_pos_q  <= ~dec_error[PK_SOFT_W-1] & (|dec_error);
        ec_sym_new_neg_q  <= dec_error[PK_SOFT_W-1];
        ec_sym_new_half_q <= ec_dec_half;
      end
      if (ec_smp_take) begin
        ec_sym_hold_q      <= ec_sym_new_q;
        ec_sym_hold_pos_q  <= ec_sym_new_pos_q;
        ec_sym_hold_neg_q  <= ec_sym_new_neg_q;
        ec_sym_hold_half_q <= ec_sym_new_half_q;
      end
    end
  end

  assign ec_sym_avail = ec_sym_new_q | ec_sym_hold_q;
  assign ec_sym_pos   = ec_sym_new_q ? ec_sym_new_pos_q : ec_sym_hold_pos_q;
  assign ec_sym_neg   = ec_sym_new_q ? ec_sym_new_neg_q : ec_sym_hold_neg_q;
  assign ec_sym_fsel  = ec_sym_new_q ? ~ec_sym_new_half_q : ec_sym_hold_half_q;
  assign ec_sym_fdel  = ec_sym_new_q & ec_sym_new_half_q;

  // FILTERED TRANSMIT LEVELS
  // A symbol entering takes a copy of the coarse taps, and one product of each tap parity is
  // accumulated per cycle. The sum is done 16 cycles later, well before the next symbol pushes
  // its sign into the history.
  always @(*) begin
    for (lane = 0; lane < PK_FFE_TAPS; lane = lane + 1) begin
      ec_fq_load[lane*PK_EC_Q_W+:PK_EC_Q_W] = ffe_mask[lane] ?
          ffe_coef[lane*PK_FFE_CW+PK_EC_Q_LSB+:PK_EC_Q_W] : {PK_EC_Q_W{1'b0}};
    end
  end

  assign ec_fmac_run = ec_fmac_q != MAC_IDLE;
  assign ec_fmac_lev = ec_hist_lev[{{(HIST_IDX_W - MAC_W + 1) {1'b0}}, ec_fmac_q[MAC_W-2:0]}];
  assign ec_fmac_q_even = ec_fq_q[{ec_fmac_q[MAC_W-2:0], 1'b0}*PK_EC_Q_W+:PK_EC_Q_W];
  assign ec_fmac_q_odd = ec_fq_q[{ec_fmac_q[MAC_W-2:0], 1'b1}*PK_EC_Q_W+:PK_EC_Q_W];
  assign ec_fprod_even = ec_fprod(ec_fmac_q_even, ec_fmac_lev);
  assign ec_fprod_odd = ec_fprod(ec_fmac_q_odd, ec_fmac_lev);

  always @(posedge clk) begin
    if (ec_tx_take) begin
      ec_fq_q <= ec_fq_load;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_fmac_q       <= MAC_IDLE;
      ec_facc_even_q  <= {PK_EC_FILT_W{1'b0}};
      ec_facc_odd_q   <= {PK_EC_FILT_W{1'b0}};
      ec_fhist_even_q <= {FHIST_BITS{1'b0}};
      ec_fhist_odd_q  <= {FHIST_BITS{1'b0}};
    end else if (dp_restart) begin
      ec_fmac_q       <= MAC_IDLE;
      ec_facc_even_q  <= {PK_EC_FILT_W{1'b0}};
      ec_facc_odd_q   <= {PK_EC_FILT_W{1'b0}};
      ec_fhist_even_q <= {FHIST_BITS{1'b0}};
      ec_fhist_odd_q  <= {FHIST_BITS{1'b0}};
    end else if (ec_tx_take) begin
      ec_fmac_q       <= {MAC_W{1'b0}};
      ec_facc_even_q  <= {PK_EC_FILT_W{1'b0}};
      ec_facc_odd_q   <= {PK_EC_FILT_W{1'b0}};
      ec_fhist_even_q <= {ec_fhist_even_q[FHIST_BITS-3:0], |ec_facc_even_q,
                          ec_facc_even_q[PK_EC_FILT_W-1]};
      ec_fhist_odd_q  <= {ec_fhist_odd_q[FHIST_BITS-3:0], |ec_facc_odd_q,
                          ec_facc_odd_q[PK_EC_FILT_W-1]};
    end else if (ec_fmac_run) begin
      ec_fmac_q <= (ec_fmac_q == MAC_LAST) ? MAC_IDLE : ec_fmac_q + MAC_ONE;
      ec_facc_even_q <= ec_facc_even_q +
          {{(PK_EC_FILT_W - PK_EC_FPROD_W) {ec_fprod_even[PK_EC_FPROD_W-1]}}, ec_fprod_even};
      ec_facc_odd_q <= ec_facc_odd_q +
          {{(PK_EC_FILT_W - PK_EC_FPROD_W) {ec_fprod_odd[PK_EC_FPROD_W-1]}}, ec_fprod_odd};
    end
  end

  // NEWEST TERM
  // Formed every cycle, so it is ready for a strobe in any cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_newest_q <= {PK_EC_PROD_W{1'b0}};
    end else if (dp_restart) begin
      ec_newest_q <= {PK_EC_PROD_W{1'b0}};
    end else begin
      ec_newest_q <= ec_prod(ec_phase_q ? ec_tap0_odd_q : ec_tap0_even_q, ec_hist_q[PK_LEV_W-1:0]);
    end
  end

  // ECHO SUBTRACTION
  assign ec_smp_take = in_valid & ~dp_restart;
  assign ec_est_sel = ec_phase_q ? ec_est_odd_q : ec_est_even_q;

  assign ec_diff = $signed(
      {{(DIFF_W - PK_ADC_W - 4) {in_sample[PK_ADC_W-1]}}, in_sample, 4'b0000}
  ) - $signed(
      {{(DIFF_W - PK_EC_EST_W) {ec_est_sel[PK_EC_EST_W-1]}}, ec_est_sel}
  ) - $signed(
      {{(DIFF_W - PK_EC_PROD_W) {ec_newest_q[PK_EC_PROD_W-1]}}, ec_newest_q}
  ) + DIFF_ONE;

  assign ec_res_full = ec_diff[DIFF_W-1:1];
  assign ec_res_range = (&ec_res_full[RES_FULL_W-1:PK_RES_W-1]) |
      ~(|ec_res_full[RES_FULL_W-1:PK_RES_W-1]);
  assign ec_res_sat = ~in_missing & ~ec_res_range;
  assign ec_res_value = in_missing ? {PK_RES_W{1'b0}} :
      ec_res_range ? ec_res_full[PK_RES_W-1:0] :
      ec_res_full[RES_FULL_W-1] ? RES_MIN : RES_MAX;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_valid_q <= 1'b0;
      ec_resid_q <= {PK_RES_W{1'b0}};
    end else begin
      ec_valid_q <= ec_smp_take;
      if (ec_smp_take) begin
        ec_resid_q <= ec_res_value;
      end
    end
  end

  // GEAR
  // EC_ERR_GEAR has the gear fields of EC_CFG.
  assign ec_gear_cfg = ec_sw_q ? cfg_ec_err_gear : cfg_ec;
  assign ec_len_sum = {1'b0, ec_gear_cfg[PK_EC_CFG_LEN0_LSB+:PK_EC_CFG_LEN_W]} +
      {1'b0, ec_gear_cfg[PK_EC_CFG_LEN1_LSB+:PK_EC_CFG_LEN_W]};
  assign ec_gear_lim0 = {1'b0, ec_gear_cfg[PK_EC_CFG_LEN0_LSB+:PK_EC_CFG_LEN_W], {UNIT_SH{1'b0}}};
  assign ec_gear_lim1 = {ec_len_sum, {UNIT_SH{1'b0}}};

  always @(*) begin
    if (ec_gear_cnt_q < ec_gear_lim0) begin
      ec_gear_shift = ec_gear_cfg[PK_EC_CFG_SH0_LSB+:PK_EC_CFG_SH_W];
    end else if (ec_gear_cnt_q < ec_gear_lim1) begin
      ec_gear_shift = ec_gear_cfg[PK_EC_CFG_SH1_LSB+:PK_EC_CFG_SH_W];
    end else begin
      ec_gear_shift = ec_gear_cfg[PK_EC_CFG_SH2_LSB+:PK_EC_CFG_SH_W];
    end
  end

  assign ec_gear_step = STEP_TOP >> ec_gear_shift;
  assign ec_adapt = cfg_ec[PK_EC_CFG_ADAPT_EN] & ~cfg_ec[PK_EC_CFG_FREEZE] & ~in_missing;
  assign ec_upd_take = ec_adapt & (~ec_sw_q | ec_sym_avail);

  // SAMPLE STATE AND UPDATE PARAMETERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_phase_q    <= 1'b0;
      ec_gear_cnt_q <= {PK_EC_GEAR_CNT_W{1'b0}};
      ec_upd_en_q   <= 1'b0;
      ec_upd_pos_q  <= 1'b0;
      ec_upd_neg_q  <= 1'b0;
      ec_upd_step_q <= {PK_EC_DELTA_W{1'b0}};
    end else if (dp_restart) begin
      ec_phase_q    <= 1'b0;
      ec_gear_cnt_q <= {PK_EC_GEAR_CNT_W{1'b0}};
      ec_upd_en_q   <= 1'b0;
    end else begin
      if (ec_smp_take) begin
        ec_phase_q    <= ~ec_phase_q;
        ec_upd_en_q   <= ec_upd_take;
        ec_upd_pos_q  <= ec_sw_q ? ec_sym_pos : ~ec_res_value[PK_RES_W-1] & (|ec_res_value);
        ec_upd_neg_q  <= ec_sw_q ? ec_sym_neg : ec_res_value[PK_RES_W-1];
        ec_upd_step_q <= ec_gear_step;
        if (!cfg_ec[PK_EC_CFG_ADAPT_EN]) begin
          ec_gear_cnt_q <= {PK_EC_GEAR_CNT_W{1'b0}};
        end else if (ec_upd_take && ec_gear_cnt_q != GEAR_CNT_MAX) begin
          ec_gear_cnt_q <= ec_gear_cnt_q + GEAR_CNT_ONE;
        end
      end

      // The symbol-error gears start from zero, and a sample is never taken in a decision cycle
      if (ec_sw_set) begin
        ec_gear_cnt_q <= {PK_EC_GEAR_CNT_W{1'b0}};
      end
    end
  end

  // SWEEP ISSUE
  // Each sample starts a sweep of the 16 rows of its phase, one row a cycle.
  assign ec_issue = ec_smp_take | (ec_swp_act_q & ~dp_restart);
  assign ec_issue_step = ec_smp_take ? {PK_EC_STEP_W{1'b0}} : ec_swp_step_q;
  assign ec_issue_phase = ec_smp_take ? ec_phase_q : ec_swp_phase_q;
  assign ec_issue_off = ec_smp_take ? ec_tx_prev_q : ec_swp_off_q;
  assign ec_issue_base = {1'b0, ec_issue_step, 2'b00} + {2'b00, ec_issue_step, 1'b0} +
      {{(HIST_IDX_W - 1) {1'b0}}, ec_issue_off};
  assign ec_issue_gear_step = ec_smp_take ? ec_gear_step : ec_upd_step_q;
  assign ec_issue_src = ec_smp_take ? ec_sw_q : ec_swp_src_q;
  assign ec_issue_fsel = ec_smp_take ? ec_sym_fsel : ec_swp_fsel_q;
  assign ec_issue_fdel = ec_smp_take ? ec_sym_fdel : ec_swp_fdel_q;

  // Filtered level j of the update sits one entry deeper than level j, or level with it when
  // the decision takes the levels one symbol newer.
  assign ec_issue_fbase = ec_issue_base + (ec_issue_fdel ? {HIST_IDX_W{1'b0}} : FIDX_ONE);
  assign ec_fhist_sel = ec_issue_fsel ? ec_fhist_odd_q : ec_fhist_even_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_swp_act_q   <= 1'b0;
      ec_swp_step_q  <= {PK_EC_STEP_W{1'b0}};
      ec_swp_phase_q <= 1'b0;
      ec_swp_off_q   <= 1'b0;
      ec_swp_src_q   <= 1'b0;
      ec_swp_fsel_q  <= 1'b0;
      ec_swp_fdel_q  <= 1'b0;
    end else if (dp_restart) begin
      ec_swp_act_q  <= 1'b0;
      ec_swp_step_q <= {PK_EC_STEP_W{1'b0}};
      ec_swp_off_q  <= 1'b0;
    end else if (ec_smp_take) begin
      ec_swp_act_q   <= 1'b1;
      ec_swp_step_q  <= STEP_FIRST;
      ec_swp_phase_q <= ec_phase_q;
      ec_swp_off_q   <= ec_tx_prev_q | ec_tx_take;
      ec_swp_src_q   <= ec_sw_q;
      ec_swp_fsel_q  <= ec_sym_fsel;
      ec_swp_fdel_q  <= ec_sym_fdel;
    end else if (ec_swp_act_q) begin
      ec_swp_act_q  <= ec_swp_step_q != STEP_LAST;
      ec_swp_step_q <= ec_swp_step_q + STEP_FIRST;
      ec_swp_off_q  <= ec_swp_off_q | ec_tx_take;
    end
  end

  // The tap movement is registered with the levels, so the update stage keeps a single add.
  always @(*) begin
    for (lane = 0; lane < PK_EC_LANES; lane = lane + 1) begin : issue_lane
      reg [1:0] fsign;
      reg [PK_LEV_W-1:0] regressor;
      ec_lev_idx = ec_issue_base + lane[HIST_IDX_W-1:0];
      ec_fidx = ec_issue_fbase + lane[HIST_IDX_W-1:0];
      fsign = ec_fhist_sel[2*ec_fidx+:2];
      regressor = !ec_issue_src ? ec_hist_lev[ec_lev_idx] :
          !fsign[1] ? {PK_LEV_W{1'b0}} : fsign[0] ? LEV_MINUS : LEV_PLUS;
      ec_issue_lev[lane*PK_LEV_W+:PK_LEV_W] = ec_hist_lev[ec_lev_idx];
      ec_issue_reg[lane*PK_LEV_W+:PK_LEV_W] = regressor;
      ec_issue_move[lane*MOVE_W+:MOVE_W] = ec_move(regressor, ec_issue_gear_step);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_s1_valid_q <= 1'b0;
      ec_s1_row_q   <= {PK_EC_ROW_W{1'b0}};
      ec_s1_lev_q   <= {(PK_EC_LANES * PK_LEV_W) {1'b0}};
      ec_s1_reg_q   <= {(PK_EC_LANES * PK_LEV_W) {1'b0}};
      ec_s1_move_q  <= {(PK_EC_LANES * MOVE_W) {1'b0}};
      ec_prev_lev_q <= {PK_LEV_W{1'b0}};
    end else begin
      ec_s1_valid_q <= ec_issue;
      ec_prev_lev_q <= ec_s1_lev_q[(PK_EC_LANES-1)*PK_LEV_W+:PK_LEV_W];
      if (ec_issue) begin
        ec_s1_row_q <= {ec_issue_phase, ec_issue_step};
        ec_s1_lev_q  <= ec_issue_lev;
        ec_s1_reg_q  <= ec_issue_reg;
        ec_s1_move_q <= ec_issue_move;
      end
    end
  end

  // UPDATE STAGE
  // Read, update and write back one row in one cycle, so no update is in flight across an edge.
  assign ec_s1_first = ec_s1_row_q[PK_EC_STEP_W-1:0] == {PK_EC_STEP_W{1'b0}};
  assign ec_s1_last  = ec_s1_row_q[PK_EC_STEP_W-1:0] == STEP_LAST;
  assign ec_s1_write = ec_s1_valid_q & ~dp_restart;
  assign ec_s1_base  = {1'b0, ec_s1_row_q, 2'b00} + {2'b00, ec_s1_row_q, 1'b0};

  always @(*) begin
    for (lane = 0; lane < PK_EC_LANES; lane = lane + 1) begin : update_lane
      reg [PK_EC_CW-1:0] coef;
      reg [PK_LEV_W-1:0] level;
      reg level_pos;
      reg level_neg;
      reg step_up;
      reg step_down;
      reg [UPD_W-1:0] delta;
      reg [UPD_W-1:0] sum;
      reg lane_sat;
      reg [PK_EC_CW-1:0] value;

      coef = ec_s1_coef[lane*PK_EC_CW+:PK_EC_CW];
      level = ec_s1_reg_q[lane*PK_LEV_W+:PK_LEV_W];
      level_neg = level[PK_LEV_W-1];
      level_pos = ~level[PK_LEV_W-1] & (|level);
      step_up = ec_upd_en_q & ((ec_upd_pos_q & level_pos) | (ec_upd_neg_q & level_neg));
      step_down = ec_upd_en_q & ((ec_upd_pos_q & level_neg) | (ec_upd_neg_q & level_pos));
      // Step down as complement plus carry, one add per lane
      delta = {{(UPD_W - MOVE_W) {1'b0}}, ec_s1_move_q[lane*MOVE_W+:MOVE_W]};
      delta = step_up ? delta : step_down ? ~delta : {UPD_W{1'b0}};
      sum = {coef[PK_EC_CW-1], coef} + delta + {{(UPD_W - 1) {1'b0}}, step_down};
      lane_sat = sum[UPD_W-1] != sum[UPD_W-2];
      value = lane_sat ? (sum[UPD_W-1] ? COEF_MIN : COEF_MAX) : sum[PK_EC_CW-1:0];

      // A write landing at this edge replaces the update of its tap
      if (ec_land && (ec_pend_idx_q == ec_s1_base + lane[PK_EC_IDX_W-1:0])) begin
        value = ec_pend_data_q;
      end

      ec_s1_new[lane*PK_EC_CW+:PK_EC_CW] = value;
      ec_s1_est_coef[lane*PK_EC_VW+:PK_EC_VW] = value[PK_EC_CW-1:V_LSB];
      ec_s1_sat[lane] = lane_sat;

      // The estimate pairs tap j with the level one place newer than its update level
      if (lane == 0) begin
        ec_s1_est_lev[PK_LEV_W-1:0] = ec_s1_first ? {PK_LEV_W{1'b0}} : ec_prev_lev_q;
      end else begin
        ec_s1_est_lev[lane*PK_LEV_W+:PK_LEV_W] = ec_s1_lev_q[(lane-1)*PK_LEV_W+:PK_LEV_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_swp_sat_q   <= 1'b0;
      ec_sat_evt_q   <= 1'b0;
      ec_tap0_even_q <= {PK_EC_VW{1'b0}};
      ec_tap0_odd_q  <= {PK_EC_VW{1'b0}};
    end else begin
      // A sample cut short by restart counts one cycle after the first restart cycle
      ec_sat_evt_q <= ec_s1_valid_q &
          (dp_restart ? ec_swp_sat_q : (ec_s1_last & (ec_swp_sat_q | (|ec_s1_sat))));
      if (ec_smp_take) begin
        ec_swp_sat_q <= ec_res_sat;
      end else if (ec_s1_write) begin
        ec_swp_sat_q <= ec_swp_sat_q | (|ec_s1_sat);
      end
      if (dp_restart) begin
        ec_tap0_even_q <= {PK_EC_VW{1'b0}};
        ec_tap0_odd_q  <= {PK_EC_VW{1'b0}};
      end else if (ec_s1_valid_q && ec_s1_first) begin
        if (ec_s1_row_q[PK_EC_ROW_W-1]) begin
          ec_tap0_odd_q <= ec_s1_est_coef[PK_EC_VW-1:0];
        end else begin
          ec_tap0_even_q <= ec_s1_est_coef[PK_EC_VW-1:0];
        end
      end
    end
  end

  // ESTIMATE PIPELINE: PRODUCTS, SUM OF SIX, ACCUMULATE
  always @(*) begin
    ec_s3_sum = {PK_EC_SUM_W{1'b0}};
    for (lane = 0; lane < PK_EC_LANES; lane = lane + 1) begin
      ec_s3_sum = ec_s3_sum + {{(PK_EC_SUM_W - PK_EC_PROD_W) {ec_s3_prod_q[(lane+1)*PK_EC_PROD_W-1]}},
                               ec_s3_prod_q[lane*PK_EC_PROD_W+:PK_EC_PROD_W]};
    end
  end

  assign ec_s4_sum_ext = {{(PK_EC_EST_W - PK_EC_SUM_W) {ec_s4_sum_q[PK_EC_SUM_W-1]}}, ec_s4_sum_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_s2_valid_q <= 1'b0;
      ec_s2_first_q <= 1'b0;
      ec_s2_phase_q <= 1'b0;
      ec_s3_valid_q <= 1'b0;
      ec_s3_first_q <= 1'b0;
      ec_s3_phase_q <= 1'b0;
      ec_s4_valid_q <= 1'b0;
      ec_s4_first_q <= 1'b0;
      ec_s4_phase_q <= 1'b0;
    end else if (dp_restart) begin
      ec_s2_valid_q <= 1'b0;
      ec_s3_valid_q <= 1'b0;
      ec_s4_valid_q <= 1'b0;
    end else begin
      ec_s2_valid_q <= ec_s1_valid_q;
      ec_s2_first_q <= ec_s1_first;
      ec_s2_phase_q <= ec_s1_row_q[PK_EC_ROW_W-1];
      ec_s3_valid_q <= ec_s2_valid_q;
      ec_s3_first_q <= ec_s2_first_q;
      ec_s3_phase_q <= ec_s2_phase_q;
      ec_s4_valid_q <= ec_s3_valid_q;
      ec_s4_first_q <= ec_s3_first_q;
      ec_s4_phase_q <= ec_s3_phase_q;
    end
  end

  always @(posedge clk) begin
    if (ec_s1_valid_q) begin
      ec_s2_coef_q <= ec_s1_est_coef;
      ec_s2_lev_q  <= ec_s1_est_lev;
    end
    if (ec_s2_valid_q) begin
      for (lane = 0; lane < PK_EC_LANES; lane = lane + 1) begin
        ec_s3_prod_q[lane*PK_EC_PROD_W+:PK_EC_PROD_W] <=
            ec_prod(ec_s2_coef_q[lane*PK_EC_VW+:PK_EC_VW], ec_s2_lev_q[lane*PK_LEV_W+:PK_LEV_W]);
      end
    end
    if (ec_s3_valid_q) begin
      ec_s4_sum_q <= ec_s3_sum;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_est_even_q <= {PK_EC_EST_W{1'b0}};
      ec_est_odd_q  <= {PK_EC_EST_W{1'b0}};
    end else if (dp_restart) begin
      ec_est_even_q <= {PK_EC_EST_W{1'b0}};
      ec_est_odd_q  <= {PK_EC_EST_W{1'b0}};
    end else if (ec_s4_valid_q) begin
      if (ec_s4_phase_q) begin
        ec_est_odd_q <= (ec_s4_first_q ? {PK_EC_EST_W{1'b0}} : ec_est_odd_q) + ec_s4_sum_ext;
      end else begin
        ec_est_even_q <= (ec_s4_first_q ? {PK_EC_EST_W{1'b0}} : ec_est_even_q) + ec_s4_sum_ext;
      end
    end
  end

  // APB WINDOW
  // One write is held until the next transmit boundary, or the next cycle without a transmit grid.
  assign ec_land = ec_pend_q & (tx_valid | dp_restart | ~ec_tx_seen_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ec_pend_q         <= 1'b0;
      ec_pend_idx_q     <= {PK_EC_IDX_W{1'b0}};
      ec_pend_data_q    <= {PK_EC_CW{1'b0}};
      ec_rd_pend_q      <= 1'b0;
      ec_rd_pend_data_q <= {PK_EC_CW{1'b0}};
    end else begin
      if (ec_land) begin
        ec_pend_q <= 1'b0;
      end else if (regs_ec_wr) begin
        ec_pend_q      <= 1'b1;
        ec_pend_idx_q  <= regs_ec_idx;
        ec_pend_data_q <= regs_ec_wdata;
      end
      if (regs_ec_rd) begin
        ec_rd_pend_q      <= ec_pend_q & (ec_pend_idx_q == regs_ec_idx);
        ec_rd_pend_data_q <= ec_pend_data_q;
      end
    end
  end

  // COEFFICIENT STORE
  pk_ec_store u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .row_rd_en   (ec_issue),
      .row_rd_row  ({ec_issue_phase, ec_issue_step}),
      .row_rd_data (ec_s1_coef),
      .row_wr_en   (ec_s1_write),
      .row_wr_row  (ec_s1_row_q),
      .row_wr_data (ec_s1_new),
      .word_rd_en  (regs_ec_rd),
      .word_rd_idx (regs_ec_idx),
      .word_rd_data(ec_store_word),
      .word_wr_en  (ec_land),
      .word_wr_idx (ec_pend_idx_q),
      .word_wr_data(ec_pend_data_q)
  );

  // OUTPUTS
  assign ec_rdata   = ec_rd_pend_q ? ec_rd_pend_data_q : ec_store_word;
  assign ec_wr_busy = ec_pend_q;
  assign ec_valid   = ec_valid_q;
  assign ec_resid   = ec_resid_q;
  assign ec_sat_evt = ec_sat_evt_q;

endmodule
