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
    parameter EVENT_W     = 7,
    parameter LINK_W      = 1
) (
    input wire clk,
    input wire rst_n,

    input wire [              NUM_PORTS-1:0] s_drop_valid,
    input wire [NUM_PORTS*`LPPS_CLASS_W-1:0] s_drop_class,
    input wire [              NUM_PORTS-1:0] s_malformed_valid,
    input wire [              NUM_PORTS-1:0] s_lenerr_valid,
    input wire [                EVENT_W-1:0] s_corr_events,
    input wire [                EVENT_W-1:0] s_uncorr_events,
    input wire [                 LINK_W-1:0] s_link_corr_events,
    input wire [                 LINK_W-1:0] s_link_uncorr_events,

    input wire [NUM_PORTS*NUM_CLASSES-1:0] s_drop_select,
    input wire [            NUM_PORTS-1:0] s_event_select,
    input wire                             s_clear_drop,
    input wire                             s_clear_malformed,
    input wire                             s_clear_lenerr,
    input wire                             s_clear_ecc_corr,
    input wire                             s_clear_ecc_uncorr,

    output wire [31:0] m_drop_count_value,
    output wire [31:0] m_malformed_count_value,
    output wire [31:0] m_lenerr_count_value,
    output wire [31:0] m_ecc_corr_count_value,
    output wire [31:0] m_ecc_uncorr_count_value
);
  localparam NP = NUM_PORTS;
  localparam NC = NUM_CLASSES;
  localparam COUNTER_W = 32;
  localparam HALF_W = COUNTER_W / 2;

  wire [NP*NC*COUNTER_W-1:0] drop_count;
  wire [   NP*COUNTER_W-1:0] malformed_count;
  wire [   NP*COUNTER_W-1:0] lenerr_count;

  // Packet event counters. The low half takes the event and carries into the
  // upper half, because synthesis otherwise maps the 32-bit increment as one
  // ripple chain.
  genvar port;
  genvar c;
  generate
    for (port = 0; port < NP; port = port + 1) begin : g_port
      wire [`LPPS_CLASS_W-1:0] drop_class = s_drop_class[port*`LPPS_CLASS_W+:`LPPS_CLASS_W];
      wire event_selected = s_event_select[port];

      for (c = 0; c < NC; c = c + 1) begin : g_drop
        wire increment = s_drop_valid[port] && (drop_class == c);
        wire clear = s_clear_drop && s_drop_select[port*NC+c];

        lpps_sat_counter #(
            .WIDTH  (COUNTER_W),
            .EVENT_W(1),
            .LOW_W  (HALF_W)
        ) u_counter (
            .clk     (clk),
            .rst_n   (rst_n),
            .s_events(increment),
            .s_clear (clear),
            .m_count (drop_count[(port*NC+c)*COUNTER_W+:COUNTER_W])
        );
      end

      lpps_sat_counter #(
          .WIDTH  (COUNTER_W),
          .EVENT_W(1),
          .LOW_W  (HALF_W)
      ) u_malformed (
          .clk     (clk),
          .rst_n   (rst_n),
          .s_events(s_malformed_valid[port]),
          .s_clear (s_clear_malformed && event_selected),
          .m_count (malformed_count[port*COUNTER_W+:COUNTER_W])
      );

      lpps_sat_counter #(
          .WIDTH  (COUNTER_W),
          .EVENT_W(1),
          .LOW_W  (HALF_W)
      ) u_lenerr (
          .clk     (clk),
          .rst_n   (rst_n),
          .s_events(s_lenerr_valid[port]),
          .s_clear (s_clear_lenerr && event_selected),
          .m_count (lenerr_count[port*COUNTER_W+:COUNTER_W])
      );
    end
  endgenerate

  // Memory error counters, several events a cycle, from the buffers and in
  // the die build from the replay buffers. SUM_W is one bit wider than both
  // event counts, so the sum of the two always fits.
  localparam SUM_W = ((EVENT_W > LINK_W) ? EVENT_W : LINK_W) + 1;

  wire [    SUM_W-1:0] corr_events;
  wire [    SUM_W-1:0] uncorr_events;
  wire [COUNTER_W-1:0] ecc_corr_count;
  wire [COUNTER_W-1:0] ecc_uncorr_count;

  assign corr_events = {{(SUM_W - EVENT_W) {1'b0}}, s_corr_events} +
      {{(SUM_W - LINK_W) {1'b0}}, s_link_corr_events};
  assign uncorr_events = {{(SUM_W - EVENT_W) {1'b0}}, s_uncorr_events} +
      {{(SUM_W - LINK_W) {1'b0}}, s_link_uncorr_events};

  lpps_sat_counter #(
      .WIDTH  (COUNTER_W),
      .EVENT_W(SUM_W),
      .LOW_W  (SUM_W)
  ) u_ecc_corr (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_events(corr_events),
      .s_clear (s_clear_ecc_corr),
      .m_count (ecc_corr_count)
  );

  lpps_sat_counter #(
      .WIDTH  (COUNTER_W),
      .EVENT_W(SUM_W),
      .LOW_W  (SUM_W)
  ) u_ecc_uncorr (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_events(uncorr_events),
      .s_clear (s_clear_ecc_uncorr),
      .m_count (ecc_uncorr_count)
  );

  // Read values, an AND-OR over the one-hot selects
  reg     [COUNTER_W-1:0] drop_count_value;
  reg     [COUNTER_W-1:0] malformed_count_value;
  reg     [COUNTER_W-1:0] lenerr_count_value;
  integer                 index;

  always @(*) begin
    drop_count_value      = {COUNTER_W{1'b0}};
    malformed_count_value = {COUNTER_W{1'b0}};
    lenerr_count_value    = {COUNTER_W{1'b0}};
    for (index = 0; index < NP * NC; index = index + 1) begin
      drop_count_value = drop_count_value |
          (drop_count[index*COUNTER_W+:COUNTER_W] & {COUNTER_W{s_drop_select[index]}});
    end
    for (index = 0; index < NP; index = index + 1) begin
      malformed_count_value = malformed_count_value |
          (malformed_count[index*COUNTER_W+:COUNTER_W] & {COUNTER_W{s_event_select[index]}});
      lenerr_count_value = lenerr_count_value |
          (lenerr_count[index*COUNTER_W+:COUNTER_W] & {COUNTER_W{s_event_select[index]}});
    end
  end

  assign m_drop_count_value = drop_count_value;
  assign m_malformed_count_value = malformed_count_value;
  assign m_lenerr_count_value = lenerr_count_value;
  assign m_ecc_corr_count_value = ecc_corr_count;
  assign m_ecc_uncorr_count_value = ecc_uncorr_count;

endmodule
