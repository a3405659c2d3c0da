// Coefficient bank manager and stability monitor.
module pk_mon #(
    parameter integer BIQUAD_ENABLE = 1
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
    seq_state,
    seq_mse,
    seq_mse_valid,
    seq_lock,
    seq_rollback_req,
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
    mon_good_mse
);

  `include "pk_defs.vh"
  `include "pk_regmap.vh"

  localparam integer RMAX_W = 22;
  localparam integer RSQ_W = 2 * RMAX_W;
  localparam integer RMAX_HALF_W = RMAX_W / 2;
  localparam integer INV_W = 24;
  localparam integer TAIL_W = 32;
  localparam integer SNAP_COUNT_W = 16;
  localparam integer SHIFT_W = 4;
  localparam integer SNAP_W = 18;  // decision count up to 4 * 2^15
  localparam integer AGE_W = 4;
  localparam integer POLES_W = 4 * PK_WORD_W;
  localparam integer POLE_LSB = PK_BK_P1 * PK_WORD_W;
  localparam integer BK_GB = PK_BK_GAIN + 2;

  // Latencies of pk_mon_project and pk_mon_region, input cycle to result cycle
  localparam integer PROJECT_LAT = 5;
  localparam integer REGION_LAT = 4;
  localparam integer RETEST_LAT = PROJECT_LAT + REGION_LAT;
  // Every bank has been sampled within four cycles, and its retest result is
  // registered one cycle after the region test finishes.
  localparam integer LANE_READY = RETEST_LAT + 4;

  localparam integer WIN_LAST = PK_WIN_LEN - 1;
  localparam [3:0] COMMIT_READY = 4'd8;  // cycles from the request to the test result
  localparam [PK_MSE_W-1:0] GOOD_MSE_RESET = (1 << 22) - 1;
  localparam [RSQ_W-1:0] RSQ_RESET = {{RMAX_W{1'b0}}, PK_RMAX_MAX} * {{RMAX_W{1'b0}}, PK_RMAX_MAX};
  localparam [RSQ_W:0] INV_FULL = {1'b1, {RSQ_W{1'b0}}} / {{(RSQ_W + 1 - RMAX_W) {1'b0}}, PK_RMAX_MAX};
  localparam [INV_W-1:0] INV_RESET = INV_FULL[INV_W-1:0];  // 2^44 / rmax at reset

  // Biquad words read as zero in every bank of a build without the biquad
  localparam [PK_BANK_W-1:0] WORD_ONES = {{(PK_BANK_W - PK_WORD_W) {1'b0}}, {PK_WORD_W{1'b1}}};
  localparam [PK_BANK_W-1:0] BIQUAD_WORDS = (WORD_ONES << (BK_GB * PK_WORD_W)) |
      (WORD_ONES << (PK_BK_A1 * PK_WORD_W)) | (WORD_ONES << (PK_BK_A2 * PK_WORD_W));
  localparam [PK_BANK_W-1:0] BANK_KEEP = (BIQUAD_ENABLE != 0) ? {PK_BANK_W{1'b1}} : ~BIQUAD_WORDS;

  input wire clk;
  input wire rst_n;
  input wire dp_restart;
  input wire tr_sym_pre;
  input wire [PK_BANK_W-1:0] regs_shadow;
  input wire regs_commit_req;
  input wire regs_capture_req;
  input wire regs_rollback_req;
  input wire regs_rmax_wr;
  input wire [RMAX_W-1:0] regs_rmax;
  input wire [PK_FFE_TAPS-1:0] regs_ffe_mask;
  input wire [PK_DFE_TAPS-1:0] regs_dfe_mask;
  input wire [TAIL_W-1:0] regs_tail_cfg;
  input wire cfg_snap_en;
  input wire [PK_MSE_W-1:0] cfg_thr_snap;
  input wire [SNAP_COUNT_W-1:0] cfg_snap_count;
  input wire [SHIFT_W-1:0] cfg_mse_shift;
  input wire [PK_SEQ_W-1:0] seq_state;
  input wire [PK_MSE_W-1:0] seq_mse;
  input wire seq_mse_valid;
  input wire seq_lock;
  input wire seq_rollback_req;
  output reg [PK_BANK_W-1:0] mon_bank_a;
  output reg [PK_FFE_TAPS-1:0] mon_ffe_mask;
  output reg [PK_DFE_TAPS-1:0] mon_dfe_mask;
  output reg [TAIL_W-1:0] mon_tail_cfg;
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

  // BOUNDARY
  reg [2:0] mon_win_cnt;  // window cycle after the pre strobe, 0 when idle
  wire mon_bnd;
  wire mon_edge;

  // ROLLBACK
  reg mon_rb_armed;
  wire mon_rb_req;
  wire mon_rb_land;

  // COMMIT AND CAPTURE
  reg mon_commit_act;
  reg [3:0] mon_commit_age;
  reg mon_capture_act;
  wire [PK_BANK_W-1:0] mon_shadow;
  wire mon_commit_ok;
  wire mon_commit_due;
  wire mon_commit_take;
  wire mon_commit_refuse;
  wire mon_capture_due;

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
  reg [RMAX_W+RMAX_HALF_W-1:0] mon_rsq_hi_s1;
  reg [RMAX_W+RMAX_HALF_W-1:0] mon_rsq_lo_s1;
  reg [RSQ_W-1:0] mon_rsq_new_s2;
  reg [RMAX_W-1:0] mon_k2m1_s3;  // ceil(rmax^2 / 2^22) - 1
  reg [1:0] mon_lane_sel;
  reg [AGE_W-1:0] mon_lane_age;
  reg [POLES_W-1:0] mon_lane_in;
  reg [4*POLES_W-1:0] mon_res_poles;
  reg [3:0] mon_res_pass;
  wire mon_inv_valid;
  wire [INV_W-1:0] mon_inv;
  wire [POLES_W-1:0] mon_proj_poles;
  wire mon_retest_pass;
  wire [1:0] mon_proj_bank;
  wire [1:0] mon_retest_bank;
  wire mon_bank_load;
  wire mon_rmax_land;

  // BANKS
  reg [PK_BANK_W-1:0] mon_bank_p;
  reg [PK_BANK_W-1:0] mon_bank_c;
  reg [PK_BANK_W-1:0] mon_bank_g;
  reg [PK_BANK_W-1:0] mon_a_proj;
  reg [PK_BANK_W-1:0] mon_p_proj;
  reg [PK_BANK_W-1:0] mon_c_proj;
  reg [PK_BANK_W-1:0] mon_g_proj;
  reg [PK_BANK_W-1:0] mon_a_next;
  reg [PK_BANK_W-1:0] mon_p_next;
  wire [PK_BANK_W-1:0] mon_c_next;
  wire [PK_BANK_W-1:0] mon_g_next;
  wire mon_ap_load;
  wire mon_c_load;
  wire mon_g_load;

  // BOUNDARY
  // There are no symbols in restart, so a window cut by it has no boundary.
  assign mon_bnd  = (mon_win_cnt == WIN_LAST[2:0]) && !dp_restart;
  assign mon_edge = mon_bnd || dp_restart;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_win_cnt <= 3'd0;
    end else if (dp_restart) begin
      mon_win_cnt <= 3'd0;
    end else if (tr_sym_pre) begin
      mon_win_cnt <= 3'd1;
    end else if (mon_win_cnt == WIN_LAST[2:0]) begin
      mon_win_cnt <= 3'd0;
    end else if (mon_win_cnt != 3'd0) begin
      mon_win_cnt <= mon_win_cnt + 3'd1;
    end
  end

  // ROLLBACK
  assign mon_rb_req  = regs_rollback_req || (seq_rollback_req && mon_snap_valid);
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
  pk_mon_region u_commit_test (
      .clk     (clk),
      .in_rmax (mon_rmax),
      .in_rsq  (mon_rsq_q),
      .in_p1   (mon_shadow[PK_BK_P1*PK_WORD_W+:PK_WORD_W]),
      .in_p2   (mon_shadow[PK_BK_P2*PK_WORD_W+:PK_WORD_W]),
      .in_a1   (mon_shadow[PK_BK_A1*PK_WORD_W+:PK_WORD_W]),
      .in_a2   (mon_shadow[PK_BK_A2*PK_WORD_W+:PK_WORD_W]),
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
      mon_commit_age  <= 4'd0;
      mon_capture_act <= 1'b0;
    end else begin
      if (regs_commit_req) begin
        mon_commit_act <= 1'b1;
        mon_commit_age <= 4'd1;
      end else if (mon_commit_due) begin
        mon_commit_act <= 1'b0;
      end else if (mon_commit_act && (mon_commit_age != COMMIT_READY)) begin
        mon_commit_age <= mon_commit_age + 4'd1;
      end

      if (regs_capture_req) begin
        mon_capture_act <= 1'b1;
      end else if (mon_capture_due) begin
        mon_capture_act <= 1'b0;
      end
    end
  end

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
      mon_rmax_new <= PK_RMAX_MAX;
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
    mon_k2m1_s3    <= mon_rsq_new_s2[RSQ_W-1:PK_POLE_F] -
        {{(RMAX_W - 1) {1'b0}}, (mon_rsq_new_s2[PK_POLE_F-1:0] == {PK_POLE_F{1'b0}})};
  end

  // The quotient register keeps INV of the rmax in force between changes.
  pk_mon_recip #(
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
  // One lane visits A, P, C and G in turn and runs freely. A result counts
  // only once every bank has been sampled after the last bank load, so the
  // copies applied are those of the banks as they stand at the boundary.
  always @(*) begin
    case (mon_lane_sel)
      2'd0: mon_lane_in = mon_bank_a[POLE_LSB+:POLES_W];
      2'd1: mon_lane_in = mon_bank_p[POLE_LSB+:POLES_W];
      2'd2: mon_lane_in = mon_bank_c[POLE_LSB+:POLES_W];
      default: mon_lane_in = mon_bank_g[POLE_LSB+:POLES_W];
    endcase
  end

  pk_mon_project u_project (
      .clk    (clk),
      .in_rmax(mon_rmax_new),
      .in_rsq (mon_rsq_new_s2),
      .in_k2m1(mon_k2m1_s3),
      .in_inv (mon_inv),
      .in_p1  (mon_lane_in[0*PK_WORD_W+:PK_WORD_W]),
      .in_p2  (mon_lane_in[1*PK_WORD_W+:PK_WORD_W]),
      .in_a1  (mon_lane_in[2*PK_WORD_W+:PK_WORD_W]),
      .in_a2  (mon_lane_in[3*PK_WORD_W+:PK_WORD_W]),
      .out_p1 (mon_proj_poles[0*PK_WORD_W+:PK_WORD_W]),
      .out_p2 (mon_proj_poles[1*PK_WORD_W+:PK_WORD_W]),
      .out_a1 (mon_proj_poles[2*PK_WORD_W+:PK_WORD_W]),
      .out_a2 (mon_proj_poles[3*PK_WORD_W+:PK_WORD_W])
  );

  pk_mon_region u_retest (
      .clk     (clk),
      .in_rmax (mon_rmax_new),
      .in_rsq  (mon_rsq_new_s2),
      .in_p1   (mon_proj_poles[0*PK_WORD_W+:PK_WORD_W]),
      .in_p2   (mon_proj_poles[1*PK_WORD_W+:PK_WORD_W]),
      .in_a1   (mon_proj_poles[2*PK_WORD_W+:PK_WORD_W]),
      .in_a2   (mon_proj_poles[3*PK_WORD_W+:PK_WORD_W]),
      .out_pass(mon_retest_pass)
  );

  // The select runs freely, so a result belongs to the bank that was
  // selected one latency earlier.
  assign mon_proj_bank   = mon_lane_sel - PROJECT_LAT[1:0];
  assign mon_retest_bank = mon_lane_sel - RETEST_LAT[1:0];

  always @(posedge clk) begin
    mon_res_poles[mon_proj_bank*POLES_W+:POLES_W] <= mon_proj_poles;
    mon_res_pass[mon_retest_bank] <= mon_retest_pass;
  end

  assign mon_bank_load = mon_rb_land || mon_commit_take || mon_snap_take || mon_snap_promote;
  assign mon_rmax_land = mon_rmax_act && mon_inv_valid && (mon_lane_age == LANE_READY[AGE_W-1:0]) &&
      mon_edge;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_lane_sel <= 2'd0;
      mon_lane_age <= {AGE_W{1'b0}};
    end else begin
      mon_lane_sel <= mon_lane_sel + 2'd1;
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
      mon_rmax  <= PK_RMAX_MAX;
      mon_rsq_q <= RSQ_RESET;
    end else if (mon_rmax_land) begin
      mon_rmax  <= mon_rmax_new;
      mon_rsq_q <= mon_rsq_new_s2;
    end
  end

  // BANK EVENTS IN ORDER
  // A copy that failed its retest gets zero poles.
  always @(*) begin
    mon_a_proj = mon_bank_a;
    mon_p_proj = mon_bank_p;
    mon_c_proj = mon_bank_c;
    mon_g_proj = mon_bank_g;
    if (mon_rmax_land) begin
      mon_a_proj[POLE_LSB+:POLES_W] = mon_res_pass[0] ? mon_res_poles[0*POLES_W+:POLES_W] : {POLES_W{1'b0}};
      mon_p_proj[POLE_LSB+:POLES_W] = mon_res_pass[1] ? mon_res_poles[1*POLES_W+:POLES_W] : {POLES_W{1'b0}};
      mon_c_proj[POLE_LSB+:POLES_W] = mon_res_pass[2] ? mon_res_poles[2*POLES_W+:POLES_W] : {POLES_W{1'b0}};
      mon_g_proj[POLE_LSB+:POLES_W] = mon_res_pass[3] ? mon_res_poles[3*POLES_W+:POLES_W] : {POLES_W{1'b0}};
    end
  end

  always @(*) begin
    mon_a_next = mon_a_proj;
    mon_p_next = mon_p_proj;
    if (mon_rb_land) begin
      mon_a_next = mon_g_proj;
      mon_p_next = mon_g_proj;
    end
    if (mon_commit_take) begin
      mon_a_next = mon_shadow;
      mon_p_next = mon_shadow;
    end
  end

  // A snapshot takes A as it was before the boundary, after a projection.
  assign mon_c_next  = mon_snap_take ? mon_a_proj : mon_c_proj;
  assign mon_g_next  = mon_snap_promote ? mon_c_proj : mon_g_proj;

  assign mon_ap_load = mon_rmax_land || mon_rb_land || mon_commit_take;
  assign mon_c_load  = mon_rmax_land || mon_snap_take;
  assign mon_g_load  = mon_rmax_land || mon_snap_promote;

  // BANK REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_bank_a <= {PK_BANK_W{1'b0}};
      mon_bank_p <= {PK_BANK_W{1'b0}};
    end else if (mon_ap_load) begin
      mon_bank_a <= mon_a_next & BANK_KEEP;
      mon_bank_p <= mon_p_next & BANK_KEEP;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_bank_c <= {PK_BANK_W{1'b0}};
    end else if (mon_c_load) begin
      mon_bank_c <= mon_c_next & BANK_KEEP;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_bank_g <= {PK_BANK_W{1'b0}};
    end else if (mon_g_load) begin
      mon_bank_g <= mon_g_next & BANK_KEEP;
    end
  end

  // DATAPATH CONFIGURATION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_ffe_mask <= {PK_FFE_TAPS{1'b1}};
      mon_dfe_mask <= {PK_DFE_TAPS{1'b1}};
      mon_tail_cfg <= {TAIL_W{1'b0}};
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
    end else begin
      mon_commit_done    <= mon_commit_take;
      mon_commit_refused <= mon_commit_refuse;
      mon_capture_done   <= mon_capture_due;
      mon_rollback_done  <= mon_rb_land;
      mon_rmax_done      <= mon_rmax_land;
    end
  end

  // A request stays pending through its result cycle.
  assign mon_commit_pend   = mon_commit_act || mon_commit_done || mon_commit_refused;
  assign mon_capture_pend  = mon_capture_act || mon_capture_done;
  assign mon_rollback_pend = mon_rb_armed || mon_rollback_done;
  assign mon_rmax_pend     = mon_rmax_act || mon_rmax_done;

endmodule
