// Coefficient bank manager and stability monitor.
module pk_mon #(
    parameter integer BIQUAD_ENABLE = 1,
    parameter integer WORD_W = 24,  // bank word and pole width, reduced only in the proofs
    parameter integer POLE_F = 22  // pole fraction bits, also the rmax width
) (
    clk,
    rst_n,
    dp_restart,
    tr_sym_pre,
    regs_shadow,
    regs_commit_req,
    regs_capture_req,
    regs_rollback_req,
    regs_rmax_wr,
    regs_rmax,
    regs_ffe_mask,
    regs_dfe_mask,
    regs_tail_cfg,
    cfg_snap_en,
    cfg_thr_snap,
    cfg_snap_count,
    cfg_mse_shift,
    cfg_reject_mode,
    seq_state,
    seq_mse,
    seq_mse_valid,
    seq_lock,
    seq_rollback_req,
    dfe_tail_rb_req,
    adapt_wr_en,
    adapt_wr_idx,
    adapt_wr_data,
    adapt_prop,
    mon_bank_a,
    mon_ffe_mask,
    mon_dfe_mask,
    mon_tail_cfg,
    mon_rmax,
    mon_commit_pend,
    mon_capture_pend,
    mon_rollback_pend,
    mon_rmax_pend,
    mon_commit_done,
    mon_commit_refused,
    mon_capture_done,
    mon_rollback_done,
    mon_rmax_done,
    mon_snap_valid,
    mon_good_mse,
    mon_capture_take,
    mon_capture_bank,
    mon_bnd,
    mon_rb_land,
    mon_prop_take,
    mon_a_reload,
    evt_project,
    evt_reject
);

  `include "pk_defs.vh"
  `include "pk_regmap.vh"

  localparam integer WR_LANES = PK_ADAPT_LANES;
  localparam integer BANK_W = PK_BANK_WORDS * WORD_W;
  localparam integer RMAX_W = POLE_F;
  localparam integer INV_W = WORD_W;
  localparam [RMAX_W-1:0] RMAX_TOP = PK_RMAX_MAX[PK_RMAX_W-1:PK_RMAX_W-RMAX_W];  // reset rmax

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire dp_restart;
  input wire tr_sym_pre;
  input wire [BANK_W-1:0] regs_shadow;
  input wire regs_commit_req;
  input wire regs_capture_req;
  input wire regs_rollback_req;
  input wire regs_rmax_wr;
  input wire [RMAX_W-1:0] regs_rmax;
  input wire [PK_FFE_TAPS-1:0] regs_ffe_mask;
  input wire [PK_DFE_TAPS-1:0] regs_dfe_mask;
  input wire [PK_REG_W-1:0] regs_tail_cfg;
  input wire cfg_snap_en;
  input wire [PK_MSE_W-1:0] cfg_thr_snap;
  input wire [PK_SNAP_COUNT_W-1:0] cfg_snap_count;
  input wire [PK_MSE_SHIFT_W-1:0] cfg_mse_shift;
  input wire cfg_reject_mode;
  input wire [PK_SEQ_W-1:0] seq_state;
  input wire [PK_MSE_W-1:0] seq_mse;
  input wire seq_mse_valid;
  input wire seq_lock;
  input wire seq_rollback_req;
  input wire dfe_tail_rb_req;
  input wire [WR_LANES-1:0] adapt_wr_en;
  input wire [WR_LANES*PK_BANK_AW-1:0] adapt_wr_idx;
  input wire [WR_LANES*WORD_W-1:0] adapt_wr_data;
  input wire adapt_prop;
  output wire [BANK_W-1:0] mon_bank_a;
  output reg [PK_FFE_TAPS-1:0] mon_ffe_mask;
  output reg [PK_DFE_TAPS-1:0] mon_dfe_mask;
  output reg [PK_REG_W-1:0] mon_tail_cfg;
  output reg [RMAX_W-1:0] mon_rmax;
  output wire mon_commit_pend;
  output wire mon_capture_pend;
  output wire mon_rollback_pend;
  output wire mon_rmax_pend;
  output reg mon_commit_done;
  output reg mon_commit_refused;
  output reg mon_capture_done;
  output reg mon_rollback_done;
  output reg mon_rmax_done;
  output reg mon_snap_valid;
  output reg [PK_MSE_W-1:0] mon_good_mse;
  output wire mon_capture_take;
  output wire [BANK_W-1:0] mon_capture_bank;
  output wire mon_bnd;
  output wire mon_rb_land;
  output wire mon_prop_take;
  output wire mon_a_reload;
  output reg evt_project;
  output reg evt_reject;

  localparam integer RSQ_W = 2 * RMAX_W;
  localparam integer RMAX_HALF_W = RMAX_W / 2;
  localparam integer SNAP_W = 18;  // decision count up to 4 * 2^15
  localparam integer AGE_W = 4;
  localparam integer POLES_W = PK_POLES * WORD_W;
  localparam integer POLE_LSB = PK_BK_P1 * WORD_W;
  localparam integer BK_GB = PK_BK_GAIN + 2;

  // Window counter, 0 outside a window
  localparam integer WIN_W = $clog2(PK_WIN_LEN);
  localparam integer WIN_END = PK_WIN_LEN - 1;
  localparam [WIN_W-1:0] WIN_IDLE = 0;
  localparam [WIN_W-1:0] WIN_FIRST = 1;
  localparam [WIN_W-1:0] WIN_LAST = WIN_END[WIN_W-1:0];

  // Projection lane, one slot per bank that keeps its own copy
  localparam integer LANE_W = 2;
  localparam [LANE_W-1:0] LANE_A = 0;
  localparam [LANE_W-1:0] LANE_C = 1;
  localparam [LANE_W-1:0] LANE_G = 2;
  localparam integer LANE_BANKS = 3;

  // Latencies of pk_mon_project and pk_mon_region, input cycle to result cycle
  localparam integer PROJECT_LAT = 5;
  localparam integer REGION_LAT = 4;
  localparam integer RETEST_LAT = PROJECT_LAT + REGION_LAT;
  // Every bank has been sampled within three cycles, and its retest result is
  // registered one cycle after the region test finishes.
  localparam integer LANE_READY = RETEST_LAT + LANE_BANKS + 1;

  localparam integer COMMIT_AGE_W = 4;
  localparam [COMMIT_AGE_W-1:0] COMMIT_READY = 8;  // cycles from the request to the test result
  localparam [COMMIT_AGE_W-1:0] COMMIT_FIRST = 1;
  localparam [PK_MSE_W-1:0] GOOD_MSE_RESET = (1 << 22) - 1;
  localparam [RSQ_W-1:0] RSQ_RESET = {{RMAX_W{1'b0}}, RMAX_TOP} *
      {{RMAX_W{1'b0}}, RMAX_TOP};
  localparam [RMAX_W-1:0] K2M1_RESET = RSQ_RESET[RSQ_W-1:POLE_F] -
      {{(RMAX_W - 1) {1'b0}}, (RSQ_RESET[POLE_F-1:0] == {POLE_F{1'b0}})};
  localparam [RSQ_W:0] INV_FULL = {1'b1, {RSQ_W{1'b0}}} /
      {{(RSQ_W + 1 - RMAX_W) {1'b0}}, RMAX_TOP};
  localparam [INV_W-1:0] INV_RESET = INV_FULL[INV_W-1:0];  // INV of the reset rmax

  // Biquad words read as zero in every bank of a build without the biquad
  localparam [BANK_W-1:0] WORD_ONES = {{(BANK_W - WORD_W) {1'b0}}, {WORD_W{1'b1}}};
  localparam [BANK_W-1:0] BIQUAD_WORDS = (WORD_ONES << (BK_GB * WORD_W)) |
      (WORD_ONES << (PK_BK_A1 * WORD_W)) | (WORD_ONES << (PK_BK_A2 * WORD_W));
  localparam [BANK_W-1:0] BANK_KEEP = (BIQUAD_ENABLE != 0) ? {BANK_W{1'b1}} : ~BIQUAD_WORDS;

  // BOUNDARY
  reg [WIN_W-1:0] mon_win_cnt;  // window cycle after the pre strobe
  wire mon_edge;

  // ROLLBACK
  reg mon_rb_armed;
  wire mon_rb_req;

  // COMMIT AND CAPTURE
  reg mon_commit_act;
  reg [COMMIT_AGE_W-1:0] mon_commit_age;
  reg mon_capture_act;
  wire [BANK_W-1:0] mon_shadow;
  wire mon_commit_ok;
  wire mon_commit_due;
  wire mon_commit_take;
  wire mon_commit_refuse;
  wire mon_capture_due;

  // PROPOSALS
  wire mon_prop_ready;
  wire mon_prop_ok;
  wire mon_prop_fix_ok;
  wire [POLES_W-1:0] mon_prop_poles;
  wire mon_prop_due;
  wire mon_prop_drop;
  wire mon_prop_pass;
  wire mon_prop_fix;
  wire mon_prop_fail;

  // SNAPSHOTS
  reg mon_snap_full;
  reg [SNAP_W-1:0] mon_snap_cnt;
  reg mon_snap_stop;
  reg mon_lock_q;
  wire [SNAP_W-1:0] mon_snap_floor;
  wire [SNAP_W-1:0] mon_snap_goal;
  wire mon_snap_run;
  wire mon_mse_low;
  wire mon_snap_take;
  wire mon_snap_promote;
  wire mon_snap_decide;

  // RMAX CHANGE
  reg mon_rmax_act;
  reg [RMAX_W-1:0] mon_rmax_new;
  reg [RSQ_W-1:0] mon_rsq_q;  // rmax^2 in force
  reg [RMAX_W-1:0] mon_k2m1_q;  // ceil(rmax^2 / 2^22) - 1 in force
  reg [INV_W-1:0] mon_inv_q;  // INV in force
  reg [RMAX_W+RMAX_HALF_W-1:0] mon_rsq_hi_s1;
  reg [RMAX_W+RMAX_HALF_W-1:0] mon_rsq_lo_s1;
  reg [RSQ_W-1:0] mon_rsq_new_s2;
  reg [RMAX_W-1:0] mon_k2m1_s3;
  reg [LANE_W-1:0] mon_lane_sel;
  reg [RETEST_LAT*LANE_W-1:0] mon_lane_hist;  // slot i holds the select of i + 1 cycles ago
  reg [AGE_W-1:0] mon_lane_age;
  reg [POLES_W-1:0] mon_lane_in;
  reg [LANE_BANKS*POLES_W-1:0] mon_res_poles;
  reg [LANE_BANKS-1:0] mon_res_pass;
  wire mon_inv_valid;
  wire [INV_W-1:0] mon_inv;
  wire [POLES_W-1:0] mon_proj_poles;
  wire mon_retest_pass;
  wire [LANE_W-1:0] mon_proj_bank;
  wire [LANE_W-1:0] mon_retest_bank;
  wire mon_bank_load;
  wire mon_rmax_land;

  // BANKS
  wire [POLES_W-1:0] mon_p_poles;
  wire [POLES_W-1:0] mon_c_poles;
  wire [POLES_W-1:0] mon_g_poles;

  // BOUNDARY
  // There are no symbols in restart, so a window cut by it has no boundary.
  assign mon_bnd  = (mon_win_cnt == WIN_LAST) && !dp_restart;
  assign mon_edge = mon_bnd || dp_restart;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_win_cnt <= WIN_IDLE;
    end else if (dp_restart) begin
      mon_win_cnt <= WIN_IDLE;
    end else if (tr_sym_pre) begin
      mon_win_cnt <= WIN_FIRST;
    end else if (mon_win_cnt == WIN_LAST) begin
      mon_win_cnt <= WIN_IDLE;
    end else if (mon_win_cnt != WIN_IDLE) begin
      mon_win_cnt <= mon_win_cnt + WIN_FIRST;
    end
  end

  // ROLLBACK
  // Every cause but the command needs a valid snapshot, which the register
  // block already demands of the command.
  assign mon_rb_req = regs_rollback_req ||
      (mon_snap_valid && (seq_rollback_req || dfe_tail_rb_req || mon_prop_fail));
  assign mon_rb_land = mon_rb_armed && mon_bnd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_rb_armed <= 1'b0;
    end else if (dp_restart) begin
      mon_rb_armed <= 1'b0;
    end else begin
      mon_rb_armed <= (mon_rb_armed && !mon_rb_land) || mon_rb_req;
    end
  end

  // COMMIT TEST
  assign mon_shadow = regs_shadow & BANK_KEEP;

  // Software cannot write S while the commit is pending, so the free-running
  // test settles on the requested set and holds it until the commit resolves.
  pk_mon_region #(
      .POLE_W(WORD_W),
      .POLE_F(POLE_F)
  ) u_commit_test (
      .clk     (clk),
      .in_rmax (mon_rmax),
      .in_rsq  (mon_rsq_q),
      .in_p1   (mon_shadow[PK_BK_P1*WORD_W+:WORD_W]),
      .in_p2   (mon_shadow[PK_BK_P2*WORD_W+:WORD_W]),
      .in_a1   (mon_shadow[PK_BK_A1*WORD_W+:WORD_W]),
      .in_a2   (mon_shadow[PK_BK_A2*WORD_W+:WORD_W]),
      .out_pass(mon_commit_ok)
  );

  // COMMIT AND CAPTURE
  // A commit that meets a landing rollback waits for the next boundary.
  assign mon_commit_due = mon_commit_act && (mon_commit_age == COMMIT_READY) &&
      ((mon_bnd && !mon_rb_land) || dp_restart);
  assign mon_commit_take = mon_commit_due && mon_commit_ok;
  assign mon_commit_refuse = mon_commit_due && !mon_commit_ok;
  assign mon_capture_due = mon_capture_act && mon_edge;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_commit_act  <= 1'b0;
      mon_commit_age  <= {COMMIT_AGE_W{1'b0}};
      mon_capture_act <= 1'b0;
    end else begin
      if (regs_commit_req) begin
        mon_commit_act <= 1'b1;
        mon_commit_age <= COMMIT_FIRST;
      end else if (mon_commit_due) begin
        mon_commit_act <= 1'b0;
      end else if (mon_commit_act && (mon_commit_age != COMMIT_READY)) begin
        mon_commit_age <= mon_commit_age + COMMIT_FIRST;
      end

      if (regs_capture_req) begin
        mon_capture_act <= 1'b1;
      end else if (mon_capture_due) begin
        mon_capture_act <= 1'b0;
      end
    end
  end

  // PROPOSAL TEST
  // The test runs under the rmax in force. An rmax change lands only at a
  // boundary, which ends the proposal anyway.
  pk_mon_prop #(
      .POLE_W(WORD_W),
      .POLE_F(POLE_F)
  ) u_prop (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_clear (mon_edge),
      .in_start (adapt_prop),
      .in_poles (mon_p_poles),
      .in_rmax  (mon_rmax),
      .in_rsq   (mon_rsq_q),
      .in_k2m1  (mon_k2m1_q),
      .in_inv   (mon_inv_q),
      .out_ready(mon_prop_ready),
      .out_pass (mon_prop_ok),
      .out_fix  (mon_prop_fix_ok),
      .out_poles(mon_prop_poles)
  );

  // PROPOSAL OUTCOME, EVENT 5
  // A proposal still under test at its boundary cannot be applied. The engine
  // skips the symbols for which that could happen, and the checker watches it.
  assign mon_prop_due = mon_prop_ready && mon_bnd;
  assign mon_prop_drop = mon_rmax_land || mon_rb_land || mon_commit_take;
  assign mon_prop_pass = mon_prop_due && !mon_prop_drop && mon_prop_ok;
  assign mon_prop_fix = mon_prop_due && !mon_prop_drop && !mon_prop_ok && !cfg_reject_mode &&
      mon_prop_fix_ok;
  assign mon_prop_fail = mon_prop_due && !mon_prop_drop && !mon_prop_ok &&
      (cfg_reject_mode || !mon_prop_fix_ok);

  // A projected proposal is a take too. The engine finds the poles that the
  // projection moved by comparing A with its own proposal.
  assign mon_prop_take = mon_prop_pass || mon_prop_fix;
  assign mon_a_reload = mon_bnd && (mon_rmax_land || mon_rb_land || mon_commit_take);

  // SNAPSHOTS
  assign mon_snap_floor = {{(SNAP_W - 3) {1'b0}}, 3'b100} << cfg_mse_shift;
  assign mon_snap_goal = ({2'b00, cfg_snap_count} > mon_snap_floor) ?
      {2'b00, cfg_snap_count} : mon_snap_floor;
  assign mon_snap_run = cfg_snap_en && (seq_state == PK_SEQ_DATA) && !mon_snap_stop &&
      !mon_rb_armed;
  assign mon_mse_low = seq_mse < cfg_thr_snap;
  assign mon_snap_take = mon_bnd && mon_snap_run && !mon_snap_full && mon_mse_low;
  assign mon_snap_promote = mon_bnd && mon_snap_run && mon_snap_full &&
      (mon_snap_cnt >= mon_snap_goal);
  assign mon_snap_decide = seq_mse_valid && mon_snap_run && mon_snap_full &&
      (mon_snap_cnt < mon_snap_goal);

  // Snapshots stop at a rollback and resume when lock rises again. The rise
  // is taken from the edge, because lock can still be high when the
  // rollback lands.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_snap_full  <= 1'b0;
      mon_snap_cnt   <= {SNAP_W{1'b0}};
      mon_snap_stop  <= 1'b0;
      mon_snap_valid <= 1'b0;
      mon_good_mse   <= GOOD_MSE_RESET;
      mon_lock_q     <= 1'b0;
    end else begin
      mon_lock_q <= seq_lock;
      if (dp_restart) begin
        mon_snap_full  <= 1'b0;
        mon_snap_cnt   <= {SNAP_W{1'b0}};
        mon_snap_stop  <= 1'b0;
        mon_snap_valid <= 1'b0;
      end else if (mon_rb_land) begin
        mon_snap_full <= 1'b0;
        mon_snap_stop <= 1'b1;
      end else begin
        if (seq_lock && !mon_lock_q) begin
          mon_snap_stop <= 1'b0;
        end
        if (mon_snap_take) begin
          mon_snap_full <= 1'b1;
          mon_snap_cnt  <= {SNAP_W{1'b0}};
        end else if (mon_snap_promote) begin
          mon_snap_full  <= 1'b0;
          mon_snap_valid <= 1'b1;
          mon_good_mse   <= seq_mse;
        end else if (mon_snap_decide) begin
          if (mon_mse_low) begin
            mon_snap_cnt <= mon_snap_cnt + 1'b1;
          end else begin
            mon_snap_full <= 1'b0;
          end
        end
      end
    end
  end

  // RMAX CONSTANTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_rmax_act <= 1'b0;
      mon_rmax_new <= RMAX_TOP;
    end else begin
      if (regs_rmax_wr) begin
        mon_rmax_act <= 1'b1;
        mon_rmax_new <= regs_rmax;
      end else if (mon_rmax_land) begin
        mon_rmax_act <= 1'b0;
      end
    end
  end

  // The square settles in three cycles, long before the reciprocal is done.
  always @(posedge clk) begin
    mon_rsq_hi_s1  <= {{RMAX_HALF_W{1'b0}}, mon_rmax_new} *
        {{RMAX_W{1'b0}}, mon_rmax_new[RMAX_W-1:RMAX_HALF_W]};
    mon_rsq_lo_s1  <= {{RMAX_HALF_W{1'b0}}, mon_rmax_new} *
        {{RMAX_W{1'b0}}, mon_rmax_new[RMAX_HALF_W-1:0]};
    mon_rsq_new_s2 <= {mon_rsq_hi_s1, {RMAX_HALF_W{1'b0}}} + {{RMAX_HALF_W{1'b0}}, mon_rsq_lo_s1};
    mon_k2m1_s3    <= mon_rsq_new_s2[RSQ_W-1:POLE_F] -
        {{(RMAX_W - 1) {1'b0}}, (mon_rsq_new_s2[POLE_F-1:0] == {POLE_F{1'b0}})};
  end

  // The quotient register holds the new INV as soon as it is done, so the
  // proposal test reads its own copy of the INV in force.
  pk_mon_recip #(
      .RMAX_W   (RMAX_W),
      .INV_W    (INV_W),
      .INV_RESET(INV_RESET)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_start (regs_rmax_wr),
      .in_rmax  (regs_rmax),
      .out_valid(mon_inv_valid),
      .out_inv  (mon_inv)
  );

  // PROJECTION LANE
  // One lane visits A, C and G in turn and runs freely. P is not visited,
  // because it takes A at every boundary. A result counts only once every
  // bank has been sampled after the last bank load, so the copies applied are
  // those of the banks as they stand at the boundary.
  always @(*) begin
    case (mon_lane_sel)
      LANE_A:  mon_lane_in = mon_bank_a[POLE_LSB+:POLES_W];
      LANE_C:  mon_lane_in = mon_c_poles;
      default: mon_lane_in = mon_g_poles;
    endcase
  end

  pk_mon_project #(
      .POLE_W(WORD_W),
      .POLE_F(POLE_F)
  ) u_project (
      .clk    (clk),
      .in_rmax(mon_rmax_new),
      .in_rsq (mon_rsq_new_s2),
      .in_k2m1(mon_k2m1_s3),
      .in_inv (mon_inv),
      .in_p1  (mon_lane_in[0*WORD_W+:WORD_W]),
      .in_p2  (mon_lane_in[1*WORD_W+:WORD_W]),
      .in_a1  (mon_lane_in[2*WORD_W+:WORD_W]),
      .in_a2  (mon_lane_in[3*WORD_W+:WORD_W]),
      .out_p1 (mon_proj_poles[0*WORD_W+:WORD_W]),
      .out_p2 (mon_proj_poles[1*WORD_W+:WORD_W]),
      .out_a1 (mon_proj_poles[2*WORD_W+:WORD_W]),
      .out_a2 (mon_proj_poles[3*WORD_W+:WORD_W])
  );

  pk_mon_region #(
      .POLE_W(WORD_W),
      .POLE_F(POLE_F)
  ) u_retest (
      .clk     (clk),
      .in_rmax (mon_rmax_new),
      .in_rsq  (mon_rsq_new_s2),
      .in_p1   (mon_proj_poles[0*WORD_W+:WORD_W]),
      .in_p2   (mon_proj_poles[1*WORD_W+:WORD_W]),
      .in_a1   (mon_proj_poles[2*WORD_W+:WORD_W]),
      .in_a2   (mon_proj_poles[3*WORD_W+:WORD_W]),
      .out_pass(mon_retest_pass)
  );

  // A result belongs to the bank selected one latency earlier.
  assign mon_proj_bank   = mon_lane_hist[(PROJECT_LAT-1)*LANE_W+:LANE_W];
  assign mon_retest_bank = mon_lane_hist[(RETEST_LAT-1)*LANE_W+:LANE_W];

  always @(posedge clk) begin
    mon_res_poles[mon_proj_bank*POLES_W+:POLES_W] <= mon_proj_poles;
    mon_res_pass[mon_retest_bank] <= mon_retest_pass;
  end

  assign mon_bank_load = mon_rb_land || mon_commit_take || mon_snap_take || mon_snap_promote ||
      mon_prop_pass || mon_prop_fix || mon_prop_fail;
  assign mon_rmax_land = mon_rmax_act && mon_inv_valid && (mon_lane_age == LANE_READY[AGE_W-1:0]) &&
      mon_edge;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_lane_sel  <= LANE_A;
      mon_lane_hist <= {(RETEST_LAT * LANE_W) {1'b0}};
      mon_lane_age  <= {AGE_W{1'b0}};
    end else begin
      mon_lane_sel  <= (mon_lane_sel == LANE_G) ? LANE_A : mon_lane_sel + 1'b1;
      mon_lane_hist <= {mon_lane_hist[(RETEST_LAT-1)*LANE_W-1:0], mon_lane_sel};
      if (!mon_inv_valid || mon_bank_load) begin
        mon_lane_age <= {AGE_W{1'b0}};
      end else if (mon_lane_age != LANE_READY[AGE_W-1:0]) begin
        mon_lane_age <= mon_lane_age + 1'b1;
      end
    end
  end

  // RMAX IN FORCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_rmax   <= RMAX_TOP;
      mon_rsq_q  <= RSQ_RESET;
      mon_k2m1_q <= K2M1_RESET;
      mon_inv_q  <= INV_RESET;
    end else if (mon_rmax_land) begin
      mon_rmax   <= mon_rmax_new;
      mon_rsq_q  <= mon_rsq_new_s2;
      mon_k2m1_q <= mon_k2m1_s3;
      mon_inv_q  <= mon_inv;
    end
  end

  // BANKS
  pk_mon_bank #(
      .BIQUAD_ENABLE(BIQUAD_ENABLE),
      .WORD_W       (WORD_W)
  ) u_bank (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_edge         (mon_edge),
      .in_rmax_land    (mon_rmax_land),
      .in_rb_land      (mon_rb_land),
      .in_commit_take  (mon_commit_take),
      .in_prop_pass    (mon_prop_pass),
      .in_prop_fix     (mon_prop_fix),
      .in_prop_fail    (mon_prop_fail),
      .in_snap_take    (mon_snap_take),
      .in_snap_promote (mon_snap_promote),
      .in_shadow       (mon_shadow),
      .in_prop_poles   (mon_prop_poles),
      .in_res_poles    (mon_res_poles),
      .in_res_pass     (mon_res_pass),
      .in_wr_en        (adapt_wr_en),
      .in_wr_idx       (adapt_wr_idx),
      .in_wr_data      (adapt_wr_data),
      .out_bank_a      (mon_bank_a),
      .out_p_poles     (mon_p_poles),
      .out_c_poles     (mon_c_poles),
      .out_g_poles     (mon_g_poles),
      .out_capture_bank(mon_capture_bank)
  );

  assign mon_capture_take = mon_capture_due;

  // DATAPATH CONFIGURATION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_ffe_mask <= {PK_FFE_TAPS{1'b1}};
      mon_dfe_mask <= {PK_DFE_TAPS{1'b1}};
      mon_tail_cfg <= {PK_REG_W{1'b0}};
    end else if (mon_edge) begin
      mon_ffe_mask <= regs_ffe_mask;
      mon_dfe_mask <= regs_dfe_mask;
      mon_tail_cfg <= regs_tail_cfg;
    end
  end

  // RESULTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_commit_done    <= 1'b0;
      mon_commit_refused <= 1'b0;
      mon_capture_done   <= 1'b0;
      mon_rollback_done  <= 1'b0;
      mon_rmax_done      <= 1'b0;
      evt_project        <= 1'b0;
      evt_reject         <= 1'b0;
    end else begin
      mon_commit_done    <= mon_commit_take;
      mon_commit_refused <= mon_commit_refuse;
      mon_capture_done   <= mon_capture_due;
      mon_rollback_done  <= mon_rb_land;
      mon_rmax_done      <= mon_rmax_land;
      evt_project        <= mon_prop_fix;
      evt_reject         <= mon_prop_fail;
    end
  end

  // A request stays pending through its result cycle.
  assign mon_commit_pend   = mon_commit_act || mon_commit_done || mon_commit_refused;
  assign mon_capture_pend  = mon_capture_act || mon_capture_done;
  assign mon_rollback_pend = mon_rb_armed || mon_rollback_done;
  assign mon_rmax_pend     = mon_rmax_act || mon_rmax_done;

endmodule
