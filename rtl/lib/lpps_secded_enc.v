// SECDED encoder
module lpps_secded_enc #(
    parameter DATA_W = 512,
    parameter ECC_W  = 11
) (
    input  wire [DATA_W-1:0]       data,
    output wire [DATA_W+ECC_W-1:0] code
);

endmodule
