// Shared egress store accounting of one output
//
// Every class draws on the output's store of EBUF_CELLS cells. We keep the
// settled cells in use per class, the applied minimums, and for each class
// two headrooms that the next cycle's fit check compares against: room under
// the cap, and room in the store once every other class has its claim (the
// larger of its cells in use and its applied minimum). The grant being
// presented is taken off both, so a fit check is one subtraction and a
// compare. A raised minimum waits for a cycle without a grant decision in
// which the claims with every pending minimum fit the store.
`include "lpps_defs.vh"

module lpps_ecred_store #(
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter EBUF_CELLS  = `LPPS_EBUF_CELLS,
    parameter LMAX        = `LPPS_LMAX,
    parameter ROOM_W      = `LPPS_CNT_W + 3
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_CLASSES*`LPPS_CNT_W-1:0] cfg_pool_min,
    input wire [NUM_CLASSES*`LPPS_CNT_W-1:0] cfg_pool_cap,

    input wire [NUM_CLASSES-1:0] grant_valid,
    input wire [`LPPS_LEN_W-1:0] grant_len,

    input wire [            NUM_CLASSES-1:0] decide,
    input wire [NUM_CLASSES*`LPPS_LEN_W-1:0] choice_len,

    input wire                     s_ret_valid,
    input wire [`LPPS_CLASS_W-1:0] s_ret_class,

    output wire [NUM_CLASSES*ROOM_W-1:0] cap_slack,
    output wire [NUM_CLASSES*ROOM_W-1:0] store_slack
);

  localparam CNT_W = `LPPS_CNT_W;
  localparam LEN_W = `LPPS_LEN_W;
  localparam USE_W = $clog2(EBUF_CELLS + 1);
  localparam [ROOM_W-1:0] STORE = EBUF_CELLS;
  localparam integer RESET_ROOM_INT = EBUF_CELLS - (NUM_CLASSES - 1) * LMAX;
  localparam [ROOM_W-1:0] RESET_ROOM = RESET_ROOM_INT[ROOM_W-1:0];
  localparam [CNT_W-1:0] RESET_MIN = LMAX;

  function [ROOM_W-1:0] widen_count;
    input [CNT_W-1:0] value;
    begin
      widen_count = {{(ROOM_W - CNT_W) {1'b0}}, value};
    end
  endfunction

  function [ROOM_W-1:0] widen_len;
    input [LEN_W-1:0] value;
    begin
      widen_len = {{(ROOM_W - LEN_W) {1'b0}}, value};
    end
  endfunction

  function [ROOM_W-1:0] widen_use;
    input [USE_W-1:0] value;
    begin
      widen_use = {{(ROOM_W - USE_W) {1'b0}}, value};
    end
  endfunction

  // Configuration as sampled, one cycle after the port
  reg  [ NUM_CLASSES*CNT_W-1:0] min_reg;
  reg  [ NUM_CLASSES*CNT_W-1:0] cap_reg;

  reg  [ NUM_CLASSES*USE_W-1:0] used_reg;
  wire [ NUM_CLASSES*USE_W-1:0] used_next;
  reg  [ NUM_CLASSES*CNT_W-1:0] applied_reg;
  wire [ NUM_CLASSES*CNT_W-1:0] lowered;
  reg  [NUM_CLASSES*ROOM_W-1:0] cap_room_reg;
  wire [NUM_CLASSES*ROOM_W-1:0] cap_room_next;
  reg  [NUM_CLASSES*ROOM_W-1:0] store_room_reg;
  wire [NUM_CLASSES*ROOM_W-1:0] store_room_low;
  wire [NUM_CLASSES*ROOM_W-1:0] store_room_high;
  reg  [             LEN_W-1:0] delta_reg;
  wire [ NUM_CLASSES*LEN_W-1:0] delta_choice;

  // Claims of the cycle, with the applied minimums as lowered and with
  // every pending minimum
  wire [NUM_CLASSES*ROOM_W-1:0] claim_low;
  wire [NUM_CLASSES*ROOM_W-1:0] claim_high;
  wire [NUM_CLASSES*ROOM_W-1:0] used_now_flat;
  wire [       NUM_CLASSES-1:0] above_low;
  wire [       NUM_CLASSES-1:0] above_high;
  wire [       NUM_CLASSES-1:0] returned;
  reg  [            ROOM_W-1:0] total_high;
  wire                          raise_fits;
  wire                          raise_apply;

  wire                          presenting;

  assign presenting = |grant_valid;

  genvar class_index;
  generate
    for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin : g_class
      localparam [`LPPS_CLASS_W-1:0] CLASS_CODE = class_index;

      wire [CNT_W-1:0] applied;
      wire [CNT_W-1:0] wanted;
      wire [CNT_W-1:0] low_min;
      wire signed [ROOM_W-1:0] in_flight;
      wire signed [ROOM_W-1:0] used_now;
      wire signed [ROOM_W-1:0] low_wide;
      wire signed [ROOM_W-1:0] high_wide;
      wire signed [ROOM_W-1:0] spare_returned;
      wire signed [ROOM_W-1:0] overflow;
      wire signed [ROOM_W-1:0] return_one;
      wire signed [ROOM_W-1:0] taken;

      assign applied = applied_reg[class_index*CNT_W+:CNT_W];
      assign wanted = min_reg[class_index*CNT_W+:CNT_W];
      assign returned[class_index] = s_ret_valid && (s_ret_class == CLASS_CODE);
      assign return_one = {{(ROOM_W - 1) {1'b0}}, returned[class_index]};

      // Cells in use in this cycle, counting the presented grant
      assign in_flight = grant_valid[class_index] ? widen_len(grant_len) : {ROOM_W{1'b0}};
      assign used_now = widen_use(used_reg[class_index*USE_W+:USE_W]) + in_flight;
      assign used_next[class_index*USE_W+:USE_W] = used_now[USE_W-1:0] - returned[class_index];

      // A lower minimum applies at once
      assign low_min = (wanted <= applied) ? wanted : applied;
      assign lowered[class_index*CNT_W+:CNT_W] = low_min;
      assign low_wide = widen_count(low_min);
      assign high_wide = widen_count(wanted);

      assign above_low[class_index] = (used_now > low_wide);
      assign above_high[class_index] = (used_now > high_wide);
      assign claim_low[class_index*ROOM_W+:ROOM_W] = above_low[class_index] ? used_now : low_wide;
      assign claim_high[class_index*ROOM_W+:ROOM_W] = above_high[class_index] ? used_now : high_wide;
      assign used_now_flat[class_index*ROOM_W+:ROOM_W] = used_now;

      assign cap_room_next[class_index*ROOM_W+:ROOM_W] = widen_count(
          cap_reg[class_index*CNT_W+:CNT_W]
      ) - used_now + return_one;

      // Claim growth of this class's candidate if it is granted now, for the
      // other classes' store room while it is presented. A decision cycle
      // never applies a raise, so the lowered minimum is the one it meets.
      assign spare_returned = above_low[class_index] ? {ROOM_W{1'b0}} :
          low_wide - used_now + return_one;
      assign overflow = widen_len(choice_len[class_index*LEN_W+:LEN_W]) - spare_returned;
      assign delta_choice[class_index*LEN_W+:LEN_W] = overflow[ROOM_W-1] ? {LEN_W{1'b0}} :
          overflow[LEN_W-1:0];

      // Slack for this cycle's fit check
      assign taken = grant_valid[class_index] ? widen_len(
          grant_len
      ) : (presenting ? widen_len(
          delta_reg
      ) : {ROOM_W{1'b0}});
      assign cap_slack[class_index*ROOM_W+:ROOM_W] =
          cap_room_reg[class_index*ROOM_W+:ROOM_W] - in_flight;
      assign store_slack[class_index*ROOM_W+:ROOM_W] =
          store_room_reg[class_index*ROOM_W+:ROOM_W] - taken;
    end
  endgenerate

  // Claim sums. A raise is checked with every pending minimum at once.
  integer sum_class;
  always @(*) begin
    total_high = {ROOM_W{1'b0}};
    for (sum_class = 0; sum_class < NUM_CLASSES; sum_class = sum_class + 1) begin
      total_high = total_high + claim_high[sum_class*ROOM_W+:ROOM_W];
    end
  end

  assign raise_fits  = (total_high <= STORE);
  assign raise_apply = raise_fits && !(|decide);

  // Store room of the next cycle: the store less the other classes' claims
  // and own cells in use, as one sum so that synthesis can build a single
  // carry-save tree. A return lowers the claim of its class when that class
  // is above its minimum, and always its cells in use, so it comes in as a
  // carry.
  generate
    for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin : g_room
      wire gain_low;
      wire gain_high;
      reg [ROOM_W-1:0] room_low;
      reg [ROOM_W-1:0] room_high;
      integer other;

      assign gain_low  = returned[class_index] || (s_ret_valid && above_low[s_ret_class]);
      assign gain_high = returned[class_index] || (s_ret_valid && above_high[s_ret_class]);

      always @(*) begin
        room_low = STORE - used_now_flat[class_index*ROOM_W+:ROOM_W] +
            {{(ROOM_W - 1) {1'b0}}, gain_low};
        room_high = STORE - used_now_flat[class_index*ROOM_W+:ROOM_W] +
            {{(ROOM_W - 1) {1'b0}}, gain_high};
        for (other = 0; other < NUM_CLASSES; other = other + 1) begin
          if (other != class_index) begin
            room_low  = room_low - claim_low[other*ROOM_W+:ROOM_W];
            room_high = room_high - claim_high[other*ROOM_W+:ROOM_W];
          end
        end
      end

      assign store_room_low[class_index*ROOM_W+:ROOM_W]  = room_low;
      assign store_room_high[class_index*ROOM_W+:ROOM_W] = room_high;
    end
  endgenerate

  // Delta of the decided class
  reg [LEN_W-1:0] delta_next;
  integer delta_class;
  always @(*) begin
    delta_next = {LEN_W{1'b0}};
    for (delta_class = 0; delta_class < NUM_CLASSES; delta_class = delta_class + 1) begin
      delta_next = delta_next |
          (delta_choice[delta_class*LEN_W+:LEN_W] & {LEN_W{decide[delta_class]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      min_reg        <= {NUM_CLASSES{RESET_MIN}};
      cap_reg        <= {(NUM_CLASSES * CNT_W) {1'b0}};
      used_reg       <= {(NUM_CLASSES * USE_W) {1'b0}};
      applied_reg    <= {NUM_CLASSES{RESET_MIN}};
      cap_room_reg   <= {(NUM_CLASSES * ROOM_W) {1'b0}};
      store_room_reg <= {NUM_CLASSES{RESET_ROOM}};
      delta_reg      <= {LEN_W{1'b0}};
    end else begin
      min_reg        <= cfg_pool_min;
      cap_reg        <= cfg_pool_cap;
      used_reg       <= used_next;
      applied_reg    <= raise_apply ? min_reg : lowered;
      cap_room_reg   <= cap_room_next;
      store_room_reg <= raise_apply ? store_room_high : store_room_low;
      if (|decide) begin
        delta_reg <= delta_next;
      end
    end
  end

endmodule
