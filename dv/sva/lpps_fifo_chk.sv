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

  // Handshake inputs
  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({s_valid, m_ready}))
  else $error("lpps_fifo: s_valid or m_ready is X");

  // Fill level
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH)
  else $error("lpps_fifo: count %0d above DEPTH %0d", $sampled(count), DEPTH);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == DEPTH |-> !s_ready)
  else $error("lpps_fifo: s_ready asserted while full");

  a_ready_when_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) < DEPTH |-> s_ready)
  else $error("lpps_fifo: s_ready low while not full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == 0 |-> !m_valid)
  else $error("lpps_fifo: m_valid asserted while empty");

  a_valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count != 0 |-> m_valid)
  else $error("lpps_fifo: m_valid low while not empty");

  // Occupancy counted from the handshakes
  int count_model;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_model <= 0;
    end else begin
      count_model <= count_model + int'(push) - int'(pop);
    end
  end

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == count_model)
  else
    $error("lpps_fifo: count %0d, %0d from push and pop", $sampled(count), $sampled(count_model));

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
