// Taps bound into the RAM wrappers of the die build, to store a word with flipped bits

package lpps_die_ram_pkg;

  class lpps_ram_tap;
    string path;
    int depth;
    int width;
    bit watch;
    bit armed;
    logic [255:0] mask;
    bit taken;
    int word = -1;
    bit counting;
    int reads;

    function new(string path, int depth, int width);
      this.path  = path;
      this.depth = depth;
      this.width = width;
    endfunction

    function void forget();
      watch = 0;
      armed = 0;
      taken = 0;
      word = -1;
      counting = 0;
      reads = 0;
    endfunction
  endclass

  lpps_ram_tap ram_taps[$];

  // The first armed tap to see a write takes the flip, so that tables written in the same cycle
  // as it keep their words
  lpps_ram_tap flip_owner;

endpackage

// The wrappers keep their small tables in flops under names of their own, so the flip is made
// on the write data pins instead: the word is stored with its bits flipped, as if they had
// flipped in the array right after the write.
module lpps_die_ram_tap #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 32,
    parameter int AW = 4
) (
    input logic clk,
    input logic rd_en,
    input logic [AW-1:0] rd_addr,
    input logic wr_en,
    input logic [AW-1:0] wr_addr,
    input logic [WIDTH-1:0] wr_data
);
  import lpps_die_ram_pkg::*;

  lpps_ram_tap handle;
  logic [WIDTH-1:0] flipped;

  initial begin
    handle = new($sformatf("%m"), DEPTH, WIDTH);
    ram_taps.push_back(handle);
  end

  // The forced value is released 10 ps after the write edge, once the array has taken it
  initial begin
    forever begin
      wait (handle != null && handle.watch);
      @(negedge clk);
      if (handle.armed && !handle.taken && flip_owner == null && wr_en === 1'b1) begin
        flip_owner = handle;
        flipped = wr_data ^ WIDTH'(handle.mask);
        handle.word = int'(wr_addr);
        handle.taken = 1;
        force lpps_ram_1r1w.wr_data = flipped;
        @(posedge clk);
        #0.01;
        release lpps_ram_1r1w.wr_data;
        handle.counting = 1;
      end
    end
  end

  // Reads of the flipped word until it is written again
  always @(posedge clk) begin
    if (handle != null && handle.counting) begin
      if (rd_en === 1'b1 && int'(rd_addr) == handle.word) handle.reads++;
      if (wr_en === 1'b1 && int'(wr_addr) == handle.word) handle.counting = 0;
    end
  end
endmodule

bind lpps_ram_1r1w lpps_die_ram_tap #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .AW   (AW)
) u_die_tap (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data)
);
