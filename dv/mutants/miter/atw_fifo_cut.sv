// Synchronous FIFO with free outputs, for the equivalence miters.
module atw_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input                        clk,
    input                        rst_n,
    input                        s_valid,
    output                       s_ready,
    input  [          WIDTH-1:0] s_data,
    output                       m_valid,
    input                        m_ready,
    output [          WIDTH-1:0] m_data,
    output [$clog2(DEPTH+1)-1:0] level
);

  (* anyseq *) wire [WIDTH+$clog2(DEPTH+1)+1:0] free_result;

  assign {s_ready, m_valid, m_data, level} = free_result;

endmodule
