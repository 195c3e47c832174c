module bcp_tb_checkers (
    input logic clk
);
endmodule
