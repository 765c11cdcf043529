// Saturating event counter
//
// Adds up to 2**EVENT_W - 1 events a cycle and stops at all ones. The events
// go into the low LOW_W bits, and their carry picks the upper bits or their
// increment, so no carry chain runs the full width. A clearing write loads the
// events of its own cycle beside the adder, which keeps the clear select off
// the carry chain and loses no event.
module lpps_sat_counter #(
    parameter WIDTH   = 32,
    parameter EVENT_W = 1,
    parameter LOW_W   = EVENT_W + 1
) (
    input wire clk,
    input wire rst_n,

    input wire [EVENT_W-1:0] s_events,
    input wire               s_clear,

    output wire [WIDTH-1:0] m_count
);
  localparam HIGH_W = WIDTH - LOW_W;

  reg  [ WIDTH-1:0] count_reg;
  wire [   LOW_W:0] low_sum;
  wire              carry;
  wire [HIGH_W-1:0] high;
  wire [HIGH_W-1:0] high_plus_one;
  wire              full;
  wire [ WIDTH-1:0] count_next;
  wire [ WIDTH-1:0] clear_value;

  // Low bits and carry
  assign low_sum = {1'b0, count_reg[LOW_W-1:0]} + {{(LOW_W + 1 - EVENT_W) {1'b0}}, s_events};
  assign carry = low_sum[LOW_W];

  // Upper bits
  assign high = count_reg[WIDTH-1:LOW_W];
  assign high_plus_one = high + {{(HIGH_W - 1) {1'b0}}, 1'b1};
  assign full = &high;

  assign count_next = (carry && full) ? {WIDTH{1'b1}} :
      {(carry ? high_plus_one : high), low_sum[LOW_W-1:0]};
  assign clear_value = {{(WIDTH - EVENT_W) {1'b0}}, s_events};

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {WIDTH{1'b0}};
    end else if (s_clear) begin
      count_reg <= clear_value;
    end else begin
      count_reg <= count_next;
    end
  end

  assign m_count = count_reg;

endmodule
