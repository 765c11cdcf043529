// Egress packet scheduler of one output
`include "lpps_defs.vh"

// Classes are picked by deficit-weighted round robin and the inputs of a
// class by plain round robin, one packet per cycle. The pointer class keeps
// the turn while it is ready and its deficit is above zero, and a packet is
// charged its length after it is picked, so the deficit can go below zero by
// less than one packet. Moving the pointer to the next ready class adds that
// class's quantum. A class left while not ready keeps at most one quantum of
// credit, which covers a packet still being reassembled without letting an
// idle class save up a burst.
module lpps_reseq_sched #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter NUM_FLOWS   = NUM_PORTS * NUM_CLASSES
) (
    input wire clk,
    input wire rst_n,

    input wire [NUM_CLASSES*`LPPS_WEIGHT_W-1:0] cfg_weight,
    input wire [               NUM_CLASSES-1:0] s_xoff,

    input wire [  NUM_FLOWS-1:0] s_ready,
    input wire [NUM_CLASSES-1:0] s_class_ready,
    input wire                   s_space,

    output wire                     m_pick_valid,
    output wire [    NUM_FLOWS-1:0] m_pick_flow,
    output wire [ `LPPS_PORT_W-1:0] m_pick_src,
    output wire [`LPPS_CLASS_W-1:0] m_pick_class,

    input wire [NUM_FLOWS*`LPPS_LEN_W-1:0] s_flow_len
);

  localparam WEIGHT_W = `LPPS_WEIGHT_W;
  localparam CLASS_W = `LPPS_CLASS_W;
  localparam PORT_W = `LPPS_PORT_W;
  localparam LEN_W = `LPPS_LEN_W;
  localparam SRC_W = $clog2(NUM_PORTS);

  // Signed deficit: at most two quanta above zero, less than a packet below
  localparam DEFICIT_W = WEIGHT_W + 2;

  genvar c;
  integer                            offset;

  reg     [         NUM_CLASSES-1:0] xoff_reg;
  reg     [NUM_CLASSES*WEIGHT_W-1:0] weight_reg;
  reg     [             CLASS_W-1:0] pointer_reg;

  wire    [         NUM_CLASSES-1:0] class_ready;
  wire    [         NUM_CLASSES-1:0] positive;
  wire    [         NUM_CLASSES-1:0] refill_positive;
  wire    [         NUM_CLASSES-1:0] over_quantum;
  wire    [   NUM_CLASSES*SRC_W-1:0] class_grant_index;
  wire    [         NUM_CLASSES-1:0] unused_grant_valid;

  reg     [             CLASS_W-1:0] next_class;
  reg     [             CLASS_W-1:0] candidate;
  wire                               any_ready;
  wire                               stay;
  wire                               move;
  wire                               serve;
  wire                               pick;
  wire    [             CLASS_W-1:0] chosen;
  wire    [               SRC_W-1:0] chosen_src;

  // Per-class eligibility, input arbitration and deficit. Every class works
  // out its deficit for each outcome ahead, charged with the length of its own
  // round-robin winner, and the class choice only selects among them.
  generate
    for (c = 0; c < NUM_CLASSES; c = c + 1) begin : g_class
      localparam [CLASS_W-1:0] CLASS = c;
      reg     [DEFICIT_W-1:0] deficit_reg;
      wire    [DEFICIT_W-1:0] quantum;
      wire    [DEFICIT_W-1:0] refilled;
      wire    [DEFICIT_W-1:0] winner_len;
      wire    [DEFICIT_W-1:0] spent;
      wire    [DEFICIT_W-1:0] refill_spent;
      wire    [NUM_PORTS-1:0] grant;
      reg     [    LEN_W-1:0] grant_len;
      integer                 port;

      assign quantum = {{(DEFICIT_W - WEIGHT_W) {1'b0}}, weight_reg[c*WEIGHT_W+:WEIGHT_W]};
      assign refilled = deficit_reg + quantum;
      assign class_ready[c] = s_class_ready[c] && !xoff_reg[c];
      assign positive[c] = !deficit_reg[DEFICIT_W-1] && (deficit_reg != {DEFICIT_W{1'b0}});
      assign refill_positive[c] = !refilled[DEFICIT_W-1] && (refilled != {DEFICIT_W{1'b0}});
      assign over_quantum[c] = !deficit_reg[DEFICIT_W-1] && (deficit_reg > quantum);

      lpps_rr_arb #(
          .N(NUM_PORTS)
      ) u_input_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (s_ready[c*NUM_PORTS+:NUM_PORTS]),
          .advance    (pick && (chosen == CLASS)),
          .grant      (grant),
          .grant_index(class_grant_index[c*SRC_W+:SRC_W]),
          .grant_valid(unused_grant_valid[c])
      );

      always @(*) begin
        grant_len = {LEN_W{1'b0}};
        for (port = 0; port < NUM_PORTS; port = port + 1) begin
          if (grant[port]) begin
            grant_len = grant_len | s_flow_len[(c*NUM_PORTS+port)*LEN_W+:LEN_W];
          end
        end
      end

      assign winner_len   = {{(DEFICIT_W - LEN_W) {1'b0}}, grant_len};
      assign spent        = deficit_reg - winner_len;
      assign refill_spent = refilled - winner_len;

      // The queue being full freezes every deficit
      always @(posedge clk) begin
        if (!rst_n) begin
          deficit_reg <= {DEFICIT_W{1'b0}};
        end else if (s_space) begin
          if (stay && (pointer_reg == CLASS)) begin
            deficit_reg <= spent;
          end else if (move && (next_class == CLASS)) begin
            deficit_reg <= refill_positive[c] ? refill_spent : refilled;
          end else if (move && (pointer_reg == CLASS) && over_quantum[c]) begin
            deficit_reg <= quantum;
          end
        end
      end

      assign m_pick_flow[c*NUM_PORTS+:NUM_PORTS] = (chosen == CLASS) ? grant : {NUM_PORTS{1'b0}};
    end
  endgenerate

  // Next ready class after the pointer, the pointer itself last. The class
  // count is a power of two, so the index wraps by itself.
  always @(*) begin
    next_class = pointer_reg;
    for (offset = NUM_CLASSES; offset >= 1; offset = offset - 1) begin
      candidate = pointer_reg + offset[CLASS_W-1:0];
      if (class_ready[candidate]) begin
        next_class = candidate;
      end
    end
  end

  assign any_ready  = |class_ready;
  assign stay       = class_ready[pointer_reg] && positive[pointer_reg];
  assign move       = !stay && any_ready;
  assign chosen     = stay ? pointer_reg : next_class;
  assign serve      = stay || (any_ready && refill_positive[next_class]);
  assign pick       = s_space && serve;
  assign chosen_src = class_grant_index[chosen*SRC_W+:SRC_W];

  // The weights are registered here because they fan out to every deficit
  // and through the pick into the flow lists. A new weight acts one cycle
  // later than other settings.
  always @(posedge clk) begin
    if (!rst_n) begin
      xoff_reg    <= {NUM_CLASSES{1'b0}};
      weight_reg  <= {(NUM_CLASSES * WEIGHT_W) {1'b0}};
      pointer_reg <= {CLASS_W{1'b0}};
    end else begin
      xoff_reg   <= s_xoff;
      weight_reg <= cfg_weight;
      if (s_space && move) begin
        pointer_reg <= next_class;
      end
    end
  end

  assign m_pick_valid = pick;
  assign m_pick_class = chosen;
  assign m_pick_src   = {{(PORT_W - SRC_W) {1'b0}}, chosen_src};

endmodule
