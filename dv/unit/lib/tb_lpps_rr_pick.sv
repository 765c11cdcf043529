// lpps_rr_pick against a wrapping scan

module rr_pick_case #(
    parameter int N      = 16,
    parameter int CHECKS = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int IW = (N > 1) ? $clog2(N) : 1;

  logic [ N-1:0] request;
  logic [IW-1:0] start;
  logic [IW-1:0] index;
  logic          found;

  lpps_rr_pick #(
      .WIDTH(N),
      .IW   (IW)
  ) u_dut (
      .request(request),
      .start  (start),
      .index  (index),
      .found  (found)
  );

  // Reference: scan upwards from the start, wrapping at N
  function automatic int first_request(input logic [N-1:0] requests, input int from);
    for (int step = 0; step < N; step++) begin
      if (requests[(from+step)%N]) return (from + step) % N;
    end
    return -1;
  endfunction

  int picks_per_index[N];
  int wraps;
  int empty_checks;
  int expected;
  int density;

  initial begin
    done    = 1'b0;
    errors  = 0;
    request = '0;
    start   = '0;
    density = 50;

    for (int check = 0; check < CHECKS; check++) begin
      @(negedge clk);
      if (check % 100 == 0) begin
        density = ($urandom_range(3) == 0) ? 5 : $urandom_range(100);
      end
      for (int bit_index = 0; bit_index < N; bit_index++) begin
        request[bit_index] = ($urandom_range(99) < density);
      end
      start = IW'($urandom_range(N - 1));

      #1;
      expected = first_request(request, int'(start));
      if (found !== (expected >= 0)) begin
        errors++;
        $error("rr_pick N %0d: found %b with request %b", N, found, request);
      end
      if (expected < 0) begin
        empty_checks++;
        continue;
      end
      if (index !== IW'(expected)) begin
        errors++;
        $error("rr_pick N %0d: start %0d request %b: index %0d, expected %0d", N, start, request,
               index, expected);
      end
      picks_per_index[expected]++;
      if (expected < int'(start)) wraps++;
    end

    for (int pick = 0; pick < N; pick++) begin
      if (picks_per_index[pick] == 0) begin
        errors++;
        $error("rr_pick N %0d: index %0d never picked", N, pick);
      end
    end
    if ((N > 1 && wraps == 0) || empty_checks == 0) begin
      errors++;
      $error("rr_pick N %0d: corner cases not reached (wraps %0d, empty %0d)", N, wraps,
             empty_checks);
    end
    $display("rr_pick N %0d: wraps %0d, empty requests %0d", N, wraps, empty_checks);
    done = 1'b1;
  end

endmodule

module tb_lpps_rr_pick;

  localparam int MAX_CYCLES = 100000;

  logic clk;
  logic [3:0] done;
  int errors[4];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rr_pick_case #(
      .N(16)
  ) u_n16 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  rr_pick_case #(
      .N(4)
  ) u_n4 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  rr_pick_case #(
      .N(5)
  ) u_n5 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  rr_pick_case #(
      .N(1)
  ) u_n1 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  `include "lpps_lib_tb_verdict.svh"
endmodule
