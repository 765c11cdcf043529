// Checker for lpps_ecred

// Shadow request queues per (class, input) are filled from s_req_* and
// emptied by the grant strobes, so they give the length and plane of every
// grant. The pool counts below are built from those and from s_ret_*.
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
    input logic                             clk,
    input logic                             rst_n,
    input logic [   NUM_CLASSES*CNT_W-1:0]  cfg_pool_size,
    input logic [           NUM_PORTS-1:0]  s_req_valid,
    input logic [   NUM_PORTS*CLASS_W-1:0]  s_req_class,
    input logic [     NUM_PORTS*LEN_W-1:0]  s_req_len,
    input logic [   NUM_PORTS*PLANE_W-1:0]  s_req_plane,
    input logic [         NUM_CLASSES-1:0]  m_grant_valid,
    input logic [  NUM_CLASSES*PORT_W-1:0]  m_grant_input,
    input logic                             s_ret_valid,
    input logic [             CLASS_W-1:0]  s_ret_class,
    input logic [             PLANE_W-1:0]  s_ret_plane,
    input logic [           APPLIED_W-1:0]  applied,
    input logic [         GRANT_LEN_W-1:0]  grant_len
);

  localparam int NUM_QUEUES = NUM_CLASSES * NUM_PORTS;
  localparam int SHADOW_DEPTH = 8;

  int queue_len[NUM_QUEUES][SHADOW_DEPTH];
  int queue_count[NUM_QUEUES];
  int in_use[NUM_CLASSES];
  int plane_reserved[NUM_PLANES];
  int debt;
  int size_limit[NUM_CLASSES];
  int size_limit_prev[NUM_CLASSES];
  int debt_prev;
  int strobe_len_prev;
  logic ret_valid_prev;
  logic [CLASS_W-1:0] ret_class_prev;

  function automatic int effective_size(int class_index);
    int config_size;
    int applied_size;
    config_size  = int'(cfg_pool_size[class_index*CNT_W+:CNT_W]);
    applied_size = int'(applied[class_index*CNT_W+:CNT_W]);
    return (config_size < applied_size) ? config_size : applied_size;
  endfunction

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      size_limit[class_index] = effective_size(class_index);
    end
  end

  always_ff @(posedge clk) begin
    int granted_len;
    int total;
    if (!rst_n) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        queue_count[queue] <= 0;
      end
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        in_use[class_index] <= 0;
        size_limit_prev[class_index] <= 0;
      end
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        plane_reserved[plane] <= 0;
      end
      debt <= 0;
      debt_prev <= 0;
      strobe_len_prev <= 0;
      ret_valid_prev <= 1'b0;
      ret_class_prev <= '0;
    end else begin
      automatic int next_in_use[NUM_CLASSES] = in_use;
      automatic int next_reserved[NUM_PLANES] = plane_reserved;
      automatic int next_count[NUM_QUEUES] = queue_count;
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
            else $error("lpps_ecred: class %0d input %0d granted %0d cells, oldest request is %0d",
                        class_index, input_index, grant_len, granted_len);

            // The decision was taken in the previous cycle, before that
            // cycle's return and after its grant strobe
            begin
              automatic int decided_in_use = in_use[class_index] +
                  int'(ret_valid_prev && (int'(ret_class_prev) == class_index));
              a_pool_size :
              assert (decided_in_use + granted_len <= size_limit_prev[class_index])
              else $error("lpps_ecred: class %0d grant of %0d cells over its size %0d with %0d in use",
                          class_index, granted_len, size_limit_prev[class_index], decided_in_use);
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
          else $error("lpps_ecred: request FIFO of class %0d input %0d overfilled", class_index,
                      input_index);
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

      total = 0;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        total += next_in_use[class_index];
      end
      a_buffer_total :
      assert (total <= EBUF_CELLS)
      else $error("lpps_ecred: %0d cells reserved, above the %0d of the buffer", total, EBUF_CELLS);

      queue_count <= next_count;
      in_use <= next_in_use;
      debt <= debt + granted_len - ((debt + granted_len) > 0 ? 1 : 0);
      size_limit_prev <= size_limit;
      debt_prev <= debt;
      strobe_len_prev <= granted_len;
      ret_valid_prev <= s_ret_valid;
      ret_class_prev <= s_ret_class;
    end
  end

endmodule

bind lpps_ecred lpps_ecred_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_PLANES (NUM_PLANES),
    .NUM_CLASSES(NUM_CLASSES),
    .EBUF_CELLS (EBUF_CELLS),
    .LMAX       (LMAX)
) u_ecred_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_pool_size(cfg_pool_cap),
    .s_req_valid  (s_req_valid),
    .s_req_class  (s_req_class),
    .s_req_len    (s_req_len),
    .s_req_plane  (s_req_plane),
    .m_grant_valid(m_grant_valid),
    .m_grant_input(m_grant_input),
    .s_ret_valid  (s_ret_valid),
    .s_ret_class  (s_ret_class),
    .s_ret_plane  (s_ret_plane),
    .applied      (applied_reg),
    .grant_len    (grant_len_reg)
);
