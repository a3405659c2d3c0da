// Write window, proposal and saturation event checks of pk_adapt.

// Word indices are compared with 32-bit layout constants on purpose.
/* verilator lint_off WIDTHEXPAND */

module pk_adapt_chk #(
    parameter int TR_ENABLE = 0,
    parameter int BIQUAD_ENABLE = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        dp_restart,
    input logic        tr_sym_pre,
    input logic        mon_bnd,
    input logic [ 4:0] cfg_cursor,
    input logic        dec_tr_free_q,
    input logic [ 5:0] adapt_wr_en,
    input logic [35:0] adapt_wr_idx,
    input logic        adapt_prop,
    input logic        adapt_sat_evt,
    input logic        mon_prop_take,
    input logic        x_check_q,
    input logic        upd_act_q,
    input logic [ 3:0] upd_ph_q
);

  `include "pk_defs.vh"

  localparam int LANES = 6;
  localparam int AGE_MAX = 255;
  localparam int WRITE_FIRST = 1;
  localparam int WRITE_LAST = 15;
  localparam int PROP_FIRST = 10;
  localparam int PROP_LAST = 16;
  localparam int POLE_READ = 3;  // phase in which the pole slots read A and x

  int unsigned       chk_fail_count = 0;

  // BOUNDARY AGE
  // age is i in cycle b + i after the boundary pulse in cycle b.
  int                age;
  logic              prop_seen;
  logic              sat_seen;
  logic              other_seen;  // a word other than a pole was written
  logic              bnd_valid;
  logic        [7:0] pre_hist;  // bit i: pre i + 1 cycles ago

  always_ff @(posedge clk) begin
    if (!rst_n || dp_restart) begin
      age        <= AGE_MAX;
      prop_seen  <= 1'b0;
      sat_seen   <= 1'b0;
      other_seen <= 1'b0;
      bnd_valid  <= 1'b0;
      pre_hist   <= '0;
    end else begin
      pre_hist <= {pre_hist[6:0], tr_sym_pre};
      if (mon_bnd) begin
        age        <= 1;
        prop_seen  <= 1'b0;
        sat_seen   <= 1'b0;
        other_seen <= 1'b0;
        bnd_valid  <= 1'b1;
      end else begin
        if (age < AGE_MAX) age <= age + 1;
        if (adapt_prop) prop_seen <= 1'b1;
        if (adapt_sat_evt) sat_seen <= 1'b1;
        for (int lane = 0; lane < LANES; lane++) begin
          if (adapt_wr_en[lane] && adapt_wr_idx[lane*6+:6] < PK_BK_P1) other_seen <= 1'b1;
        end
      end
    end
  end

  // WRITE PORT CONTENTS
  logic idx_ok;
  logic idx_unique;
  logic pole_late;
  logic biquad_write;
  logic cursor_write;
  logic b1_write;

  always_comb begin
    idx_ok = 1'b1;
    idx_unique = 1'b1;
    pole_late = 1'b0;
    biquad_write = 1'b0;
    cursor_write = 1'b0;
    b1_write = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (adapt_wr_en[lane]) begin
        if (adapt_wr_idx[lane*6+:6] >= PK_BANK_WORDS) idx_ok = 1'b0;
        if (adapt_wr_idx[lane*6+:6] >= PK_BK_P1 && other_seen) pole_late = 1'b1;
        if (adapt_wr_idx[lane*6+:6] == PK_BK_GAIN + 2 || adapt_wr_idx[lane*6+:6] == PK_BK_A1 ||
            adapt_wr_idx[lane*6+:6] == PK_BK_A2) begin
          biquad_write = 1'b1;
        end
        if (adapt_wr_idx[lane*6+:6] == 6'(cfg_cursor)) cursor_write = 1'b1;
        if (adapt_wr_idx[lane*6+:6] == PK_BK_DFE) b1_write = 1'b1;
        for (int other = lane + 1; other < LANES; other++) begin
          if (adapt_wr_en[other] && adapt_wr_idx[other*6+:6] == adapt_wr_idx[lane*6+:6]) begin
            idx_unique = 1'b0;
          end
        end
      end
    end
  end

  // WRITE WINDOW
  a_write_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_wr_en != '0 |-> !dp_restart && !mon_bnd && bnd_valid &&
      age >= WRITE_FIRST && age <= WRITE_LAST && !prop_seen)
  else begin
    chk_fail_count++;
    $error("P write outside boundary + 1 .. + 15 or after the proposal (age %0d)", age);
  end

  a_write_index :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_wr_en != '0 |-> idx_ok && idx_unique)
  else begin
    chk_fail_count++;
    $error("P write index out of the bank or written twice in one cycle");
  end

  a_pole_first :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_wr_en != '0 |-> !pole_late)
  else begin
    chk_fail_count++;
    $error("pole word written after another word of the same update");
  end

  a_no_biquad_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_wr_en != '0 && BIQUAD_ENABLE == 0 |-> !biquad_write)
  else begin
    chk_fail_count++;
    $error("biquad word written in a build without the biquad");
  end

  // The timing anchor frees both taps. Writes may trail the decision that took the anchor bit,
  // so the holds are checked only until the anchor is first seen on after restart.
  logic tr_free_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tr_free_seen <= 1'b0;
    else if (dp_restart) tr_free_seen <= 1'b0;
    else if (dec_tr_free_q) tr_free_seen <= 1'b1;
  end

  a_cursor_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_wr_en != '0 && TR_ENABLE != 0 && !tr_free_seen && !dec_tr_free_q |-> !cursor_write)
  else begin
    chk_fail_count++;
    $error("cursor tap written with timing recovery built in");
  end

  a_b1_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_wr_en != '0 && TR_ENABLE != 0 && !tr_free_seen && !dec_tr_free_q |-> !b1_write)
  else begin
    chk_fail_count++;
    $error("DFE tap b1 written with timing recovery built in");
  end

  // PROPOSAL
  a_prop_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_prop |-> !dp_restart && !mon_bnd && bnd_valid && age >= PROP_FIRST &&
      age <= PROP_LAST && !prop_seen)
  else begin
    chk_fail_count++;
    $error("adapt_prop outside boundary + 10 .. + 16 or twice for one symbol (age %0d)", age);
  end

  a_prop_alone :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_prop |-> adapt_wr_en == '0)
  else begin
    chk_fail_count++;
    $error("P write in the proposal cycle");
  end

  // SATURATION EVENT
  a_sat_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      adapt_sat_evt |-> !dp_restart && !mon_bnd && !sat_seen)
  else begin
    chk_fail_count++;
    $error("adapt_sat_evt twice for one symbol or during restart");
  end

  // EXTRA POLE BITS
  a_x_check_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      x_check_q |-> $past(mon_bnd && mon_prop_take) && (!upd_act_q || upd_ph_q < POLE_READ))
  else begin
    chk_fail_count++;
    $error("extra pole bits checked against A too late or without a taken proposal");
  end

  // BOUNDARY
  a_bnd_in_window :
  assert property (@(posedge clk) disable iff (!rst_n || dp_restart)
      mon_bnd |-> pre_hist[PK_WIN_LEN-2])
  else begin
    chk_fail_count++;
    $error("mon_bnd not in the last cycle of a window");
  end

endmodule

bind pk_adapt pk_adapt_chk #(
    .TR_ENABLE    (TR_ENABLE),
    .BIQUAD_ENABLE(BIQUAD_ENABLE)
) u_chk (.*);
