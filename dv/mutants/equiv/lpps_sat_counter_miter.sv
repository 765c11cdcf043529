// Miter of the saturating counter against a mutated copy, both driven alike

module lpps_sat_counter_miter (
    input logic       clk,
    input logic       reset,
    input logic [4:0] events,
    input logic       clear
);

  localparam int WIDTH = 12;
  localparam int EVENT_W = 5;

  logic             started = 1'b0;
  logic             rst_n;
  logic [WIDTH-1:0] count          [2];

  // Both copies are reset in the first cycle, and any later reset is free
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && !reset;

  lpps_sat_counter #(
      .WIDTH  (WIDTH),
      .EVENT_W(EVENT_W)
  ) u_design (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_events(events),
      .s_clear (clear),
      .m_count (count[0])
  );

  lpps_sat_counter_mutant #(
      .WIDTH  (WIDTH),
      .EVENT_W(EVENT_W)
  ) u_mutant (
      .clk     (clk),
      .rst_n   (rst_n),
      .s_events(events),
      .s_clear (clear),
      .m_count (count[1])
  );

  always_comb begin
    if (started) assert (count[0] == count[1]);
  end

endmodule
