// Link transmitter frame serializer
//
// The live fields are registered in the cycle a frame starts, and the four
// flits follow in the next four cycles as the replay buffer delivers the
// beats. Each flit is folded into the running CRC-32C on its way into the
// output register, and flit 3 takes the CRC with the CRC field read as zero.
// A double-bit error found in body beats 1 to 3, or in the header, comes too
// late for the header's error flag, so we invert the CRC instead: the far end
// discards the frame and asks for a replay, and the replay carries the flag.
`include "lpps_defs.vh"

module lpps_link_tx_frame (
    input wire clk,
    input wire rst_n,

    input wire                         start,
    input wire [`LPPS_LINK_TYPE_W-1:0] start_type,
    input wire                         start_seen,
    input wire                         start_cell,
    input wire [ `LPPS_LINK_SEQ_W-1:0] start_ack,
    input wire                         start_nak,
    input wire [`LPPS_LINK_TAKE_W-1:0] live_take,
    input wire                         live_empty,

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

  // Flit position
  reg       flit_valid_reg;
  reg [1:0] flit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flit_valid_reg <= 1'b0;
      flit_reg       <= 2'd0;
    end else if (start) begin
      flit_valid_reg <= 1'b1;
      flit_reg       <= 2'd0;
    end else begin
      flit_valid_reg <= flit_valid_reg && (flit_reg != LAST_FLIT);
      flit_reg       <= flit_reg + 2'd1;
    end
  end

  // Sideband: live fields at the start, header and error flag from flit 0
  reg  [     LIVE_W-1:0] side_reg;
  reg                    cell_reg;
  reg                    poison_reg;
  wire                   first_flit;
  wire [     LIVE_W-1:0] side;
  wire                   beat_failed;
  reg  [`LPPS_HDR_W-1:0] flagged_hdr;

  assign first_flit  = flit_valid_reg && (flit_reg == 2'd0);
  assign beat_failed = cell_reg && rd_double;

  always @(*) begin
    flagged_hdr = rd_hdr;
    flagged_hdr[`LPPS_HDR_ERR] = rd_hdr[`LPPS_HDR_ERR] || rd_marked || rd_double;
  end

  always @(posedge clk) begin
    if (start) begin
      cell_reg <= start_cell;
      side_reg <= {LIVE_W{1'b0}};
      side_reg[`LPPS_LF_TYPE] <= start_type;
      if (start_type == `LPPS_LINK_INIT) begin
        side_reg[`LPPS_LF_SEEN] <= start_seen;
      end else begin
        side_reg[`LPPS_LF_ACK]   <= start_ack;
        side_reg[`LPPS_LF_NAK]   <= start_nak;
        side_reg[`LPPS_LF_EMPTY] <= live_empty;
        side_reg[`LPPS_LF_TAKE]  <= live_take;
      end
    end else if (first_flit && cell_reg) begin
      side_reg[`LPPS_LF_SEQ] <= rd_seq;
      side_reg[`LPPS_LF_HDR] <= flagged_hdr;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      poison_reg <= 1'b0;
    end else if (first_flit) begin
      poison_reg <= cell_reg && rd_hdr_double;
    end else if (beat_failed) begin
      poison_reg <= 1'b1;
    end
  end

  assign side = first_flit && cell_reg ? {side_reg[LIVE_W-1:`LPPS_HDR_W+22], flagged_hdr, rd_seq,
                                          side_reg[13:0]} : side_reg;

  // Flit and CRC
  reg  [SIDE_W-1:0] flit_side;
  wire [BEAT_W-1:0] flit_data;
  reg  [ CRC_W-1:0] crc_reg;
  wire [ CRC_W-1:0] crc_state;
  wire [ CRC_W-1:0] crc_next;
  wire              poison;

  always @(*) begin
    case (flit_reg)
      2'd0: flit_side = side[0+:SIDE_W];
      2'd1: flit_side = side[SIDE_W+:SIDE_W];
      2'd2: flit_side = side[2*SIDE_W+:SIDE_W];
      default: flit_side = {{CRC_W{1'b0}}, side[3*SIDE_W+:SIDE_W-CRC_W]};
    endcase
  end

  assign flit_data = cell_reg ? rd_data : {BEAT_W{1'b0}};
  assign crc_state = (flit_reg == 2'd0) ? {CRC_W{1'b1}} : crc_reg;
  assign poison    = poison_reg || beat_failed;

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

  // Output register; a frame cut by the PHY stays cut
  reg              phy_valid_reg;
  reg [BEAT_W-1:0] phy_data_reg;
  reg [SIDE_W-1:0] phy_side_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phy_valid_reg <= 1'b0;
    end else begin
      phy_valid_reg <= flit_valid_reg && phy_up && ((flit_reg == 2'd0) || phy_valid_reg);
    end
  end

  always @(posedge clk) begin
    phy_data_reg <= flit_data;
    if (flit_reg == LAST_FLIT) begin
      phy_side_reg <= {~crc_next ^ {{(CRC_W - 1) {1'b0}}, poison}, flit_side[SIDE_W-CRC_W-1:0]};
    end else begin
      phy_side_reg <= flit_side;
    end
  end

  assign m_phy_valid = phy_valid_reg;
  assign m_phy_data  = phy_data_reg;
  assign m_phy_side  = phy_side_reg;

endmodule
