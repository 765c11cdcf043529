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

  // Packet event counters. Each increment is built from two halves with the
  // carry into the upper one taken from an AND of the lower bits, because
  // synthesis otherwise maps the 32-bit increment as one ripple chain.
  genvar port;
  genvar c;
  generate
    for (port = 0; port < NP; port = port + 1) begin : g_port
      wire [`LPPS_CLASS_W-1:0] drop_class = s_drop_class[port*`LPPS_CLASS_W+:`LPPS_CLASS_W];

      for (c = 0; c < NC; c = c + 1) begin : g_drop
        reg [COUNTER_W-1:0] count_reg;
        wire increment = s_drop_valid[port] && (drop_class == c);
        wire clear = s_clear_drop && s_drop_select[port*NC+c];
        wire [COUNTER_W-1:0] count_plus_one = {
          count_reg[COUNTER_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, &count_reg[HALF_W-1:0]},
          count_reg[HALF_W-1:0] + 1'b1
        };

        always @(posedge clk) begin
          if (!rst_n) begin
            count_reg <= {COUNTER_W{1'b0}};
          end else if (clear) begin
            count_reg <= {{(COUNTER_W - 1) {1'b0}}, increment};
          end else if (increment && !(&count_reg)) begin
            count_reg <= count_plus_one;
          end
        end

        assign drop_count[(port*NC+c)*COUNTER_W+:COUNTER_W] = count_reg;
      end

      reg [COUNTER_W-1:0] malformed_reg;
      reg [COUNTER_W-1:0] lenerr_reg;
      wire event_selected = s_event_select[port];
      wire malformed_clear = s_clear_malformed && event_selected;
      wire lenerr_clear = s_clear_lenerr && event_selected;
      wire [COUNTER_W-1:0] malformed_plus_one = {
        malformed_reg[COUNTER_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, &malformed_reg[HALF_W-1:0]},
        malformed_reg[HALF_W-1:0] + 1'b1
      };
      wire [COUNTER_W-1:0] lenerr_plus_one = {
        lenerr_reg[COUNTER_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, &lenerr_reg[HALF_W-1:0]},
        lenerr_reg[HALF_W-1:0] + 1'b1
      };

      always @(posedge clk) begin
        if (!rst_n) begin
          malformed_reg <= {COUNTER_W{1'b0}};
          lenerr_reg    <= {COUNTER_W{1'b0}};
        end else begin
          if (malformed_clear) begin
            malformed_reg <= {{(COUNTER_W - 1) {1'b0}}, s_malformed_valid[port]};
          end else if (s_malformed_valid[port] && !(&malformed_reg)) begin
            malformed_reg <= malformed_plus_one;
          end
          if (lenerr_clear) begin
            lenerr_reg <= {{(COUNTER_W - 1) {1'b0}}, s_lenerr_valid[port]};
          end else if (s_lenerr_valid[port] && !(&lenerr_reg)) begin
            lenerr_reg <= lenerr_plus_one;
          end
        end
      end

      assign malformed_count[port*COUNTER_W+:COUNTER_W] = malformed_reg;
      assign lenerr_count[port*COUNTER_W+:COUNTER_W] = lenerr_reg;
    end
  endgenerate

  // Memory error counters, several events a cycle, from the buffers and in
  // the die build from the replay buffers. We add the events into the low
  // LOW_W bits and carry into an incrementer above them, and saturation needs
  // only that carry and the upper bits all ones, which keeps a full 32-bit
  // carry chain off the saturation select. LOW_W is one bit wider than both
  // event counts, so the two counts and the low bits carry at most one.
  localparam LOW_W = ((EVENT_W > LINK_W) ? EVENT_W : LINK_W) + 1;
  localparam HIGH_W = COUNTER_W - LOW_W;

  reg  [COUNTER_W-1:0] ecc_corr_count_reg;
  reg  [COUNTER_W-1:0] ecc_uncorr_count_reg;
  wire [    LOW_W-1:0] corr_events;
  wire [    LOW_W-1:0] uncorr_events;
  wire [      LOW_W:0] corr_low_sum;
  wire [      LOW_W:0] uncorr_low_sum;
  wire [COUNTER_W-1:0] corr_next;
  wire [COUNTER_W-1:0] uncorr_next;

  assign corr_events = {{(LOW_W - EVENT_W) {1'b0}}, s_corr_events} +
      {{(LOW_W - LINK_W) {1'b0}}, s_link_corr_events};
  assign uncorr_events = {{(LOW_W - EVENT_W) {1'b0}}, s_uncorr_events} +
      {{(LOW_W - LINK_W) {1'b0}}, s_link_uncorr_events};
  assign corr_low_sum = {1'b0, ecc_corr_count_reg[LOW_W-1:0]} + {1'b0, corr_events};
  assign uncorr_low_sum = {1'b0, ecc_uncorr_count_reg[LOW_W-1:0]} + {1'b0, uncorr_events};
  assign corr_next = (corr_low_sum[LOW_W] && (&ecc_corr_count_reg[COUNTER_W-1:LOW_W])) ?
      {COUNTER_W{1'b1}} : {ecc_corr_count_reg[COUNTER_W-1:LOW_W] +
      {{(HIGH_W - 1) {1'b0}}, corr_low_sum[LOW_W]}, corr_low_sum[LOW_W-1:0]};
  assign uncorr_next = (uncorr_low_sum[LOW_W] &&
      (&ecc_uncorr_count_reg[COUNTER_W-1:LOW_W])) ? {COUNTER_W{1'b1}} :
      {ecc_uncorr_count_reg[COUNTER_W-1:LOW_W] + {{(HIGH_W - 1) {1'b0}}, uncorr_low_sum[LOW_W]},
      uncorr_low_sum[LOW_W-1:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_corr_count_reg   <= {COUNTER_W{1'b0}};
      ecc_uncorr_count_reg <= {COUNTER_W{1'b0}};
    end else begin
      if (s_clear_ecc_corr) begin
        ecc_corr_count_reg <= {{HIGH_W{1'b0}}, corr_events};
      end else begin
        ecc_corr_count_reg <= corr_next;
      end
      if (s_clear_ecc_uncorr) begin
        ecc_uncorr_count_reg <= {{HIGH_W{1'b0}}, uncorr_events};
      end else begin
        ecc_uncorr_count_reg <= uncorr_next;
      end
    end
  end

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
  assign m_ecc_corr_count_value = ecc_corr_count_reg;
  assign m_ecc_uncorr_count_value = ecc_uncorr_count_reg;

endmodule
