// Link transmitter replay buffer
//
// Cell beats are kept with SECDED in a 1R1W table of DEPTH x 4 beats, and the
// header with its frame number in a second, shallow table with its own check
// bits. A frame read takes one beat a cycle, so a frame may start one cycle
// after beat 0 of its cell was written and each later beat is read one cycle
// after its write. rd_beat counts 0 to 3 from the frame start, and rd_cell is
// high from the cycle after a cell frame starts until the next start. Read
// data and the error flags are corrected and valid in the cycle after each
// read, unregistered, and the serializer registers them. An entry is marked
// by a double-bit error read from its body or by a late error that came in
// with one of its beats, and every transmission that starts after the mark
// carries the error flag from its first flit.
`include "lpps_defs.vh"

module lpps_link_tx_store #(
    parameter DEPTH  = `LPPS_LINK_DEPTH,
    parameter SLOT_W = $clog2(DEPTH)
) (
    input wire clk,
    input wire rst_n,

    input wire                        wr_beat,
    input wire                        wr_first,
    input wire                        wr_mark,
    input wire [          SLOT_W-1:0] wr_slot,
    input wire [                 1:0] wr_index,
    input wire [    `LPPS_BEAT_W-1:0] wr_data,
    input wire [     `LPPS_HDR_W-1:0] wr_hdr,
    input wire [`LPPS_LINK_SEQ_W-1:0] wr_seq,

    input wire              rd_start,
    input wire [SLOT_W-1:0] rd_slot,
    input wire              rd_cell,
    input wire [       1:0] rd_beat,

    output wire [    `LPPS_BEAT_W-1:0] rd_data,
    output wire                        rd_double,
    output wire [     `LPPS_HDR_W-1:0] rd_hdr,
    output wire [`LPPS_LINK_SEQ_W-1:0] rd_seq,
    output wire                        rd_hdr_double,
    output wire                        rd_marked,

    output wire m_ecc_corr,
    output wire m_ecc_uncorr,
    output wire m_ecc_fatal
);

  localparam BEAT_W = `LPPS_BEAT_W;
  localparam BEAT_ECC_W = 9;
  localparam BEAT_CODE_W = BEAT_W + BEAT_ECC_W;
  localparam HDR_DATA_W = `LPPS_HDR_W + `LPPS_LINK_SEQ_W;
  localparam HDR_ECC_W = 7;
  localparam HDR_CODE_W = HDR_DATA_W + HDR_ECC_W;

  // Write side
  wire [BEAT_CODE_W-1:0] write_beat_code;
  wire [ HDR_CODE_W-1:0] write_hdr_code;

  lpps_secded_enc #(
      .DATA_W(BEAT_W),
      .ECC_W (BEAT_ECC_W)
  ) u_beat_enc (
      .data(wr_data),
      .code(write_beat_code)
  );

  lpps_secded_enc #(
      .DATA_W(HDR_DATA_W),
      .ECC_W (HDR_ECC_W)
  ) u_hdr_enc (
      .data({wr_seq, wr_hdr}),
      .code(write_hdr_code)
  );

  // Read sequence, one beat a cycle. The frame phase gives the beat, so the
  // store keeps no counter of its own next to the transmitter's.
  reg  [SLOT_W-1:0] read_slot_reg;
  wire              read_en;
  wire [SLOT_W-1:0] read_slot;
  wire              check_valid;
  wire              check_hdr;

  assign read_en     = rd_start || (rd_cell && (rd_beat != 2'd0));
  assign read_slot   = rd_start ? rd_slot : read_slot_reg;
  assign check_valid = rd_cell;
  assign check_hdr   = rd_cell && (rd_beat == 2'd1);

  always @(posedge clk) begin
    if (rd_start) begin
      read_slot_reg <= rd_slot;
    end
  end

  // Tables
  wire [BEAT_CODE_W-1:0] read_beat_code;
  wire [ HDR_CODE_W-1:0] read_hdr_code;

  lpps_ram_1r1w #(
      .DEPTH(DEPTH * `LPPS_BEATS_PER_CELL),
      .WIDTH(BEAT_CODE_W)
  ) u_beats (
      .clk    (clk),
      .rd_en  (read_en),
      .rd_addr({read_slot, rd_beat}),
      .rd_data(read_beat_code),
      .wr_en  (wr_beat),
      .wr_addr({wr_slot, wr_index}),
      .wr_data(write_beat_code)
  );

  lpps_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(HDR_CODE_W)
  ) u_hdrs (
      .clk    (clk),
      .rd_en  (rd_start),
      .rd_addr(rd_slot),
      .rd_data(read_hdr_code),
      .wr_en  (wr_first),
      .wr_addr(wr_slot),
      .wr_data(write_hdr_code)
  );

  // Check
  wire [    BEAT_W-1:0] beat_data;
  wire [BEAT_ECC_W-1:0] beat_syndrome;
  wire                  beat_single;
  wire                  beat_double;
  wire [HDR_DATA_W-1:0] hdr_data;
  wire [ HDR_ECC_W-1:0] hdr_syndrome;
  wire                  hdr_single;
  wire                  hdr_double;

  lpps_secded_dec #(
      .DATA_W(BEAT_W),
      .ECC_W (BEAT_ECC_W)
  ) u_beat_dec (
      .code      (read_beat_code),
      .data      (beat_data),
      .syndrome  (beat_syndrome),
      .err_single(beat_single),
      .err_double(beat_double)
  );

  lpps_secded_dec #(
      .DATA_W(HDR_DATA_W),
      .ECC_W (HDR_ECC_W)
  ) u_hdr_dec (
      .code      (read_hdr_code),
      .data      (hdr_data),
      .syndrome  (hdr_syndrome),
      .err_single(hdr_single),
      .err_double(hdr_double)
  );

  // Entries with a failed body, cleared by the next cell written there
  reg  [DEPTH-1:0] marked_reg;
  reg              mark_read_reg;
  wire             beat_failed;

  assign beat_failed = check_valid && beat_double;

  always @(posedge clk) begin
    if (!rst_n) begin
      marked_reg <= {DEPTH{1'b0}};
    end else begin
      if (beat_failed) begin
        marked_reg[read_slot_reg] <= 1'b1;
      end
      if (wr_mark) begin
        marked_reg[wr_slot] <= 1'b1;
      end
      if (wr_first) begin
        marked_reg[wr_slot] <= 1'b0;
      end
    end
  end

  // The mark is read with every beat. A late error written with a beat is
  // marked before that beat can be read, so the serializer sees it in the
  // same frame.
  always @(posedge clk) begin
    if (read_en) begin
      mark_read_reg <= marked_reg[read_slot];
    end
  end

  // Error strobes
  reg ecc_corr_reg;
  reg ecc_uncorr_reg;
  reg ecc_fatal_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_corr_reg   <= 1'b0;
      ecc_uncorr_reg <= 1'b0;
      ecc_fatal_reg  <= 1'b0;
    end else begin
      ecc_corr_reg   <= (check_valid && beat_single) || (check_hdr && hdr_single);
      ecc_uncorr_reg <= beat_failed;
      ecc_fatal_reg  <= check_hdr && hdr_double;
    end
  end

  assign rd_data       = beat_data;
  assign rd_double     = beat_failed;
  assign rd_hdr        = hdr_data[`LPPS_HDR_W-1:0];
  assign rd_seq        = hdr_data[HDR_DATA_W-1:`LPPS_HDR_W];
  assign rd_hdr_double = check_hdr && hdr_double;
  assign rd_marked     = mark_read_reg;

  assign m_ecc_corr    = ecc_corr_reg;
  assign m_ecc_uncorr  = ecc_uncorr_reg;
  assign m_ecc_fatal   = ecc_fatal_reg;

  wire unused_syndromes;

  assign unused_syndromes = ^{beat_syndrome, hdr_syndrome};

endmodule
