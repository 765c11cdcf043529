// Round-robin search: the first request at or after the start index, wrapping
module lpps_rr_pick #(
    parameter WIDTH = 16,
    parameter IW    = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  wire [WIDTH-1:0] request,
    input  wire [   IW-1:0] start,
    output wire [   IW-1:0] index,
    output wire             found
);

  localparam [WIDTH-1:0] ONE = 1;

  wire    [WIDTH-1:0] upper;
  wire    [WIDTH-1:0] pick;
  wire    [WIDTH-1:0] lowest;
  reg     [   IW-1:0] lowest_index;
  integer             bit_index;

  assign upper  = request & ({WIDTH{1'b1}} << start);
  assign pick   = (|upper) ? upper : request;
  assign lowest = pick & (~pick + ONE);

  // One-hot to index, an OR of the set bit's position
  always @(*) begin
    lowest_index = {IW{1'b0}};
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
      if (lowest[bit_index]) begin
        lowest_index = lowest_index | bit_index[IW-1:0];
      end
    end
  end

  assign index = lowest_index;
  assign found = |request;

endmodule
