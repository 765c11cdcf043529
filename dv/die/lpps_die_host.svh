// APB host of one plane die, stepped at the die's own clock edge

class lpps_plane_host;
  int plane;
  lpps_apb_request queue[$];
  lpps_apb_request active;
  apb_phase_e phase;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  longint cycle;
  int out_of_reset;
  string failures[$];

  // Holds the queue until the edge that ends the die's reset, so that the next access has its
  // setup phase in the first cycle after reset
  bit start_on_release;
  longint release_edge;

  function new(int plane);
    this.plane = plane;
    phase = APB_IDLE;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
  endfunction

  function lpps_apb_request start(bit write, int addr, logic [31:0] data = 0);
    lpps_apb_request request;
    request = new();
    request.write = write;
    request.addr = addr;
    request.data = data;
    request.strb = 4'hF;
    queue.push_back(request);
    return request;
  endfunction

  // Signals sampled at the edge belong to the cycle that just ended
  function void step(logic rst_n, logic rst_n_next, logic [31:0] prdata, logic pready,
                     logic pslverr);
    bit may_start;
    cycle++;

    // PREADY low in reset and in the first cycle after it, high otherwise
    if (rst_n !== 1'b1) begin
      if (pready !== 1'b0)
        failures.push_back($sformatf("plane die %0d: pready %b in reset", plane, pready));
      out_of_reset = 0;
    end else begin
      out_of_reset++;
      if (out_of_reset == 1 && pready !== 1'b0)
        failures.push_back(
            $sformatf("plane die %0d: pready %b in the first cycle after reset", plane, pready));
      if (out_of_reset > 1 && pready !== 1'b1)
        failures.push_back($sformatf("plane die %0d: pready %b out of reset", plane, pready));
    end

    if (phase == APB_ACCESS && pready === 1'b1) begin
      active.rdata = prdata;
      active.slverr = pslverr;
      active.t_done = cycle;
      active.done = 1;
      phase = APB_IDLE;
    end else if (phase == APB_ACCESS) begin
      active.wait_states++;
    end else if (phase == APB_SETUP) begin
      phase = APB_ACCESS;
    end
    may_start = !start_on_release || (rst_n !== 1'b1 && rst_n_next === 1'b1);
    if (phase == APB_IDLE && queue.size() > 0 && may_start) begin
      active = queue.pop_front();
      phase  = APB_SETUP;
      if (start_on_release) release_edge = cycle;
      start_on_release = 0;
    end
    psel = (phase != APB_IDLE);
    penable = (phase == APB_ACCESS);
    if (phase == APB_SETUP) begin
      pwrite = active.write;
      paddr  = active.addr;
      pwdata = active.write ? active.data : $urandom;
    end
  endfunction
endclass

lpps_plane_host plane_host[NUM_PLANES];

initial foreach (plane_host[p]) plane_host[p] = new(p);
