// CRC-32C leaf against the testbench's bitwise CRC
`include "lpps_defs.vh"

module lpps_link_crc_tb;

  import lpps_link_tb_pkg::*;

  localparam int VECTORS = 3000;

  logic [ 31:0] crc_in;
  logic [  7:0] data_byte;
  logic [ 71:0] data_check;
  logic [167:0] data_flit;
  logic [ 31:0] crc_byte;
  logic [ 31:0] crc_check;
  logic [ 31:0] crc_flit;
  int           errors;

  lpps_crc32c #(
      .DATA_W(8)
  ) u_byte (
      .crc_in (crc_in),
      .data   (data_byte),
      .crc_out(crc_byte)
  );

  lpps_crc32c #(
      .DATA_W(72)
  ) u_check (
      .crc_in (crc_in),
      .data   (data_check),
      .crc_out(crc_check)
  );

  lpps_crc32c #(
      .DATA_W(FLIT_W)
  ) u_flit (
      .crc_in (crc_in),
      .data   (data_flit),
      .crc_out(crc_flit)
  );

  function automatic bit [31:0] reference(bit [31:0] crc, bit [167:0] data, int bytes);
    for (int index = 0; index < bytes; index++) crc = crc32c_byte(crc, data[8*index+:8]);
    return crc;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // The leaf on a whole frame: four flit steps from the initial value
  task automatic check_frame();
    frame_data_t data;
    frame_side_t side;
    bit [31:0] crc = 32'hFFFFFFFF;
    for (int word = 0; word < FLITS * BEAT_W / 32; word++) data[word*32+:32] = $urandom();
    for (int word = 0; word < 5; word++) side[word*32+:32] = $urandom();
    side[`LPPS_LF_CRC] = '0;
    for (int flit = 0; flit < FLITS; flit++) begin
      crc_in = crc;
      data_flit = {side[flit*SIDE_W+:SIDE_W], data[flit*BEAT_W+:BEAT_W]};
      #1;
      crc = crc_flit;
    end
    if (~crc != frame_crc(data, side)) begin
      fail($sformatf("frame CRC %h, expected %h", ~crc, frame_crc(data, side)));
    end
  endtask

  initial begin
    automatic string text = "123456789";
    if (!crc_self_test()) fail("bitwise CRC-32C fails its check value");

    // Check value through the 72-bit leaf
    crc_in = 32'hFFFFFFFF;
    for (int index = 0; index < 9; index++) data_check[8*index+:8] = text[index];
    #1;
    if (~crc_check != 32'hE3069283) fail($sformatf("leaf check value %h", ~crc_check));

    for (int vector = 0; vector < VECTORS; vector++) begin
      crc_in = $urandom();
      for (int word = 0; word < 6; word++) data_flit[word*32+:32] = $urandom();
      data_flit[167:160] = $urandom();
      data_byte = data_flit[7:0];
      data_check = data_flit[71:0];
      // Single bits and runs of zeros and ones reach the corners
      if (vector % 7 == 1) data_flit = 168'd1 << $urandom_range(0, 167);
      if (vector % 7 == 2) data_flit = '0;
      if (vector % 7 == 3) data_flit = '1;
      if (vector % 11 == 4) crc_in = 32'd1 << $urandom_range(0, 31);
      #1;
      if (crc_byte != reference(crc_in, {160'd0, data_byte}, 1)) fail("8-bit leaf");
      if (crc_check != reference(crc_in, {96'd0, data_check}, 9)) fail("72-bit leaf");
      if (crc_flit != reference(crc_in, data_flit, FLIT_BYTES)) begin
        fail($sformatf(
             "168-bit leaf: %h from %h, expected %h",
             crc_flit,
             crc_in,
             reference(
                 crc_in, data_flit, FLIT_BYTES
             )
             ));
      end
    end
    repeat (200) check_frame();

    $display("%0d vectors and 200 frames", VECTORS);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
