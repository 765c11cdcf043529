// Round-robin arbiter
module lpps_rr_arb #(
    parameter N  = 16,
    parameter IW = (N > 1) ? $clog2(N) : 1
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [N-1:0]  req,
    input  wire          advance,
    output wire [N-1:0]  grant,
    output wire [IW-1:0] grant_index,
    output wire          grant_valid
);

endmodule
