// Checker for lpps_plane
`include "lpps_defs.vh"

module lpps_plane_chk #(
    parameter int NUM_PORTS   = 16,
    parameter int PLANE_INDEX = 0,
    parameter int XP_CELLS    = 2,
    parameter int CELLS_W     = 2
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   s_flush,
    input logic [              `LPPS_PHASE_W-1:0] slot_phase,
    input logic [                  NUM_PORTS-1:0] s_valid,
    input logic [                  NUM_PORTS-1:0] s_sop,
    input logic [     NUM_PORTS*`LPPS_BEAT_W-1:0] s_data,
    input logic [      NUM_PORTS*`LPPS_HDR_W-1:0] s_hdr,
    input logic [        NUM_PORTS*NUM_PORTS-1:0] m_credit,
    input logic [                  NUM_PORTS-1:0] m_valid,
    input logic [                  NUM_PORTS-1:0] m_sop,
    input logic [     NUM_PORTS*`LPPS_BEAT_W-1:0] m_data,
    input logic [      NUM_PORTS*`LPPS_HDR_W-1:0] m_hdr,
    input logic                                   m_empty,
    input logic [                  NUM_PORTS-1:0] m_ecc_uncorr,
    input logic [                  NUM_PORTS-1:0] m_ecc_fatal,
    input logic [CELLS_W*NUM_PORTS*NUM_PORTS-1:0] xpoint_cells,
    input logic [        NUM_PORTS*NUM_PORTS-1:0] column_take
);

  localparam int NP = NUM_PORTS;
  localparam int PAIRS = NP * NP;
  localparam int BEATS = `LPPS_BEATS_PER_CELL;
  localparam int LATER_BEATS = BEATS - 1;
  localparam logic [`LPPS_PHASE_W-1:0] WRITE_FIRST = `LPPS_PHASE_W'((PLANE_INDEX + 3) % BEATS);
  localparam bit DEEP = XP_CELLS > 2;

  // Beat 0 leaves one cycle after its take, or two from a deep crosspoint
  localparam logic [`LPPS_PHASE_W-1:0] OUTPUT_FIRST =
      `LPPS_PHASE_W'((PLANE_INDEX + 4 + (DEEP ? 2 : 1)) % BEATS);

  typedef logic [`LPPS_BEAT_W-1:0] beat_t;
  typedef logic [`LPPS_HDR_W-1:0] hdr_t;

  // Shadow state built from the ports
  int                        input_target [   NP];
  int                        input_left   [   NP];
  int                        output_source[   NP];
  int                        output_left  [   NP];
  int                        take_source  [   NP] [$];
  int                        outstanding  [PAIRS];
  int                        returning    [PAIRS];
  logic  [           NP-1:0] input_open;
  logic  [           NP-1:0] output_open;
  logic  [        PAIRS-1:0] pair_dirty;
  logic  [CELLS_W*PAIRS-1:0] cells_seen;
  beat_t                     shadow_data  [PAIRS] [$];
  hdr_t                      shadow_hdr   [PAIRS] [$];
  int                        shadow_beats;
  logic                      data_error;
  logic                      hdr_error;
  int                        error_pair;

  function automatic int pair_cells(int pair);
    return int'(xpoint_cells[CELLS_W*pair+:CELLS_W]);
  endfunction

  function automatic int header_dest(logic [NP*`LPPS_HDR_W-1:0] headers, int port);
    hdr_t hdr;
    hdr = headers[port*`LPPS_HDR_W+:`LPPS_HDR_W];
    return int'(hdr[`LPPS_HDR_DEST]);
  endfunction

  // Outputs with a credit returned in this cycle, and with more than one.
  // The rows of inputs are folded a whole row at a time.
  function automatic logic [NP-1:0] credited(logic [PAIRS-1:0] credit);
    credited = '0;
    for (int source = 0; source < NP; source++) credited |= credit[source*NP+:NP];
  endfunction

  function automatic logic [NP-1:0] credited_twice(logic [PAIRS-1:0] credit);
    logic [NP-1:0] seen;
    seen = '0;
    credited_twice = '0;
    for (int source = 0; source < NP; source++) begin
      credited_twice |= seen & credit[source*NP+:NP];
      seen |= credit[source*NP+:NP];
    end
  endfunction

  // Inputs whose beat 0 names an output outside the plane
  function automatic logic [NP-1:0] dest_outside(logic [NP*`LPPS_HDR_W-1:0] headers);
    for (int port = 0; port < NP; port++) dest_outside[port] = header_dest(headers, port) >= NP;
  endfunction

  function automatic logic arrives(int pair);
    return s_valid[pair/NP] && s_sop[pair/NP] && header_dest(s_hdr, pair / NP) == pair % NP;
  endfunction

  // Both counts of a pair move by every event of the cycle at once. A pair
  // with several events gets the same update each time.
  task automatic update_pair(int pair);
    automatic int source = pair / NP;
    automatic int target = pair % NP;
    outstanding[pair] <= outstanding[pair] + int'(arrives(pair)) - int'(m_credit[pair]);
    returning[pair] <= returning[pair] + int'(column_take[target*NP+source]) - int'(m_credit[pair]);
    pair_dirty[pair] <= 1'b1;
  endtask

  always_ff @(posedge clk) begin
    data_error <= 1'b0;
    hdr_error  <= 1'b0;
    cells_seen <= xpoint_cells;
    pair_dirty <= '0;

    // Per-pair invariants, on the pairs whose counts or cells moved at the
    // last edge. Reset and flush mark every pair.
    if (rst_n && (pair_dirty != '0 || xpoint_cells !== cells_seen)) begin
      for (int source = 0; source < NP; source++) begin
        automatic int first = source * NP;
        if (pair_dirty[first+:NP] != '0 ||
            xpoint_cells[CELLS_W*first+:CELLS_W*NP] !== cells_seen[CELLS_W*first+:CELLS_W*NP]) begin
          for (int pair = first; pair < first + NP; pair++) begin
            if (pair_dirty[pair] ||
                xpoint_cells[CELLS_W*pair+:CELLS_W] !== cells_seen[CELLS_W*pair+:CELLS_W]) begin
              a_occupancy :
              assert (pair_cells(pair) <= XP_CELLS)
              else
                $error(
                    "lpps_plane: crosspoint %0d holds %0d cells, above %0d",
                    pair,
                    pair_cells(
                        pair
                    ),
                    XP_CELLS
                );
              a_credit_conservation :
              assert (outstanding[pair] <= XP_CELLS && outstanding[pair] == pair_cells(
                  pair
              ) + returning[pair])
              else
                $error(
                    "lpps_plane: crosspoint %0d credits not conserved (%0d out, %0d held, %0d back)",
                    pair,
                    outstanding[pair],
                    pair_cells(
                        pair
                    ),
                    returning[pair]
                );
            end
          end
        end
      end
    end

    if (rst_n && (s_valid & s_sop) != '0) begin
      for (int port = 0; port < NP; port++) begin
        if (s_valid[port] && s_sop[port] && header_dest(s_hdr, port) < NP) begin
          a_write_not_full :
          assert (pair_cells(port * NP + header_dest(s_hdr, port)) < XP_CELLS)
          else
            $error(
                "lpps_plane: cell written into full crosspoint %0d",
                port * NP + header_dest(
                    s_hdr, port
                )
            );
        end
      end
    end

    if (!rst_n || s_flush) begin
      pair_dirty <= '1;
      for (int port = 0; port < NP; port++) begin
        input_target[port]  <= 0;
        input_left[port]    <= 0;
        input_open[port]    <= 1'b0;
        output_source[port] <= 0;
        output_left[port]   <= 0;
        output_open[port]   <= 1'b0;
        take_source[port].delete();
      end
      for (int pair = 0; pair < PAIRS; pair++) begin
        outstanding[pair] <= 0;
        returning[pair]   <= 0;
        shadow_data[pair].delete();
        shadow_hdr[pair].delete();
      end
      shadow_beats <= 0;
    end else begin
      automatic int beats = shadow_beats;

      // Writes into the crosspoints
      for (int port = 0; port < NP; port++) begin
        if (s_valid[port]) begin
          automatic int target = input_target[port];
          if (s_sop[port]) begin
            target = header_dest(s_hdr, port);
            input_target[port] <= target;
            input_left[port]   <= LATER_BEATS;
            input_open[port]   <= 1'b1;
            if (target < NP) begin
              shadow_hdr[port*NP+target].push_back(s_hdr[port*`LPPS_HDR_W+:`LPPS_HDR_W]);
              update_pair(port * NP + target);
            end
          end else begin
            input_left[port] <= input_left[port] - 1;
            input_open[port] <= input_left[port] > 1;
          end
          if (target < NP) begin
            shadow_data[port*NP+target].push_back(s_data[port*`LPPS_BEAT_W+:`LPPS_BEAT_W]);
            beats++;
          end
        end
      end

      // Credits seen at the plane
      // A row of m_credit is one input and a row of column_take one output
      for (int row = 0; row < NP; row++) begin
        if (m_credit[row*NP+:NP] != '0) begin
          for (int target = 0; target < NP; target++) begin
            if (m_credit[row*NP+target]) update_pair(row * NP + target);
          end
        end
        if (column_take[row*NP+:NP] != '0) begin
          for (int source = 0; source < NP; source++) begin
            if (column_take[row*NP+source]) update_pair(source * NP + row);
          end
        end
      end

      // Reads out of the crosspoints, compared beat by beat. A deep
      // crosspoint reports the check of each beat beside it. A beat with a
      // double-bit error leaves as read; on beat 0 the header gets its error
      // bit, and on a later beat the strobe alone marks it for the link. A
      // header with a double-bit error is fatal and must carry the error bit.
      for (int port = 0; port < NP; port++) begin
        automatic int   source = output_source[port];
        automatic logic errored = m_ecc_uncorr[port];
        automatic logic fatal = m_ecc_fatal[port];
        if (m_valid[port]) begin
          if (m_sop[port]) begin
            source = (take_source[port].size() > 0) ? take_source[port].pop_front() : -1;
            output_source[port] <= source;
            output_left[port]   <= LATER_BEATS;
            output_open[port]   <= 1'b1;
          end else begin
            output_left[port] <= output_left[port] - 1;
            output_open[port] <= output_left[port] > 1;
          end
          if (source >= 0) begin
            automatic int pair = source * NP + port;
            if (m_sop[port]) begin
              automatic hdr_t out_hdr = m_hdr[port*`LPPS_HDR_W+:`LPPS_HDR_W];
              automatic
              hdr_t
              in_hdr = shadow_hdr[pair].size() > 0 ? shadow_hdr[pair].pop_front() : ~out_hdr;
              automatic hdr_t in_flagged = in_hdr;
              in_flagged[`LPPS_HDR_ERR] = 1'b1;
              if (fatal) begin
                if (!out_hdr[`LPPS_HDR_ERR]) begin
                  hdr_error  <= 1'b1;
                  error_pair <= pair;
                end
              end else if (errored ? (in_flagged !== out_hdr) : (in_hdr !== out_hdr)) begin
                hdr_error  <= 1'b1;
                error_pair <= pair;
              end
            end
            if (shadow_data[pair].size() == 0) begin
              data_error <= 1'b1;
              error_pair <= pair;
            end else if (shadow_data[pair].pop_front() !== m_data[port*`LPPS_BEAT_W+:`LPPS_BEAT_W] &&
                         !errored) begin
              data_error <= 1'b1;
              error_pair <= pair;
            end else begin
              beats--;
            end
          end
        end
        if (column_take[port*NP+:NP] != '0) begin
          for (int input_port = 0; input_port < NP; input_port++) begin
            if (column_take[port*NP+input_port]) begin
              take_source[port].push_back(input_port);
            end
          end
        end
      end

      shadow_beats <= beats;
    end
  end

  a_cell_data :
  assert property (@(posedge clk) disable iff (!rst_n) !data_error)
  else $error("lpps_plane: beat out of order or corrupted, crosspoint %0d", error_pair);

  a_cell_header :
  assert property (@(posedge clk) disable iff (!rst_n) !hdr_error)
  else $error("lpps_plane: header out of order or corrupted, crosspoint %0d", error_pair);

  // Port checks over all ports at once, each a single assertion on a
  // vector, so a wide plane does not start one thread per port. Only the
  // checks that span cycles stay per port.
  a_late_beat_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) (m_ecc_uncorr & ~m_valid) == '0)
  else
    $error(
        "lpps_plane: outputs %b double-bit error strobed without a beat", m_ecc_uncorr & ~m_valid
    );

  a_fatal_header_only :
  assert property (@(posedge clk) disable iff (!rst_n) (m_ecc_fatal & ~(m_valid & m_sop)) == '0)
  else
    $error(
        "lpps_plane: outputs %b fatal error strobed beside a body beat",
        m_ecc_fatal & ~(m_valid & m_sop)
    );

  // A deep plane counts a beat that is entering as held
  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n || s_flush)
      m_empty == (shadow_beats == 0 && !(DEEP && s_valid != '0)))
  else $error("lpps_plane: m_empty %b with %0d beats held", m_empty, shadow_beats);

  // Port framing
  a_input_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({s_valid, s_sop}))
  else $error("lpps_plane: input valid %b or sop %b is X", s_valid, s_sop);

  a_input_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_valid & s_sop) != '0 |-> slot_phase == WRITE_FIRST)
  else $error("lpps_plane: inputs %b beat 0 in phase %0d", s_valid & s_sop, slot_phase);

  a_input_dest :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_valid & s_sop) != '0 |-> (s_valid & s_sop & dest_outside(
      s_hdr
  )) == '0)
  else
    $error(
        "lpps_plane: inputs %b have a cell for an output outside the plane",
        s_valid & s_sop & dest_outside(
            s_hdr
        )
    );

  a_input_framed :
  assert property (@(posedge clk) disable iff (!rst_n || s_flush)
      (s_valid & ~s_sop & ~input_open) == '0)
  else $error("lpps_plane: inputs %b beat outside a cell", s_valid & ~s_sop & ~input_open);

  a_output_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_valid & m_sop) != '0 |-> slot_phase == OUTPUT_FIRST)
  else $error("lpps_plane: outputs %b beat 0 in phase %0d", m_valid & m_sop, slot_phase);

  a_output_framed :
  assert property (@(posedge clk) disable iff (!rst_n || s_flush)
      (m_valid & ~m_sop & ~output_open) == '0)
  else $error("lpps_plane: outputs %b beat outside a cell", m_valid & ~m_sop & ~output_open);

  a_credit_with_cell :
  assert property (@(posedge clk) disable iff (!rst_n) m_credit == '0 || credited_twice(
      m_credit
  ) == '0)
  else $error("lpps_plane: outputs %b returned two credits at once", credited_twice(m_credit));

  a_credit_at_sop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_credit == '0) ? (m_valid & m_sop) == '0 : credited(
      m_credit
  ) == (m_valid & m_sop))
  else
    $error(
        "lpps_plane: outputs %b credit not beside beat 0", credited(m_credit) ^ (m_valid & m_sop)
    );

  for (genvar port = 0; port < NP; port++) begin : g_port
    // A receive lane of the die build that goes down cuts the cell it is
    // releasing; the die then flushes the plane within two slots
    a_input_group :
    assert property (@(posedge clk) disable iff (!rst_n || s_flush)
        s_valid[port] && s_sop[port] |=> ((s_valid[port] && !s_sop[port]) [* LATER_BEATS]) or
        (##[0:7] s_flush))
    else $error("lpps_plane: input %0d cell shorter than %0d beats", port, BEATS);

    a_output_group :
    assert property (@(posedge clk) disable iff (!rst_n || s_flush)
        m_valid[port] && m_sop[port] |=> (m_valid[port] && !m_sop[port]) [* LATER_BEATS])
    else $error("lpps_plane: output %0d cell shorter than %0d beats", port, BEATS);
  end

endmodule

bind lpps_plane lpps_plane_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .PLANE_INDEX(PLANE_INDEX),
    .XP_CELLS   (XP_CELLS),
    .CELLS_W    (CELLS_W)
) u_plane_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_flush     (s_flush),
    .slot_phase  (g_osch[0].u_osch.slot_phase),
    .s_valid     (s_valid),
    .s_sop       (s_sop),
    .s_data      (s_data),
    .s_hdr       (s_hdr),
    .m_credit    (m_credit),
    .m_valid     (m_valid),
    .m_sop       (m_sop),
    .m_data      (m_data),
    .m_hdr       (m_hdr),
    .m_empty     (m_empty),
    .m_ecc_uncorr(m_ecc_uncorr),
    .m_ecc_fatal (m_ecc_fatal),
    .xpoint_cells(xpoint_cells),
    .column_take (column_take)
);
