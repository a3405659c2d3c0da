// Bound assertions of the coefficient bank manager.
`include "pk_unit.vh"

module pk_mon_chk #(
    parameter int BIQUAD_ENABLE = 1,
    parameter int WR_LANES = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          dp_restart,
    input logic                          tr_sym_pre,
    input logic [         PK_BANK_W-1:0] regs_shadow,
    input logic                          regs_commit_req,
    input logic                          regs_capture_req,
    input logic                          regs_rollback_req,
    input logic                          regs_rmax_wr,
    input logic                          seq_rollback_req,
    input logic [          WR_LANES-1:0] adapt_wr_en,
    input logic                          adapt_prop,
    input logic [         PK_BANK_W-1:0] mon_bank_a,
    input logic [         PK_BANK_W-1:0] mon_bank_p,
    input logic [         PK_BANK_W-1:0] mon_bank_c,
    input logic [         PK_BANK_W-1:0] mon_bank_g,
    input logic                          mon_snap_full,
    input logic [         PK_RMAX_W-1:0] mon_rmax,
    input logic                          mon_commit_pend,
    input logic                          mon_capture_pend,
    input logic                          mon_rollback_pend,
    input logic                          mon_rmax_pend,
    input logic                          mon_commit_done,
    input logic                          mon_commit_refused,
    input logic                          mon_capture_done,
    input logic                          mon_rollback_done,
    input logic                          mon_rmax_done,
    input logic                          mon_snap_valid,
    input logic                          mon_bnd,
    input logic                          mon_rb_land,
    input logic                          mon_prop_take,
    input logic                          mon_a_reload,
    input logic                          evt_project,
    input logic                          evt_reject,
    input logic                          mon_prop_busy,
    input logic                          mon_prop_ready,
    input logic                          mon_prop_due,
    input logic                          mon_prop_drop,
    input logic [PK_POLES*PK_WORD_W-1:0] mon_prop_poles
);

  localparam int BK_GB = PK_BK_GAIN + 2;
  localparam logic [PK_RMAX_W-1:0] RMAX_MIN = 22'h20_0000;
  localparam int BND_DELAY = PK_WIN_LEN;  // pre strobe to the cycle after its boundary
  localparam int POLE_LSB = PK_BK_P1 * PK_WORD_W;
  localparam int POLES_W = PK_POLES * PK_WORD_W;

  // Failed assertions, read by the testbench
  int chk_errors = 0;
  int chk_imm_errors;  // cycles with a failed one-expression form

  // REFERENCE REGION TEST
  function automatic longint chk_word(input logic [PK_BANK_W-1:0] bank, input int index);
    return longint'($signed(bank[index*PK_WORD_W+:PK_WORD_W]));
  endfunction

  function automatic longint chk_abs(input longint value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic bit chk_region_ok(input logic [PK_BANK_W-1:0] bank,
                                       input logic [PK_RMAX_W-1:0] rmax);
    longint r;
    longint rsq;
    longint p1;
    longint p2;
    longint a1;
    longint a2;
    bit ok;
    r   = longint'(rmax);
    rsq = r * r;
    p1  = chk_word(bank, PK_BK_P1);
    p2  = chk_word(bank, PK_BK_P2);
    a1  = chk_word(bank, PK_BK_A1);
    a2  = chk_word(bank, PK_BK_A2);
    ok  = (chk_abs(p1) <= r) && (chk_abs(p2) <= r);
    if (BIQUAD_ENABLE != 0) begin
      ok = ok && (chk_abs(a2) * 64'sd4194304 < rsq);
      ok = ok && (chk_abs(a1) * r < rsq + a2 * 64'sd4194304);
    end
    return ok;
  endfunction

  function automatic bit chk_biquad_clear(input logic [PK_WORD_W-1:0] gb,
                                          input logic [PK_WORD_W-1:0] a1,
                                          input logic [PK_WORD_W-1:0] a2);
    return (BIQUAD_ENABLE != 0) || ((gb == '0) && (a1 == '0) && (a2 == '0));
  endfunction

  function automatic logic [PK_BANK_W-1:0] chk_keep(input logic [PK_BANK_W-1:0] bank);
    logic [PK_BANK_W-1:0] kept;
    kept = bank;
    if (BIQUAD_ENABLE == 0) begin
      kept[BK_GB*PK_WORD_W+:PK_WORD_W] = '0;
      kept[PK_BK_A1*PK_WORD_W+:PK_WORD_W] = '0;
      kept[PK_BK_A2*PK_WORD_W+:PK_WORD_W] = '0;
    end
    return kept;
  endfunction

  wire chk_biquad_ok = chk_biquad_clear(
      mon_bank_a[BK_GB*PK_WORD_W+:PK_WORD_W],
      mon_bank_a[PK_BK_A1*PK_WORD_W+:PK_WORD_W],
      mon_bank_a[PK_BK_A2*PK_WORD_W+:PK_WORD_W]
  ) && chk_biquad_clear(
      mon_bank_p[BK_GB*PK_WORD_W+:PK_WORD_W],
      mon_bank_p[PK_BK_A1*PK_WORD_W+:PK_WORD_W],
      mon_bank_p[PK_BK_A2*PK_WORD_W+:PK_WORD_W]
  );
  localparam int PULSES = 7;
  wire [PULSES-1:0] chk_pulses = {
    mon_commit_done,
    mon_commit_refused,
    mon_capture_done,
    mon_rollback_done,
    mon_rmax_done,
    evt_project,
    evt_reject
  };

  // A proposal that is applied, not dropped by a higher event
  wire chk_resolve = mon_prop_due && !mon_prop_drop;
  wire chk_edge = mon_bnd || dp_restart;
  wire chk_wr = |adapt_wr_en;

  function automatic logic [PK_BANK_W-1:0] chk_with_poles(input logic [PK_BANK_W-1:0] bank,
                                                          input logic [POLES_W-1:0] poles);
    logic [PK_BANK_W-1:0] result;
    result = bank;
    result[POLE_LSB+:POLES_W] = poles;
    return result;
  endfunction

  // A proposal is open from the cycle after adapt_prop until its boundary.
  logic chk_prop_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_prop_open <= 1'b0;
    end else begin
      chk_prop_open <= (chk_prop_open || adapt_prop) && !chk_edge;
    end
  end

  // Verible breaks temporal expressions apart, so they keep this layout.
  // verilog_format: off

  // BANK A
  a_bank_a_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      $changed(mon_bank_a) |-> $past(tr_sym_pre, BND_DELAY) || $past(dp_restart))
  else begin
    chk_errors++;
    $error("bank A changed away from a boundary and outside restart");
  end

  a_bank_a_at_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      $changed(mon_bank_a) |-> $past(mon_bnd) || $past(dp_restart))
  else begin
    chk_errors++;
    $error("bank A changed away from a boundary edge");
  end

  a_bank_a_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      $changed(mon_bank_a) |-> mon_commit_done || mon_rollback_done || mon_rmax_done ||
      evt_project || evt_reject || $past(mon_prop_take))
  else begin
    chk_errors++;
    $error("bank A changed without a commit, rollback, rmax change or proposal");
  end

  a_bank_a_region :
  assert property (@(posedge clk) disable iff (!rst_n) chk_region_ok(mon_bank_a, mon_rmax))
  else begin
    chk_errors++;
    $error("poles of bank A fail the region test");
  end

  // C and G hold region-tested poles even when no snapshot is in them, as
  // the formal proof states.
  a_bank_c_region :
  assert property (@(posedge clk) disable iff (!rst_n) chk_region_ok(mon_bank_c, mon_rmax))
  else begin
    chk_errors++;
    $error("poles of snapshot candidate C fail the region test");
  end

  a_bank_g_region :
  assert property (@(posedge clk) disable iff (!rst_n) chk_region_ok(mon_bank_g, mon_rmax))
  else begin
    chk_errors++;
    $error("poles of snapshot G fail the region test");
  end

  // BANK P AND PROPOSALS
  a_bank_p_after_edge :
  assert property (@(posedge clk) disable iff (!rst_n) $past(chk_edge) |-> mon_bank_p == mon_bank_a)
  else begin
    chk_errors++;
    $error("bank P differs from bank A after a boundary");
  end

  a_bank_p_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      $changed(mon_bank_p) |-> $past(chk_wr) || $past(chk_edge))
  else begin
    chk_errors++;
    $error("bank P changed without a write or a boundary");
  end

  a_prop_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(mon_prop_take) && !evt_project |-> mon_bank_a == $past(mon_bank_p))
  else begin
    chk_errors++;
    $error("bank A did not take the proposal");
  end

  a_prop_project :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_project |-> mon_bank_a == chk_with_poles($past(mon_bank_p), $past(mon_prop_poles)))
  else begin
    chk_errors++;
    $error("bank A did not take the projected proposal");
  end

  a_prop_project_take :
  assert property (@(posedge clk) disable iff (!rst_n) evt_project |-> $past(mon_prop_take))
  else begin
    chk_errors++;
    $error("projected proposal not signalled as taken");
  end

  a_prop_reject :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_reject |-> mon_bank_a == chk_with_poles($past(mon_bank_p),
                                                  $past(mon_bank_a[POLE_LSB+:POLES_W])))
  else begin
    chk_errors++;
    $error("rejected proposal did not land P with the poles of bank A");
  end

  a_prop_reject_arms :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_reject && $past(mon_snap_valid) |-> mon_rollback_pend)
  else begin
    chk_errors++;
    $error("rejected proposal with a valid snapshot armed no rollback");
  end

  a_prop_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'($past(mon_prop_take)) + int'(evt_reject)) == int'($past(chk_resolve)))
  else begin
    chk_errors++;
    $error("proposal outcome count differs from the proposals applied");
  end

  a_prop_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_prop_take || mon_a_reload || mon_rb_land |-> mon_bnd)
  else begin
    chk_errors++;
    $error("boundary result away from a boundary");
  end

  a_prop_take_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(mon_prop_take && mon_a_reload))
  else begin
    chk_errors++;
    $error("proposal taken together with a reload");
  end

  // Engine side of the contract
  a_prop_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) mon_bnd |-> !mon_prop_busy)
  else begin
    chk_errors++;
    $error("proposal still under test at its boundary");
  end

  a_wr_off_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) chk_wr |-> !mon_bnd)
  else begin
    chk_errors++;
    $error("write into P in a boundary cycle");
  end

  a_wr_before_prop :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_wr |-> !mon_prop_busy && !mon_prop_ready)
  else begin
    chk_errors++;
    $error("write into P after the proposal");
  end

  a_prop_once :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_prop |-> !chk_prop_open)
  else begin
    chk_errors++;
    $error("second proposal before the boundary of the first");
  end

  a_biquad_clear :
  assert property (@(posedge clk) disable iff (!rst_n) chk_biquad_ok)
  else begin
    chk_errors++;
    $error("biquad word set in a build without the biquad");
  end

  a_rmax_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mon_rmax >= RMAX_MIN) && (mon_rmax <= PK_RMAX_MAX))
  else begin
    chk_errors++;
    $error("rmax in force outside its range");
  end

  // COMMIT LANDS THE TESTED SET OR NOTHING
  a_commit_takes_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_commit_done |-> mon_bank_a == chk_keep($past(regs_shadow)))
  else begin
    chk_errors++;
    $error("commit landed other than the shadow bank");
  end

  a_refused_keeps_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_commit_refused |-> $stable(mon_bank_a) || evt_project || evt_reject ||
      $past(mon_prop_take))
  else begin
    chk_errors++;
    $error("refused commit changed bank A without a proposal");
  end

  // RESULT PULSES
  a_commit_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mon_commit_done && mon_commit_refused))
  else begin
    chk_errors++;
    $error("commit done and refused together");
  end

  a_commit_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mon_commit_done || mon_commit_refused) |-> !mon_rollback_done && !mon_capture_done &&
      !mon_rmax_done)
  else begin
    chk_errors++;
    $error("commit resolved together with another event");
  end

  a_pulses_single :
  assert property (@(posedge clk) disable iff (!rst_n) (chk_pulses & $past(chk_pulses)) == '0)
  else begin
    chk_errors++;
    $error("result pulse longer than one cycle: %b", chk_pulses);
  end

  a_commit_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mon_commit_done || mon_commit_refused) |-> $past(mon_commit_pend) && mon_commit_pend)
  else begin
    chk_errors++;
    $error("commit result without a pending commit");
  end

  a_capture_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_capture_done |-> $past(mon_capture_pend) && mon_capture_pend)
  else begin
    chk_errors++;
    $error("capture result without a pending capture");
  end

  a_rollback_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_rollback_done |-> $past(mon_rollback_pend) && mon_rollback_pend)
  else begin
    chk_errors++;
    $error("rollback result without an armed rollback");
  end

  a_rmax_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_rmax_done |-> $past(mon_rmax_pend) && mon_rmax_pend)
  else begin
    chk_errors++;
    $error("rmax result without a pending change");
  end

  // PENDING FLAGS
  a_commit_raises :
  assert property (@(posedge clk) disable iff (!rst_n) regs_commit_req |=> mon_commit_pend)
  else begin
    chk_errors++;
    $error("commit request not pending");
  end

  a_capture_raises :
  assert property (@(posedge clk) disable iff (!rst_n) regs_capture_req |=> mon_capture_pend)
  else begin
    chk_errors++;
    $error("capture request not pending");
  end

  a_rollback_raises :
  assert property (@(posedge clk) disable iff (!rst_n)
      (regs_rollback_req || (seq_rollback_req && mon_snap_valid)) && !dp_restart
      |=> mon_rollback_pend)
  else begin
    chk_errors++;
    $error("rollback request not armed");
  end

  a_rmax_raises :
  assert property (@(posedge clk) disable iff (!rst_n) regs_rmax_wr |=> mon_rmax_pend)
  else begin
    chk_errors++;
    $error("rmax write not pending");
  end

  a_commit_pend_falls :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(mon_commit_pend) |-> $past(mon_commit_done || mon_commit_refused))
  else begin
    chk_errors++;
    $error("commit pending fell without its result");
  end

  a_capture_pend_falls :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(mon_capture_pend) |-> $past(mon_capture_done))
  else begin
    chk_errors++;
    $error("capture pending fell without its result");
  end

  a_rollback_pend_falls :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(mon_rollback_pend) |-> $past(mon_rollback_done) || $past(dp_restart))
  else begin
    chk_errors++;
    $error("rollback pending fell without its result or a restart");
  end

  a_rmax_pend_falls :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(mon_rmax_pend) |-> $past(mon_rmax_done))
  else begin
    chk_errors++;
    $error("rmax pending fell without its result");
  end

  // verilog_format: on

  // ONE-EXPRESSION FORMS
  // The same properties over explicit history registers, as clocked
  // immediate assertions for tools without temporal operators.
  logic [BND_DELAY:1] chk_pre_q;
  logic chk_restart_q;
  logic [PK_BANK_W-1:0] chk_bank_a_q;
  logic [PK_BANK_W-1:0] chk_shadow_q;
  logic chk_commit_pend_q;
  logic chk_capture_pend_q;
  logic chk_rollback_pend_q;
  logic chk_rmax_pend_q;
  logic chk_commit_result_q;
  logic chk_capture_done_q;
  logic chk_rollback_done_q;
  logic chk_rmax_done_q;
  logic [PULSES-1:0] chk_pulses_q;
  logic chk_edge_q;
  logic chk_bnd_q;
  logic chk_wr_q;
  logic chk_take_q;
  logic chk_resolve_q;
  logic chk_snap_valid_q;
  logic [PK_BANK_W-1:0] chk_bank_p_q;
  logic [POLES_W-1:0] chk_prop_poles_q;
  logic chk_commit_req_q;
  logic chk_capture_req_q;
  logic chk_rollback_req_q;
  logic chk_rmax_wr_q;

  wire chk_commit_result = mon_commit_done || mon_commit_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_pre_q           <= '0;
      chk_restart_q       <= 1'b0;
      chk_bank_a_q        <= '0;
      chk_shadow_q        <= '0;
      chk_commit_pend_q   <= 1'b0;
      chk_capture_pend_q  <= 1'b0;
      chk_rollback_pend_q <= 1'b0;
      chk_rmax_pend_q     <= 1'b0;
      chk_commit_result_q <= 1'b0;
      chk_capture_done_q  <= 1'b0;
      chk_rollback_done_q <= 1'b0;
      chk_rmax_done_q     <= 1'b0;
      chk_pulses_q        <= '0;
      chk_edge_q          <= 1'b0;
      chk_bnd_q           <= 1'b0;
      chk_wr_q            <= 1'b0;
      chk_take_q          <= 1'b0;
      chk_resolve_q       <= 1'b0;
      chk_snap_valid_q    <= 1'b0;
      chk_bank_p_q        <= '0;
      chk_prop_poles_q    <= '0;
      chk_commit_req_q    <= 1'b0;
      chk_capture_req_q   <= 1'b0;
      chk_rollback_req_q  <= 1'b0;
      chk_rmax_wr_q       <= 1'b0;
    end else begin
      chk_pre_q <= {chk_pre_q[BND_DELAY-1:1], tr_sym_pre};
      chk_restart_q <= dp_restart;
      chk_bank_a_q <= mon_bank_a;
      chk_shadow_q <= regs_shadow;
      chk_commit_pend_q <= mon_commit_pend;
      chk_capture_pend_q <= mon_capture_pend;
      chk_rollback_pend_q <= mon_rollback_pend;
      chk_rmax_pend_q <= mon_rmax_pend;
      chk_commit_result_q <= chk_commit_result;
      chk_capture_done_q <= mon_capture_done;
      chk_rollback_done_q <= mon_rollback_done;
      chk_rmax_done_q <= mon_rmax_done;
      chk_pulses_q <= chk_pulses;
      chk_edge_q <= chk_edge;
      chk_bnd_q <= mon_bnd;
      chk_wr_q <= chk_wr;
      chk_take_q <= mon_prop_take;
      chk_resolve_q <= chk_resolve;
      chk_snap_valid_q <= mon_snap_valid;
      chk_bank_p_q <= mon_bank_p;
      chk_prop_poles_q <= mon_prop_poles;
      chk_commit_req_q <= regs_commit_req;
      chk_capture_req_q <= regs_capture_req;
      chk_rollback_req_q  <= (regs_rollback_req || (seq_rollback_req && mon_snap_valid)) &&
          !dp_restart;
      chk_rmax_wr_q <= regs_rmax_wr;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_imm_errors <= 0;
    end else begin
      i_bank_a_at_boundary :
      assert ((mon_bank_a == chk_bank_a_q) || chk_pre_q[BND_DELAY] || chk_restart_q)
      else chk_imm_errors <= chk_imm_errors + 1;
      i_bank_a_at_edge :
      assert ((mon_bank_a == chk_bank_a_q) || chk_bnd_q || chk_restart_q)
      else chk_imm_errors <= chk_imm_errors + 1;
      i_bank_a_event :
      assert ((mon_bank_a == chk_bank_a_q) || mon_commit_done || mon_rollback_done ||
              mon_rmax_done || evt_project || evt_reject || chk_take_q)
      else chk_imm_errors <= chk_imm_errors + 1;
      i_bank_a_region :
      assert (chk_region_ok(mon_bank_a, mon_rmax))
      else chk_imm_errors <= chk_imm_errors + 1;
      i_bank_c_region :
      assert (chk_region_ok(mon_bank_c, mon_rmax))
      else chk_imm_errors <= chk_imm_errors + 1;
      i_bank_g_region :
      assert (chk_region_ok(mon_bank_g, mon_rmax))
      else chk_imm_errors <= chk_imm_errors + 1;
      i_bank_p_after_edge :
      assert (!chk_edge_q || (mon_bank_p == mon_bank_a))
      else chk_imm_errors <= chk_imm_errors + 1;
      i_bank_p_written :
      assert ((mon_bank_p == chk_bank_p_q) || chk_wr_q || chk_edge_q)
      else chk_imm_errors <= chk_imm_errors + 1;
      i_prop_take :
      assert (!chk_take_q || evt_project || (mon_bank_a == chk_bank_p_q))
      else chk_imm_errors <= chk_imm_errors + 1;
      i_prop_project :
      assert (!evt_project || (mon_bank_a == chk_with_poles(chk_bank_p_q, chk_prop_poles_q)))
      else chk_imm_errors <= chk_imm_errors + 1;
      i_prop_project_take :
      assert (!evt_project || chk_take_q)
      else chk_imm_errors <= chk_imm_errors + 1;
      i_prop_reject :
      assert (!evt_reject || (mon_bank_a == chk_with_poles(
          chk_bank_p_q, chk_bank_a_q[POLE_LSB+:POLES_W]
      )))
      else chk_imm_errors <= chk_imm_errors + 1;
      i_prop_reject_arms :
      assert (!(evt_reject && chk_snap_valid_q) || mon_rollback_pend)
      else chk_imm_errors <= chk_imm_errors + 1;
      i_prop_outcome :
      assert ((int'(chk_take_q) + int'(evt_reject)) == int'(chk_resolve_q))
      else chk_imm_errors <= chk_imm_errors + 1;
      i_prop_at_boundary :
      assert (!(mon_prop_take || mon_a_reload || mon_rb_land) || mon_bnd)
      else chk_imm_errors <= chk_imm_errors + 1;
      i_prop_take_alone :
      assert (!(mon_prop_take && mon_a_reload))
      else chk_imm_errors <= chk_imm_errors + 1;
      i_prop_in_time :
      assert (!mon_bnd || !mon_prop_busy)
      else chk_imm_errors <= chk_imm_errors + 1;
      i_wr_off_boundary :
      assert (!chk_wr || !mon_bnd)
      else chk_imm_errors <= chk_imm_errors + 1;
      i_wr_before_prop :
      assert (!chk_wr || (!mon_prop_busy && !mon_prop_ready))
      else chk_imm_errors <= chk_imm_errors + 1;
      i_prop_once :
      assert (!adapt_prop || !chk_prop_open)
      else chk_imm_errors <= chk_imm_errors + 1;
      i_commit_takes_shadow :
      assert (!mon_commit_done || (mon_bank_a == chk_keep(chk_shadow_q)))
      else chk_imm_errors <= chk_imm_errors + 1;
      i_refused_keeps_a :
      assert (!mon_commit_refused || (mon_bank_a == chk_bank_a_q) || evt_project || evt_reject ||
              chk_take_q)
      else chk_imm_errors <= chk_imm_errors + 1;
      i_commit_exclusive :
      assert (!(mon_commit_done && mon_commit_refused))
      else chk_imm_errors <= chk_imm_errors + 1;
      i_commit_alone :
      assert (!chk_commit_result || (!mon_rollback_done && !mon_capture_done && !mon_rmax_done))
      else chk_imm_errors <= chk_imm_errors + 1;
      i_pulses_single :
      assert ((chk_pulses & chk_pulses_q) == '0)
      else chk_imm_errors <= chk_imm_errors + 1;
      i_commit_follows :
      assert (!chk_commit_result || (chk_commit_pend_q && mon_commit_pend))
      else chk_imm_errors <= chk_imm_errors + 1;
      i_capture_follows :
      assert (!mon_capture_done || (chk_capture_pend_q && mon_capture_pend))
      else chk_imm_errors <= chk_imm_errors + 1;
      i_rollback_follows :
      assert (!mon_rollback_done || (chk_rollback_pend_q && mon_rollback_pend))
      else chk_imm_errors <= chk_imm_errors + 1;
      i_rmax_follows :
      assert (!mon_rmax_done || (chk_rmax_pend_q && mon_rmax_pend))
      else chk_imm_errors <= chk_imm_errors + 1;
      i_commit_raises :
      assert (!chk_commit_req_q || mon_commit_pend)
      else chk_imm_errors <= chk_imm_errors + 1;
      i_capture_raises :
      assert (!chk_capture_req_q || mon_capture_pend)
      else chk_imm_errors <= chk_imm_errors + 1;
      i_rollback_raises :
      assert (!chk_rollback_req_q || mon_rollback_pend)
      else chk_imm_errors <= chk_imm_errors + 1;
      i_rmax_raises :
      assert (!chk_rmax_wr_q || mon_rmax_pend)
      else chk_imm_errors <= chk_imm_errors + 1;
      i_commit_pend_falls :
      assert (!(chk_commit_pend_q && !mon_commit_pend) || chk_commit_result_q)
      else chk_imm_errors <= chk_imm_errors + 1;
      i_capture_pend_falls :
      assert (!(chk_capture_pend_q && !mon_capture_pend) || chk_capture_done_q)
      else chk_imm_errors <= chk_imm_errors + 1;
      i_rollback_pend_falls :
      assert (!(chk_rollback_pend_q && !mon_rollback_pend) || chk_rollback_done_q || chk_restart_q)
      else chk_imm_errors <= chk_imm_errors + 1;
      i_rmax_pend_falls :
      assert (!(chk_rmax_pend_q && !mon_rmax_pend) || chk_rmax_done_q)
      else chk_imm_errors <= chk_imm_errors + 1;
    end
  end

endmodule

bind pk_mon pk_mon_chk #(
    .BIQUAD_ENABLE(BIQUAD_ENABLE),
    .WR_LANES     (WR_LANES)
) u_mon_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .dp_restart        (dp_restart),
    .tr_sym_pre        (tr_sym_pre),
    .regs_shadow       (regs_shadow),
    .regs_commit_req   (regs_commit_req),
    .regs_capture_req  (regs_capture_req),
    .regs_rollback_req (regs_rollback_req),
    .regs_rmax_wr      (regs_rmax_wr),
    .seq_rollback_req  (seq_rollback_req),
    .adapt_wr_en       (adapt_wr_en),
    .adapt_prop        (adapt_prop),
    .mon_bank_a        (mon_bank_a),
    .mon_bank_p        (u_bank.mon_bank_p),
    .mon_bank_c        (u_bank.mon_bank_c),
    .mon_bank_g        (u_bank.mon_bank_g),
    .mon_snap_full     (mon_snap_full),
    .mon_rmax          (mon_rmax),
    .mon_commit_pend   (mon_commit_pend),
    .mon_capture_pend  (mon_capture_pend),
    .mon_rollback_pend (mon_rollback_pend),
    .mon_rmax_pend     (mon_rmax_pend),
    .mon_commit_done   (mon_commit_done),
    .mon_commit_refused(mon_commit_refused),
    .mon_capture_done  (mon_capture_done),
    .mon_rollback_done (mon_rollback_done),
    .mon_rmax_done     (mon_rmax_done),
    .mon_snap_valid    (mon_snap_valid),
    .mon_bnd           (mon_bnd),
    .mon_rb_land       (mon_rb_land),
    .mon_prop_take     (mon_prop_take),
    .mon_a_reload      (mon_a_reload),
    .evt_project       (evt_project),
    .evt_reject        (evt_reject),
    .mon_prop_busy     (|u_prop.mon_stage_q),
    .mon_prop_ready    (mon_prop_ready),
    .mon_prop_due      (mon_prop_due),
    .mon_prop_drop     (mon_prop_drop),
    .mon_prop_poles    (mon_prop_poles)
);
