// lpps_fifo against a queue model

module fifo_case #(
    parameter int DEPTH    = 4,
    parameter int WIDTH    = 16,
    parameter int HEAD_REG = 0,
    parameter int CYCLES   = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int CW = $clog2(DEPTH + 1);

  logic             rst_n;
  logic             s_valid;
  logic             s_ready;
  logic [WIDTH-1:0] s_data;
  logic             m_valid;
  logic             m_ready;
  logic [WIDTH-1:0] m_data;
  logic [   CW-1:0] count;

  lpps_fifo #(
      .DEPTH   (DEPTH),
      .WIDTH   (WIDTH),
      .HEAD_REG(HEAD_REG)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  logic [WIDTH-1:0] model[$];

  // Coverage of the corner cases. A one-entry FIFO can never push and pop
  // in one cycle because it refuses a push while full.
  int full_push_refused;
  int full_pop_push_refused;
  int empty_pop_refused;
  int push_pop_together;
  int resets_seen;

  // Push and pop rates change every phase so the FIFO spends time full,
  // empty and in between.
  int push_percent;
  int pop_percent;

  task automatic check(input string what, input logic [63:0] seen, input logic [63:0] expected);
    if (seen !== expected) begin
      errors++;
      $error("fifo DEPTH %0d HEAD_REG %0d: %s is %0h, expected %0h", DEPTH, HEAD_REG, what, seen,
             expected);
    end
  endtask

  initial begin
    done         = 1'b0;
    errors       = 0;
    rst_n        = 1'b0;
    s_valid      = 1'b0;
    m_ready      = 1'b0;
    s_data       = '0;
    push_percent = 50;
    pop_percent  = 50;
    repeat (3) @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 200 == 0) begin
        push_percent = $urandom_range(100);
        pop_percent  = $urandom_range(100);
      end
      rst_n   = (cycle % 5000 != 2500);
      s_valid = ($urandom_range(99) < push_percent);
      m_ready = ($urandom_range(99) < pop_percent);
      s_data  = WIDTH'({$urandom, $urandom});

      @(posedge clk);
      if (!rst_n) begin
        model.delete();
        resets_seen++;
        continue;
      end

      // Outputs before the edge
      check("count", 64'(count), 64'(model.size()));
      check("m_valid", 64'(m_valid), 64'(model.size() != 0));
      check("s_ready", 64'(s_ready), 64'(model.size() < DEPTH));
      if (model.size() != 0) begin
        check("m_data", 64'(m_data), 64'(model[0]));
      end

      if (model.size() == DEPTH && s_valid) begin
        if (m_ready) full_pop_push_refused++;
        else full_push_refused++;
      end
      if (model.size() == 0 && m_ready) empty_pop_refused++;

      // Model update
      if (m_ready && model.size() != 0) begin
        void'(model.pop_front());
        if (s_valid && s_ready) push_pop_together++;
      end
      if (s_valid && s_ready) begin
        model.push_back(s_data);
      end
    end

    @(negedge clk);
    s_valid = 1'b0;
    m_ready = 1'b0;

    if (full_push_refused == 0 || full_pop_push_refused == 0 || empty_pop_refused == 0 ||
        (DEPTH > 1 && push_pop_together == 0) || resets_seen == 0) begin
      errors++;
      $error(
          "fifo DEPTH %0d HEAD_REG %0d: corner cases not reached (full %0d, full with pop %0d, empty %0d, both %0d, resets %0d)",
          DEPTH, HEAD_REG, full_push_refused, full_pop_push_refused, empty_pop_refused,
          push_pop_together, resets_seen);
    end
    $display(
        "fifo DEPTH %0d HEAD_REG %0d: full %0d, full with pop %0d, empty %0d, both %0d, resets %0d",
        DEPTH, HEAD_REG, full_push_refused, full_pop_push_refused, empty_pop_refused,
        push_pop_together, resets_seen);
    done = 1'b1;
  end

endmodule

module tb_lpps_fifo;

  localparam int MAX_CYCLES = 100000;

  logic clk;
  logic [4:0] done;
  int errors[5];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  fifo_case #(
      .DEPTH(4),
      .WIDTH(16)
  ) u_depth4 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  fifo_case #(
      .DEPTH(5),
      .WIDTH(33)
  ) u_depth5 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  fifo_case #(
      .DEPTH(1),
      .WIDTH(8)
  ) u_depth1 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  // Head register, as in the ingress cell FIFO
  fifo_case #(
      .DEPTH   (4),
      .WIDTH   (16),
      .HEAD_REG(1)
  ) u_head4 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  fifo_case #(
      .DEPTH   (2),
      .WIDTH   (9),
      .HEAD_REG(1)
  ) u_head2 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  `include "lpps_lib_tb_verdict.svh"
endmodule
