// Checker for lpps_fifo

module lpps_fifo_chk #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 32,
    parameter int CW    = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic [   CW-1:0] count
);

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // The fill-level checks are functions of the handshakes, the count and
  // our own count alone. The full build has thousands of request FIFOs that
  // sit idle in most cycles, so the checks run in one clocked block and only
  // in a cycle in which one of those moved. Like the assertions they read
  // the signals before the edge. They skip the edges with rst_n low before
  // the edge, one cycle off disable iff at either end of a reset.
  int count_model;
  logic [CW+3:0] controls_seen;
  logic moved;
  logic armed;

  always_ff @(posedge clk) begin
    automatic logic [CW+3:0] controls = {s_valid, s_ready, m_valid, m_ready, count};
    controls_seen <= controls;
    moved <= push || pop;
    if (!rst_n) begin
      count_model <= 0;
      armed <= 1'b0;
    end else begin
      count_model <= count_model + int'(push) - int'(pop);
      armed <= 1'b1;
      if (!armed || moved || controls !== controls_seen) begin
        a_inputs_known :
        assert (!$isunknown({s_valid, m_ready}))
        else $error("lpps_fifo: s_valid or m_ready is X");

        a_count_range :
        assert (32'(count) <= DEPTH)
        else $error("lpps_fifo: count %0d above DEPTH %0d", count, DEPTH);

        a_no_push_when_full :
        assert (!(32'(count) == DEPTH) || !s_ready)
        else $error("lpps_fifo: s_ready asserted while full");

        a_ready_when_not_full :
        assert (!(32'(count) < DEPTH) || s_ready)
        else $error("lpps_fifo: s_ready low while not full");

        a_no_pop_when_empty :
        assert (!(count == 0) || !m_valid)
        else $error("lpps_fifo: m_valid asserted while empty");

        a_valid_when_not_empty :
        assert (!(count != 0) || m_valid)
        else $error("lpps_fifo: m_valid low while not empty");

        a_count_step :
        assert (32'(count) == count_model)
        else $error("lpps_fifo: count %0d, %0d from push and pop", count, count_model);
      end
    end
  end

  // Data order against a shadow queue
  logic [WIDTH-1:0] shadow[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      if (pop) begin
        if (shadow.size() == 0) begin
          $error("lpps_fifo: pop with an empty shadow queue");
        end else begin
          a_data_order :
          assert (m_data === shadow[0])
          else $error("lpps_fifo: head %h, expected %h", m_data, shadow[0]);
          shadow.pop_front();
        end
      end
      if (push) begin
        shadow.push_back(s_data);
      end
    end
  end

endmodule
