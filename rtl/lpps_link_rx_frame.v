// Link receiver deserializer and CRC check
//
// Flits are registered at the lane input, counted from the first cycle with
// valid high and gathered into one frame. The running CRC-32C is folded in a
// flit at a time, and the check of flit 3 against the received CRC field is
// registered with the frame, so frame_done comes two cycles after the last
// flit entered. The next frame's flit 0 lands in the same cycle, so the frame
// must be used in the cycle of frame_done.
`include "lpps_defs.vh"

module lpps_link_rx_frame (
    input wire clk,
    input wire rst_n,

    input wire                         s_phy_up,
    input wire                         s_phy_valid,
    input wire [     `LPPS_BEAT_W-1:0] s_phy_data,
    input wire [`LPPS_LINK_SIDE_W-1:0] s_phy_side,

    output wire                                               frame_done,
    output wire                                               frame_good,
    output wire [                              `LPPS_CELL_W-1:0] frame_data,
    output wire [`LPPS_LINK_FRAME_SIDE_W-32-1:0] frame_side,
    output wire                                               collecting_cell
);

  localparam BEAT_W = `LPPS_BEAT_W;
  localparam SIDE_W = `LPPS_LINK_SIDE_W;
  localparam FLIT_W = BEAT_W + SIDE_W;
  localparam CRC_W = 32;
  localparam LIVE_W = `LPPS_LINK_FRAME_SIDE_W - CRC_W;
  localparam [1:0] LAST_FLIT = 2'd3;

  // Lane input register
  reg              in_valid_reg;
  reg [BEAT_W-1:0] in_data_reg;
  reg [SIDE_W-1:0] in_side_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_phy_valid && s_phy_up;
    end
  end

  always @(posedge clk) begin
    in_data_reg <= s_phy_data;
    in_side_reg <= s_phy_side;
  end

  // Flit count, restarted by a gap
  reg [1:0] flit_reg;
  reg       cell_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flit_reg <= 2'd0;
      cell_reg <= 1'b0;
    end else if (in_valid_reg) begin
      flit_reg <= flit_reg + 2'd1;
      if (flit_reg == 2'd0) begin
        cell_reg <= (in_side_reg[`LPPS_LF_TYPE] == `LPPS_LINK_CELL);
      end else if (flit_reg == LAST_FLIT) begin
        cell_reg <= 1'b0;
      end
    end else begin
      flit_reg <= 2'd0;
      cell_reg <= 1'b0;
    end
  end

  // CRC over the flit, the CRC field read as zero
  reg  [ CRC_W-1:0] crc_reg;
  wire [ CRC_W-1:0] crc_state;
  wire [SIDE_W-1:0] crc_side;
  wire [ CRC_W-1:0] crc_next;
  wire              last_flit;

  assign last_flit = (flit_reg == LAST_FLIT);
  assign crc_state = (flit_reg == 2'd0) ? {CRC_W{1'b1}} : crc_reg;
  assign crc_side  = last_flit ? {{CRC_W{1'b0}}, in_side_reg[SIDE_W-CRC_W-1:0]} : in_side_reg;

  lpps_crc32c #(
      .DATA_W(FLIT_W)
  ) u_crc (
      .crc_in (crc_state),
      .data   ({crc_side, in_data_reg}),
      .crc_out(crc_next)
  );

  always @(posedge clk) begin
    crc_reg <= crc_next;
  end

  // Frame gather
  reg              done_reg;
  reg              good_reg;
  reg [`LPPS_CELL_W-1:0] data_reg;
  reg [  LIVE_W-1:0] side_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= 1'b0;
      good_reg <= 1'b0;
    end else begin
      done_reg <= in_valid_reg && last_flit;
      good_reg <= in_valid_reg && last_flit && (~crc_next == in_side_reg[SIDE_W-1:SIDE_W-CRC_W]);
    end
  end

  always @(posedge clk) begin
    if (in_valid_reg) begin
      data_reg[flit_reg*BEAT_W+:BEAT_W] <= in_data_reg;
      if (last_flit) begin
        side_reg[3*SIDE_W+:SIDE_W-CRC_W] <= in_side_reg[SIDE_W-CRC_W-1:0];
      end else begin
        side_reg[flit_reg*SIDE_W+:SIDE_W] <= in_side_reg;
      end
    end
  end

  assign frame_done      = done_reg;
  assign frame_good      = good_reg;
  assign frame_data      = data_reg;
  assign frame_side      = side_reg;
  assign collecting_cell = cell_reg || (in_valid_reg && (flit_reg == 2'd0) &&
                           (in_side_reg[`LPPS_LF_TYPE] == `LPPS_LINK_CELL)) ||
                           (done_reg && (side_reg[`LPPS_LF_TYPE] == `LPPS_LINK_CELL));

endmodule
