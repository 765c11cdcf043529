// Formal harness for the crosspoint credit loop
`include "lpps_defs.vh"

module lpps_xpoint_formal #(
    parameter int UNCONTENDED = 0
) (
    input logic                       clk,
    input logic [ `LPPS_WEIGHT_W-1:0] cfg_weight,
    input logic [                3:0] voq_ready,
    input logic [2*2*`LPPS_CNT_W-1:0] voq_cells,
    input logic [ 2*`LPPS_BEAT_W-1:0] cell_data
);

  localparam int NP = 2;
  localparam int PAIRS = NP * NP;
  localparam int HDR_W = `LPPS_HDR_W;
  localparam int BEAT_W = `LPPS_BEAT_W;

  // Write one beat behind the ibuf read: beat 0 three cycles after the
  // decision, as in the credit loop table of the architecture
  localparam int FORWARD_STAGES = 2;

  // A strobe five cycles after the decision is counted at the input in the
  // sixth and used by the decision two slots after the one that took it
  localparam int RETURN_LIMIT = 5;

  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  logic [`LPPS_PHASE_W-1:0] slot_phase;

  lpps_slot_phase u_phase (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_phase(slot_phase)
  );

  // Input schedulers of plane 0, one class
  logic [           NP-1:0] sched_valid;
  logic [ `LPPS_PORT_W-1:0] sched_dest  [NP];
  logic [`LPPS_CLASS_W-1:0] sched_class [NP];
  logic [        PAIRS-1:0] credit;
  logic [           NP-1:0] voq_ready_in[NP];

  always_comb begin
    for (int port = 0; port < NP; port++) voq_ready_in[port] = voq_ready[port*NP+:NP];
    if (UNCONTENDED != 0) voq_ready_in[1][0] = 1'b0;
  end

  lpps_isch #(
      .NUM_PORTS  (NP),
      .NUM_CLASSES(1),
      .PLANE_INDEX(0)
  ) u_isch0 (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_phase   (slot_phase),
      .cfg_weight   (cfg_weight),
      .s_voq_ready  (voq_ready_in[0]),
      .s_voq_cells  (voq_cells[0+:2*`LPPS_CNT_W]),
      .s_credit     (credit[0+:NP]),
      .m_sched_valid(sched_valid[0]),
      .m_sched_dest (sched_dest[0]),
      .m_sched_class(sched_class[0])
  );

  lpps_isch #(
      .NUM_PORTS  (NP),
      .NUM_CLASSES(1),
      .PLANE_INDEX(0)
  ) u_isch1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_phase   (slot_phase),
      .cfg_weight   (cfg_weight),
      .s_voq_ready  (voq_ready_in[1]),
      .s_voq_cells  (voq_cells[2*`LPPS_CNT_W+:2*`LPPS_CNT_W]),
      .s_credit     (credit[NP+:NP]),
      .m_sched_valid(sched_valid[1]),
      .m_sched_dest (sched_dest[1]),
      .m_sched_class(sched_class[1])
  );

  // Input buffer read and serializer, reduced to its fixed latency
  logic [      NP-1:0] forward_valid[FORWARD_STAGES];
  logic                forward_dest [FORWARD_STAGES] [NP];
  logic [         1:0] beats_left   [            NP];
  logic                beat_dest    [            NP];

  logic [      NP-1:0] plane_valid;
  logic [      NP-1:0] plane_sop;
  logic [NP*HDR_W-1:0] plane_hdr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < FORWARD_STAGES; stage++) forward_valid[stage] <= '0;
      for (int port = 0; port < NP; port++) beats_left[port] <= '0;
    end else begin
      forward_valid[0] <= sched_valid;
      for (int port = 0; port < NP; port++) forward_dest[0][port] <= sched_dest[port][0];
      for (int stage = 1; stage < FORWARD_STAGES; stage++) begin
        forward_valid[stage] <= forward_valid[stage-1];
        forward_dest[stage]  <= forward_dest[stage-1];
      end
      for (int port = 0; port < NP; port++) begin
        if (forward_valid[FORWARD_STAGES-1][port]) begin
          beats_left[port] <= 2'd3;
          beat_dest[port]  <= forward_dest[FORWARD_STAGES-1][port];
        end else if (beats_left[port] != 2'd0) begin
          beats_left[port] <= beats_left[port] - 2'd1;
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NP; port++) begin
      plane_sop[port] = forward_valid[FORWARD_STAGES-1][port];
      plane_valid[port] = plane_sop[port] || (beats_left[port] != 2'd0);
      plane_hdr[port*HDR_W+:HDR_W] = '0;
      plane_hdr[port*HDR_W+:`LPPS_PORT_W] = {3'b000, forward_dest[FORWARD_STAGES-1][port]};
    end
  end

  // Plane 0 at two ports
  logic [       NP-1:0] out_valid;
  logic [       NP-1:0] out_sop;
  logic [NP*BEAT_W-1:0] out_data;
  logic [ NP*HDR_W-1:0] out_hdr;
  logic                 plane_empty;

  lpps_plane #(
      .NUM_PORTS  (NP),
      .PLANE_INDEX(0)
  ) u_plane (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_flush     (1'b0),
      .s_valid     (plane_valid),
      .s_sop       (plane_sop),
      .s_data      (cell_data),
      .s_hdr       (plane_hdr),
      .m_credit    (credit),
      .m_take      (),
      .s_out_room  ({NP{1'b1}}),
      .m_valid     (out_valid),
      .m_sop       (out_sop),
      .m_data      (out_data),
      .m_hdr       (out_hdr),
      .m_empty     (plane_empty),
      .m_ecc_corr  (),
      .m_ecc_uncorr(),
      .m_ecc_fatal ()
  );

  // Credit conservation per crosspoint, input i to output j
  int held   [PAIRS];
  int forward[PAIRS];
  int cells  [PAIRS];

  always_comb begin
    for (int source = 0; source < NP; source++) begin
      for (int target = 0; target < NP; target++) begin
        automatic int pair = source * NP + target;
        held[pair] = (source == 0) ? int'(u_isch0.credit_reg[target*2+:2])
                                   : int'(u_isch1.credit_reg[target*2+:2]);
        forward[pair] = int'(sched_valid[source] && sched_dest[source] == 4'(target));
        for (int stage = 0; stage < FORWARD_STAGES; stage++) begin
          forward[pair] += int'(forward_valid[stage][source] &&
                                forward_dest[stage][source] == 1'(target));
        end
        cells[pair] = int'(u_plane.xpoint_cells[2*pair+:2]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        assert (cells[pair] <= 2);
        assert (held[pair] <= 2);
        assert (held[pair] + forward[pair] + cells[pair] + int'(credit[pair]) == 2);
      end
    end
  end

  // Age of the credits of crosspoint (0, 0), oldest first. Credits come back
  // in the order they were taken, because the crosspoint is a FIFO.
  logic [3:0] age         [2];
  logic [1:0] outstanding;
  logic       taken;

  assign taken = u_isch0.credit_taken[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 2'd0;
    end else begin
      automatic logic [3:0] next_age[2];
      automatic logic [1:0] count = outstanding;
      for (int entry = 0; entry < 2; entry++) begin
        next_age[entry] = (age[entry] == 4'hf) ? age[entry] : age[entry] + 4'd1;
      end
      if (credit[0] && count != 2'd0) begin
        next_age[0] = next_age[1];
        count = count - 2'd1;
      end
      if (taken) begin
        next_age[count[0]] = 4'd1;
        count = count + 2'd1;
      end
      outstanding <= count;
      age <= next_age;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (32'(outstanding) == 2 - held[0]);
      if (UNCONTENDED != 0 && credit[0]) begin
        assert (age[0] <= RETURN_LIMIT);
      end
    end
  end

endmodule
