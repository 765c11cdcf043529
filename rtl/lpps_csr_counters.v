// Event counters of the APB block
//
// Drop, malformed and length error counters per input, and the two memory
// error counters. Every counter saturates, and a clearing write that meets an
// event of its cycle leaves that event counted. The clears come from the
// registered address decode of the access phase.
`include "lpps_defs.vh"

module lpps_csr_counters #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter EVENT_W     = 7
) (
    input wire clk,
    input wire rst_n,

    input wire [              NUM_PORTS-1:0] s_drop_valid,
    input wire [NUM_PORTS*`LPPS_CLASS_W-1:0] s_drop_class,
    input wire [              NUM_PORTS-1:0] s_malformed_valid,
    input wire [              NUM_PORTS-1:0] s_lenerr_valid,
    input wire [                EVENT_W-1:0] s_corr_events,
    input wire [                EVENT_W-1:0] s_uncorr_events,

    input wire [$clog2(NUM_PORTS)-1:0] s_drop_port,
    input wire [$clog2(NUM_PORTS)-1:0] s_event_port,
    input wire [                  1:0] s_class,
    input wire                         s_clear_drop,
    input wire                         s_clear_malformed,
    input wire                         s_clear_lenerr,
    input wire                         s_clear_ecc_corr,
    input wire                         s_clear_ecc_uncorr,

    output wire [31:0] m_drop_count_value,
    output wire [31:0] m_malformed_count_value,
    output wire [31:0] m_lenerr_count_value,
    output wire [31:0] m_ecc_corr_count_value,
    output wire [31:0] m_ecc_uncorr_count_value
);
  localparam NP = NUM_PORTS;
  localparam NC = NUM_CLASSES;
  localparam COUNTER_W = 32;

  wire [NP*NC*COUNTER_W-1:0] drop_count;
  wire [   NP*COUNTER_W-1:0] malformed_count;
  wire [   NP*COUNTER_W-1:0] lenerr_count;

  // Packet event counters
  genvar port;
  genvar c;
  generate
    for (port = 0; port < NP; port = port + 1) begin : g_port
      wire [`LPPS_CLASS_W-1:0] drop_class = s_drop_class[port*`LPPS_CLASS_W+:`LPPS_CLASS_W];
      wire port_selected = (s_drop_port == port);

      for (c = 0; c < NC; c = c + 1) begin : g_drop
        reg  [COUNTER_W-1:0] count_reg;
        wire                 increment = s_drop_valid[port] && (drop_class == c);
        wire                 clear = s_clear_drop && port_selected && (s_class == c);

        always @(posedge clk) begin
          if (!rst_n) begin
            count_reg <= {COUNTER_W{1'b0}};
          end else if (clear) begin
            count_reg <= {{(COUNTER_W - 1) {1'b0}}, increment};
          end else if (increment && !(&count_reg)) begin
            count_reg <= count_reg + 1'b1;
          end
        end

        assign drop_count[(port*NC+c)*COUNTER_W+:COUNTER_W] = count_reg;
      end

      reg  [COUNTER_W-1:0] malformed_reg;
      reg  [COUNTER_W-1:0] lenerr_reg;
      wire                 event_selected = (s_event_port == port);
      wire                 malformed_clear = s_clear_malformed && event_selected;
      wire                 lenerr_clear = s_clear_lenerr && event_selected;

      always @(posedge clk) begin
        if (!rst_n) begin
          malformed_reg <= {COUNTER_W{1'b0}};
          lenerr_reg    <= {COUNTER_W{1'b0}};
        end else begin
          if (malformed_clear) begin
            malformed_reg <= {{(COUNTER_W - 1) {1'b0}}, s_malformed_valid[port]};
          end else if (s_malformed_valid[port] && !(&malformed_reg)) begin
            malformed_reg <= malformed_reg + 1'b1;
          end
          if (lenerr_clear) begin
            lenerr_reg <= {{(COUNTER_W - 1) {1'b0}}, s_lenerr_valid[port]};
          end else if (s_lenerr_valid[port] && !(&lenerr_reg)) begin
            lenerr_reg <= lenerr_reg + 1'b1;
          end
        end
      end

      assign malformed_count[port*COUNTER_W+:COUNTER_W] = malformed_reg;
      assign lenerr_count[port*COUNTER_W+:COUNTER_W] = lenerr_reg;
    end
  endgenerate

  // Memory error counters, several events a cycle
  reg  [COUNTER_W-1:0] ecc_corr_count_reg;
  reg  [COUNTER_W-1:0] ecc_uncorr_count_reg;
  wire [  COUNTER_W:0] corr_sum;
  wire [  COUNTER_W:0] uncorr_sum;

  assign corr_sum = {1'b0, ecc_corr_count_reg} +
      {{(COUNTER_W + 1 - EVENT_W) {1'b0}}, s_corr_events};
  assign uncorr_sum = {1'b0, ecc_uncorr_count_reg} +
      {{(COUNTER_W + 1 - EVENT_W) {1'b0}}, s_uncorr_events};

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_corr_count_reg   <= {COUNTER_W{1'b0}};
      ecc_uncorr_count_reg <= {COUNTER_W{1'b0}};
    end else begin
      if (s_clear_ecc_corr) begin
        ecc_corr_count_reg <= {{(COUNTER_W - EVENT_W) {1'b0}}, s_corr_events};
      end else begin
        ecc_corr_count_reg <= corr_sum[COUNTER_W] ? {COUNTER_W{1'b1}} : corr_sum[COUNTER_W-1:0];
      end
      if (s_clear_ecc_uncorr) begin
        ecc_uncorr_count_reg <= {{(COUNTER_W - EVENT_W) {1'b0}}, s_uncorr_events};
      end else begin
        ecc_uncorr_count_reg <= uncorr_sum[COUNTER_W] ? {COUNTER_W{1'b1}} :
            uncorr_sum[COUNTER_W-1:0];
      end
    end
  end

  // Read values
  assign m_drop_count_value = drop_count[{s_drop_port, s_class}*COUNTER_W+:COUNTER_W];
  assign m_malformed_count_value = malformed_count[s_event_port*COUNTER_W+:COUNTER_W];
  assign m_lenerr_count_value = lenerr_count[s_event_port*COUNTER_W+:COUNTER_W];
  assign m_ecc_corr_count_value = ecc_corr_count_reg;
  assign m_ecc_uncorr_count_value = ecc_uncorr_count_reg;

endmodule
