// Reset register of one unit

module lpps_reset_reg (
    input  wire clk,
    input  wire rst_n,
    output wire unit_rst_n
);

  // Every copy samples the same pin, so synthesis would merge them into one
  // register with the fan-out of the whole core. The attribute keeps each
  // copy beside the unit it resets.
  (* keep *)
  reg rst_n_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
  end

  assign unit_rst_n = rst_n_reg;

endmodule
