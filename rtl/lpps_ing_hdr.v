// Ingress beat register and header check
`include "lpps_defs.vh"

// Every accepted beat is registered here, and the first beat of a packet also
// latches its header. A multicast packet takes its destination bitmap from the
// group table at its first beat and keeps it. The header is checked in the
// cycle after, while the ingress decides the packet.
module lpps_ing_hdr #(
    parameter NUM_PORTS = `LPPS_NUM_PORTS,
    parameter LMAX      = `LPPS_LMAX
) (
    input wire clk,
    input wire rst_n,

    input wire                        accept,
    input wire                        hold,
    input wire [    `LPPS_CELL_W-1:0] s_axis_tdata,
    input wire [    `LPPS_KEEP_W-1:0] s_axis_tkeep,
    input wire                        s_axis_tlast,
    input wire [`LPPS_TUSER_IN_W-1:0] s_axis_tuser,

    input wire [`LPPS_NUM_GROUPS*NUM_PORTS-1:0] cfg_mcast_group,

    output wire                     beat_valid,
    output wire                     beat_first,
    output wire                     beat_last,
    output wire [ `LPPS_CELL_W-1:0] beat_data,
    output wire [ `LPPS_BCNT_W-1:0] beat_bcnt,
    output wire                     waiting,
    output wire [ `LPPS_PORT_W-1:0] hdr_dest,
    output wire [`LPPS_CLASS_W-1:0] hdr_class,
    output wire [  `LPPS_LEN_W-1:0] hdr_len,
    output wire                     hdr_mcast,
    output wire [    NUM_PORTS-1:0] hdr_dests,
    output wire [   `LPPS_PORT_W:0] hdr_fanout,
    output wire                     malformed
);

  localparam CELL_W = `LPPS_CELL_W;
  localparam KEEP_W = `LPPS_KEEP_W;
  localparam PORT_W = `LPPS_PORT_W;
  localparam CLASS_W = `LPPS_CLASS_W;
  localparam LEN_W = `LPPS_LEN_W;
  localparam BCNT_W = `LPPS_BCNT_W;

  localparam [LEN_W-1:0] LEN_MAX = LMAX;
  localparam [PORT_W:0] PORT_LIMIT = NUM_PORTS;
  localparam [BCNT_W-1:0] BCNT_FULL = {BCNT_W{1'b1}};
  localparam [NUM_PORTS-1:0] PORT_ZERO = 1;

  integer                 bit_index;

  reg                     beat_valid_reg;
  reg                     beat_first_reg;
  reg                     beat_last_reg;
  reg     [   CELL_W-1:0] beat_data_reg;
  reg     [   BCNT_W-1:0] beat_bcnt_reg;
  reg     [   PORT_W-1:0] hdr_dest_reg;
  reg     [  CLASS_W-1:0] hdr_class_reg;
  reg     [    LEN_W-1:0] hdr_len_reg;
  reg                     hdr_mcast_reg;
  reg     [NUM_PORTS-1:0] hdr_dests_reg;
  reg     [NUM_PORTS-1:0] hdr_dests_next;
  reg     [     PORT_W:0] hdr_fanout_reg;
  reg     [     PORT_W:0] hdr_fanout_next;
  reg                     in_packet_reg;
  reg                     waiting_reg;
  reg     [   BCNT_W-1:0] keep_bcnt;

  // Byte count of the last cell, 63 for an empty TKEEP
  always @(*) begin
    keep_bcnt = BCNT_FULL;
    for (bit_index = 0; bit_index < KEEP_W; bit_index = bit_index + 1) begin
      if (s_axis_tkeep[bit_index]) begin
        keep_bcnt = bit_index[BCNT_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
      in_packet_reg  <= 1'b0;
      waiting_reg    <= 1'b0;
    end else begin
      beat_valid_reg <= accept || hold;
      waiting_reg    <= hold;
      if (accept) begin
        in_packet_reg <= !s_axis_tlast;
      end
    end
  end

  // Destinations, read once at the first beat. A unicast packet gets the bit
  // of its output, and none when the output is outside the build.
`ifdef LPPS_NO_MCAST
  always @(*) begin
    hdr_dests_next = PORT_ZERO << s_axis_tuser[`LPPS_TUI_DEST];
  end
`else
  always @(*) begin
    if (s_axis_tuser[`LPPS_TUI_MCAST]) begin
      hdr_dests_next = cfg_mcast_group[s_axis_tuser[`LPPS_TUI_GROUP]*NUM_PORTS+:NUM_PORTS];
    end else begin
      hdr_dests_next = PORT_ZERO << s_axis_tuser[`LPPS_TUI_DEST];
    end
  end
`endif

  // Copies of the packet, counted here so that the decision compares a register
  always @(*) begin
    hdr_fanout_next = {(PORT_W + 1) {1'b0}};
    for (bit_index = 0; bit_index < NUM_PORTS; bit_index = bit_index + 1) begin
      hdr_fanout_next = hdr_fanout_next + {{PORT_W{1'b0}}, hdr_dests_next[bit_index]};
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      beat_first_reg <= !in_packet_reg;
      beat_last_reg  <= s_axis_tlast;
      beat_data_reg  <= s_axis_tdata;
      beat_bcnt_reg  <= s_axis_tlast ? keep_bcnt : BCNT_FULL;
      if (!in_packet_reg) begin
        hdr_dest_reg <= s_axis_tuser[`LPPS_TUI_DEST];
        hdr_class_reg <= s_axis_tuser[`LPPS_TUI_CLASS];
        hdr_len_reg <= s_axis_tuser[`LPPS_TUI_LEN];
        hdr_mcast_reg <= s_axis_tuser[`LPPS_TUI_MCAST];
        hdr_dests_reg <= hdr_dests_next;
        hdr_fanout_reg <= hdr_fanout_next;
      end
    end
  end

  // Header check
`ifdef LPPS_NO_MCAST
  assign malformed = (hdr_len_reg == {LEN_W{1'b0}}) || (hdr_len_reg > LEN_MAX) ||
      ({1'b0, hdr_dest_reg} >= PORT_LIMIT) || hdr_mcast_reg;
`else
  assign malformed = (hdr_len_reg == {LEN_W{1'b0}}) || (hdr_len_reg > LEN_MAX) ||
      (hdr_mcast_reg ? (hdr_dests_reg == {NUM_PORTS{1'b0}}) : ({1'b0, hdr_dest_reg} >= PORT_LIMIT));
`endif

  assign beat_valid = beat_valid_reg;
  assign beat_first = beat_first_reg;
  assign beat_last  = beat_last_reg;
  assign beat_data  = beat_data_reg;
  assign beat_bcnt  = beat_bcnt_reg;
  assign waiting    = waiting_reg;
  assign hdr_dest   = hdr_dest_reg;
  assign hdr_class  = hdr_class_reg;
  assign hdr_len    = hdr_len_reg;
  assign hdr_mcast  = hdr_mcast_reg;
  assign hdr_dests  = hdr_dests_reg;
  assign hdr_fanout = hdr_fanout_reg;

  wire unused_ok;
  assign unused_ok = |{1'b0, s_axis_tuser, cfg_mcast_group};

endmodule
