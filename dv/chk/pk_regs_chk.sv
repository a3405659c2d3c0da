// APB4 protocol, error response and request checks for the register block.
`include "pk_unit.vh"

module pk_regs_chk #(
    parameter integer EC_ENABLE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [PK_APB_AW-1:0] paddr,
    input logic [PK_REG_W-1:0] pwdata,
    input logic [PK_APB_STRB_W-1:0] pstrb,
    input logic [PK_REG_W-1:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic regs_restart,
    input logic [PK_REG_W-1:0] regs_ctrl,
    input logic regs_commit_req,
    input logic regs_capture_req,
    input logic regs_rollback_req,
    input logic regs_rmax_wr,
    input logic [PK_RMAX_W-1:0] regs_rmax,
    input logic [PK_BANK_W-1:0] regs_shadow,
    input logic [PK_CURSOR_W-1:0] regs_cursor,
    input logic [PK_FFE_TAPS-1:0] regs_ffe_mask,
    input logic [PK_DFE_TAPS-1:0] regs_dfe_mask,
    input logic [PK_REG_W-1:0] regs_tail_cfg,
    input logic [PK_AGC_TARGET_W-1:0] regs_agc_target,
    input logic [PK_REG_W-1:0] regs_agc_gear,
    input logic regs_agc_gain_wr,
    input logic [PK_AGC_GW-1:0] regs_agc_gain,
    input logic [PK_REG_W-1:0] regs_blw_cfg,
    input logic [PK_MSE_SHIFT_W-1:0] regs_mse_shift,
    input logic [PK_MSE_W-1:0] regs_thr_blind,
    input logic [PK_MSE_W-1:0] regs_thr_handover,
    input logic [PK_MSE_W-1:0] regs_thr_lock_on,
    input logic [PK_MSE_W-1:0] regs_thr_lock_off,
    input logic [PK_MSE_W-1:0] regs_thr_rollback,
    input logic [PK_MSE_W-1:0] regs_thr_snap,
    input logic [PK_SNAP_COUNT_W-1:0] regs_snap_count,
    input logic [PK_ROLLBACK_LIMIT_W-1:0] regs_rollback_limit,
    input logic [PK_AGC_LEN_W-1:0] regs_agc_len,
    input logic [PK_REG_W-1:0] regs_train_cfg,
    input logic [PK_BUDGETS*PK_BUDGET_W-1:0] regs_budget,
    input logic mon_commit_pend,
    input logic mon_capture_pend,
    input logic mon_rmax_pend,
    input logic mon_capture_done,
    input logic mon_capture_take,
    input logic mon_snap_valid,
    input logic alarm,
    input logic [PK_EVT_W-1:0] event_bits,
    input logic [PK_ALM_W-1:0] cause_bits,
    input logic [PK_ALM_W-1:0] mask_bits,
    input logic [PK_CNT_NUM*PK_CNT_W-1:0] cnt_value
);

  localparam [PK_APB_AW-1:0] EC_FIRST = PK_REG_EC_COEF;
  localparam [PK_APB_AW-1:0] EC_LAST = PK_REG_EC_COEF + 12'(4 * 2 * PK_EC_TAPS - 4);
  localparam [PK_APB_AW-1:0] SHADOW_LAST = PK_REG_SHADOW + 12'(4 * PK_BANK_WORDS - 4);

  // ACCESS CLASSES
  logic access;
  logic complete;
  logic decode;
  logic write;
  logic accepted_write;
  logic [PK_APB_AW-1:0] addr;
  logic at_shadow;
  logic at_read_only;
  logic at_ec;
  logic busy_any;
  logic [PK_APB_AW+PK_REG_W+4:0] bus_request;
  logic [2:0] requests;
  logic [PK_REG_W*8-1:0] cfg_wide;
  logic [PK_MSE_W*6+24*5+16+8+20+4+5+PK_ALM_W-1:0] cfg_narrow;

  // PREVIOUS CYCLE
  logic setup_q;
  logic decoded_q;
  logic dec_commit_pend_q;
  logic dec_capture_pend_q;
  logic dec_capture_done_q;
  logic dec_rmax_pend_q;
  logic dec_snap_valid_q;
  logic dec_restart_q;
  logic [PK_APB_AW+PK_REG_W+4:0] bus_request_q;
  logic [PK_REG_W*8-1:0] cfg_wide_q;
  logic [PK_MSE_W*6+24*5+16+8+20+4+5+PK_ALM_W-1:0] cfg_narrow_q;
  logic [PK_BANK_W-1:0] shadow_q;
  logic [PK_EVT_W-1:0] event_bits_q;
  logic [PK_ALM_W-1:0] cause_bits_q;
  logic alarm_expect_q;
  logic [PK_CNT_NUM*PK_CNT_W-1:0] cnt_value_q;

  assign access = psel && penable;
  assign complete = access && pready;
  assign decode = psel && (!penable || !pready);
  assign write = complete && pwrite;
  assign accepted_write = write && !pslverr;
  assign addr = {paddr[PK_APB_AW-1:2], 2'b00};
  assign at_shadow = (addr >= PK_REG_SHADOW) && (addr <= SHADOW_LAST);
  assign at_ec = (addr >= EC_FIRST) && (addr <= EC_LAST);
  assign at_read_only =
      (addr == PK_REG_BUILD) || (addr == PK_REG_STATUS) || (addr == PK_REG_BLW_EST) ||
      (addr == PK_REG_TR_STATUS) || (addr == PK_REG_MSE) || (addr == PK_REG_SNR) ||
      (addr == PK_REG_GOOD_MSE);
  assign busy_any = dec_commit_pend_q || dec_capture_pend_q || dec_rmax_pend_q;
  assign bus_request = {paddr, pwrite, pwdata, pstrb};
  assign requests = {regs_commit_req, regs_capture_req, regs_rollback_req};

  // Configuration that only an accepted write may change
  assign cfg_wide = {
    regs_ctrl,
    regs_ffe_mask,
    {16'd0, regs_dfe_mask},
    regs_tail_cfg,
    regs_agc_gear,
    regs_blw_cfg,
    regs_train_cfg,
    {16'd0, regs_agc_target}
  };
  assign cfg_narrow = {
    regs_thr_blind,
    regs_thr_handover,
    regs_thr_lock_on,
    regs_thr_lock_off,
    regs_thr_rollback,
    regs_thr_snap,
    regs_budget,
    regs_snap_count,
    regs_rollback_limit,
    regs_agc_len,
    regs_mse_shift,
    regs_cursor,
    mask_bits
  };

  always_ff @(posedge clk) begin
    // An access phase held by pready low, as in reset, counts as the setup of its completion.
    setup_q   <= decode;
    // Only a setup edge outside reset decodes, so a setup phase in reset leaves this clear.
    decoded_q <= rst_n && decode;
    if (decode) begin
      dec_commit_pend_q <= mon_commit_pend;
      dec_capture_pend_q <= mon_capture_pend;
      dec_capture_done_q <= mon_capture_done;
      dec_rmax_pend_q <= mon_rmax_pend;
      dec_snap_valid_q <= mon_snap_valid;
      dec_restart_q <= regs_restart;
    end
    bus_request_q <= bus_request;
    cfg_wide_q <= cfg_wide;
    cfg_narrow_q <= cfg_narrow;
    shadow_q <= regs_shadow;
    event_bits_q <= event_bits;
    cause_bits_q <= cause_bits;
    alarm_expect_q <= |(cause_bits & mask_bits);
    cnt_value_q <= cnt_value;
  end

  // RESET AND WAIT STATE
  a_pready_high :
  assert property (@(posedge clk) disable iff (!rst_n) !access |-> pready)
  else $error("pready low outside an access phase");

  a_wait_undecoded :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> pready == decoded_q)
  else $error("pready differs from the decode of the setup phase");

  a_wait_once :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |=> pready)
  else $error("more than one wait state");

  // Checked in the middle of the cycle, because the reset is asynchronous and flops take their
  // reset value only at the first edge when the simulation starts in reset.
  logic clocked = 1'b0;

  always_ff @(posedge clk) clocked <= 1'b1;

  always @(negedge clk) begin
    if (clocked && !rst_n) begin
      a_reset_quiet :
      assert (!pready && !pslverr && (prdata == '0) && !alarm && !regs_commit_req &&
              !regs_capture_req && !regs_rollback_req && !regs_rmax_wr && !regs_agc_gain_wr)
      else $error("output active in reset");
    end
  end

  // MASTER PROTOCOL
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("setup phase not followed by an access phase");

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> setup_q)
  else $error("access phase without a setup phase");

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> bus_request == bus_request_q)
  else $error("address or data changed between setup and access");

  // RESPONSE
  a_err_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> complete)
  else $error("pslverr outside a completing access phase");

  a_rdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(complete && !pwrite) |-> prdata == '0)
  else $error("prdata not zero outside a read");

  a_rdata_err :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> prdata == '0)
  else $error("prdata not zero on an error");

  // REFUSED ACCESSES
  a_err_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) write && (pstrb != 4'hF) |-> pslverr)
  else $error("partial write accepted");

  a_err_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) write && at_read_only |-> pslverr)
  else $error("write to a read-only register accepted");

  a_err_ec_window :
  assert property (@(posedge clk) disable iff (!rst_n) complete && at_ec && (EC_ENABLE == 0) |-> pslverr)
  else $error("access to the unbuilt echo window accepted");

  a_err_shadow_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write && at_shadow && (dec_commit_pend_q || dec_capture_pend_q) |-> pslverr)
  else $error("write to S accepted while a commit or capture is pending");

  a_err_shadow_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   complete && at_shadow && (dec_capture_pend_q || dec_capture_done_q) |->
                   pslverr)
  else $error("access to S accepted while a capture is pending");

  a_err_cmd_word :
  assert property (@(posedge clk) disable iff (!rst_n) write && (addr == PK_REG_CMD) &&
                   !((pwdata == 32'd1) || (pwdata == 32'd2) || (pwdata == 32'd4)) |-> pslverr)
  else $error("CMD accepted without exactly one command bit");

  a_err_commit :
  assert property (@(posedge clk) disable iff (!rst_n) write && (addr == PK_REG_CMD) &&
                   pwdata[PK_CMD_COMMIT] && busy_any |-> pslverr)
  else $error("commit accepted while a request is pending");

  a_err_capture :
  assert property (@(posedge clk) disable iff (!rst_n) write && (addr == PK_REG_CMD) &&
                   pwdata[PK_CMD_CAPTURE] && (dec_commit_pend_q || dec_capture_pend_q) |-> pslverr)
  else $error("capture accepted while a commit or capture is pending");

  a_err_rollback :
  assert property (@(posedge clk) disable iff (!rst_n) write && (addr == PK_REG_CMD) &&
                   pwdata[PK_CMD_ROLLBACK] && !dec_snap_valid_q |-> pslverr)
  else $error("rollback accepted without a valid snapshot");

  a_err_rmax :
  assert property (@(posedge clk) disable iff (!rst_n) write && (addr == PK_REG_RMAX) &&
                   ((pwdata < {10'd0, PK_RMAX_MIN}) || (pwdata > {10'd0, PK_RMAX_MAX}) ||
                    dec_rmax_pend_q || dec_commit_pend_q) |-> pslverr)
  else $error("RMAX write accepted out of range or while pending");

  a_err_cursor :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write && (addr == PK_REG_CURSOR) && !dec_restart_q |-> pslverr)
  else $error("CURSOR write accepted outside restart");

  a_err_mse_shift :
  assert property (@(posedge clk) disable iff (!rst_n) write && (addr == PK_REG_MSE_CFG) &&
                   ((pwdata[3:0] < PK_MSE_SHIFT_MIN) || (pwdata[3:0] > PK_MSE_SHIFT_MAX)) |->
                   pslverr)
  else $error("MSE_CFG.SHIFT accepted out of range");

  // REQUESTS
  a_req_commit :
  assert property (@(posedge clk) disable iff (!rst_n) regs_commit_req |->
                   accepted_write && (addr == PK_REG_CMD) && (pwdata == 32'd1 << PK_CMD_COMMIT))
  else $error("commit request without an accepted CMD.COMMIT");

  a_req_capture :
  assert property (@(posedge clk) disable iff (!rst_n) regs_capture_req |->
                   accepted_write && (addr == PK_REG_CMD) && (pwdata == 32'd1 << PK_CMD_CAPTURE))
  else $error("capture request without an accepted CMD.CAPTURE");

  a_req_rollback :
  assert property (@(posedge clk) disable iff (!rst_n) regs_rollback_req |->
                   accepted_write && (addr == PK_REG_CMD) &&
                   (pwdata == 32'd1 << PK_CMD_ROLLBACK) && mon_snap_valid)
  else $error("rollback request without an accepted CMD.ROLLBACK and a snapshot");

  a_req_rmax :
  assert property (@(posedge clk) disable iff (!rst_n) regs_rmax_wr |->
                   accepted_write && (addr == PK_REG_RMAX) && (regs_rmax == pwdata[PK_RMAX_W-1:0]))
  else $error("rmax pulse without an accepted RMAX write");

  a_req_gain :
  assert property (@(posedge clk) disable iff (!rst_n) regs_agc_gain_wr |->
                   accepted_write && (addr == PK_REG_AGC_GAIN) &&
                   (regs_agc_gain == pwdata[PK_AGC_GW-1:0]))
  else $error("gain pulse without an accepted AGC_GAIN write");

  // A rollback whose snapshot was lost after the decode is dropped, as restart drops it.
  a_req_commands :
  assert property (@(posedge clk) disable iff (!rst_n) accepted_write && (addr == PK_REG_CMD) &&
                   !(pwdata[PK_CMD_ROLLBACK] && !mon_snap_valid) |->
                   regs_commit_req || regs_capture_req || regs_rollback_req)
  else $error("accepted CMD write without a request");

  a_req_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(requests))
  else $error("more than one request pulse");

  // A commit or capture counts as pending from its own access phase.
  a_req_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) regs_commit_req || regs_capture_req |=>
                   !regs_commit_req && !regs_capture_req)
  else $error("second commit or capture in the cycle after a request");

  // NO CHANGE WITHOUT AN ACCEPTED WRITE
  a_cfg_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !accepted_write |=>
                   (cfg_wide == cfg_wide_q) && (cfg_narrow == cfg_narrow_q))
  else $error("configuration changed without an accepted write");

  a_shadow_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !(accepted_write && at_shadow) &&
                   !mon_capture_take |=> regs_shadow == shadow_q)
  else $error("S changed without an accepted write or a capture");

  a_shadow_copy_only :
  assert property (@(posedge clk) disable iff (!rst_n) accepted_write && at_shadow |->
                   !mon_capture_take)
  else $error("write to S accepted in a capture cycle");

  a_event_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(accepted_write && (addr == PK_REG_EVENT)) |=>
                   (event_bits & event_bits_q) == event_bits_q)
  else $error("EVENT bit cleared without an accepted write");

  a_cause_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(accepted_write && (addr == PK_REG_ALARM_CAUSE)) |=>
                   (cause_bits & cause_bits_q) == cause_bits_q)
  else $error("ALARM_CAUSE bit cleared without an accepted write");

  a_alarm :
  assert property (@(posedge clk) disable iff (!rst_n) alarm == alarm_expect_q)
  else $error("alarm differs from the masked causes");

  genvar idx;
  generate
    for (idx = 0; idx < PK_CNT_NUM; idx++) begin : g_cnt
      localparam [PK_APB_AW-1:0] CNT_ADDR = PK_REG_CNT_BASE + 12'(4 * idx);

      a_cnt_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !(accepted_write && (addr == CNT_ADDR)) |=>
                       cnt_value[idx*PK_CNT_W+:PK_CNT_W] >= cnt_value_q[idx*PK_CNT_W+:PK_CNT_W])
      else $error("counter %0d dropped without an accepted write", idx);
    end
  endgenerate

endmodule

bind pk_regs pk_regs_chk #(
    .EC_ENABLE(EC_ENABLE)
) u_pk_regs_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .psel               (psel),
    .penable            (penable),
    .pwrite             (pwrite),
    .paddr              (paddr),
    .pwdata             (pwdata),
    .pstrb              (pstrb),
    .prdata             (prdata),
    .pready             (pready),
    .pslverr            (pslverr),
    .regs_restart       (regs_restart),
    .regs_ctrl          (regs_ctrl),
    .regs_commit_req    (regs_commit_req),
    .regs_capture_req   (regs_capture_req),
    .regs_rollback_req  (regs_rollback_req),
    .regs_rmax_wr       (regs_rmax_wr),
    .regs_rmax          (regs_rmax),
    .regs_shadow        (regs_shadow),
    .regs_cursor        (regs_cursor),
    .regs_ffe_mask      (regs_ffe_mask),
    .regs_dfe_mask      (regs_dfe_mask),
    .regs_tail_cfg      (regs_tail_cfg),
    .regs_agc_target    (regs_agc_target),
    .regs_agc_gear      (regs_agc_gear),
    .regs_agc_gain_wr   (regs_agc_gain_wr),
    .regs_agc_gain      (regs_agc_gain),
    .regs_blw_cfg       (regs_blw_cfg),
    .regs_mse_shift     (regs_mse_shift),
    .regs_thr_blind     (regs_thr_blind),
    .regs_thr_handover  (regs_thr_handover),
    .regs_thr_lock_on   (regs_thr_lock_on),
    .regs_thr_lock_off  (regs_thr_lock_off),
    .regs_thr_rollback  (regs_thr_rollback),
    .regs_thr_snap      (regs_thr_snap),
    .regs_snap_count    (regs_snap_count),
    .regs_rollback_limit(regs_rollback_limit),
    .regs_agc_len       (regs_agc_len),
    .regs_train_cfg     (regs_train_cfg),
    .regs_budget        (regs_budget),
    .mon_commit_pend    (mon_commit_pend),
    .mon_capture_pend   (mon_capture_pend),
    .mon_rmax_pend      (mon_rmax_pend),
    .mon_capture_done   (mon_capture_done),
    .mon_capture_take   (mon_capture_take),
    .mon_snap_valid     (mon_snap_valid),
    .alarm              (alarm),
    .event_bits         (regs_event_q),
    .cause_bits         (regs_alarm_cause_q),
    .mask_bits          (regs_alarm_mask_q),
    .cnt_value          (regs_cnt_value)
);
