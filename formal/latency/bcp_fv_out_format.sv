`include "bcp_defines.vh"

module bcp_fv_out_format (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         s_valid,
    input wire [   `BCP_OBJECTS_W-1:0] s_objects,
    input wire [     `BCP_MULTS_W-1:0] s_mults,
    input wire                         s_overflow,
    input wire [     `BCP_BUNCH_W-1:0] s_bunch,
    input wire [       `BCP_SEQ_W-1:0] s_seq,
    input wire                         s_token,
    input wire [`BCP_ZEROED_ALL_W-1:0] s_zeroed,

    input wire                        s_jet_valid,
    input wire [     `BCP_JETS_W-1:0] s_jets,
    input wire [`BCP_JET_MULTS_W-1:0] s_jet_mults,
    input wire                        s_jet_overflow,
    input wire                        s_energy_valid,
    input wire [`BCP_ENERGY_ET_W-1:0] s_energy_et,
    input wire [`BCP_ENERGY_XY_W-1:0] s_energy_ex,
    input wire [`BCP_ENERGY_XY_W-1:0] s_energy_ey,
    input wire                        s_energy_sat
);

  localparam WORDS = `BCP_WORDS_PER_XING;
  localparam LATENCY = 1;
  localparam DEPTH = LATENCY + WORDS - 1;
  localparam HISTORY = LATENCY + WORDS;

  wire [`BCP_WORD_W-1:0] m_result_data;
  wire                   m_result_valid;
  wire                   m_result_sof;
  wire [ `BCP_SEQ_W-1:0] m_result_seq;
  wire                   commit_done;
  wire [`BCP_WORD_W-1:0] m_jet_data;
  wire                   m_jet_valid;
  wire                   m_jet_sof;

  bcp_out_format dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (s_valid),
      .s_objects     (s_objects),
      .s_mults       (s_mults),
      .s_overflow    (s_overflow),
      .s_bunch       (s_bunch),
      .s_seq         (s_seq),
      .s_token       (s_token),
      .s_zeroed      (s_zeroed),
      .s_jet_valid   (s_jet_valid),
      .s_jets        (s_jets),
      .s_jet_mults   (s_jet_mults),
      .s_jet_overflow(s_jet_overflow),
      .s_energy_valid(s_energy_valid),
      .s_energy_et   (s_energy_et),
      .s_energy_ex   (s_energy_ex),
      .s_energy_ey   (s_energy_ey),
      .s_energy_sat  (s_energy_sat),
      .m_result_data (m_result_data),
      .m_result_valid(m_result_valid),
      .m_result_sof  (m_result_sof),
      .m_result_seq  (m_result_seq),
      .commit_done   (commit_done),
      .m_jet_data    (m_jet_data),
      .m_jet_valid   (m_jet_valid),
      .m_jet_sof     (m_jet_sof)
  );

  // reset in the first cycle
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (!rst_n);
  end

  // input spacing
  reg [3:0] since_reg;

  always @(posedge clk) begin
    if (!rst_n) since_reg <= WORDS;
    else if (s_valid) since_reg <= 4'd1;
    else if (since_reg < WORDS) since_reg <= since_reg + 4'd1;
  end

  // jets and energy sums come with the objects
  always @(*) begin
    if (rst_n && s_valid) assume (since_reg >= WORDS);
    assume (s_jet_valid == s_valid && s_energy_valid == s_valid);
  end

  // input history, cleared by reset
  reg [HISTORY:1] history_reg;

  always @(posedge clk) begin
    history_reg <= {history_reg[HISTORY-1:1], rst_n && s_valid} & {HISTORY{rst_n}};
  end

  always @(*) begin
    if (started_reg) begin
      assert (m_result_sof == history_reg[LATENCY]);
      assert (m_result_valid == |history_reg[DEPTH:LATENCY]);
      assert (m_jet_sof == history_reg[LATENCY]);
      assert (m_jet_valid == |history_reg[DEPTH:LATENCY]);
      cover (m_result_sof && history_reg[LATENCY+WORDS]);
    end
  end

endmodule
