// Reset synchronizer: asynchronous assertion, deassertion on the second edge.
module pk_rst_sync (
    clk,
    rst_n,
    test_mode,
    rst_n_sync
);

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire test_mode;
  output wire rst_n_sync;

  reg [1:0] sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  // Scan takes the pin straight to every asynchronous reset, so the tester
  // controls release without the two-edge delay.
  assign rst_n_sync = test_mode ? rst_n : sync_q[1];

endmodule
