// Checker for lpps_reseq
`include "lpps_defs.vh"

module lpps_reseq_chk #(
    parameter int NUM_PORTS   = 16,
    parameter int NUM_CLASSES = 4,
    parameter int EBUF_CELLS  = 2048,
    parameter int EBUF_AW     = $clog2(EBUF_CELLS),
    parameter int NUM_FLOWS   = NUM_PORTS * NUM_CLASSES,
    parameter int OUT_DEPTH   = 5
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             s_done_valid,
    input logic [        `LPPS_PLANE_W-1:0] s_done_plane,
    input logic [         `LPPS_PORT_W-1:0] s_done_src,
    input logic [        `LPPS_CLASS_W-1:0] s_done_class,
    input logic [          `LPPS_SEQ_W-1:0] s_done_seq,
    input logic [              EBUF_AW-1:0] s_done_head,
    input logic [            NUM_FLOWS-1:0] flow_ready,
    input logic [          NUM_CLASSES-1:0] class_ready,
    input logic                             pick_valid,
    input logic [            NUM_FLOWS-1:0] pick_flow,
    input logic [         `LPPS_PORT_W-1:0] pick_src,
    input logic [        `LPPS_CLASS_W-1:0] pick_class,
    input logic [        `LPPS_PLANE_W-1:0] pick_plane,
    input logic [              EBUF_AW-1:0] pick_head,
    input logic [          NUM_CLASSES-1:0] s_xoff,
    input logic                             m_rd_valid,
    input logic                             read_take,
    input logic                             m_rd_first,
    input logic [              EBUF_AW-1:0] m_rd_addr,
    input logic                             s_rd_data_valid,
    input logic                             halted,
    input logic [$clog2(OUT_DEPTH + 1)-1:0] out_count,
    input logic                             m_axis_tvalid,
    input logic                             m_axis_tready,
    input logic [         `LPPS_CELL_W-1:0] m_axis_tdata,
    input logic [         `LPPS_KEEP_W-1:0] m_axis_tkeep,
    input logic                             m_axis_tlast,
    input logic [    `LPPS_TUSER_OUT_W-1:0] m_axis_tuser,
    input logic                             m_ret_valid,
    input logic [         `LPPS_PORT_W-1:0] s_stat_input,
    input logic [        `LPPS_CLASS_W-1:0] s_stat_class,
    input logic [    `LPPS_STAT_PKTS_W-1:0] m_stat_pkts,
    input logic [   `LPPS_STAT_BYTES_W-1:0] m_stat_bytes
);

  localparam int SEQ_MOD = 1 << `LPPS_SEQ_W;

  // AXI4-Stream master
  // A stalled beat is copied only in a stall and compared against the bus,
  // because a $stable on the 600-bit beat keeps a copy of it every cycle
  localparam int AXIS_BEAT_W = $bits({m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser});

  logic [AXIS_BEAT_W-1:0] axis_beat_held;
  logic                   axis_beat_kept;

  always_ff @(posedge clk) begin
    if (m_axis_tvalid && !m_axis_tready) begin
      axis_beat_held <= {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser};
    end
  end

  assign axis_beat_kept = {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser} === axis_beat_held;

  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && axis_beat_kept)
  else $error("lpps_reseq: beat changed or withdrawn before it was taken");

  a_axis_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
      {m_axis_tkeep, m_axis_tlast, m_axis_tuser}
  ))
  else $error("lpps_reseq: beat with unknown TKEEP, TLAST or TUSER");

  // Packets leave whole, one after the other
  logic [5:0] packet_user;
  logic       in_packet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      in_packet   <= !m_axis_tlast;
      packet_user <= m_axis_tuser[5:0];
    end
  end

  a_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && in_packet |-> m_axis_tuser[5:0] == packet_user)
  else $error("lpps_reseq: beat of another flow in_packet a packet");

  // Cell reads and the output FIFO
  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rd_valid && !read_take |=> halted || (m_rd_valid && $stable(
      {m_rd_first, m_rd_addr}
  )))
  else $error("lpps_reseq: read withdrawn or changed before it was taken");

  a_no_lost_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rd_data_valid |-> 32'(out_count) < OUT_DEPTH)
  else $error("lpps_reseq: cell returned with the output FIFO full");

  // A read taken in a reset cycle is cleared by that reset, so it returns nothing
  a_return_per_read :
  assert property (@(posedge clk) disable iff (!rst_n) m_ret_valid == ($past(
      read_take
  ) && $past(
      rst_n
  )))
  else $error("lpps_reseq: pool return does not match the cell reads");

  // Picks
  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> $onehot(pick_flow))
  else $error("lpps_reseq: pick of %b is not one flow", pick_flow);

  a_pick_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> (pick_flow & flow_ready) != '0)
  else $error("lpps_reseq: picked flow was not ready");

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class_ready
    a_class_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        class_ready[c] == |flow_ready[c*NUM_PORTS+:NUM_PORTS])
    else $error("lpps_reseq: class %0d readiness %b disagrees with its flows", c, class_ready[c]);
  end

  logic [NUM_CLASSES-1:0] xoff_before;

  always_ff @(posedge clk) xoff_before <= s_xoff;

  a_pick_xoff :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> !xoff_before[pick_class])
  else $error("lpps_reseq: class %0d picked after XOFF", pick_class);

  // Flow statistics against packets seen leaving, by flow class * NUM_PORTS + input.
  // A packet counts from the second cycle after its TLAST beat, and the
  // registered select shows the counters as they were in the cycle before.
  localparam longint PKTS_MAX = 64'hFFFF_FFFF;
  localparam longint BYTES_MAX = 64'hFFFF_FFFF_FFFF;

  longint                          pkts_seen      [NUM_FLOWS];
  longint                          bytes_seen     [NUM_FLOWS];
  int                              beats_before;
  logic                            pending_valid;
  int                              pending_flow;
  longint                          pending_bytes;
  logic   [ `LPPS_STAT_PKTS_W-1:0] pkts_expected;
  logic   [`LPPS_STAT_BYTES_W-1:0] bytes_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      foreach (pkts_seen[f]) begin
        pkts_seen[f]  <= 0;
        bytes_seen[f] <= 0;
      end
      beats_before   <= 0;
      pending_valid  <= 1'b0;
      pkts_expected  <= '0;
      bytes_expected <= '0;
    end else begin
