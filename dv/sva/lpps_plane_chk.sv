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
  int    input_target [   NP];
  int    input_left   [   NP];
  int    output_source[   NP];
  int    output_left  [   NP];
  int    take_source  [   NP] [$];
  int    outstanding  [PAIRS];
  int    returning    [PAIRS];
  beat_t shadow_data  [PAIRS] [$];
  hdr_t  shadow_hdr   [PAIRS] [$];
  int    shadow_beats;
  logic  data_error;
  logic  hdr_error;
  int    error_pair;

  function automatic int pair_cells(int pair);
    return int'(xpoint_cells[CELLS_W*pair+:CELLS_W]);
  endfunction

  function automatic int header_dest(logic [NP*`LPPS_HDR_W-1:0] headers, int port);
    hdr_t hdr;
    hdr = headers[port*`LPPS_HDR_W+:`LPPS_HDR_W];
    return int'(hdr[`LPPS_HDR_DEST]);
  endfunction

  function automatic logic [NP-1:0] column_credit(logic [PAIRS-1:0] credit, int target);
    logic [NP-1:0] column;
    for (int source = 0; source < NP; source++) begin
      column[source] = credit[source*NP+target];
    end
    return column;
  endfunction

  always_ff @(posedge clk) begin
    data_error <= 1'b0;
    hdr_error  <= 1'b0;
    if (!rst_n || s_flush) begin
      for (int port = 0; port < NP; port++) begin
        input_target[port]  <= 0;
        input_left[port]    <= 0;
        output_source[port] <= 0;
        output_left[port]   <= 0;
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
            if (target < NP) begin
              shadow_hdr[port*NP+target].push_back(s_hdr[port*`LPPS_HDR_W+:`LPPS_HDR_W]);
            end
          end else begin
            input_left[port] <= input_left[port] - 1;
          end
          if (target < NP) begin
            shadow_data[port*NP+target].push_back(s_data[port*`LPPS_BEAT_W+:`LPPS_BEAT_W]);
            beats++;
          end
        end
      end

      // Credits seen at the plane
      for (int source = 0; source < NP; source++) begin
        for (int target = 0; target < NP; target++) begin
          automatic int pair = source * NP + target;
          automatic int delta = 0;
          if (s_valid[source] && s_sop[source] && header_dest(s_hdr, source) == target) begin
            delta++;
          end
          if (m_credit[pair]) begin
            delta--;
          end
          outstanding[pair] <= outstanding[pair] + delta;
          returning[pair] <= returning[pair] + int'(column_take[target*NP+source]) -
              int'(m_credit[pair]);
        end
      end

      // Reads out of the crosspoints, compared beat by beat. A deep
      // crosspoint reports the check of each beat beside it. A beat with a
      // double-bit error leaves as read; on beat 0 the header gets its error
      // bit, on a later beat the error is fatal. A header with a double-bit
      // error is fatal and must carry the error bit.
      for (int port = 0; port < NP; port++) begin
        automatic int   source = output_source[port];
        automatic logic errored = m_ecc_uncorr[port];
        automatic logic fatal = m_ecc_fatal[port];
        if (m_valid[port]) begin
          if (m_sop[port]) begin
            source = (take_source[port].size() > 0) ? take_source[port].pop_front() : -1;
            output_source[port] <= source;
            output_left[port]   <= LATER_BEATS;
          end else begin
            output_left[port] <= output_left[port] - 1;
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
        for (int input_port = 0; input_port < NP; input_port++) begin
          if (column_take[port*NP+input_port]) begin
            take_source[port].push_back(input_port);
          end
        end
      end

      shadow_beats <= beats;
    end
  end

  // Per-pair invariants, reduced to one bit each
  logic [PAIRS-1:0] occupancy_ok;
  logic [PAIRS-1:0] write_ok;
  logic [PAIRS-1:0] conservation_ok;

  always_comb begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      automatic int source = pair / NP;
      automatic int target = pair % NP;
      automatic
      logic
      arrive = s_valid[source] && s_sop[source] && header_dest(
          s_hdr, source
      ) == target;
      occupancy_ok[pair] = pair_cells(pair) <= XP_CELLS;
      write_ok[pair] = !arrive || pair_cells(pair) < XP_CELLS;
      conservation_ok[pair] = outstanding[pair] <= XP_CELLS &&
          outstanding[pair] == pair_cells(pair) + returning[pair];
    end
  end

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) &occupancy_ok)
  else $error("lpps_plane: crosspoint occupancy above %0d cells (%b)", XP_CELLS, ~occupancy_ok);

  a_write_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) &write_ok)
  else $error("lpps_plane: cell written into a full crosspoint (%b)", ~write_ok);

  a_credit_conservation :
  assert property (@(posedge clk) disable iff (!rst_n) &conservation_ok)
  else $error("lpps_plane: crosspoint credits not conserved (%b)", ~conservation_ok);

  a_cell_data :
  assert property (@(posedge clk) disable iff (!rst_n) !data_error)
  else $error("lpps_plane: beat out of order or corrupted, crosspoint %0d", error_pair);

  a_cell_header :
  assert property (@(posedge clk) disable iff (!rst_n) !hdr_error)
  else $error("lpps_plane: header out of order or corrupted, crosspoint %0d", error_pair);

  for (genvar port = 0; port < NP; port++) begin : g_ecc
    a_late_beat_fatal :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_ecc_uncorr[port] && !m_sop[port] |-> m_ecc_fatal[port] && m_valid[port])
    else $error("lpps_plane: output %0d double-bit error after beat 0 not fatal", port);
  end

  // A deep plane counts a beat that is entering as held
  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n || s_flush)
      m_empty == (shadow_beats == 0 && !(DEEP && s_valid != '0)))
  else $error("lpps_plane: m_empty %b with %0d beats held", m_empty, shadow_beats);

  // Port framing
  for (genvar port = 0; port < NP; port++) begin : g_port
    a_input_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({s_valid[port], s_sop[port]}))
    else $error("lpps_plane: input %0d valid or sop is X", port);

    a_input_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_valid[port] && s_sop[port] |-> slot_phase == WRITE_FIRST)
    else $error("lpps_plane: input %0d beat 0 in phase %0d", port, slot_phase);

    a_input_dest :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_valid[port] && s_sop[port] |-> header_dest(
        s_hdr, port
    ) < NP)
    else $error("lpps_plane: input %0d cell for output %0d", port, header_dest(s_hdr, port));

    // A receive lane of the die build that goes down cuts the cell it is
    // releasing; the die then flushes the plane within two slots
    a_input_group :
    assert property (@(posedge clk) disable iff (!rst_n || s_flush)
        s_valid[port] && s_sop[port] |=> ((s_valid[port] && !s_sop[port]) [* LATER_BEATS]) or
        (##[0:7] s_flush))
    else $error("lpps_plane: input %0d cell shorter than %0d beats", port, BEATS);

    a_input_framed :
    assert property (@(posedge clk) disable iff (!rst_n || s_flush)
        s_valid[port] && !s_sop[port] |-> input_left[port] > 0)
    else $error("lpps_plane: input %0d beat outside a cell", port);

    a_output_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_valid[port] && m_sop[port] |-> slot_phase == OUTPUT_FIRST)
    else $error("lpps_plane: output %0d beat 0 in phase %0d", port, slot_phase);

    a_output_group :
    assert property (@(posedge clk) disable iff (!rst_n || s_flush)
        m_valid[port] && m_sop[port] |=> (m_valid[port] && !m_sop[port]) [* LATER_BEATS])
    else $error("lpps_plane: output %0d cell shorter than %0d beats", port, BEATS);

    a_output_framed :
    assert property (@(posedge clk) disable iff (!rst_n || s_flush)
        m_valid[port] && !m_sop[port] |-> output_left[port] > 0)
    else $error("lpps_plane: output %0d beat outside a cell", port);

    a_credit_with_cell :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(column_credit(m_credit, port)))
    else $error("lpps_plane: output %0d returned two credits at once", port);

    a_credit_at_sop :
    assert property (@(posedge clk) disable iff (!rst_n) (column_credit(
        m_credit, port
    ) != '0) == (m_valid[port] && m_sop[port]))
    else $error("lpps_plane: output %0d credit not beside beat 0", port);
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
