// Miter of the output buffer's gearboxes against a mutated copy, both driven alike
`include "lpps_defs.vh"

module lpps_reasm_gearbox_miter (
    input logic                                     clk,
    input logic                                     stop,
    input logic [             `LPPS_NUM_PLANES-1:0] valid,
    input logic [             `LPPS_NUM_PLANES-1:0] sop,
    input logic [`LPPS_NUM_PLANES*`LPPS_BEAT_W-1:0] data,
    input logic [ `LPPS_NUM_PLANES*`LPPS_HDR_W-1:0] hdr
);

  localparam int NUM_PORTS = 2;
  localparam int NUM_PLANES = `LPPS_NUM_PLANES;
  localparam int CONTEXT_AW = `LPPS_PLANE_W + 1 + `LPPS_CLASS_W;

  logic started = 1'b0;
  logic rst_n;
  logic [`LPPS_PHASE_W-1:0] slot_phase;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  lpps_slot_phase u_slot_phase (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_phase(slot_phase)
  );

  logic                     tail_valid   [2];
  logic [   CONTEXT_AW-1:0] tail_context [2];
  logic                     write_valid  [2];
  logic [`LPPS_PLANE_W-1:0] write_plane  [2];
  logic [ `LPPS_CELL_W-1:0] write_cell   [2];
  logic [  `LPPS_HDR_W-1:0] write_hdr    [2];
  logic [   CONTEXT_AW-1:0] write_context[2];
  logic [   NUM_PLANES-1:0] busy         [2];

  lpps_reasm_gearbox #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES),
      .CONTEXT_AW(CONTEXT_AW)
  ) u_design (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_phase     (slot_phase),
      .s_stop         (stop),
      .s_valid        (valid),
      .s_sop          (sop),
      .s_data         (data),
      .s_hdr          (hdr),
      .m_tail_valid   (tail_valid[0]),
      .m_tail_context (tail_context[0]),
      .m_write_valid  (write_valid[0]),
      .m_write_plane  (write_plane[0]),
      .m_write_cell   (write_cell[0]),
      .m_write_hdr    (write_hdr[0]),
      .m_write_context(write_context[0]),
      .m_busy         (busy[0])
  );

  lpps_reasm_gearbox_mutant #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_PLANES(NUM_PLANES),
      .CONTEXT_AW(CONTEXT_AW)
  ) u_mutant (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_phase     (slot_phase),
      .s_stop         (stop),
      .s_valid        (valid),
      .s_sop          (sop),
      .s_data         (data),
      .s_hdr          (hdr),
      .m_tail_valid   (tail_valid[1]),
      .m_tail_context (tail_context[1]),
      .m_write_valid  (write_valid[1]),
      .m_write_plane  (write_plane[1]),
      .m_write_cell   (write_cell[1]),
      .m_write_hdr    (write_hdr[1]),
      .m_write_context(write_context[1]),
      .m_busy         (busy[1])
  );

  always_comb begin
    if (rst_n) begin
      assert (tail_valid[0] == tail_valid[1]);
      assert (write_valid[0] == write_valid[1]);
      assert (busy[0] == busy[1]);
      if (tail_valid[0]) assert (tail_context[0] == tail_context[1]);
      if (write_valid[0]) begin
        assert (write_plane[0] == write_plane[1]);
        assert (write_cell[0] == write_cell[1]);
        assert (write_hdr[0] == write_hdr[1]);
        assert (write_context[0] == write_context[1]);
      end
    end
  end

  // Plane ports as the planes drive them: a cell is BEATS beats in a row,
  // beat 0 in phase p + 5
  for (genvar p = 0; p < NUM_PLANES; p++) begin : g_plane
    logic [`LPPS_PHASE_W-1:0] left;

    always_ff @(posedge clk) begin
      if (!rst_n) left <= '0;
      else if (valid[p] && sop[p]) left <= `LPPS_PHASE_W'(`LPPS_BEATS_PER_CELL - 1);
      else if (valid[p]) left <= left - 1'b1;
    end

    always_comb begin
      if (rst_n) begin
        assume (!sop[p] || valid[p]);
        if (left != 0)
          assume (valid[p] && !sop[p]);
          else if (valid[p]) assume (sop[p] && slot_phase == `LPPS_PHASE_W'(p + 5));
      end
    end
  end

endmodule
