// Memory error log and interrupt of the APB block
//
// Memory error reports come from every buffer across the die, so we count
// them and pick the one to log in a register stage of their own. Events reach
// the counters, the log and INT_STATUS one cycle after the strobes. The log
// keeps the first error since reset or the last clear, taking the lowest port
// first and at one port the input buffer, the output buffer and then the
// resequencer links.
`include "lpps_defs.vh"

module lpps_csr_errlog #(
    parameter NUM_PORTS = `LPPS_NUM_PORTS,
    parameter EVENT_W   = 7,
    parameter DIE_BUILD = 0
) (
    input wire clk,
    input wire rst_n,

    input wire [                NUM_PORTS*2-1:0] s_ibuf_ecc_corr,
    input wire [                NUM_PORTS*2-1:0] s_ibuf_ecc_uncorr,
    input wire [                  NUM_PORTS-1:0] s_ibuf_ecc_log_valid,
    input wire [ NUM_PORTS*`LPPS_ERR_KIND_W-1:0] s_ibuf_ecc_log_kind,
    input wire [ NUM_PORTS*`LPPS_ERR_ADDR_W-1:0] s_ibuf_ecc_log_addr,
    input wire [  NUM_PORTS*`LPPS_ERR_SYN_W-1:0] s_ibuf_ecc_log_syndrome,
    input wire [NUM_PORTS*`LPPS_ERR_TABLE_W-1:0] s_ibuf_ecc_log_table,
    input wire [                NUM_PORTS*2-1:0] s_ebuf_ecc_corr,
    input wire [                NUM_PORTS*2-1:0] s_ebuf_ecc_uncorr,
    input wire [                  NUM_PORTS-1:0] s_ebuf_ecc_log_valid,
    input wire [ NUM_PORTS*`LPPS_ERR_KIND_W-1:0] s_ebuf_ecc_log_kind,
    input wire [ NUM_PORTS*`LPPS_ERR_ADDR_W-1:0] s_ebuf_ecc_log_addr,
    input wire [  NUM_PORTS*`LPPS_ERR_SYN_W-1:0] s_ebuf_ecc_log_syndrome,
    input wire [NUM_PORTS*`LPPS_ERR_TABLE_W-1:0] s_ebuf_ecc_log_table,
    input wire [                  NUM_PORTS-1:0] s_eseq_ecc_corr,
    input wire [                  NUM_PORTS-1:0] s_eseq_ecc_uncorr,
    input wire [                  NUM_PORTS-1:0] s_eseq_ecc_log_valid,
    input wire [ NUM_PORTS*`LPPS_ERR_ADDR_W-1:0] s_eseq_ecc_log_addr,
    input wire [  NUM_PORTS*`LPPS_ERR_SYN_W-1:0] s_eseq_ecc_log_syndrome,

    input wire [NUM_PORTS-1:0] s_malformed_valid,
    input wire [NUM_PORTS-1:0] s_lenerr_valid,
    input wire                 s_drained_rise,
    input wire                 s_link_ecc_corr,
    input wire                 s_link_ecc_uncorr,
    input wire                 s_link_fatal,
    input wire                 s_link_down,
    input wire                 s_links_up,

    input wire [7:0] s_data,
    input wire [7:0] s_mask,
    input wire       s_clear_status,
    input wire       s_write_enable,
    input wire       s_clear_log,

    output wire [EVENT_W-1:0] m_corr_events,
    output wire [EVENT_W-1:0] m_uncorr_events,
    output wire [       31:0] m_errlog0_value,
    output wire [       31:0] m_errlog1_value,
    output wire [        7:0] m_int_status,
    output wire [        7:0] m_int_enable,

    output wire irq
);
  localparam NP = NUM_PORTS;
  localparam KIND_W = `LPPS_ERR_KIND_W;
  localparam ERR_ADDR_W = `LPPS_ERR_ADDR_W;
  localparam SYN_W = `LPPS_ERR_SYN_W;
  localparam TABLE_W = `LPPS_ERR_TABLE_W;
  localparam INT_W = 8;
  localparam PORT_W = `LPPS_PORT_W;

  // Interrupt bits
  localparam INT_LENERR = 0;
  localparam INT_MALFORMED = 1;
  localparam INT_ECC_CORR = 2;
  localparam INT_ECC_UNCORR = 3;
  localparam INT_FATAL = 4;
  localparam INT_DRAINED = 5;
  localparam INT_LINK_DOWN = 6;
  localparam INT_LINKS_UP = 7;

  // LINK_DOWN and LINKS_UP exist only on the port die
  localparam [INT_W-1:0] INT_BITS = DIE_BUILD ? 8'hFF : 8'h3F;
  localparam [INT_W-1:0] INT_ENABLE_RESET = DIE_BUILD ? 8'h7B : 8'h3B;

  // Bits of the two-bit memory error strobes
  localparam ECC_CELL = 0;
  localparam ECC_TABLE = 1;

  // Event counts of the cycle
  reg     [EVENT_W-1:0] corr_events;
  reg     [EVENT_W-1:0] uncorr_events;
  reg                   cell_uncorr_event;
  reg                   table_uncorr_event;
  integer               buffer;

  always @(*) begin
    corr_events        = {EVENT_W{1'b0}};
    uncorr_events      = {EVENT_W{1'b0}};
    cell_uncorr_event  = 1'b0;
    table_uncorr_event = 1'b0;
    for (buffer = 0; buffer < NP; buffer = buffer + 1) begin
      corr_events = corr_events +
          {{(EVENT_W - 1) {1'b0}}, s_ibuf_ecc_corr[2*buffer+ECC_CELL]} +
          {{(EVENT_W - 1) {1'b0}}, s_ibuf_ecc_corr[2*buffer+ECC_TABLE]} +
          {{(EVENT_W - 1) {1'b0}}, s_ebuf_ecc_corr[2*buffer+ECC_CELL]} +
          {{(EVENT_W - 1) {1'b0}}, s_ebuf_ecc_corr[2*buffer+ECC_TABLE]} +
          {{(EVENT_W - 1) {1'b0}}, s_eseq_ecc_corr[buffer]};
      uncorr_events = uncorr_events +
          {{(EVENT_W - 1) {1'b0}}, s_ibuf_ecc_uncorr[2*buffer+ECC_CELL]} +
          {{(EVENT_W - 1) {1'b0}}, s_ibuf_ecc_uncorr[2*buffer+ECC_TABLE]} +
          {{(EVENT_W - 1) {1'b0}}, s_ebuf_ecc_uncorr[2*buffer+ECC_CELL]} +
          {{(EVENT_W - 1) {1'b0}}, s_ebuf_ecc_uncorr[2*buffer+ECC_TABLE]} +
          {{(EVENT_W - 1) {1'b0}}, s_eseq_ecc_uncorr[buffer]};
      cell_uncorr_event = cell_uncorr_event || s_ibuf_ecc_uncorr[2*buffer+ECC_CELL] ||
          s_ebuf_ecc_uncorr[2*buffer+ECC_CELL];
      table_uncorr_event = table_uncorr_event || s_ibuf_ecc_uncorr[2*buffer+ECC_TABLE] ||
          s_ebuf_ecc_uncorr[2*buffer+ECC_TABLE] || s_eseq_ecc_uncorr[buffer];
    end
  end

  // Error to log this cycle. Each port first picks among its own three
  // sources, and the lowest port with an error wins, which keeps the priority
  // chain at NUM_PORTS bits rather than three times that.
  localparam REPORT_W = 1 + KIND_W + ERR_ADDR_W + SYN_W + TABLE_W;

  wire    [         NP-1:0] port_valid;
  wire    [         NP-1:0] port_first;
  wire    [NP*REPORT_W-1:0] port_report;
  reg     [   REPORT_W-1:0] log_report;
  reg     [     PORT_W-1:0] log_port;
  wire                      log_egress;
  wire    [     KIND_W-1:0] log_kind;
  wire    [ ERR_ADDR_W-1:0] log_addr;
  wire    [      SYN_W-1:0] log_syndrome;
  wire    [    TABLE_W-1:0] log_table;
  integer                   source_port;
  genvar p;

  // The resequencer reports only table errors of one table, so its kind
  // comes from its strobes and its table code is fixed
  generate
    for (p = 0; p < NP; p = p + 1) begin : g_log_source
      wire                ibuf_valid = s_ibuf_ecc_log_valid[p];
      wire                ebuf_valid = s_ebuf_ecc_log_valid[p];
      wire [REPORT_W-1:0] ibuf_report;
      wire [REPORT_W-1:0] ebuf_report;
      wire [REPORT_W-1:0] eseq_report;
      wire [  KIND_W-1:0] eseq_kind;

      assign eseq_kind = s_eseq_ecc_uncorr[p] ? `LPPS_ERR_TABLE_UNCORR : `LPPS_ERR_TABLE_CORR;
      assign ibuf_report = {
        1'b0,
        s_ibuf_ecc_log_kind[p*KIND_W+:KIND_W],
        s_ibuf_ecc_log_addr[p*ERR_ADDR_W+:ERR_ADDR_W],
        s_ibuf_ecc_log_syndrome[p*SYN_W+:SYN_W],
        s_ibuf_ecc_log_table[p*TABLE_W+:TABLE_W]
      };
      assign ebuf_report = {
        1'b1,
        s_ebuf_ecc_log_kind[p*KIND_W+:KIND_W],
        s_ebuf_ecc_log_addr[p*ERR_ADDR_W+:ERR_ADDR_W],
        s_ebuf_ecc_log_syndrome[p*SYN_W+:SYN_W],
        s_ebuf_ecc_log_table[p*TABLE_W+:TABLE_W]
      };
      assign eseq_report = {
        1'b1,
        eseq_kind,
        s_eseq_ecc_log_addr[p*ERR_ADDR_W+:ERR_ADDR_W],
        s_eseq_ecc_log_syndrome[p*SYN_W+:SYN_W],
        `LPPS_TABLE_PACKET_LINK
      };

      assign port_valid[p] = ibuf_valid || ebuf_valid || s_eseq_ecc_log_valid[p];
      assign port_report[p*REPORT_W+:REPORT_W] = ibuf_valid ? ibuf_report :
          (ebuf_valid ? ebuf_report : eseq_report);
    end
  endgenerate

  assign port_first = port_valid & ~(port_valid - 1'b1);

  always @(*) begin
    log_report = {REPORT_W{1'b0}};
    log_port   = {PORT_W{1'b0}};
    for (source_port = 0; source_port < NP; source_port = source_port + 1) begin
      if (port_first[source_port]) begin
        log_report = log_report | port_report[source_port*REPORT_W+:REPORT_W];
        log_port   = log_port | source_port[PORT_W-1:0];
      end
    end
  end

  assign {log_egress, log_kind, log_addr, log_syndrome, log_table} = log_report;

  // Report stage
  reg [   EVENT_W-1:0] corr_events_reg;
  reg [   EVENT_W-1:0] uncorr_events_reg;
  reg                  cell_uncorr_reg;
  reg                  table_uncorr_reg;
  reg                  error_valid_reg;
  reg [    KIND_W-1:0] error_kind_reg;
  reg                  error_egress_reg;
  reg [    PORT_W-1:0] error_port_reg;
  reg [ERR_ADDR_W-1:0] error_addr_reg;
  reg [     SYN_W-1:0] error_syndrome_reg;
  reg [   TABLE_W-1:0] error_table_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      corr_events_reg   <= {EVENT_W{1'b0}};
      uncorr_events_reg <= {EVENT_W{1'b0}};
      cell_uncorr_reg   <= 1'b0;
      table_uncorr_reg  <= 1'b0;
      error_valid_reg   <= 1'b0;
    end else begin
      corr_events_reg   <= corr_events;
      uncorr_events_reg <= uncorr_events;
      cell_uncorr_reg   <= cell_uncorr_event;
      table_uncorr_reg  <= table_uncorr_event;
      error_valid_reg   <= |port_valid;
    end
  end

  always @(posedge clk) begin
    error_kind_reg     <= log_kind;
    error_egress_reg   <= log_egress;
    error_port_reg     <= log_port;
    error_addr_reg     <= log_addr;
    error_syndrome_reg <= log_syndrome;
    error_table_reg    <= log_table;
  end

  // Error log
  reg                   errlog_valid_reg;
  reg  [    KIND_W-1:0] errlog_kind_reg;
  reg                   errlog_egress_reg;
  reg  [    PORT_W-1:0] errlog_port_reg;
  reg  [ERR_ADDR_W-1:0] errlog_addr_reg;
  reg  [     SYN_W-1:0] errlog_syndrome_reg;
  reg  [   TABLE_W-1:0] errlog_table_reg;
  wire                  errlog_load;

  assign errlog_load = error_valid_reg && (s_clear_log || !errlog_valid_reg);

  always @(posedge clk) begin
    if (!rst_n || (s_clear_log && !errlog_load)) begin
      errlog_valid_reg    <= 1'b0;
      errlog_kind_reg     <= {KIND_W{1'b0}};
      errlog_egress_reg   <= 1'b0;
      errlog_port_reg     <= {PORT_W{1'b0}};
      errlog_addr_reg     <= {ERR_ADDR_W{1'b0}};
      errlog_syndrome_reg <= {SYN_W{1'b0}};
      errlog_table_reg    <= {TABLE_W{1'b0}};
    end else if (errlog_load) begin
      errlog_valid_reg    <= 1'b1;
      errlog_kind_reg     <= error_kind_reg;
      errlog_egress_reg   <= error_egress_reg;
      errlog_port_reg     <= error_port_reg;
      errlog_addr_reg     <= error_addr_reg;
      errlog_syndrome_reg <= error_syndrome_reg;
      errlog_table_reg    <= error_table_reg;
    end
  end

  // Interrupt status and enable
  reg  [INT_W-1:0] int_status_reg;
  reg  [INT_W-1:0] int_enable_reg;
  reg              irq_reg;
  reg  [INT_W-1:0] int_event;
  wire [INT_W-1:0] int_status_next;
  wire [INT_W-1:0] int_enable_next;

  always @(*) begin
    int_event                 = {INT_W{1'b0}};
    int_event[INT_LENERR]     = |s_lenerr_valid;
    int_event[INT_MALFORMED]  = |s_malformed_valid;
    int_event[INT_ECC_CORR]   = (corr_events_reg != {EVENT_W{1'b0}}) || s_link_ecc_corr;
    int_event[INT_ECC_UNCORR] = cell_uncorr_reg || s_link_ecc_uncorr;
    int_event[INT_FATAL]      = table_uncorr_reg || s_link_fatal;
    int_event[INT_DRAINED]    = s_drained_rise;
    int_event[INT_LINK_DOWN]  = s_link_down;
    int_event[INT_LINKS_UP]   = s_links_up;
  end

  // A new event wins over a clear in the same cycle, so no event is lost
  assign int_status_next = ((int_status_reg & ~(s_data & s_mask & {INT_W{s_clear_status}})) |
      int_event) & INT_BITS;
  assign int_enable_next = s_write_enable ?
      (((int_enable_reg & ~s_mask) | (s_data & s_mask)) & INT_BITS) : int_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      int_status_reg <= {INT_W{1'b0}};
      int_enable_reg <= INT_ENABLE_RESET;
      irq_reg        <= 1'b0;
    end else begin
      int_status_reg <= int_status_next;
      int_enable_reg <= int_enable_next;
      irq_reg        <= |(int_status_next & int_enable_next);
    end
  end

  // Outputs; irq is masked in the first reset cycle, when irq_reg still holds
  // the value of before
  assign m_corr_events = corr_events_reg;
  assign m_uncorr_events = uncorr_events_reg;
  assign m_errlog0_value = {
    4'd0,
    errlog_addr_reg,
    {(8 - PORT_W) {1'b0}},
    errlog_port_reg,
    3'd0,
    errlog_egress_reg,
    1'b0,
    errlog_kind_reg,
    errlog_valid_reg
  };
  assign m_errlog1_value = {16'd0, errlog_table_reg, {(12 - SYN_W) {1'b0}}, errlog_syndrome_reg};
  assign m_int_status = int_status_reg;
  assign m_int_enable = int_enable_reg;
  assign irq = irq_reg && rst_n;

endmodule
