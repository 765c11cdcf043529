// Slot phase counter
`include "lpps_defs.vh"

module lpps_slot_phase (
    input  wire                     clk,
    input  wire                     rst_n,
    output wire [`LPPS_PHASE_W-1:0] slot_phase
);

  // Every copy counts in step from reset, so synthesis would join them into
  // one register that drives the whole core. The attribute keeps each copy
  // local to the slice that instantiates it.
  (* keep *)
  reg [`LPPS_PHASE_W-1:0] phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= {`LPPS_PHASE_W{1'b0}};
    end else begin
      phase_reg <= phase_reg + 1'b1;
    end
  end

  assign slot_phase = phase_reg;

endmodule
