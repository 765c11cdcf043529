// Miters of the link frame serializer against a mutated copy, both driven alike, with and without live fields
`include "lpps_defs.vh"

module lpps_link_tx_frame_miter (
    input logic                         clk,
    input logic                         later_rst_n,
    input logic                         start,
    input logic [`LPPS_LINK_TYPE_W-1:0] start_type,
    input logic                         start_seen,
    input logic [ `LPPS_LINK_SEQ_W-1:0] start_ack,
    input logic                         start_nak,
    input logic [`LPPS_LINK_TAKE_W-1:0] live_take,
    input logic                         live_empty,
    input logic                         start_cell,
    input logic [     `LPPS_BEAT_W-1:0] rd_data,
    input logic                         rd_double,
    input logic [      `LPPS_HDR_W-1:0] rd_hdr,
    input logic [ `LPPS_LINK_SEQ_W-1:0] rd_seq,
    input logic                         rd_hdr_double,
    input logic                         rd_marked,
    input logic                         phy_up
);

  // The port die builds the serializer without live fields, the plane die
  // with them
  lpps_link_tx_frame_pair #(
      .CARRY_LIVE(1)
  ) u_live (
      .clk          (clk),
      .later_rst_n  (later_rst_n),
      .start        (start),
      .start_type   (start_type),
      .start_seen   (start_seen),
      .start_ack    (start_ack),
      .start_nak    (start_nak),
      .live_take    (live_take),
      .live_empty   (live_empty),
      .start_cell   (start_cell),
      .rd_data      (rd_data),
      .rd_double    (rd_double),
      .rd_hdr       (rd_hdr),
      .rd_seq       (rd_seq),
      .rd_hdr_double(rd_hdr_double),
      .rd_marked    (rd_marked),
      .phy_up       (phy_up)
  );

  lpps_link_tx_frame_pair #(
      .CARRY_LIVE(0)
  ) u_no_live (
      .clk          (clk),
      .later_rst_n  (later_rst_n),
      .start        (start),
      .start_type   (start_type),
      .start_seen   (start_seen),
      .start_ack    (start_ack),
      .start_nak    (start_nak),
      .live_take    (live_take),
      .live_empty   (live_empty),
      .start_cell   (start_cell),
      .rd_data      (rd_data),
      .rd_double    (rd_double),
      .rd_hdr       (rd_hdr),
      .rd_seq       (rd_seq),
      .rd_hdr_double(rd_hdr_double),
      .rd_marked    (rd_marked),
      .phy_up       (phy_up)
  );

endmodule

module lpps_link_tx_frame_pair #(
    parameter CARRY_LIVE = 1
) (
    input logic                         clk,
    input logic                         later_rst_n,
    input logic                         start,
    input logic [`LPPS_LINK_TYPE_W-1:0] start_type,
    input logic                         start_seen,
    input logic [ `LPPS_LINK_SEQ_W-1:0] start_ack,
    input logic                         start_nak,
    input logic [`LPPS_LINK_TAKE_W-1:0] live_take,
    input logic                         live_empty,
    input logic                         start_cell,
    input logic [     `LPPS_BEAT_W-1:0] rd_data,
    input logic                         rd_double,
    input logic [      `LPPS_HDR_W-1:0] rd_hdr,
    input logic [ `LPPS_LINK_SEQ_W-1:0] rd_seq,
    input logic                         rd_hdr_double,
    input logic                         rd_marked,
    input logic                         phy_up
);

  // Reset in the first cycle and in any later one
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && later_rst_n;

  // Frame phase as the transmitter drives it: the flit count runs freely
  // from any value, a frame starts only with flit 3 (beat 0), and the valid
  // and cell flags are registered at the start
  logic [1:0] flit;
  logic       flit_valid;
  logic       frame_cell;

  always_ff @(posedge clk) begin
    flit <= flit + 2'd1;
    if (!rst_n) begin
      flit_valid <= 1'b0;
      frame_cell <= 1'b0;
    end else if (start) begin
      flit_valid <= 1'b1;
      frame_cell <= start_cell;
    end
  end

  logic                         phy_valid[2];
  logic [     `LPPS_BEAT_W-1:0] phy_data [2];
  logic [`LPPS_LINK_SIDE_W-1:0] phy_side [2];

  lpps_link_tx_frame #(
      .CARRY_LIVE(CARRY_LIVE)
  ) u_design (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .start_type   (start_type),
      .start_seen   (start_seen),
      .start_ack    (start_ack),
      .start_nak    (start_nak),
      .live_take    (live_take),
      .live_empty   (live_empty),
      .flit_valid   (flit_valid),
      .flit         (flit),
      .frame_cell   (frame_cell),
      .rd_data      (rd_data),
      .rd_double    (rd_double),
      .rd_hdr       (rd_hdr),
      .rd_seq       (rd_seq),
      .rd_hdr_double(rd_hdr_double),
      .rd_marked    (rd_marked),
      .phy_up       (phy_up),
      .m_phy_valid  (phy_valid[0]),
      .m_phy_data   (phy_data[0]),
      .m_phy_side   (phy_side[0])
  );

  lpps_link_tx_frame_mutant #(
      .CARRY_LIVE(CARRY_LIVE)
  ) u_mutant (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .start_type   (start_type),
      .start_seen   (start_seen),
      .start_ack    (start_ack),
      .start_nak    (start_nak),
      .live_take    (live_take),
      .live_empty   (live_empty),
      .flit_valid   (flit_valid),
      .flit         (flit),
      .frame_cell   (frame_cell),
      .rd_data      (rd_data),
      .rd_double    (rd_double),
      .rd_hdr       (rd_hdr),
      .rd_seq       (rd_seq),
      .rd_hdr_double(rd_hdr_double),
      .rd_marked    (rd_marked),
      .phy_up       (phy_up),
      .m_phy_valid  (phy_valid[1]),
      .m_phy_data   (phy_data[1]),
      .m_phy_side   (phy_side[1])
  );

  always_comb begin
    if (rst_n) assume (!start || flit == 2'd3);
  end

  // Equal inputs give equal outputs of the CRC leaf, which neither copy
  // changes. Stated as a lemma, so that the solver need not show it again
  // through two XOR trees of 200 inputs at every step.
  always_comb begin
    if (u_design.u_crc.crc_in == u_mutant.u_crc.crc_in
        && u_design.u_crc.data == u_mutant.u_crc.data) begin
      assume (u_design.u_crc.crc_out == u_mutant.u_crc.crc_out);
    end
  end

  // From flit 0 of the first frame after a reset on, both copies hold the
  // same fields and fold the same flits into their CRC. These are stated for
  // the induction.
  logic crc_loaded = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_loaded <= 1'b0;
    end else if (flit_valid && flit == 2'd0) begin
      crc_loaded <= 1'b1;
    end
  end

  always_comb begin
    if (crc_loaded) begin
      assert (u_design.crc_reg == u_mutant.crc_reg);
      assert (u_design.poison_reg == u_mutant.poison_reg);
      assert (u_design.type_reg == u_mutant.type_reg);
      assert (u_design.seen_reg == u_mutant.seen_reg);
      assert (u_design.ack_reg == u_mutant.ack_reg);
      assert (u_design.nak_reg == u_mutant.nak_reg);
      assert (u_design.seq_reg == u_mutant.seq_reg);
      assert (u_design.hdr_reg == u_mutant.hdr_reg);
      assert (u_design.frame_phy_reg == u_mutant.frame_phy_reg);
      assert (u_design.phy_valid_reg == u_mutant.phy_valid_reg);
    end
  end

  if (CARRY_LIVE != 0) begin : g_live
    always_comb begin
      if (crc_loaded) begin
        assert (u_design.g_live.take_reg == u_mutant.g_live.take_reg);
        assert (u_design.g_live.empty_reg == u_mutant.g_live.empty_reg);
      end
    end
  end

  // The far end takes the lane's data and sideband only with valid high
  always_comb begin
    if (rst_n) begin
      assert (phy_valid[0] == phy_valid[1]);
      if (phy_valid[0]) begin
        assert (phy_data[0] == phy_data[1]);
        assert (phy_side[0] == phy_side[1]);
      end
    end
  end

endmodule
