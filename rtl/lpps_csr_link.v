// Link registers of the port die
//
// The effective plane enables, the in-use state of each plane, and the lane
// status and event counters of the die build. A plane's enable follows
// PLANE_EN only while every lane pair of the plane is up, and after a down it
// stays clear until the lanes have come up again. The strobes of every lane
// are registered, then counted per plane in a second stage, and reach the
// counters, LANE_DOWN and the interrupt events from there, so every link
// event is seen in the registers from the third cycle after its strobe.
`include "lpps_defs.vh"

module lpps_csr_link #(
    parameter NUM_PORTS  = `LPPS_NUM_PORTS,
    parameter NUM_PLANES = `LPPS_NUM_PLANES,
    parameter LINK_W     = 8
) (
    input wire clk,
    input wire rst_n,

    input wire [          NUM_PLANES-1:0] s_plane_avail,
    input wire [          NUM_PLANES-1:0] s_plane_down,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_lane_up,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_link_down,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_link_crc_err,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_link_nak,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_link_replay,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_link_ecc_corr,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_link_ecc_uncorr,
    input wire [NUM_PLANES*NUM_PORTS-1:0] s_link_ecc_fatal,

    input wire [NUM_PLANES-1:0] s_plane_enable_next,
    input wire [NUM_PLANES-1:0] s_drained_next,

    input wire [ NUM_PORTS-1:0] s_data,
    input wire [ NUM_PORTS-1:0] s_mask,
    input wire [NUM_PLANES-1:0] s_lane_up_select,
    input wire [NUM_PLANES-1:0] s_lane_down_select,
    input wire [NUM_PLANES-1:0] s_crc_select,
    input wire [NUM_PLANES-1:0] s_nak_select,
    input wire [NUM_PLANES-1:0] s_replay_select,
    input wire [NUM_PLANES-1:0] s_down_select,
    input wire                  s_clear_lane_down,
    input wire                  s_clear_counter,

    output wire [NUM_PLANES-1:0] cfg_plane_enable,
    output wire [          31:0] m_link_value,
    output wire [    LINK_W-1:0] m_corr_events,
    output wire [    LINK_W-1:0] m_uncorr_events,
    output wire                  m_ecc_corr_event,
    output wire                  m_ecc_uncorr_event,
    output wire                  m_fatal_event,
    output wire                  m_link_down_event,
    output wire                  m_links_up_event,

    output wire [NUM_PLANES-1:0] m_plane_hold
);
  localparam NP = NUM_PORTS;
  localparam NK = NUM_PLANES;
  localparam LANES = NK * NP;
  localparam PLANE_EVENT_W = $clog2(NP + 1);
  localparam COUNTER_W = 32;

  // Counter kinds
  localparam KIND_CRC = 0;
  localparam KIND_NAK = 1;
  localparam KIND_REPLAY = 2;
  localparam KIND_DOWN = 3;
  localparam KINDS = 4;

  genvar p;

  // Effective enable. A down blocks the plane until s_plane_avail has been
  // seen low, because s_plane_avail is registered at the port side and can
  // still be high in the cycle of the down or after it.
  reg  [NK-1:0] avail_reg;
  reg  [NK-1:0] blocked_reg;
  reg  [NK-1:0] enable_reg;
  reg  [NK-1:0] in_use_reg;
  wire [NK-1:0] lanes_ready;
  wire [NK-1:0] enable_next;
  wire [NK-1:0] enable_rise;
  wire [NK-1:0] fatal_down;

  assign lanes_ready = s_plane_avail & ~s_plane_down & ~blocked_reg;
  assign enable_next = s_plane_enable_next & lanes_ready;
  assign enable_rise = enable_next & ~enable_reg;
  assign fatal_down  = s_plane_down & in_use_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      avail_reg   <= {NK{1'b0}};
      blocked_reg <= {NK{1'b0}};
      enable_reg  <= {NK{1'b0}};
      in_use_reg  <= {NK{1'b0}};
    end else begin
      avail_reg   <= s_plane_avail;
      blocked_reg <= s_plane_down | (blocked_reg & s_plane_avail);
      enable_reg  <= enable_next;
      in_use_reg  <= enable_rise | (in_use_reg & ~s_drained_next);
    end
  end

  assign cfg_plane_enable = enable_reg;

  // Strobe stage
  reg [LANES-1:0] down_reg;
  reg [LANES-1:0] crc_reg;
  reg [LANES-1:0] nak_reg;
  reg [LANES-1:0] replay_reg;
  reg [LANES-1:0] corr_reg;
  reg [LANES-1:0] uncorr_reg;
  reg [LANES-1:0] fatal_reg;
  reg             fatal_down_reg;
  reg             links_up_reg;
  reg [LANES-1:0] lane_up_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      down_reg       <= {LANES{1'b0}};
      crc_reg        <= {LANES{1'b0}};
      nak_reg        <= {LANES{1'b0}};
      replay_reg     <= {LANES{1'b0}};
      corr_reg       <= {LANES{1'b0}};
      uncorr_reg     <= {LANES{1'b0}};
      fatal_reg      <= {LANES{1'b0}};
      fatal_down_reg <= 1'b0;
      links_up_reg   <= 1'b0;
      lane_up_reg    <= {LANES{1'b0}};
    end else begin
      down_reg       <= s_link_down;
      crc_reg        <= s_link_crc_err;
      nak_reg        <= s_link_nak;
      replay_reg     <= s_link_replay;
      corr_reg       <= s_link_ecc_corr;
      uncorr_reg     <= s_link_ecc_uncorr;
      fatal_reg      <= s_link_ecc_fatal;
      fatal_down_reg <= |fatal_down;
      links_up_reg   <= |(s_plane_avail & ~avail_reg);
      lane_up_reg    <= s_lane_up;
    end
  end

  // Count stage
  function [PLANE_EVENT_W-1:0] plane_ones;
    input [NP-1:0] events;
    integer index;
    begin
      plane_ones = {PLANE_EVENT_W{1'b0}};
      for (index = 0; index < NP; index = index + 1) begin
        plane_ones = plane_ones + {{(PLANE_EVENT_W - 1) {1'b0}}, events[index]};
      end
    end
  endfunction

  function [LINK_W-1:0] lane_ones;
    input [LANES-1:0] events;
    integer index;
    begin
      lane_ones = {LINK_W{1'b0}};
      for (index = 0; index < LANES; index = index + 1) begin
        lane_ones = lane_ones + {{(LINK_W - 1) {1'b0}}, events[index]};
      end
    end
  endfunction

  reg     [NK*KINDS*PLANE_EVENT_W-1:0] plane_events_reg;
  reg     [                 LANES-1:0] down_stage_reg;
  reg     [                LINK_W-1:0] corr_events_reg;
  reg     [                LINK_W-1:0] uncorr_events_reg;
  reg                                  corr_any_reg;
  reg                                  uncorr_any_reg;
  reg                                  fatal_any_reg;
  reg                                  link_down_any_reg;
  reg                                  links_up_any_reg;
  integer                              plane;

  always @(posedge clk) begin
    if (!rst_n) begin
      plane_events_reg  <= {(NK * KINDS * PLANE_EVENT_W) {1'b0}};
      down_stage_reg    <= {LANES{1'b0}};
      corr_events_reg   <= {LINK_W{1'b0}};
      uncorr_events_reg <= {LINK_W{1'b0}};
      corr_any_reg      <= 1'b0;
      uncorr_any_reg    <= 1'b0;
      fatal_any_reg     <= 1'b0;
      link_down_any_reg <= 1'b0;
      links_up_any_reg  <= 1'b0;
    end else begin
      for (plane = 0; plane < NK; plane = plane + 1) begin
        plane_events_reg[(plane*KINDS+KIND_CRC)*PLANE_EVENT_W+:PLANE_EVENT_W] <= plane_ones(
            crc_reg[plane*NP+:NP]
        );
        plane_events_reg[(plane*KINDS+KIND_NAK)*PLANE_EVENT_W+:PLANE_EVENT_W] <= plane_ones(
            nak_reg[plane*NP+:NP]
        );
        plane_events_reg[(plane*KINDS+KIND_REPLAY)*PLANE_EVENT_W+:PLANE_EVENT_W] <= plane_ones(
            replay_reg[plane*NP+:NP]
        );
        plane_events_reg[(plane*KINDS+KIND_DOWN)*PLANE_EVENT_W+:PLANE_EVENT_W] <= plane_ones(
            down_reg[plane*NP+:NP]
        );
      end
      down_stage_reg    <= down_reg;
      corr_events_reg   <= lane_ones(corr_reg);
      uncorr_events_reg <= lane_ones(uncorr_reg) + lane_ones(fatal_reg);
      corr_any_reg      <= |corr_reg;
      uncorr_any_reg    <= |uncorr_reg;
      fatal_any_reg     <= (|fatal_reg) || fatal_down_reg;
      link_down_any_reg <= |down_reg;
      links_up_any_reg  <= links_up_reg;
    end
  end

  assign m_corr_events      = corr_events_reg;
  assign m_uncorr_events    = uncorr_events_reg;
  assign m_ecc_corr_event   = corr_any_reg;
  assign m_ecc_uncorr_event = uncorr_any_reg;
  assign m_fatal_event      = fatal_any_reg;
  assign m_link_down_event  = link_down_any_reg;
  assign m_links_up_event   = links_up_any_reg;

  // Lane status. A new down wins over a clear in the same cycle.
  reg [LANES-1:0] lane_down_reg;

  generate
    for (p = 0; p < NK; p = p + 1) begin : g_lane_down
      wire clear = s_clear_lane_down && s_lane_down_select[p];

      always @(posedge clk) begin
        if (!rst_n) begin
          lane_down_reg[p*NP+:NP] <= {NP{1'b0}};
        end else begin
          lane_down_reg[p*NP+:NP] <= (lane_down_reg[p*NP+:NP] &
              ~(s_data & s_mask & {NP{clear}})) | down_stage_reg[p*NP+:NP];
        end
      end
    end
  endgenerate

  // Event counters, one per plane and kind
  wire [NK*KINDS*COUNTER_W-1:0] count;
  wire [          NK*KINDS-1:0] count_select;

  generate
    for (p = 0; p < NK; p = p + 1) begin : g_plane
      genvar kind;

      assign count_select[p*KINDS+KIND_CRC]    = s_crc_select[p];
      assign count_select[p*KINDS+KIND_NAK]    = s_nak_select[p];
      assign count_select[p*KINDS+KIND_REPLAY] = s_replay_select[p];
      assign count_select[p*KINDS+KIND_DOWN]   = s_down_select[p];

      for (kind = 0; kind < KINDS; kind = kind + 1) begin : g_kind
        wire clear;

        assign clear = s_clear_counter && count_select[p*KINDS+kind];

        lpps_sat_counter #(
            .WIDTH  (COUNTER_W),
            .EVENT_W(PLANE_EVENT_W)
        ) u_counter (
            .clk     (clk),
            .rst_n   (rst_n),
            .s_events(plane_events_reg[(p*KINDS+kind)*PLANE_EVENT_W+:PLANE_EVENT_W]),
            .s_clear (clear),
            .m_count (count[(p*KINDS+kind)*COUNTER_W+:COUNTER_W])
        );
      end
    end
  endgenerate

  // Read value, an AND-OR over the one-hot selects
  reg     [COUNTER_W-1:0] link_value;
  integer                 index;

  always @(*) begin
    link_value = {COUNTER_W{1'b0}};
    for (index = 0; index < NK; index = index + 1) begin
      link_value[NP-1:0] = link_value[NP-1:0] |
          (lane_up_reg[index*NP+:NP] & {NP{s_lane_up_select[index]}}) |
          (lane_down_reg[index*NP+:NP] & {NP{s_lane_down_select[index]}});
    end
    for (index = 0; index < NK * KINDS; index = index + 1) begin
      link_value = link_value | (count[index*COUNTER_W+:COUNTER_W] &
          {COUNTER_W{count_select[index]}});
    end
  end

  assign m_link_value = link_value;

  // A down of a plane in use may have cut copies, and once its lanes were up
  // again the rest of such a copy would be chained to the cells that came
  // before the down. We hold the plane's lanes down until reset instead.
  reg [NK-1:0] hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg <= {NK{1'b0}};
    end else begin
      hold_reg <= hold_reg | fatal_down;
    end
  end

  assign m_plane_hold = hold_reg;

endmodule
