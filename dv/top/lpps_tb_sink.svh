// Egress sink of one output port

class lpps_sink;
  int port;
  real ready_prob = 1.0;
  bit stopped;
  logic [NUM_CLASSES-1:0] xoff_forced = '0;
  real xoff_on_prob;
  real xoff_off_prob;
  logic [NUM_CLASSES-1:0] xoff_random = '0;

  bit ready;
  logic [NUM_CLASSES-1:0] xoff;

  function new(int port);
    this.port = port;
  endfunction

  function void step();
    ready = !stopped && (ready_prob >= 1.0 || chance(ready_prob));
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (xoff_random[c]) xoff_random[c] = !chance(xoff_off_prob);
      else xoff_random[c] = chance(xoff_on_prob);
    end
    xoff = xoff_forced | xoff_random;
  endfunction
endclass
