// Checker for the crosspoint credit loop, bound to lpps_top
`include "lpps_defs.vh"

// Per crosspoint (plane, input, output) we count the credits held at the
// input scheduler from its ports, as lpps_isch_chk does and checks against
// the scheduler's own count, and the decisions whose cell has not yet reached
// the plane. With the cells held in the crosspoint and the credit strobe on
// its way back they must add up to two.
module lpps_credit_loop_chk #(
    parameter int NUM_PORTS  = 16,
    parameter int NUM_PLANES = 4
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic [             NUM_PORTS*NUM_PLANES-1:0] sched_valid,
    input logic [NUM_PORTS*NUM_PLANES*`LPPS_PORT_W-1:0] sched_dest,
    input logic [             NUM_PLANES*NUM_PORTS-1:0] pin_valid,
    input logic [             NUM_PLANES*NUM_PORTS-1:0] pin_sop,
    input logic [ NUM_PLANES*NUM_PORTS*`LPPS_HDR_W-1:0] pin_hdr,
    input logic [   NUM_PLANES*NUM_PORTS*NUM_PORTS-1:0] xp_credit,
    input logic [ NUM_PLANES*2*NUM_PORTS*NUM_PORTS-1:0] xpoint_cells
);

  localparam int NP = NUM_PORTS;
  localparam int NK = NUM_PLANES;
  localparam int POINTS = NK * NP * NP;

  // A credit is back at most this long after its decision left the
  // scheduler: four cycles with the output free. A crosspoint's first cell
  // can be passed over once by every other input, and its second cell again
  // after the first was taken, so two rounds of one slot per other input.
  localparam int RETURN_LIMIT = 4 + 8 * (NP - 1);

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

  int                held         [POINTS];
  int                forward      [POINTS];
  int                age_first    [POINTS];
  int                age_second   [POINTS];
  logic [POINTS-1:0] sum_ok;
  logic [POINTS-1:0] occupancy_ok;
  logic [POINTS-1:0] return_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int point = 0; point < POINTS; point++) begin
        held[point]    <= 2;
        forward[point] <= 0;
      end
    end else begin
      for (int plane = 0; plane < NK; plane++) begin
        for (int source = 0; source < NP; source++) begin
          for (int target = 0; target < NP; target++) begin
            automatic int point = point_of(plane, source, target);
            automatic int outstanding = 2 - held[point];
            automatic int first = age_first[point] + 1;
            automatic int second = age_second[point] + 1;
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
            if (xp_credit[point]) begin
              first = second;
              outstanding--;
            end
            if (decided) begin
              if (outstanding == 0) first = 1;
              else second = 1;
            end
            age_first[point]  <= first;
            age_second[point] <= second;
          end
        end
      end
    end
  end

  always_comb begin
    for (int point = 0; point < POINTS; point++) begin
      automatic int cells = int'(xpoint_cells[2*point+:2]);
      sum_ok[point] = held[point] + forward[point] + cells + int'(xp_credit[point]) == 2;
      occupancy_ok[point] = cells <= 2;
      return_ok[point] = !xp_credit[point] || age_first[point] <= RETURN_LIMIT;
    end
  end

  a_loop_sum :
  assert property (@(posedge clk) disable iff (!rst_n) &sum_ok)
  else $error("lpps_top: crosspoint credits do not add up to two (%b)", ~sum_ok);

  a_loop_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) &occupancy_ok)
  else $error("lpps_top: crosspoint holds more than two cells (%b)", ~occupancy_ok);

  a_loop_return :
  assert property (@(posedge clk) disable iff (!rst_n) &return_ok)
  else $error("lpps_top: crosspoint credit back later than %0d cycles", RETURN_LIMIT);

  // A decision's cell reaches the plane two cycles after the decision leaves
  // the scheduler
  for (genvar source = 0; source < NP; source++) begin : g_source
    for (genvar plane = 0; plane < NK; plane++) begin : g_plane
      localparam int DEST_AT = (source * NK + plane) * `LPPS_PORT_W;
      localparam int HDR_AT = (plane * NP + source) * `LPPS_HDR_W;

      a_forward_latency :
      assert property (@(posedge clk) disable iff (!rst_n)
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
    .NUM_PLANES(NUM_PLANES)
) u_credit_loop_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sched_valid(sched_valid),
    .sched_dest(sched_dest),
    .pin_valid(pin_valid),
    .pin_sop(pin_sop),
    .pin_hdr(pin_hdr),
    .xp_credit(xp_credit),
    .xpoint_cells({
      g_plane[3].u_plane.xpoint_cells,
      g_plane[2].u_plane.xpoint_cells,
      g_plane[1].u_plane.xpoint_cells,
      g_plane[0].u_plane.xpoint_cells
    })
);
