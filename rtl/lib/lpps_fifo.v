// Synchronous FIFO
module lpps_fifo #(
    parameter DEPTH = 4,
    parameter WIDTH = 32,
    parameter CW    = $clog2(DEPTH + 1)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [CW-1:0]    count
);

endmodule
