// Checker for the RAM wrappers

// The single-port wrapper is bound with its en/we split into a read and a
// write strobe. The wrappers have no reset, so we start checking once the
// strobes have been seen at a known value.
module lpps_ram_chk #(
    parameter int DEPTH       = 2048,
    parameter int AW          = $clog2(DEPTH),
    parameter bit SINGLE_PORT = 1'b0
) (
    input logic          clk,
    input logic          rd_en,
    input logic [AW-1:0] rd_addr,
    input logic          wr_en,
    input logic [AW-1:0] wr_addr
);

  logic armed;

  always_ff @(posedge clk) begin
    if (!$isunknown({rd_en, wr_en})) begin
      armed <= 1'b1;
    end
  end

  a_enables_known :
  assert property (@(posedge clk) armed |-> !$isunknown({rd_en, wr_en}))
  else $error("%m: read or write enable is X");

  a_single_port :
  assert property (@(posedge clk) armed && SINGLE_PORT |-> !(rd_en && wr_en))
  else $error("%m: read and write in one cycle on a single-port RAM");

  a_rd_addr_known :
  assert property (@(posedge clk) armed && rd_en |-> !$isunknown(rd_addr))
  else $error("%m: read address is X");

  a_wr_addr_known :
  assert property (@(posedge clk) armed && wr_en |-> !$isunknown(wr_addr))
  else $error("%m: write address is X");

  a_rd_addr_range :
  assert property (@(posedge clk) armed && rd_en |-> 32'(rd_addr) < DEPTH)
  else $error("%m: read address %0d out of range (DEPTH %0d)", $sampled(rd_addr), DEPTH);

  a_wr_addr_range :
  assert property (@(posedge clk) armed && wr_en |-> 32'(wr_addr) < DEPTH)
  else $error("%m: write address %0d out of range (DEPTH %0d)", $sampled(wr_addr), DEPTH);

endmodule
