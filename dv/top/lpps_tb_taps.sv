// Taps bound into the RAM macro models, used to flip stored bits
`include "lpps_defs.vh"

module lpps_tb_tap #(
    parameter string MACRO = "fakeram7_128x64",
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    parameter int AW = 7
) (
    input logic clk,
    input logic rd,
    input logic [AW-1:0] raddr,
    input logic wr,
    input logic [AW-1:0] waddr,
    input logic [WIDTH-1:0] wdata,
    input logic [WIDTH-1:0] wmask
);
  import lpps_tb_pkg::*;

  lpps_macro_tap handle;

  // Pins as the macro takes them at the next rising edge
  // They are held from the falling edge, because in a netlist the cells change the pins in the
  // time step of the rising edge itself, before a #0 there could read the old values.
  logic rd_held;
  logic [AW-1:0] raddr_held;
  logic wr_held;
  logic [AW-1:0] waddr_held;
  logic [WIDTH-1:0] wdata_held;
  logic [WIDTH-1:0] wmask_held;

  // Only while a test watches this macro, because the full build has 3,104 macros and only
  // the memory error tests read their pins. It stays a process of its own, so the seeds
  // handed to the later processes do not move.
  initial begin
    forever begin
      wait (handle != null && handle.watch);
      @(negedge clk);
      rd_held = rd;
      raddr_held = raddr;
      wr_held = wr;
      waddr_held = waddr;
      wdata_held = wdata;
      wmask_held = wmask;
    end
  end

  // The flip lands at the falling edge, after the macro's own write and before its next read.
  // The pins are passed on after a #0, once the testbench has numbered the cycle that just
  // ended.
  initial begin
    handle = new($sformatf("%m"), DEPTH, WIDTH);
    macro_taps.push_back(handle);
    forever begin
      wait (handle.watch);
      @(posedge clk);
      #0;
      handle.sample(rd_held === 1'b1, int'(raddr_held), wr_held === 1'b1, int'(waddr_held),
                    256'(wdata_held), 256'(wmask_held));
      if (handle.pending_word >= 0) begin
        @(negedge clk);
        for (int b = 0; b < WIDTH; b++)
        if (handle.pending_mask[b]) begin
`ifdef LPPS_NETLIST
          g_macro.flip(handle.pending_word, b);
`else
          u_macro.mem[handle.pending_word][b] = ~u_macro.mem[handle.pending_word][b];
`endif
        end
        handle.pending_word = -1;
      end
    end
  end

`ifdef LPPS_NETLIST
  // Synthesis renames the macro instances, so the netlist run reaches the array upward by
  // the macro's module name. Verilator resolves only the instance name (u_macro).
  if (MACRO == "fakeram7_256x256") begin : g_macro
    function automatic void flip(int word, int index);
      fakeram7_256x256.mem[word][index] = ~fakeram7_256x256.mem[word][index];
    endfunction
  end else if (MACRO == "fakeram7_128x64") begin : g_macro
    function automatic void flip(int word, int index);
      fakeram7_128x64.mem[word][index] = ~fakeram7_128x64.mem[word][index];
    endfunction
  end else if (MACRO == "fakeregfile_128x64") begin : g_macro
    function automatic void flip(int word, int index);
      fakeregfile_128x64.mem[word][index] = ~fakeregfile_128x64.mem[word][index];
    endfunction
  end else begin : g_macro
    function automatic void flip(int word, int index);
      fakeregfile_64x64.mem[word][index] = ~fakeregfile_64x64.mem[word][index];
    endfunction
  end
`endif
endmodule

bind fakeram7_256x256 lpps_tb_tap #(
    .MACRO("fakeram7_256x256"),
    .DEPTH(256),
    .WIDTH(256),
    .AW   (8)
) u_tap (
    .clk  (clk),
    .rd   (ce_in && !we_in),
    .raddr(addr_in),
    .wr   (ce_in && we_in),
    .waddr(addr_in),
    .wdata(wd_in),
    .wmask({256{1'b1}})
);

bind fakeram7_128x64 lpps_tb_tap #(
    .MACRO("fakeram7_128x64"),
    .DEPTH(128),
    .WIDTH(64),
    .AW   (7)
) u_tap (
    .clk  (clk),
    .rd   (ce_in && !we_in),
    .raddr(addr_in),
    .wr   (ce_in && we_in),
    .waddr(addr_in),
    .wdata(wd_in),
    .wmask({64{1'b1}})
);

bind fakeregfile_64x64 lpps_tb_tap #(
    .MACRO("fakeregfile_64x64"),
    .DEPTH(64),
    .WIDTH(64),
    .AW   (6)
) u_tap (
    .clk  (rclk),
    .rd   (ren_in),
    .raddr(raddr_in),
    .wr   (wen_in),
    .waddr(waddr_in),
    .wdata(wdata_in),
    .wmask(wmask_in)
);

bind fakeregfile_128x64 lpps_tb_tap #(
    .MACRO("fakeregfile_128x64"),
    .DEPTH(128),
    .WIDTH(64),
    .AW   (7)
) u_tap (
    .clk  (rclk),
    .rd   (ren_in),
    .raddr(raddr_in),
    .wr   (wen_in),
    .waddr(waddr_in),
    .wdata(wdata_in),
    .wmask(wmask_in)
);
