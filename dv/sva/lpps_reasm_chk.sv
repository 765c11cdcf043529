// Checker for lpps_reasm
`include "lpps_defs.vh"

module lpps_reasm_chk #(
    parameter int NUM_PLANES = 4,
    parameter int EBUF_CELLS = 2048,
    parameter int EBUF_AW    = $clog2(EBUF_CELLS),
    parameter int PORT_INDEX = 0
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [         `LPPS_PHASE_W-1:0] slot_phase,
    input logic [            NUM_PLANES-1:0] s_valid,
    input logic [            NUM_PLANES-1:0] s_sop,
    input logic [NUM_PLANES*`LPPS_HDR_W-1:0] s_hdr,
    input logic [            NUM_PLANES-1:0] gear_tail,
    input logic                              write_valid,
    input logic [         `LPPS_PLANE_W-1:0] write_plane,
    input logic                              write_bank,
    input logic [               EBUF_AW-1:0] write_addr,
    input logic [                       1:0] free_valid,
    input logic [             2*EBUF_AW-1:0] free_count,
    input logic                              s_rd_valid,
    input logic                              read_take,
    input logic                              s_rd_first,
    input logic [               EBUF_AW-1:0] read_addr,
    input logic                              m_rd_next_bank,
    input logic [               EBUF_AW-1:0] link_next,
    input logic                              m_rd_data_valid,
    input logic                              read_done,
    input logic                              link_double,
    input logic                              stopped,
    input logic                              m_done_valid,
    input logic [               EBUF_AW-1:0] m_done_head,
    input logic [           `LPPS_LEN_W-1:0] m_done_len,
    input logic [            NUM_PLANES-1:0] m_plane_busy,
    input logic [                       1:0] m_ecc_corr,
    input logic [                       1:0] m_ecc_uncorr,
    input logic                              m_ecc_log_valid,
    input logic [      `LPPS_ERR_KIND_W-1:0] m_ecc_log_kind,
    input logic [      `LPPS_ERR_ADDR_W-1:0] m_ecc_log_addr,
    input logic [       `LPPS_ERR_SYN_W-1:0] m_ecc_log_syndrome
);

  // Plane p starts a cell in phase p + 5 and ends it in phase p + 4
  localparam int BEATS = `LPPS_BEATS_PER_CELL;
  localparam int LATER_BEATS = BEATS - 1;
  localparam logic [`LPPS_PHASE_W-1:0] TAIL_LAG = `LPPS_PHASE_W'(4 % BEATS);

  // Plane ports
  for (genvar p = 0; p < NUM_PLANES; p++) begin : g_plane
    logic [`LPPS_HDR_W-1:0] hdr;

    assign hdr = s_hdr[p*`LPPS_HDR_W+:`LPPS_HDR_W];

    a_sop_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_valid[p] && s_sop[p] |-> slot_phase == `LPPS_PHASE_W'(p + 5))
    else $error("lpps_reasm: plane %0d cell started in phase %0d", p, slot_phase);

    a_four_beats :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_valid[p] && s_sop[p] |=> (s_valid[p] && !s_sop[p]) [* LATER_BEATS])
    else $error("lpps_reasm: plane %0d cell is not %0d consecutive beats", p, BEATS);

    a_header_known :
    assert property (@(posedge clk) disable iff (!rst_n) s_valid[p] && s_sop[p] |-> !$isunknown(
        hdr
    ))
    else $error("lpps_reasm: plane %0d header has X bits", p);

    a_dest :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_valid[p] && s_sop[p] |-> 32'(hdr[`LPPS_HDR_DEST]) == PORT_INDEX)
    else $error("lpps_reasm: plane %0d cell for output %0d", p, hdr[`LPPS_HDR_DEST]);
  end

  // One write per cycle, in its plane's phase
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gear_tail & ~(NUM_PLANES'(1) << `LPPS_PHASE_W'(slot_phase - TAIL_LAG))) == '0)
  else $error("lpps_reasm: cell completed outside its write phase (%b)", gear_tail);

  // The write strobe is registered from the plane on its last beat, so it
  // must fall in the phase after that plane's
  a_write_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> write_plane == `LPPS_PLANE_W'(slot_phase - 1'b1 - TAIL_LAG))
  else $error("lpps_reasm: write of plane %0d in phase %0d", write_plane, slot_phase);

  a_free_cell :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> free_valid != 2'b00)
  else $error("lpps_reasm: no free cell for an arriving cell");

  a_write_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> free_valid[write_bank])
  else $error("lpps_reasm: write steered to bank %0d with no free cell", write_bank);

  // Reads
  a_yield_only_for_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rd_valid && !read_take |-> write_valid && (write_bank == read_addr[EBUF_AW-1]))
  else $error("lpps_reasm: read refused with no write on its bank");

  a_bank_conflict :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_take && write_valid |-> write_bank != read_addr[EBUF_AW-1])
  else $error("lpps_reasm: read and write on bank %0d in one cycle", write_bank);

  a_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_rd_valid |-> !$isunknown(read_addr))
  else $error("lpps_reasm: read address has X bits");

  // A read taken in the first cycle of a reset is cleared from the pipeline,
  // so the expected strobe also needs the three cycles since to be out of reset.
  a_data_latency :
  assert property (@(posedge clk) disable iff (!rst_n) m_rd_data_valid == ($past(
      read_take, 3
  ) && $past(
      rst_n, 3
  ) && $past(
      rst_n, 2
  ) && $past(
      rst_n
  )))
  else $error("lpps_reasm: read data not three cycles after the read");

  a_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_done_valid |-> !$isunknown(
      {m_done_head, m_done_len}
  ) && (m_done_len != '0))
  else $error("lpps_reasm: done strobe with unknown or zero fields");

  // Drain status and memory error reports
  a_busy_until_written :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> m_plane_busy[write_plane])
  else $error("lpps_reasm: completed cell waits for its write with the plane idle");

  a_reports_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_plane_busy, m_ecc_corr, m_ecc_uncorr, m_ecc_log_valid}
  ) && (!m_ecc_log_valid || !$isunknown(
      {m_ecc_log_kind, m_ecc_log_addr, m_ecc_log_syndrome}
  )))
  else $error("lpps_reasm: busy flag or memory error report has X bits");

  a_log_with_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ecc_log_valid == |{m_ecc_corr, m_ecc_uncorr})
  else $error("lpps_reasm: logged error and strobes disagree");

  a_log_worst_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ecc_log_valid |-> m_ecc_log_kind == (m_ecc_uncorr[1] ? `LPPS_ERR_TABLE_UNCORR :
      m_ecc_uncorr[0] ? `LPPS_ERR_CELL_UNCORR : m_ecc_corr[1] ? `LPPS_ERR_TABLE_CORR :
      `LPPS_ERR_CELL_CORR))
  else $error("lpps_reasm: logged kind %0d is not the worst of the cycle", m_ecc_log_kind);

  // Cell ownership: every cell is free or holds exactly one stored cell.
  // A read that follows an uncorrectable link may hit any cell, so ownership
  // is no longer checked from the first such read on.
  bit allocated[EBUF_CELLS];
  int in_use;
  bit link_suspect;
  bit owned;

  assign link_suspect = read_done && link_double;

  always_ff @(posedge clk) begin
    if (!rst_n) owned <= 1'b1;
    else if (link_suspect || stopped) owned <= 1'b0;
  end

  // The last-cell flag of a cell is written a cycle late, which needs every
  // read at least two cycles after the cell's write
  int written_at  [EBUF_CELLS];
  int cycle_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      foreach (allocated[i]) allocated[i] <= 1'b0;
      in_use      <= 0;
      cycle_count <= 0;
    end else begin
      cycle_count <= cycle_count + 1;
      if (read_take && owned && !link_suspect) begin
        a_read_allocated :
        assert (allocated[read_addr])
        else $error("lpps_reasm: read of free cell %0d", read_addr);
        a_read_after_write :
        assert (cycle_count - written_at[read_addr] >= 2)
        else
          $error(
              "lpps_reasm: cell %0d read %0d cycles after its write",
              read_addr,
              cycle_count - written_at[read_addr]
          );
      end
      if (write_valid) written_at[write_addr] <= cycle_count;
      if (write_valid && owned && !link_suspect) begin
        a_write_free :
        assert (!allocated[write_addr])
        else $error("lpps_reasm: cell %0d allocated twice", write_addr);
      end
      if (read_take) allocated[read_addr] <= 1'b0;
      if (write_valid) allocated[write_addr] <= 1'b1;
      in_use <= in_use + int'(write_valid) - int'(read_take);
    end
  end

  // The bank arrays agree with the link of the cell read before, as long as
  // every link read so far was good
  a_next_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rd_valid && !s_rd_first && owned && !link_suspect |->
      m_rd_next_bank == link_next[EBUF_AW-1])
  else
    $error(
        "lpps_reasm: next bank %0b, the link names bank %0b", m_rd_next_bank, link_next[EBUF_AW-1]
    );

  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(free_count[0+:EBUF_AW]) + 32'(free_count[EBUF_AW+:EBUF_AW]) + in_use == EBUF_CELLS)
  else
    $error(
        "lpps_reasm: free %0d + %0d and %0d in use do not add up to %0d",
        free_count[0+:EBUF_AW],
        free_count[EBUF_AW+:EBUF_AW],
        in_use,
        EBUF_CELLS
    );

endmodule

bind lpps_reasm lpps_reasm_chk #(
    .NUM_PLANES(NUM_PLANES),
    .EBUF_CELLS(EBUF_CELLS),
    .EBUF_AW   (EBUF_AW),
    .PORT_INDEX(PORT_INDEX)
) u_reasm_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .slot_phase        (slot_phase),
    .s_valid           (s_valid),
    .s_sop             (s_sop),
    .s_hdr             (s_hdr),
    .gear_tail         (u_gearbox.gear_tail),
    .write_valid       (write_valid),
    .write_plane       (write_plane),
    .write_bank        (write_bank),
    .write_addr        (write_addr),
    .free_valid        (free_valid),
    .free_count        (free_count),
    .s_rd_valid        (s_rd_valid),
    .read_take         (read_take),
    .s_rd_first        (s_rd_first),
    .read_addr         (read_addr),
    .m_rd_next_bank    (m_rd_next_bank),
    .link_next         (link_next),
    .m_rd_data_valid   (m_rd_data_valid),
    .read_done         (read_done_reg),
    .link_double       (link_double),
    .stopped           (stopped_reg),
    .m_done_valid      (m_done_valid),
    .m_done_head       (m_done_head),
    .m_done_len        (m_done_len),
    .m_plane_busy      (m_plane_busy),
    .m_ecc_corr        (m_ecc_corr),
    .m_ecc_uncorr      (m_ecc_uncorr),
    .m_ecc_log_valid   (m_ecc_log_valid),
    .m_ecc_log_kind    (m_ecc_log_kind),
    .m_ecc_log_addr    (m_ecc_log_addr),
    .m_ecc_log_syndrome(m_ecc_log_syndrome)
);
