// Buffered-crosspoint switching plane
//
// A NUM_PORTS x NUM_PORTS crossbar with an XP_CELLS buffer at every
// crosspoint. Each input writes a cell's beats into the crosspoint named by
// the header on beat 0, and each output scheduler reads one cell per slot
// from its column, one beat behind the writer. In the single-die build a
// crosspoint credit goes back to the input the cycle after its cell is taken.
// The die build uses deep crosspoints in RAM with SECDED words, counts the
// cells taken from each crosspoint for the link, and has a flush.
`include "lpps_defs.vh"

module lpps_plane #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter PLANE_INDEX = 0,
    parameter XP_CELLS    = `LPPS_XP_CELLS_SINGLE
) (
    input wire clk,
    input wire rst_n,
    input wire s_flush,

    input wire [             NUM_PORTS-1:0] s_valid,
    input wire [             NUM_PORTS-1:0] s_sop,
    input wire [NUM_PORTS*`LPPS_BEAT_W-1:0] s_data,
    input wire [ NUM_PORTS*`LPPS_HDR_W-1:0] s_hdr,

    output wire [                 NUM_PORTS*NUM_PORTS-1:0] m_credit,
    output wire [NUM_PORTS*NUM_PORTS*`LPPS_XP_COUNT_W-1:0] m_take,
    input  wire [                           NUM_PORTS-1:0] s_out_room,

    output wire [             NUM_PORTS-1:0] m_valid,
    output wire [             NUM_PORTS-1:0] m_sop,
    output wire [NUM_PORTS*`LPPS_BEAT_W-1:0] m_data,
    output wire [ NUM_PORTS*`LPPS_HDR_W-1:0] m_hdr,

    output wire m_empty,

    output wire [NUM_PORTS-1:0] m_ecc_corr,
    output wire [NUM_PORTS-1:0] m_ecc_uncorr,
    output wire [NUM_PORTS-1:0] m_ecc_fatal
);

  localparam NP = NUM_PORTS;
  localparam PHASE_W = `LPPS_PHASE_W;
  localparam integer BEATS = `LPPS_BEATS_PER_CELL;

  // Beat 0 comes in three cycles after the input scheduler's phase and is
  // read in the next cycle
  localparam integer WRITE_FIRST_INT = (PLANE_INDEX + 3) % BEATS;
  localparam integer READ_FIRST_INT = (PLANE_INDEX + 4) % BEATS;
  localparam [`LPPS_PHASE_W-1:0] WRITE_FIRST_PHASE = WRITE_FIRST_INT[`LPPS_PHASE_W-1:0];
  localparam [`LPPS_PHASE_W-1:0] READ_FIRST_PHASE = READ_FIRST_INT[`LPPS_PHASE_W-1:0];
  localparam DEEP = (XP_CELLS > 2);
  localparam CELLS_W = $clog2(XP_CELLS + 1);
  localparam COUNT_W = `LPPS_XP_COUNT_W;

  // Stored word widths, with check bits in deep crosspoints
  localparam BEAT_ECC_W = 9;
  localparam HDR_ECC_W = 7;
  localparam DATA_W = DEEP ? `LPPS_BEAT_W + BEAT_ECC_W : `LPPS_BEAT_W;
  localparam HDR_W = DEEP ? `LPPS_HDR_W + HDR_ECC_W : `LPPS_HDR_W;

  // Beat numbers follow the slot phase. Every input row and every output
  // column counts the phase in its own copy, so no phase register drives the
  // beat selects of the whole crossbar. The copies leave reset together and
  // stay in step with the rest of the core.
  wire [   NP*PHASE_W-1:0] row_beat;
  wire [   NP*PHASE_W-1:0] column_phase;
  wire [   NP*PHASE_W-1:0] column_beat;

  // Input header by port, and the words the rows write
  wire [  `LPPS_HDR_W-1:0] input_hdr      [0:NP-1];
  wire [    NP*DATA_W-1:0] row_data;
  wire [     NP*HDR_W-1:0] row_hdr;

  // Crosspoint state, index input*NP + output
  wire [        NP*NP-1:0] xpoint_write;
  wire [        NP*NP-1:0] xpoint_arrive;
  wire [CELLS_W*NP*NP-1:0] xpoint_cells;
  wire [        NP*NP-1:0] xpoint_read;
  wire [        NP*NP-1:0] xpoint_take;
  wire [        NP*NP-1:0] xpoint_done;
  wire [ NP*NP*DATA_W-1:0] xpoint_data;
  wire [  NP*NP*HDR_W-1:0] xpoint_hdr;
  wire [        NP*NP-1:0] xpoint_held;

  // Column views, index output*NP + input
  wire [        NP*NP-1:0] column_request;
  wire [        NP*NP-1:0] column_read;
  wire [        NP*NP-1:0] column_take;
  wire [        NP*NP-1:0] column_done;
  wire [        NP*NP-1:0] column_credit;
  wire [ NP*NP*DATA_W-1:0] column_data;
  wire [  NP*NP*HDR_W-1:0] column_hdr;
  wire [           NP-1:0] output_idle;

  genvar i;
  genvar j;

  // Write steering, one row per input
  generate
    for (i = 0; i < NP; i = i + 1) begin : g_row
      wire [`LPPS_PORT_W-1:0] row_port;
      wire [          NP-1:0] row_dest;
      reg  [          NP-1:0] target_reg;
      wire [     PHASE_W-1:0] row_phase;

      lpps_slot_phase u_slot_phase (
          .clk       (clk),
          .rst_n     (rst_n),
          .slot_phase(row_phase)
      );

      assign row_beat[i*PHASE_W+:PHASE_W] = row_phase - WRITE_FIRST_PHASE;

      assign input_hdr[i] = s_hdr[i*`LPPS_HDR_W+:`LPPS_HDR_W];
      assign row_port = input_hdr[i][`LPPS_HDR_DEST];

      for (j = 0; j < NP; j = j + 1) begin : g_dest
        assign row_dest[j] = (row_port == j);
      end

      // Later beats follow the destination of beat 0
      always @(posedge clk) begin
        if (!rst_n || s_flush) begin
          target_reg <= {NP{1'b0}};
        end else if (s_valid[i] && s_sop[i]) begin
          target_reg <= row_dest;
        end
      end

      assign xpoint_write[i*NP+:NP]  = {NP{s_valid[i]}} & (s_sop[i] ? row_dest : target_reg);
      assign xpoint_arrive[i*NP+:NP] = {NP{s_valid[i] && s_sop[i]}} & row_dest;

      // Check bits are made once per row for all its crosspoints
      if (DEEP) begin : g_encode
        lpps_secded_enc #(
            .DATA_W(`LPPS_BEAT_W),
            .ECC_W (BEAT_ECC_W)
        ) u_data_enc (
            .data(s_data[i*`LPPS_BEAT_W+:`LPPS_BEAT_W]),
            .code(row_data[i*DATA_W+:DATA_W])
        );

        lpps_secded_enc #(
            .DATA_W(`LPPS_HDR_W),
            .ECC_W (HDR_ECC_W)
        ) u_hdr_enc (
            .data(input_hdr[i]),
            .code(row_hdr[i*HDR_W+:HDR_W])
        );
      end else begin : g_plain
        assign row_data[i*DATA_W+:DATA_W] = s_data[i*`LPPS_BEAT_W+:`LPPS_BEAT_W];
        assign row_hdr[i*HDR_W+:HDR_W]    = input_hdr[i];
      end
    end
  endgenerate

  // Crosspoints
  generate
    for (i = 0; i < NP; i = i + 1) begin : g_in
      for (j = 0; j < NP; j = j + 1) begin : g_out
        lpps_xpoint #(
            .XP_CELLS(XP_CELLS),
            .DATA_W  (DATA_W),
            .HDR_W   (HDR_W),
            .CELLS_W (CELLS_W)
        ) u_xpoint (
            .clk         (clk),
            .rst_n       (rst_n),
            .s_flush     (s_flush),
            .s_valid     (xpoint_write[i*NP+j]),
            .s_sop       (s_sop[i]),
            .s_beat      (row_beat[i*PHASE_W+:PHASE_W]),
            .s_data      (row_data[i*DATA_W+:DATA_W]),
            .s_hdr       (row_hdr[i*HDR_W+:HDR_W]),
            .read_enable (xpoint_read[i*NP+j]),
            .read_take   (xpoint_take[i*NP+j]),
            .read_done   (xpoint_done[i*NP+j]),
            .read_beat   (column_beat[j*PHASE_W+:PHASE_W]),
            .m_data      (xpoint_data[(i*NP+j)*DATA_W+:DATA_W]),
            .m_hdr       (xpoint_hdr[(i*NP+j)*HDR_W+:HDR_W]),
            .m_cells     (xpoint_cells[(i*NP+j)*CELLS_W+:CELLS_W]),
            .m_take_count(m_take[(i*NP+j)*COUNT_W+:COUNT_W])
        );

        assign xpoint_held[i*NP+j] = |xpoint_cells[(i*NP+j)*CELLS_W+:CELLS_W];

        // Transpose between row and column order
        assign column_request[j*NP+i] = xpoint_held[i*NP+j] || xpoint_arrive[i*NP+j];
        assign xpoint_read[i*NP+j] = column_read[j*NP+i];
        assign xpoint_take[i*NP+j] = column_take[j*NP+i];
        assign xpoint_done[i*NP+j] = column_done[j*NP+i];
        assign m_credit[i*NP+j] = column_credit[j*NP+i];
        assign column_data[(j*NP+i)*DATA_W+:DATA_W] = xpoint_data[(i*NP+j)*DATA_W+:DATA_W];
        assign column_hdr[(j*NP+i)*HDR_W+:HDR_W] = xpoint_hdr[(i*NP+j)*HDR_W+:HDR_W];
      end
    end
  endgenerate

  // Output schedulers
  generate
    for (j = 0; j < NP; j = j + 1) begin : g_osch
      lpps_slot_phase u_slot_phase (
          .clk       (clk),
          .rst_n     (rst_n),
          .slot_phase(column_phase[j*PHASE_W+:PHASE_W])
      );

      assign column_beat[j*PHASE_W+:PHASE_W] = column_phase[j*PHASE_W+:PHASE_W] - READ_FIRST_PHASE;

      lpps_osch #(
          .NUM_PORTS  (NP),
          .PLANE_INDEX(PLANE_INDEX),
          .XP_CELLS   (XP_CELLS),
          .DATA_W     (DATA_W),
          .HDR_W      (HDR_W)
      ) u_osch (
          .clk         (clk),
          .rst_n       (rst_n),
          .slot_phase  (column_phase[j*PHASE_W+:PHASE_W]),
          .s_flush     (s_flush),
          .s_room      (s_out_room[j]),
          .s_request   (column_request[j*NP+:NP]),
          .s_data      (column_data[j*NP*DATA_W+:NP*DATA_W]),
          .s_hdr       (column_hdr[j*NP*HDR_W+:NP*HDR_W]),
          .m_read      (column_read[j*NP+:NP]),
          .m_take      (column_take[j*NP+:NP]),
          .m_done      (column_done[j*NP+:NP]),
          .m_credit    (column_credit[j*NP+:NP]),
          .m_valid     (m_valid[j]),
          .m_sop       (m_sop[j]),
          .m_data      (m_data[j*`LPPS_BEAT_W+:`LPPS_BEAT_W]),
          .m_hdr       (m_hdr[j*`LPPS_HDR_W+:`LPPS_HDR_W]),
          .m_idle      (output_idle[j]),
          .m_ecc_corr  (m_ecc_corr[j]),
          .m_ecc_uncorr(m_ecc_uncorr[j]),
          .m_ecc_fatal (m_ecc_fatal[j])
      );
    end
  endgenerate

  // A deep plane also counts a beat entering it, so that the die's empty bit
  // has no gap between a receive lane and the crosspoint it writes.
  generate
    if (DEEP) begin : g_deep_empty
      assign m_empty = !(|xpoint_held) && (&output_idle) && !(|s_valid);
    end else begin : g_empty
      assign m_empty = !(|xpoint_held) && (&output_idle);
    end
  endgenerate

endmodule
