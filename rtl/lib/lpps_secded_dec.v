// SECDED decoder
//
// Checks and corrects a code word from lpps_secded_enc (same DATA_W and
// ECC_W). The low syndrome bits are the Hamming syndrome, which is the
// position of a single flipped bit, and the top bit is the parity of the whole
// word. Odd parity means one flipped bit, which we correct when it lies in the
// data. Even parity with a non-zero syndrome, or a syndrome that points past
// the last position, is reported as err_double and the data is passed as read.
module lpps_secded_dec #(
    parameter DATA_W = 512,
    parameter ECC_W  = 11
) (
    input  wire [DATA_W+ECC_W-1:0] code,
    output wire [      DATA_W-1:0] data,
    output wire [       ECC_W-1:0] syndrome,
    output wire                    err_single,
    output wire                    err_double
);

  localparam HAMMING_W = ECC_W - 1;
  localparam integer LAST_POSITION = DATA_W + HAMMING_W;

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

  // Hamming position of a data bit
  function [HAMMING_W-1:0] data_position;
    input integer data_bit;
    integer position;
    integer count;
    begin
      data_position = {HAMMING_W{1'b0}};
      count         = 0;
      for (position = 3; count <= data_bit; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          data_position = position[HAMMING_W-1:0];
          count         = count + 1;
        end
      end
    end
  endfunction

  wire [   DATA_W-1:0] data_in;
  wire [HAMMING_W-1:0] hamming_in;
  wire [HAMMING_W-1:0] hamming_syndrome;
  wire                 parity_error;
  wire                 position_valid;

  assign data_in    = code[DATA_W-1:0];
  assign hamming_in = code[DATA_W+:HAMMING_W];

  // Syndrome
  genvar check_bit;
  generate
    for (check_bit = 0; check_bit < HAMMING_W; check_bit = check_bit + 1) begin : g_syndrome
      assign hamming_syndrome[check_bit] = hamming_in[check_bit] ^ (^(data_in & check_mask(
          check_bit
      )));
    end
  endgenerate

  assign parity_error = ^code;
  // Every syndrome names a real position when the code fills its range
  generate
    if (LAST_POSITION >= (1 << HAMMING_W) - 1) begin : g_full_range
      assign position_valid = 1'b1;
    end else begin : g_part_range
      assign position_valid = ({{(32 - HAMMING_W) {1'b0}}, hamming_syndrome} <= LAST_POSITION);
    end
  endgenerate
  assign syndrome   = {parity_error, hamming_syndrome};

  // Flags
  assign err_single = parity_error && position_valid;
  assign err_double = parity_error ? !position_valid : (hamming_syndrome != {HAMMING_W{1'b0}});

  // Correction
  genvar data_bit;
  generate
    for (data_bit = 0; data_bit < DATA_W; data_bit = data_bit + 1) begin : g_correct
      localparam [HAMMING_W-1:0] POSITION = data_position(data_bit);
      assign data[data_bit] = data_in[data_bit] ^ (parity_error && (hamming_syndrome == POSITION));
    end
  endgenerate

endmodule
