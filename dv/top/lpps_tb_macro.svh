// Bit flips in the simulation models of the RAM macros

typedef struct {
  longint cycle;
  int word;
  int bits;
} macro_hit_t;

typedef struct {
  longint cycle;
  int word;
  logic [255:0] data;
} macro_write_t;

typedef class lpps_macro_tap;

// One flip, taken by the first accepted write into any macro that holds it
class lpps_flip_shot;
  logic [255:0] mask;
  bit taken;
  lpps_macro_tap macro;
  int word;
  logic [255:0] data;
  longint cycle;

  function new(logic [255:0] mask);
    this.mask = mask;
  endfunction

  virtual function bit accept(lpps_macro_tap macro, logic [255:0] data);
    return 1;
  endfunction
endclass

// Packets by id, so a cell-store write can be traced to its packet
class lpps_packet_catalog;
  lpps_packet by_id[int];

  function void note(lpps_packet packet);
    if (packet != null && !by_id.exists(packet.id)) by_id[packet.id] = packet;
  endfunction
endclass

// A flip into a cell of a unicast packet; the cell is named by its id and beat words
class lpps_cell_shot extends lpps_flip_shot;
  lpps_packet_catalog catalog;
  int want_beat = -1;
  bit later_only;
  lpps_packet packet;
  int beat;

  function new(logic [255:0] mask, lpps_packet_catalog catalog);
    super.new(mask);
    this.catalog = catalog;
  endfunction

  function bit accept(lpps_macro_tap macro, logic [255:0] data);
    lpps_packet candidate;
    cell_t pattern;
    int id, index, port;
    id = data[31:0];
    index = data[63:32];
    if (!catalog.by_id.exists(id)) return 0;
    candidate = catalog.by_id[id];
    port = macro.egress ? candidate.dest : candidate.src;
    if (candidate.mcast || candidate.ecc_errored || port != macro.port) return 0;
    if (index >= candidate.beats || index >= candidate.declared_len) return 0;
    if (want_beat >= 0 && index != want_beat) return 0;
    if (later_only && index == 0) return 0;
    pattern = cell_pattern(id, index);
    for (int b = 0; b < macro.width; b++) if (data[b] !== pattern[b]) return 0;
    packet = candidate;
    beat   = index;

    // An uncorrectable cell is passed on as read, and marks its packet
    if ($countones(mask) > 1) begin
      packet.ecc_errored   = 1;
      packet.corrupt[beat] = cell_t'(mask);
    end
    return 1;
  endfunction
endclass

