// Input buffer write side and dispatch offer
//
// Cells from the ingress are encoded into a two-entry skid FIFO and written to
// the cell store one per cycle, linking each cell to the one before it. At the
// last cell the packet joins the offer queue, which holds every stored packet
// that still has copies to dispatch. The head packet is offered once per
// destination, lowest first, from an offer register, and every copy takes its
// own descriptor as it enters that register. The dispatch result comes two
// cycles after the handshake and is appended a cycle later, with the fields it
// lacks taken from a delay line.
`include "lpps_defs.vh"

module lpps_ibuf_write #(
    parameter NUM_PORTS  = `LPPS_NUM_PORTS,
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
    input  wire                     s_cell_mcast,
    input  wire [    NUM_PORTS-1:0] s_cell_dests,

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
    output wire                     m_disp_mcast,
    output wire [    NUM_PORTS-1:0] m_disp_dests,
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
    output wire [  `LPPS_LEN_W-1:0] m_append_len_less,
    output wire [ `LPPS_BCNT_W-1:0] m_append_bcnt,
    output wire                     m_append_err,
    output wire [ `LPPS_PORT_W-1:0] m_append_fanout,

    input  wire                         s_desc_free_valid,
    input  wire [          IBUF_AW-1:0] s_desc_free,
    output wire                         desc_ready,
    output wire                         table_err_single,
    output wire                         table_err_double,
    output wire [          IBUF_AW-1:0] table_err_addr,
    output wire [  `LPPS_ERR_SYN_W-1:0] table_err_syndrome,
    output wire [`LPPS_ERR_TABLE_W-1:0] table_err_table
);

  localparam CODE_W = `LPPS_CELL_CODE_W;
  localparam PORT_W = `LPPS_PORT_W;
  localparam CLASS_W = `LPPS_CLASS_W;
  localparam LEN_W = `LPPS_LEN_W;
  localparam BCNT_W = `LPPS_BCNT_W;
  localparam SYN_W = `LPPS_ERR_SYN_W;
  localparam FANOUT_W = `LPPS_PORT_W;
  localparam DESC_CW = $clog2(IBUF_CELLS + 1);
  localparam OFFER_CW = $clog2(IBUF_CELLS + 1);

  // Destinations of an offered packet, a bitmap unless multicast is left out
`ifdef LPPS_NO_MCAST
  localparam TARGET_W = PORT_W;
`else
  localparam TARGET_W = NUM_PORTS;
`endif

  // Skid entry: {code, first, last, dest, class, len, bcnt, err, mcast, dests}
  localparam SKID_W = CODE_W + 2 + PORT_W + CLASS_W + LEN_W + BCNT_W + 2 + NUM_PORTS;

  // Offer entry: {first cell, targets, mcast, class, len, bcnt, err}
  localparam OFFER_W = IBUF_AW + TARGET_W + 1 + CLASS_W + LEN_W + BCNT_W + 1;

  // The prefetch queue in flops keeps the offer going at one packet per cycle
  // while older packets come back from the offer RAM
  localparam PREFETCH_DEPTH = 4;
  localparam PREFETCH_CW = 3;
  localparam [PREFETCH_CW-1:0] PREFETCH_FULL = PREFETCH_DEPTH;
  localparam integer LAST_SLOT = IBUF_CELLS - 1;
  localparam [IBUF_AW-1:0] LAST_OFFER = LAST_SLOT[IBUF_AW-1:0];

  wire [     CODE_W-1:0] cell_code;
  wire [     SKID_W-1:0] skid_in;
  wire [     SKID_W-1:0] skid_out;
  wire                   skid_ready;
  wire                   skid_valid;
  wire [            1:0] unused_skid_count;
  wire                   head_first;
  wire                   head_last;
  wire [     PORT_W-1:0] head_dest;
  wire [    CLASS_W-1:0] head_class;
  wire [      LEN_W-1:0] head_len;
  wire [     BCNT_W-1:0] head_bcnt;
  wire                   head_err;
  wire                   head_mcast;
  wire [  NUM_PORTS-1:0] head_dests;
  wire [   TARGET_W-1:0] head_targets;
  wire                   packet_done;
  wire [    IBUF_AW-1:0] packet_first_cell;

  wire [    OFFER_W-1:0] offer_in;
  wire [    OFFER_W-1:0] offer_ram_data;
  wire [    OFFER_W-1:0] offer_out;
  wire                   offer_valid;
  wire                   unused_prefetch_ready;
  wire [PREFETCH_CW-1:0] prefetch_count;
  wire                   prefetch_room;
  wire                   prefetch_push;
  wire                   prefetch_pop;
  wire                   offer_bypass;
  wire                   offer_ram_write;
  reg                    offer_write_reg;
  reg  [    OFFER_W-1:0] offer_write_data_reg;
  wire                   offer_ram_read;
  wire [    IBUF_AW-1:0] offer_wr_ptr_next;
  wire [    IBUF_AW-1:0] offer_rd_ptr_next;
  wire [   OFFER_CW-1:0] offer_count_next;
  wire [    IBUF_AW-1:0] offer_cell;
  wire [   TARGET_W-1:0] offer_targets;
  wire [    CLASS_W-1:0] offer_class;
  wire [   FANOUT_W-1:0] offer_fanout;
  wire                   offer_mcast;
  wire [      LEN_W-1:0] offer_len;
  wire [     BCNT_W-1:0] offer_bcnt;
  wire                   offer_err;

  wire                   copy_last;
  wire [     PORT_W-1:0] offer_dest;
  wire [  NUM_PORTS-1:0] offer_dests;
  wire                   offer_copy_mcast;
  wire                   offer_ready;
  wire                   offer_load;
  wire                   handshake;
  wire                   desc_valid;
  wire [    IBUF_AW-1:0] desc_index;
  wire                   unused_desc_fresh;
  wire [    DESC_CW-1:0] unused_desc_count;
  wire                   desc_err_single;
  wire                   desc_err_double;
  wire [    IBUF_AW-1:0] desc_err_addr;
  wire [      SYN_W-1:0] desc_err_syndrome;
  wire                   offer_err_single;
  wire                   offer_err_double;
  wire [    IBUF_AW-1:0] offer_err_addr;
  wire [      SYN_W-1:0] offer_err_syndrome;
  wire                   desc_reported;

  reg  [    IBUF_AW-1:0] first_cell_reg;
  reg  [    IBUF_AW-1:0] prev_cell_reg;
  reg  [    IBUF_AW-1:0] offer_wr_ptr_reg;
  reg  [    IBUF_AW-1:0] offer_rd_ptr_reg;
  reg  [   OFFER_CW-1:0] offer_count_reg;
  reg                    offer_inflight_reg;

  reg                    disp_valid_reg;
  reg  [     PORT_W-1:0] disp_dest_reg;
  reg  [    CLASS_W-1:0] disp_class_reg;
  reg  [      LEN_W-1:0] disp_len_reg;
  reg  [    IBUF_AW-1:0] disp_tag_reg;
  reg                    disp_mcast_reg;
  reg  [  NUM_PORTS-1:0] disp_dests_reg;
  reg  [    IBUF_AW-1:0] disp_cell_reg;
  reg  [     BCNT_W-1:0] disp_bcnt_reg;
  reg                    disp_err_reg;
  reg  [   FANOUT_W-1:0] disp_fanout_reg;

  reg  [    IBUF_AW-1:0] delay_cell_reg        [0:1];
  reg  [      LEN_W-1:0] delay_len_reg         [0:1];
  reg  [     BCNT_W-1:0] delay_bcnt_reg        [0:1];
  reg  [            1:0] delay_err_reg;
  reg  [   FANOUT_W-1:0] delay_fanout_reg      [0:1];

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
    s_cell_err,
    s_cell_mcast,
    s_cell_dests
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

  assign {m_store_code, head_first, head_last, head_dest, head_class, head_len, head_bcnt,
          head_err, head_mcast, head_dests} = skid_out;

  // The offer queue has a place for every packet the buffer can hold, so the
  // last cell never waits for it
  assign m_store_valid = skid_valid;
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

  // Destinations. A unicast packet is a bitmap with one bit set.
`ifdef LPPS_NO_MCAST
  assign head_targets = head_dest;

  wire unused_multicast;
  assign unused_multicast = |{1'b0, head_mcast, head_dests};
`else
  assign head_targets = head_mcast ? head_dests : ({{(NUM_PORTS - 1) {1'b0}}, 1'b1} << head_dest);
`endif

  // Offer queue
  assign offer_in = {
    packet_first_cell, head_targets, head_mcast, head_class, head_len, head_bcnt, head_err
  };

  // A new packet goes straight to the prefetch queue only while nothing older
  // is in the RAM. A RAM read is issued only when its word will find room
  // even if nothing is popped, which keeps the late handshake off its path.
  assign prefetch_pop = offer_load && copy_last;
  assign prefetch_room = ({1'b0, prefetch_count} + {{PREFETCH_CW{1'b0}}, offer_inflight_reg}) <
      {1'b0, PREFETCH_FULL};
  assign offer_bypass = packet_done && (offer_count_reg == {OFFER_CW{1'b0}}) &&
      !offer_write_reg && !offer_inflight_reg && (prefetch_count != PREFETCH_FULL);
  assign prefetch_push = offer_inflight_reg || offer_bypass;
  assign offer_ram_write = packet_done && !offer_bypass;
  assign offer_ram_read = (offer_count_reg != {OFFER_CW{1'b0}}) && prefetch_room;

  // The store of the last cell comes late in the cycle, behind the bank
  // steering, so the RAM write is registered and counted when it lands
  assign offer_wr_ptr_next = (offer_wr_ptr_reg == LAST_OFFER) ? {IBUF_AW{1'b0}} :
      offer_wr_ptr_reg + 1'b1;
  assign offer_rd_ptr_next = (offer_rd_ptr_reg == LAST_OFFER) ? {IBUF_AW{1'b0}} :
      offer_rd_ptr_reg + 1'b1;
  assign offer_count_next = offer_count_reg + {{(OFFER_CW - 1) {1'b0}}, offer_write_reg} -
      {{(OFFER_CW - 1) {1'b0}}, offer_ram_read};

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_wr_ptr_reg   <= {IBUF_AW{1'b0}};
      offer_rd_ptr_reg   <= {IBUF_AW{1'b0}};
      offer_count_reg    <= {OFFER_CW{1'b0}};
      offer_inflight_reg <= 1'b0;
      offer_write_reg    <= 1'b0;
    end else begin
      offer_write_reg <= offer_ram_write;
      if (offer_write_reg) begin
        offer_wr_ptr_reg <= offer_wr_ptr_next;
      end
      if (offer_ram_read) begin
        offer_rd_ptr_reg <= offer_rd_ptr_next;
      end
      offer_count_reg    <= offer_count_next;
      offer_inflight_reg <= offer_ram_read;
    end
  end

  always @(posedge clk) begin
    if (offer_ram_write) begin
      offer_write_data_reg <= offer_in;
    end
  end

  lpps_ecc_table #(
      .DEPTH     (IBUF_CELLS),
      .WIDTH     (OFFER_W),
      .READ_FLAGS(1)
  ) u_offer_ram (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_en          (offer_ram_read),
      .rd_addr        (offer_rd_ptr_reg),
      .rd_data        (offer_ram_data),
      .rd_err_single  (offer_err_single),
      .rd_err_double  (offer_err_double),
      .rd_err_addr    (offer_err_addr),
      .rd_err_syndrome(offer_err_syndrome),
      .wr_en          (offer_write_reg),
      .wr_addr        (offer_wr_ptr_reg),
      .wr_data        (offer_write_data_reg)
  );

  lpps_fifo #(
      .DEPTH(PREFETCH_DEPTH),
      .WIDTH(OFFER_W)
  ) u_prefetch (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(prefetch_push),
      .s_ready(unused_prefetch_ready),
      .s_data (offer_inflight_reg ? offer_ram_data : offer_in),
      .m_valid(offer_valid),
      .m_ready(prefetch_pop),
      .m_data (offer_out),
      .count  (prefetch_count)
  );

  assign {offer_cell, offer_targets, offer_mcast, offer_class, offer_len, offer_bcnt,
          offer_err} = offer_out;

  // Descriptors, one per copy
  lpps_ibuf_free_pool #(
      .COUNT(IBUF_CELLS)
  ) u_desc_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .head_valid  (desc_valid),
      .head_index  (desc_index),
      .head_fresh  (unused_desc_fresh),
      .alloc       (offer_load),
      .free_valid  (s_desc_free_valid),
      .free_index  (s_desc_free),
      .free_count  (unused_desc_count),
      .err_single  (desc_err_single),
      .err_double  (desc_err_double),
      .err_addr    (desc_err_addr),
      .err_syndrome(desc_err_syndrome)
  );

  assign desc_ready = desc_valid;

  // Copies of the head packet
`ifdef LPPS_NO_MCAST
  assign copy_last    = 1'b1;
  assign offer_dest   = offer_targets;
  assign offer_dests  = {NUM_PORTS{1'b0}};
  assign offer_copy_mcast = 1'b0;
  assign offer_fanout = {FANOUT_W{1'b0}};

  wire unused_offer_mcast;
  assign unused_offer_mcast = offer_mcast;
`else
  reg  [NUM_PORTS-1:0] sent_reg;
  reg  [   PORT_W-1:0] lowest_dest;
  reg  [ FANOUT_W:0] copies;
  wire [NUM_PORTS-1:0] remaining;
  wire [NUM_PORTS-1:0] lowest;
  integer dest;

  assign remaining = offer_targets & ~sent_reg;
  assign lowest = remaining & (~remaining + 1'b1);
  assign copy_last = ((remaining & ~lowest) == {NUM_PORTS{1'b0}});

  always @(*) begin
    lowest_dest = {PORT_W{1'b0}};
    copies = {(FANOUT_W + 1) {1'b0}};
    for (dest = 0; dest < NUM_PORTS; dest = dest + 1) begin
      if (lowest[dest]) begin
        lowest_dest = lowest_dest | dest[PORT_W-1:0];
      end
      copies = copies + {{FANOUT_W{1'b0}}, offer_targets[dest]};
    end
  end

  // Copies beyond the first, 0 for a unicast packet
  assign offer_fanout = copies[FANOUT_W-1:0] - 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      sent_reg <= {NUM_PORTS{1'b0}};
    end else if (offer_load) begin
      sent_reg <= copy_last ? {NUM_PORTS{1'b0}} : (sent_reg | lowest);
    end
  end

  assign offer_dest = lowest_dest;
  assign offer_dests = remaining;
  assign offer_copy_mcast = offer_mcast;
`endif

  // Offer register. The dispatcher sees the copy straight from flops, so the
  // prefetch select and the destination pick stay inside this unit. A copy is
  // loaded when the register is empty or handed over in the same cycle, which
  // keeps one copy per cycle.
  assign offer_ready = offer_valid && desc_valid;
  assign handshake   = disp_valid_reg && m_disp_ready;
  assign offer_load  = offer_ready && (!disp_valid_reg || m_disp_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      disp_valid_reg <= 1'b0;
    end else if (offer_load) begin
      disp_valid_reg <= 1'b1;
    end else if (handshake) begin
      disp_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (offer_load) begin
      disp_dest_reg   <= offer_dest;
      disp_class_reg  <= offer_class;
      disp_len_reg    <= offer_len;
      disp_tag_reg    <= desc_index;
      disp_mcast_reg  <= offer_copy_mcast;
      disp_dests_reg  <= offer_dests;
      disp_cell_reg   <= offer_cell;
      disp_bcnt_reg   <= offer_bcnt;
      disp_err_reg    <= offer_err;
      disp_fanout_reg <= offer_fanout;
    end
  end

  assign m_disp_valid = disp_valid_reg;
  assign m_disp_dest  = disp_dest_reg;
  assign m_disp_class = disp_class_reg;
  assign m_disp_len   = disp_len_reg;
  assign m_disp_tag   = disp_tag_reg;
  assign m_disp_mcast = disp_mcast_reg;
  assign m_disp_dests = disp_dests_reg;

  // Fields held for the dispatch result
  always @(posedge clk) begin
    delay_cell_reg[0]   <= disp_cell_reg;
    delay_len_reg[0]    <= disp_len_reg;
    delay_bcnt_reg[0]   <= disp_bcnt_reg;
    delay_err_reg[0]    <= disp_err_reg;
    delay_fanout_reg[0] <= disp_fanout_reg;
    delay_cell_reg[1]   <= delay_cell_reg[0];
    delay_len_reg[1]    <= delay_len_reg[0];
    delay_bcnt_reg[1]   <= delay_bcnt_reg[0];
    delay_err_reg[1]    <= delay_err_reg[0];
    delay_fanout_reg[1] <= delay_fanout_reg[0];
  end

  // Append to the flow and VOQ lists. The dispatch result is registered on
  // entry, and the lists decode their own selects from it into flops, so
  // nothing wide lies between these registers and theirs.
  reg                     append_valid_reg;
  reg [`LPPS_PLANE_W-1:0] append_plane_reg;
  reg [       PORT_W-1:0] append_dest_reg;
  reg [      CLASS_W-1:0] append_class_reg;
  reg [  `LPPS_SEQ_W-1:0] append_seq_reg;
  reg [      IBUF_AW-1:0] append_desc_reg;
  reg [      IBUF_AW-1:0] append_cell_reg;
  reg [        LEN_W-1:0] append_len_reg;
  reg [        LEN_W-1:0] append_len_less_reg;
  reg [       BCNT_W-1:0] append_bcnt_reg;
  reg                     append_err_reg;
  reg [     FANOUT_W-1:0] append_fanout_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      append_valid_reg <= 1'b0;
    end else begin
      append_valid_reg <= s_disp_valid;
    end
  end

  always @(posedge clk) begin
    if (s_disp_valid) begin
      append_plane_reg  <= s_disp_plane;
      append_dest_reg   <= s_disp_dest;
      append_class_reg  <= s_disp_class;
      append_seq_reg    <= s_disp_seq;
      append_desc_reg   <= s_disp_tag;
      append_cell_reg   <= delay_cell_reg[1];
      append_len_reg    <= delay_len_reg[1];
      append_len_less_reg <= delay_len_reg[1] - 1'b1;
      append_bcnt_reg   <= delay_bcnt_reg[1];
      append_err_reg    <= delay_err_reg[1];
      append_fanout_reg <= delay_fanout_reg[1];
    end
  end

  assign m_append_valid = append_valid_reg;
  assign m_append_plane = append_plane_reg;
  assign m_append_dest = append_dest_reg;
  assign m_append_class = append_class_reg;
  assign m_append_seq = append_seq_reg;
  assign m_append_desc = append_desc_reg;
  assign m_append_cell = append_cell_reg;
  assign m_append_len = append_len_reg;
  assign m_append_len_less = append_len_less_reg;
  assign m_append_bcnt = append_bcnt_reg;
  assign m_append_err = append_err_reg;
  assign m_append_fanout = append_fanout_reg;

  // Side-table errors, uncorrectable first, then the descriptor list
  assign table_err_single = desc_err_single || offer_err_single;
  assign table_err_double = desc_err_double || offer_err_double;
  assign desc_reported = desc_err_double || (desc_err_single && !offer_err_double);
  assign table_err_addr = desc_reported ? desc_err_addr : offer_err_addr;
  assign table_err_syndrome = desc_reported ? desc_err_syndrome : offer_err_syndrome;
  assign table_err_table = desc_reported ? `LPPS_TABLE_FREE_RING : `LPPS_TABLE_OFFER;

endmodule
