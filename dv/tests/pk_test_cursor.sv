// CURSOR POSITIONS AND TAP MASKS

task automatic test_cursor_masks();
  int cursors[5] = '{0, 1, 7, 16, 31};
  // access cycle of a mask write, relative to the last window cycle of a symbol
  int offsets[7] = '{-9, -8, -7, -1, 0, 1, -20};
  bit [31:0] d;
  src_init(27, 0.002);
  u_tx.start(3, seed);
  reset_dut();
  foreach (cursors[i]) begin
    configure_link(cursors[i]);
    wr(R_FFE_MASK, 32'hFFFF_FFFF);
    wr(R_DFE_MASK, 32'h0000_FFFF);
    qrd(R_CURSOR, d);
    start_link(400);
    wait_decisions(40);
    for (int r = 0; r < 14; r++) begin
      longint b = model.next_bound(cyc + 30);
      bit [31:0] m = $urandom;
      u_apb.align_access(b + offsets[r%7]);
      if (r % 2 == 0) wr(R_FFE_MASK, m | (32'd1 << cursors[i]));
      else wr(R_DFE_MASK, m);
      wait_decisions(3);
    end
    qrd(R_FFE_MASK, d);
    qrd(R_DFE_MASK, d);
    wr(R_FFE_MASK, 32'hFFFF_FFFF);
    wr(R_DFE_MASK, 32'h0000_FFFF);
    wait_decisions(50 * len_scale);
  end

  // masks written while restart holds reach the datapath at once
  wr(R_CTRL, CTRL_HOLD);
  wr(R_FFE_MASK, 32'h0F0F_FFFF);
  wr(R_DFE_MASK, 32'h0000_00FF);
  wr(R_CURSOR, 5);
  start_link(400);
  wait_decisions(60);
  min_decisions = 600;
endtask
