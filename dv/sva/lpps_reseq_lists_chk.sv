// Checker for lpps_reseq_lists
`include "lpps_defs.vh"

module lpps_reseq_lists_chk #(
    parameter int NUM_PORTS   = 16,
    parameter int NUM_CLASSES = 4,
    parameter int NUM_FLOWS   = NUM_PORTS * NUM_CLASSES
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_done_valid,
    input logic [ `LPPS_PORT_W-1:0] s_done_src,
    input logic [`LPPS_CLASS_W-1:0] s_done_class,
    input logic [  `LPPS_SEQ_W-1:0] s_done_seq,
    input logic [    NUM_FLOWS-1:0] m_ready,
    input logic [  NUM_CLASSES-1:0] m_class_ready,
    input logic                     s_pick_valid,
    input logic [    NUM_FLOWS-1:0] s_pick_flow,
    input logic [  `LPPS_SEQ_W-1:0] pop_seq,
    input logic                     stopped,
    input logic                     stop_seen
);

  localparam int SEQ_MOD = 1 << `LPPS_SEQ_W;

  // The flow's next packet must make it ready within this many cycles, the
  // time to load a head from the link table after the packet ahead left.
  // A stop ends the bound from the cycle after it, as in the formal proof,
  // because readiness in the stop cycle was registered before it.
  localparam int READY_LIMIT = 4;

  // The completed bit at each flow's next sequence number is kept as a
  // vector, and a wait is counted only for the flows that wait, so a cycle
  // touches the flows with an event alone.
  logic [  SEQ_MOD-1:0] completed   [NUM_FLOWS];
  int                   next_seq    [NUM_FLOWS];
  int                   waiting     [NUM_FLOWS];
  logic [NUM_FLOWS-1:0] head_done;
  logic [NUM_FLOWS-1:0] counting;
  logic [NUM_FLOWS-1:0] late;
  int                   pick_index;
  logic                 release_ok;
  logic                 complete_ok;
  logic [NUM_FLOWS-1:0] ready_ok;
  logic [NUM_FLOWS-1:0] waiting_ok;

  always_comb begin
    pick_index = 0;
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      if (s_pick_flow[flow]) pick_index = flow;
    end
  end

  always_comb begin
    automatic int done_flow = int'(s_done_class) * NUM_PORTS + int'(s_done_src);
    complete_ok = !s_done_valid || !completed[done_flow][s_done_seq];
    release_ok = !s_pick_valid || (int'(pop_seq) == next_seq[pick_index] &&
        completed[pick_index][pop_seq]);
    ready_ok = ~m_ready | head_done;
    waiting_ok = ~late | {NUM_FLOWS{stop_seen}};
  end

  // Whether the flow's next packet is complete after this edge's updates
  function automatic logic head_after(int flow);
    automatic int   done_flow = int'(s_done_class) * NUM_PORTS + int'(s_done_src);
    automatic logic picked = s_pick_valid && flow == pick_index;
    automatic int   seq = picked ? (next_seq[flow] + 1) % SEQ_MOD : next_seq[flow];
    automatic logic done = completed[flow][seq];
    if (picked && seq == next_seq[flow]) done = 1'b0;
    if (s_done_valid && flow == done_flow && int'(s_done_seq) == seq) done = 1'b1;
    return done;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        completed[flow] <= '0;
        next_seq[flow]  <= 0;
        waiting[flow]   <= 0;
      end
      head_done <= '0;
      counting  <= '0;
      late      <= '0;
    end else begin
      automatic int done_flow = int'(s_done_class) * NUM_PORTS + int'(s_done_src);
      automatic logic [NUM_FLOWS-1:0] waits = head_done & ~m_ready;

      if (s_done_valid) begin
        completed[done_flow][s_done_seq] <= 1'b1;
        head_done[done_flow] <= head_after(done_flow);
      end
      if (s_pick_valid) begin
        completed[pick_index][next_seq[pick_index]] <= 1'b0;
        next_seq[pick_index] <= (next_seq[pick_index] + 1) % SEQ_MOD;
        head_done[pick_index] <= head_after(pick_index);
      end

      // Cycles each flow has had its next packet complete and not ready
      counting <= waits;
      if ((waits | counting) != '0) begin
        for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
          if (waits[flow]) begin
            waiting[flow] <= waiting[flow] + 1;
            late[flow]    <= waiting[flow] + 1 >= READY_LIMIT;
          end else if (counting[flow]) begin
            waiting[flow] <= 0;
            late[flow]    <= 1'b0;
          end
        end
      end
    end
  end

  a_complete_once :
  assert property (@(posedge clk) disable iff (!rst_n) complete_ok)
  else $error("lpps_reseq_lists: flow packet %0d completed twice", s_done_seq);

  a_release_next :
  assert property (@(posedge clk) disable iff (!rst_n) release_ok)
  else
    $error(
        "lpps_reseq_lists: flow %0d released sequence %0d, next is %0d",
        pick_index,
        pop_seq,
        next_seq[pick_index]
    );

  a_ready_present :
  assert property (@(posedge clk) disable iff (!rst_n) &ready_ok)
  else $error("lpps_reseq_lists: flow ready without its next packet (%b)", ~ready_ok);

  a_ready_within :
  assert property (@(posedge clk) disable iff (!rst_n) &waiting_ok)
  else
    $error(
        "lpps_reseq_lists: next packet waited %0d cycles for readiness (%b)",
        READY_LIMIT,
        ~waiting_ok
    );

  // A stop, from the output buffer or a failed link, leaves nothing ready
  // from the next cycle, so the scheduler picks no further packet
  a_stop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) stopped |=> m_ready == '0 && m_class_ready == '0)
  else $error("lpps_reseq_lists: flows ready after a stop (%b)", $sampled(m_ready));

endmodule

bind lpps_reseq_lists lpps_reseq_lists_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_CLASSES(NUM_CLASSES)
) u_lists_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_done_valid (s_done_valid),
    .s_done_src   (s_done_src),
    .s_done_class (s_done_class),
    .s_done_seq   (s_done_seq),
    .m_ready      (m_ready),
    .m_class_ready(m_class_ready),
    .s_pick_valid (s_pick_valid),
    .s_pick_flow  (s_pick_flow),
    .pop_seq      (ctx_seq[pop_context*`LPPS_SEQ_W+:`LPPS_SEQ_W]),
    .stopped      (stopped_reg || s_stop),
    .stop_seen    (stopped_reg)
);
