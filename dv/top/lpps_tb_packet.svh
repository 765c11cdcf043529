// Packets, packet copies and payload pattern

function automatic keep_t keep_mask(int bytes);
  keep_t mask;
  mask = '0;
  for (int b = 0; b < KEEP_W; b++) mask[b] = (b < bytes);
  return mask;
endfunction

// Word 0 of every beat carries the packet id and word 1 the beat number, so a
// misrouted beat can be named in a message.
function automatic cell_t cell_pattern(int id, int beat);
  cell_t data;
  logic [31:0] word;
  data[31:0]  = id;
  data[63:32] = beat;
  for (int k = 2; k < CELL_W / 32; k++) begin
    word = (id * 32'h9E37_79B1) ^ ((beat * 16 + k) * 32'h85EB_CA6B);
    data[k*32+:32] = word ^ {word[15:0], word[31:16]};
  end
  return data;
endfunction

class lpps_packet;
  static int next_id = 1;

  int id;
  int src;
  int dest;
  bit mcast;
  int group;
  int cls;
  int declared_len;
  int beats;
  int last_bytes;  // 1..64, or 0 for a last tkeep of all zeros
  bit noisy_keep;
  int reserved_bits;

  longint t_arrival;
  longint t_first = -1;
  longint t_last_stored = -1;

  // Outcome, set by the model
  bit malformed;
  bit dropped;
  bit admitted;
  int stored_cells;
  int stored_bytes;
  bit errored;
  int cells_left[];  // copies that have not yet sent each cell
  int copies;

  // Memory errors flipped in by a test: an uncorrectable cell and its flipped bits
  bit ecc_errored;
  cell_t corrupt[int];

  function new(int src, int dest, int cls, int len);
    this.id = next_id++;
    this.src = src;
    this.dest = dest;
    this.cls = cls;
    this.declared_len = len;
    this.beats = len;
    this.last_bytes = 64;
  endfunction

  function logic [TUSER_IN_W-1:0] tuser();
    logic [TUSER_IN_W-1:0] user;
    user = '0;
    user[`LPPS_TUI_DEST] = dest[PORT_W-1:0];
    user[`LPPS_TUI_CLASS] = cls[1:0];
    user[`LPPS_TUI_LEN] = declared_len[7:0];
    user[`LPPS_TUI_MCAST] = mcast;
    user[`LPPS_TUI_GROUP] = group[5:0];
    for (int b = TUI_RESERVED_LO; b < TUSER_IN_W; b++) user[b] = reserved_bits[b-TUI_RESERVED_LO];
    return user;
  endfunction

  function keep_t beat_keep(int beat);
    if (beat == beats - 1) return (last_bytes == 0) ? '0 : keep_mask(last_bytes);
    return noisy_keep ? keep_t'({$urandom, $urandom}) : '1;
  endfunction

  function string describe();
    return $sformatf(
        "pkt %0d (in %0d %s %0d class %0d len %0d beats %0d)",
        id,
        src,
        mcast ? "group" : "out",
        mcast ? group : dest,
        cls,
        declared_len,
        beats
    );
  endfunction
endclass

class lpps_copy;
  lpps_packet packet;
  int dest;
  int seq;
  int plane = -1;
  longint t_dispatch = -1;
  longint t_plane = -1;
  int cells_sent;
  int beats_out;
  bit planes_reached;

  function new(lpps_packet packet, int dest, int seq);
    this.packet = packet;
    this.dest = dest;
    this.seq = seq;
  endfunction

  function string describe();
    return $sformatf("%s copy to out %0d seq %0d", packet.describe(), dest, seq);
  endfunction
endclass
