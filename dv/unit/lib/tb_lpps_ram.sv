// RAM wrappers at flop and macro sizes against an associative-array model

module ram_1r1w_case #(
    parameter int DEPTH  = 32,
    parameter int WIDTH  = 40,
    parameter int CYCLES = 5000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int AW = $clog2(DEPTH);
  localparam int HOT_ADDRESSES = 16;
  localparam int WORDS32 = (WIDTH + 31) / 32;

  logic             rd_en;
  logic [   AW-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic             wr_en;
  logic [   AW-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;

  lpps_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  logic [WIDTH-1:0] model          [int];
  logic [WIDTH-1:0] expected;
  logic             expected_known;
  int               hot            [HOT_ADDRESSES];

  int               reads;
  int               holds;
  int               collisions;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WORDS32*32-1:0] word;
    for (int chunk = 0; chunk < WORDS32; chunk++) word[chunk*32+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  function automatic int random_address();
    if ($urandom_range(99) < 70) return hot[$urandom_range(HOT_ADDRESSES-1)];
    return $urandom_range(DEPTH - 1);
  endfunction

  // Check rd_data before the edge, then update the model. The read takes the
  // word before this cycle's write.
  task automatic step();
    @(posedge clk);
    if (expected_known) begin
      if (rd_data !== expected) begin
        errors++;
        if (errors < 20) begin
          $error("1r1w %0dx%0d: rd_data %h, expected %h", DEPTH, WIDTH, rd_data, expected);
        end
      end
      if (rd_en) reads++;
      else holds++;
    end
    if (rd_en) begin
      expected_known = model.exists(int'(rd_addr));
      if (expected_known) expected = model[int'(rd_addr)];
      if (wr_en && rd_addr == wr_addr) collisions++;
    end
    if (wr_en) model[int'(wr_addr)] = wr_data;
  endtask

  initial begin
    done           = 1'b0;
    errors         = 0;
    expected_known = 1'b0;
    rd_en          = 1'b0;
    wr_en          = 1'b0;
    rd_addr        = '0;
    wr_addr        = '0;
    wr_data        = '0;
    for (int index = 0; index < HOT_ADDRESSES; index++) hot[index] = $urandom_range(DEPTH - 1);
    @(posedge clk);

    // Fill
    for (int address = 0; address < DEPTH; address++) begin
      @(negedge clk);
      wr_en   = 1'b1;
      wr_addr = AW'(address);
      wr_data = random_word();
      rd_en   = ($urandom_range(3) == 0);
      rd_addr = AW'(random_address());
      step();
    end

    // Random traffic with forced same-address cycles
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rd_en   = ($urandom_range(99) < 50);
      wr_en   = ($urandom_range(99) < 60);
      rd_addr = AW'(random_address());
      wr_addr = AW'(random_address());
      wr_data = random_word();
      if ($urandom_range(99) < 15) wr_addr = rd_addr;
      step();
    end

    @(negedge clk);
    rd_en = 1'b0;
    wr_en = 1'b0;
    step();

    if (reads < CYCLES / 4 || holds < CYCLES / 4 || collisions < CYCLES / 50) begin
      errors++;
      $error("1r1w %0dx%0d: too few cases (reads %0d, holds %0d, collisions %0d)", DEPTH, WIDTH,
             reads, holds, collisions);
    end
    $display("1r1w %0dx%0d: %0d reads, %0d hold cycles, %0d same-address cycles checked", DEPTH,
             WIDTH, reads, holds, collisions);
    done = 1'b1;
  end

endmodule

module ram_sp_case #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 48,
    parameter int CYCLES = 5000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int AW = $clog2(DEPTH);
  localparam int HOT_ADDRESSES = 16;
  localparam int WORDS32 = (WIDTH + 31) / 32;

  logic             en;
  logic             we;
  logic [   AW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  lpps_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model          [int];
  logic [WIDTH-1:0] expected;
  logic             expected_known;
  int               hot            [HOT_ADDRESSES];

  int               reads;
  int               holds_idle;
  int               holds_write;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WORDS32*32-1:0] word;
    for (int chunk = 0; chunk < WORDS32; chunk++) word[chunk*32+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  function automatic int random_address();
    if ($urandom_range(99) < 70) return hot[$urandom_range(HOT_ADDRESSES-1)];
    return $urandom_range(DEPTH - 1);
  endfunction

  task automatic step();
    @(posedge clk);
    if (expected_known) begin
      if (rdata !== expected) begin
        errors++;
        if (errors < 20) begin
          $error("sp %0dx%0d: rdata %h, expected %h", DEPTH, WIDTH, rdata, expected);
        end
      end
      if (!en) holds_idle++;
      else if (we) holds_write++;
      else reads++;
    end
    if (en && !we) begin
      expected_known = model.exists(int'(addr));
      if (expected_known) expected = model[int'(addr)];
    end
    if (en && we) model[int'(addr)] = wdata;
  endtask

  initial begin
    done           = 1'b0;
    errors         = 0;
    expected_known = 1'b0;
    en             = 1'b0;
    we             = 1'b0;
    addr           = '0;
    wdata          = '0;
    for (int index = 0; index < HOT_ADDRESSES; index++) hot[index] = $urandom_range(DEPTH - 1);
    @(posedge clk);

    // Fill, with a read now and then
    for (int address = 0; address < DEPTH; address++) begin
      @(negedge clk);
      en    = 1'b1;
      we    = 1'b1;
      addr  = AW'(address);
      wdata = random_word();
      step();
      if ($urandom_range(3) == 0) begin
        @(negedge clk);
        we   = 1'b0;
        addr = AW'($urandom_range(address));
        step();
      end
    end

    // Random traffic
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      en    = ($urandom_range(99) < 70);
      we    = ($urandom_range(99) < 50);
      addr  = AW'(random_address());
      wdata = random_word();
      step();
    end

    @(negedge clk);
    en = 1'b0;
    we = 1'b0;
    step();

    if (reads < CYCLES / 5 || holds_idle < CYCLES / 5 || holds_write < CYCLES / 5) begin
      errors++;
      $error("sp %0dx%0d: too few cases (reads %0d, idle holds %0d, write holds %0d)", DEPTH,
             WIDTH, reads, holds_idle, holds_write);
    end
    $display("sp %0dx%0d: %0d reads, %0d idle hold cycles, %0d write hold cycles checked", DEPTH,
             WIDTH, reads, holds_idle, holds_write);
    done = 1'b1;
  end

endmodule

module tb_lpps_ram;

  localparam int MAX_CYCLES = 100000;
  localparam int CASES = 7;

  logic clk;
  logic [CASES-1:0] done;
  int errors[CASES];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Flops
  ram_1r1w_case #(
      .DEPTH(32),
      .WIDTH(40)
  ) u_1r1w_flops (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  ram_sp_case #(
      .DEPTH(64),
      .WIDTH(48)
  ) u_sp_flops (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  // Register file macros, one with padding and a partial row
  ram_1r1w_case #(
      .DEPTH(200),
      .WIDTH(70)
  ) u_1r1w_padded (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  ram_1r1w_case #(
      .DEPTH(2048),
      .WIDTH(11)
  ) u_1r1w_deep (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  // SRAM macros: cell store of both builds and a deep narrow table
  ram_sp_case #(
      .DEPTH (1024),
      .WIDTH (523),
      .CYCLES(8000)
  ) u_sp_cells (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  ram_sp_case #(
      .DEPTH(128),
      .WIDTH(523)
  ) u_sp_cells_layout (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  ram_sp_case #(
      .DEPTH(2000),
      .WIDTH(40)
  ) u_sp_deep (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  `include "lpps_lib_tb_verdict.svh"
endmodule
