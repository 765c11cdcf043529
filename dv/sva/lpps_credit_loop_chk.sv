// Checker for the crosspoint credit loop, bound to lpps_top
`include "lpps_defs.vh"

// Per crosspoint (plane, input, output) we count the credits held at the
// input scheduler from its ports, as lpps_isch_chk does and checks against
// the scheduler's own count, and the decisions whose cell has not yet reached
// the plane. With the cells held in the crosspoint and the credit strobe on
// its way back they must add up to the crosspoint depth.
module lpps_credit_loop_chk #(
    parameter int NUM_PORTS  = 16,
    parameter int NUM_PLANES = 4,
    parameter int XP_CELLS   = 2,
    parameter int CELLS_W    = 2
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic [                  NUM_PORTS*NUM_PLANES-1:0] sched_valid,
    input logic [     NUM_PORTS*NUM_PLANES*`LPPS_PORT_W-1:0] sched_dest,
    input logic [                  NUM_PLANES*NUM_PORTS-1:0] pin_valid,
    input logic [                  NUM_PLANES*NUM_PORTS-1:0] pin_sop,
    input logic [      NUM_PLANES*NUM_PORTS*`LPPS_HDR_W-1:0] pin_hdr,
    input logic [        NUM_PLANES*NUM_PORTS*NUM_PORTS-1:0] xp_credit,
    input logic [NUM_PLANES*CELLS_W*NUM_PORTS*NUM_PORTS-1:0] xpoint_cells
);

  localparam int NP = NUM_PORTS;
  localparam int NK = NUM_PLANES;
  localparam int POINTS = NK * NP * NP;

  // A credit is back at most this long after its decision left the
  // scheduler: four cycles with the output free. Each cell of a crosspoint
  // can be passed over once by every other input after the cell ahead of it
  // was taken, so one round of one slot per other input for each cell.
  //
  // In the 32-port family a slot is eight cycles and a credit can be used by
  // the very next decision, so a cell can be decided while the cell ahead of
  // it still waits out its round. That adds the slot of the cell ahead.
`ifdef LPPS_32
  localparam int SLOT_CYCLES = 8;
  localparam int EXTRA_SLOTS = 1;
`else
  localparam int SLOT_CYCLES = 4;
  localparam int EXTRA_SLOTS = 0;
`endif
  localparam int RETURN_LIMIT = 4 + SLOT_CYCLES * (XP_CELLS * (NP - 1) + EXTRA_SLOTS);

  function automatic int point_of(int plane, int source, int target);
    return (plane * NP + source) * NP + target;
  endfunction

  function automatic int decided_dest(int source, int plane);
    return int'(sched_dest[(source*NK+plane)*`LPPS_PORT_W+:`LPPS_PORT_W]);
  endfunction

  function automatic int arrival_dest(int plane, int source);
    logic [`LPPS_HDR_W-1:0] hdr;
    hdr = pin_hdr[(plane*NP+source)*`LPPS_HDR_W+:`LPPS_HDR_W];
    return int'(hdr[`LPPS_HDR_DEST]);
  endfunction

  // The units take their reset one register after rst_n, so the loop is
  // followed from that copy. It starts low to stand for the reset before
  // the first edge.
  logic units_rst_n = 1'b0;

  always @(posedge clk) units_rst_n <= rst_n;

  int                held         [POINTS];
  int                forward      [POINTS];
  int                age          [POINTS] [XP_CELLS];
  logic [POINTS-1:0] sum_ok;
  logic [POINTS-1:0] occupancy_ok;
  logic [POINTS-1:0] return_ok;

  always_ff @(posedge clk) begin
    if (!units_rst_n) begin
      for (int point = 0; point < POINTS; point++) begin
        held[point]    <= XP_CELLS;
        forward[point] <= 0;
      end
    end else begin
      for (int plane = 0; plane < NK; plane++) begin
        for (int source = 0; source < NP; source++) begin
          for (int target = 0; target < NP; target++) begin
            automatic int point = point_of(plane, source, target);
            automatic int outstanding = XP_CELLS - held[point];
            automatic int ages[XP_CELLS];
            automatic
            logic
            decided = sched_valid[source*NK+plane] && (decided_dest(
                source, plane
            ) == target);
            automatic
            logic
            arrived = pin_valid[plane*NP+source] && pin_sop[plane*NP+source] && (arrival_dest(
                plane, source
            ) == target);

            held[point]    <= held[point] - int'(decided) + int'(xp_credit[point]);
            forward[point] <= forward[point] + int'(decided) - int'(arrived);

            // Ages of the credits out, oldest first
            for (int slot = 0; slot < XP_CELLS; slot++) begin
              ages[slot] = age[point][slot] + 1;
            end
            if (xp_credit[point]) begin
              for (int slot = 0; slot < XP_CELLS - 1; slot++) begin
                ages[slot] = ages[slot+1];
              end
              outstanding--;
            end
            if (decided && outstanding >= 0 && outstanding < XP_CELLS) begin
              ages[outstanding] = 1;
            end
            for (int slot = 0; slot < XP_CELLS; slot++) begin
              age[point][slot] <= ages[slot];
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int point = 0; point < POINTS; point++) begin
      automatic int cells = int'(xpoint_cells[CELLS_W*point+:CELLS_W]);
      sum_ok[point] = held[point] + forward[point] + cells + int'(xp_credit[point]) == XP_CELLS;
      occupancy_ok[point] = cells <= XP_CELLS;
      return_ok[point] = !xp_credit[point] || age[point][0] <= RETURN_LIMIT;
    end
  end

  a_loop_sum :
  assert property (@(posedge clk) disable iff (!units_rst_n) &sum_ok)
  else $error("lpps_top: crosspoint credits do not add up to %0d (%b)", XP_CELLS, ~sum_ok);

  a_loop_occupancy :
  assert property (@(posedge clk) disable iff (!units_rst_n) &occupancy_ok)
  else $error("lpps_top: crosspoint holds more than %0d cells (%b)", XP_CELLS, ~occupancy_ok);

  a_loop_return :
  assert property (@(posedge clk) disable iff (!units_rst_n) &return_ok)
  else $error("lpps_top: crosspoint credit back later than %0d cycles", RETURN_LIMIT);

  // A decision's cell reaches the plane two cycles after the decision leaves
  // the scheduler
  for (genvar source = 0; source < NP; source++) begin : g_source
    for (genvar plane = 0; plane < NK; plane++) begin : g_plane
      localparam int DEST_AT = (source * NK + plane) * `LPPS_PORT_W;
      localparam int HDR_AT = (plane * NP + source) * `LPPS_HDR_W;

      a_forward_latency :
      assert property (@(posedge clk) disable iff (!units_rst_n)
          sched_valid[source*NK+plane] |-> ##2 pin_valid[plane*NP+source] &&
          pin_sop[plane*NP+source] &&
          pin_hdr[HDR_AT+:`LPPS_PORT_W] == $past(
          sched_dest[DEST_AT+:`LPPS_PORT_W], 2
      ))
      else
        $error(
            "lpps_top: input %0d plane %0d cell not on the plane two cycles after its decision",
            source,
            plane
        );
    end
  end