// Handle of one macro model, filled by the tap bound into it
class lpps_macro_tap;
  static longint now;

  string path;
  int depth;
  int width;
  bit egress;
  int port;
  int store;  // table code of ERRLOG1, 0 for a cell store, -1 for a table with no code
  int bank;
  int row;
  int col;

  bit watch;
  lpps_flip_shot shot;
  logic [255:0] armed[int];
  macro_hit_t hits[$];
  longint earlier_corrected;
  longint earlier_uncorrectable;
  int pending_word = -1;
  logic [255:0] pending_mask;
  bit logging;
  macro_write_t writes[$];

  function new(string path, int depth, int width);
    this.path = path;
    this.depth = depth;
    this.width = width;
    egress = has(path, "g_out[");
    port = index_after(path, egress ? "g_out[" : "g_in[");
    bank = index_after(path, "g_bank[");
    row = index_after(path, "g_row[");
    col = index_after(path, "g_col[");
    store = -1;
    if (has(path, "u_pool.u_fifo_ram")) store = `LPPS_TABLE_FREE_RING;
    else if (has(path, "u_free.u_ring")) store = `LPPS_TABLE_EGRESS_FREE;
    else if (has(path, "u_cell_store.g_bank[") && has(path, "].u_ram.")) store = 0;
    else if (has(path, "u_reasm.g_bank[") && has(path, "].u_ram.")) store = 0;
    else if (has(path, "u_cell_store.u_link_ram")) store = `LPPS_TABLE_CELL_LINK;
    else if (has(path, "u_count_ram")) store = `LPPS_TABLE_READ_COUNT;
    else if (has(path, "u_request.u_link_ram")) store = `LPPS_TABLE_FLOW_LINK;
    else if (has(path, "u_voq.u_link_ram")) store = `LPPS_TABLE_VOQ_LINK;
    else if (has(path, "u_offer_ram")) store = `LPPS_TABLE_OFFER;
    else if (has(path, "u_reasm.u_context")) store = `LPPS_TABLE_CONTEXT;
    else if (has(path, "u_reasm.u_link")) store = `LPPS_TABLE_EGRESS_LINK;
    else if (has(path, "u_reseq.u_lists.u_link")) store = `LPPS_TABLE_PACKET_LINK;
  endfunction

  static function bit has(string text, string key);
    return find(text, key) >= 0;
  endfunction

  static function int find(string text, string key);
    for (int k = 0; k + key.len() <= text.len(); k++)
    if (text.substr(k, k + key.len() - 1) == key) return k;
    return -1;
  endfunction

  static function int index_after(string text, string key);
    int start, value;
    start = find(text, key);
    if (start < 0) return 0;
    value = 0;
    for (int k = start + key.len(); k < text.len() && text[k] != "]"; k++)
    value = value * 10 + (text[k] - "0");
    return value;
  endfunction

  // Entry of the table, or cell of the store, that a macro word holds. The wrappers
  // stack macros in rows from the low addresses up. A cell address picks its bank
  // by its low bit (interleaved) or by its high bit, which check_cell_layout finds
  // from the cell links of the full build: interleaved at the ingress only.
  static bit interleaved[2] = '{1, 0};

  function int cell_entry(int word, bit by_low_bit);
    if (by_low_bit) return (row * depth + word) * 2 + bank;
    return bank * `LPPS_IBUF_CELLS / 2 + row * depth + word;
  endfunction

  function int entry(int word);
    if (store == 0) return cell_entry(word, interleaved[egress]);
    return row * depth + word;
  endfunction

  // Called at every clock edge while watched, with the pins the macro sees at that edge
  function void sample (bit rd, int raddr, bit wr, int waddr, logic [255:0] wdata,
                        logic [255:0] wmask);
    if (logging && wr) begin
      macro_write_t write;
      write.cycle = now;
      write.word  = waddr;
      write.data  = wdata;
      writes.push_back(write);
    end
    if (rd && armed.exists(raddr)) begin
      macro_hit_t hit;
      hit.cycle = now;
      hit.word  = raddr;
      hit.bits  = $countones(armed[raddr]);
      hits.push_back(hit);
    end
    if (wr && armed.exists(waddr)) begin
      armed[waddr] &= ~wmask;
      if (armed[waddr] == 0) armed.delete(waddr);
    end
    if (wr && shot != null && !shot.taken && shot.accept(this, wdata)) begin
      // Reads of an earlier shot in this macro are kept apart, so hits are this shot's alone
      foreach (hits[n])
      if (hits[n].bits == 1) earlier_corrected++;
      else earlier_uncorrectable++;
      hits.delete();
      shot.taken = 1;
      shot.macro = this;
      shot.word = waddr;
      shot.data = wdata;
      shot.cycle = now;
      armed[waddr] = shot.mask;
      pending_word = waddr;
      pending_mask = shot.mask;
    end
  endfunction

  function void forget();
    watch = 0;
    shot  = null;
    armed.delete();
    hits.delete();
    earlier_corrected = 0;
    earlier_uncorrectable = 0;
    logging = 0;
    writes.delete();
  endfunction
endclass

lpps_macro_tap macro_taps[$];

function automatic void find_macros(ref lpps_macro_tap found[$], input bit egress, int port,
                                    int store, int col = -1);
  found.delete();
  foreach (macro_taps[k]) begin
    lpps_macro_tap tap;
    tap = macro_taps[k];
    if (tap.egress == egress && tap.port == port && tap.store == store &&
        (col < 0 || tap.col == col))
      found.push_back(tap);
  end
endfunction
