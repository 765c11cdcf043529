// One-read one-write RAM wrapper
module lpps_ram_1r1w #(
    parameter DEPTH = 2048,
    parameter WIDTH = 32,
    parameter AW    = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             rd_en,
    input  wire [AW-1:0]    rd_addr,
    output wire [WIDTH-1:0] rd_data,
    input  wire             wr_en,
    input  wire [AW-1:0]    wr_addr,
    input  wire [WIDTH-1:0] wr_data
);

endmodule
