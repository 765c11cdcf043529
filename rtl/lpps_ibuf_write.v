// Input buffer write side and dispatch offer
//
// Cells from the ingress are encoded into a two-entry skid FIFO and written to
// the cell store one per cycle, linking each cell to the one before it. At the
// last cell a descriptor is taken from its own pool and queued for the
// dispatcher. The dispatch result comes back exactly two cycles after the
// handshake, so a two-stage delay line supplies the fields it does not carry.
`include "lpps_defs.vh"

module lpps_ibuf_write #(
    parameter IBUF_CELLS = `LPPS_IBUF_CELLS,
    parameter IBUF_AW    = $clog2(IBUF_CELLS)
) (
    input wire clk,
    input wire rst_n,
    input wire buf_ready,

    input  wire                     s_cell_valid,
    output wire                     s_cell_ready,
    input  wire [ `LPPS_CELL_W-1:0] s_cell_data,
    input  wire                     s_cell_first,
    input  wire                     s_cell_last,
    input  wire [ `LPPS_PORT_W-1:0] s_cell_dest,
    input  wire [`LPPS_CLASS_W-1:0] s_cell_class,
    input  wire [  `LPPS_LEN_W-1:0] s_cell_len,
    input  wire [ `LPPS_BCNT_W-1:0] s_cell_bcnt,
    input  wire                     s_cell_err,

    output wire                         m_store_valid,
    input  wire                         m_store_accept,
    output wire [`LPPS_CELL_CODE_W-1:0] m_store_code,
    output wire                         m_store_link,
    output wire [          IBUF_AW-1:0] m_store_link_from,
    input  wire [          IBUF_AW-1:0] m_store_cell,

    output wire                     m_disp_valid,
    input  wire                     m_disp_ready,
    output wire [ `LPPS_PORT_W-1:0] m_disp_dest,
    output wire [`LPPS_CLASS_W-1:0] m_disp_class,
    output wire [  `LPPS_LEN_W-1:0] m_disp_len,
    output wire [      IBUF_AW-1:0] m_disp_tag,
    input  wire                     s_disp_valid,
    input  wire [ `LPPS_PORT_W-1:0] s_disp_dest,
    input  wire [`LPPS_CLASS_W-1:0] s_disp_class,
    input  wire [`LPPS_PLANE_W-1:0] s_disp_plane,
    input  wire [  `LPPS_SEQ_W-1:0] s_disp_seq,
    input  wire [      IBUF_AW-1:0] s_disp_tag,

    output wire                     m_append_valid,
    output wire [`LPPS_PLANE_W-1:0] m_append_plane,
    output wire [ `LPPS_PORT_W-1:0] m_append_dest,
    output wire [`LPPS_CLASS_W-1:0] m_append_class,
    output wire [  `LPPS_SEQ_W-1:0] m_append_seq,
    output wire [      IBUF_AW-1:0] m_append_desc,
    output wire [      IBUF_AW-1:0] m_append_cell,
    output wire [  `LPPS_LEN_W-1:0] m_append_len,
    output wire [ `LPPS_BCNT_W-1:0] m_append_bcnt,
    output wire                     m_append_err,
    output wire [ `LPPS_PORT_W-1:0] m_append_fanout,

    input  wire               s_desc_free_valid,
    input  wire [IBUF_AW-1:0] s_desc_free,
    output wire               desc_ready,
    output wire               desc_err_single,
    output wire               desc_err_double
);

  localparam CODE_W = `LPPS_CELL_CODE_W;
  localparam PORT_W = `LPPS_PORT_W;
  localparam CLASS_W = `LPPS_CLASS_W;
  localparam LEN_W = `LPPS_LEN_W;
  localparam BCNT_W = `LPPS_BCNT_W;
  localparam FANOUT_W = `LPPS_PORT_W;
  localparam DESC_CW = $clog2(IBUF_CELLS + 1);

  // Copies beyond the first, zero for a unicast packet
  localparam [FANOUT_W-1:0] UNICAST_FANOUT = {FANOUT_W{1'b0}};

  // Skid entry: {code, first, last, dest, class, len, bcnt, err}
  localparam SKID_W = CODE_W + 2 + PORT_W + CLASS_W + LEN_W + BCNT_W + 1;

  // Offered copy: {desc, first cell, dest, class, len, bcnt, err}
  localparam OFFER_W = 2 * IBUF_AW + PORT_W + CLASS_W + LEN_W + BCNT_W + 1;

  wire [ CODE_W-1:0] cell_code;
  wire [ SKID_W-1:0] skid_in;
  wire [ SKID_W-1:0] skid_out;
  wire               skid_ready;
  wire               skid_valid;
  wire [        1:0] unused_skid_count;
  wire               head_first;
  wire               head_last;
  wire [ PORT_W-1:0] head_dest;
  wire [CLASS_W-1:0] head_class;
  wire [  LEN_W-1:0] head_len;
  wire [ BCNT_W-1:0] head_bcnt;
  wire               head_err;
  wire               offer_ready;
  wire               desc_valid;
  wire [IBUF_AW-1:0] desc_index;
  wire [DESC_CW-1:0] unused_desc_count;
  wire               packet_done;
  wire [IBUF_AW-1:0] packet_first_cell;
  wire [OFFER_W-1:0] offer_in;
  wire [OFFER_W-1:0] offer_out;
  wire [        2:0] unused_offer_count;
  wire [IBUF_AW-1:0] offer_desc;
  wire [IBUF_AW-1:0] offer_cell;
  wire [  LEN_W-1:0] offer_len;
  wire [ BCNT_W-1:0] offer_bcnt;
  wire               offer_err;

  reg  [IBUF_AW-1:0] first_cell_reg;
  reg  [IBUF_AW-1:0] prev_cell_reg;

  reg  [IBUF_AW-1:0] delay_cell_reg     [0:1];
  reg  [  LEN_W-1:0] delay_len_reg      [0:1];
  reg  [ BCNT_W-1:0] delay_bcnt_reg     [0:1];
  reg  [        1:0] delay_err_reg;

  // Encode and skid
  lpps_secded_enc #(
      .DATA_W(`LPPS_CELL_W),
      .ECC_W (`LPPS_CELL_ECC_W)
  ) u_enc (
      .data(s_cell_data),
      .code(cell_code)
  );

  assign skid_in = {
    cell_code,
    s_cell_first,
    s_cell_last,
    s_cell_dest,
    s_cell_class,
    s_cell_len,
    s_cell_bcnt,
    s_cell_err
  };

  lpps_fifo #(
      .DEPTH(2),
      .WIDTH(SKID_W)
  ) u_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_cell_valid && buf_ready),
      .s_ready(skid_ready),
      .s_data (skid_in),
      .m_valid(skid_valid),
      .m_ready(m_store_accept),
      .m_data (skid_out),
      .count  (unused_skid_count)
  );

  // Nothing is taken before the free pools are up
  assign s_cell_ready = skid_ready && buf_ready;

  assign {m_store_code, head_first, head_last, head_dest, head_class, head_len, head_bcnt, head_err} =
      skid_out;

  // A last cell also needs a descriptor and room in the offer queue
  assign m_store_valid = skid_valid && (!head_last || (desc_valid && offer_ready));
  assign m_store_link = !head_first;
  assign m_store_link_from = prev_cell_reg;

  assign packet_done = m_store_accept && head_last;
  assign packet_first_cell = head_first ? m_store_cell : first_cell_reg;

  always @(posedge clk) begin
    if (m_store_accept) begin
      prev_cell_reg <= m_store_cell;
      if (head_first) begin
        first_cell_reg <= m_store_cell;
      end
    end
  end

  // Descriptors
  lpps_ibuf_free_pool #(
      .COUNT(IBUF_CELLS)
  ) u_desc_pool (
      .clk       (clk),
      .rst_n     (rst_n),
      .head_valid(desc_valid),
      .head_index(desc_index),
      .alloc     (packet_done),
      .free_valid(s_desc_free_valid),
      .free_index(s_desc_free),
      .free_count(unused_desc_count),
      .err_single(desc_err_single),
      .err_double(desc_err_double)
  );

  assign desc_ready = desc_valid;

  // Offer queue, which fills only while the dispatcher holds every copy back
  assign offer_in = {
    desc_index, packet_first_cell, head_dest, head_class, head_len, head_bcnt, head_err
  };

  lpps_fifo #(
      .DEPTH(4),
      .WIDTH(OFFER_W)
  ) u_offer (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(packet_done),
      .s_ready(offer_ready),
      .s_data (offer_in),
      .m_valid(m_disp_valid),
      .m_ready(m_disp_ready),
      .m_data (offer_out),
      .count  (unused_offer_count)
  );

  assign {offer_desc, offer_cell, m_disp_dest, m_disp_class, offer_len, offer_bcnt, offer_err} =
      offer_out;
  assign m_disp_len = offer_len;
  assign m_disp_tag = offer_desc;

  // Fields held for the dispatch result
  always @(posedge clk) begin
    delay_cell_reg[0] <= offer_cell;
    delay_len_reg[0]  <= offer_len;
    delay_bcnt_reg[0] <= offer_bcnt;
    delay_err_reg[0]  <= offer_err;
    delay_cell_reg[1] <= delay_cell_reg[0];
    delay_len_reg[1]  <= delay_len_reg[0];
    delay_bcnt_reg[1] <= delay_bcnt_reg[0];
    delay_err_reg[1]  <= delay_err_reg[0];
  end

  // Append to the flow and VOQ lists
  assign m_append_valid  = s_disp_valid;
  assign m_append_plane  = s_disp_plane;
  assign m_append_dest   = s_disp_dest;
  assign m_append_class  = s_disp_class;
  assign m_append_seq    = s_disp_seq;
  assign m_append_desc   = s_disp_tag;
  assign m_append_cell   = delay_cell_reg[1];
  assign m_append_len    = delay_len_reg[1];
  assign m_append_bcnt   = delay_bcnt_reg[1];
  assign m_append_err    = delay_err_reg[1];
  assign m_append_fanout = UNICAST_FANOUT;

endmodule