endmodule

bind lpps_top lpps_credit_loop_chk #(
    .NUM_PORTS (NUM_PORTS),
    .NUM_PLANES(NUM_PLANES),
    .XP_CELLS  (`LPPS_XP_CELLS_SINGLE),
    .CELLS_W   ($clog2(`LPPS_XP_CELLS_SINGLE + 1))
) u_credit_loop_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sched_valid(u_port_side.sched_valid),
    .sched_dest(u_port_side.sched_dest),
    .pin_valid(pin_valid),
    .pin_sop(pin_sop),
    .pin_hdr(pin_hdr),
    .xp_credit(xp_credit),
`ifdef LPPS_32
    .xpoint_cells({
      g_plane[7].u_plane.xpoint_cells,
      g_plane[6].u_plane.xpoint_cells,
      g_plane[5].u_plane.xpoint_cells,
      g_plane[4].u_plane.xpoint_cells,
      g_plane[3].u_plane.xpoint_cells,
      g_plane[2].u_plane.xpoint_cells,
      g_plane[1].u_plane.xpoint_cells,
      g_plane[0].u_plane.xpoint_cells
    })
`else
    .xpoint_cells({
      g_plane[3].u_plane.xpoint_cells,
      g_plane[2].u_plane.xpoint_cells,
      g_plane[1].u_plane.xpoint_cells,
      g_plane[0].u_plane.xpoint_cells
    })
`endif
);
