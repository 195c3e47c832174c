`include "bcp_defines.vh"

module bcp_readout_pipe_side (
    input wire clk,
    input wire rst_n,

    input wire                   s_valid,
    input wire                   s_sof,
    input wire [`BCP_WORD_W-1:0] s_data,

    output wire [`BCP_SIDE_ROW_BITS-1:0] m_row,
    output wire                          m_last
);

  reg [`BCP_SIDE_ROW_BITS-1:0] stage_reg;
  reg [`BCP_WORD_INDEX_W-1:0] index_reg;
  integer word;

  // Index 0 is outside a frame and only a sof leaves it, so words before
  // the first sof or after word 9 are neither staged nor written.
  always @(posedge clk) begin
    if (!rst_n) begin
      index_reg <= {`BCP_WORD_INDEX_W{1'b0}};
    end else if (s_valid) begin
      if (s_sof) begin
        index_reg <= 4'd1;
      end else if (m_last) begin
        index_reg <= 4'd0;
      end else if (index_reg != 4'd0) begin
        index_reg <= index_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      if (s_sof) begin
        stage_reg[0+:`BCP_WORD_W] <= s_data;
      end else begin
        for (word = 1; word < `BCP_SIDE_ROW_WORDS; word = word + 1) begin
          if (index_reg == word[`BCP_WORD_INDEX_W-1:0]) begin
            stage_reg[word*`BCP_WORD_W+:`BCP_WORD_W] <= s_data;
          end
        end
      end
    end
  end

  assign m_last = s_valid && !s_sof && (index_reg == `BCP_WORDS_PER_XING - 1);
  assign m_row  = stage_reg;

endmodule
