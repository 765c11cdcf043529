// PHY model of one lane in one direction: fixed latency, bit flips, lost frames and its up status
module lpps_die_phy #(
    parameter int BEAT_W  = 128,
    parameter int SIDE_W  = 40,
    parameter int LAT_MAX = 8,
    parameter int SALT    = 1
) (
    input logic tx_clk,
    input logic tx_valid,
    input logic [BEAT_W-1:0] tx_data,
    input logic [SIDE_W-1:0] tx_side,
    output logic tx_phy_up,

    input logic rx_clk,
    output logic rx_valid,
    output logic [BEAT_W-1:0] rx_data,
    output logic [SIDE_W-1:0] rx_side,
    output logic rx_phy_up,

    input var int latency,
    input var bit up,
    input var real frame_error_rate,
    input var int hit_requests,
    input var int burst_length,
    input var int drop_requests,
    input var int drop_from,
    input var longint rx_down_from,
    input var int rx_down_length,
    input var longint window_from,
    input var longint window_to,
    output longint rx_cycle,
    output int window_hits,
    output int hits_done,
    output int drops_done,
    output longint frames,
    output longint cell_frames,
    output longint flipped_frames
);
  localparam int FLIT_W = BEAT_W + SIDE_W;

  logic [LAT_MAX-1:0] valid_line;
  logic [FLIT_W-1:0] flit_line[LAT_MAX];

  // Position in the frame, counted from the first flit of a run of valid flits
  int flit;
  bit run;
  int flip_flit;
  int flip_bit;
  bit hit_this_frame;
  bit drop_this_frame;
  int burst_left;

  // A generator of its own per model, so that no two lanes hit the same frames
  int unsigned state;
  bit trace_hits;

  function automatic int unsigned draw();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  initial begin
    valid_line = '0;
    foreach (flit_line[k]) flit_line[k] = '0;
    hits_done = 0;
    drops_done = 0;
    rx_cycle = 0;
    window_hits = 0;
    burst_left = 0;
    drop_this_frame = 0;
    frames = 0;
    cell_frames = 0;
    flipped_frames = 0;
    flit = 0;
    run = 0;
    flip_flit = -1;
    state = $urandom ^ (32'h9E37_79B9 * SALT);
    if (state == 0) state = SALT;
    trace_hits = $test$plusargs("TRACE_HITS");
  end

  // Cycles of the receiving die, as read at its clock edge. A flit taken at the edge of cycle c
  // is sampled by the die at its edge of cycle c + latency.
  always @(posedge rx_clk) rx_cycle <= rx_cycle + 1;

  // Status as each die sees it in its own clock. A test can also drop the receive status alone
  // for the die's cycles from rx_down_from on, with every flit still passing.
  always @(posedge tx_clk) tx_phy_up <= up;
  always @(posedge rx_clk)
    rx_phy_up <= up && !(rx_cycle + 1 >= rx_down_from &&
                         rx_cycle + 1 < rx_down_from + rx_down_length);

  // The line is clocked by the receiver, so the flit seen at a receiver edge is
  // delivered latency edges later.
  always @(posedge rx_clk) begin
    logic [FLIT_W-1:0] flit_in;
    bit valid_in;
    bit valid_out;
    int window_bit;
    valid_in  = (tx_valid === 1'b1) && up;
    valid_out = valid_in;
    flit_in   = {tx_side, tx_data};
    if (!valid_in) begin
      run = 0;
    end else begin
      if (!run) flit = 0;
      run = 1;

      // Each frame is hit with the given rate, or when a test asks for the next cell frame, and
      // then the frames after it while a burst lasts. A test can also have the next cell frame
      // lost from a given flit on.
      if (flit == 0) begin
        frames++;
        flip_flit = -1;
        hit_this_frame = 0;
        drop_this_frame = 0;
        if (tx_side[1:0] == 2'd1) cell_frames++;
        if (tx_side[1:0] == 2'd1 && drops_done < drop_requests) begin
          drops_done++;
          drop_this_frame = 1;
        end else if (burst_left > 0) begin
          burst_left--;
          hit_this_frame = 1;
          flip_flit = draw() % 4;
          flip_bit = draw() % FLIT_W;
        end else if (tx_side[1:0] == 2'd1 && hits_done < hit_requests) begin
          hits_done++;
          hit_this_frame = 1;
          flip_flit = 0;
          flip_bit = draw() % BEAT_W;
          burst_left = burst_length - 1;
        end else if (frame_error_rate > 0.0 && real'(draw()) / 4294967296.0 < frame_error_rate) begin
          hit_this_frame = 1;
          flip_flit = draw() % 4;
          flip_bit = draw() % FLIT_W;
        end
        if (hit_this_frame) flipped_frames++;
        if (hit_this_frame && trace_hits)
          $display(
              "trace %t: %m hits frame %0d (type %0d) in flit %0d bit %0d",
              $realtime,
              frames,
              tx_side[1:0],
              flip_flit,
              flip_bit
          );
      end
      if (flit == flip_flit) flit_in[flip_bit] = ~flit_in[flip_bit];

      // A frame whose flit 3 reaches the die inside the test's window gets one flipped data bit
      if (flit == 3 && rx_cycle + latency >= window_from && rx_cycle + latency <= window_to) begin
        window_bit = draw() % BEAT_W;
        flit_in[window_bit] = ~flit_in[window_bit];
        window_hits++;
        flipped_frames++;
        if (trace_hits)
          $display(
              "trace %t: %m hits frame %0d in flit 3 bit %0d, arriving in cycle %0d",
              $realtime,
              frames,
              window_bit,
              rx_cycle + latency
          );
      end
      if (drop_this_frame && flit >= drop_from) valid_out = 0;
      flit = (flit + 1) % 4;
    end

    valid_line[0] <= valid_out;
    flit_line[0]  <= flit_in;
    for (int k = 1; k < LAT_MAX; k++) begin
      valid_line[k] <= valid_line[k-1];
      flit_line[k]  <= flit_line[k-1];
    end
  end

  always_comb begin
    rx_valid = valid_line[latency-1];
    {rx_side, rx_data} = flit_line[latency-1];
  end
endmodule
