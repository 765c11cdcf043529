// Checker for lpps_ing
`include "lpps_defs.vh"

module lpps_ing_chk #(
    parameter int NUM_PORTS   = 16,
    parameter int NUM_CLASSES = 4,
    parameter int IBUF_CELLS  = 2048,
    parameter int LMAX        = 144,
    parameter int CNT_W       = 12
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             s_axis_tvalid,
    input logic                             s_axis_tready,
    input logic [                    511:0] s_axis_tdata,
    input logic [                     63:0] s_axis_tkeep,
    input logic                             s_axis_tlast,
    input logic [                     23:0] s_axis_tuser,
    input logic [          NUM_CLASSES-1:0] s_pause,
    input logic                             m_cell_valid,
    input logic                             m_cell_ready,
    input logic [                    511:0] m_cell_data,
    input logic                             m_cell_first,
    input logic                             m_cell_last,
    input logic [         `LPPS_PORT_W-1:0] m_cell_dest,
    input logic [                      1:0] m_cell_class,
    input logic [                      7:0] m_cell_len,
    input logic [                      5:0] m_cell_bcnt,
    input logic                             m_cell_err,
    input logic                             m_cell_mcast,
    input logic [            NUM_PORTS-1:0] m_cell_dests,
    input logic                             s_buf_ready,
    input logic                             s_leave_valid,
    input logic [         `LPPS_PORT_W-1:0] s_leave_dest,
    input logic [                      1:0] s_leave_class,
    input logic                             s_free_valid,
    input logic                             m_drop_valid,
    input logic [                      1:0] m_drop_class,
    input logic                             m_malformed_valid,
    input logic                             m_lenerr_valid,
    // Inside the unit
    input logic                             cell_push,
    input logic                             cell_fifo_ready,
    input logic [          NUM_CLASSES-1:0] lossless,
    input logic [                CNT_W-1:0] free_count,
    input logic [                CNT_W-1:0] queue_count      [NUM_PORTS*NUM_CLASSES],
    input logic                             admit_multicast,
    input logic [                CNT_W-1:0] desc_room,
    input logic [                CNT_W-1:0] slack            [NUM_PORTS*NUM_CLASSES],
    input logic [NUM_PORTS*NUM_CLASSES-1:0] slack_empty
);

  localparam int NUM_QUEUES = NUM_PORTS * NUM_CLASSES;

  logic cell_take;
  logic buf_ready_seen;
  logic [NUM_CLASSES-1:0] lossless_before;
  logic cell_open;
  logic multicast_seen;
  int cell_count;
  int occupied;

  assign cell_take = m_cell_valid && m_cell_ready;

  always_comb begin
    occupied = 0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) occupied += int'(queue_count[queue]);
  end

  // Ingress handshake
  a_tready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("lpps_ing: s_axis_tready high during reset");

  a_tready_after_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready |-> buf_ready_seen)
  else $error("lpps_ing: s_axis_tready high before the input buffer was ready");

  a_tvalid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_axis_tvalid))
  else $error("lpps_ing: s_axis_tvalid is X");

  // Stalled beats are copied only in a stall and compared against the bus,
  // because a $stable on these 600-bit words keeps a copy of them every cycle
  localparam int AXIS_BEAT_W = $bits({s_axis_tdata, s_axis_tkeep, s_axis_tlast, s_axis_tuser});
  localparam int CELL_BEAT_W = $bits(
      {
        m_cell_data,
        m_cell_first,
        m_cell_last,
        m_cell_dest,
        m_cell_class,
        m_cell_len,
        m_cell_bcnt,
        m_cell_err
      }
  );

  logic [AXIS_BEAT_W-1:0] axis_beat_held;
  logic [CELL_BEAT_W-1:0] cell_beat_held;
  logic                   axis_beat_kept;
  logic                   cell_beat_kept;

  always_ff @(posedge clk) begin
    if (s_axis_tvalid && !s_axis_tready) begin
      axis_beat_held <= {s_axis_tdata, s_axis_tkeep, s_axis_tlast, s_axis_tuser};
    end
    if (m_cell_valid && !m_cell_ready) begin
      cell_beat_held <= {
        m_cell_data,
        m_cell_first,
        m_cell_last,
        m_cell_dest,
        m_cell_class,
        m_cell_len,
        m_cell_bcnt,
        m_cell_err
      };
    end
  end

  assign axis_beat_kept = {s_axis_tdata, s_axis_tkeep, s_axis_tlast, s_axis_tuser} === axis_beat_held;
  assign cell_beat_kept = {
    m_cell_data,
    m_cell_first,
    m_cell_last,
    m_cell_dest,
    m_cell_class,
    m_cell_len,
    m_cell_bcnt,
    m_cell_err
  } === cell_beat_held;

  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && axis_beat_kept)
  else $error("lpps_ing: sender changed a beat that was not accepted");

  a_pause_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> s_pause == '0)
  else $error("lpps_ing: s_pause high during reset");

  a_pause_lossless_only :
  assert property (@(posedge clk) disable iff (!rst_n) (s_pause & ~lossless_before) == '0)
  else $error("lpps_ing: pause %b on a lossy class (lossless %b)", s_pause, lossless_before);

  // Cell stream
  a_cell_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) cell_push |-> cell_fifo_ready)
  else $error("lpps_ing: cell pushed into a full FIFO");

  a_cell_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cell_valid && !m_cell_ready |=> m_cell_valid && cell_beat_kept)
  else $error("lpps_ing: a cell changed while it waited for the input buffer");

  a_cell_dest_range :
  assert property (@(posedge clk) disable iff (!rst_n) cell_take |-> 32'(m_cell_dest) < NUM_PORTS)
  else $error("lpps_ing: cell for destination %0d outside the build", m_cell_dest);

  // Counters. Every buffer cell in use is counted in at least one queue, and
  // in exactly one while no multicast packet has been admitted since reset.
  a_counts_cover :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(free_count) + occupied >= IBUF_CELLS && int'(free_count) <= IBUF_CELLS)
  else $error("lpps_ing: free %0d plus queued %0d is below %0d", free_count, occupied, IBUF_CELLS);

  a_counts_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      occupied <= NUM_PORTS * (IBUF_CELLS - int'(free_count)))
  else $error("lpps_ing: %0d queued cells in %0d buffer cells", occupied, IBUF_CELLS - free_count);

  a_counts_unicast :
  assert property (@(posedge clk) disable iff (!rst_n)
      !multicast_seen |-> int'(free_count) + occupied == IBUF_CELLS)
  else $error("lpps_ing: free %0d plus queued %0d is not %0d", free_count, occupied, IBUF_CELLS);

  a_leave_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_leave_valid |-> queue_count[int'(s_leave_dest)*NUM_CLASSES+int'(s_leave_class)] != 0)
  else
    $error("lpps_ing: cell left queue (%0d, %0d), which holds none", s_leave_dest, s_leave_class);

  // A buffer cell is freed with the leave of its last copy
  a_free_with_leave :
  assert property (@(posedge clk) disable iff (!rst_n) s_free_valid |-> s_leave_valid)
  else $error("lpps_ing: buffer cell freed with no cell leaving");

  a_leave_free_unicast :
  assert property (@(posedge clk) disable iff (!rst_n)
      !multicast_seen |-> s_leave_valid == s_free_valid)
  else
    $error("lpps_ing: leave %b and free %b apart with unicast only", s_leave_valid, s_free_valid);

  // Descriptor room: the copies counted stay within the pool and within the
  // queued cells, and no queue's slack is above its cells
  a_desc_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(desc_room) <= IBUF_CELLS && IBUF_CELLS - int'(desc_room) <= occupied)
  else $error("lpps_ing: descriptor room %0d with %0d queued cells", desc_room, occupied);

  generate
    for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
      a_slack_within_cells :
      assert property (@(posedge clk) disable iff (!rst_n) slack[queue] <= queue_count[queue])
      else
        $error(
            "lpps_ing: queue %0d has slack %0d over %0d cells",
            queue,
            slack[queue],
            queue_count[queue]
        );

      a_slack_empty :
      assert property (@(posedge clk) disable iff (!rst_n) slack_empty[queue] == (slack[queue] == '0))
      else
        $error(
            "lpps_ing: queue %0d empty flag %b with slack %0d",
            queue,
            slack_empty[queue],
            slack[queue]
        );
    end
  endgenerate

  // Destinations on the last cell
  a_dests_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_take && m_cell_last && !m_cell_mcast |-> m_cell_dests == '0 ||
          m_cell_dests == (NUM_PORTS'(1) << m_cell_dest))
  else $error("lpps_ing: unicast cell for %0d carries bitmap %b", m_cell_dest, m_cell_dests);

  a_mcast_dests :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_take && m_cell_last && m_cell_mcast |-> m_cell_dests != '0)
  else $error("lpps_ing: multicast cell with an empty bitmap");

  // Events
  a_events_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_drop_valid, m_malformed_valid, m_lenerr_valid}
  ))
  else $error("lpps_ing: event strobe is X");

  a_lossless_never_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_drop_valid |-> !lossless_before[m_drop_class])
  else $error("lpps_ing: lossless class %0d dropped a packet", m_drop_class);

  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({m_drop_valid, m_malformed_valid}))
  else $error("lpps_ing: drop and malformed in one cycle");

  // Packet framing of the stored cells
  always_ff @(posedge clk) begin
    lossless_before <= lossless;
    if (!rst_n) begin
      buf_ready_seen <= 1'b0;
      cell_open      <= 1'b0;
      cell_count     <= 0;
      multicast_seen <= 1'b0;
    end else begin
      if (s_buf_ready) buf_ready_seen <= 1'b1;
      if (admit_multicast) multicast_seen <= 1'b1;
      if (cell_take) begin
        a_first_opens :
        assert (m_cell_first == !cell_open)
        else $error("lpps_ing: first-cell flag %b inside a packet %b", m_cell_first, cell_open);
        cell_count <= m_cell_first ? 1 : cell_count + 1;
        cell_open  <= !m_cell_last;
        if (m_cell_last) begin
          a_len_matches :
          assert (int'(m_cell_len) == (m_cell_first ? 1 : cell_count + 1) &&
                  int'(m_cell_len) <= LMAX)
          else
            $error(
                "lpps_ing: last cell says %0d cells, %0d were sent",
                m_cell_len,
                m_cell_first ? 1 : cell_count + 1
            );
        end
      end
    end
  end

endmodule

bind lpps_ing lpps_ing_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_CLASSES(NUM_CLASSES),
    .IBUF_CELLS (IBUF_CELLS),
    .LMAX       (LMAX),
    .CNT_W      (CNT_W)
) u_ing_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_tvalid    (s_axis_tvalid),
    .s_axis_tready    (s_axis_tready),
    .s_axis_tdata     (s_axis_tdata),
    .s_axis_tkeep     (s_axis_tkeep),
    .s_axis_tlast     (s_axis_tlast),
    .s_axis_tuser     (s_axis_tuser),
    .s_pause          (s_pause),
    .m_cell_valid     (m_cell_valid),
    .m_cell_ready     (m_cell_ready),
    .m_cell_data      (m_cell_data),
    .m_cell_first     (m_cell_first),
    .m_cell_last      (m_cell_last),
    .m_cell_dest      (m_cell_dest),
    .m_cell_class     (m_cell_class),
    .m_cell_len       (m_cell_len),
    .m_cell_bcnt      (m_cell_bcnt),
    .m_cell_err       (m_cell_err),
    .m_cell_mcast     (m_cell_mcast),
    .m_cell_dests     (m_cell_dests),
    .s_buf_ready      (s_buf_ready),
    .s_leave_valid    (s_leave_valid),
    .s_leave_dest     (s_leave_dest),
    .s_leave_class    (s_leave_class),
    .s_free_valid     (s_free_valid),
    .m_drop_valid     (m_drop_valid),
    .m_drop_class     (m_drop_class),
    .m_malformed_valid(m_malformed_valid),
    .m_lenerr_valid   (m_lenerr_valid),
    .cell_push        (stored),
    .cell_fifo_ready  (u_cell_fifo.s_ready),
    .lossless         (lossless_reg),
    .free_count       (u_admit.free_reg),
    .queue_count      (u_admit.queue_reg),
`ifdef LPPS_NO_MCAST
    .admit_multicast  (1'b0),
    .desc_room        (CNT_W'(IBUF_CELLS)),
    .slack            ('{default: '0}),
    .slack_empty      ('1)
`else
    .admit_multicast  (admit_event && hdr_mcast),
    .desc_room        (u_admit.desc_room_reg),
    .slack            (u_admit.slack_reg),
    .slack_empty      (u_admit.empty_reg)
`endif
);
