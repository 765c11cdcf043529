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

  function automatic int point_cells(int point);
    return int'(xpoint_cells[CELLS_W*point+:CELLS_W]);
  endfunction

  // The counts of a point move only on its own events. Each credit out keeps
  // the cycle of its decision, so nothing has to age in the other cycles.
  int                          held       [POINTS];
  int                          forward    [POINTS];
  longint                      decided_at [POINTS] [XP_CELLS];
  longint                      cycle;
  logic   [        POINTS-1:0] moved;
  logic   [CELLS_W*POINTS-1:0] cells_seen;
  logic                        check_all;

  function automatic logic decided_at_point(int point);
    automatic int plane = point / (NP * NP);
    automatic int source = (point / NP) % NP;
    return sched_valid[source*NK+plane] && decided_dest(source, plane) == point % NP;
  endfunction

  function automatic logic arrived_at_point(int point);
    automatic int plane = point / (NP * NP);
    automatic int source = (point / NP) % NP;
    return pin_valid[plane*NP+source] && pin_sop[plane*NP+source] && arrival_dest(
        plane, source
    ) == point % NP;
  endfunction

  // Every event of the point in this cycle at once, so a point with several
  // events gets the same update each time
  task automatic update_point(int point);
    automatic logic decided = decided_at_point(point);
    automatic logic arrived = arrived_at_point(point);
    automatic int outstanding = XP_CELLS - held[point];
    automatic longint stamps[XP_CELLS] = decided_at[point];

    held[point]    <= held[point] - int'(decided) + int'(xp_credit[point]);
    forward[point] <= forward[point] + int'(decided) - int'(arrived);
    moved[point]   <= 1'b1;

    // Credits out, oldest first
    if (xp_credit[point]) begin
      for (int slot = 0; slot < XP_CELLS - 1; slot++) stamps[slot] = stamps[slot+1];
      outstanding--;
    end
    if (decided && outstanding >= 0 && outstanding < XP_CELLS) stamps[outstanding] = cycle;
    decided_at[point] <= stamps;
  endtask

  task automatic check_point(int point);
    automatic int plane = point / (NP * NP);
    automatic int source = (point / NP) % NP;
    automatic int target = point % NP;

    a_loop_sum :
    assert (held[point] + forward[point] + point_cells(point) + int'(xp_credit[point]) == XP_CELLS)
    else
      $error(
          "lpps_top: plane %0d crosspoint (%0d, %0d) credits do not add up to %0d (%0d held, %0d on the way, %0d cells, %0d returning)",
          plane,
          source,
          target,
          XP_CELLS,
          held[point],
          forward[point],
          point_cells(
              point
          ),
          xp_credit[point]
      );

    a_loop_occupancy :
    assert (point_cells(point) <= XP_CELLS)
    else
      $error(
          "lpps_top: plane %0d crosspoint (%0d, %0d) holds %0d cells, more than %0d",
          plane,
          source,
          target,
          point_cells(
              point
          ),
          XP_CELLS
      );

    a_loop_return :
    assert (!xp_credit[point] || cycle - decided_at[point][0] <= RETURN_LIMIT)
    else
      $error(
          "lpps_top: plane %0d crosspoint (%0d, %0d) credit back after %0d cycles, later than %0d",
          plane,
          source,
          target,
          cycle - decided_at[point][0],
          RETURN_LIMIT
      );
  endtask

  // The units take their reset one register after rst_n, so the loop is
  // followed from that copy. It starts low to stand for the reset before
  // the first edge.
  logic units_rst_n = 1'b0;

  always @(posedge clk) units_rst_n <= rst_n;

  // The checks read the counts and the crosspoints before the edge, as the
  // assertions sampled them, on the points that moved at the last edge, have
  // a credit now or changed their cells. After a reset every point is checked
  // once.
  always_ff @(posedge clk) begin
    moved      <= '0;
    cells_seen <= xpoint_cells;

    if (!units_rst_n) begin
      for (int point = 0; point < POINTS; point++) begin
        held[point]    <= XP_CELLS;
        forward[point] <= 0;
      end
      check_all <= 1'b1;
    end else begin
      check_all <= 1'b0;
      cycle     <= cycle + 1;

      // Checks, one row of outputs at a time
      for (int row = 0; row < NK * NP; row++) begin
        automatic int first = row * NP;
        if (check_all || moved[first+:NP] != '0 || xp_credit[first+:NP] != '0 ||
            xpoint_cells[CELLS_W*first+:CELLS_W*NP] !== cells_seen[CELLS_W*first+:CELLS_W*NP]) begin
          for (int point = first; point < first + NP; point++) begin
            if (check_all || moved[point] || xp_credit[point] ||
                xpoint_cells[CELLS_W*point+:CELLS_W] !== cells_seen[CELLS_W*point+:CELLS_W]) begin
              check_point(point);
            end
          end
        end
      end

      // Decisions and arrivals, one per input and plane
      for (int plane = 0; plane < NK; plane++) begin
        for (int source = 0; source < NP; source++) begin
          if (sched_valid[source*NK+plane] && decided_dest(source, plane) < NP) begin
            update_point(point_of(plane, source, decided_dest(source, plane)));
          end
          if (pin_valid[plane*NP+source] && pin_sop[plane*NP+source] && arrival_dest(
                  plane, source
              ) < NP) begin
            update_point(point_of(plane, source, arrival_dest(plane, source)));
          end
        end
      end

      // Credits back from the planes
      if (xp_credit != '0) begin
        for (int row = 0; row < NK * NP; row++) begin
          if (xp_credit[row*NP+:NP] != '0) begin
            for (int point = row * NP; point < (row + 1) * NP; point++) begin
              if (xp_credit[point]) update_point(point);
            end
          end
        end
      end
    end
  end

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
