// Pool of free indices for the input buffer
`include "lpps_defs.vh"

//
// After reset every index is handed out once by a never-used counter, so the
// pool is usable within two cycles and no RAM is walked. Returned indices go to
// a FIFO in a side-table RAM and come back through a four-entry prefetch queue
// that always holds the next index in flops. A returned index goes straight to
// the queue when the RAM FIFO is idle, so it can be handed out again in the
// next cycle. Each queued index carries a flag that tells whether it comes
// from the never-used counter.
module lpps_ibuf_free_pool #(
    parameter COUNT = 1024,
    parameter IW    = $clog2(COUNT),
    parameter CW    = $clog2(COUNT + 1)
) (
    input  wire                       clk,
    input  wire                       rst_n,
    output wire                       head_valid,
    output wire [             IW-1:0] head_index,
    output wire                       head_fresh,
    input  wire                       alloc,
    input  wire                       free_valid,
    input  wire [             IW-1:0] free_index,
    output wire [             CW-1:0] free_count,
    output wire                       err_single,
    output wire                       err_double,
    output wire [             IW-1:0] err_addr,
    output wire [`LPPS_ERR_SYN_W-1:0] err_syndrome
);

  localparam QUEUE_DEPTH = 4;
  localparam QPW = 2;
  localparam QCW = 3;
  localparam [QCW-1:0] QUEUE_FULL = QUEUE_DEPTH;
  localparam integer ALL = COUNT;
  localparam [CW-1:0] ALL_INDICES = ALL[CW-1:0];
  localparam integer LAST = COUNT - 1;
  localparam [IW-1:0] LAST_INDEX = LAST[IW-1:0];

  reg  [         IW-1:0] queue_reg        [0:QUEUE_DEPTH-1];
  reg  [QUEUE_DEPTH-1:0] queue_fresh_reg;
  reg  [        QPW-1:0] queue_wr_ptr_reg;
  reg  [        QPW-1:0] queue_rd_ptr_reg;
  reg  [        QCW-1:0] queue_count_reg;
  reg  [         CW-1:0] fresh_reg;
  reg  [         IW-1:0] fifo_wr_ptr_reg;
  reg  [         IW-1:0] fifo_rd_ptr_reg;
  reg  [         CW-1:0] fifo_count_reg;
  reg                    inflight_reg;
  reg  [         CW-1:0] free_count_reg;

  wire                   pop;
  wire                   queue_room;
  wire                   fifo_idle;
  wire                   bypass;
  wire                   fresh_push;
  wire                   push;
  wire [         IW-1:0] push_index;
  wire [         IW-1:0] fifo_rd_data;
  wire                   fifo_write;
  wire                   fifo_read;
  wire [        QCW-1:0] queue_count_next;

  // Queue sources, one push per cycle
  assign pop = alloc && head_valid;
  assign queue_room = (queue_count_reg != QUEUE_FULL) || pop;
  assign fifo_idle = (fifo_count_reg == {CW{1'b0}}) && !inflight_reg;
  assign bypass = free_valid && fifo_idle && queue_room;
  assign fresh_push = !inflight_reg && !bypass && (fresh_reg != ALL_INDICES) && queue_room;
  assign push = inflight_reg || bypass || fresh_push;
  assign push_index = inflight_reg ? fifo_rd_data : (bypass ? free_index : fresh_reg[IW-1:0]);

  assign queue_count_next = queue_count_reg + {{(QCW - 1) {1'b0}}, push} - {{(QCW - 1) {1'b0}}, pop};

  // A read is issued only when its word will find room on landing, even with no pop
  assign fifo_write = free_valid && !bypass;
  assign fifo_read = (fifo_count_reg != {CW{1'b0}}) && (queue_count_next != QUEUE_FULL);

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_wr_ptr_reg <= {QPW{1'b0}};
      queue_rd_ptr_reg <= {QPW{1'b0}};
      queue_count_reg  <= {QCW{1'b0}};
      fresh_reg        <= {CW{1'b0}};
      fifo_wr_ptr_reg  <= {IW{1'b0}};
      fifo_rd_ptr_reg  <= {IW{1'b0}};
      fifo_count_reg   <= {CW{1'b0}};
      inflight_reg     <= 1'b0;
      free_count_reg   <= ALL_INDICES;
    end else begin
      if (push) begin
        queue_wr_ptr_reg <= queue_wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        queue_rd_ptr_reg <= queue_rd_ptr_reg + 1'b1;
      end
      queue_count_reg <= queue_count_next;

      if (fresh_push) begin
        fresh_reg <= fresh_reg + 1'b1;
      end

      if (fifo_write) begin
        fifo_wr_ptr_reg <= (fifo_wr_ptr_reg == LAST_INDEX) ? {IW{1'b0}} : fifo_wr_ptr_reg + 1'b1;
      end
      if (fifo_read) begin
        fifo_rd_ptr_reg <= (fifo_rd_ptr_reg == LAST_INDEX) ? {IW{1'b0}} : fifo_rd_ptr_reg + 1'b1;
      end
      fifo_count_reg <= fifo_count_reg + {{(CW - 1) {1'b0}}, fifo_write} -
          {{(CW - 1) {1'b0}}, fifo_read};
      inflight_reg <= fifo_read;

      free_count_reg <= free_count_reg + {{(CW - 1) {1'b0}}, free_valid} - {{(CW - 1) {1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (push) begin
      queue_reg[queue_wr_ptr_reg] <= push_index;
      queue_fresh_reg[queue_wr_ptr_reg] <= fresh_push;
    end
  end

  // Returned indices
  lpps_ecc_table #(
      .DEPTH     (COUNT),
      .WIDTH     (IW),
      .READ_FLAGS(1)
  ) u_fifo_ram (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_en          (fifo_read),
      .rd_addr        (fifo_rd_ptr_reg),
      .rd_data        (fifo_rd_data),
      .rd_err_single  (err_single),
      .rd_err_double  (err_double),
      .rd_err_addr    (err_addr),
      .rd_err_syndrome(err_syndrome),
      .wr_en          (fifo_write),
      .wr_addr        (fifo_wr_ptr_reg),
      .wr_data        (free_index)
  );

  assign head_valid = (queue_count_reg != {QCW{1'b0}});
  assign head_index = queue_reg[queue_rd_ptr_reg];
  assign head_fresh = queue_fresh_reg[queue_rd_ptr_reg];
  assign free_count = free_count_reg;

endmodule
