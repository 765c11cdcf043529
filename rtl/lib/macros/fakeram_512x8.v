// Simulation model of the fakeram_512x8 single-port SRAM macro
//
// rd_out is only promised for the cycle after a read, so the model drives X
// in every other cycle to catch users that expect the macro to hold its data.
module fakeram_512x8 (
    input  wire       clk,
    input  wire       ce_in,
    input  wire       we_in,
    input  wire [8:0] addr_in,
    input  wire [7:0] wd_in,
    output reg  [7:0] rd_out
);

  reg [7:0] mem[0:511];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {8{1'bx}};
    end
  end

endmodule
