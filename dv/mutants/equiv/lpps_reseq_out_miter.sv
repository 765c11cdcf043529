// Miter of the egress readout against a mutated copy, both driven alike
`include "lpps_defs.vh"

module lpps_reseq_out_miter (
    input logic                     clk,
    input logic                     pick_valid,
    input logic [              3:0] pick_head,
    input logic [  `LPPS_LEN_W-1:0] pick_len,
    input logic [ `LPPS_BCNT_W-1:0] pick_bcnt,
    input logic                     pick_err,
    input logic [ `LPPS_PORT_W-1:0] pick_src,
    input logic [`LPPS_CLASS_W-1:0] pick_class,
    input logic [`LPPS_PLANE_W-1:0] pick_plane,
    input logic [              1:0] rd_ready,
    input logic                     rd_next_bank,
    input logic                     rd_data_valid,
    input logic [ `LPPS_CELL_W-1:0] rd_data,
    input logic                     rd_data_err,
    input logic                     rd_link_err,
    input logic                     axis_tready
);

  localparam int EBUF_AW = 4;

  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  logic                         pick_ready[2];
  logic                         rd_valid  [2];
  logic                         rd_first  [2];
  logic [          EBUF_AW-1:0] rd_addr   [2];
  logic                         tvalid    [2];
  logic [     `LPPS_CELL_W-1:0] tdata     [2];
  logic [     `LPPS_KEEP_W-1:0] tkeep     [2];
  logic                         tlast     [2];
  logic [`LPPS_TUSER_OUT_W-1:0] tuser     [2];
  logic                         ret_valid [2];
  logic [    `LPPS_CLASS_W-1:0] ret_class [2];
  logic [    `LPPS_PLANE_W-1:0] ret_plane [2];

  lpps_reseq_out #(
      .EBUF_AW(EBUF_AW)
  ) u_design (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_pick_valid   (pick_valid),
      .s_pick_ready   (pick_ready[0]),
      .s_pick_head    (pick_head),
      .s_pick_len     (pick_len),
      .s_pick_bcnt    (pick_bcnt),
      .s_pick_err     (pick_err),
      .s_pick_src     (pick_src),
      .s_pick_class   (pick_class),
      .s_pick_plane   (pick_plane),
      .m_rd_valid     (rd_valid[0]),
      .m_rd_ready     (rd_ready),
      .m_rd_first     (rd_first[0]),
      .m_rd_addr      (rd_addr[0]),
      .s_rd_next_bank (rd_next_bank),
      .s_rd_data_valid(rd_data_valid),
      .s_rd_data      (rd_data),
      .s_rd_data_err  (rd_data_err),
      .s_rd_link_err  (rd_link_err),
      .m_axis_tvalid  (tvalid[0]),
      .m_axis_tready  (axis_tready),
      .m_axis_tdata   (tdata[0]),
      .m_axis_tkeep   (tkeep[0]),
      .m_axis_tlast   (tlast[0]),
      .m_axis_tuser   (tuser[0]),
      .m_ret_valid    (ret_valid[0]),
      .m_ret_class    (ret_class[0]),
      .m_ret_plane    (ret_plane[0])
  );

  lpps_reseq_out_mutant #(
      .EBUF_AW(EBUF_AW)
  ) u_mutant (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_pick_valid   (pick_valid),
      .s_pick_ready   (pick_ready[1]),
      .s_pick_head    (pick_head),
      .s_pick_len     (pick_len),
      .s_pick_bcnt    (pick_bcnt),
      .s_pick_err     (pick_err),
      .s_pick_src     (pick_src),
      .s_pick_class   (pick_class),
      .s_pick_plane   (pick_plane),
      .m_rd_valid     (rd_valid[1]),
      .m_rd_ready     (rd_ready),
      .m_rd_first     (rd_first[1]),
      .m_rd_addr      (rd_addr[1]),
      .s_rd_next_bank (rd_next_bank),
      .s_rd_data_valid(rd_data_valid),
      .s_rd_data      (rd_data),
      .s_rd_data_err  (rd_data_err),
      .s_rd_link_err  (rd_link_err),
      .m_axis_tvalid  (tvalid[1]),
      .m_axis_tready  (axis_tready),
      .m_axis_tdata   (tdata[1]),
      .m_axis_tkeep   (tkeep[1]),
      .m_axis_tlast   (tlast[1]),
      .m_axis_tuser   (tuser[1]),
      .m_ret_valid    (ret_valid[1]),
      .m_ret_class    (ret_class[1]),
      .m_ret_plane    (ret_plane[1])
  );

  // The output buffer answers a read taken in cycle t with its link flag in
  // t + 2 and its cell in t + 3, and a picked packet has 1 to LMAX cells
  logic       read_bank;
  logic       read_take;
  logic [2:0] take_pipe;

  assign read_bank = rd_first[0] ? rd_addr[0][EBUF_AW-1] : rd_next_bank;
  assign read_take = rd_valid[0] && rd_ready[read_bank];

  always_ff @(posedge clk) begin
    if (!rst_n) take_pipe <= '0;
    else take_pipe <= {take_pipe[1:0], read_take};
  end

  always_comb begin
    if (rst_n) begin
      assume (rd_data_valid == take_pipe[2]);
      assume (!rd_link_err || take_pipe[1]);
      if (pick_valid) assume (pick_len >= 1 && 32'(pick_len) <= `LPPS_LMAX);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (pick_ready[0] == pick_ready[1]);
      assert (rd_valid[0] == rd_valid[1]);
      assert (tvalid[0] == tvalid[1]);
      assert (ret_valid[0] == ret_valid[1]);
      if (rd_valid[0]) begin
        assert (rd_first[0] == rd_first[1]);
        assert (rd_addr[0] == rd_addr[1]);
      end
      if (tvalid[0]) begin
        assert (tdata[0] == tdata[1]);
        assert (tkeep[0] == tkeep[1]);
        assert (tlast[0] == tlast[1]);
        assert (tuser[0] == tuser[1]);
      end
      if (ret_valid[0]) begin
        assert (ret_class[0] == ret_class[1]);
        assert (ret_plane[0] == ret_plane[1]);
      end
    end
  end

endmodule
