// Checker for lpps_ibuf
`include "lpps_defs.vh"

// Bound into every input buffer. Shadow counts are kept from the buffer's own
// strobes, so they hold whatever traffic the buffer sees.
module lpps_ibuf_chk #(
    parameter int NUM_PORTS   = 16,
    parameter int NUM_PLANES  = 4,
    parameter int NUM_CLASSES = 4,
    parameter int IBUF_CELLS  = 2048,
    parameter int IBUF_AW     = $clog2(IBUF_CELLS),
    parameter int BANK_CW     = $clog2(IBUF_CELLS / 2 + 1),
    parameter int DESC_CW     = $clog2(IBUF_CELLS + 1)
) (
    input logic                                     clk,
    input logic                                     rst_n,

    input logic                                     s_cell_valid,
    input logic                                     s_cell_ready,
    input logic                                     s_cell_first,
    input logic                                     s_cell_last,
    input logic [`LPPS_LEN_W-1:0]                   s_cell_len,
    input logic                                     m_buf_ready,
    input logic                                     m_leave_valid,
    input logic                                     m_free_valid,

    input logic                                     m_disp_valid,
    input logic                                     m_disp_ready,
    input logic [`LPPS_PORT_W-1:0]                  m_disp_dest,
    input logic [`LPPS_CLASS_W-1:0]                 m_disp_class,
    input logic [`LPPS_LEN_W-1:0]                   m_disp_len,
    input logic [IBUF_AW-1:0]                       m_disp_tag,
    input logic                                     m_disp_mcast,
    input logic [NUM_PORTS-1:0]                     m_disp_dests,
    input logic                                     s_disp_valid,
    input logic [`LPPS_PORT_W-1:0]                  s_disp_dest,
    input logic [`LPPS_CLASS_W-1:0]                 s_disp_class,
    input logic [IBUF_AW-1:0]                       s_disp_tag,

    input logic                                     m_req_valid,
    input logic [`LPPS_PORT_W-1:0]                  m_req_dest,
    input logic [`LPPS_CLASS_W-1:0]                 m_req_class,
    input logic [NUM_PORTS*NUM_CLASSES-1:0]         s_grant,

    input logic [NUM_PLANES*NUM_PORTS*NUM_CLASSES-1:0]              m_voq_ready,
    input logic [NUM_PLANES*NUM_PORTS*NUM_CLASSES*`LPPS_CNT_W-1:0]  m_voq_cells,
    input logic [NUM_PLANES-1:0]                    s_sched_valid,
    input logic [NUM_PLANES*`LPPS_PORT_W-1:0]       s_sched_dest,
    input logic [NUM_PLANES*`LPPS_CLASS_W-1:0]      s_sched_class,
    input logic [NUM_PLANES-1:0]                    s_sched_bank,

    input logic [NUM_PLANES-1:0]                    m_plane_valid,
    input logic [NUM_PLANES-1:0]                    m_plane_sop,
    input logic [NUM_PLANES-1:0]                    m_plane_busy,
    input logic [1:0]                               m_ecc_corr,
    input logic [1:0]                               m_ecc_uncorr,
    input logic                                     m_ecc_log_valid,
    input logic [`LPPS_ERR_KIND_W-1:0]              m_ecc_log_kind,

    input logic                                     store_accept,
    input logic [IBUF_AW-1:0]                       store_cell,
    input logic [IBUF_AW-1:0]                       free_cell,
    input logic                                     append_valid,
    input logic [`LPPS_PLANE_W-1:0]                 append_plane,
    input logic [`LPPS_PORT_W-1:0]                  append_dest,
    input logic [`LPPS_CLASS_W-1:0]                 append_class,
    input logic [`LPPS_LEN_W-1:0]                   append_len,
    input logic                                     read_valid,
    input logic                                     read_bank,
    input logic [IBUF_AW-1:0]                       read_cell,
    input logic                                     desc_free_valid,
    input logic [IBUF_AW-1:0]                       desc_free,
    input logic [1:0]                               bank_head_valid,
    input logic [2*BANK_CW-1:0]                     bank_free_count,
    input logic                                     desc_head_valid,
    input logic                                     desc_alloc,
    input logic [DESC_CW-1:0]                       desc_free_count,
    input logic [DESC_CW-1:0]                       offer_count,
    input logic [1:0]                               count_update,
    input logic [1:0]                               count_clear
);

  localparam int NUM_FLOWS = NUM_PORTS * NUM_CLASSES;
  localparam int NUM_VOQS = NUM_PLANES * NUM_FLOWS;
  localparam int BANK_CELLS = IBUF_CELLS / 2;
  localparam int CNT_W = `LPPS_CNT_W;
  localparam int PORT_W = `LPPS_PORT_W;
  localparam int CLASS_W = `LPPS_CLASS_W;
  localparam int BEATS = `LPPS_BEATS_PER_CELL;
  localparam int REQ_DEPTH = `LPPS_REQ_FIFO_DEPTH;

  logic [IBUF_CELLS-1:0] cell_live;
  logic [IBUF_CELLS-1:0] desc_live;
  int                    bank_stored      [2];
  int                    voq_count        [NUM_VOQS];
  logic [NUM_VOQS*CNT_W-1:0] voq_expected;
  logic [NUM_VOQS-1:0]   voq_queued;
  int                    outstanding      [NUM_FLOWS];
  logic [NUM_VOQS-1:0]   ready_before;
  int                    plane_beat       [NUM_PLANES];
  int                    plane_gap        [NUM_PLANES];
  logic [NUM_PLANES-1:0] plane_idle;
  logic [NUM_PLANES-1:0] plane_spaced;
  logic [1:0]            offer_valid;
  logic [IBUF_AW-1:0]    offer_tag        [2];
  logic [PORT_W-1:0]     offer_dest       [2];
  logic [CLASS_W-1:0]    offer_class      [2];
  int                    since_reset;
  int                    packet_cells;

  function automatic int sched_voq(int plane);
    return (plane * NUM_PORTS + int'(s_sched_dest[plane*PORT_W+:PORT_W])) * NUM_CLASSES +
        int'(s_sched_class[plane*CLASS_W+:CLASS_W]);
  endfunction

  function automatic int append_voq();
    return (int'(append_plane) * NUM_PORTS + int'(append_dest)) * NUM_CLASSES + int'(append_class);
  endfunction

  // Net change of one VOQ over every event of this cycle. A VOQ with two
  // events gets the same update twice, which is harmless.
  function automatic int voq_delta(int voq);
    int delta = 0;
    if (append_valid && append_voq() == voq) delta += int'(append_len);
    for (int p = 0; p < NUM_PLANES; p++) begin
      if (s_sched_valid[p] && sched_voq(p) == voq) delta--;
    end
    return delta;
  endfunction

  function automatic int flow_delta(int flow);
    int delta = 0;
    if (s_grant[flow]) delta--;
    if (m_req_valid && int'(m_req_dest) * NUM_CLASSES + int'(m_req_class) == flow) delta++;
    return delta;
  endfunction

  // A count outside the width of m_voq_cells could never match it
  task automatic update_voq(int voq);
    int count = voq_count[voq] + voq_delta(voq);
    a_voq_count_range :
    assert (count >= 0 && count < (1 << CNT_W))
    else $error("lpps_ibuf: VOQ %0d would hold %0d cells", voq, count);
    voq_count[voq] <= count;
    voq_expected[voq*CNT_W+:CNT_W] <= CNT_W'(count);
    voq_queued[voq] <= count != 0;
  endtask

  task automatic update_flow(int flow);
    int count = outstanding[flow] + flow_delta(flow);
    a_outstanding :
    assert (count >= 0 && count <= REQ_DEPTH)
    else $error("lpps_ibuf: flow %0d has %0d requests outstanding", flow, count);
    outstanding[flow] <= count;
  endtask

  // Handshakes
  a_cell_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({s_cell_valid, s_cell_ready}))
  else $error("lpps_ibuf: cell handshake is X");

  a_disp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_disp_valid && !m_disp_ready |=> m_disp_valid &&
      $stable({m_disp_dest, m_disp_class, m_disp_len, m_disp_tag, m_disp_mcast, m_disp_dests}))
  else $error("lpps_ibuf: dispatch offer changed before it was taken");

