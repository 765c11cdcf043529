// Flow statistics fetch of the APB block
`include "lpps_defs.vh"

module lpps_csr_flow #(
    parameter NUM_PORTS = `LPPS_NUM_PORTS
) (
    input wire clk,
    input wire rst_n,

    input wire [2*`LPPS_PORT_W+1:0] s_data,
    input wire [2*`LPPS_PORT_W+1:0] s_mask,
    input wire                      s_write_select,

    output wire [                `LPPS_PORT_W-1:0] m_stat_input,
    output wire [               `LPPS_CLASS_W-1:0] m_stat_class,
    input  wire [ NUM_PORTS*`LPPS_STAT_PKTS_W-1:0] s_stat_pkts,
    input  wire [NUM_PORTS*`LPPS_STAT_BYTES_W-1:0] s_stat_bytes,

    output wire [31:0] m_flow_sel_value,
    output wire [31:0] m_flow_status_value,
    output wire [31:0] m_flow_pkts_value,
    output wire [31:0] m_flow_bytes_lo_value,
    output wire [31:0] m_flow_bytes_hi_value
);
`ifdef LPPS_NO_FLOWSTATS
  wire unused_stats;

  assign m_stat_input = {`LPPS_PORT_W{1'b0}};
  assign m_stat_class = {`LPPS_CLASS_W{1'b0}};
  assign m_flow_sel_value = 32'd0;
  assign m_flow_status_value = 32'd0;
  assign m_flow_pkts_value = 32'd0;
  assign m_flow_bytes_lo_value = 32'd0;
  assign m_flow_bytes_hi_value = 32'd0;
  assign unused_stats = |{clk, rst_n, s_data, s_mask, s_write_select, s_stat_pkts, s_stat_bytes};
`else
  localparam NP = NUM_PORTS;
  localparam PKTS_W = `LPPS_STAT_PKTS_W;
  localparam BYTES_W = `LPPS_STAT_BYTES_W;
  localparam PORT_W = `LPPS_PORT_W;
  localparam CLASS_W = `LPPS_CLASS_W;
  localparam FLOW_SEL_W = 2 * PORT_W + CLASS_W;
  localparam PORT_IW = (NP > 1) ? $clog2(NP) : 1;

  // The resequencers register the counters of the selected flow one cycle
  // after the select moves, so a fetch takes its snapshot in the second cycle
  // after the write.
  reg  [FLOW_SEL_W-1:0] flow_sel_reg;
  reg  [           1:0] fetch_reg;
  reg  [    PKTS_W-1:0] flow_pkts_reg;
  reg  [   BYTES_W-1:0] flow_bytes_reg;
  wire [    PORT_W-1:0] flow_output;
  wire                  flow_output_in_build;
  wire [   PORT_IW-1:0] flow_output_index;

  assign flow_output = flow_sel_reg[2*PORT_W-1:PORT_W];
  assign flow_output_in_build = ({{(32 - PORT_W) {1'b0}}, flow_output} < NP);
  assign flow_output_index = flow_output[PORT_IW-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      flow_sel_reg   <= {FLOW_SEL_W{1'b0}};
      fetch_reg      <= 2'b00;
      flow_pkts_reg  <= {PKTS_W{1'b0}};
      flow_bytes_reg <= {BYTES_W{1'b0}};
    end else begin
      if (s_write_select) begin
        flow_sel_reg <= (flow_sel_reg & ~s_mask) | (s_data & s_mask);
      end
      fetch_reg <= {fetch_reg[0], s_write_select};
      if (fetch_reg[1]) begin
        flow_pkts_reg <= flow_output_in_build ?
            s_stat_pkts[flow_output_index*PKTS_W+:PKTS_W] : {PKTS_W{1'b0}};
        flow_bytes_reg <= flow_output_in_build ?
            s_stat_bytes[flow_output_index*BYTES_W+:BYTES_W] : {BYTES_W{1'b0}};
      end
    end
  end

  assign m_stat_input          = flow_sel_reg[PORT_W-1:0];
  assign m_stat_class          = flow_sel_reg[FLOW_SEL_W-1:2*PORT_W];
  assign m_flow_sel_value      = {{(32 - FLOW_SEL_W) {1'b0}}, flow_sel_reg};
  assign m_flow_status_value   = {31'd0, |fetch_reg};
  assign m_flow_pkts_value     = flow_pkts_reg;
  assign m_flow_bytes_lo_value = flow_bytes_reg[31:0];
  assign m_flow_bytes_hi_value = {{(64 - BYTES_W) {1'b0}}, flow_bytes_reg[BYTES_W-1:32]};
`endif

endmodule
