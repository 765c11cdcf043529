// Memory error report of one output buffer
`include "lpps_defs.vh"

// The context and ring flags come straight out of a decoder, so we register
// them before they are ranked. The link flags come registered with their
// read. One event is logged per cycle: uncorrectable before corrected, and a
// table before a cell of the same kind.
module lpps_reasm_errlog #(
    parameter EBUF_AW    = 11,
    parameter CONTEXT_AW = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                       s_context_single,
    input wire                       s_context_double,
    input wire [`LPPS_ERR_SYN_W-1:0] s_context_syndrome,
    input wire [     CONTEXT_AW-1:0] s_context_addr,

    input wire                       s_link_single,
    input wire                       s_link_double,
    input wire [`LPPS_ERR_SYN_W-1:0] s_link_syndrome,
    input wire [        EBUF_AW-1:0] s_link_addr,

    input wire [                  1:0] s_ring_single,
    input wire [                  1:0] s_ring_double,
    input wire [2*`LPPS_ERR_SYN_W-1:0] s_ring_syndrome,
    input wire [        2*EBUF_AW-3:0] s_ring_addr,

    input wire                        s_cell_corr,
    input wire                        s_cell_uncorr,
    input wire [`LPPS_CELL_ECC_W-1:0] s_cell_syndrome,
    input wire [         EBUF_AW-1:0] s_cell_addr,

    output wire [                  1:0] m_ecc_corr,
    output wire [                  1:0] m_ecc_uncorr,
    output wire                         m_ecc_log_valid,
    output wire [ `LPPS_ERR_KIND_W-1:0] m_ecc_log_kind,
    output wire [ `LPPS_ERR_ADDR_W-1:0] m_ecc_log_addr,
    output wire [  `LPPS_ERR_SYN_W-1:0] m_ecc_log_syndrome,
    output wire [`LPPS_ERR_TABLE_W-1:0] m_ecc_log_table
);

  localparam TABLES = 4;
  localparam BANK_AW = EBUF_AW - 1;
  localparam ERR_ADDR_W = `LPPS_ERR_ADDR_W;
  localparam SYN_W = `LPPS_ERR_SYN_W;
  localparam TABLE_W = `LPPS_ERR_TABLE_W;
  localparam ECC_W = `LPPS_CELL_ECC_W;

  // Decoder flags, registered
  reg                  context_single_reg;
  reg                  context_double_reg;
  reg [     SYN_W-1:0] context_syndrome_reg;
  reg [CONTEXT_AW-1:0] context_addr_reg;
  reg [           1:0] ring_single_reg;
  reg [           1:0] ring_double_reg;
  reg [   2*SYN_W-1:0] ring_syndrome_reg;
  reg [ 2*BANK_AW-1:0] ring_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      context_single_reg <= 1'b0;
      context_double_reg <= 1'b0;
      ring_single_reg    <= 2'b00;
      ring_double_reg    <= 2'b00;
    end else begin
      context_single_reg <= s_context_single;
      context_double_reg <= s_context_double;
      ring_single_reg    <= s_ring_single;
      ring_double_reg    <= s_ring_double;
    end
  end

  always @(posedge clk) begin
    context_syndrome_reg <= s_context_syndrome;
    context_addr_reg     <= s_context_addr;
    ring_syndrome_reg    <= s_ring_syndrome;
    ring_addr_reg        <= s_ring_addr;
  end

  // Tables by priority: contexts, cell links, then the free rings of both banks
  wire [           TABLES-1:0] table_single;
  wire [           TABLES-1:0] table_double;
  wire [TABLES*ERR_ADDR_W-1:0] table_addrs;
  wire [     TABLES*SYN_W-1:0] table_syndromes;
  wire [   TABLES*TABLE_W-1:0] table_codes;

  assign table_single = {ring_single_reg, s_link_single, context_single_reg};
  assign table_double = {ring_double_reg, s_link_double, context_double_reg};

  assign table_addrs = {
    {(ERR_ADDR_W - BANK_AW) {1'b0}},
    ring_addr_reg[BANK_AW+:BANK_AW],
    {(ERR_ADDR_W - BANK_AW) {1'b0}},
    ring_addr_reg[0+:BANK_AW],
    {(ERR_ADDR_W - EBUF_AW) {1'b0}},
    s_link_addr,
    {(ERR_ADDR_W - CONTEXT_AW) {1'b0}},
    context_addr_reg
  };
  assign table_syndromes = {ring_syndrome_reg, s_link_syndrome, context_syndrome_reg};
  assign table_codes = {
    `LPPS_TABLE_EGRESS_FREE, `LPPS_TABLE_EGRESS_FREE, `LPPS_TABLE_EGRESS_LINK, `LPPS_TABLE_CONTEXT
  };

  // Ranking, strobes and log
  lpps_errlog_select #(
      .TABLES(TABLES),
      .ADDR_W(ERR_ADDR_W)
  ) u_select (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_single       (table_single),
      .s_double       (table_double),
      .s_addr         (table_addrs),
      .s_syndrome     (table_syndromes),
      .s_table        (table_codes),
      .s_cell_single  (s_cell_corr),
      .s_cell_double  (s_cell_uncorr),
      .s_cell_addr    ({{(ERR_ADDR_W - EBUF_AW) {1'b0}}, s_cell_addr}),
      .s_cell_syndrome({{(SYN_W - ECC_W) {1'b0}}, s_cell_syndrome}),
      .m_ecc_corr     (m_ecc_corr),
      .m_ecc_uncorr   (m_ecc_uncorr),
      .m_log_valid    (m_ecc_log_valid),
      .m_log_kind     (m_ecc_log_kind),
      .m_log_addr     (m_ecc_log_addr),
      .m_log_syndrome (m_ecc_log_syndrome),
      .m_log_table    (m_ecc_log_table)
  );

endmodule
