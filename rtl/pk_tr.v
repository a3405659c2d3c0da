// Timing recovery: interpolant numbering, form rule and the symbol schedule around the loop and Farrow.
module pk_tr (
    clk,
    rst_n,
    dp_restart,
    cfg_cursor,
    cfg_tr,
    cfg_tr_gear,
    cfg_tr_anchor,
    seq_state,
    seq_mse,
    lc_valid,
    lc_sample,
    dec_strobe,
    dfe_z_loop,
    dfe_fb_level,
    tr_ip_valid,
    tr_ip_value,
    tr_ip_num,
    tr_sym_pre,
    tr_sym_fin,
    tr_sym_num,
    tr_status,
    tr_slip_evt,
    tr_sat_evt,
    tr_cur_valid,
    tr_cur_half
);

  `include "pk_defs.vh"
  `include "pk_regmap.vh"

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire dp_restart;
  input wire [PK_CURSOR_W-1:0] cfg_cursor;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PK_REG_W-1:0] cfg_tr;  // reserved bits unused
  input wire [PK_REG_W-1:0] cfg_tr_gear;
  input wire [PK_REG_W-1:0] cfg_tr_anchor;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PK_SEQ_W-1:0] seq_state;
  input wire [PK_MSE_W-1:0] seq_mse;  // MSE estimator, for the loop hold
  input wire lc_valid;
  input wire [PK_SMP_W-1:0] lc_sample;
  input wire dec_strobe;
  input wire [PK_LOOP_W-1:0] dfe_z_loop;
  input wire [PK_LEV_W-1:0] dfe_fb_level;
  output wire tr_ip_valid;
  output wire [PK_SMP_W-1:0] tr_ip_value;
  output wire [PK_NUM_W-1:0] tr_ip_num;
  output reg tr_sym_pre;
  output reg tr_sym_fin;
  output reg [PK_NUM_W-1:0] tr_sym_num;
  output wire [PK_REG_W-1:0] tr_status;
  output wire tr_slip_evt;
  output wire tr_sat_evt;
  output wire tr_cur_valid;  // cursor interpolant emitted, for the echo canceller
  output wire tr_cur_half;  // its fraction is at least half a sample

  localparam integer TR_CNT_W = 6;  // interpolants since restart, saturating above the cursor range
  localparam [TR_CNT_W-1:0] TR_CNT_MAX = {TR_CNT_W{1'b1}};
  localparam [PK_TR_RND_W-1:0] TR_CYC_SYM = 3;  // symbol strobes leave in cycle 4 of a round
  localparam [PK_TR_ADV_W-1:0] TR_ADV_ONE = 1;
  localparam [PK_TR_ADV_W-1:0] TR_ADV_ZERO = 0;
  localparam [PK_NUM_W-1:0] TR_SYM_STEP = 2;
  localparam integer TR_REF_AW = 5;  // cursor interpolants waiting for their decision
  localparam integer TR_REF_DEPTH = 1 << TR_REF_AW;

  // ROUND TIMING
  // A round is the 16 cycles from one conditioned sample to the next, cycle 0 being lc_valid.
  reg [PK_TR_RND_W-1:0] tr_rnd_cnt_q;
  wire tr_rnd_start;

  assign tr_rnd_start = lc_valid & ~dp_restart;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_rnd_cnt_q <= {PK_TR_RND_W{1'b0}};
    end else if (dp_restart) begin
      tr_rnd_cnt_q <= {PK_TR_RND_W{1'b0}};
    end else if (tr_rnd_start) begin
      tr_rnd_cnt_q <= {{(PK_TR_RND_W - 1) {1'b0}}, 1'b1};
    end else if (tr_rnd_cnt_q != {PK_TR_RND_W{1'b0}}) begin
      tr_rnd_cnt_q <= tr_rnd_cnt_q + 1'b1;
    end
  end

  // LOOP AND NCO
  wire [PK_SMP_W-1:0] tr_ref_head;
  wire loop_emit;
  wire [PK_TR_MU_W-1:0] loop_emit_mu;
  wire [PK_TR_ADV_W-1:0] loop_adv;
  wire [PK_TR_AGE_W-1:0] loop_emit_age;
  wire loop_emit_up;
  wire [PK_TR_INT_W-1:0] loop_integ;
  wire loop_sat_evt;

  pk_tr_loop u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .dp_restart      (dp_restart),
      .tr_rnd_start    (tr_rnd_start),
      .dec_strobe      (dec_strobe),
      .dfe_z_loop      (dfe_z_loop),
      .dfe_fb_level    (dfe_fb_level),
      .ref_value       (tr_ref_head),
      .seq_state       (seq_state),
      .cfg_kp          (cfg_tr[PK_TR_KP_LSB+:PK_TR_SHIFT_W]),
      .cfg_ki          (cfg_tr[PK_TR_KI_LSB+:PK_TR_SHIFT_W]),
      .cfg_en          (cfg_tr[PK_TR_EN]),
      .cfg_mu0         (cfg_tr[PK_TR_MU0_LSB+:PK_TR_MU0_W]),
      .cfg_gear_kp     (cfg_tr_gear[PK_TR_GEAR_KP_LSB+:PK_TR_SHIFT_W]),
      .cfg_gear_ki     (cfg_tr_gear[PK_TR_GEAR_KI_LSB+:PK_TR_SHIFT_W]),
      .cfg_gear_en     (cfg_tr_gear[PK_TR_GEAR_EN]),
      .cfg_gear_len    (cfg_tr_gear[PK_TR_GEAR_LEN_LSB+:PK_TR_GEAR_LEN_W]),
      .cfg_anchor_shift(cfg_tr_anchor[PK_TR_ANCHOR_SHIFT_LSB+:PK_TR_SHIFT_W]),
      .cfg_anchor_en   (cfg_tr_anchor[PK_TR_ANCHOR_EN]),
      .cfg_hold        (cfg_tr_anchor[PK_TR_ANCHOR_HOLD_LSB+:PK_TR_SHIFT_W]),
      .cfg_gate        (cfg_tr_anchor[PK_TR_ANCHOR_GATE_LSB+:PK_TR_ANCHOR_GATE_W]),
      .seq_mse         (seq_mse),
      .loop_emit       (loop_emit),
      .loop_emit_mu    (loop_emit_mu),
      .loop_adv        (loop_adv),
      .loop_emit_age   (loop_emit_age),
      .loop_emit_up    (loop_emit_up),
      .loop_integ      (loop_integ),
      .loop_sat_evt    (loop_sat_evt)
  );

  // NUMBERING
  reg [PK_NUM_W-1:0] tr_num_q;  // number of the next interpolant
  reg [TR_CNT_W-1:0] tr_count_q;  // interpolants since restart
  wire tr_emit_slip;
  wire tr_emit_cursor;

  assign tr_emit_slip   = loop_adv != TR_ADV_ONE;
  assign tr_emit_cursor = loop_emit & (tr_num_q[0] ^ cfg_cursor[0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_num_q   <= {PK_NUM_W{1'b0}};
      tr_count_q <= {TR_CNT_W{1'b0}};
    end else if (dp_restart) begin
      tr_num_q   <= {PK_NUM_W{1'b0}};
      tr_count_q <= {TR_CNT_W{1'b0}};
    end else if (loop_emit) begin
      tr_num_q <= tr_num_q + 1'b1;
      if (tr_count_q != TR_CNT_MAX) begin
        tr_count_q <= tr_count_q + 1'b1;
      end
    end
  end

  // FORM RULE
  // Decided one cycle after the interpolant is placed, when the advance of the next one is known.
  reg tr_em_tap1_q;  // tap 1 of its symbol
  reg tr_em_own_q;  // belongs to a computed symbol
  reg [PK_TR_AGE_W-1:0] tr_em_age_q;
  reg tr_em_up_q;
  wire [PK_TR_AGE_W-1:0] tr_em_reach;  // K - t
  wire tr_onesided;

  assign tr_em_reach = {1'b0, cfg_cursor} - {{(PK_TR_AGE_W - 1) {1'b0}}, tr_em_tap1_q};
  assign tr_onesided = (cfg_cursor == 5'd0 && tr_em_tap1_q) ? (loop_adv == TR_ADV_ZERO) :
      (tr_em_own_q & tr_em_up_q & (tr_em_age_q < tr_em_reach));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_em_tap1_q <= 1'b0;
      tr_em_own_q  <= 1'b0;
      tr_em_age_q  <= {PK_TR_AGE_W{1'b0}};
      tr_em_up_q   <= 1'b0;
    end else if (loop_emit) begin
      tr_em_tap1_q <= ~tr_num_q[0];
      tr_em_own_q  <= {2'b00, tr_count_q | {{(TR_CNT_W - 1) {1'b0}}, 1'b1}} >= {3'b000, cfg_cursor};
      tr_em_age_q  <= loop_emit_age;
      tr_em_up_q   <= loop_emit_up;
    end
  end

  // INTERPOLATOR
  wire far_valid;
  wire [PK_SMP_W-1:0] far_value;
  wire [PK_NUM_W-1:0] far_num;
  wire far_slip;
  wire far_sat;

  pk_tr_farrow u_farrow (
      .clk         (clk),
      .rst_n       (rst_n),
      .dp_restart  (dp_restart),
      .tr_rnd_start(tr_rnd_start),
      .tr_rnd_cnt  (tr_rnd_cnt_q),
      .lc_sample   (lc_sample),
      .job_valid   (loop_emit),
      .job_mu      (loop_emit_mu),
      .job_num     (tr_num_q),
      .job_slip    (tr_emit_slip),
      .job_onesided(tr_onesided),
      .far_valid   (far_valid),
      .far_value   (far_value),
      .far_num     (far_num),
      .far_slip    (far_slip),
      .far_sat     (far_sat)
  );

  // CURSOR INTERPOLANTS
  // Interpolant n_k - K of every computed symbol waits here for the decision of that symbol,
  // which comes 16 K + 12 cycles or more later, so up to K / 2 + 2 of them are in flight.
  reg [PK_SMP_W-1:0] tr_ref_mem_q[0:TR_REF_DEPTH-1];
  reg [TR_REF_AW-1:0] tr_ref_wr_q;
  reg [TR_REF_AW-1:0] tr_ref_rd_q;
  wire tr_ref_push;

  assign tr_ref_push = far_valid & (far_num[0] ^ cfg_cursor[0]);
  assign tr_ref_head = tr_ref_mem_q[tr_ref_rd_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_ref_wr_q <= {TR_REF_AW{1'b0}};
      tr_ref_rd_q <= {TR_REF_AW{1'b0}};
    end else if (dp_restart) begin
      tr_ref_wr_q <= {TR_REF_AW{1'b0}};
      tr_ref_rd_q <= {TR_REF_AW{1'b0}};
    end else begin
      if (tr_ref_push) begin
        tr_ref_wr_q <= tr_ref_wr_q + 1'b1;
      end
      if (dec_strobe) begin
        tr_ref_rd_q <= tr_ref_rd_q + 1'b1;
      end
    end
  end

  // Data only, read after it is written
  always @(posedge clk) begin
    if (tr_ref_push) begin
      tr_ref_mem_q[tr_ref_wr_q] <= far_value;
    end
  end

  // SYMBOL SCHEDULE
  // A cursor placed in round r opens its symbol's window in cycle 4 of round r + K + 1, and the
  // symbol finishes one round later. tr_sched_q[i] marks a pre strobe i rounds ahead.
  reg [PK_TR_SCHED-1:0] tr_sched_q;
  reg tr_fin_due_q;
  reg [PK_NUM_W-1:0] tr_pre_num_q;
  reg [PK_NUM_W-1:0] tr_fin_num_q;
  wire [PK_TR_SCHED-1:0] tr_sched_add;
  wire [PK_TR_SCHED-1:0] tr_sched_base;
  wire tr_sym_cyc;
  wire tr_pre;
  wire tr_fin;

  assign tr_sched_add = {{(PK_TR_SCHED - 1) {1'b0}}, tr_emit_cursor} << ({1'b0, cfg_cursor} + 1'b1);
  assign tr_sched_base = tr_rnd_start ? {1'b0, tr_sched_q[PK_TR_SCHED-1:1]} : tr_sched_q;
  assign tr_sym_cyc = tr_rnd_cnt_q == TR_CYC_SYM;
  assign tr_pre = tr_sym_cyc & tr_sched_q[0];
  assign tr_fin = tr_sym_cyc & tr_fin_due_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_sched_q   <= {PK_TR_SCHED{1'b0}};
      tr_fin_due_q <= 1'b0;
      tr_pre_num_q <= {PK_NUM_W{1'b0}};
      tr_fin_num_q <= {PK_NUM_W{1'b0}};
      tr_sym_pre   <= 1'b0;
      tr_sym_fin   <= 1'b0;
      tr_sym_num   <= {PK_NUM_W{1'b0}};
    end else if (dp_restart) begin
      tr_sched_q   <= {PK_TR_SCHED{1'b0}};
      tr_fin_due_q <= 1'b0;
      tr_pre_num_q <= {3'b000, cfg_cursor[4:1], 1'b1};
      tr_sym_pre   <= 1'b0;
      tr_sym_fin   <= 1'b0;
    end else begin
      tr_sched_q <= tr_sched_base | tr_sched_add;
      tr_sym_pre <= tr_pre;
      tr_sym_fin <= tr_fin;
      if (tr_sym_cyc) begin
        tr_fin_due_q <= tr_sched_q[0];
      end
      if (tr_pre) begin
        tr_pre_num_q <= tr_pre_num_q + TR_SYM_STEP;
        tr_fin_num_q <= tr_pre_num_q;
        tr_sym_num   <= tr_pre_num_q;
      end else if (tr_fin) begin
        tr_sym_num <= tr_fin_num_q;
      end
    end
  end

  // EVENTS AND STATUS
  // A loop saturation waits while interpolants saturate, so both are counted.
  reg tr_loop_sat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_loop_sat_q <= 1'b0;
    end else if (dp_restart) begin
      tr_loop_sat_q <= 1'b0;
    end else begin
      tr_loop_sat_q <= loop_sat_evt | (tr_loop_sat_q & far_sat);
    end
  end

  assign tr_ip_valid = far_valid;
  assign tr_ip_value = far_value;
  assign tr_ip_num   = far_num;
  assign tr_slip_evt = far_slip;
  assign tr_cur_valid = tr_emit_cursor;
  assign tr_cur_half = loop_emit_mu[PK_TR_MU_W-1];
  assign tr_sat_evt  = far_sat | tr_loop_sat_q;
  assign tr_status   = {{(32 - PK_TR_INT_W) {loop_integ[PK_TR_INT_W-1]}}, loop_integ};

endmodule
