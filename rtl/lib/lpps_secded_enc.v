// SECDED encoder
//
// Extended Hamming code over DATA_W data bits. The code word is
// {overall parity, Hamming check bits, data}: data bit j sits at the j-th
// Hamming position that is not a power of two (3, 5, 6, 7, 9, ...), check bit c
// covers the positions with bit c set, and the top bit makes the word parity
// even. ECC_W must be r + 1 for the smallest r with 2^r >= DATA_W + r + 1:
//
//   DATA_W     ECC_W
//   1          3
//   2-4        4
//   5-11       5
//   12-26      6
//   27-57      7
//   58-120     8
//   121-247    9
//   248-502    10
//   503-1013   11
module lpps_secded_enc #(
    parameter DATA_W = 512,
    parameter ECC_W  = 11
) (
    input  wire [      DATA_W-1:0] data,
    output wire [DATA_W+ECC_W-1:0] code
);

  localparam HAMMING_W = ECC_W - 1;

  // Data bits covered by one Hamming check bit
  function [DATA_W-1:0] check_mask;
    input integer check_bit;
    integer position;
    integer data_bit;
    begin
      check_mask = {DATA_W{1'b0}};
      data_bit   = 0;
      for (position = 3; data_bit < DATA_W; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          check_mask[data_bit] = ((position >> check_bit) & 1) == 1;
          data_bit             = data_bit + 1;
        end
      end
    end
  endfunction

  wire [HAMMING_W-1:0] hamming;
  wire                 overall;

  genvar check_bit;
  generate
    for (check_bit = 0; check_bit < HAMMING_W; check_bit = check_bit + 1) begin : g_check
      assign hamming[check_bit] = ^(data & check_mask(check_bit));
    end
  endgenerate

  assign overall = ^{hamming, data};
  assign code    = {overall, hamming, data};

endmodule
