// Checker for lpps_ecred
`include "lpps_defs.vh"

// Shadow request queues per (class, input) are filled from s_req_* and
// emptied by the grant strobes, so they give the length of every grant. The
// cells in use per class are built from those and from s_ret_*. A cap or a
// lower minimum on the configuration ports governs the grant decisions from
// two cycles later, and a decision is shown on the strobe a cycle after it.
module lpps_ecred_chk #(
    parameter int NUM_PORTS   = 16,
    parameter int NUM_PLANES  = 4,
    parameter int NUM_CLASSES = 4,
    parameter int EBUF_CELLS  = 2048,
    parameter int LMAX        = 144,
    parameter int FIFO_DEPTH  = 4,
    parameter int CNT_W       = 12,
    parameter int CLASS_W     = 2,
    parameter int LEN_W       = 8,
    parameter int PLANE_W     = 2,
    parameter int PORT_W      = 4,
    parameter int APPLIED_W   = NUM_CLASSES * CNT_W,
    parameter int GRANT_LEN_W = LEN_W
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [ NUM_CLASSES*CNT_W-1:0] cfg_pool_min,
    input logic [ NUM_CLASSES*CNT_W-1:0] cfg_pool_cap,
    input logic [         NUM_PORTS-1:0] s_req_valid,
    input logic [ NUM_PORTS*CLASS_W-1:0] s_req_class,
    input logic [   NUM_PORTS*LEN_W-1:0] s_req_len,
    input logic [ NUM_PORTS*PLANE_W-1:0] s_req_plane,
    input logic [       NUM_CLASSES-1:0] m_grant_valid,
    input logic [NUM_CLASSES*PORT_W-1:0] m_grant_input,
    input logic                          s_ret_valid,
    input logic [           CLASS_W-1:0] s_ret_class,
    input logic [           PLANE_W-1:0] s_ret_plane,
    input logic [         APPLIED_W-1:0] applied,
    input logic [       GRANT_LEN_W-1:0] grant_len,
    input logic                          step
);

  localparam int NUM_QUEUES = NUM_CLASSES * NUM_PORTS;
  localparam int SHADOW_DEPTH = 8;

  localparam int CAP_DELAY = 3;

  int queue_len[NUM_QUEUES][SHADOW_DEPTH];
  int queue_count[NUM_QUEUES];
  int in_use[NUM_CLASSES];
  int debt;
  int debt_prev;
  int strobe_len_prev;
  logic ret_valid_prev;
  logic [CLASS_W-1:0] ret_class_prev;
  logic [NUM_CLASSES*CNT_W-1:0] cap_seen[CAP_DELAY];
  logic [NUM_CLASSES*CNT_W-1:0] min_seen[2];
  logic [APPLIED_W-1:0] applied_prev;
  logic grant_prev;

  function automatic int field(logic [NUM_CLASSES*CNT_W-1:0] bus, int class_index);
    return int'(bus[class_index*CNT_W+:CNT_W]);
  endfunction

  always_ff @(posedge clk) begin
    int granted_len;
    int total;
    if (!rst_n) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        queue_count[queue] <= 0;
      end
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        in_use[class_index] <= 0;
      end
      debt <= 0;
      // Reset values of the unit: no cap yet, every minimum at LMAX
      for (int stage = 0; stage < CAP_DELAY; stage++) cap_seen[stage] <= '0;
      min_seen[0] <= {NUM_CLASSES{CNT_W'(LMAX)}};
      min_seen[1] <= {NUM_CLASSES{CNT_W'(LMAX)}};
      applied_prev <= {NUM_CLASSES{CNT_W'(LMAX)}};
      grant_prev <= 1'b0;
      debt_prev <= 0;
      strobe_len_prev <= 0;
      ret_valid_prev <= 1'b0;
      ret_class_prev <= '0;
    end else begin
      automatic int next_in_use[NUM_CLASSES] = in_use;
      automatic int next_count [ NUM_QUEUES] = queue_count;
      automatic int claims = 0;
      granted_len = 0;

      // At most one grant per output and cycle
      a_one_grant :
      assert ($onehot0(m_grant_valid))
      else $error("lpps_ecred: grants %b in one cycle", m_grant_valid);

      // Grant: pops the oldest request of its flow
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (m_grant_valid[class_index]) begin
          automatic int input_index = int'(m_grant_input[class_index*PORT_W+:PORT_W]);
          automatic int queue = class_index * NUM_PORTS + input_index;
          if (input_index >= NUM_PORTS || queue_count[queue] == 0) begin
            $error("lpps_ecred: grant to class %0d input %0d with no request pending", class_index,
                   input_index);
          end else begin
            granted_len = queue_len[queue][0];
            a_grant_order :
            assert (int'(grant_len) == granted_len)
            else
              $error(
                  "lpps_ecred: class %0d input %0d granted %0d cells, oldest request is %0d",
                  class_index,
                  input_index,
                  grant_len,
                  granted_len
              );

            // The decision was taken in the previous cycle, before that
            // cycle's return and after its grant strobe. A cap lowered below
            // the cells in use only stops further grants.
            begin
              automatic
              int
              decided_in_use = in_use[class_index] +
                  int'(ret_valid_prev && (int'(ret_class_prev) == class_index));
              automatic int cap = field(cap_seen[CAP_DELAY-1], class_index);
              a_pool_cap :
              assert (decided_in_use + granted_len <= cap)
              else
                $error(
                    "lpps_ecred: class %0d grant of %0d cells over its cap %0d with %0d in use",
                    class_index,
                    granted_len,
                    cap,
                    decided_in_use
                );
            end

            a_pacing :
            assert (debt_prev + strobe_len_prev < LMAX)
            else $error("lpps_ecred: grant with a pacing debt of %0d", debt_prev + strobe_len_prev);

            for (int entry = 0; entry < SHADOW_DEPTH - 1; entry++) begin
              queue_len[queue][entry] <= queue_len[queue][entry+1];
            end
            next_count[queue]--;
            next_in_use[class_index] += granted_len;
          end
        end
      end

      // Requests: never more than the FIFO depth pending per flow
      for (int input_index = 0; input_index < NUM_PORTS; input_index++) begin
        if (s_req_valid[input_index]) begin
          automatic int class_index = int'(s_req_class[input_index*CLASS_W+:CLASS_W]);
          automatic int queue = class_index * NUM_PORTS + input_index;
          a_fifo_room :
          assert (next_count[queue] < FIFO_DEPTH)
          else
            $error(
                "lpps_ecred: request FIFO of class %0d input %0d overfilled",
                class_index,
                input_index
            );
          if (next_count[queue] < SHADOW_DEPTH) begin
            queue_len[queue][next_count[queue]] <= int'(s_req_len[input_index*LEN_W+:LEN_W]);
            next_count[queue]++;
          end
        end
      end

      // Returns
      if (s_ret_valid) begin
        a_return_in_use :
        assert (next_in_use[s_ret_class] > 0)
        else $error("lpps_ecred: return to class %0d with no cell in use", s_ret_class);
        next_in_use[s_ret_class]--;
      end

      // Cells in use of this cycle count the grant on the strobe and not
      // this cycle's return
      total = 0;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        automatic
        int
        used_now = in_use[class_index] + (m_grant_valid[class_index] ? granted_len : 0);
        automatic int minimum = field(applied, class_index);
        total += used_now;
        claims += (used_now > minimum) ? used_now : minimum;
      end
      a_buffer_total :
      assert (total <= EBUF_CELLS)
      else $error("lpps_ecred: %0d cells reserved, above the %0d of the buffer", total, EBUF_CELLS);
      a_claims :
      assert (claims <= EBUF_CELLS)
      else
        $error("lpps_ecred: claims of %0d cells, above the %0d of the buffer", claims, EBUF_CELLS);

      // Applied minimums: never above what the port showed two cycles ago,
      // and raised only after two cycles whose decisions granted nothing
      begin
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          a_min_applied :
          assert (field(applied, class_index) <= field(min_seen[1], class_index))
          else
            $error(
                "lpps_ecred: class %0d applies minimum %0d above the configured %0d",
                class_index,
                field(
                    applied, class_index
                ),
                field(
                    min_seen[1], class_index
                )
            );
          if (field(applied, class_index) > field(applied_prev, class_index)) begin
            a_raise_alone :
            assert (m_grant_valid == '0 && !grant_prev)
            else
              $error(
                  "lpps_ecred: class %0d minimum raised to %0d next to a grant decision",
                  class_index,
                  field(
                      applied, class_index
                  )
              );
          end
        end
      end

      queue_count <= next_count;
      in_use <= next_in_use;
      debt <= debt + granted_len - ((debt + granted_len) > 0 ? 1 : 0);
      cap_seen[0] <= cfg_pool_cap;
      for (int stage = 1; stage < CAP_DELAY; stage++) cap_seen[stage] <= cap_seen[stage-1];
      min_seen[0] <= cfg_pool_min;
      min_seen[1] <= min_seen[0];
      applied_prev <= applied;
      grant_prev <= |m_grant_valid;
      debt_prev <= debt;
      strobe_len_prev <= granted_len;
      ret_valid_prev <= s_ret_valid;
      ret_class_prev <= s_ret_class;
    end
  end

  // The store works out the rooms of a step cycle with no grant term
  a_step_alone :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> m_grant_valid == '0)
  else $error("lpps_ecred: grant presented in the cycle of a raise step");

endmodule

bind lpps_ecred lpps_ecred_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_PLANES (NUM_PLANES),
    .NUM_CLASSES(NUM_CLASSES),
    .EBUF_CELLS (EBUF_CELLS),
    .LMAX       (LMAX),
    .PLANE_W    (`LPPS_PLANE_W),
    .PORT_W     (`LPPS_PORT_W)
) u_ecred_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_pool_min (cfg_pool_min),
    .cfg_pool_cap (cfg_pool_cap),
    .s_req_valid  (s_req_valid),
    .s_req_class  (s_req_class),
    .s_req_len    (s_req_len),
    .s_req_plane  (s_req_plane),
    .m_grant_valid(m_grant_valid),
    .m_grant_input(m_grant_input),
    .s_ret_valid  (s_ret_valid),
    .s_ret_class  (s_ret_class),
    .s_ret_plane  (s_ret_plane),
    .applied      (u_store.applied_reg),
    .grant_len    (grant_len_reg),
    .step         (u_store.step_reg)
);