`ifdef LPPS_NO_FLOWSTATS
      pkts_expected  <= '0;
      bytes_expected <= '0;
`else
      if (int'(s_stat_input) < NUM_PORTS) begin
        pkts_expected <=
            pkts_seen[int'(s_stat_class)*NUM_PORTS+int'(s_stat_input)][`LPPS_STAT_PKTS_W-1:0];
        bytes_expected <=
            bytes_seen[int'(s_stat_class)*NUM_PORTS+int'(s_stat_input)][`LPPS_STAT_BYTES_W-1:0];
      end else begin
        pkts_expected  <= '0;
        bytes_expected <= '0;
      end
`endif
      if (pending_valid) begin
        pkts_seen[pending_flow] <= (pkts_seen[pending_flow] < PKTS_MAX) ?
            pkts_seen[pending_flow] + 1 : PKTS_MAX;
        bytes_seen[pending_flow] <= (bytes_seen[pending_flow] + pending_bytes < BYTES_MAX) ?
            bytes_seen[pending_flow] + pending_bytes : BYTES_MAX;
      end
      pending_valid <= m_axis_tvalid && m_axis_tready && m_axis_tlast;
      pending_flow <= int'(m_axis_tuser[`LPPS_TUO_CLASS]) * NUM_PORTS +
          int'(m_axis_tuser[`LPPS_TUO_SRC]);
      pending_bytes <= 64 * beats_before + $countones(m_axis_tkeep);
      if (m_axis_tvalid && m_axis_tready) begin
        beats_before <= m_axis_tlast ? 0 : beats_before + 1;
      end
    end
  end

  a_flow_stats :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_stat_pkts == pkts_expected && m_stat_bytes == bytes_expected)
  else
    $error(
        "lpps_reseq: flow counters %0d packets %0d bytes, expected %0d and %0d",
        m_stat_pkts,
        m_stat_bytes,
        pkts_expected,
        bytes_expected
    );

  // Sequence order against the descriptors seen on the done strobe
  int seq_of  [EBUF_CELLS];
  int flow_of [EBUF_CELLS];
  int plane_of[EBUF_CELLS];
  int expected[ NUM_FLOWS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      foreach (expected[f]) expected[f] <= 0;
      foreach (flow_of[a]) flow_of[a] <= -1;
    end else begin
      if (pick_valid) begin
        automatic int flow = int'(pick_class) * NUM_PORTS + int'(pick_src);
        a_pick_flow :
        assert (pick_flow[flow] && (flow_of[pick_head] == flow))
        else $error("lpps_reseq: picked packet at %0d is not of flow %0d", pick_head, flow);
        a_pick_plane :
        assert (plane_of[pick_head] == int'(pick_plane))
        else
          $error(
              "lpps_reseq: packet at %0d came through plane %0d, picked from %0d",
              pick_head,
              plane_of[pick_head],
              pick_plane
          );
        a_pick_sequence :
        assert (seq_of[pick_head] == expected[flow])
        else
          $error(
              "lpps_reseq: flow %0d sent sequence %0d while expecting %0d",
              flow,
              seq_of[pick_head],
              expected[flow]
          );
        expected[flow]     <= (expected[flow] + 1) % SEQ_MOD;
        flow_of[pick_head] <= -1;
      end
      if (s_done_valid) begin
        seq_of[s_done_head]   <= int'(s_done_seq);
        flow_of[s_done_head]  <= int'(s_done_class) * NUM_PORTS + int'(s_done_src);
        plane_of[s_done_head] <= int'(s_done_plane);
      end
    end
  end

endmodule

bind lpps_reseq lpps_reseq_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_CLASSES(NUM_CLASSES),
    .EBUF_CELLS (EBUF_CELLS),
    .EBUF_AW    (EBUF_AW)
) u_reseq_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_done_valid   (s_done_valid),
    .s_done_plane   (s_done_plane),
    .s_done_src     (s_done_src),
    .s_done_class   (s_done_class),
    .s_done_seq     (s_done_seq),
    .s_done_head    (s_done_head),
    .flow_ready     (flow_ready),
    .class_ready    (class_ready),
    .pick_valid     (pick_valid),
    .pick_flow      (pick_flow),
    .pick_src       (pick_src),
    .pick_class     (pick_class),
    .pick_plane     (pick_plane),
    .pick_head      (pick_head),
    .s_xoff         (s_xoff),
    .m_rd_valid     (m_rd_valid),
    .read_take      (u_out.read_take),
    .m_rd_first     (m_rd_first),
    .m_rd_addr      (m_rd_addr),
    .s_rd_data_valid(s_rd_data_valid),
    .halted         (u_out.halted_reg),
    .out_count      (u_out.unused_out_count),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tdata   (m_axis_tdata),
    .m_axis_tkeep   (m_axis_tkeep),
    .m_axis_tlast   (m_axis_tlast),
    .m_axis_tuser   (m_axis_tuser),
    .m_ret_valid    (m_ret_valid),
    .s_stat_input   (s_stat_input),
    .s_stat_class   (s_stat_class),
    .m_stat_pkts    (m_stat_pkts),
    .m_stat_bytes   (m_stat_bytes)
);
