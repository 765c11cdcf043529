// Link receiver deserializer and CRC check
//
// Flits 0 to 2 are counted from the first cycle with valid high and kept in
// registers, and the running CRC-32C folds in each flit as it arrives. Flit 3
// is checked straight from the lane, so four flits and their check are known
// in the cycle flit 3 arrives (window_end), with beat 3 and the fields of
// flit 3 still on the lane inputs. A low valid restarts the count and reports
// a cut frame if a count was under way. A die that leaves reset while the far
// end is sending back to back has no gap to start its count from, so while
// the lane is not up (hunt) and the frame boundary is not known, two bad
// windows in a row skip one flit and move the count by one. Once the boundary
// is known, bad frames never move the count. A window is a frame (frame_end)
// only while the count is known to sit on the far end's frame boundary, or
// when its CRC matches.
`include "lpps_defs.vh"

module lpps_link_rx_frame (
    input wire clk,
    input wire rst_n,

    input wire                         hunt,
    input wire                         s_phy_up,
    input wire                         s_phy_valid,
    input wire [     `LPPS_BEAT_W-1:0] s_phy_data,
    input wire [`LPPS_LINK_SIDE_W-1:0] s_phy_side,

    output wire                                  window_end,
    output wire                                  frame_end,
    output wire                                  frame_cut,
    output wire                                  crc_ok,
    output wire [              `LPPS_CELL_W-1:0] frame_data,
    output wire [`LPPS_LINK_FRAME_SIDE_W-32-1:0] frame_side,
    output wire                                  cell_coming
);

  localparam BEAT_W = `LPPS_BEAT_W;
  localparam SIDE_W = `LPPS_LINK_SIDE_W;
  localparam FLIT_W = BEAT_W + SIDE_W;
  localparam CRC_W = 32;
  localparam [1:0] LAST_FLIT = 2'd3;

  wire flit_valid;

  assign flit_valid = s_phy_valid && s_phy_up;

  // Flit count, restarted by a gap
  reg  [1:0] flit_reg;
  reg        cell_reg;
  reg        skip_reg;
  reg        bad_reg;
  reg        locked_reg;
  wire       last_flit;
  wire       count_flit;
  wire       crc_ok_now;
  wire       slip;

  assign last_flit  = (flit_reg == LAST_FLIT);
  assign count_flit = flit_valid && !skip_reg;
  assign window_end = count_flit && last_flit;
  assign slip       = hunt && !locked_reg && window_end && !crc_ok_now && bad_reg;

  always @(posedge clk) begin
    if (!rst_n || !hunt) begin
      skip_reg <= 1'b0;
      bad_reg  <= 1'b0;
    end else begin
      if (flit_valid) begin
        skip_reg <= slip;
      end
      if (window_end) begin
        bad_reg <= !crc_ok_now && !bad_reg && !locked_reg;
      end
    end
  end

  // Frame boundary known. A gap with the PHY up restarts the count on the
  // far end's flit 0, because its transmitter never sends part of a frame
  // after a gap. A PHY that drops can still hand over the rest of a frame in
  // flight when it comes back, so a PHY down forgets the boundary. Bad frames
  // do not: a known boundary is never left by a slip.
  always @(posedge clk) begin
    if (!rst_n || !s_phy_up) begin
      locked_reg <= 1'b0;
    end else if (!hunt || !s_phy_valid || (window_end && crc_ok_now)) begin
      locked_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !flit_valid) begin
      flit_reg <= 2'd0;
      cell_reg <= 1'b0;
    end else if (skip_reg) begin
      flit_reg <= 2'd0;
      cell_reg <= 1'b0;
    end else begin
      flit_reg <= flit_reg + 2'd1;
      if (flit_reg == 2'd0) begin
        cell_reg <= (s_phy_side[`LPPS_LF_TYPE] == `LPPS_LINK_CELL);
      end else if (last_flit) begin
        cell_reg <= 1'b0;
      end
    end
  end

  // CRC over each flit, the CRC field read as zero
  reg  [ CRC_W-1:0] crc_reg;
  wire [ CRC_W-1:0] crc_state;
  wire [SIDE_W-1:0] crc_side;
  wire [ CRC_W-1:0] crc_next;

  assign crc_state = (flit_reg == 2'd0) ? {CRC_W{1'b1}} : crc_reg;
  assign crc_side  = last_flit ? {{CRC_W{1'b0}}, s_phy_side[SIDE_W-CRC_W-1:0]} : s_phy_side;

  lpps_crc32c #(
      .DATA_W(FLIT_W)
  ) u_crc (
      .crc_in (crc_state),
      .data   ({crc_side, s_phy_data}),
      .crc_out(crc_next)
  );

  always @(posedge clk) begin
    crc_reg <= crc_next;
  end

  // Flits 0 to 2
  reg [3*BEAT_W-1:0] data_reg;
  reg [3*SIDE_W-1:0] side_reg;

  always @(posedge clk) begin
    if (count_flit && !last_flit) begin
      data_reg[flit_reg*BEAT_W+:BEAT_W] <= s_phy_data;
      side_reg[flit_reg*SIDE_W+:SIDE_W] <= s_phy_side;
    end
  end

  assign crc_ok_now  = (~crc_next == s_phy_side[SIDE_W-1:SIDE_W-CRC_W]);
  assign frame_end   = window_end && (locked_reg || crc_ok_now);
  assign frame_cut   = !flit_valid && (flit_reg != 2'd0);
  assign crc_ok      = crc_ok_now;
  assign frame_data  = {s_phy_data, data_reg};
  assign frame_side  = {s_phy_side[SIDE_W-CRC_W-1:0], side_reg};
  assign cell_coming = cell_reg;

endmodule
