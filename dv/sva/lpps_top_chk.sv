// Checker for lpps_top
`include "lpps_defs.vh"

// Every input and output slice, and every row and column of a plane, keeps
// its own slot phase register. The copies are read here by hierarchical name
// and must count in step with the copy of input 0.
module lpps_top_chk #(
    parameter int NUM_PORTS  = 16,
    parameter int NUM_PLANES = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [`LPPS_PHASE_W-1:0] slot_phase
);

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in_copy
    a_in_phase :
    assert property (@(posedge clk) disable iff (!rst_n) lpps_top.u_port_side.g_in[i].slot_phase == slot_phase)
    else
      $error(
          "lpps_top: input %0d slot phase %0d, input 0 at %0d",
          i,
          lpps_top.u_port_side.g_in[i].slot_phase,
          slot_phase
      );

    a_out_phase :
    assert property (@(posedge clk) disable iff (!rst_n) lpps_top.u_port_side.g_out[i].slot_phase == slot_phase)
    else
      $error(
          "lpps_top: output %0d slot phase %0d, input 0 at %0d",
          i,
          lpps_top.u_port_side.g_out[i].slot_phase,
          slot_phase
      );
  end

  for (genvar k = 0; k < NUM_PLANES; k++) begin : g_plane_copy
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_port_copy
      a_row_phase :
      assert property (@(posedge clk) disable iff (!rst_n)
          lpps_top.g_plane[k].u_plane.g_row[i].u_slot_phase.slot_phase == slot_phase)
      else
        $error(
            "lpps_top: plane %0d row %0d slot phase %0d, input 0 at %0d",
            k,
            i,
            lpps_top.g_plane[k].u_plane.g_row[i].u_slot_phase.slot_phase,
            slot_phase
        );

      a_column_phase :
      assert property (@(posedge clk) disable iff (!rst_n)
          lpps_top.g_plane[k].u_plane.g_osch[i].u_slot_phase.slot_phase == slot_phase)
      else
        $error(
            "lpps_top: plane %0d column %0d slot phase %0d, input 0 at %0d",
            k,
            i,
            lpps_top.g_plane[k].u_plane.g_osch[i].u_slot_phase.slot_phase,
            slot_phase
        );
    end
  end

endmodule

bind lpps_top lpps_top_chk #(
    .NUM_PORTS (NUM_PORTS),
    .NUM_PLANES(NUM_PLANES)
) u_top_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .slot_phase(u_port_side.g_in[0].slot_phase)
);
