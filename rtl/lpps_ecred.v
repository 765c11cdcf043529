// Egress credit arbiter for one output
//
// Inputs ask for egress buffer space one packet copy at a time, and we grant
// at most one copy per cycle when its class stays under its cap and the
// claims of the four classes stay within the shared store. The grant is
// paced to one cell per cycle with a burst allowance of LMAX, the class is
// picked by deficit-weighted round robin, and the input within the class by
// round robin that holds on a head that does not fit yet and, when a plane
// has fallen behind the others, prefers heads bound for it. A class that has
// the turn but waits for its own cells to come back keeps the turn. The store
// headrooms are settled registers less the grant being presented, so the
// loop from one grant to the next closes through a single adder stage.
`include "lpps_defs.vh"

module lpps_ecred #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_PLANES  = `LPPS_NUM_PLANES,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter EBUF_CELLS  = `LPPS_EBUF_CELLS,
    parameter LMAX        = `LPPS_LMAX
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_CLASSES*`LPPS_CNT_W-1:0]    cfg_pool_min,
    input wire [NUM_CLASSES*`LPPS_CNT_W-1:0]    cfg_pool_cap,
    input wire [NUM_CLASSES*`LPPS_WEIGHT_W-1:0] cfg_weight,

    input wire [NUM_PORTS-1:0] s_req_valid,
    input wire [NUM_PORTS*`LPPS_CLASS_W-1:0] s_req_class,
    input wire [NUM_PORTS*`LPPS_LEN_W-1:0] s_req_len,
    input wire [NUM_PORTS*`LPPS_PLANE_W-1:0] s_req_plane,

    output wire [NUM_CLASSES-1:0] m_grant_valid,
    output wire [NUM_CLASSES*`LPPS_PORT_W-1:0] m_grant_input,

    input wire s_ret_valid,
    input wire [`LPPS_CLASS_W-1:0] s_ret_class,
    input wire [`LPPS_PLANE_W-1:0] s_ret_plane
);

  localparam NUM_QUEUES = NUM_CLASSES * NUM_PORTS;
  localparam PORT_IW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam CLASS_IW = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1;
  localparam PLANE_IW = (NUM_PLANES > 1) ? $clog2(NUM_PLANES) : 1;
  localparam LEN_W = `LPPS_LEN_W;
  localparam CNT_W = `LPPS_CNT_W;
  localparam USE_W = $clog2(EBUF_CELLS + 1);
  localparam WEIGHT_W = `LPPS_WEIGHT_W;
  localparam ENTRY_W = LEN_W + PLANE_IW;
  localparam FIFO_DEPTH = `LPPS_REQ_FIFO_DEPTH;
  localparam FIFO_CW = $clog2(FIFO_DEPTH + 1);

  // Signed widths with headroom for the intermediate sums
  localparam ROOM_W = CNT_W + 3;
  localparam DEFICIT_W = WEIGHT_W + 2;
  localparam DEBT_W = LEN_W + 2;

  localparam integer LAST_CLASS_INT = NUM_CLASSES - 1;
  localparam [CLASS_IW-1:0] LAST_CLASS = LAST_CLASS_INT[CLASS_IW-1:0];
  localparam [NUM_PORTS-1:0] PORT_ONE = 1;
  localparam [NUM_CLASSES-1:0] CLASS_ONE = 1;
  localparam [DEBT_W-1:0] DEBT_ONE = 1;
  localparam [DEBT_W-1:0] DEBT_LIMIT = LMAX;
  localparam DRAIN_W = $clog2(8 * LMAX + 1);
  localparam [DRAIN_W-1:0] DRAIN_START = 8 * LMAX;
  localparam [DRAIN_W-1:0] DRAIN_ONE = 1;
  localparam integer SHORT_GAP_INT = LMAX / 4;
  localparam NUM_PAIRS = NUM_PLANES * (NUM_PLANES - 1) / 2;
  localparam DIFF_W = USE_W + 1;
  localparam signed [DIFF_W-1:0] SHORT_GAP = SHORT_GAP_INT[DIFF_W-1:0];
  localparam signed [DIFF_W-1:0] DIFF_ONE = 1;

  // Zero extension into the signed working width
  function [ROOM_W-1:0] widen_len;
    input [LEN_W-1:0] value;
    begin
      widen_len = {{(ROOM_W - LEN_W) {1'b0}}, value};
    end
  endfunction

  // Request queues, index class*NUM_PORTS + input
  wire [           NUM_QUEUES-1:0] head_valid;
  wire [     NUM_QUEUES*LEN_W-1:0] head_len;
  wire [  NUM_QUEUES*PLANE_IW-1:0] head_plane;
  wire [           NUM_QUEUES-1:0] queue_pop;
  wire [           NUM_QUEUES-1:0] unused_queue_ready;
  wire [   NUM_QUEUES*FIFO_CW-1:0] unused_queue_count;

  // Grant being presented, which the settled counters do not hold yet
  reg  [          NUM_CLASSES-1:0] grant_valid_reg;
  reg  [              PORT_IW-1:0] grant_input_reg;
  reg  [                LEN_W-1:0] grant_len_reg;
  reg  [             PLANE_IW-1:0] grant_plane_reg;
  wire [                LEN_W-1:0] pending_len;

  // Store headroom with the presented grant taken off
  wire [   NUM_CLASSES*ROOM_W-1:0] cap_slack;
  wire [   NUM_CLASSES*ROOM_W-1:0] store_slack;

  // Plane balance
  reg  [  NUM_PLANES*PLANE_IW-1:0] rank_reg;
  reg  [  NUM_PLANES*PLANE_IW-1:0] rank_next;
  reg  [           NUM_PLANES-1:0] short_reg;
  reg  [           NUM_PLANES-1:0] short_next;
  reg                              ret_seen_reg;
  reg  [             PLANE_IW-1:0] ret_plane_reg;

  // Input choice, per class
  reg  [          NUM_CLASSES-1:0] hold_reg;
  reg  [          NUM_CLASSES-1:0] hold_next;
  reg  [  NUM_CLASSES*PORT_IW-1:0] held_reg;
  reg  [  NUM_CLASSES*PORT_IW-1:0] held_next;
  wire [          NUM_CLASSES-1:0] choice_valid;
  wire [          NUM_CLASSES-1:0] choice_fits;
  wire [  NUM_CLASSES*PORT_IW-1:0] choice_input;
  wire [    NUM_CLASSES*LEN_W-1:0] choice_len;
  wire [ NUM_CLASSES*PLANE_IW-1:0] choice_plane;

  // Class DWRR and pacing. The weights are sampled on entry because they
  // fan out to every class and reach the request FIFOs through the grant.
  reg  [ NUM_CLASSES*WEIGHT_W-1:0] weight_reg;
  reg  [             CLASS_IW-1:0] class_reg;
  reg  [NUM_CLASSES*DEFICIT_W-1:0] deficit_reg;
  reg  [NUM_CLASSES*DEFICIT_W-1:0] deficit_next;
  wire [NUM_CLASSES*DEFICIT_W-1:0] deficit_now;
  wire [          NUM_CLASSES-1:0] deficit_positive;
  wire [          NUM_CLASSES-1:0] refill_positive;
  reg  [               DEBT_W-1:0] debt_reg;
  wire [               DEBT_W-1:0] debt_now;
  wire                             pace_open;

  reg  [  NUM_CLASSES*DRAIN_W-1:0] drain_reg;
  reg  [  NUM_CLASSES*DRAIN_W-1:0] drain_next;
  wire [          NUM_CLASSES-1:0] draining;
  wire [          NUM_CLASSES-1:0] waiting;
  wire [          NUM_CLASSES-1:0] active;

  wire [          NUM_CLASSES-1:0] eligible;
  wire [          NUM_CLASSES-1:0] serve_set;
  wire [          NUM_CLASSES-1:0] refill_set;
  wire                             serving;
  wire                             new_round;
  wire [             CLASS_IW-1:0] turn_class;
  wire [             CLASS_IW-1:0] serve_class;
  wire [             CLASS_IW-1:0] refill_class;
  wire                             serve_found;
  wire                             refill_found;
  wire                             grant_any;
  wire [             CLASS_IW-1:0] grant_class;
  wire [          NUM_CLASSES-1:0] class_grant;

  genvar class_index;
  genvar port;

  // Request queues
  generate
    for (
        class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1
    ) begin : g_class_queue
      for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_input_queue
        localparam QUEUE = class_index * NUM_PORTS + port;
        localparam [`LPPS_CLASS_W-1:0] CLASS_CODE = class_index;

        wire push;
        wire [ENTRY_W-1:0] entry_in;
        wire [ENTRY_W-1:0] entry_out;

        assign push = s_req_valid[port] && (s_req_class[port*`LPPS_CLASS_W+:`LPPS_CLASS_W] == CLASS_CODE);
        assign entry_in = {s_req_plane[port*`LPPS_PLANE_W+:PLANE_IW], s_req_len[port*LEN_W+:LEN_W]};

        lpps_fifo #(
            .DEPTH(FIFO_DEPTH),
            .WIDTH(ENTRY_W)
        ) u_req_fifo (
            .clk    (clk),
            .rst_n  (rst_n),
            .s_valid(push),
            .s_ready(unused_queue_ready[QUEUE]),
            .s_data (entry_in),
            .m_valid(head_valid[QUEUE]),
            .m_ready(queue_pop[QUEUE]),
            .m_data (entry_out),
            .count  (unused_queue_count[QUEUE*FIFO_CW+:FIFO_CW])
        );

        assign head_len[QUEUE*LEN_W+:LEN_W] = entry_out[LEN_W-1:0];
        assign head_plane[QUEUE*PLANE_IW+:PLANE_IW] = entry_out[ENTRY_W-1:LEN_W];
      end
    end
  endgenerate

  assign pending_len = (|grant_valid_reg) ? grant_len_reg : {LEN_W{1'b0}};

  // Input choice and fit, one arbiter per class
  generate
    for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin : g_class
      localparam BASE = class_index * NUM_PORTS;

      wire [LEN_W-1:0] class_pending;
      wire signed [ROOM_W-1:0] slack_cap;
      wire signed [ROOM_W-1:0] slack_store;
      wire [NUM_PORTS-1:0] fits;
      reg [NUM_PORTS-1:0] candidates;
      reg [NUM_PORTS-1:0] tier_request;
      wire [NUM_PORTS-1:0] arb_request;
      wire [NUM_PORTS-1:0] onehot;
      wire [PORT_IW-1:0] index;
      reg [LEN_W-1:0] len_mux;
      reg [PLANE_IW-1:0] plane_mux;
      wire signed [DEFICIT_W-1:0] deficit_reg_now;
      wire signed [DEFICIT_W-1:0] quantum;
      wire signed [DEFICIT_W-1:0] deficit;

      assign class_pending = grant_valid_reg[class_index] ? grant_len_reg : {LEN_W{1'b0}};
      assign slack_cap = cap_slack[class_index*ROOM_W+:ROOM_W];
      assign slack_store = store_slack[class_index*ROOM_W+:ROOM_W];

      for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_fit
        wire signed [ROOM_W-1:0] len_signed;
        assign len_signed = $signed(widen_len(head_len[(BASE+port)*LEN_W+:LEN_W]));
        assign fits[port] = (len_signed <= slack_cap) && (len_signed <= slack_store);
      end

      // Heads on the lowest ranked short plane that any head of the class
      // uses, or every head when no head is on a short plane
      integer tier;
      integer tier_port;
      always @(*) begin
        candidates = head_valid[BASE+:NUM_PORTS];
        for (tier = NUM_PLANES - 1; tier >= 0; tier = tier - 1) begin
          for (tier_port = 0; tier_port < NUM_PORTS; tier_port = tier_port + 1) begin
            tier_request[tier_port] = head_valid[BASE+tier_port] &&
                short_reg[head_plane[(BASE+tier_port)*PLANE_IW+:PLANE_IW]] &&
                (rank_reg[head_plane[(BASE+tier_port)*PLANE_IW+:PLANE_IW]*PLANE_IW+:PLANE_IW] ==
                 tier[PLANE_IW-1:0]);
          end
          if (|tier_request) begin
            candidates = tier_request;
          end
        end
      end

      assign arb_request = hold_reg[class_index] ?
          (PORT_ONE << held_reg[class_index*PORT_IW+:PORT_IW]) : candidates;

      lpps_rr_arb #(
          .N(NUM_PORTS)
      ) u_input_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (arb_request),
          .advance    (class_grant[class_index]),
          .grant      (onehot),
          .grant_index(index),
          .grant_valid(choice_valid[class_index])
      );

      integer mux_port;
      always @(*) begin
        len_mux   = {LEN_W{1'b0}};
        plane_mux = {PLANE_IW{1'b0}};
        for (mux_port = 0; mux_port < NUM_PORTS; mux_port = mux_port + 1) begin
          len_mux = len_mux | (head_len[(BASE+mux_port)*LEN_W+:LEN_W] & {LEN_W{onehot[mux_port]}});
          plane_mux = plane_mux |
              (head_plane[(BASE+mux_port)*PLANE_IW+:PLANE_IW] & {PLANE_IW{onehot[mux_port]}});
        end
      end

      assign choice_fits[class_index] = |(onehot & fits);
      assign choice_input[class_index*PORT_IW+:PORT_IW] = index;
      assign choice_len[class_index*LEN_W+:LEN_W] = len_mux;
      assign choice_plane[class_index*PLANE_IW+:PLANE_IW] = plane_mux;
      assign queue_pop[BASE+:NUM_PORTS] = onehot & {NUM_PORTS{class_grant[class_index]}};

      // Deficit with the grant in flight taken off
      assign deficit_reg_now = deficit_reg[class_index*DEFICIT_W+:DEFICIT_W];
      assign quantum = {2'b00, weight_reg[class_index*WEIGHT_W+:WEIGHT_W]};
      assign deficit = deficit_reg_now - {{(DEFICIT_W - LEN_W) {1'b0}}, class_pending};
      assign deficit_now[class_index*DEFICIT_W+:DEFICIT_W] = deficit;
      assign deficit_positive[class_index] = (deficit > 0);
      assign refill_positive[class_index] = (deficit + quantum > 0);
    end
  endgenerate

  // Pacing
  assign debt_now  = debt_reg + {{(DEBT_W - LEN_W) {1'b0}}, pending_len};
  assign pace_open = (debt_now < DEBT_LIMIT);

  // Class choice. A class whose head does not fit keeps its turn while its
  // own cells are still coming back, and we grant nothing until the head
  // fits. Once the store fills, skipping it would hand every grant to
  // whichever class just got a cell back, so the shares would follow the
  // class-blind round robin of the planes. A class with no return for
  // 8 * LMAX cycles (a paused class) gives up its turn. A cycle held for a
  // raised minimum decides nothing, as if the pacing were closed.
  wire store_hold;
  wire decide_open;

  assign decide_open = pace_open && !store_hold;
  assign eligible = choice_valid & choice_fits;
  assign waiting = choice_valid & ~choice_fits & draining;
  assign active = eligible | waiting;
  assign serve_set = active & deficit_positive;
  assign refill_set = active & refill_positive;
  assign serving = decide_open && serve_found;
  assign new_round = decide_open && !serve_found && (|active);

  lpps_rr_pick #(
      .WIDTH(NUM_CLASSES),
      .IW   (CLASS_IW)
  ) u_serve_pick (
      .request(serve_set),
      .start  (class_reg),
      .index  (serve_class),
      .found  (serve_found)
  );

  lpps_rr_pick #(
      .WIDTH(NUM_CLASSES),
      .IW   (CLASS_IW)
  ) u_refill_pick (
      .request(refill_set),
      .start  ((class_reg == LAST_CLASS) ? {CLASS_IW{1'b0}} : class_reg + 1'b1),
      .index  (refill_class),
      .found  (refill_found)
  );

  assign turn_class  = serving ? serve_class : refill_class;
  assign grant_any   = (serving || (new_round && refill_found)) && eligible[turn_class];
  assign grant_class = turn_class;
  assign class_grant = grant_any ? (CLASS_ONE << grant_class) : {NUM_CLASSES{1'b0}};

  // Deficits: a new round adds the quantum to every class that can be
  // granted or is waiting on its own returns. A class whose head waits for
  // space keeps its deficit, and a class with no request at all drops its
  // credit but not its debt.
  integer deficit_class;
  always @(*) begin
    deficit_next = deficit_now;
    if (new_round) begin
      for (deficit_class = 0; deficit_class < NUM_CLASSES; deficit_class = deficit_class + 1) begin
        if (active[deficit_class]) begin
          deficit_next[deficit_class*DEFICIT_W+:DEFICIT_W] =
              $signed(deficit_now[deficit_class*DEFICIT_W+:DEFICIT_W]) +
              $signed({2'b00, weight_reg[deficit_class*WEIGHT_W+:WEIGHT_W]});
        end else if (!choice_valid[deficit_class] && !deficit_now[(deficit_class+1)*DEFICIT_W-1]) begin
          deficit_next[deficit_class*DEFICIT_W+:DEFICIT_W] = {DEFICIT_W{1'b0}};
        end
      end
    end
  end

  // Input hold. The plane ranking does not count the grant being presented,
  // so a class starts a hold only a cycle after its own grant, to avoid
  // pinning a choice on the plane that grant has just filled.
  integer hold_class;
  always @(*) begin
    hold_next = hold_reg;
    held_next = held_reg;
    for (hold_class = 0; hold_class < NUM_CLASSES; hold_class = hold_class + 1) begin
      if (class_grant[hold_class]) begin
        hold_next[hold_class] = 1'b0;
      end else if (choice_valid[hold_class] && !choice_fits[hold_class] &&
                   !grant_valid_reg[hold_class]) begin
        hold_next[hold_class] = 1'b1;
        held_next[hold_class*PORT_IW+:PORT_IW] = choice_input[hold_class*PORT_IW+:PORT_IW];
      end
    end
  end

  lpps_ecred_store #(
      .NUM_CLASSES(NUM_CLASSES),
      .EBUF_CELLS (EBUF_CELLS),
      .LMAX       (LMAX),
      .ROOM_W     (ROOM_W)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_pool_min (cfg_pool_min),
      .cfg_pool_cap (cfg_pool_cap),
      .grant_valid  (grant_valid_reg),
      .grant_len    (grant_len_reg),
      .decide       (class_grant),
      .choice_len   (choice_len),
      .hold_decision(store_hold),
      .s_ret_valid  (s_ret_valid),
      .s_ret_class  (s_ret_class),
      .cap_slack    (cap_slack),
      .store_slack  (store_slack)
  );

  // Recent returns per class
  wire [NUM_CLASSES-1:0] class_returned;

  generate
    for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin : g_return
      localparam [`LPPS_CLASS_W-1:0] CLASS_CODE = class_index;
      assign class_returned[class_index] = s_ret_valid && (s_ret_class == CLASS_CODE);
      assign draining[class_index] = |drain_reg[class_index*DRAIN_W+:DRAIN_W];
    end
  endgenerate

  integer drain_class;
  always @(*) begin
    for (drain_class = 0; drain_class < NUM_CLASSES; drain_class = drain_class + 1) begin
      if (class_returned[drain_class]) begin
        drain_next[drain_class*DRAIN_W+:DRAIN_W] = DRAIN_START;
      end else if (draining[drain_class]) begin
        drain_next[drain_class*DRAIN_W+:DRAIN_W] = drain_reg[drain_class*DRAIN_W+:DRAIN_W] -
            DRAIN_ONE;
      end else begin
        drain_next[drain_class*DRAIN_W+:DRAIN_W] = {DRAIN_W{1'b0}};
      end
    end
  end

  // Plane rank, 0 for the least reserved, and short flags. Equal counts
  // share a rank, so the input round robin treats them alike. Returns are
  // counted a cycle late, from a register, to keep the return port off the
  // compares. The ranks only steer a preference.
  // A plane is short when it trails the most reserved plane by SHORT_GAP
  // cells or more, and only short planes are preferred. With LMAX / 2 long
  // copies pile up on one plane, since every flow steps through the planes
  // in the same order and the heads tend to share a plane. A margin much
  // below LMAX / 4 bends the input round robin on short packets.
  // We keep the difference of the reserved cells of every pair of planes
  // rather than the counts, so the grant and the return of a cycle go into a
  // single add per pair, and rank and shortness are compares of its result
  // with constants.
  wire [NUM_PLANES-1:0] plane_granted;
  wire [NUM_PLANES-1:0] plane_returned;
  wire signed [DIFF_W-1:0] grant_step;
  reg [NUM_PAIRS*DIFF_W-1:0] pair_diff_reg;
  reg [NUM_PAIRS*DIFF_W-1:0] pair_diff_next;
  reg [NUM_PAIRS-1:0] pair_ahead;
  reg [NUM_PAIRS-1:0] pair_behind;
  reg [NUM_PAIRS-1:0] pair_short_first;
  reg [NUM_PAIRS-1:0] pair_short_second;

  genvar plane_index;
  generate
    for (plane_index = 0; plane_index < NUM_PLANES; plane_index = plane_index + 1) begin : g_plane
      localparam [PLANE_IW-1:0] PLANE_CODE = plane_index;
      assign plane_granted[plane_index]  = (grant_plane_reg == PLANE_CODE);
      assign plane_returned[plane_index] = ret_seen_reg && (ret_plane_reg == PLANE_CODE);
    end
  endgenerate

  assign grant_step = {{(DIFF_W - LEN_W) {1'b0}}, pending_len};

  // Pair difference, first plane less second plane, after this cycle
  integer first;
  integer second;
  integer pair;
  reg signed [DIFF_W-1:0] diff_now;
  always @(*) begin
    pair = 0;
    for (first = 0; first < NUM_PLANES; first = first + 1) begin
      for (second = first + 1; second < NUM_PLANES; second = second + 1) begin
        diff_now = $signed(pair_diff_reg[pair*DIFF_W+:DIFF_W]);
        if (plane_granted[first]) begin
          diff_now = diff_now + grant_step;
        end else if (plane_granted[second]) begin
          diff_now = diff_now - grant_step;
        end
        case ({
          plane_returned[first], plane_returned[second]
        })
          2'b10:   diff_now = diff_now - DIFF_ONE;
          2'b01:   diff_now = diff_now + DIFF_ONE;
          default: ;
        endcase
        pair_diff_next[pair*DIFF_W+:DIFF_W] = diff_now;
        pair_ahead[pair] = (diff_now > $signed({DIFF_W{1'b0}}));
        pair_behind[pair] = (diff_now < $signed({DIFF_W{1'b0}}));
        pair_short_first[pair] = (diff_now <= -SHORT_GAP);
        pair_short_second[pair] = (diff_now >= SHORT_GAP);
        pair = pair + 1;
      end
    end
  end

  integer rank_first;
  integer rank_second;
  integer rank_pair;
  always @(*) begin
    rank_next  = {(NUM_PLANES * PLANE_IW) {1'b0}};
    short_next = {NUM_PLANES{1'b0}};
    rank_pair  = 0;
    for (rank_first = 0; rank_first < NUM_PLANES; rank_first = rank_first + 1) begin
      for (
          rank_second = rank_first + 1; rank_second < NUM_PLANES; rank_second = rank_second + 1
      ) begin
        if (pair_ahead[rank_pair]) begin
          rank_next[rank_first*PLANE_IW+:PLANE_IW] = rank_next[rank_first*PLANE_IW+:PLANE_IW] +
              1'b1;
        end
        if (pair_behind[rank_pair]) begin
          rank_next[rank_second*PLANE_IW+:PLANE_IW] =
              rank_next[rank_second*PLANE_IW+:PLANE_IW] + 1'b1;
        end
        if (pair_short_first[rank_pair]) begin
          short_next[rank_first] = 1'b1;
        end
        if (pair_short_second[rank_pair]) begin
          short_next[rank_second] = 1'b1;
        end
        rank_pair = rank_pair + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_valid_reg <= {NUM_CLASSES{1'b0}};
      grant_input_reg <= {PORT_IW{1'b0}};
      grant_len_reg   <= {LEN_W{1'b0}};
      grant_plane_reg <= {PLANE_IW{1'b0}};
      ret_seen_reg    <= 1'b0;
      ret_plane_reg   <= {PLANE_IW{1'b0}};
      pair_diff_reg   <= {(NUM_PAIRS * DIFF_W) {1'b0}};
      rank_reg        <= {(NUM_PLANES * PLANE_IW) {1'b0}};
      short_reg       <= {NUM_PLANES{1'b0}};
      hold_reg        <= {NUM_CLASSES{1'b0}};
      held_reg        <= {(NUM_CLASSES * PORT_IW) {1'b0}};
      class_reg       <= LAST_CLASS;
      weight_reg      <= {(NUM_CLASSES * WEIGHT_W) {1'b0}};
      deficit_reg     <= {(NUM_CLASSES * DEFICIT_W) {1'b0}};
      debt_reg        <= {DEBT_W{1'b0}};
      drain_reg       <= {(NUM_CLASSES * DRAIN_W) {1'b0}};
    end else begin
      grant_valid_reg <= class_grant;
      if (grant_any) begin
        grant_input_reg <= choice_input[grant_class*PORT_IW+:PORT_IW];
        grant_len_reg   <= choice_len[grant_class*LEN_W+:LEN_W];
        grant_plane_reg <= choice_plane[grant_class*PLANE_IW+:PLANE_IW];
        class_reg       <= grant_class;
      end
      ret_seen_reg  <= s_ret_valid;
      ret_plane_reg <= s_ret_plane[PLANE_IW-1:0];
      pair_diff_reg <= pair_diff_next;
      rank_reg      <= rank_next;
      short_reg     <= short_next;
      hold_reg      <= hold_next;
      held_reg      <= held_next;
      weight_reg    <= cfg_weight;
      deficit_reg   <= deficit_next;
      drain_reg     <= drain_next;
      debt_reg      <= debt_now - ((debt_now != {DEBT_W{1'b0}}) ? DEBT_ONE : {DEBT_W{1'b0}});
    end
  end

  // Outputs
  genvar grant_slot;
  generate
    for (grant_slot = 0; grant_slot < NUM_CLASSES; grant_slot = grant_slot + 1) begin : g_grant
      if (PORT_IW < `LPPS_PORT_W) begin : g_pad
        assign m_grant_input[grant_slot*`LPPS_PORT_W+:`LPPS_PORT_W] = {
          {(`LPPS_PORT_W - PORT_IW) {1'b0}}, grant_input_reg
        };
      end else begin : g_full
        assign m_grant_input[grant_slot*`LPPS_PORT_W+:`LPPS_PORT_W] = grant_input_reg;
      end
    end
  endgenerate

  assign m_grant_valid = grant_valid_reg;

endmodule
