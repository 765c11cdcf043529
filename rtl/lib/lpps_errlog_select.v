// Memory error log of a unit
`include "lpps_defs.vh"

// The flags come in registered. We pick one table, the first uncorrectable
// one or else the first corrected one, and rank its event against the cell
// store's: uncorrectable before corrected, and a table before a cell of the
// same kind. One event is logged per cycle, from registers.
module lpps_errlog_select #(
    parameter TABLES = 4,
    parameter ADDR_W = `LPPS_ERR_ADDR_W
) (
    input wire clk,
    input wire rst_n,

    input wire [                  TABLES-1:0] s_single,
    input wire [                  TABLES-1:0] s_double,
    input wire [           TABLES*ADDR_W-1:0] s_addr,
    input wire [  TABLES*`LPPS_ERR_SYN_W-1:0] s_syndrome,
    input wire [TABLES*`LPPS_ERR_TABLE_W-1:0] s_table,

    input wire                       s_cell_single,
    input wire                       s_cell_double,
    input wire [         ADDR_W-1:0] s_cell_addr,
    input wire [`LPPS_ERR_SYN_W-1:0] s_cell_syndrome,

    output wire [                  1:0] m_ecc_corr,
    output wire [                  1:0] m_ecc_uncorr,
    output wire                         m_log_valid,
    output wire [ `LPPS_ERR_KIND_W-1:0] m_log_kind,
    output wire [           ADDR_W-1:0] m_log_addr,
    output wire [  `LPPS_ERR_SYN_W-1:0] m_log_syndrome,
    output wire [`LPPS_ERR_TABLE_W-1:0] m_log_table
);

  localparam KIND_W = `LPPS_ERR_KIND_W;
  localparam SYN_W = `LPPS_ERR_SYN_W;
  localparam TABLE_W = `LPPS_ERR_TABLE_W;

  wire    [ TABLES-1:0] hit;
  wire                  table_single;
  wire                  table_double;
  reg     [ ADDR_W-1:0] table_addr;
  reg     [  SYN_W-1:0] table_syndrome;
  reg     [TABLE_W-1:0] table_code;
  integer               index;

  // Table, lowest index first
  assign table_single = |s_single;
  assign table_double = |s_double;
  assign hit = table_double ? s_double : s_single;

  always @(*) begin
    table_addr     = {ADDR_W{1'b0}};
    table_syndrome = {SYN_W{1'b0}};
    table_code     = `LPPS_TABLE_NONE;
    for (index = TABLES - 1; index >= 0; index = index - 1) begin
      if (hit[index]) begin
        table_addr     = s_addr[index*ADDR_W+:ADDR_W];
        table_syndrome = s_syndrome[index*SYN_W+:SYN_W];
        table_code     = s_table[index*TABLE_W+:TABLE_W];
      end
    end
  end

  // Event of the cycle
  reg               event_valid;
  reg [ KIND_W-1:0] event_kind;
  reg [ ADDR_W-1:0] event_addr;
  reg [  SYN_W-1:0] event_syndrome;
  reg [TABLE_W-1:0] event_table;

  always @(*) begin
    event_valid    = 1'b1;
    event_kind     = `LPPS_ERR_CELL_CORR;
    event_addr     = s_cell_addr;
    event_syndrome = s_cell_syndrome;
    event_table    = `LPPS_TABLE_NONE;
    if (table_double) begin
      event_kind     = `LPPS_ERR_TABLE_UNCORR;
      event_addr     = table_addr;
      event_syndrome = table_syndrome;
      event_table    = table_code;
    end else if (s_cell_double) begin
      event_kind = `LPPS_ERR_CELL_UNCORR;
    end else if (table_single) begin
      event_kind     = `LPPS_ERR_TABLE_CORR;
      event_addr     = table_addr;
      event_syndrome = table_syndrome;
      event_table    = table_code;
    end else if (!s_cell_single) begin
      event_valid = 1'b0;
    end
  end

  // Strobes and log
  reg [        1:0] ecc_corr_reg;
  reg [        1:0] ecc_uncorr_reg;
  reg               log_valid_reg;
  reg [ KIND_W-1:0] log_kind_reg;
  reg [ ADDR_W-1:0] log_addr_reg;
  reg [  SYN_W-1:0] log_syndrome_reg;
  reg [TABLE_W-1:0] log_table_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_corr_reg     <= 2'b00;
      ecc_uncorr_reg   <= 2'b00;
      log_valid_reg    <= 1'b0;
      log_kind_reg     <= {KIND_W{1'b0}};
      log_addr_reg     <= {ADDR_W{1'b0}};
      log_syndrome_reg <= {SYN_W{1'b0}};
      log_table_reg    <= `LPPS_TABLE_NONE;
    end else begin
      ecc_corr_reg   <= {table_single, s_cell_single};
      ecc_uncorr_reg <= {table_double, s_cell_double};
      log_valid_reg  <= event_valid;
      if (event_valid) begin
        log_kind_reg     <= event_kind;
        log_addr_reg     <= event_addr;
        log_syndrome_reg <= event_syndrome;
        log_table_reg    <= event_table;
      end
    end
  end

  assign m_ecc_corr     = ecc_corr_reg;
  assign m_ecc_uncorr   = ecc_uncorr_reg;
  assign m_log_valid    = log_valid_reg;
  assign m_log_kind     = log_kind_reg;
  assign m_log_addr     = log_addr_reg;
  assign m_log_syndrome = log_syndrome_reg;
  assign m_log_table    = log_table_reg;

endmodule
