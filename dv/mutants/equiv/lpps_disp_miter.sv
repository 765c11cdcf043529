// Miter of the dispatcher against a mutated copy, both driven alike
`include "lpps_defs.vh"

module lpps_disp_miter (
    input logic       clk,
    input logic [2:0] cfg_plane_enable,
    input logic       req_valid,
    input logic [3:0] req_dest,
    input logic [1:0] req_class,
    input logic [7:0] req_len,
    input logic [1:0] req_tag,
    input logic       req_mcast,
    input logic [1:0] req_dests
);

  localparam int NUM_PORTS = 2;
  localparam int NUM_PLANES = 3;
  localparam int NUM_CLASSES = 4;
  localparam int LMAX = 7;

  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  logic [1:0] ready;
  logic [1:0] res_valid;
  logic [3:0] res_dest[2];
  logic [1:0] res_class[2];
  logic [1:0] res_plane[2];
  logic [11:0] res_seq[2];
  logic [1:0] res_tag[2];
  logic [NUM_PLANES-1:0] busy[2];

  lpps_disp #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_PLANES (NUM_PLANES),
      .NUM_CLASSES(NUM_CLASSES),
      .LMAX       (LMAX),
      .TAG_W      (2)
  ) u_design (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_plane_enable(cfg_plane_enable),
      .s_req_valid     (req_valid),
      .s_req_ready     (ready[0]),
      .s_req_dest      (req_dest),
      .s_req_class     (req_class),
      .s_req_len       (req_len),
      .s_req_tag       (req_tag),
      .s_req_mcast     (req_mcast),
      .s_req_dests     (req_dests),
      .m_res_valid     (res_valid[0]),
      .m_res_dest      (res_dest[0]),
      .m_res_class     (res_class[0]),
      .m_res_plane     (res_plane[0]),
      .m_res_seq       (res_seq[0]),
      .m_res_tag       (res_tag[0]),
      .m_plane_busy    (busy[0])
  );

  lpps_disp_mutant #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_PLANES (NUM_PLANES),
      .NUM_CLASSES(NUM_CLASSES),
      .LMAX       (LMAX),
      .TAG_W      (2)
  ) u_mutant (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_plane_enable(cfg_plane_enable),
      .s_req_valid     (req_valid),
      .s_req_ready     (ready[1]),
      .s_req_dest      (req_dest),
      .s_req_class     (req_class),
      .s_req_len       (req_len),
      .s_req_tag       (req_tag),
      .s_req_mcast     (req_mcast),
      .s_req_dests     (req_dests),
      .m_res_valid     (res_valid[1]),
      .m_res_dest      (res_dest[1]),
      .m_res_class     (res_class[1]),
      .m_res_plane     (res_plane[1]),
      .m_res_seq       (res_seq[1]),
      .m_res_tag       (res_tag[1]),
      .m_plane_busy    (busy[1])
  );

  // The input buffer offers a multicast copy only with a destination left,
  // because an empty group is dropped as malformed at the ingress
  always_comb begin
    if (rst_n && req_valid) begin
      assume (req_len >= 1 && 32'(req_len) <= LMAX);
      assume (32'(req_dest) < NUM_PORTS);
      if (req_mcast) assume (req_dests != 2'b00);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (ready[0] == ready[1]);
      assert (res_valid[0] == res_valid[1]);
      assert (busy[0] == busy[1]);
      if (res_valid[0]) begin
        assert (res_dest[0] == res_dest[1]);
        assert (res_class[0] == res_class[1]);
        assert (res_plane[0] == res_plane[1]);
        assert (res_seq[0] == res_seq[1]);
        assert (res_tag[0] == res_tag[1]);
      end
    end
  end

endmodule
