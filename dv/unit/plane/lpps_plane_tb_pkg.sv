// Cells and reference model for the plane testbench
`include "lpps_defs.vh"

package lpps_plane_tb_pkg;

  typedef bit [`LPPS_BEAT_W-1:0] beat_t;
  typedef bit [`LPPS_HDR_W-1:0] hdr_t;

  class plane_cell;
    rand bit [`LPPS_CELL_W-1:0] payload;
    rand bit [`LPPS_CLASS_W-1:0] cell_class;
    rand bit [`LPPS_SEQ_W-1:0] seq;
    rand bit [`LPPS_LEN_W-1:0] length;
    rand bit [`LPPS_BCNT_W-1:0] bcnt;
    rand bit first;
    rand bit last;
    rand bit errored;
    int source;
    int target;
    int id;

    // Expected damage from errors planted in a crosspoint word, and the bits
    // flipped in each beat's code and in the header code beside beat 0
    beat_t beat_flip[`LPPS_BEATS_PER_CELL];
    hdr_t hdr_flip;
    bit flag_error;
    int beat_code_flips[`LPPS_BEATS_PER_CELL];
    int hdr_code_flips;

    function new(int source, int target, int id);
      this.source = source;
      this.target = target;
      this.id     = id;
    endfunction

    function hdr_t header();
      hdr_t hdr = '0;
      hdr[`LPPS_HDR_DEST]  = `LPPS_PORT_W'(target);
      hdr[`LPPS_HDR_SRC]   = `LPPS_PORT_W'(source);
      hdr[`LPPS_HDR_CLASS] = cell_class;
      hdr[`LPPS_HDR_SEQ]   = seq;
      hdr[`LPPS_HDR_FIRST] = first;
      hdr[`LPPS_HDR_LAST]  = last;
      hdr[`LPPS_HDR_LEN]   = length;
      hdr[`LPPS_HDR_BCNT]  = bcnt;
      hdr[`LPPS_HDR_ERR]   = errored;
      return hdr;
    endfunction

    function beat_t beat(int index);
      return payload[index*`LPPS_BEAT_W+:`LPPS_BEAT_W];
    endfunction

    function hdr_t out_header();
      hdr_t hdr = (hdr_code_flips == 1) ? header() : header() ^ hdr_flip;
      if (flag_error) hdr[`LPPS_HDR_ERR] = 1'b1;
      return hdr;
    endfunction

    function beat_t out_beat(int index);
      // A single flip is corrected, two leave the beat as read
      return (beat_code_flips[index] == 1) ? beat(index) : beat(index) ^ beat_flip[index];
    endfunction

    // Check strobes beside beat index: corrected, uncorrectable, fatal
    function bit [2:0] ecc_strobes(int index);
      bit hdr_read = index == 0;
      return {
        hdr_read && hdr_code_flips == 2,
        beat_code_flips[index] == 2,
        beat_code_flips[index] == 1 || (hdr_read && hdr_code_flips == 1)
      };
    endfunction
  endclass

  // Crosspoints and output schedulers as the interface describes them: a
  // cell is held from the cycle after its beat 0 entered, each output picks
  // in its decision phase by a single round-robin pointer over the inputs
  // that hold a cell, and the picked cell leaves in the next four cycles with
  // its credit beside beat 0.
  class plane_model;
    int num_ports;
    plane_cell held[][$];
    int pointer[];
    plane_cell sending[];
    int sending_beat[];
    int taken[];

    function new(int num_ports);
      this.num_ports = num_ports;
      held = new[num_ports * num_ports];
      pointer = new[num_ports];
      sending = new[num_ports];
      sending_beat = new[num_ports];
      taken = new[num_ports * num_ports];
      reset();
    endfunction

    function void reset();
      foreach (held[pair]) begin
        held[pair].delete();
        taken[pair] = 0;
      end
      foreach (pointer[port]) begin
        pointer[port] = 0;
        sending[port] = null;
        sending_beat[port] = 0;
      end
    endfunction

    function int cells(int source, int target);
      return held[source*num_ports+target].size();
    endfunction

    function void arrive(plane_cell item);
      held[item.source*num_ports+item.target].push_back(item);
    endfunction

    // Beat expected on an output in this cycle, null when idle
    function plane_cell expected(int target, output int beat_index);
      beat_index = sending_beat[target];
      return sending[target];
    endfunction

    // Moves every output one beat on; returns the cells that finished
    function void advance(ref plane_cell finished[$]);
      foreach (sending[target]) begin
        if (sending[target] != null) begin
          sending_beat[target]++;
          if (sending_beat[target] == `LPPS_BEATS_PER_CELL) begin
            finished.push_back(sending[target]);
            sending[target] = null;
          end
        end
      end
    endfunction

    // Decision of every output scheduler with lane room, taking effect
    // next cycle. The take counts of the die build wrap at 16.
    function void decide(bit room[]);
      for (int target = 0; target < num_ports; target++) begin
        if (!room[target]) continue;
        for (int offset = 0; offset < num_ports; offset++) begin
          int source = (pointer[target] + offset) % num_ports;
          if (cells(source, target) > 0) begin
            sending[target] = held[source*num_ports+target].pop_front();
            sending_beat[target] = 0;
            pointer[target] = (source + 1) % num_ports;
            taken[source*num_ports+target] = (taken[source*num_ports+target] + 1) % 16;
            break;
          end
        end
      end
    endfunction

    function plane_cell held_cell(int source, int target, int index);
      return held[source*num_ports+target][index];
    endfunction

    function bit empty();
      foreach (held[pair]) begin
        if (held[pair].size() != 0) return 0;
      end
      foreach (sending[port]) begin
        if (sending[port] != null) return 0;
      end
      return 1;
    endfunction
  endclass

endpackage
