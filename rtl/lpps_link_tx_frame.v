// Link transmitter frame serializer
//
// The frame sideband is registered whole at the start of a frame, and the
// four flits follow in the next four cycles, each folded into the running
// CRC-32C as it is placed in the output register. The CRC of flit 3 is
// inserted into that flit on its way into the output register, with the CRC
// field read as zero.
`include "lpps_defs.vh"

module lpps_link_tx_frame (
    input wire clk,
    input wire rst_n,

    input wire                             start,
    input wire                             start_cell,
    input wire [`LPPS_LINK_FRAME_SIDE_W-1:0] start_side,
    input wire [           `LPPS_CELL_W-1:0] frame_data,

    input  wire                        phy_up,
    output wire                        m_phy_valid,
    output wire [    `LPPS_BEAT_W-1:0] m_phy_data,
    output wire [`LPPS_LINK_SIDE_W-1:0] m_phy_side,
    output wire                        busy
);

  localparam BEAT_W = `LPPS_BEAT_W;
  localparam SIDE_W = `LPPS_LINK_SIDE_W;
  localparam FLIT_W = BEAT_W + SIDE_W;
  localparam CRC_W = 32;
  localparam LIVE_W = `LPPS_LINK_FRAME_SIDE_W - CRC_W;
  localparam [1:0] LAST_FLIT = 2'd3;

  // Sideband and flit position
  reg              flit_valid_reg;
  reg  [      1:0] flit_reg;
  reg              cell_reg;
  reg  [LIVE_W-1:0] side_reg;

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

  always @(posedge clk) begin
    if (start) begin
      cell_reg <= start_cell;
      side_reg <= start_side[LIVE_W-1:0];
    end
  end

  // Flit and CRC
  reg  [SIDE_W-1:0] flit_side;
  wire [BEAT_W-1:0] flit_data;
  reg  [ CRC_W-1:0] crc_reg;
  wire [ CRC_W-1:0] crc_state;
  wire [ CRC_W-1:0] crc_next;

  always @(*) begin
    case (flit_reg)
      2'd0: flit_side = side_reg[0+:SIDE_W];
      2'd1: flit_side = side_reg[SIDE_W+:SIDE_W];
      2'd2: flit_side = side_reg[2*SIDE_W+:SIDE_W];
      default: flit_side = {{CRC_W{1'b0}}, side_reg[3*SIDE_W+:SIDE_W-CRC_W]};
    endcase
  end

  assign flit_data = cell_reg ? frame_data[flit_reg*BEAT_W+:BEAT_W] : {BEAT_W{1'b0}};
  assign crc_state = (flit_reg == 2'd0) ? {CRC_W{1'b1}} : crc_reg;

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

  // Output register
  reg              phy_valid_reg;
  reg [BEAT_W-1:0] phy_data_reg;
  reg [SIDE_W-1:0] phy_side_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phy_valid_reg <= 1'b0;
    end else begin
      phy_valid_reg <= flit_valid_reg && phy_up;
    end
  end

  always @(posedge clk) begin
    phy_data_reg <= flit_data;
    if (flit_reg == LAST_FLIT) begin
      phy_side_reg <= {~crc_next, flit_side[SIDE_W-CRC_W-1:0]};
    end else begin
      phy_side_reg <= flit_side;
    end
  end

  assign m_phy_valid = phy_valid_reg;
  assign m_phy_data  = phy_data_reg;
  assign m_phy_side  = phy_side_reg;
  assign busy        = flit_valid_reg;

  wire unused_crc_field;

  assign unused_crc_field = ^start_side[`LPPS_LINK_FRAME_SIDE_W-1:LIVE_W];

endmodule
