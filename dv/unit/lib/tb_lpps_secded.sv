// SECDED encoder and decoder with every single flip and a set of double flips

module secded_case #(
    parameter int DATA_W       = 8,
    parameter int ECC_W        = 5,
    parameter int WORDS        = 20,
    parameter bit ALL_PAIRS    = 1'b1,
    parameter int PAIR_SAMPLES = 0
) (
    output logic done,
    output int   errors
);

  localparam int CODE_W = DATA_W + ECC_W;
  localparam int HAMMING_W = ECC_W - 1;
  localparam int WORDS32 = (DATA_W + 31) / 32;

  logic [DATA_W-1:0] data;
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] received;
  logic [DATA_W-1:0] decoded;
  logic [ ECC_W-1:0] syndrome;
  logic              err_single;
  logic              err_double;

  lpps_secded_enc #(
      .DATA_W(DATA_W),
      .ECC_W (ECC_W)
  ) u_enc (
      .data(data),
      .code(code)
  );

  lpps_secded_dec #(
      .DATA_W(DATA_W),
      .ECC_W (ECC_W)
  ) u_dec (
      .code      (received),
      .data      (decoded),
      .syndrome  (syndrome),
      .err_single(err_single),
      .err_double(err_double)
  );

  // Hamming position of every code bit: data bits fill the positions that are
  // not powers of two, check bit c sits at 2^c and the overall parity at 0.
  int position[CODE_W];

  function automatic logic [CODE_W-1:0] reference_code(input logic [DATA_W-1:0] word);
    logic [HAMMING_W-1:0] checks;
    logic                 overall;
    checks  = '0;
    overall = 1'b0;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      for (int check = 0; check < HAMMING_W; check++) begin
        if (position[bit_index][check]) checks[check] ^= word[bit_index];
      end
      overall ^= word[bit_index];
    end
    for (int check = 0; check < HAMMING_W; check++) overall ^= checks[check];
    return {overall, checks, word};
  endfunction

  task automatic apply(input logic [CODE_W-1:0] word);
    received = word;
    #1;
  endtask

  task automatic expect_result(input string what, input logic [DATA_W-1:0] expected_data,
                               input logic expected_single, input logic expected_double,
                               input logic [ECC_W-1:0] expected_syndrome);
    if (decoded !== expected_data || err_single !== expected_single ||
        err_double !== expected_double || syndrome !== expected_syndrome) begin
      errors++;
      if (errors < 20) begin
        $error("secded %0d/%0d %s: data %h single %b double %b syndrome %h, expected %h %b %b %h",
               DATA_W, ECC_W, what, decoded, err_single, err_double, syndrome, expected_data,
               expected_single, expected_double, expected_syndrome);
      end
    end
  endtask

  int singles;
  int doubles;

  initial begin
    int next_position;
    logic [CODE_W-1:0] flipped;
    logic [WORDS32*32-1:0] random_data;

    done          = 1'b0;
    errors        = 0;
    singles       = 0;
    doubles       = 0;

    next_position = 1;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      while ((next_position & (next_position - 1)) == 0) next_position++;
      position[bit_index] = next_position;
      next_position++;
    end
    for (int check = 0; check < HAMMING_W; check++) begin
      position[DATA_W+check] = 1 << check;
    end
    position[CODE_W-1] = 0;
    if (next_position - 1 > (1 << HAMMING_W) - 1) begin
      errors++;
      $error("secded %0d/%0d: ECC_W too small for the test", DATA_W, ECC_W);
    end

    for (int word_index = 0; word_index < WORDS; word_index++) begin
      case (word_index)
        0: data = '0;
        1: data = '1;
        default: begin
          for (int chunk = 0; chunk < WORDS32; chunk++) random_data[chunk*32+:32] = $urandom;
          data = random_data[DATA_W-1:0];
        end
      endcase
      #1;

      // Encoder layout
      if (code !== reference_code(data)) begin
        errors++;
        $error("secded %0d/%0d: code %h, expected %h", DATA_W, ECC_W, code, reference_code(data));
      end

      // Clean word
      apply(code);
      expect_result("clean", data, 1'b0, 1'b0, '0);

      // Every single flip is corrected and points at the flipped bit
      for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
        flipped = code;
        flipped[bit_index] ^= 1'b1;
        apply(flipped);
        expect_result($sformatf("flip %0d", bit_index), data, 1'b1, 1'b0, {
                      1'b1, HAMMING_W'(position[bit_index])});
        singles++;
      end

      // Double flips are flagged and the data passes as received
      if (ALL_PAIRS) begin
        for (int first = 0; first < CODE_W; first++) begin
          for (int second = first + 1; second < CODE_W; second++) begin
            flipped = code;
            flipped[first] ^= 1'b1;
            flipped[second] ^= 1'b1;
            apply(flipped);
            expect_result($sformatf("flips %0d %0d", first, second), flipped[DATA_W-1:0], 1'b0,
                          1'b1, {1'b0, HAMMING_W'(position[first] ^ position[second])});
            doubles++;
          end
        end
      end else begin
        for (int sample = 0; sample < PAIR_SAMPLES; sample ++) begin
          int first;
          int second;
          first  = $urandom_range(CODE_W - 1);
          second = $urandom_range(CODE_W - 2);
          if (second >= first) second++;
          flipped = code;
          flipped[first] ^= 1'b1;
          flipped[second] ^= 1'b1;
          apply(flipped);
          expect_result($sformatf("flips %0d %0d", first, second), flipped[DATA_W-1:0], 1'b0, 1'b1,
                        {1'b0, HAMMING_W'(position[first] ^ position[second])});
          doubles++;
        end
      end
    end

    $display("secded %0d/%0d: %0d words, %0d single flips, %0d double flips, %0d errors", DATA_W,
             ECC_W, WORDS, singles, doubles, errors);
    done = 1'b1;
  end

endmodule

module tb_lpps_secded;

  localparam int MAX_CYCLES = 200000;

  logic clk;
  logic [3:0] done;
  int errors[4];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  secded_case #(
      .DATA_W      (512),
      .ECC_W       (11),
      .WORDS       (8),
      .ALL_PAIRS   (1'b0),
      .PAIR_SAMPLES(3000)
  ) u_cell (
      .done  (done[0]),
      .errors(errors[0])
  );

  secded_case #(
      .DATA_W(8),
      .ECC_W (5)
  ) u_w8 (
      .done  (done[1]),
      .errors(errors[1])
  );

  secded_case #(
      .DATA_W(26),
      .ECC_W (6)
  ) u_w26 (
      .done  (done[2]),
      .errors(errors[2])
  );

  secded_case #(
      .DATA_W(64),
      .ECC_W (8),
      .WORDS (10)
  ) u_w64 (
      .done  (done[3]),
      .errors(errors[3])
  );

  `include "lpps_lib_tb_verdict.svh"
endmodule
