// Table named by an error log: the first uncorrectable one, else the first corrected one
`include "lpps_defs.vh"

module lpps_errlog_select #(
    parameter TABLES = 4,
    parameter ADDR_W = `LPPS_ERR_ADDR_W
) (
    input  wire [                  TABLES-1:0] s_single,
    input  wire [                  TABLES-1:0] s_double,
    input  wire [           TABLES*ADDR_W-1:0] s_addr,
    input  wire [  TABLES*`LPPS_ERR_SYN_W-1:0] s_syndrome,
    input  wire [TABLES*`LPPS_ERR_TABLE_W-1:0] s_table,
    output wire                                m_single,
    output wire                                m_double,
    output wire [                  ADDR_W-1:0] m_addr,
    output wire [         `LPPS_ERR_SYN_W-1:0] m_syndrome,
    output wire [       `LPPS_ERR_TABLE_W-1:0] m_table
);

  localparam SYN_W = `LPPS_ERR_SYN_W;
  localparam TABLE_W = `LPPS_ERR_TABLE_W;

  wire    [ TABLES-1:0] hit;
  reg     [ ADDR_W-1:0] pick_addr;
  reg     [  SYN_W-1:0] pick_syndrome;
  reg     [TABLE_W-1:0] pick_table;
  integer               index;

  assign m_single = |s_single;
  assign m_double = |s_double;
  assign hit = m_double ? s_double : s_single;

  // Lowest index first
  always @(*) begin
    pick_addr     = {ADDR_W{1'b0}};
    pick_syndrome = {SYN_W{1'b0}};
    pick_table    = `LPPS_TABLE_NONE;
    for (index = TABLES - 1; index >= 0; index = index - 1) begin
      if (hit[index]) begin
        pick_addr     = s_addr[index*ADDR_W+:ADDR_W];
        pick_syndrome = s_syndrome[index*SYN_W+:SYN_W];
        pick_table    = s_table[index*TABLE_W+:TABLE_W];
      end
    end
  end

  assign m_addr     = pick_addr;
  assign m_syndrome = pick_syndrome;
  assign m_table    = pick_table;

endmodule
