// Shadow coefficient bank S, written by software and loaded from bank A by a capture.
module pk_regs_shadow #(
    parameter integer BIQUAD_ENABLE = 1
) (
    clk,
    rst_n,
    shadow_wr_en,
    shadow_wr_index,
    shadow_wr_data,
    shadow_capture,
    shadow_bank_in,
    shadow_bank
);

  `include "pk_defs.vh"

  localparam integer INDEX_W = $clog2(PK_BANK_WORDS);
  localparam integer GB_WORD = PK_BK_GAIN + 2;

  input wire clk;
  input wire rst_n;
  input wire shadow_wr_en;
  input wire [INDEX_W-1:0] shadow_wr_index;
  input wire [PK_WORD_W-1:0] shadow_wr_data;
  input wire shadow_capture;
  // Without the biquad, words gb, a1 and a2 of bank A are zero and not stored here.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PK_BANK_W-1:0] shadow_bank_in;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [PK_BANK_W-1:0] shadow_bank;

  genvar word;

  // WORD STORE
  generate
    for (word = 0; word < PK_BANK_WORDS; word = word + 1) begin : g_word
      localparam [INDEX_W-1:0] WORD_INDEX = word;

      if ((BIQUAD_ENABLE == 0) &&
          ((word == GB_WORD) || (word == PK_BK_A1) || (word == PK_BK_A2))) begin : g_absent
        assign shadow_bank[word*PK_WORD_W+:PK_WORD_W] = {PK_WORD_W{1'b0}};
      end else begin : g_kept
        reg [PK_WORD_W-1:0] word_q;

        // A capture and an accepted write never meet, because writes are refused around it.
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            word_q <= {PK_WORD_W{1'b0}};
          end else if (shadow_capture) begin
            word_q <= shadow_bank_in[word*PK_WORD_W+:PK_WORD_W];
          end else if (shadow_wr_en && (shadow_wr_index == WORD_INDEX)) begin
            word_q <= shadow_wr_data;
          end
        end

        assign shadow_bank[word*PK_WORD_W+:PK_WORD_W] = word_q;
      end
    end
  endgenerate

endmodule
