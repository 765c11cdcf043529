// Single-port RAM wrapper
module lpps_ram_sp #(
    parameter DEPTH = 1024,
    parameter WIDTH = 523,
    parameter AW    = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             en,
    input  wire             we,
    input  wire [AW-1:0]    addr,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

endmodule
