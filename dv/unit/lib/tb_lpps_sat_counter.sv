// lpps_sat_counter against a saturating sum in a 64-bit integer

module sat_counter_case #(
    parameter int WIDTH = 12,
    parameter int EVENT_W = 5,
    parameter int LOW_W = EVENT_W + 1,
    parameter int CYCLES = 20000,
    // Start value of the preload phases, near the top of the range
    parameter longint PRELOAD = 64'd0
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam longint MAX = (64'd1 << WIDTH) - 1;
  localparam longint EVENT_MAX = (64'd1 << EVENT_W) - 1;

  logic               rst_n;
  logic [EVENT_W-1:0] events;
  logic               clear;
  logic [  WIDTH-1:0] count;

  lpps_sat_counter #(
      .WIDTH  (WIDTH),
      .EVENT_W(EVENT_W),
      .LOW_W  (LOW_W)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_events(events),
      .s_clear (clear),
      .m_count (count)
  );

  // Reference
  function automatic longint next_count(input longint value, input longint add, input bit wipe);
    longint sum;
    if (wipe) return add;
    sum = value + add;
    return (sum > MAX) ? MAX : sum;
  endfunction

  longint model;
  int     clear_percent;
  int     heavy_percent;
  int     clears_with_events;
  int     saturated_events;
  int     clears_when_full;
  int     upper_carries;

  initial begin
    done = 1'b0;
    errors = 0;
    rst_n = 1'b0;
    events = '0;
    clear = 1'b0;
    model = 0;
    clear_percent = 2;
    heavy_percent = 50;

    // Reset with events and a clear pending, neither may count
    repeat (3) begin
      @(negedge clk);
      events = EVENT_W'($urandom);
      clear  = $urandom_range(1);
    end
    @(negedge clk);
    rst_n  = 1'b1;
    events = '0;
    clear  = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (longint'(count) !== model) begin
        errors++;
        $error("sat_counter W %0d E %0d: cycle %0d count %0d, expected %0d", WIDTH, EVENT_W, cycle,
               count, model);
      end

      // A new phase every 500 cycles: clears rare or frequent, events light or heavy
      if (cycle % 500 == 0) begin
        clear_percent = ($urandom_range(2) == 0) ? 20 : $urandom_range(3);
        heavy_percent = $urandom_range(100);
        if (PRELOAD != 0 && $urandom_range(1) == 0) begin
          model = PRELOAD + longint'($urandom_range(1000));
          if (model > MAX) model = MAX;
          u_dut.count_reg = WIDTH'(model);
        end
      end

      if ($urandom_range(99) < heavy_percent) begin
        events = ($urandom_range(3) == 0) ? EVENT_W'(EVENT_MAX) : EVENT_W'($urandom);
      end else begin
        events = ($urandom_range(1) == 0) ? '0 : EVENT_W'(1);
      end
      clear = ($urandom_range(99) < clear_percent);

      if (clear && events != 0) clears_with_events++;
      if (clear && model == MAX) clears_when_full++;
      if (!clear && events != 0 && model + longint'(events) > MAX) saturated_events++;
      if (!clear && ((model & ((64'd1 << LOW_W) - 1)) + longint'(events)) >= (64'd1 << LOW_W) &&
          model + longint'(events) <= MAX) begin
        upper_carries++;
      end
      model = next_count(model, longint'(events), clear);
    end

    if (clears_with_events == 0 || saturated_events == 0 || clears_when_full == 0 ||
        upper_carries == 0) begin
      errors++;
      $error("sat_counter W %0d E %0d: corner cases not reached", WIDTH, EVENT_W);
    end
    $display(
        "sat_counter W %0d E %0d L %0d: clears with events %0d, saturated %0d, clears when full %0d, carries %0d",
        WIDTH, EVENT_W, LOW_W, clears_with_events, saturated_events, clears_when_full,
        upper_carries);
    done = 1'b1;
  end

endmodule

module tb_lpps_sat_counter;

  localparam int MAX_CYCLES = 100000;

  logic clk;
  logic [3:0] done;
  int errors[4];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Single events with a wide low part, as the packet counters
  sat_counter_case #(
      .WIDTH  (8),
      .EVENT_W(1),
      .LOW_W  (5)
  ) u_single (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  // Several events, low part one bit wider, as the lane and plane counters
  sat_counter_case #(
      .WIDTH  (12),
      .EVENT_W(5)
  ) u_multi (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  // Low part exactly as wide as the events, as the memory error counters
  sat_counter_case #(
      .WIDTH  (9),
      .EVENT_W(4),
      .LOW_W  (4)
  ) u_narrow_low (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  // Full width, preloaded near the top to reach saturation
  sat_counter_case #(
      .WIDTH  (32),
      .EVENT_W(5),
      .PRELOAD(64'hFFFF_F000)
  ) u_wide (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  `include "lpps_lib_tb_verdict.svh"
endmodule
