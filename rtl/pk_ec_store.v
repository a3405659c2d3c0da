// Echo coefficient register file with a six-word row port and a one-word port.
module pk_ec_store (
    clk,
    rst_n,
    row_rd_en,
    row_rd_row,
    row_rd_data,
    row_wr_en,
    row_wr_row,
    row_wr_data,
    word_rd_en,
    word_rd_idx,
    word_rd_data,
    word_wr_en,
    word_wr_idx,
    word_wr_data
);

  `include "pk_defs.vh"

  localparam integer WORDS = PK_EC_PHASES * PK_EC_TAPS;
  localparam integer ROWS = PK_EC_PHASES * PK_EC_STEPS;
  localparam integer ROW_BITS = PK_EC_LANES * PK_EC_CW;
  localparam integer STORE_BITS = WORDS * PK_EC_CW;

  input wire clk;
  input wire rst_n;
  input wire row_rd_en;
  input wire [PK_EC_ROW_W-1:0] row_rd_row;
  output wire [ROW_BITS-1:0] row_rd_data;
  input wire row_wr_en;
  input wire [PK_EC_ROW_W-1:0] row_wr_row;
  input wire [ROW_BITS-1:0] row_wr_data;
  input wire word_rd_en;
  input wire [PK_EC_IDX_W-1:0] word_rd_idx;
  output wire [PK_EC_CW-1:0] word_rd_data;
  input wire word_wr_en;
  input wire [PK_EC_IDX_W-1:0] word_wr_idx;
  input wire [PK_EC_CW-1:0] word_wr_data;

  reg  [STORE_BITS-1:0] store_q;
  wire [  PK_EC_CW-1:0] store_next       [0:WORDS-1];  // contents after this cycle's writes
  wire [  ROW_BITS-1:0] store_row_next   [ 0:ROWS-1];
  reg  [  ROW_BITS-1:0] store_row_rd_q;
  reg  [  PK_EC_CW-1:0] store_word_rd_q;
  wire                  store_word_rd_ok;

  // WRITE PORTS
  // The word port is applied after the row port, so an APB write wins over an update of the same edge.
  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      localparam integer ROW = word / PK_EC_LANES;
      localparam integer LANE = word % PK_EC_LANES;
      localparam [PK_EC_ROW_W-1:0] ROW_ID = ROW[PK_EC_ROW_W-1:0];
      localparam [PK_EC_IDX_W-1:0] WORD_ID = word[PK_EC_IDX_W-1:0];

      wire row_hit = row_wr_en && (row_wr_row == ROW_ID);
      wire word_hit = word_wr_en && (word_wr_idx == WORD_ID);

      assign store_next[word] = word_hit ? word_wr_data :
          row_hit ? row_wr_data[LANE*PK_EC_CW+:PK_EC_CW] : store_q[word*PK_EC_CW+:PK_EC_CW];
    end
  endgenerate

  integer index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_q <= {STORE_BITS{1'b0}};
    end else begin
      for (index = 0; index < WORDS; index = index + 1) begin
        store_q[index*PK_EC_CW+:PK_EC_CW] <= store_next[index];
      end
    end
  end

  // READ PORTS, WRITE FIRST
  genvar row;
  genvar lane;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (lane = 0; lane < PK_EC_LANES; lane = lane + 1) begin : g_lane
        assign store_row_next[row][lane*PK_EC_CW+:PK_EC_CW] = store_next[row*PK_EC_LANES+lane];
      end
    end
  endgenerate

  assign store_word_rd_ok = word_rd_idx < WORDS[PK_EC_IDX_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_row_rd_q  <= {ROW_BITS{1'b0}};
      store_word_rd_q <= {PK_EC_CW{1'b0}};
    end else begin
      if (row_rd_en) begin
        store_row_rd_q <= store_row_next[row_rd_row];
      end
      if (word_rd_en) begin
        store_word_rd_q <= store_word_rd_ok ? store_next[word_rd_idx] : {PK_EC_CW{1'b0}};
      end
    end
  end

  assign row_rd_data  = store_row_rd_q;
  assign word_rd_data = store_word_rd_q;

endmodule
