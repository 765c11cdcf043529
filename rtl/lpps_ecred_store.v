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
  localparam [ROOM_W-1:0] RESET_HEADROOM = LMAX;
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
  (* keep *)reg  [ NUM_CLASSES*CNT_W-1:0] min_reg;
  (* keep *)reg  [ NUM_CLASSES*CNT_W-1:0] cap_reg;

  reg  [ NUM_CLASSES*USE_W-1:0] used_reg;
  wire [ NUM_CLASSES*USE_W-1:0] used_next;
  reg  [ NUM_CLASSES*CNT_W-1:0] applied_reg;
  wire [ NUM_CLASSES*CNT_W-1:0] applied_next;
  reg  [ NUM_CLASSES*CNT_W-1:0] lowered_reg;
  reg  [ NUM_CLASSES*CNT_W-1:0] lowered_next;
  reg  [NUM_CLASSES*ROOM_W-1:0] headroom_reg;
  wire [NUM_CLASSES*ROOM_W-1:0] headroom_next;
  reg  [NUM_CLASSES*ROOM_W-1:0] cap_room_reg;
  wire [NUM_CLASSES*ROOM_W-1:0] cap_room_next;
  reg  [NUM_CLASSES*ROOM_W-1:0] store_room_reg;
  wire [NUM_CLASSES*ROOM_W-1:0] store_room_next;
  reg  [             LEN_W-1:0] delta_reg;
  wire [ NUM_CLASSES*LEN_W-1:0] delta_choice;

  // Claims of the cycle, with the applied minimums as lowered and with the
  // minimum of the step being finished. The settled claims leave out the
  // presented grant and the step, whose claim changes are added on their own.
  wire [NUM_CLASSES*ROOM_W-1:0] claim_low;
  wire [NUM_CLASSES*ROOM_W-1:0] settled_low;
  wire [NUM_CLASSES*ROOM_W-1:0] settled_flat;
  wire [NUM_CLASSES*ROOM_W-1:0] growth;
  wire [NUM_CLASSES*ROOM_W-1:0] step_change;
  wire [       NUM_CLASSES-1:0] above_low;
  wire [       NUM_CLASSES-1:0] above_high;
  wire [       NUM_CLASSES-1:0] returned;
  wire [ NUM_CLASSES*CNT_W-1:0] stepped;
  reg  [            ROOM_W-1:0] total_low;
  reg  [            ROOM_W-1:0] grown;
  reg  [            ROOM_W-1:0] raised;

  // Raise steps
  reg                           step_reg;
  reg  [       NUM_CLASSES-1:0] step_class_reg;
  reg  [             CNT_W-1:0] step_min_reg;
  reg  [             CNT_W-1:0] step_min_next;
  reg  [            ROOM_W-1:0] spare_reg;
  wire [            ROOM_W-1:0] spare_next;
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
      wire signed [ROOM_W-1:0] wanted_over;
      wire signed [ROOM_W-1:0] step_over;
      wire signed [ROOM_W-1:0] base_low;
      wire signed [ROOM_W-1:0] headroom;
      wire signed [ROOM_W-1:0] beyond;
      wire signed [ROOM_W-1:0] headroom_gap;
      wire want_first;
      wire above_low_settled;
      wire above_step;
      wire grant_above;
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

      // A lower minimum applies at once, also over a step in progress. The
      // lowered minimum is kept in a register, worked out a cycle ahead from
      // the port, so that it does not add a compare to the claims.
      assign low_min = lowered_reg[class_index*CNT_W+:CNT_W];
      assign step_min = want_first ? wanted : step_min_reg;
      assign stepped[class_index*CNT_W+:CNT_W] = step_class_reg[class_index] ? step_min : low_min;
      assign low_wide = widen_count(low_min);

      // Raise waiting, and one that costs no claim
      assign pending[class_index] = (wanted > applied);
      assign free[class_index] = (widen_count(wanted) <= settled);

      // Claims before the presented grant, and the growth that the grant
      // adds to its own class's claim: whatever of its length the class's
      // headroom under the minimum does not absorb. No grant is presented in
      // the cycle of a step, because the step start held the decision, so
      // the claims of the step need no grant term.
      assign headroom = headroom_reg[class_index*ROOM_W+:ROOM_W];
      assign base_low = (headroom != {ROOM_W{1'b0}}) ? low_wide : settled;
      assign beyond = widen_len(grant_len) - headroom;
      assign grant_above = above_low_settled || (!beyond[ROOM_W-1] && (beyond != {ROOM_W{1'b0}}));
      assign growth[class_index*ROOM_W+:ROOM_W] = (grant_valid[class_index] && grant_above) ?
          beyond : {ROOM_W{1'b0}};

      // Claim change of the class whose raise is being applied. The step
      // minimum is the lower of the wanted one and the step's, and the
      // compares and differences run side by side to keep them out of series.
      // The change is negative when the wanted minimum has dropped below the
      // applied one during the step.
      assign want_first = (wanted <= step_min_reg);
      assign above_step = want_first ? (settled > widen_count(
          wanted
      )) : (settled > widen_count(
          step_min_reg
      ));
      assign above_low_settled = (settled > low_wide);
      assign wanted_over = widen_count(wanted) - base_low;
      assign step_over = widen_count(step_min_reg) - base_low;
      assign step_change[class_index*ROOM_W+:ROOM_W] = !step_class_reg[class_index] ?
          {ROOM_W{1'b0}} : (above_step ? settled - base_low : (want_first ? wanted_over : step_over));

      assign above_low[class_index] = grant_valid[class_index] ? grant_above : above_low_settled;
      assign above_high[class_index] = step_class_reg[class_index] ? above_step : above_low_settled;
      assign claim_low[class_index*ROOM_W+:ROOM_W] = above_low[class_index] ? used_now : low_wide;
      assign settled_low[class_index*ROOM_W+:ROOM_W] = base_low;
      assign settled_flat[class_index*ROOM_W+:ROOM_W] = settled;

      // Headroom under the minimum in the next cycle, kept in a register
      // because it sits in front of the growth
      assign headroom_gap = widen_count(
          lowered_next[class_index*CNT_W+:CNT_W]
      ) - widen_use(
          used_next[class_index*USE_W+:USE_W]
      );
      assign headroom_next[class_index*ROOM_W+:ROOM_W] = headroom_gap[ROOM_W-1] ?
          {ROOM_W{1'b0}} : headroom_gap;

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

  // Applied minimums of the next cycle, and the same lowered by the
  // minimums at the port, which the next cycle samples
  assign applied_next = step_reg ? stepped : lowered_reg;

  integer lower_class;
  always @(*) begin
    for (lower_class = 0; lower_class < NUM_CLASSES; lower_class = lower_class + 1) begin
      lowered_next[lower_class*CNT_W+:CNT_W] =
          (cfg_pool_min[lower_class*CNT_W+:CNT_W] <= applied_next[lower_class*CNT_W+:CNT_W]) ?
          cfg_pool_min[lower_class*CNT_W+:CNT_W] : applied_next[lower_class*CNT_W+:CNT_W];
    end
  end

  // Spare cells of the next cycle, settled like the store rooms. At most one
  // class presents a grant or is stepped, so their changes are ORs of the
  // classes.
  integer sum_class;
  always @(*) begin
    total_low = {ROOM_W{1'b0}};
    grown     = {ROOM_W{1'b0}};
    raised    = {ROOM_W{1'b0}};
    for (sum_class = 0; sum_class < NUM_CLASSES; sum_class = sum_class + 1) begin
      total_low = total_low + settled_low[sum_class*ROOM_W+:ROOM_W];
      grown     = grown | growth[sum_class*ROOM_W+:ROOM_W];
      raised    = raised | step_change[sum_class*ROOM_W+:ROOM_W];
    end
  end

  assign spare_next = STORE - total_low - (step_reg ? raised : grown) +
      {{(ROOM_W - 1) {1'b0}}, s_ret_valid && (step_reg ? above_high[s_ret_class] :
      above_low[s_ret_class])};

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
  // carry-save tree. The settled part comes from registers only, and one
  // last term joins it. Outside a step that is the presented grant, its
  // length for its own class and its claim growth for the others. In a step,
  // when nothing is presented, it is the claim change of the stepped class
  // for the others. A return lowers the claim of its class when that class is
  // above its minimum, and always its cells in use, so it comes in as a
  // carry.
  generate
    for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin : g_room
      wire gain;
      wire [ROOM_W-1:0] grant_taken;
      wire [ROOM_W-1:0] step_taken;
      reg [ROOM_W-1:0] room;
      integer other;

      assign gain = returned[class_index] || (s_ret_valid && (step_reg ?
          above_high[s_ret_class] : above_low[s_ret_class]));
      assign grant_taken = grant_valid[class_index] ? widen_len(grant_len) : grown;
      assign step_taken = step_class_reg[class_index] ? {ROOM_W{1'b0}} : raised;

      always @(*) begin
        room = STORE - settled_flat[class_index*ROOM_W+:ROOM_W] + {{(ROOM_W - 1) {1'b0}}, gain};
        for (other = 0; other < NUM_CLASSES; other = other + 1) begin
          if (other != class_index) begin
            room = room - settled_low[other*ROOM_W+:ROOM_W];
          end
        end
        room = room - (step_reg ? step_taken : grant_taken);
      end

      assign store_room_next[class_index*ROOM_W+:ROOM_W] = room;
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
      lowered_reg    <= {NUM_CLASSES{RESET_MIN}};
      headroom_reg   <= {NUM_CLASSES{RESET_HEADROOM}};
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
      applied_reg    <= applied_next;
      lowered_reg    <= lowered_next;
      headroom_reg   <= headroom_next;
      cap_room_reg   <= cap_room_next;
      store_room_reg <= store_room_next;
      spare_reg      <= spare_next;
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
