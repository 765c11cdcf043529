// Idle slots of the input schedulers, per plane, printed with +IDLE_REPORT
`include "lpps_defs.vh"

module lpps_tb_idle;
  import lpps_tb_pkg::*;

`ifndef LPPS_NETLIST
`ifdef LPPS_TB_DIE
  `define IDLE_ISCH lpps_die_tb.dut.u_port_side.g_in[i].g_sched[k].u_isch
`else
  `define IDLE_ISCH lpps_tb.dut.u_port_side.g_in[i].g_sched[k].u_isch
`endif

`ifdef LPPS_TB_DIE
  localparam int XP_LIMIT = `LPPS_XP_CELLS_DIE;
`else
  localparam int XP_LIMIT = `LPPS_XP_CELLS_SINGLE;
`endif
  localparam int COUNT_W = `LPPS_XP_COUNT_W;

  // Reasons for a slot without a decision
  localparam int LANE_DOWN = 0;
  localparam int NO_ROOM = 1;
  localparam int TAKE_IN_FLIGHT = 2;
  localparam int XP_FULL = 3;
  localparam int REASONS = 4;

  // Set without an initial block, which would add a process and could move the test's seeds
  bit enabled = $test$plusargs("IDLE_REPORT");
  longint demand[NUM_PORTS][NUM_PLANES];
  longint decided[NUM_PORTS][NUM_PLANES];
  longint idle[NUM_PORTS][NUM_PLANES][REASONS];

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
    for (genvar k = 0; k < NUM_PLANES; k++) begin : g_sched
      wire any_ready = |`IDLE_ISCH.s_voq_ready;
      wire [NUM_PORTS-1:0] sendable;

      // Outputs with cells waiting that the plane itself could take. The core
      // build has no such count, and there we keep no per-output nets, because
      // at 32 ports they would be 8,192 of them.
`ifdef LPPS_TB_DIE
      wire [NUM_PORTS-1:0] ready;
      for (genvar j = 0; j < NUM_PORTS; j++) begin : g_out
        assign ready[j] = |`IDLE_ISCH.s_voq_ready[j*NUM_CLASSES+:NUM_CLASSES];
        // The take count the plane die holds now, against the one the scheduler has received
        wire [COUNT_W-1:0] sent = `IDLE_ISCH.g_credit[j].g_live.sent_reg;
        wire [COUNT_W-1:0] taken = lpps_die_tb.g_plane[k].u_die.take_count[(i*NUM_PORTS+j)*COUNT_W+:COUNT_W];
        wire [COUNT_W-1:0] untaken = sent - taken;
        assign sendable[j] = ready[j] && (untaken < XP_LIMIT);
      end
`else
      assign sendable = '0;
`endif

      always @(posedge `IDLE_ISCH.clk) begin
        if (enabled && `IDLE_ISCH.rst_n && `IDLE_ISCH.sample && any_ready) begin
          demand[i][k]++;
          if (`IDLE_ISCH.any_eligible) decided[i][k]++;
          else if (!`IDLE_ISCH.s_lane_up) idle[i][k][LANE_DOWN]++;
          else if (!`IDLE_ISCH.s_lane_room) idle[i][k][NO_ROOM]++;
          else if (|sendable) idle[i][k][TAKE_IN_FLIGHT]++;
          else idle[i][k][XP_FULL]++;
        end
      end
    end
  end

  final begin
    longint plane_demand, plane_decided, plane_idle[REASONS];
    if (enabled) begin
      $display(
          "idle: plane   slots with cells   decisions   lane down   no lane room   take in flight   crosspoint full");
      for (int k = 0; k < NUM_PLANES; k++) begin
        plane_demand  = 0;
        plane_decided = 0;
        plane_idle    = '{default: 0};
        for (int i = 0; i < NUM_PORTS; i++) begin
          plane_demand += demand[i][k];
          plane_decided += decided[i][k];
          for (int r = 0; r < REASONS; r++) plane_idle[r] += idle[i][k][r];
        end
        $display("idle: %5d   %16d   %9d   %9d   %12d   %14d   %15d", k, plane_demand,
                 plane_decided, plane_idle[LANE_DOWN], plane_idle[NO_ROOM],
                 plane_idle[TAKE_IN_FLIGHT], plane_idle[XP_FULL]);
      end
    end
  end

  `undef IDLE_ISCH
`endif

endmodule
