// Link transmitter replay buffer
//
// Cell beats are kept with SECDED in a 1R1W table of DEPTH x 4 beats, and the
// header with its frame number in a second, shallow table. A frame read takes
// the four beats in four cycles and stages the corrected cell in frame_data,
// so the whole cell, and any double-bit error in it, is known one cycle after
// the read of beat 3. The staging register is read by the serializer while the
// next frame refills it, each beat one cycle ahead of its overwrite.
`include "lpps_defs.vh"

module lpps_link_tx_store #(
    parameter DEPTH  = `LPPS_LINK_DEPTH,
    parameter SLOT_W = $clog2(DEPTH)
) (
    input wire clk,
    input wire rst_n,

    input  wire                    s_valid,
    input  wire                    s_sop,
    input  wire [`LPPS_BEAT_W-1:0] s_data,
    input  wire [ `LPPS_HDR_W-1:0] s_hdr,

    input  wire [`LPPS_LINK_SEQ_W-1:0] wr_seq,
    output wire                        wr_done,

    input wire                        rd_start,
    input wire [          SLOT_W-1:0] rd_slot,

    output wire [    `LPPS_CELL_W-1:0] frame_data,
    output wire [     `LPPS_HDR_W-1:0] frame_hdr,
    output wire [`LPPS_LINK_SEQ_W-1:0] frame_seq,
    output wire                        frame_body_err,
    output wire                        frame_hdr_err,

    output wire m_ecc_corr,
    output wire m_ecc_uncorr,
    output wire m_ecc_fatal
);

  localparam BEATS = `LPPS_BEATS_PER_CELL;
  localparam [1:0] LAST_BEAT = 2'd3;
  localparam BEAT_W = `LPPS_BEAT_W;
  localparam BEAT_ECC_W = 9;
  localparam BEAT_CODE_W = BEAT_W + BEAT_ECC_W;
  localparam HDR_DATA_W = `LPPS_HDR_W + `LPPS_LINK_SEQ_W;
  localparam HDR_ECC_W = 7;
  localparam HDR_CODE_W = HDR_DATA_W + HDR_ECC_W;

  // Write side
  reg  [              1:0] write_beat_reg;
  wire [              1:0] write_beat;
  wire [      SLOT_W-1:0] write_slot;
  wire [  BEAT_CODE_W-1:0] write_beat_code;
  wire [   HDR_CODE_W-1:0] write_hdr_code;

  assign write_beat = s_sop ? 2'd0 : write_beat_reg;
  assign write_slot = wr_seq[SLOT_W-1:0];
  assign wr_done    = s_valid && (write_beat == LAST_BEAT);

  always @(posedge clk) begin
    if (!rst_n) begin
      write_beat_reg <= 2'd0;
    end else if (s_valid) begin
      write_beat_reg <= write_beat + 2'd1;
    end
  end

  lpps_secded_enc #(
      .DATA_W(BEAT_W),
      .ECC_W (BEAT_ECC_W)
  ) u_beat_enc (
      .data(s_data),
      .code(write_beat_code)
  );

  lpps_secded_enc #(
      .DATA_W(HDR_DATA_W),
      .ECC_W (HDR_ECC_W)
  ) u_hdr_enc (
      .data({wr_seq, s_hdr}),
      .code(write_hdr_code)
  );

  // Read sequence, one beat a cycle
  reg                 read_busy_reg;
  reg  [         1:0] read_beat_reg;
  reg  [  SLOT_W-1:0] read_slot_reg;
  wire                read_en;
  wire [         1:0] read_beat;
  wire [  SLOT_W-1:0] read_slot;
  reg                 decode_valid_reg;
  reg  [         1:0] decode_beat_reg;
  reg                 decode_hdr_reg;

  assign read_en   = rd_start || read_busy_reg;
  assign read_beat = rd_start ? 2'd0 : read_beat_reg;
  assign read_slot = rd_start ? rd_slot : read_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_busy_reg    <= 1'b0;
      read_beat_reg    <= 2'd0;
      decode_valid_reg <= 1'b0;
      decode_beat_reg  <= 2'd0;
      decode_hdr_reg   <= 1'b0;
    end else begin
      read_busy_reg    <= read_en && (read_beat != LAST_BEAT);
      read_beat_reg    <= read_beat + 2'd1;
      decode_valid_reg <= read_en;
      decode_beat_reg  <= read_beat;
      decode_hdr_reg   <= rd_start;
    end
  end

  always @(posedge clk) begin
    if (rd_start) begin
      read_slot_reg <= rd_slot;
    end
  end

  // Tables
  wire [BEAT_CODE_W-1:0] read_beat_code;
  wire [ HDR_CODE_W-1:0] read_hdr_code;

  lpps_ram_1r1w #(
      .DEPTH(DEPTH * BEATS),
      .WIDTH(BEAT_CODE_W)
  ) u_beats (
      .clk    (clk),
      .rd_en  (read_en),
      .rd_addr({read_slot, read_beat}),
      .rd_data(read_beat_code),
      .wr_en  (s_valid),
      .wr_addr({write_slot, write_beat}),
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
      .wr_en  (s_valid && s_sop),
      .wr_addr(write_slot),
      .wr_data(write_hdr_code)
  );

  // Check and stage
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

  reg  [`LPPS_CELL_W-1:0] frame_data_reg;
  reg  [  HDR_DATA_W-1:0] frame_hdr_reg;
  reg                     hdr_err_reg;
  reg                     body_err_reg;
  reg                     ecc_corr_reg;
  reg                     ecc_uncorr_reg;
  reg                     ecc_fatal_reg;
  wire                    beat_double_valid;

  assign beat_double_valid = decode_valid_reg && beat_double;

  always @(posedge clk) begin
    if (decode_valid_reg) begin
      frame_data_reg[decode_beat_reg*BEAT_W+:BEAT_W] <= beat_data;
    end
    if (decode_hdr_reg) begin
      frame_hdr_reg <= hdr_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hdr_err_reg    <= 1'b0;
      body_err_reg   <= 1'b0;
      ecc_corr_reg   <= 1'b0;
      ecc_uncorr_reg <= 1'b0;
      ecc_fatal_reg  <= 1'b0;
    end else begin
      if (decode_hdr_reg) begin
        hdr_err_reg  <= hdr_double;
        body_err_reg <= beat_double_valid;
      end else if (beat_double_valid) begin
        body_err_reg <= 1'b1;
      end
      ecc_corr_reg   <= (decode_valid_reg && beat_single) || (decode_hdr_reg && hdr_single);
      ecc_uncorr_reg <= beat_double_valid;
      ecc_fatal_reg  <= decode_hdr_reg && hdr_double;
    end
  end

  // A double-bit error in beat 3 counts in the cycle it is read
  assign frame_data     = frame_data_reg;
  assign frame_hdr      = frame_hdr_reg[`LPPS_HDR_W-1:0];
  assign frame_seq      = frame_hdr_reg[HDR_DATA_W-1:`LPPS_HDR_W];
  assign frame_body_err = body_err_reg || beat_double_valid;
  assign frame_hdr_err  = hdr_err_reg;

  assign m_ecc_corr     = ecc_corr_reg;
  assign m_ecc_uncorr   = ecc_uncorr_reg;
  assign m_ecc_fatal    = ecc_fatal_reg;

  wire unused_syndromes;

  assign unused_syndromes = ^{beat_syndrome, hdr_syndrome};

endmodule
