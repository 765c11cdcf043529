// SECDED decoder
module lpps_secded_dec #(
    parameter DATA_W = 512,
    parameter ECC_W  = 11
) (
    input  wire [DATA_W+ECC_W-1:0] code,
    output wire [DATA_W-1:0]       data,
    output wire [ECC_W-1:0]        syndrome,
    output wire                    err_single,
    output wire                    err_double
);

endmodule
