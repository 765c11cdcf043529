// lpps_rr_arb against a pointer model

module rr_arb_case #(
    parameter int N      = 16,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int IW = (N > 1) ? $clog2(N) : 1;

  logic          rst_n;
  logic [ N-1:0] req;
  logic          advance;
  logic [ N-1:0] grant;
  logic [IW-1:0] grant_index;
  logic          grant_valid;

  lpps_rr_arb #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // Reference: scan upwards from the pointer, wrapping at N
  int pointer;
  int expected;

  function automatic int first_request(input logic [N-1:0] requests, input int start);
    for (int step = 0; step < N; step++) begin
      if (requests[(start+step)%N]) return (start + step) % N;
    end
    return -1;
  endfunction

  function automatic logic [N-1:0] random_requests(input int density);
    logic [N-1:0] requests;
    for (int bit_index = 0; bit_index < N; bit_index++) begin
      requests[bit_index] = ($urandom_range(99) < density);
    end
    return requests;
  endfunction

  int grants_per_index[N];
  int wraps;
  int idle_advances;
  int held_grants;
  int resets_seen;
  int density;

  initial begin
    done    = 1'b0;
    errors  = 0;
    rst_n   = 1'b0;
    req     = '0;
    advance = 1'b0;
    pointer = 0;
    density = 50;
    repeat (3) @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 100 == 0) begin
        case ($urandom_range(
            3
        ))
          0: density = 100;
          1: density = 5;
          default: density = $urandom_range(100);
        endcase
      end
      rst_n   = (cycle % 7000 != 3500);
      req     = random_requests(density);
      advance = ($urandom_range(99) < 80);

      @(posedge clk);
      if (!rst_n) begin
        pointer = 0;
        resets_seen++;
        continue;
      end

      expected = first_request(req, pointer);
      if (grant_valid !== (expected >= 0)) begin
        errors++;
        $error("rr_arb N %0d: grant_valid %b with req %b", N, grant_valid, req);
      end
      if (expected < 0) begin
        if (grant !== '0) begin
          errors++;
          $error("rr_arb N %0d: grant %b without requests", N, grant);
        end
        if (advance) idle_advances++;
        continue;
      end

      if (grant !== (N'(1) << expected) || grant_index !== IW'(expected)) begin
        errors++;
        $error("rr_arb N %0d: pointer %0d req %b: grant %b index %0d, expected index %0d", N,
               pointer, req, grant, grant_index, expected);
      end
      grants_per_index[expected]++;

      if (advance) begin
        if (expected == N - 1) wraps++;
        pointer = (expected + 1) % N;
      end else begin
        held_grants++;
      end
    end

    @(negedge clk);
    req     = '0;
    advance = 1'b0;

    for (int index = 0; index < N; index++) begin
      if (grants_per_index[index] == 0) begin
        errors++;
        $error("rr_arb N %0d: requester %0d never granted", N, index);
      end
    end
    if (wraps == 0 || idle_advances == 0 || held_grants == 0 || resets_seen == 0) begin
      errors++;
      $error("rr_arb N %0d: corner cases not reached (wraps %0d, idle %0d, held %0d, resets %0d)",
             N, wraps, idle_advances, held_grants, resets_seen);
    end
    $display("rr_arb N %0d: wraps %0d, idle advances %0d, held grants %0d, resets %0d", N, wraps,
             idle_advances, held_grants, resets_seen);
    done = 1'b1;
  end

endmodule

module tb_lpps_rr_arb;

  localparam int MAX_CYCLES = 100000;

  logic clk;
  logic [3:0] done;
  int errors[4];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rr_arb_case #(
      .N(16)
  ) u_n16 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  rr_arb_case #(
      .N(64)
  ) u_n64 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  rr_arb_case #(
      .N(5)
  ) u_n5 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  rr_arb_case #(
      .N(1)
  ) u_n1 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  `include "lpps_lib_tb_verdict.svh"
endmodule
