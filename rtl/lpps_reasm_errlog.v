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
  localparam KIND_W = `LPPS_ERR_KIND_W;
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
  wire                         table_corr;
  wire                         table_uncorr;
  wire [       ERR_ADDR_W-1:0] table_addr;
  wire [            SYN_W-1:0] table_syndrome;
  wire [          TABLE_W-1:0] table_code;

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

  lpps_errlog_select #(
      .TABLES(TABLES),
      .ADDR_W(ERR_ADDR_W)
  ) u_select (
      .s_single  (table_single),
      .s_double  (table_double),
      .s_addr    (table_addrs),
      .s_syndrome(table_syndromes),
      .s_table   (table_codes),
      .m_single  (table_corr),
      .m_double  (table_uncorr),
      .m_addr    (table_addr),
      .m_syndrome(table_syndrome),
      .m_table   (table_code)
  );

  // Event of the cycle
  reg [    KIND_W-1:0] event_kind;
  reg [ERR_ADDR_W-1:0] event_addr;
  reg [     SYN_W-1:0] event_syndrome;
  reg [   TABLE_W-1:0] event_table;

  always @(*) begin
    if (table_uncorr) begin
      event_kind     = `LPPS_ERR_TABLE_UNCORR;
      event_addr     = table_addr;
      event_syndrome = table_syndrome;
      event_table    = table_code;
    end else if (s_cell_uncorr || !table_corr) begin
      event_kind     = s_cell_uncorr ? `LPPS_ERR_CELL_UNCORR : `LPPS_ERR_CELL_CORR;
      event_addr     = {{(ERR_ADDR_W - EBUF_AW) {1'b0}}, s_cell_addr};
      event_syndrome = {{(SYN_W - ECC_W) {1'b0}}, s_cell_syndrome};
      event_table    = `LPPS_TABLE_NONE;
    end else begin
      event_kind     = `LPPS_ERR_TABLE_CORR;
      event_addr     = table_addr;
      event_syndrome = table_syndrome;
      event_table    = table_code;
    end
  end

  // Strobes and log
  reg  [           1:0] ecc_corr_reg;
  reg  [           1:0] ecc_uncorr_reg;
  reg                   log_valid_reg;
  reg  [    KIND_W-1:0] log_kind_reg;
  reg  [ERR_ADDR_W-1:0] log_addr_reg;
  reg  [     SYN_W-1:0] log_syndrome_reg;
  reg  [   TABLE_W-1:0] log_table_reg;
  wire                  any_event;

  assign any_event = s_cell_corr || s_cell_uncorr || table_corr || table_uncorr;

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_corr_reg     <= 2'b00;
      ecc_uncorr_reg   <= 2'b00;
      log_valid_reg    <= 1'b0;
      log_kind_reg     <= {KIND_W{1'b0}};
      log_addr_reg     <= {ERR_ADDR_W{1'b0}};
      log_syndrome_reg <= {SYN_W{1'b0}};
      log_table_reg    <= `LPPS_TABLE_NONE;
    end else begin
      ecc_corr_reg   <= {table_corr, s_cell_corr};
      ecc_uncorr_reg <= {table_uncorr, s_cell_uncorr};
      log_valid_reg  <= any_event;
      if (any_event) begin
        log_kind_reg     <= event_kind;
        log_addr_reg     <= event_addr;
        log_syndrome_reg <= event_syndrome;
        log_table_reg    <= event_table;
      end
    end
  end

  assign m_ecc_corr         = ecc_corr_reg;
  assign m_ecc_uncorr       = ecc_uncorr_reg;
  assign m_ecc_log_valid    = log_valid_reg;
  assign m_ecc_log_kind     = log_kind_reg;
  assign m_ecc_log_addr     = log_addr_reg;
  assign m_ecc_log_syndrome = log_syndrome_reg;
  assign m_ecc_log_table    = log_table_reg;

endmodule
