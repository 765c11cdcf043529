// Shared egress store accounting of one output
//
// Every class draws on the output's store of EBUF_CELLS cells. We keep the
// settled cells in use per class, the applied minimums, and for each class
// two headrooms that the next cycle's fit check compares against: room under
// the cap, and room in the store once every other class has its claim (the
// larger of its cells in use and its applied minimum). The grant being
// presented is taken off both, so a fit check is one subtraction and a
// compare. Raised minimums are applied one class at a time in steps: a step
// takes the store's spare cells, up to the raise, and holds the grant
// decision for the two cycles it needs.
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

    input  wire [            NUM_CLASSES-1:0] decide,
    input  wire [NUM_CLASSES*`LPPS_LEN_W-1:0] choice_len,
    output wire                               hold_decision,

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
  localparam integer RESET_SPARE_INT = EBUF_CELLS - NUM_CLASSES * LMAX;
  localparam [ROOM_W-1:0] RESET_SPARE = RESET_SPARE_INT[ROOM_W-1:0];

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

  // Configuration as sampled, one cycle after the port. Every output samples
  // the same registers, and the attribute keeps synthesis from joining the
  // copies into one register that drives all outputs.
  (* keep *) reg  [ NUM_CLASSES*CNT_W-1:0] min_reg;
  (* keep *) reg  [ NUM_CLASSES*CNT_W-1:0] cap_reg;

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

  // Claims of the cycle, with the applied minimums as lowered and with the
  // minimum of the step being finished
  wire [NUM_CLASSES*ROOM_W-1:0] claim_low;
  wire [NUM_CLASSES*ROOM_W-1:0] claim_high;
  wire [NUM_CLASSES*ROOM_W-1:0] used_now_flat;
  wire [       NUM_CLASSES-1:0] above_low;
  wire [       NUM_CLASSES-1:0] above_high;
  wire [       NUM_CLASSES-1:0] returned;
  wire [ NUM_CLASSES*CNT_W-1:0] stepped;
  reg  [            ROOM_W-1:0] total_low;
  reg  [            ROOM_W-1:0] total_high;

  // Raise steps
  reg                           step_reg;
  reg  [       NUM_CLASSES-1:0] step_class_reg;
  reg  [             CNT_W-1:0] step_min_reg;
  reg  [             CNT_W-1:0] step_min_next;
  reg  [            ROOM_W-1:0] spare_reg;
  wire [            ROOM_W-1:0] spare_low;
  wire [            ROOM_W-1:0] spare_high;
  wire [            ROOM_W-1:0] spare_now;
  wire [       NUM_CLASSES-1:0] pending;
  wire [       NUM_CLASSES-1:0] pick;
  wire [       NUM_CLASSES-1:0] free;
  wire                          step_start;

  wire                          presenting;

  assign presenting = |grant_valid;

  genvar class_index;
  generate
    for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin : g_class
      localparam [`LPPS_CLASS_W-1:0] CLASS_CODE = class_index;

      wire [CNT_W-1:0] applied;
      wire [CNT_W-1:0] wanted;
      wire [CNT_W-1:0] low_min;
      wire [CNT_W-1:0] step_min;
      wire signed [ROOM_W-1:0] in_flight;
      wire signed [ROOM_W-1:0] settled;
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
      assign settled = widen_use(used_reg[class_index*USE_W+:USE_W]);
      assign used_now = settled + in_flight;
      assign used_next[class_index*USE_W+:USE_W] = used_now[USE_W-1:0] - returned[class_index];

      // A lower minimum applies at once, also over a step in progress
      assign low_min = (wanted <= applied) ? wanted : applied;
      assign step_min = (wanted <= step_min_reg) ? wanted : step_min_reg;
      assign lowered[class_index*CNT_W+:CNT_W] = low_min;
      assign stepped[class_index*CNT_W+:CNT_W] = step_class_reg[class_index] ? step_min : low_min;
      assign low_wide = widen_count(low_min);
      assign high_wide = widen_count(stepped[class_index*CNT_W+:CNT_W]);

      // Raise waiting, and one that costs no claim
      assign pending[class_index] = (wanted > applied);
      assign free[class_index] = (widen_count(wanted) <= settled);

      assign above_low[class_index] = (used_now > low_wide);
      assign above_high[class_index] = (used_now > high_wide);
      assign claim_low[class_index*ROOM_W+:ROOM_W] = above_low[class_index] ? used_now : low_wide;
      assign claim_high[class_index*ROOM_W+:ROOM_W] = above_high[class_index] ? used_now : high_wide;
      assign used_now_flat[class_index*ROOM_W+:ROOM_W] = used_now;

      assign cap_room_next[class_index*ROOM_W+:ROOM_W] = widen_count(
          cap_reg[class_index*CNT_W+:CNT_W]
      ) - used_now + return_one;

      // Claim growth of this class's candidate if it is granted now, for the
      // other classes' store room while it is presented. A step never
      // overlaps a decision, so the lowered minimum is the one it meets.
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

  // Spare cells of the next cycle, settled like the store rooms
  integer sum_class;
  always @(*) begin
    total_low  = {ROOM_W{1'b0}};
    total_high = {ROOM_W{1'b0}};
    for (sum_class = 0; sum_class < NUM_CLASSES; sum_class = sum_class + 1) begin
      total_low  = total_low + claim_low[sum_class*ROOM_W+:ROOM_W];
      total_high = total_high + claim_high[sum_class*ROOM_W+:ROOM_W];
    end
  end

  assign spare_low = STORE - total_low +
      {{(ROOM_W - 1) {1'b0}}, s_ret_valid && above_low[s_ret_class]};
  assign spare_high = STORE - total_high +
      {{(ROOM_W - 1) {1'b0}}, s_ret_valid && above_high[s_ret_class]};

  // Step start. The lowest class with a raise waiting goes first. A step
  // starts only from registers, so the hold it puts on the grant decision
  // stays off the fit check path. Its minimum is set from this cycle's claim
  // and spare cells, and it is applied at the end of the next cycle, which
  // makes no decision either, so no grant can take the same cells.
  assign spare_now = spare_reg - (presenting ? widen_len(delta_reg) : {ROOM_W{1'b0}});
  assign pick = pending & (~pending + 1'b1);
  assign step_start = !step_reg && (|pending) &&
      ((spare_now != {ROOM_W{1'b0}}) || (|(pick & free)));
  assign hold_decision = step_reg || step_start;

  integer pick_class;
  reg [ROOM_W-1:0] pick_claim;
  reg [ROOM_W-1:0] pick_wanted;
  reg [ROOM_W-1:0] reach;
  always @(*) begin
    pick_claim  = {ROOM_W{1'b0}};
    pick_wanted = {ROOM_W{1'b0}};
    for (pick_class = 0; pick_class < NUM_CLASSES; pick_class = pick_class + 1) begin
      pick_claim = pick_claim | (claim_low[pick_class*ROOM_W+:ROOM_W] & {ROOM_W{pick[pick_class]}});
      pick_wanted = pick_wanted |
          (widen_count(min_reg[pick_class*CNT_W+:CNT_W]) & {ROOM_W{pick[pick_class]}});
    end
    reach = pick_claim + spare_now;
    step_min_next = (pick_wanted <= reach) ? pick_wanted[CNT_W-1:0] : reach[CNT_W-1:0];
  end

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
      step_reg       <= 1'b0;
      step_class_reg <= {NUM_CLASSES{1'b0}};
      step_min_reg   <= {CNT_W{1'b0}};
      spare_reg      <= RESET_SPARE;
    end else begin
      min_reg        <= cfg_pool_min;
      cap_reg        <= cfg_pool_cap;
      used_reg       <= used_next;
      applied_reg    <= step_reg ? stepped : lowered;
      cap_room_reg   <= cap_room_next;
      store_room_reg <= step_reg ? store_room_high : store_room_low;
      spare_reg      <= step_reg ? spare_high : spare_low;
      step_reg       <= step_start;
      if (step_start) begin
        step_class_reg <= pick;
        step_min_reg   <= step_min_next;
      end
      if (|decide) begin
        delta_reg <= delta_next;
      end
    end
  end

endmodule
