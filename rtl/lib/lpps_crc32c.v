// CRC-32C next state over one input word
//
// Reflected CRC-32C (polynomial 0x1EDC6F41), the input taken from bit 0
// upward as a serial CRC would shift it in. The caller seeds the state with
// 0xFFFFFFFF and inverts the final state. Each output bit is the parity of a
// fixed set of input and state bits, and the constant function below finds
// those sets at elaboration by running the serial CRC on masks.
module lpps_crc32c #(
    parameter DATA_W = 168
) (
    input  wire [      31:0] crc_in,
    input  wire [DATA_W-1:0] data,
    output wire [      31:0] crc_out
);

  localparam CRC_W = 32;
  localparam IN_W = DATA_W + CRC_W;
  localparam [CRC_W-1:0] POLY_REFLECTED = 32'h82F63B78;

  // Row j: the data and state bits whose parity is output bit j
  function [CRC_W*IN_W-1:0] xor_matrix;
    input integer width;
    reg [CRC_W*IN_W-1:0] state;
    reg [IN_W-1:0] feedback;
    integer bit_index;
    integer state_bit;
    begin
      state = {CRC_W * IN_W{1'b0}};
      for (state_bit = 0; state_bit < CRC_W; state_bit = state_bit + 1) begin
        state[state_bit*IN_W+DATA_W+state_bit] = 1'b1;
      end

      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
        feedback = state[0+:IN_W];
        feedback[bit_index] = !feedback[bit_index];
        state = state >> IN_W;
        for (state_bit = 0; state_bit < CRC_W; state_bit = state_bit + 1) begin
          if (POLY_REFLECTED[state_bit]) begin
            state[state_bit*IN_W+:IN_W] = state[state_bit*IN_W+:IN_W] ^ feedback;
          end
        end
      end

      xor_matrix = state;
    end
  endfunction

  localparam [CRC_W*IN_W-1:0] MATRIX = xor_matrix(DATA_W);

  wire [IN_W-1:0] inputs;

  assign inputs = {crc_in, data};

  genvar out_bit;
  generate
    for (out_bit = 0; out_bit < CRC_W; out_bit = out_bit + 1) begin : g_out
      assign crc_out[out_bit] = ^(inputs & MATRIX[out_bit*IN_W+:IN_W]);
    end
  endgenerate

endmodule
