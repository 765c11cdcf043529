// Round-robin arbiter
//
// The pointer is kept as a thermometer mask of the requesters at or above it.
// We look for the lowest request inside the mask and, when there is none,
// the lowest request overall. Both searches are parallel-prefix ORs of depth
// log2(N), and the same prefix gives the next mask for free.
module lpps_rr_arb #(
    parameter N  = 16,
    parameter IW = (N > 1) ? $clog2(N) : 1
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [ N-1:0] req,
    input  wire          advance,
    output wire [ N-1:0] grant,
    output wire [IW-1:0] grant_index,
    output wire          grant_valid
);

  localparam LEVELS = (N > 1) ? $clog2(N) : 0;

  // Positions whose index has the given bit set
  function [N-1:0] index_bit_mask;
    input integer bit_pos;
    integer position;
    begin
      for (position = 0; position < N; position = position + 1) begin
        index_bit_mask[position] = ((position >> bit_pos) & 1) == 1;
      end
    end
  endfunction

  reg  [N-1:0] mask_reg;

  wire [N-1:0] masked_req;
  wire [N-1:0] masked_prefix  [0:LEVELS];
  wire [N-1:0] req_prefix     [0:LEVELS];
  wire [N-1:0] masked_below;
  wire [N-1:0] req_below;
  wire         masked_any;
  wire [N-1:0] selected_req;
  wire [N-1:0] selected_below;

  assign masked_req       = req & mask_reg;
  assign masked_prefix[0] = masked_req;
  assign req_prefix[0]    = req;

  // Prefix OR, one doubling per level
  genvar level;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_prefix
      assign masked_prefix[level+1] = masked_prefix[level] | (masked_prefix[level] << (1 << level));
      assign req_prefix[level+1] = req_prefix[level] | (req_prefix[level] << (1 << level));
    end
  endgenerate

  // Requests strictly below each position
  generate
    if (N > 1) begin : g_below
      assign masked_below = {masked_prefix[LEVELS][N-2:0], 1'b0};
      assign req_below    = {req_prefix[LEVELS][N-2:0], 1'b0};
    end else begin : g_single
      wire unused_prefix;

      assign masked_below  = 1'b0;
      assign req_below     = 1'b0;
      assign unused_prefix = req_prefix[LEVELS][0];
    end
  endgenerate

  assign masked_any     = masked_prefix[LEVELS][N-1];

  assign selected_req   = masked_any ? masked_req : req;
  assign selected_below = masked_any ? masked_below : req_below;

  // Grant
  assign grant          = selected_req & ~selected_below;
  assign grant_valid    = |req;

  genvar index_bit;
  generate
    for (index_bit = 0; index_bit < IW; index_bit = index_bit + 1) begin : g_index
      assign grant_index[index_bit] = |(grant & index_bit_mask(index_bit));
    end
  endgenerate

  // Pointer moves past the winner, which is the set of positions above it
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else if (advance && grant_valid) begin
      mask_reg <= selected_below;
    end
  end

endmodule
