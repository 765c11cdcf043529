// Free-cell list of one egress cell-store bank
`include "lpps_defs.vh"

// Free cells are handed out from a two-entry queue in flops. After reset the
// queue is filled from a counter that walks the cells never used, so the
// bank is usable at once with no clearing pass. Freed cells go into a ring in
// a side table and are read back into the queue once the counter has run out.
module lpps_reasm_free #(
    parameter CELLS = 1024,
    parameter AW    = $clog2(CELLS)
) (
    input wire clk,
    input wire rst_n,

    output wire          m_valid,
    input  wire          m_ready,
    output wire [AW-1:0] m_addr,

    input wire          s_valid,
    input wire [AW-1:0] s_addr,

    output wire [AW:0] count,

    output wire                       m_err_single,
    output wire                       m_err_double,
    output wire [             AW-1:0] m_err_addr,
    output wire [`LPPS_ERR_SYN_W-1:0] m_err_syndrome
);

  localparam CW = AW + 1;
  localparam integer CELL_COUNT = CELLS;
  localparam [CW-1:0] ALL_CELLS = CELL_COUNT[CW-1:0];
  localparam [1:0] QUEUE_DEPTH = 2'd2;

  // Unused cells, then the ring
  reg  [CW-1:0] fresh_reg;
  reg  [AW-1:0] ring_write_reg;
  reg  [AW-1:0] ring_read_reg;
  reg  [CW-1:0] ring_count_reg;
  reg           ring_pending_reg;
  reg           push_valid_reg;
  reg  [AW-1:0] push_addr_reg;

  // Output queue
  reg  [AW-1:0] queue_head_reg;
  reg  [AW-1:0] queue_tail_reg;
  reg  [   1:0] queue_count_reg;

  reg  [CW-1:0] count_reg;

  wire          take;
  wire          fresh_left;
  wire [   1:0] queue_after_take;
  wire          fill_fresh;
  wire          fill;
  wire [AW-1:0] fill_addr;
  wire          ring_read;
  wire [AW-1:0] ring_data;
  wire          ring_single;
  wire          ring_double;
  reg  [AW-1:0] ring_index_reg;

  assign take = m_valid && m_ready;
  assign fresh_left = (fresh_reg != ALL_CELLS);
  assign queue_after_take = queue_count_reg - {1'b0, take};

  // Queue refill
  assign fill_fresh = fresh_left && (queue_after_take != QUEUE_DEPTH);
  assign fill = fill_fresh || ring_pending_reg;
  assign fill_addr = ring_pending_reg ? ring_data : fresh_reg[AW-1:0];

  // A ring read lands in the queue next cycle, so it must find room there
  // after the read already on its way.
  assign ring_read        = !fresh_left && (ring_count_reg != {CW{1'b0}}) &&
      ((queue_after_take + {1'b0, ring_pending_reg}) < QUEUE_DEPTH);

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg        <= {CW{1'b0}};
      ring_write_reg   <= {AW{1'b0}};
      ring_read_reg    <= {AW{1'b0}};
      ring_count_reg   <= {CW{1'b0}};
      ring_pending_reg <= 1'b0;
      push_valid_reg   <= 1'b0;
      queue_count_reg  <= 2'd0;
      count_reg        <= ALL_CELLS;
    end else begin
      if (fill_fresh) begin
        fresh_reg <= fresh_reg + 1'b1;
      end
      push_valid_reg <= s_valid;
      if (push_valid_reg) begin
        ring_write_reg <= ring_write_reg + 1'b1;
      end
      if (ring_read) begin
        ring_read_reg <= ring_read_reg + 1'b1;
      end
      ring_count_reg   <= ring_count_reg + {{AW{1'b0}}, push_valid_reg} - {{AW{1'b0}}, ring_read};
      ring_pending_reg <= ring_read;
      queue_count_reg  <= queue_after_take + {1'b0, fill};
      count_reg        <= count_reg + {{AW{1'b0}}, s_valid} - {{AW{1'b0}}, take};
    end
  end

  // A freed cell enters the ring one cycle late, which keeps the read
  // address off the path into the ring's encoder.
  always @(posedge clk) begin
    if (s_valid) begin
      push_addr_reg <= s_addr;
    end
  end

  always @(posedge clk) begin
    if (ring_read) begin
      ring_index_reg <= ring_read_reg;
    end
  end

  // Queue entries
  always @(posedge clk) begin
    if (take && (queue_count_reg == QUEUE_DEPTH)) begin
      queue_head_reg <= queue_tail_reg;
    end else if (fill && (queue_after_take == 2'd0)) begin
      queue_head_reg <= fill_addr;
    end
    if (fill && (queue_after_take == 2'd1)) begin
      queue_tail_reg <= fill_addr;
    end
  end

  // Ring of freed cells
  lpps_ecc_table #(
      .DEPTH(CELLS),
      .WIDTH(AW)
  ) u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_en          (ring_read),
      .rd_addr        (ring_read_reg),
      .rd_data        (ring_data),
      .rd_err_single  (ring_single),
      .rd_err_double  (ring_double),
      .rd_err_addr    (),
      .rd_err_syndrome(m_err_syndrome),
      .wr_en          (push_valid_reg),
      .wr_addr        (ring_write_reg),
      .wr_data        (push_addr_reg)
  );

  assign m_valid = (queue_count_reg != 2'd0);
  assign m_addr = queue_head_reg;
  assign count = count_reg;

  // The ring flags hold with the read data, so they count in the refill cycle only
  assign m_err_single = ring_pending_reg && ring_single;
  assign m_err_double = ring_pending_reg && ring_double;
  assign m_err_addr = ring_index_reg;

endmodule
