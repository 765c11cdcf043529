// Miter of the plane die register block against a mutated copy, both driven alike
`include "lpps_defs.vh"

module lpps_plane_csr_miter (
    input logic        clk,
    input logic        reset,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,
    input logic [ 0:0] lane_up,
    input logic [ 0:0] tx_phy_up,
    input logic [ 0:0] lane_down,
    input logic [ 0:0] tx_limit,
    input logic [ 0:0] crc_err,
    input logic [ 0:0] nak_sent,
    input logic [ 0:0] replay,
    input logic        plane_empty,
    input logic        flushing,
    input logic [ 0:0] xp_corr,
    input logic [ 0:0] xp_uncorr,
    input logic [ 0:0] xp_fatal,
    input logic [ 0:0] replay_corr,
    input logic [ 0:0] replay_uncorr,
    input logic [ 0:0] replay_fatal
);

  localparam int NUM_PORTS = 1;

  logic        started = 1'b0;
  logic        rst_n;
  logic [31:0] prdata         [2];
  logic [ 1:0] pready;
  logic [ 1:0] pslverr;
  logic [ 1:0] irq;

  // Both copies are reset in the first cycle, and any later reset is free
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && !reset;

  lpps_plane_csr #(
      .NUM_PORTS(NUM_PORTS)
  ) u_design (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_presetn      (rst_n),
      .s_apb_psel         (psel),
      .s_apb_penable      (penable),
      .s_apb_pwrite       (pwrite),
      .s_apb_paddr        (paddr),
      .s_apb_pwdata       (pwdata),
      .s_apb_pstrb        (pstrb),
      .s_apb_pprot        (pprot),
      .s_apb_prdata       (prdata[0]),
      .s_apb_pready       (pready[0]),
      .s_apb_pslverr      (pslverr[0]),
      .s_lane_up          (lane_up),
      .s_tx_phy_up        (tx_phy_up),
      .s_lane_down        (lane_down),
      .s_tx_limit         (tx_limit),
      .s_crc_err          (crc_err),
      .s_nak_sent         (nak_sent),
      .s_replay           (replay),
      .s_plane_empty      (plane_empty),
      .s_flushing         (flushing),
      .s_xp_ecc_corr      (xp_corr),
      .s_xp_ecc_uncorr    (xp_uncorr),
      .s_xp_ecc_fatal     (xp_fatal),
      .s_replay_ecc_corr  (replay_corr),
      .s_replay_ecc_uncorr(replay_uncorr),
      .s_replay_ecc_fatal (replay_fatal),
      .irq                (irq[0])
  );

  lpps_plane_csr_mutant #(
      .NUM_PORTS(NUM_PORTS)
  ) u_mutant (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_presetn      (rst_n),
      .s_apb_psel         (psel),
      .s_apb_penable      (penable),
      .s_apb_pwrite       (pwrite),
      .s_apb_paddr        (paddr),
      .s_apb_pwdata       (pwdata),
      .s_apb_pstrb        (pstrb),
      .s_apb_pprot        (pprot),
      .s_apb_prdata       (prdata[1]),
      .s_apb_pready       (pready[1]),
      .s_apb_pslverr      (pslverr[1]),
      .s_lane_up          (lane_up),
      .s_tx_phy_up        (tx_phy_up),
      .s_lane_down        (lane_down),
      .s_tx_limit         (tx_limit),
      .s_crc_err          (crc_err),
      .s_nak_sent         (nak_sent),
      .s_replay           (replay),
      .s_plane_empty      (plane_empty),
      .s_flushing         (flushing),
      .s_xp_ecc_corr      (xp_corr),
      .s_xp_ecc_uncorr    (xp_uncorr),
      .s_xp_ecc_fatal     (xp_fatal),
      .s_replay_ecc_corr  (replay_corr),
      .s_replay_ecc_uncorr(replay_uncorr),
      .s_replay_ecc_fatal (replay_fatal),
      .irq                (irq[1])
  );

  always_comb begin
    if (started) begin
      assert (pready[0] == pready[1]);
      assert (pslverr[0] == pslverr[1]);
      assert (prdata[0] == prdata[1]);
      assert (irq[0] == irq[1]);
    end
  end

endmodule