`ifndef LPPS_NO_MCAST
  // A multicast offer names its lowest remaining destination, and the next
  // offer after a copy that was not the last has that destination removed
  a_mcast_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_disp_valid && m_disp_mcast |-> m_disp_dests != '0 &&
          m_disp_dests[m_disp_dest] && (m_disp_dests & ((NUM_PORTS'(1) << m_disp_dest) - 1'b1)) == '0)
  else $error("lpps_ibuf: multicast offer for %0d with destinations %b", m_disp_dest, m_disp_dests);

  a_mcast_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_disp_valid && m_disp_ready && m_disp_mcast && !$onehot(m_disp_dests) |=>
          m_disp_valid && m_disp_mcast && m_disp_dests == ($past(m_disp_dests) & ~(NUM_PORTS'(1) << $past(m_disp_dest))))
  else $error("lpps_ibuf: multicast fan-out did not go on with the remaining destinations");
`endif

  a_buf_ready_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) m_buf_ready |=> m_buf_ready)
  else $error("lpps_ibuf: m_buf_ready fell");

  a_buf_ready_time :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset >= 16 |-> m_buf_ready)
  else $error("lpps_ibuf: m_buf_ready still low 16 cycles after reset");

  // A buffer cell is freed only with the leave of a copy cell
  a_free_with_leave :
  assert property (@(posedge clk) disable iff (!rst_n) m_free_valid |-> m_leave_valid)
  else $error("lpps_ibuf: buffer cell freed with no cell leaving");

  // The offer queue holds at most one entry per buffer cell
  a_offer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(offer_count) <= IBUF_CELLS)
  else $error("lpps_ibuf: offer queue holds %0d packets", offer_count);

  // A read count is written by its update or by the clearing of a new cell,
  // never by both in one cycle
  a_count_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) (count_update & count_clear) == 2'b00)
  else $error("lpps_ibuf: read count update %b and clear %b collide", count_update, count_clear);

  // Drain status covers a serializer at work
  a_busy_serializer :
  assert property (@(posedge clk) disable iff (!rst_n) (m_plane_valid & ~m_plane_busy) == '0)
  else $error("lpps_ibuf: plane beats %b while busy %b", m_plane_valid, m_plane_busy);

  // Error reports: one log entry in a cycle with any report, uncorrectable first
  a_log_with_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ecc_log_valid == (|{m_ecc_corr, m_ecc_uncorr}))
  else $error("lpps_ibuf: log valid %b with reports %b/%b", m_ecc_log_valid, m_ecc_corr, m_ecc_uncorr);

  a_log_priority :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ecc_log_valid |-> m_ecc_log_kind == (m_ecc_uncorr[1] ? `LPPS_ERR_TABLE_UNCORR :
          m_ecc_uncorr[0] ? `LPPS_ERR_CELL_UNCORR : m_ecc_corr[1] ? `LPPS_ERR_TABLE_CORR :
          `LPPS_ERR_CELL_CORR))
  else $error("lpps_ibuf: log kind %0d with reports %b/%b", m_ecc_log_kind, m_ecc_corr, m_ecc_uncorr);

  // One read per cycle, and one decision per plane per slot
  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(s_sched_valid))
  else $error("lpps_ibuf: two decisions in one cycle %b", s_sched_valid);

  // Free pools
  a_bank_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_accept |-> bank_head_valid[store_cell[0]])
  else $error("lpps_ibuf: cell taken from the empty free list of bank %0d", store_cell[0]);

  a_desc_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) desc_alloc |-> desc_head_valid)
  else $error("lpps_ibuf: descriptor taken from an empty pool");

  a_desc_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(desc_free_count) <= IBUF_CELLS)
  else $error("lpps_ibuf: descriptor pool holds %0d", desc_free_count);

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank++) begin : g_bank
      a_conservation :
      assert property (@(posedge clk) disable iff (!rst_n)
          32'(bank_free_count[bank*BANK_CW+:BANK_CW]) + bank_stored[bank] == BANK_CELLS)
      else $error("lpps_ibuf: bank %0d has %0d free and %0d stored", bank,
                  bank_free_count[bank*BANK_CW+:BANK_CW], bank_stored[bank]);
    end
  endgenerate

  // The bank that steers the cell write is the bank of the cell read
  a_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> read_bank == read_cell[0])
  else $error("lpps_ibuf: read of cell %0d steered as bank %0b", read_cell, read_bank);

  // Plane ports: four beats per cell, sop on the first, one cell per slot.
  // The single-cycle checks take all planes in one assertion each.
  function automatic logic [NUM_PLANES-1:0] decided_unready();
    for (int p = 0; p < NUM_PLANES; p++) begin
      decided_unready[p] = s_sched_valid[p] && !ready_before[sched_voq(p)];
    end
  endfunction

  a_sop_starts :
  assert property (@(posedge clk) disable iff (!rst_n) (m_plane_valid & plane_idle & ~m_plane_sop) == '0)
  else $error("lpps_ibuf: planes %b beat without sop", m_plane_valid & plane_idle & ~m_plane_sop);

  a_sop_first :
  assert property (@(posedge clk) disable iff (!rst_n) (m_plane_sop & ~(m_plane_valid & plane_idle)) == '0)
  else $error("lpps_ibuf: planes %b sop inside a cell", m_plane_sop & ~(m_plane_valid & plane_idle));

  a_slot_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) (s_sched_valid & ~plane_spaced) == '0)
  else $error("lpps_ibuf: planes %b decisions under %0d cycles apart", s_sched_valid & ~plane_spaced, BEATS);

  a_decision_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_sched_valid & (s_sched_bank ^ {NUM_PLANES{read_cell[0]}})) == '0)
  else $error("lpps_ibuf: planes %b decision names bank %b, the head cell %0d is in the other",
              s_sched_valid, s_sched_bank, read_cell);

  a_decision_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_sched_valid != '0 |-> decided_unready() == '0)
  else $error("lpps_ibuf: planes %b decision for a VOQ that was not ready", decided_unready());

  genvar plane;
  generate
    for (plane = 0; plane < NUM_PLANES; plane++) begin : g_plane
      a_four_beats :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_plane_sop[plane] |=> m_plane_valid[plane] ##1 m_plane_valid[plane] ##1 m_plane_valid[plane])
      else $error("lpps_ibuf: plane %0d cell shorter than four beats", plane);
    end
  endgenerate

  // Shadow state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_live    <= '0;
      desc_live    <= '0;
      bank_stored  <= '{default: 0};
      voq_count    <= '{default: 0};
      voq_expected <= '0;
      voq_queued   <= '0;
      outstanding  <= '{default: 0};
      ready_before <= '0;
      plane_beat   <= '{default: 0};
      plane_gap    <= '{default: BEATS};
      plane_idle   <= '1;
      plane_spaced <= '1;
      offer_valid  <= '0;
      since_reset  <= 0;
      packet_cells <= 0;
    end else begin
      automatic int stored_next[2] = bank_stored;

      since_reset <= (since_reset < 16) ? since_reset + 1 : since_reset;
      ready_before <= m_voq_ready;

      // The stored length comes with the last cell
      if (s_cell_valid && s_cell_ready) begin
        a_first_cell :
        assert (s_cell_first == (packet_cells == 0))
        else $error("lpps_ibuf: first flag wrong after %0d cells", packet_cells);
        if (s_cell_last) begin
          a_packet_length :
          assert (32'(s_cell_len) == packet_cells + 1)
          else $error("lpps_ibuf: packet of %0d cells declares %0d", packet_cells + 1, s_cell_len);
          packet_cells <= 0;
        end else begin
          packet_cells <= packet_cells + 1;
        end
      end

      // Cells are allocated once and freed once
      if (m_free_valid) begin
        a_free_live :
        assert (cell_live[free_cell])
        else $error("lpps_ibuf: cell %0d freed while free", free_cell);
        cell_live[free_cell] <= 1'b0;
        stored_next[free_cell[0]]--;
      end
      if (store_accept) begin
        a_alloc_free :
        assert (!cell_live[store_cell])
        else $error("lpps_ibuf: cell %0d allocated twice", store_cell);
        cell_live[store_cell] <= 1'b1;
        stored_next[store_cell[0]]++;
      end
      bank_stored <= stored_next;

      // A descriptor is live from its dispatch until its last cell left
      if (desc_free_valid) begin
        a_desc_free_live :
        assert (desc_live[desc_free])
        else $error("lpps_ibuf: descriptor %0d freed while free", desc_free);
        desc_live[desc_free] <= 1'b0;
      end
      if (m_disp_valid && m_disp_ready) begin
        a_desc_once :
        assert (!desc_live[m_disp_tag])
        else $error("lpps_ibuf: descriptor %0d dispatched while in use", m_disp_tag);
        desc_live[m_disp_tag] <= 1'b1;
      end

      // The dispatch result is two cycles after the handshake, with the same copy
      offer_valid    <= {offer_valid[0], m_disp_valid && m_disp_ready};
      offer_tag[0]   <= m_disp_tag;
      offer_dest[0]  <= m_disp_dest;
      offer_class[0] <= m_disp_class;
      offer_tag[1]   <= offer_tag[0];
      offer_dest[1]  <= offer_dest[0];
      offer_class[1] <= offer_class[0];
      a_disp_result :
      assert (s_disp_valid == offer_valid[1] &&
              (!s_disp_valid || (s_disp_tag == offer_tag[1] && s_disp_dest == offer_dest[1] &&
                                 s_disp_class == offer_class[1])))
      else $error("lpps_ibuf: dispatch result does not match the copy dispatched two cycles before");

      // VOQ cell counts follow appends and decisions. The expected counts
      // are kept packed like m_voq_cells, so a cycle costs one compare and
      // only the VOQs with an event are touched.
      if (m_voq_cells != voq_expected) begin
        for (int voq = 0; voq < NUM_VOQS; voq++) begin
          a_voq_count :
          assert (m_voq_cells[voq*CNT_W+:CNT_W] == voq_expected[voq*CNT_W+:CNT_W])
          else $error("lpps_ibuf: VOQ %0d shows %0d cells, %0d queued", voq,
                      m_voq_cells[voq*CNT_W+:CNT_W], voq_count[voq]);
        end
      end
      if ((m_voq_ready & ~voq_queued) != '0) begin
        for (int voq = 0; voq < NUM_VOQS; voq++) begin
          a_ready_queued :
          assert (!m_voq_ready[voq] || voq_queued[voq])
          else $error("lpps_ibuf: VOQ %0d ready with no cell queued", voq);
        end
      end
      if (append_valid) begin
        update_voq(append_voq());
      end
      for (int p = 0; p < NUM_PLANES; p++) begin
        if (s_sched_valid[p]) begin
          update_voq(sched_voq(p));
        end
      end

      // Outstanding credit requests per flow
      if (s_grant != '0) begin
        for (int flow = 0; flow < NUM_FLOWS; flow += 1) begin
          if (s_grant[flow]) begin
            update_flow(flow);
          end
        end
      end
      if (m_req_valid) begin
        update_flow(int'(m_req_dest) * NUM_CLASSES + int'(m_req_class));
      end

      // Beat position and decision spacing per plane
      for (int p = 0; p < NUM_PLANES; p++) begin
        if (m_plane_valid[p]) begin
          plane_beat[p] <= (plane_beat[p] + 1) % BEATS;
          plane_idle[p] <= (plane_beat[p] + 1) % BEATS == 0;
        end
        plane_gap[p] <= s_sched_valid[p] ? 1 : ((plane_gap[p] < BEATS) ? plane_gap[p] + 1 : plane_gap[p]);
        plane_spaced[p] <= !s_sched_valid[p] && plane_gap[p] >= BEATS - 1;
      end
    end
  end

endmodule

bind lpps_ibuf lpps_ibuf_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_PLANES (NUM_PLANES),
    .NUM_CLASSES(NUM_CLASSES),
    .IBUF_CELLS (IBUF_CELLS),
    .IBUF_AW    (IBUF_AW)
) u_ibuf_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_cell_valid   (s_cell_valid),
    .s_cell_ready   (s_cell_ready),
    .s_cell_first   (s_cell_first),
    .s_cell_last    (s_cell_last),
    .s_cell_len     (s_cell_len),
    .m_buf_ready    (m_buf_ready),
    .m_leave_valid  (m_leave_valid),
    .m_free_valid   (m_free_valid),
    .m_disp_valid   (m_disp_valid),
    .m_disp_ready   (m_disp_ready),
    .m_disp_dest    (m_disp_dest),
    .m_disp_class   (m_disp_class),
    .m_disp_len     (m_disp_len),
    .m_disp_tag     (m_disp_tag),
    .m_disp_mcast   (m_disp_mcast),
    .m_disp_dests   (m_disp_dests),
    .s_disp_valid   (s_disp_valid),
    .s_disp_dest    (s_disp_dest),
    .s_disp_class   (s_disp_class),
    .s_disp_tag     (s_disp_tag),
    .m_req_valid    (m_req_valid),
    .m_req_dest     (m_req_dest),
    .m_req_class    (m_req_class),
    .s_grant        (s_grant),
    .m_voq_ready    (m_voq_ready),
    .m_voq_cells    (m_voq_cells),
    .s_sched_valid  (s_sched_valid),
    .s_sched_dest   (s_sched_dest),
    .s_sched_class  (s_sched_class),
    .s_sched_bank   (s_sched_bank),
    .m_plane_valid  (m_plane_valid),
    .m_plane_sop    (m_plane_sop),
    .m_plane_busy   (m_plane_busy),
    .m_ecc_corr     (m_ecc_corr),
    .m_ecc_uncorr   (m_ecc_uncorr),
    .m_ecc_log_valid(m_ecc_log_valid),
    .m_ecc_log_kind (m_ecc_log_kind),
    .store_accept   (store_accept),
    .store_cell     (store_cell),
    .free_cell      (free_cell),
    .append_valid   (append_valid),
    .append_plane   (append_plane),
    .append_dest    (append_dest),
    .append_class   (append_class),
    .append_len     (append_len),
    .read_valid     (read_valid),
    .read_bank      (read_bank),
    .read_cell      (read_cell),
    .desc_free_valid(desc_free_valid),
    .desc_free      (desc_free),
    .bank_head_valid({u_cell_store.g_bank[1].u_pool.head_valid, u_cell_store.g_bank[0].u_pool.head_valid}),
    .bank_free_count(u_cell_store.bank_free_count),
    .desc_head_valid(u_write.u_desc_pool.head_valid),
    .desc_alloc     (u_write.offer_load),
    .desc_free_count(u_write.u_desc_pool.free_count),
    .offer_count    (u_write.offer_count_reg + u_write.prefetch_count),
`ifdef LPPS_NO_MCAST
    .count_update   (2'b00),
    .count_clear    (2'b00)
`else
    .count_update   ({u_cell_store.g_count[1].updating, u_cell_store.g_count[0].updating}),
    .count_clear    ({u_cell_store.g_count[1].clearing, u_cell_store.g_count[0].clearing})
`endif
);
