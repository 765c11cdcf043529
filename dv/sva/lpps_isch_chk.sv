// Checker for lpps_isch
`include "lpps_defs.vh"

// We keep our own crosspoint credit count from the ports (two per output,
// less decisions, plus credit strobes) and our own copy of the eligible set
// taken in the sample cycle, the one before the decision phase. With live
// take counts we keep our own send count per output instead, cleared while
// the lane is not up, and our own copy of the take count registered on entry.
module lpps_isch_chk #(
    parameter int NUM_PORTS   = 16,
    parameter int NUM_CLASSES = 4,
    parameter int PLANE_INDEX = 0,
    parameter int PHASE_W     = 2,
    parameter int PORT_W      = 4,
    parameter int CLASS_W     = 2,
    parameter int LIVE_TAKE   = 0,
    parameter int XP_CELLS    = 2,
    parameter int COUNT_W     = 4,
    parameter int POINTER_W   = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [              PHASE_W-1:0] slot_phase,
    input logic [NUM_PORTS*NUM_CLASSES-1:0] s_voq_ready,
    input logic [NUM_PORTS*NUM_CLASSES-1:0] s_voq_bank,
    input logic [            NUM_PORTS-1:0] s_credit,
    input logic                             s_lane_up,
    input logic                             s_lane_room,
    input logic [    NUM_PORTS*COUNT_W-1:0] s_take,
    input logic                             m_sched_valid,
    input logic [               PORT_W-1:0] m_sched_dest,
    input logic [              CLASS_W-1:0] m_sched_class,
    input logic                             m_sched_bank,
    input logic [          NUM_PORTS*2-1:0] credit_held,
    input logic [NUM_CLASSES*POINTER_W-1:0] primary,
    input logic [NUM_CLASSES*POINTER_W-1:0] secondary,
    input logic [NUM_CLASSES*NUM_PORTS-1:0] primary_onehot,
    input logic [NUM_CLASSES*NUM_PORTS-1:0] after_primary,
    input logic [NUM_CLASSES*NUM_PORTS-1:0] from_secondary
);

  localparam int NUM_PHASES = 1 << PHASE_W;
  localparam int SAMPLE_PHASE = (PLANE_INDEX + NUM_PHASES - 1) % NUM_PHASES;
  localparam int PRESENT_PHASE = (PLANE_INDEX + 1) % NUM_PHASES;

  localparam int COUNT_MOD = 1 << COUNT_W;

  int credits[NUM_PORTS];
  int sent[NUM_PORTS];
  int taken[NUM_PORTS];
  logic [NUM_PORTS-1:0] credit_moved;
  logic [NUM_PORTS-1:0] room;
  logic [NUM_PORTS*NUM_CLASSES-1:0] sampled_eligible;
  logic [NUM_PORTS*NUM_CLASSES-1:0] sampled_bank;
  logic sampled_once;
  logic lane_up_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        credits[port] <= 2;
        sent[port] <= 0;
        taken[port] <= 0;
      end
      credit_moved <= '0;
      sampled_eligible <= '0;
      sampled_bank <= '0;
      sampled_once <= 1'b0;
      lane_up_before <= 1'b0;
    end else begin
      // Only the outputs with a credit or the decision move
      credit_moved <= '0;
      if (s_credit != '0) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (s_credit[port]) begin
            credits[port] <= credits[port] + 1 - int'(m_sched_valid && (int'(m_sched_dest) == port));
            credit_moved[port] <= 1'b1;
          end
        end
      end
      if (m_sched_valid && int'(m_sched_dest) < NUM_PORTS && !s_credit[m_sched_dest]) begin
        credits[m_sched_dest] <= credits[m_sched_dest] - 1;
        credit_moved[m_sched_dest] <= 1'b1;
      end

      // A decision counts as sent in the cycle before it is presented, and
      // only if the lane was up then, so our count trails by a cycle
      lane_up_before <= s_lane_up;
      if (LIVE_TAKE != 0) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (!s_lane_up) begin
            sent[port]  <= 0;
            taken[port] <= 0;
          end else begin
            taken[port] <= int'(s_take[port*COUNT_W+:COUNT_W]);
            sent[port]  <= (sent[port] +
                int'(lane_up_before && m_sched_valid && (int'(m_sched_dest) == port))) % COUNT_MOD;
          end
        end
      end
      if (32'(slot_phase) == SAMPLE_PHASE) begin
        sampled_once <= 1'b1;
        sampled_bank <= s_voq_bank;
        for (int port = 0; port < NUM_PORTS; port++) begin
          for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
            sampled_eligible[port*NUM_CLASSES+class_index] <=
                s_voq_ready[port*NUM_CLASSES+class_index] &&
                ((LIVE_TAKE != 0) ? room[port] : (credits[port] > 0 || s_credit[port]));
          end
        end
      end
    end
  end

  // Room from the live counts, as the sample must see it
  logic [NUM_PORTS-1:0] untaken_ok;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      automatic int untaken = (sent[port] - taken[port] + COUNT_MOD) % COUNT_MOD;
      room[port] = (untaken < XP_CELLS) && s_lane_room;
      untaken_ok[port] = (untaken <= XP_CELLS);
    end
  end

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({slot_phase, s_credit}))
  else $error("lpps_isch[%0d]: slot_phase or s_credit is X", PLANE_INDEX);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      m_sched_valid
  ) && (!m_sched_valid || !$isunknown(
      {m_sched_dest, m_sched_class}
  )))
  else $error("lpps_isch[%0d]: decision is X", PLANE_INDEX);

  a_phase :
  assert property (@(posedge clk) disable iff (!rst_n) m_sched_valid |-> 32'(slot_phase) == PRESENT_PHASE)
  else $error("lpps_isch[%0d]: decision presented in phase %0d", PLANE_INDEX, $sampled(slot_phase));

  a_dest_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_sched_valid |-> 32'(m_sched_dest) < NUM_PORTS)
  else $error("lpps_isch[%0d]: dest %0d out of range", PLANE_INDEX, $sampled(m_sched_dest));

  a_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_sched_valid |-> sampled_eligible[32'(m_sched_dest)*NUM_CLASSES+32'(m_sched_class)])
  else
    $error(
        "lpps_isch[%0d]: decision (%0d, %0d) names a VOQ that was not eligible",
        PLANE_INDEX,
        $sampled(
            m_sched_dest
        ),
        $sampled(
            m_sched_class
        )
    );

  a_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_sched_valid |-> m_sched_bank == sampled_bank[32'(m_sched_dest)*NUM_CLASSES+32'(m_sched_class)])
  else
    $error(
        "lpps_isch[%0d]: decision (%0d, %0d) names bank %0b, sampled the other",
        PLANE_INDEX,
        $sampled(
            m_sched_dest
        ),
        $sampled(
            m_sched_class
        ),
        $sampled(
            m_sched_bank
        )
    );

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n)
      sampled_once && 32'(slot_phase) == PRESENT_PHASE && (|sampled_eligible) |-> m_sched_valid)
  else $error("lpps_isch[%0d]: slot left idle with an eligible VOQ", PLANE_INDEX);

  // The held count trails our own by the decision on its way out
  logic [NUM_PORTS-1:0] held_ok;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      held_ok[port] = int'(credit_held[2*port+:2]) ==
          credits[port] - int'(m_sched_valid && (int'(m_sched_dest) == port));
    end
  end

  // The pointer masks match the pointers in every cycle
  logic [NUM_CLASSES-1:0] masks_ok;

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      automatic int first = int'(primary[class_index*POINTER_W+:POINTER_W]);
      automatic int second = int'(secondary[class_index*POINTER_W+:POINTER_W]);
      masks_ok[class_index] = 1'b1;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (primary_onehot[class_index*NUM_PORTS+port] != (port == first) ||
            after_primary[class_index*NUM_PORTS+port] !=
                ((first == NUM_PORTS - 1) || (port > first)) ||
            from_secondary[class_index*NUM_PORTS+port] != (port >= second)) begin
          masks_ok[class_index] = 1'b0;
        end
      end
    end
  end

  a_pointer_masks :
  assert property (@(posedge clk) disable iff (!rst_n) &masks_ok)
  else
    $error("lpps_isch[%0d]: pointer masks differ from the pointers (%b)", PLANE_INDEX, ~masks_ok);


  if (LIVE_TAKE == 0) begin : g_strobe
    // Credits per output stay in [0, 2], checked after each change
    always_ff @(posedge clk) begin
      if (rst_n && credit_moved != '0) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (credit_moved[port])
            a_credit_range :
            assert (credits[port] >= 0 && credits[port] <= 2)
            else
              $error(
                  "lpps_isch[%0d]: output %0d holds %0d crosspoint credits",
                  PLANE_INDEX,
                  port,
                  credits[port]
              );
        end
      end
    end

    a_credit_held :
    assert property (@(posedge clk) disable iff (!rst_n) &held_ok)
    else
      $error("lpps_isch[%0d]: held credits differ from the port count (%b)", PLANE_INDEX, ~held_ok);
  end else begin : g_live
    // No crosspoint ever holds more than XP_CELLS cells sent and not taken,
    // which also holds the far die to take counts that never run ahead
    a_untaken :
    assert property (@(posedge clk) disable iff (!rst_n) s_lane_up |-> &untaken_ok)
    else
      $error(
          "lpps_isch[%0d]: more than %0d cells untaken (%b)", PLANE_INDEX, XP_CELLS, ~untaken_ok
      );

    a_lane_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {s_lane_up, s_lane_room}
    ) && (!s_lane_up || !$isunknown(
        s_take
    )))
    else $error("lpps_isch[%0d]: lane state or take count is X", PLANE_INDEX);

    // A lane that is not up has no room
    a_room_up :
    assert property (@(posedge clk) disable iff (!rst_n) s_lane_room |-> $past(s_lane_up))
    else $error("lpps_isch[%0d]: lane room with the lane not up", PLANE_INDEX);
  end

endmodule

bind lpps_isch lpps_isch_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_CLASSES(NUM_CLASSES),
    .PLANE_INDEX(PLANE_INDEX),
    .PHASE_W    (`LPPS_PHASE_W),
    .PORT_W     (`LPPS_PORT_W),
    .LIVE_TAKE  (LIVE_TAKE),
    .XP_CELLS   (XP_CELLS),
    .COUNT_W    (`LPPS_XP_COUNT_W)
) u_isch_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .slot_phase    (slot_phase),
    .s_voq_ready   (s_voq_ready),
    .s_voq_bank    (s_voq_bank),
    .s_credit      (s_credit),
    .s_lane_up     (s_lane_up),
    .s_lane_room   (s_lane_room),
    .s_take        (s_take),
    .m_sched_valid (m_sched_valid),
    .m_sched_dest  (m_sched_dest),
    .m_sched_class (m_sched_class),
    .m_sched_bank  (m_sched_bank),
    .credit_held   (credit_reg),
    .primary       (primary_reg),
    .secondary     (secondary_reg),
    .primary_onehot(primary_onehot_reg),
    .after_primary (after_primary_reg),
    .from_secondary(from_secondary_reg)
);
