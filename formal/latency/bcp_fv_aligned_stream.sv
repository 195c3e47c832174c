`include "bcp_defines.vh"

module bcp_fv_aligned_stream (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         s_valid,
    input  wire [`BCP_WORD_INDEX_W-1:0] s_index,
    output wire                         started,
    output wire                         word0
);

  localparam [`BCP_WORD_INDEX_W-1:0] LAST_WORD = `BCP_WORDS_PER_XING - 1;

  // reset in the first cycle
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (!rst_n);
  end

  // words 0 to 9 back to back, a new crossing only after word 9
  reg                         busy_reg;
  reg [`BCP_WORD_INDEX_W-1:0] next_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      next_reg <= {`BCP_WORD_INDEX_W{1'b0}};
    end else if (s_valid) begin
      busy_reg <= s_index != LAST_WORD;
      next_reg <= s_index + 1'b1;
    end
  end

  always @(*) begin
    if (rst_n && busy_reg) assume (s_valid && s_index == next_reg);
    if (rst_n && !busy_reg && s_valid) assume (s_index == 0);
  end

  assign started = started_reg;
  assign word0   = rst_n && s_valid && s_index == 0;

endmodule
