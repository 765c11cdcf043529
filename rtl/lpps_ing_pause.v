// Ingress class thresholds and pause status
`include "lpps_defs.vh"

// The dynamic threshold of a class is the lossy free count scaled by its alpha
// code, and the admission decision uses it for the packet's class. A lossless
// class pauses when any of its queues rises past the pause level, and stays
// paused until all of them are back at half that level. The pause level scales
// the lossy free count less 2 x LMAX and takes off the headroom, so a lossless
// class that cannot drain still leaves the lossy classes room for a packet
// being stored and one leaving. Alpha comes as a one-hot code, so each scaling
// is one level of selects.
module lpps_ing_pause #(
    parameter NUM_PORTS   = `LPPS_NUM_PORTS,
    parameter NUM_CLASSES = `LPPS_NUM_CLASSES,
    parameter WIDE_W      = `LPPS_CNT_W + 3
) (
    input wire clk,
    input wire rst_n,

    input wire [                      NUM_CLASSES-1:0] lossless,
    input wire [   NUM_CLASSES*(1<<`LPPS_ALPHA_W)-1:0] scale,
    input wire [               (1<<`LPPS_ALPHA_W)-1:0] hdr_scale,
    input wire [   NUM_CLASSES*(1<<`LPPS_ALPHA_W)-1:0] scale_next,
    input wire [          NUM_CLASSES*`LPPS_CNT_W-1:0] headroom_next,
    input wire [                           WIDE_W-1:0] pause_reserve_next,
    input wire [                           WIDE_W-1:0] free_lossy,
    input wire [                      `LPPS_CNT_W-1:0] free_count,
    input wire [NUM_PORTS*NUM_CLASSES*`LPPS_CNT_W-1:0] queue_count,

    output wire [WIDE_W-1:0] hdr_threshold,
    output wire [NUM_CLASSES-1:0] pause
);

  localparam CNT_W = `LPPS_CNT_W;
  localparam ALPHA_CODES = 1 << `LPPS_ALPHA_W;

  // Alpha code 4 is a factor of one
  localparam ALPHA_ONE = 4;

  // Wide enough for the reserve shifted up by 3 or the headroom by 4, added
  localparam LEVEL_W = WIDE_W + 4;

  integer                           pause_class;
  integer                           setting_class;
  integer                           up_shift;
  integer                           port;

  reg     [            LEVEL_W-1:0] class_free;
  reg     [        ALPHA_CODES-1:0] class_code;
  reg     [        ALPHA_CODES-1:0] setting_code;
  reg     [            LEVEL_W-1:0] class_reserve;
  reg     [            LEVEL_W-1:0] class_headroom;
  reg     [            LEVEL_W+1:0] class_margin;
  reg     [            LEVEL_W+1:0] shift_margin;
  reg     [NUM_CLASSES*LEVEL_W-1:0] reserve_next;
  reg     [NUM_CLASSES*LEVEL_W-1:0] headroom_scaled_next;
  reg     [            LEVEL_W-1:0] class_above;
  reg     [            LEVEL_W-1:0] class_count;
  reg                               above;
  reg                               calm;
  reg     [        NUM_CLASSES-1:0] pause_next;
  reg     [        NUM_CLASSES-1:0] pause_reg;

  // Settings terms of the pause level, scaled and registered with the alpha
  // codes from the settings as they come. They are equal in every input, so
  // they are marked to keep synthesis from joining them across inputs.
  (* keep *)reg     [NUM_CLASSES*LEVEL_W-1:0] reserve_reg;
  (* keep *)reg     [NUM_CLASSES*LEVEL_W-1:0] headroom_scaled_reg;

  // F times alpha, as a shift picked by the one-hot alpha code
  function [WIDE_W-1:0] scaled;
    input [WIDE_W-1:0] value;
    input [ALPHA_CODES-1:0] code;
    integer shift_code;
    begin
      scaled = {WIDE_W{1'b0}};
      for (shift_code = 0; shift_code < ALPHA_CODES; shift_code = shift_code + 1) begin
        if (shift_code >= ALPHA_ONE) begin
          scaled = scaled | ((value << (shift_code - ALPHA_ONE)) & {WIDE_W{code[shift_code]}});
        end else begin
          scaled = scaled | ((value >> (ALPHA_ONE - shift_code)) & {WIDE_W{code[shift_code]}});
        end
      end
    end
  endfunction

  // Admission threshold of the packet in decision
  assign hdr_threshold = scaled(free_lossy, hdr_scale);

  // Pause level. With R the pause reserve and H the headroom, the level
  // max(0, alpha x max(0, F - R) - H) takes a single subtraction from F:
  // max(0, (F << k) - ((R << k) + H)) for alpha = 2^k, and
  // max(0, F - (R + (H << k))) >> k for alpha = 2^-k. The second form is
  // exact because H << k is a whole number of 2^k steps. The two settings
  // terms are scaled from the settings as they come and registered beside
  // the alpha codes, and the three terms go into one sum, so the free count
  // meets one adder on its way to the pause register.
  function [LEVEL_W-1:0] scaled_level;
    input [LEVEL_W-1:0] value;
    input [ALPHA_CODES-1:0] code;
    input up;
    input down;
    integer shift_code;
    begin
      scaled_level = {LEVEL_W{1'b0}};
      for (shift_code = 0; shift_code < ALPHA_CODES; shift_code = shift_code + 1) begin
        if (up && (shift_code > ALPHA_ONE)) begin
          scaled_level = scaled_level |
              ((value << (shift_code - ALPHA_ONE)) & {LEVEL_W{code[shift_code]}});
        end else if (down && (shift_code < ALPHA_ONE)) begin
          scaled_level = scaled_level |
              ((value >> (ALPHA_ONE - shift_code)) & {LEVEL_W{code[shift_code]}});
        end else begin
          scaled_level = scaled_level | (value & {LEVEL_W{code[shift_code]}});
        end
      end
    end
  endfunction

  function [LEVEL_W-1:0] headroom_offset;
    input [LEVEL_W-1:0] value;
    input [ALPHA_CODES-1:0] code;
    integer shift_code;
    begin
      headroom_offset = {LEVEL_W{1'b0}};
      for (shift_code = 0; shift_code < ALPHA_CODES; shift_code = shift_code + 1) begin
        if (shift_code < ALPHA_ONE) begin
          headroom_offset = headroom_offset |
              ((value << (ALPHA_ONE - shift_code)) & {LEVEL_W{code[shift_code]}});
        end else begin
          headroom_offset = headroom_offset | (value & {LEVEL_W{code[shift_code]}});
        end
      end
    end
  endfunction

  // A queue count shifted up by k for alpha = 2^-k, and kept for the rest
  function [LEVEL_W-1:0] count_scaled;
    input [LEVEL_W-1:0] value;
    input [ALPHA_CODES-1:0] code;
    integer shift_code;
    begin
      count_scaled = {LEVEL_W{1'b0}};
      for (shift_code = 0; shift_code < ALPHA_CODES; shift_code = shift_code + 1) begin
        if (shift_code < ALPHA_ONE) begin
          count_scaled = count_scaled |
              ((value << (ALPHA_ONE - shift_code)) & {LEVEL_W{code[shift_code]}});
        end else begin
          count_scaled = count_scaled | (value & {LEVEL_W{code[shift_code]}});
        end
      end
    end
  endfunction

  // Whether an alpha code shifts the free count up by the given amount. Codes
  // of a factor of one or less leave it as it is.
  function shift_picked;
    input [ALPHA_CODES-1:0] code;
    input integer shift;
    integer shift_code;
    begin
      shift_picked = 1'b0;
      for (shift_code = 0; shift_code < ALPHA_CODES; shift_code = shift_code + 1) begin
        if (((shift_code > ALPHA_ONE) ? shift_code - ALPHA_ONE : 0) == shift) begin
          shift_picked = shift_picked | code[shift_code];
        end
      end
    end
  endfunction

  // Reserve and headroom, scaled
  always @(*) begin
    for (setting_class = 0; setting_class < NUM_CLASSES; setting_class = setting_class + 1) begin
      setting_code = scale_next[setting_class*ALPHA_CODES+:ALPHA_CODES];
      class_reserve =
          scaled_level({{(LEVEL_W - WIDE_W) {1'b0}}, pause_reserve_next}, setting_code, 1'b1, 1'b0);
      class_headroom = headroom_offset({{(LEVEL_W - CNT_W) {1'b0}},
                                        headroom_next[setting_class*CNT_W+:CNT_W]}, setting_code);
      reserve_next[setting_class*LEVEL_W+:LEVEL_W] = class_reserve;
      headroom_scaled_next[setting_class*LEVEL_W+:LEVEL_W] = class_headroom;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reserve_reg         <= {(NUM_CLASSES * LEVEL_W) {1'b0}};
      headroom_scaled_reg <= {(NUM_CLASSES * LEVEL_W) {1'b0}};
    end else begin
      reserve_reg         <= reserve_next;
      headroom_scaled_reg <= headroom_scaled_next;
    end
  end

  // Pause with hysteresis, from the counters of the cycle before
  always @(*) begin
    for (pause_class = 0; pause_class < NUM_CLASSES; pause_class = pause_class + 1) begin
      class_code   = scale[pause_class*ALPHA_CODES+:ALPHA_CODES];

      // The free count is shifted up by 0 to 3 for the subtraction, and the
      // four differences are formed side by side and picked by the alpha
      // code after, so the code does not select in front of the adders
      class_margin = {(LEVEL_W + 2) {1'b0}};
      for (up_shift = 0; up_shift <= ALPHA_CODES - 1 - ALPHA_ONE; up_shift = up_shift + 1) begin
        class_free = {{(LEVEL_W - CNT_W) {1'b0}}, free_count} << up_shift;
        shift_margin = {2'b00, class_free} -
            {2'b00, reserve_reg[pause_class*LEVEL_W+:LEVEL_W]} -
            {2'b00, headroom_scaled_reg[pause_class*LEVEL_W+:LEVEL_W]};
        class_margin = class_margin |
            (shift_margin & {(LEVEL_W + 2) {shift_picked(class_code, up_shift)}});
      end
      class_above = class_margin[LEVEL_W+1] ? {LEVEL_W{1'b0}} : class_margin[LEVEL_W-1:0];

      // For alpha = 2^-k the level is class_above >> k, and a count c is
      // above it exactly when c << k is above class_above. The counts are
      // shifted instead of the level, so the shift stays off the adders' path.
      above = 1'b0;
      calm = 1'b1;
      for (port = 0; port < NUM_PORTS; port = port + 1) begin
        class_count = count_scaled(
          {
            {(LEVEL_W - CNT_W) {1'b0}}, queue_count[(port*NUM_CLASSES+pause_class)*CNT_W+:CNT_W]
          },
          class_code
        );
        if (class_count > class_above) begin
          above = 1'b1;
        end
        if ((class_count << 1) > class_above) begin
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

  assign pause = pause_reg;

endmodule
