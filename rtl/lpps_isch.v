// Input scheduler for one input and one plane
//
// Once per slot we pick the VOQ (output, class) whose head cell
// this input sends on plane PLANE_INDEX: a class by deficit-weighted round
// robin, then an output by the quota dual-pointer round robin of the
// quota-based dual-pointer round-robin scheduling paper for CICQ switches,
// Section 3. The VOQ state is sampled, both output searches run and the
// class is chosen in the cycle before the decision phase, and the decision
// phase only selects among the registered results and moves the pointers.
// The pointers are also kept as port masks, so the searches start from
// registers without a decode.
`include "lpps_defs.vh"

module lpps_isch #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter PLANE_INDEX = 0,
    parameter XP_CELLS    = `LPPS_XP_CELLS_SINGLE,
    parameter LIVE_TAKE   = 0
) (
    input wire clk,
    input wire rst_n,
    input wire [`LPPS_PHASE_W-1:0] slot_phase,

    input wire [NUM_CLASSES*`LPPS_WEIGHT_W-1:0] cfg_weight,

    input wire [NUM_PORTS*NUM_CLASSES-1:0] s_voq_ready,
    input wire [NUM_PORTS*NUM_CLASSES*`LPPS_CNT_W-1:0] s_voq_cells,
    input wire [NUM_PORTS*NUM_CLASSES-1:0] s_voq_bank,
    input wire [NUM_PORTS-1:0] s_credit,
    input wire s_lane_up,
    input wire s_lane_room,
    input wire [NUM_PORTS*`LPPS_XP_COUNT_W-1:0] s_take,

    output wire m_sched_valid,
    output wire [`LPPS_PORT_W-1:0] m_sched_dest,
    output wire [`LPPS_CLASS_W-1:0] m_sched_class,
    output wire m_sched_bank
);

  localparam PORT_IW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam CLASS_IW = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1;
  localparam CNT_W = `LPPS_CNT_W;
  localparam WEIGHT_W = `LPPS_WEIGHT_W;
  localparam PHASE_W = `LPPS_PHASE_W;
  localparam CREDIT_W = 2;
  localparam [CREDIT_W-1:0] CREDITS_PER_OUTPUT = 2;
  localparam [CREDIT_W-1:0] CREDIT_ONE = 1;

  localparam integer NUM_PHASES = 1 << PHASE_W;
  localparam integer SAMPLE_INT = (PLANE_INDEX + NUM_PHASES - 1) % NUM_PHASES;
  localparam [PHASE_W-1:0] DECIDE_PHASE = PLANE_INDEX[PHASE_W-1:0];
  localparam [PHASE_W-1:0] SAMPLE_PHASE = SAMPLE_INT[PHASE_W-1:0];

  localparam integer LAST_PORT_INT = NUM_PORTS - 1;
  localparam integer LAST_CLASS_INT = NUM_CLASSES - 1;
  localparam [PORT_IW-1:0] LAST_PORT = LAST_PORT_INT[PORT_IW-1:0];
  localparam [CLASS_IW-1:0] LAST_CLASS = LAST_CLASS_INT[CLASS_IW-1:0];
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam [WEIGHT_W-1:0] WEIGHT_ONE = 1;
  localparam [NUM_PORTS-1:0] PORT_ONE = 1;
  localparam [NUM_PORTS-1:0] PORT_ALL = {NUM_PORTS{1'b1}};

  function [PORT_IW-1:0] port_after;
    input [PORT_IW-1:0] port;
    begin
      port_after = (port == LAST_PORT) ? {PORT_IW{1'b0}} : port + 1'b1;
    end
  endfunction

  function [CLASS_IW-1:0] class_after;
    input [CLASS_IW-1:0] class_index;
    begin
      class_after = (class_index == LAST_CLASS) ? {CLASS_IW{1'b0}} : class_index + 1'b1;
    end
  endfunction

  function [PORT_IW-1:0] onehot_index;
    input [NUM_PORTS-1:0] onehot;
    integer bit_index;
    begin
      onehot_index = {PORT_IW{1'b0}};
      for (bit_index = 0; bit_index < NUM_PORTS; bit_index = bit_index + 1) begin
        if (onehot[bit_index]) begin
          onehot_index = onehot_index | bit_index[PORT_IW-1:0];
        end
      end
    end
  endfunction

  wire sample;
  wire decide;

  // Crosspoint credits
  localparam COUNT_W = `LPPS_XP_COUNT_W;
  localparam [COUNT_W-1:0] XP_LIMIT = XP_CELLS;
  reg  [   NUM_PORTS*CREDIT_W-1:0] credit_reg;
  reg  [   NUM_PORTS*CREDIT_W-1:0] credit_next;
  wire [            NUM_PORTS-1:0] credit_available;
  wire [            NUM_PORTS-1:0] credit_taken;

  // Pointers and quota, per class
  reg  [  NUM_CLASSES*PORT_IW-1:0] primary_reg;
  reg  [  NUM_CLASSES*PORT_IW-1:0] primary_next;
  reg  [  NUM_CLASSES*PORT_IW-1:0] secondary_reg;
  reg  [  NUM_CLASSES*PORT_IW-1:0] secondary_next;
  reg  [    NUM_CLASSES*CNT_W-1:0] quota_reg;
  reg  [    NUM_CLASSES*CNT_W-1:0] quota_next;

  // Pointer masks: the primary as one-hot, the ports after it, and the
  // ports from the secondary on
  reg  [NUM_CLASSES*NUM_PORTS-1:0] primary_onehot_reg;
  reg  [NUM_CLASSES*NUM_PORTS-1:0] after_primary_reg;
  reg  [NUM_CLASSES*NUM_PORTS-1:0] from_secondary_reg;

  // Sampled VOQ state and search results, per class
  wire [          NUM_CLASSES-1:0] class_eligible;
  wire [          NUM_CLASSES-1:0] primary_eligible;
  wire [          NUM_CLASSES-1:0] primary_nonempty;
  wire [  NUM_CLASSES*PORT_IW-1:0] move_port;
  wire [    NUM_CLASSES*CNT_W-1:0] move_cells;
  wire [  NUM_CLASSES*PORT_IW-1:0] second_port;
  wire [          NUM_CLASSES-1:0] primary_bank;
  wire [          NUM_CLASSES-1:0] move_bank;
  wire [          NUM_CLASSES-1:0] second_bank;

  reg  [          NUM_CLASSES-1:0] primary_eligible_reg;
  reg  [          NUM_CLASSES-1:0] primary_nonempty_reg;
  reg  [  NUM_CLASSES*PORT_IW-1:0] move_port_reg;
  reg  [    NUM_CLASSES*CNT_W-1:0] move_cells_reg;
  reg  [  NUM_CLASSES*PORT_IW-1:0] second_port_reg;
  reg  [          NUM_CLASSES-1:0] primary_bank_reg;
  reg  [          NUM_CLASSES-1:0] move_bank_reg;
  reg  [          NUM_CLASSES-1:0] second_bank_reg;

  // Class DWRR. The weights are copied here, less one, because one register
  // field feeds every scheduler of the core.
  reg  [ NUM_CLASSES*WEIGHT_W-1:0] quantum_reg;
  reg  [             CLASS_IW-1:0] class_reg;
  reg  [             WEIGHT_W-1:0] remaining_reg;
  reg  [             CLASS_IW-1:0] class_next;
  reg  [             WEIGHT_W-1:0] remaining_next;

  // Class choice, made in the sample cycle. The class state moves only in
  // the decision cycle, which follows, so the choice is the same as one
  // made there.
  wire                             any_eligible;
  wire [             CLASS_IW-1:0] next_class;
  wire                             stay;
  reg                              any_eligible_reg;
  reg                              stay_reg;
  reg  [             CLASS_IW-1:0] chosen_class_reg;

  // Decision
  wire [             CLASS_IW-1:0] chosen_class;
  wire [          NUM_CLASSES-1:0] quota_spent;
  wire [  NUM_CLASSES*PORT_IW-1:0] class_dest;
  wire [          NUM_CLASSES-1:0] class_bank;
  wire [              PORT_IW-1:0] dest;
  wire                             decision;

  reg                              sched_valid_reg;
  reg  [              PORT_IW-1:0] sched_dest_reg;
  reg  [             CLASS_IW-1:0] sched_class_reg;
  reg                              sched_bank_reg;

  assign sample = (slot_phase == SAMPLE_PHASE);
  assign decide = (slot_phase == DECIDE_PHASE);

  // Credits seen by the sample, a strobe in the sample cycle included. With
  // live take counts a crosspoint has room while fewer than XP_CELLS of the
  // cells sent to it are untaken, and the lane itself must have room.
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_credit
      localparam [PORT_IW-1:0] PORT_CODE = port;
      if (LIVE_TAKE == 0) begin : g_strobe
        assign credit_available[port] =
            (credit_reg[port*CREDIT_W+:CREDIT_W] != {CREDIT_W{1'b0}}) || s_credit[port];
      end else begin : g_live
        reg  [COUNT_W-1:0] sent_reg;
        reg  [COUNT_W-1:0] take_reg;
        wire [COUNT_W-1:0] untaken;

        // Both counts start every session at 0, and the take count from the
        // far die is registered on entry
        always @(posedge clk) begin
          if (!rst_n || !s_lane_up) begin
            sent_reg <= {COUNT_W{1'b0}};
            take_reg <= {COUNT_W{1'b0}};
          end else begin
            take_reg <= s_take[port*COUNT_W+:COUNT_W];
            if (credit_taken[port]) begin
              sent_reg <= sent_reg + 1'b1;
            end
          end
        end

        assign untaken = sent_reg - take_reg;
        assign credit_available[port] = (untaken < XP_LIMIT) && s_lane_room;
      end
      assign credit_taken[port] = decision && (dest == PORT_CODE);
    end
  endgenerate

  // Sample stage, one search pair per class. The searches run a cycle ahead of
  // the pointer update, so we keep our own pointers rather than use the shared
  // arbiter, which moves its pointer in the cycle of its grant.
  genvar class_index;
  generate
    for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin : g_search
      wire    [      NUM_PORTS-1:0] eligible;
      wire    [      NUM_PORTS-1:0] nonempty;
      wire    [NUM_PORTS*CNT_W-1:0] cells;
      wire    [      NUM_PORTS-1:0] bank;
      wire    [      NUM_PORTS-1:0] primary_onehot;
      wire    [      NUM_PORTS-1:0] move_upper;
      wire    [      NUM_PORTS-1:0] move_pool;
      wire    [      NUM_PORTS-1:0] move_onehot;
      wire    [      NUM_PORTS-1:0] second_upper;
      wire    [      NUM_PORTS-1:0] second_pool;
      wire    [      NUM_PORTS-1:0] second_onehot;
      reg     [          CNT_W-1:0] cells_mux;
      integer                       mux_port;

      for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
        assign eligible[port] = s_voq_ready[port*NUM_CLASSES+class_index] && credit_available[port];
        assign cells[port*CNT_W+:CNT_W] = s_voq_cells[(port*NUM_CLASSES+class_index)*CNT_W+:CNT_W];
        assign nonempty[port] = (cells[port*CNT_W+:CNT_W] != {CNT_W{1'b0}});
        assign bank[port] = s_voq_bank[port*NUM_CLASSES+class_index];
      end

      assign primary_onehot = primary_onehot_reg[class_index*NUM_PORTS+:NUM_PORTS];

      // Move search from the port after the primary, wrapping
      assign move_upper = eligible & after_primary_reg[class_index*NUM_PORTS+:NUM_PORTS];
      assign move_pool = (|move_upper) ? move_upper : eligible;
      assign move_onehot = move_pool & (~move_pool + PORT_ONE);

      // Secondary search from the secondary pointer, wrapping
      assign second_upper = eligible & from_secondary_reg[class_index*NUM_PORTS+:NUM_PORTS];
      assign second_pool = (|second_upper) ? second_upper : eligible;
      assign second_onehot = second_pool & (~second_pool + PORT_ONE);

      always @(*) begin
        cells_mux = {CNT_W{1'b0}};
        for (mux_port = 0; mux_port < NUM_PORTS; mux_port = mux_port + 1) begin
          cells_mux = cells_mux | (cells[mux_port*CNT_W+:CNT_W] & {CNT_W{move_onehot[mux_port]}});
        end
      end

      assign class_eligible[class_index] = |eligible;
      assign primary_eligible[class_index] = |(eligible & primary_onehot);
      assign primary_nonempty[class_index] = |(nonempty & primary_onehot);
      assign move_port[class_index*PORT_IW+:PORT_IW] = onehot_index(move_onehot);
      assign move_cells[class_index*CNT_W+:CNT_W] = cells_mux;
      assign second_port[class_index*PORT_IW+:PORT_IW] = onehot_index(second_onehot);
      assign primary_bank[class_index] = |(bank & primary_onehot);
      assign move_bank[class_index] = |(bank & move_onehot);
      assign second_bank[class_index] = |(bank & second_onehot);
    end
  endgenerate

  // Class choice
  lpps_rr_pick #(
      .WIDTH(NUM_CLASSES),
      .IW   (CLASS_IW)
  ) u_class_pick (
      .request(class_eligible),
      .start  (class_after(class_reg)),
      .index  (next_class),
      .found  (any_eligible)
  );

  assign stay = class_eligible[class_reg] && (remaining_reg != {WEIGHT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      any_eligible_reg     <= 1'b0;
      stay_reg             <= 1'b0;
      chosen_class_reg     <= {CLASS_IW{1'b0}};
      primary_eligible_reg <= {NUM_CLASSES{1'b0}};
      primary_nonempty_reg <= {NUM_CLASSES{1'b0}};
      move_port_reg        <= {(NUM_CLASSES * PORT_IW) {1'b0}};
      move_cells_reg       <= {(NUM_CLASSES * CNT_W) {1'b0}};
      second_port_reg      <= {(NUM_CLASSES * PORT_IW) {1'b0}};
      primary_bank_reg     <= {NUM_CLASSES{1'b0}};
      move_bank_reg        <= {NUM_CLASSES{1'b0}};
      second_bank_reg      <= {NUM_CLASSES{1'b0}};
    end else if (sample) begin
      any_eligible_reg     <= any_eligible;
      stay_reg             <= stay;
      chosen_class_reg     <= stay ? class_reg : next_class;
      primary_eligible_reg <= primary_eligible;
      primary_nonempty_reg <= primary_nonempty;
      move_port_reg        <= move_port;
      move_cells_reg       <= move_cells;
      second_port_reg      <= second_port;
      primary_bank_reg     <= primary_bank;
      move_bank_reg        <= move_bank;
      second_bank_reg      <= second_bank;
    end
  end

  assign chosen_class = chosen_class_reg;
  assign decision = decide && any_eligible_reg;

  always @(*) begin
    class_next     = class_reg;
    remaining_next = remaining_reg;
    if (decision) begin
      class_next = chosen_class;
      if (stay_reg) begin
        remaining_next = remaining_reg - WEIGHT_ONE;
      end else begin
        remaining_next = quantum_reg[chosen_class*WEIGHT_W+:WEIGHT_W];
      end
    end
  end

  // Output choice within each class. A primary VOQ that shows no cells has
  // spent its quota, so a one-cell VOQ hands the slot on at once.
  generate
    for (class_index = 0; class_index < NUM_CLASSES; class_index = class_index + 1) begin : g_quota
      wire [PORT_IW-1:0] primary;
      assign primary = primary_reg[class_index*PORT_IW+:PORT_IW];
      assign quota_spent[class_index] = !primary_nonempty_reg[class_index] ||
          (quota_reg[class_index*CNT_W+:CNT_W] == {CNT_W{1'b0}});
      assign class_dest[class_index*PORT_IW+:PORT_IW] =
          quota_spent[class_index] ? move_port_reg[class_index*PORT_IW+:PORT_IW] :
          primary_eligible_reg[class_index] ? primary :
          second_port_reg[class_index*PORT_IW+:PORT_IW];
      assign class_bank[class_index] =
          quota_spent[class_index] ? move_bank_reg[class_index] :
          primary_eligible_reg[class_index] ? primary_bank_reg[class_index] :
          second_bank_reg[class_index];
    end
  endgenerate

  assign dest = class_dest[chosen_class*PORT_IW+:PORT_IW];

  // Pointer and quota update. Every class works out its own update and the
  // chosen class takes it, so the class choice only gates the write.
  integer update_class;
  always @(*) begin
    primary_next   = primary_reg;
    secondary_next = secondary_reg;
    quota_next     = quota_reg;
    for (update_class = 0; update_class < NUM_CLASSES; update_class = update_class + 1) begin
      if (decide && !primary_nonempty_reg[update_class]) begin
        quota_next[update_class*CNT_W+:CNT_W] = {CNT_W{1'b0}};
      end
      if (decision && (chosen_class == update_class[CLASS_IW-1:0])) begin
        if (quota_spent[update_class]) begin
          primary_next[update_class*PORT_IW+:PORT_IW] =
              move_port_reg[update_class*PORT_IW+:PORT_IW];
          quota_next[update_class*CNT_W+:CNT_W] =
              (move_cells_reg[update_class*CNT_W+:CNT_W] >> 1) +
              {{(CNT_W - 1) {1'b0}}, move_cells_reg[update_class*CNT_W]};
        end else if (primary_eligible_reg[update_class]) begin
          quota_next[update_class*CNT_W+:CNT_W] = quota_reg[update_class*CNT_W+:CNT_W] - CNT_ONE;
        end else begin
          secondary_next[update_class*PORT_IW+:PORT_IW] =
              port_after(second_port_reg[update_class*PORT_IW+:PORT_IW]);
        end
      end
    end
  end

  // Pointer masks follow the pointers
  integer mask_class;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (mask_class = 0; mask_class < NUM_CLASSES; mask_class = mask_class + 1) begin
        primary_onehot_reg[mask_class*NUM_PORTS+:NUM_PORTS] <= PORT_ONE;
        after_primary_reg[mask_class*NUM_PORTS+:NUM_PORTS]  <= PORT_ALL << 1;
        from_secondary_reg[mask_class*NUM_PORTS+:NUM_PORTS] <= PORT_ALL;
      end
    end else begin
      for (mask_class = 0; mask_class < NUM_CLASSES; mask_class = mask_class + 1) begin
        primary_onehot_reg[mask_class*NUM_PORTS+:NUM_PORTS] <=
            PORT_ONE << primary_next[mask_class*PORT_IW+:PORT_IW];
        after_primary_reg[mask_class*NUM_PORTS+:NUM_PORTS] <= PORT_ALL << port_after(
            primary_next[mask_class*PORT_IW+:PORT_IW]
        );
        from_secondary_reg[mask_class*NUM_PORTS+:NUM_PORTS] <=
            PORT_ALL << secondary_next[mask_class*PORT_IW+:PORT_IW];
      end
    end
  end

  // Credit counters
  integer credit_port;
  always @(*) begin
    credit_next = credit_reg;
    for (credit_port = 0; credit_port < NUM_PORTS; credit_port = credit_port + 1) begin
      case ({
        s_credit[credit_port], credit_taken[credit_port]
      })
        2'b10: begin
          credit_next[credit_port*CREDIT_W+:CREDIT_W] =
              credit_reg[credit_port*CREDIT_W+:CREDIT_W] + CREDIT_ONE;
        end
        2'b01: begin
          credit_next[credit_port*CREDIT_W+:CREDIT_W] =
              credit_reg[credit_port*CREDIT_W+:CREDIT_W] - CREDIT_ONE;
        end
        default: ;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg      <= {NUM_PORTS{CREDITS_PER_OUTPUT}};
      primary_reg     <= {(NUM_CLASSES * PORT_IW) {1'b0}};
      secondary_reg   <= {(NUM_CLASSES * PORT_IW) {1'b0}};
      quota_reg       <= {(NUM_CLASSES * CNT_W) {1'b0}};
      class_reg       <= LAST_CLASS;
      remaining_reg   <= {WEIGHT_W{1'b0}};
      sched_valid_reg <= 1'b0;
      sched_dest_reg  <= {PORT_IW{1'b0}};
      sched_class_reg <= {CLASS_IW{1'b0}};
      sched_bank_reg  <= 1'b0;
    end else begin
      credit_reg      <= credit_next;
      primary_reg     <= primary_next;
      secondary_reg   <= secondary_next;
      quota_reg       <= quota_next;
      class_reg       <= class_next;
      remaining_reg   <= remaining_next;
      sched_valid_reg <= decision;
      if (decision) begin
        sched_dest_reg  <= dest;
        sched_class_reg <= chosen_class;
        sched_bank_reg  <= class_bank[chosen_class];
      end
    end
  end

  integer weight_class;
  always @(posedge clk) begin
    for (weight_class = 0; weight_class < NUM_CLASSES; weight_class = weight_class + 1) begin
      quantum_reg[weight_class*WEIGHT_W+:WEIGHT_W] <=
          cfg_weight[weight_class*WEIGHT_W+:WEIGHT_W] - WEIGHT_ONE;
    end
  end

  assign m_sched_valid = sched_valid_reg;

  // The input buffer steers its cell write away from the bank being read in
  // the cycle it gets the decision, so the head cell's bank travels with it
  // rather than being selected there from every VOQ of the input.
  assign m_sched_bank  = sched_bank_reg;

  generate
    if (PORT_IW < `LPPS_PORT_W) begin : g_dest_pad
      assign m_sched_dest = {{(`LPPS_PORT_W - PORT_IW) {1'b0}}, sched_dest_reg};
    end else begin : g_dest_full
      assign m_sched_dest = sched_dest_reg;
    end
    if (CLASS_IW < `LPPS_CLASS_W) begin : g_class_pad
      assign m_sched_class = {{(`LPPS_CLASS_W - CLASS_IW) {1'b0}}, sched_class_reg};
    end else begin : g_class_full
      assign m_sched_class = sched_class_reg;
    end
  endgenerate

endmodule
