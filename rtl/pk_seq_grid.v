// Strobe grid of one stream: taken, dropped and inserted strobes and the watchdog.
module pk_seq_grid #(
    parameter integer PERIOD = 16,
    parameter integer WDOG   = 32,
    parameter integer DATA_W = 12
) (
    clk,
    rst_n,
    dp_restart,
    in_strobe,
    in_data,
    seq_valid_s1,
    seq_data_s1,
    seq_missing_s1,
    seq_spacing_evt,
    seq_missing_evt,
    seq_wdog_evt,
    seq_wdog_active,
    seq_wdog_next
);

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire dp_restart;
  input wire in_strobe;
  input wire [DATA_W-1:0] in_data;
  output reg seq_valid_s1;
  output reg [DATA_W-1:0] seq_data_s1;
  output reg seq_missing_s1;
  output reg seq_spacing_evt;
  output reg seq_missing_evt;
  output reg seq_wdog_evt;
  output reg seq_wdog_active;
  output wire seq_wdog_next;

  localparam integer PHASE_W = $clog2(PERIOD);
  localparam integer WDOG_W = $clog2(WDOG);
  localparam integer PHASE_END = PERIOD - 1;
  localparam integer WDOG_END = WDOG - 1;
  localparam [PHASE_W-1:0] PHASE_LAST = PHASE_END[PHASE_W-1:0];
  localparam [PHASE_W-1:0] PHASE_FIRST = 1;
  localparam [WDOG_W-1:0] WDOG_LAST = WDOG_END[WDOG_W-1:0];

  reg grid_set_q;
  reg [PHASE_W-1:0] grid_phase_q;  // cycles since the last grid point
  reg [WDOG_W-1:0] wdog_count_q;  // cycles since the last taken strobe, less one

  // STROBE CLASSES
  wire grid_point = grid_set_q && (grid_phase_q == {PHASE_W{1'b0}});
  wire strobe_take = !dp_restart && in_strobe && (!grid_set_q || grid_point);
  wire strobe_drop = !dp_restart && in_strobe && grid_set_q && !grid_point;
  wire strobe_insert = !dp_restart && grid_point && !in_strobe;
  wire wdog_fire = !dp_restart && !strobe_take && !seq_wdog_active && (wdog_count_q == WDOG_LAST);

  // GRID
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_set_q   <= 1'b0;
      grid_phase_q <= {PHASE_W{1'b0}};
    end else if (dp_restart) begin
      grid_set_q   <= 1'b0;
      grid_phase_q <= {PHASE_W{1'b0}};
    end else if (!grid_set_q) begin
      grid_set_q   <= strobe_take;
      grid_phase_q <= strobe_take ? PHASE_FIRST : {PHASE_W{1'b0}};
    end else if (grid_phase_q == PHASE_LAST) begin
      grid_phase_q <= {PHASE_W{1'b0}};
    end else begin
      grid_phase_q <= grid_phase_q + PHASE_FIRST;
    end
  end

  // OUTPUT REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_valid_s1    <= 1'b0;
      seq_data_s1     <= {DATA_W{1'b0}};
      seq_missing_s1  <= 1'b0;
      seq_spacing_evt <= 1'b0;
      seq_missing_evt <= 1'b0;
    end else begin
      seq_valid_s1    <= strobe_take || strobe_insert;
      seq_data_s1     <= strobe_take ? in_data : {DATA_W{1'b0}};
      seq_missing_s1  <= strobe_insert;
      seq_spacing_evt <= strobe_drop;
      seq_missing_evt <= strobe_insert;
    end
  end

  // WATCHDOG
  // A restart counts as a strobe taken in its last cycle, so the count starts over after it.
  // The next state goes out too, so that lock can fall from its own register.
  assign seq_wdog_next = !(dp_restart || strobe_take) && (wdog_fire || seq_wdog_active);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdog_count_q    <= {WDOG_W{1'b0}};
      seq_wdog_evt    <= 1'b0;
      seq_wdog_active <= 1'b0;
    end else begin
      seq_wdog_evt    <= wdog_fire;
      seq_wdog_active <= seq_wdog_next;
      if (dp_restart || strobe_take) begin
        wdog_count_q <= {WDOG_W{1'b0}};
      end else if (!wdog_fire && !seq_wdog_active) begin
        wdog_count_q <= wdog_count_q + 1'b1;
      end
    end
  end

endmodule
