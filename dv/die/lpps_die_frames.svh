// Frames at the receive pins of every die, checked against their CRC-32C

typedef logic [BEAT_W+SIDE_W-1:0] pin_flit_t;

typedef struct {
  int direction;
  int lane;
  longint cycle;
  bit cut;
} pin_frame_t;

// A test turns the check on. Cycles are those of the receiving die, as its PHY models count them.
bit frame_check;
pin_frame_t bad_frames[$];
longint frames_checked[2][LANES];
longint last_frame_end[2][LANES];
longint status_low_first[2][LANES];
longint status_low_last[2][LANES];
int status_low_cycles[2][LANES];

int pin_flit[2][LANES];
pin_flit_t pin_flits[2][LANES][4];

initial begin
  foreach (pin_flit[d, l]) begin
    pin_flit[d][l] = 0;
    last_frame_end[d][l] = -1;
  end
  clear_status_log();
end

function automatic void clear_status_log();
  foreach (status_low_cycles[d, l]) begin
    status_low_first[d][l]  = -1;
    status_low_last[d][l]   = -1;
    status_low_cycles[d][l] = 0;
  end
endfunction

// The frame in the fields of the link testbench's CRC reference
function automatic logic [31:0] frame_crc(int direction, int lane);
  lpps_link_tb_pkg::frame_data_t data;
  lpps_link_tb_pkg::frame_side_t side;
  for (int f = 0; f < 4; f++) begin
    data[f*BEAT_W+:BEAT_W] = pin_flits[direction][lane][f][BEAT_W-1:0];
    side[f*SIDE_W+:SIDE_W] = pin_flits[direction][lane][f][BEAT_W+:SIDE_W];
  end
  return lpps_link_tb_pkg::frame_crc(data, side);
endfunction

// Flits are counted from the first valid flit of a run, as the receiver counts them
function automatic void pin_flit_in(int direction, int lane, logic valid, pin_flit_t flit,
                                    logic status, longint cycle);
  if (status !== 1'b1) begin
    if (status_low_cycles[direction][lane] == 0) status_low_first[direction][lane] = cycle;
    status_low_last[direction][lane] = cycle;
    status_low_cycles[direction][lane]++;
  end
  if (valid !== 1'b1) begin
    if (frame_check && pin_flit[direction][lane] != 0)
      bad_frames.push_back('{direction, lane, cycle, 1});
    pin_flit[direction][lane] = 0;
    return;
  end
  pin_flits[direction][lane][pin_flit[direction][lane]] = flit;
  if (pin_flit[direction][lane] == 3) begin
    last_frame_end[direction][lane] = cycle;
    if (frame_check) begin
      frames_checked[direction][lane]++;
      if (frame_crc(direction, lane) !== flit[BEAT_W+8+:32])
        bad_frames.push_back('{direction, lane, cycle, 0});
    end
  end
  pin_flit[direction][lane] = (pin_flit[direction][lane] + 1) % 4;
endfunction

for (genvar p = 0; p < NUM_PLANES; p++) begin : g_pin_frames
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_lane
    localparam int L = p * NUM_PORTS + i;

    always @(posedge plane_clk[p])
      pin_flit_in(TO_PLANE, L, g_plane[p].rx_valid[i], {
                  g_plane[p].rx_side[i*SIDE_W+:SIDE_W], g_plane[p].rx_data[i*BEAT_W+:BEAT_W]},
                  g_plane[p].rx_phy_up[i], phy_rx_cycle[TO_PLANE][L]);

    always @(posedge clk)
      pin_flit_in(TO_PORT, L, port_rx_valid[L], {
                  port_rx_side[L*SIDE_W+:SIDE_W], port_rx_data[L*BEAT_W+:BEAT_W]},
                  port_rx_phy_up[L], phy_rx_cycle[TO_PORT][L]);
  end
end

function automatic longint frames_checked_total();
  longint total = 0;
  foreach (frames_checked[d, l]) total += frames_checked[d][l];
  return total;
endfunction

// Every bad frame logged since the last judgement must be one of `count` expected ones on the
// given lane, ending within [from, to]. A frame cut short is never expected.
function automatic void expect_bad_frames(int direction, int lane, longint from, longint to,
                                          int count, string what);
  int seen = 0;
  foreach (bad_frames[k]) begin
    pin_frame_t frame;
    frame = bad_frames[k];
    if (frame.cut)
      env.fail($sformatf(
               "%s: frame cut short at the pins of %s before cycle %0d",
               what,
               lane_name(
                   frame.direction, frame.lane
               ),
               frame.cycle
               ));
    else if (frame.direction != direction || frame.lane != lane || frame.cycle < from ||
             frame.cycle > to)
      env.fail($sformatf(
               "%s: frame with a bad CRC at the pins of %s, flit 3 in cycle %0d",
               what,
               lane_name(
                   frame.direction, frame.lane
               ),
               frame.cycle
               ));
    else seen++;
  end
  if (seen != count)
    env.fail($sformatf("%s: %0d frames with a bad CRC at the pins, expected %0d", what, seen, count
             ));
  bad_frames.delete();
endfunction
