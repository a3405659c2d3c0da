// Local transmitter sending one symbol every 32 cycles, with strobe faults on request.
module pk_tx_bfm (
    input  wire       clk,
    output reg        tx_strobe,
    output reg  [2:0] tx_symbol
);

  bit running = 0;
  int phase = 0;
  int skip_left = 0;
  longint extra_at = -1;
  int unsigned rng = 32'h1234_5678;
  longint cycle = 0;
  int sent = 0;

  initial begin
    tx_strobe = 0;
    tx_symbol = 0;
  end

  function int unsigned next_rand();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  always @(posedge clk) begin
    bit on_grid;
    cycle <= cycle + 1;
    on_grid = running && ((cycle + 1) % 32 == phase);
    if (on_grid && skip_left > 0) begin
      skip_left <= skip_left - 1;
      on_grid = 0;
    end
    if (on_grid || extra_at == cycle + 1) begin
      tx_strobe <= 1;
      tx_symbol <= 3'(next_rand());
      sent <= sent + 1;
    end else begin
      tx_strobe <= 0;
    end
  end

  // CONTROL
  task automatic start(input int strobe_phase, input int unsigned seed = 1);
    phase = strobe_phase % 32;
    rng = (seed == 0) ? 32'h1234_5678 : seed;
    running = 1;
  endtask

  task automatic stop();
    running = 0;
  endtask

  task automatic skip(input int n);
    skip_left += n;
  endtask

  task automatic extra(input longint at_cycle);
    extra_at = at_cycle;
  endtask

endmodule
