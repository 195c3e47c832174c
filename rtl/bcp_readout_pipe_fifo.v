`include "bcp_defines.vh"

// show-ahead fifo; the head sits on the ram read data while it is fresh and in
// a holding register afterwards, because the ram does not promise to hold it
module bcp_readout_pipe_fifo #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input wire clk,
    input wire rst_n,

    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire [WIDTH-1:0] head,
    output wire             head_valid,
    output wire [ ADDR_W:0] stored,
    output wire             full
);

  reg  [ADDR_W-1:0] wr_ptr_reg;
  reg  [ADDR_W-1:0] wr_ptr_next;
  reg  [ADDR_W-1:0] rd_ptr_reg;
  reg  [ADDR_W-1:0] rd_ptr_next;
  reg  [  ADDR_W:0] ram_count_reg;
  reg  [  ADDR_W:0] ram_count_next;
  reg               head_valid_reg;
  reg               head_valid_next;
  reg               fresh_reg;
  reg  [ WIDTH-1:0] hold_reg;
  reg               read_en;

  wire [ WIDTH-1:0] rd_data;

  assign head       = fresh_reg ? rd_data : hold_reg;
  assign head_valid = head_valid_reg;
  assign stored     = ram_count_reg + {{ADDR_W{1'b0}}, head_valid_reg};
  assign full       = (ram_count_reg == DEPTH);

  always @(*) begin
    read_en         = (ram_count_reg != 0) && (!head_valid_reg || pop);
    wr_ptr_next     = push ? wr_ptr_reg + 1'b1 : wr_ptr_reg;
    rd_ptr_next     = read_en ? rd_ptr_reg + 1'b1 : rd_ptr_reg;
    ram_count_next  = ram_count_reg + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, read_en};
    head_valid_next = read_en | (head_valid_reg & ~pop);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg     <= {ADDR_W{1'b0}};
      rd_ptr_reg     <= {ADDR_W{1'b0}};
      ram_count_reg  <= {(ADDR_W + 1) {1'b0}};
      head_valid_reg <= 1'b0;
      fresh_reg      <= 1'b0;
    end else begin
      wr_ptr_reg     <= wr_ptr_next;
      rd_ptr_reg     <= rd_ptr_next;
      ram_count_reg  <= ram_count_next;
      head_valid_reg <= head_valid_next;
      fresh_reg      <= read_en;
    end
  end

  always @(posedge clk) begin
    hold_reg <= head;
  end

  bcp_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg),
      .wr_data(push_data),
      .rd_en  (read_en),
      .rd_addr(rd_ptr_reg),
      .rd_data(rd_data)
  );

endmodule
