// Synchronous FIFO
//
// First-word-fall-through FIFO on a flop array: the head entry is always on
// m_data and m_valid is asserted whenever the FIFO is not empty. s_ready only
// depends on the fill level, so a full FIFO refuses a push even in a cycle
// where the head is popped. With HEAD_REG the head entry is a register of its
// own, so m_data and m_valid come straight from flops, and the cells take the
// same cycles as without it.
module lpps_fifo #(
    parameter DEPTH    = 4,
    parameter WIDTH    = 32,
    parameter HEAD_REG = 0,
    parameter CW       = $clog2(DEPTH + 1)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [   CW-1:0] count
);

  // Entries of the array, one fewer behind a head register
  localparam ENTRIES = (HEAD_REG != 0) ? DEPTH - 1 : DEPTH;
  localparam PW = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;
  localparam QCW = $clog2(ENTRIES + 1);
  localparam integer LAST = ENTRIES - 1;
  localparam [PW-1:0] LAST_INDEX = LAST[PW-1:0];
  localparam integer FULL = ENTRIES;
  localparam [QCW-1:0] FULL_COUNT = FULL[QCW-1:0];
  localparam integer TOTAL = DEPTH;
  localparam [CW-1:0] TOTAL_COUNT = TOTAL[CW-1:0];

  reg  [WIDTH-1:0] entry_reg      [0:ENTRIES-1];
  reg  [   PW-1:0] write_ptr_reg;
  reg  [   PW-1:0] read_ptr_reg;
  reg  [  QCW-1:0] count_reg;

  wire             push;
  wire             pop;
  wire             array_valid;
  wire [   PW-1:0] write_ptr_next;
  wire [   PW-1:0] read_ptr_next;
  reg  [  QCW-1:0] count_next;
  reg  [WIDTH-1:0] head;

  // Pointers
  assign write_ptr_next = (write_ptr_reg == LAST_INDEX) ? {PW{1'b0}} : write_ptr_reg + 1'b1;
  assign read_ptr_next  = (read_ptr_reg == LAST_INDEX) ? {PW{1'b0}} : read_ptr_reg + 1'b1;
  assign array_valid    = (count_reg != {QCW{1'b0}});

  always @(*) begin
    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {PW{1'b0}};
      read_ptr_reg  <= {PW{1'b0}};
      count_reg     <= {QCW{1'b0}};
    end else begin
      if (push) begin
        write_ptr_reg <= write_ptr_next;
      end
      if (pop) begin
        read_ptr_reg <= read_ptr_next;
      end
      count_reg <= count_next;
    end
  end

  // Head select, an AND-OR mux that never reads past the last entry
  integer read_entry;
  always @(*) begin
    head = {WIDTH{1'b0}};
    for (read_entry = 0; read_entry < ENTRIES; read_entry = read_entry + 1) begin
      head = head | (entry_reg[read_entry] & {WIDTH{read_ptr_reg == read_entry[PW-1:0]}});
    end
  end

  generate
    if (HEAD_REG != 0) begin : g_head
      reg              head_valid_reg;
      reg  [WIDTH-1:0] head_reg;
      wire             head_free;
      wire             total_full;

      // A push goes into the head register when it is free and nothing waits
      // in the array, else into the array. The entry at the write pointer and
      // the head register load whenever they are free, whether or not a push
      // comes, so that a late s_valid only moves the pointers.
      assign head_free = !head_valid_reg || m_ready;
      assign total_full = ({{(CW - QCW) {1'b0}}, count_reg} + {{(CW - 1) {1'b0}}, head_valid_reg}) ==
          TOTAL_COUNT;
      assign s_ready = !total_full;
      assign push = s_valid && s_ready && !(head_free && !array_valid);
      assign pop = head_free && array_valid;

      always @(posedge clk) begin
        if (!rst_n) begin
          head_valid_reg <= 1'b0;
        end else if (head_free) begin
          head_valid_reg <= array_valid || (s_valid && s_ready);
        end
      end

      always @(posedge clk) begin
        if (head_free) begin
          head_reg <= array_valid ? head : s_data;
        end
      end

      integer write_entry;
      always @(posedge clk) begin
        for (write_entry = 0; write_entry < ENTRIES; write_entry = write_entry + 1) begin
          if ((count_reg != FULL_COUNT) && (write_ptr_reg == write_entry[PW-1:0])) begin
            entry_reg[write_entry] <= s_data;
          end
        end
      end

      assign m_valid = head_valid_reg;
      assign m_data  = head_reg;
      assign count   = {{(CW - QCW) {1'b0}}, count_reg} + {{(CW - 1) {1'b0}}, head_valid_reg};
    end else begin : g_plain
      // Handshakes
      assign s_ready = (count_reg != FULL_COUNT);
      assign m_valid = array_valid;
      assign push    = s_valid && s_ready;
      assign pop     = m_valid && m_ready;

      // Storage
      integer write_entry;
      always @(posedge clk) begin
        for (write_entry = 0; write_entry < ENTRIES; write_entry = write_entry + 1) begin
          if (push && (write_ptr_reg == write_entry[PW-1:0])) begin
            entry_reg[write_entry] <= s_data;
          end
        end
      end

      assign m_data = head;
      assign count  = count_reg;
    end
  endgenerate

endmodule
