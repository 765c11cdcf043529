// Synchronous FIFO
//
// First-word-fall-through FIFO on a flop array: the head entry is always on
// m_data and m_valid is asserted whenever the FIFO is not empty. s_ready only
// depends on the fill level, so a full FIFO refuses a push even in a cycle
// where the head is popped.
module lpps_fifo #(
    parameter DEPTH = 4,
    parameter WIDTH = 32,
    parameter CW    = $clog2(DEPTH + 1)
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

  localparam PW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST = DEPTH - 1;
  localparam [PW-1:0] LAST_INDEX = LAST[PW-1:0];
  localparam integer FULL = DEPTH;
  localparam [CW-1:0] FULL_COUNT = FULL[CW-1:0];

  reg  [WIDTH-1:0] entry_reg      [0:DEPTH-1];
  reg  [   PW-1:0] write_ptr_reg;
  reg  [   PW-1:0] read_ptr_reg;
  reg  [   CW-1:0] count_reg;

  wire             push;
  wire             pop;
  wire [   PW-1:0] write_ptr_next;
  wire [   PW-1:0] read_ptr_next;
  reg  [   CW-1:0] count_next;
  reg  [WIDTH-1:0] head;

  // Handshakes
  assign s_ready        = (count_reg != FULL_COUNT);
  assign m_valid        = (count_reg != {CW{1'b0}});
  assign push           = s_valid && s_ready;
  assign pop            = m_valid && m_ready;

  // Pointers
  assign write_ptr_next = (write_ptr_reg == LAST_INDEX) ? {PW{1'b0}} : write_ptr_reg + 1'b1;
  assign read_ptr_next  = (read_ptr_reg == LAST_INDEX) ? {PW{1'b0}} : read_ptr_reg + 1'b1;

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
      count_reg     <= {CW{1'b0}};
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

  // Storage
  integer write_entry;
  always @(posedge clk) begin
    for (write_entry = 0; write_entry < DEPTH; write_entry = write_entry + 1) begin
      if (push && (write_ptr_reg == write_entry[PW-1:0])) begin
        entry_reg[write_entry] <= s_data;
      end
    end
  end

  // Head select, an AND-OR mux that never reads past the last entry
  integer read_entry;
  always @(*) begin
    head = {WIDTH{1'b0}};
    for (read_entry = 0; read_entry < DEPTH; read_entry = read_entry + 1) begin
      head = head | (entry_reg[read_entry] & {WIDTH{read_ptr_reg == read_entry[PW-1:0]}});
    end
  end

  assign m_data = head;
  assign count  = count_reg;

endmodule
