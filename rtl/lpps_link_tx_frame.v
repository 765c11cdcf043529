// Link transmitter frame serializer
//
// The live fields are registered in the cycle a frame starts, and the four
// flits follow in the next four cycles as the replay buffer delivers the
// beats. Each flit is folded into the running CRC-32C on its way into the
// output register, and flit 3 takes the CRC with the CRC field read as zero.
// An error found in body beats 1 to 3 of a frame whose header went out
// without the error flag, or in the stored header, comes too late for the
// flag, so we invert the CRC instead: the far end discards the frame and asks
// for a replay, and the replay carries the flag.
`include "lpps_defs.vh"

module lpps_link_tx_frame #(
    parameter CARRY_LIVE = 1
) (
    input wire clk,
    input wire rst_n,

    input wire                         start,
    input wire [`LPPS_LINK_TYPE_W-1:0] start_type,
    input wire                         start_seen,
    input wire [ `LPPS_LINK_SEQ_W-1:0] start_ack,
    input wire                         start_nak,
    input wire [`LPPS_LINK_TAKE_W-1:0] live_take,
    input wire                         live_empty,

    input wire       flit_valid,
    input wire [1:0] flit,
    input wire       frame_cell,

    input wire [    `LPPS_BEAT_W-1:0] rd_data,
    input wire                        rd_double,
    input wire [     `LPPS_HDR_W-1:0] rd_hdr,
    input wire [`LPPS_LINK_SEQ_W-1:0] rd_seq,
    input wire                        rd_hdr_double,
    input wire                        rd_marked,

    input  wire                         phy_up,
    output wire                         m_phy_valid,
    output wire [     `LPPS_BEAT_W-1:0] m_phy_data,
    output wire [`LPPS_LINK_SIDE_W-1:0] m_phy_side
);

  localparam BEAT_W = `LPPS_BEAT_W;
  localparam SIDE_W = `LPPS_LINK_SIDE_W;
  localparam FLIT_W = BEAT_W + SIDE_W;
  localparam CRC_W = 32;
  localparam LIVE_W = `LPPS_LINK_FRAME_SIDE_W - CRC_W;
  localparam [1:0] LAST_FLIT = 2'd3;

  wire first_flit;

  assign first_flit = flit_valid && (flit == 2'd0);

  // Live fields, registered as the frame starts; an init carries only its
  // type and seen bit
  reg  [`LPPS_LINK_TYPE_W-1:0] type_reg;
  reg                          seen_reg;
  reg  [ `LPPS_LINK_SEQ_W-1:0] ack_reg;
  reg                          nak_reg;
  wire                         init;

  assign init = (start_type == `LPPS_LINK_INIT);

  always @(posedge clk) begin
    if (start) begin
      type_reg <= start_type;
      seen_reg <= init && start_seen;
      ack_reg  <= init ? {`LPPS_LINK_SEQ_W{1'b0}} : start_ack;
      nak_reg  <= !init && start_nak;
    end
  end

  wire [`LPPS_LINK_TAKE_W-1:0] take;
  wire                         empty;

  generate
    if (CARRY_LIVE != 0) begin : g_live
      reg [`LPPS_LINK_TAKE_W-1:0] take_reg;
      reg                         empty_reg;

      always @(posedge clk) begin
        if (start) begin
          take_reg  <= init ? {`LPPS_LINK_TAKE_W{1'b0}} : live_take;
          empty_reg <= !init && live_empty;
        end
      end

      assign take  = take_reg;
      assign empty = empty_reg;
    end else begin : g_no_live
      wire unused_live;

      assign unused_live = ^{live_take, live_empty};
      assign take        = {`LPPS_LINK_TAKE_W{1'b0}};
      assign empty       = 1'b0;
    end
  endgenerate

  // Frame number and header of a cell frame, from the buffer with flit 0
  reg  [`LPPS_LINK_SEQ_W-1:0] seq_reg;
  reg  [     `LPPS_HDR_W-1:0] hdr_reg;
  reg  [     `LPPS_HDR_W-1:0] flagged_hdr;
  wire [`LPPS_LINK_SEQ_W-1:0] side_seq;
  wire [     `LPPS_HDR_W-1:0] side_hdr;

  always @(*) begin
    flagged_hdr = rd_hdr;
    flagged_hdr[`LPPS_HDR_ERR] = rd_hdr[`LPPS_HDR_ERR] || rd_marked || rd_double;
  end

  always @(posedge clk) begin
    if (first_flit) begin
      seq_reg <= rd_seq;
      hdr_reg <= flagged_hdr;
    end
  end

  assign side_seq = !frame_cell ? {`LPPS_LINK_SEQ_W{1'b0}} : first_flit ? rd_seq : seq_reg;
  assign side_hdr = !frame_cell ? {`LPPS_HDR_W{1'b0}} : first_flit ? flagged_hdr : hdr_reg;

  // Errors found too late for the header's flag. A frame that already
  // carries the flag is not poisoned, so a replayed cell whose stored beat
  // stays bad is delivered rather than replayed up to the limit.
  reg  poison_reg;
  wire late_failed;

  assign late_failed = frame_cell && !first_flit && !hdr_reg[`LPPS_HDR_ERR] &&
      (rd_double || rd_marked);

  always @(posedge clk) begin
    if (!rst_n) begin
      poison_reg <= 1'b0;
    end else if (first_flit) begin
      poison_reg <= frame_cell && rd_hdr_double;
    end else if (late_failed) begin
      poison_reg <= 1'b1;
    end
  end

  // Sideband of the frame, reserved bits 0
  wire [LIVE_W-1:0] side;

  assign side = {
    3'b000, take, side_hdr, side_seq, 1'b0, empty, nak_reg, ack_reg, seen_reg, type_reg
  };

  // Flit and CRC
  reg  [SIDE_W-1:0] flit_side;
  wire [BEAT_W-1:0] flit_data;
  reg  [ CRC_W-1:0] crc_reg;
  wire [ CRC_W-1:0] crc_state;
  wire [ CRC_W-1:0] crc_next;
  wire              poison;

  always @(*) begin
    case (flit)
      2'd0: flit_side = side[0+:SIDE_W];
      2'd1: flit_side = side[SIDE_W+:SIDE_W];
      2'd2: flit_side = side[2*SIDE_W+:SIDE_W];
      default: flit_side = {{CRC_W{1'b0}}, side[3*SIDE_W+:SIDE_W-CRC_W]};
    endcase
  end

  assign flit_data = frame_cell ? rd_data : {BEAT_W{1'b0}};
  assign crc_state = (flit == 2'd0) ? {CRC_W{1'b1}} : crc_reg;
  assign poison    = poison_reg || late_failed;

  lpps_crc32c #(
      .DATA_W(FLIT_W)
  ) u_crc (
      .crc_in (crc_state),
      .data   ({flit_side, flit_data}),
      .crc_out(crc_next)
  );

  always @(posedge clk) begin
    crc_reg <= crc_next;
  end

  // Output register. A frame leaves only if the PHY was up at its start, and
  // a frame cut by the PHY stays cut.
  reg              phy_valid_reg;
  reg [BEAT_W-1:0] phy_data_reg;
  reg [SIDE_W-1:0] phy_side_reg;

  reg              frame_phy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_phy_reg <= 1'b0;
      phy_valid_reg <= 1'b0;
    end else begin
      if (start) begin
        frame_phy_reg <= phy_up;
      end
      phy_valid_reg <= flit_valid && phy_up && ((flit == 2'd0) ? frame_phy_reg : phy_valid_reg);
    end
  end

  always @(posedge clk) begin
    phy_data_reg <= flit_data;
    if (flit == LAST_FLIT) begin
      phy_side_reg <= {~crc_next ^ {{(CRC_W - 1) {1'b0}}, poison}, flit_side[SIDE_W-CRC_W-1:0]};
    end else begin
      phy_side_reg <= flit_side;
    end
  end

  assign m_phy_valid = phy_valid_reg;
  assign m_phy_data  = phy_data_reg;
  assign m_phy_side  = phy_side_reg;

endmodule
