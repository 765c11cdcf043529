// Ingress class thresholds and pause status
`include "lpps_defs.vh"

// The dynamic threshold of a class is the lossy free count scaled by its alpha
// code, and the admission decision uses it for the packet's class. A lossless
// class pauses when any of its queues rises past the pause level, and stays
// paused until all of them are back at half that level. The pause level scales
// the lossy free count less 2 x LMAX and takes off the headroom, so a lossless
// class that cannot drain still leaves the lossy classes room for a packet
// being stored and one leaving.
module lpps_ing_pause #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter WIDE_W      = `LPPS_CNT_W + 3
) (
    input wire clk,
    input wire rst_n,

    input wire [                      NUM_CLASSES-1:0] lossless,
    input wire [        NUM_CLASSES*`LPPS_ALPHA_W-1:0] alpha,
    input wire [          NUM_CLASSES*`LPPS_CNT_W-1:0] headroom,
    input wire [                           WIDE_W-1:0] free_lossy,
    input wire [                           WIDE_W-1:0] free_pause,
    input wire [NUM_PORTS*NUM_CLASSES*`LPPS_CNT_W-1:0] queue_count,

    output wire [NUM_CLASSES*WIDE_W-1:0] threshold,
    output wire [       NUM_CLASSES-1:0] pause
);

  localparam ALPHA_W = `LPPS_ALPHA_W;
  localparam CNT_W = `LPPS_CNT_W;

  // Alpha code 4 is a factor of one
  localparam [ALPHA_W-1:0] ALPHA_ONE = 4;

  integer                          pause_class;
  integer                          port;

  reg     [            WIDE_W-1:0] class_threshold;
  reg     [            WIDE_W-1:0] class_headroom;
  reg     [            WIDE_W-1:0] class_count;
  reg     [            WIDE_W-1:0] pause_level;
  reg     [            WIDE_W-1:0] calm_level;
  reg                              above;
  reg                              calm;
  reg     [       NUM_CLASSES-1:0] pause_next;
  reg     [       NUM_CLASSES-1:0] pause_reg;
  reg     [NUM_CLASSES*WIDE_W-1:0] threshold_all;

  // F times alpha, as a shift
  function [WIDE_W-1:0] scaled;
    input [WIDE_W-1:0] value;
    input [ALPHA_W-1:0] code;
    begin
      if (code >= ALPHA_ONE) begin
        scaled = value << (code - ALPHA_ONE);
      end else begin
        scaled = value >> (ALPHA_ONE - code);
      end
    end
  endfunction

  // Pause with hysteresis, from the counters of the cycle before
  always @(*) begin
    threshold_all = {(NUM_CLASSES * WIDE_W) {1'b0}};
    for (pause_class = 0; pause_class < NUM_CLASSES; pause_class = pause_class + 1) begin
      threshold_all[pause_class*WIDE_W+:WIDE_W] =
          scaled(free_lossy, alpha[pause_class*ALPHA_W+:ALPHA_W]);
      class_threshold = scaled(free_pause, alpha[pause_class*ALPHA_W+:ALPHA_W]);
      class_headroom = {{(WIDE_W - CNT_W) {1'b0}}, headroom[pause_class*CNT_W+:CNT_W]};
      pause_level = (class_threshold > class_headroom) ?
          class_threshold - class_headroom : {WIDE_W{1'b0}};
      calm_level = pause_level >> 1;
      above = 1'b0;
      calm = 1'b1;
      for (port = 0; port < NUM_PORTS; port = port + 1) begin
        class_count = {
          {(WIDE_W - CNT_W) {1'b0}}, queue_count[(port*NUM_CLASSES+pause_class)*CNT_W+:CNT_W]
        };
        if (class_count > pause_level) begin
          above = 1'b1;
        end
        if (class_count > calm_level) begin
          calm = 1'b0;
        end
      end
      pause_next[pause_class] = lossless[pause_class] &&
          (above || (pause_reg[pause_class] && !calm));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pause_reg <= {NUM_CLASSES{1'b0}};
    end else begin
      pause_reg <= pause_next;
    end
  end

  assign threshold = threshold_all;
  assign pause = pause_reg;

endmodule
