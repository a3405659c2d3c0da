// Reset synchronizer: asynchronous assertion, deassertion on the second edge.
module pk_rst_sync (
    clk,
    rst_n,
    rst_n_sync
);

  // PORTS
  input wire clk;
  input wire rst_n;
  output wire rst_n_sync;

  reg [1:0] sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_n_sync = sync_q[1];

endmodule
