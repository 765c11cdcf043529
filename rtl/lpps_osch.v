// Output scheduler of one plane output
//
// Picks one crosspoint of its column per slot by a single round-robin pointer
// that moves one past the input served, and streams that cell's beats
// through the column mux into the output register. We arbitrate one cycle
// early, in the last read phase of the slot, and count a beat 0 arriving in
// that cycle as held. The grant is then already a flop when the first beat is
// read, which keeps the arbiter out of the mux path.
//
// Deep crosspoints give their words a cycle after the read, with check bits,
// and we check the column word on its way into the output register. Beat 0
// then leaves three cycles after the pick, which the lane room of the die
// build allows for.
`include "lpps_defs.vh"

module lpps_osch #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter PLANE_INDEX = 0,
    parameter XP_CELLS    = `LPPS_XP_CELLS_SINGLE,
    parameter DATA_W      = `LPPS_BEAT_W,
    parameter HDR_W       = `LPPS_HDR_W
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire [`LPPS_PHASE_W-1:0] slot_phase,
    input wire                     s_flush,
    input wire                     s_room,

    input wire [       NUM_PORTS-1:0] s_request,
    input wire [NUM_PORTS*DATA_W-1:0] s_data,
    input wire [ NUM_PORTS*HDR_W-1:0] s_hdr,

    output wire [NUM_PORTS-1:0] m_read,
    output wire [NUM_PORTS-1:0] m_take,
    output wire [NUM_PORTS-1:0] m_done,
    output wire [NUM_PORTS-1:0] m_credit,

    output wire                    m_valid,
    output wire                    m_sop,
    output wire [`LPPS_BEAT_W-1:0] m_data,
    output wire [ `LPPS_HDR_W-1:0] m_hdr,
    output wire                    m_idle,

    output wire m_ecc_corr,
    output wire m_ecc_uncorr,
    output wire m_ecc_fatal
);

  localparam IW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam integer BEATS = `LPPS_BEATS_PER_CELL;
  localparam integer FIRST_PHASE_INT = (PLANE_INDEX + 4) % BEATS;
  localparam integer LAST_PHASE_INT = (PLANE_INDEX + 3) % BEATS;
  localparam [`LPPS_PHASE_W-1:0] FIRST_PHASE = FIRST_PHASE_INT[`LPPS_PHASE_W-1:0];
  localparam [`LPPS_PHASE_W-1:0] LAST_PHASE = LAST_PHASE_INT[`LPPS_PHASE_W-1:0];

  reg                  active_reg;
  reg  [NUM_PORTS-1:0] select_reg;
  reg  [       IW-1:0] select_index_reg;

  wire                 read_first;
  wire                 read_last;
  wire                 arb_rst_n;
  wire                 decide;
  wire [NUM_PORTS-1:0] grant;
  wire [       IW-1:0] grant_index;
  wire                 grant_valid;

  assign read_first = (slot_phase == FIRST_PHASE);
  assign read_last  = (slot_phase == LAST_PHASE);

  // A decision needs lane room; without it the pointer stays put
  assign decide     = read_last && s_room;
  assign arb_rst_n  = rst_n && !s_flush;

  // Column arbiter
  lpps_rr_arb #(
      .N (NUM_PORTS),
      .IW(IW)
  ) u_arb (
      .clk        (clk),
      .rst_n      (arb_rst_n),
      .req        (s_request),
      .advance    (decide),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // Selected crosspoint for the next slot
  always @(posedge clk) begin
    if (!rst_n || s_flush) begin
      active_reg       <= 1'b0;
      select_reg       <= {NUM_PORTS{1'b0}};
      select_index_reg <= {IW{1'b0}};
    end else if (read_last) begin
      active_reg       <= grant_valid && s_room;
      select_reg       <= grant;
      select_index_reg <= grant_index;
    end
  end

  assign m_read = select_reg & {NUM_PORTS{active_reg}};
  assign m_take = select_reg & {NUM_PORTS{active_reg && read_first}};
  assign m_done = select_reg & {NUM_PORTS{active_reg && read_last}};

  generate
    if (XP_CELLS == 2) begin : g_flop_path
      reg [   NUM_PORTS-1:0] credit_reg;
      reg                    valid_reg;
      reg                    sop_reg;
      reg [`LPPS_BEAT_W-1:0] data_reg;
      reg [ `LPPS_HDR_W-1:0] hdr_reg;

      // Credit return, the cycle after the take
      always @(posedge clk) begin
        if (!rst_n || s_flush) begin
          credit_reg <= {NUM_PORTS{1'b0}};
        end else begin
          credit_reg <= m_take;
        end
      end

      // Output register
      always @(posedge clk) begin
        if (!rst_n || s_flush) begin
          valid_reg <= 1'b0;
          sop_reg   <= 1'b0;
        end else begin
          valid_reg <= active_reg;
          sop_reg   <= active_reg && read_first;
        end
      end

      always @(posedge clk) begin
        if (active_reg) begin
          data_reg <= s_data[select_index_reg*`LPPS_BEAT_W+:`LPPS_BEAT_W];
        end
        if (active_reg && read_first) begin
          hdr_reg <= s_hdr[select_index_reg*`LPPS_HDR_W+:`LPPS_HDR_W];
        end
      end

      assign m_credit     = credit_reg;
      assign m_valid      = valid_reg;
      assign m_sop        = sop_reg;
      assign m_data       = data_reg;
      assign m_hdr        = hdr_reg;
      assign m_idle       = !active_reg && !valid_reg;
      assign m_ecc_corr   = 1'b0;
      assign m_ecc_uncorr = 1'b0;
      assign m_ecc_fatal  = 1'b0;

    end else begin : g_ram_path
      localparam DATA_ECC_W = DATA_W - `LPPS_BEAT_W;
      localparam HDR_ECC_W = HDR_W - `LPPS_HDR_W;

      // Crosspoint word, a cycle after its read
      reg                     ram_valid_reg;
      reg                     ram_sop_reg;
      reg  [          IW-1:0] ram_index_reg;

      reg                     valid_reg;
      reg                     sop_reg;
      reg  [`LPPS_BEAT_W-1:0] data_reg;
      reg  [ `LPPS_HDR_W-1:0] hdr_reg;
      reg  [   NUM_PORTS-1:0] credit_reg;
      reg                     corr_reg;
      reg                     uncorr_reg;
      reg                     fatal_reg;

      wire [      DATA_W-1:0] beat_code;
      wire [       HDR_W-1:0] hdr_code;
      wire [`LPPS_BEAT_W-1:0] beat_data;
      wire [  DATA_ECC_W-1:0] beat_syndrome;
      wire                    beat_single;
      wire                    beat_double;
      wire [ `LPPS_HDR_W-1:0] cell_hdr;
      wire [   HDR_ECC_W-1:0] hdr_syndrome;
      wire                    hdr_single;
      wire                    hdr_double;
      wire                    unused_syndromes;

      always @(posedge clk) begin
        if (!rst_n || s_flush) begin
          ram_valid_reg <= 1'b0;
          ram_sop_reg   <= 1'b0;
        end else begin
          ram_valid_reg <= active_reg;
          ram_sop_reg   <= active_reg && read_first;
        end
      end

      always @(posedge clk) begin
        ram_index_reg <= select_index_reg;
      end

      // Column mux and word check
      assign beat_code = s_data[ram_index_reg*DATA_W+:DATA_W];
      assign hdr_code  = s_hdr[ram_index_reg*HDR_W+:HDR_W];

      lpps_secded_dec #(
          .DATA_W(`LPPS_BEAT_W),
          .ECC_W (DATA_ECC_W)
      ) u_beat_dec (
          .code      (beat_code),
          .data      (beat_data),
          .syndrome  (beat_syndrome),
          .err_single(beat_single),
          .err_double(beat_double)
      );

      lpps_secded_dec #(
          .DATA_W(`LPPS_HDR_W),
          .ECC_W (HDR_ECC_W)
      ) u_hdr_dec (
          .code      (hdr_code),
          .data      (cell_hdr),
          .syndrome  (hdr_syndrome),
          .err_single(hdr_single),
          .err_double(hdr_double)
      );

      assign unused_syndromes = ^{beat_syndrome, hdr_syndrome};

      // Output register
      always @(posedge clk) begin
        if (!rst_n || s_flush) begin
          valid_reg  <= 1'b0;
          sop_reg    <= 1'b0;
          credit_reg <= {NUM_PORTS{1'b0}};
        end else begin
          valid_reg  <= ram_valid_reg;
          sop_reg    <= ram_sop_reg;
          credit_reg <= {NUM_PORTS{1'b0}};
          if (ram_sop_reg) begin
            credit_reg[ram_index_reg] <= 1'b1;
          end
        end
      end

      // A double-bit error in beat 0 or the header marks the cell. One in a
      // later beat comes after the header has left, so its uncorrectable
      // strobe goes out beside the beat and the link transmitter marks the
      // cell. Only a header error is fatal.
      always @(posedge clk) begin
        if (ram_valid_reg) begin
          data_reg <= beat_data;
        end
        if (ram_sop_reg) begin
          hdr_reg                <= cell_hdr;
          hdr_reg[`LPPS_HDR_ERR] <= cell_hdr[`LPPS_HDR_ERR] || beat_double || hdr_double;
        end
      end

      // Error strobes beside the beat they belong to
      always @(posedge clk) begin
        if (!rst_n || s_flush) begin
          corr_reg   <= 1'b0;
          uncorr_reg <= 1'b0;
          fatal_reg  <= 1'b0;
        end else begin
          corr_reg   <= (ram_valid_reg && beat_single) || (ram_sop_reg && hdr_single);
          uncorr_reg <= ram_valid_reg && beat_double;
          fatal_reg  <= ram_sop_reg && hdr_double;
        end
      end

      assign m_credit     = credit_reg;
      assign m_valid      = valid_reg;
      assign m_sop        = sop_reg;
      assign m_data       = data_reg;
      assign m_hdr        = hdr_reg;
      assign m_idle       = !active_reg && !ram_valid_reg && !valid_reg;
      assign m_ecc_corr   = corr_reg;
      assign m_ecc_uncorr = uncorr_reg;
      assign m_ecc_fatal  = fatal_reg;
    end
  endgenerate

endmodule
