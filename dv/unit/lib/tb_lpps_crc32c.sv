// lpps_crc32c against a bitwise CRC-32C and the standard check value

module crc32c_case #(
    parameter int DATA_W = 8,
    parameter int WORDS  = 2000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam logic [31:0] POLY_REFLECTED = 32'h82F63B78;

  logic [      31:0] crc_in;
  logic [DATA_W-1:0] data;
  logic [      31:0] crc_out;

  lpps_crc32c #(
      .DATA_W(DATA_W)
  ) u_dut (
      .crc_in (crc_in),
      .data   (data),
      .crc_out(crc_out)
  );

  // One bit at a time, bit 0 first
  function automatic logic [31:0] reference_crc(input logic [31:0] state,
                                                input logic [DATA_W-1:0] word);
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      if (state[0] ^ word[bit_index]) state = (state >> 1) ^ POLY_REFLECTED;
      else state = state >> 1;
    end
    return state;
  endfunction

  task automatic check(input logic [31:0] state, input logic [DATA_W-1:0] word);
    logic [31:0] expected;
    crc_in = state;
    data   = word;
    @(posedge clk);
    expected = reference_crc(state, word);
    if (crc_out !== expected) begin
      errors++;
      if (errors < 20) begin
        $error("crc32c %0d: state %h data %h gave %h, expected %h", DATA_W, state, word, crc_out,
               expected);
      end
    end
  endtask

  initial begin
    logic [DATA_W-1:0] word;
    errors = 0;
    done   = 1'b0;
    @(posedge clk);

    // Single bits of the data and of the state
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      word            = '0;
      word[bit_index] = 1'b1;
      check(32'h0, word);
    end
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      check(32'h1 << bit_index, '0);
    end

    // Random words and states
    for (int count = 0; count < WORDS; count++) begin
      for (int part = 0; part < DATA_W; part += 32) begin
        word = (word << 32) | DATA_W'($urandom);
      end
      check($urandom, word);
    end
    done = 1'b1;
  end

endmodule

module tb_lpps_crc32c;

  localparam int MAX_CYCLES = 50000;
  localparam string CHECK_TEXT = "123456789";
  localparam logic [31:0] CHECK_VALUE = 32'hE3069283;

  logic       clk;
  logic [1:0] done;
  int         errors       [2];
  int         check_errors;
  logic       check_done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  crc32c_case #(
      .DATA_W(8)
  ) u_byte (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  crc32c_case #(
      .DATA_W(168)
  ) u_flit (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  // Standard check value of CRC-32C on its own byte instance
  logic [31:0] check_state;
  logic [ 7:0] check_byte;
  logic [31:0] check_next;

  lpps_crc32c #(
      .DATA_W(8)
  ) u_check (
      .crc_in (check_state),
      .data   (check_byte),
      .crc_out(check_next)
  );

  initial begin
    check_errors = 0;
    check_done   = 1'b0;
    check_state  = 32'hFFFFFFFF;
    for (int index = 0; index < CHECK_TEXT.len(); index++) begin
      check_byte = CHECK_TEXT[index];
      #1;
      check_state = check_next;
    end
    if (~check_state !== CHECK_VALUE) begin
      check_errors++;
      $error("crc32c of \"%s\" is %h, expected %h", CHECK_TEXT, ~check_state, CHECK_VALUE);
    end else begin
      $display("crc32c of \"%s\" is %h", CHECK_TEXT, ~check_state);
    end
    check_done = 1'b1;
  end

  initial begin
    wait (&done && check_done);
    if (errors.sum() + check_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors.sum() + check_errors);
    end
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", MAX_CYCLES);
    $fatal(1, "watchdog");
  end

endmodule
