// Unit test of vox_spi2jtag_crc8 against doc/vox_spi2jtag.rst (CRC-8): every
// register value and input bit against the specification's bit step; then
// the check value 0xDF of "123456789" and the worked example stepped
// through the unit bit by bit.

module tb_spi2jtag_crc8;

  logic [7:0] crc_in;
  logic bit_in;
  wire [7:0] crc_out;
  int errors = 0;

  vox_spi2jtag_crc8 u_dut (
      .crc_in (crc_in),
      .bit_in (bit_in),
      .crc_out(crc_out)
  );

  // The specification's bit step: feedback = crc[7] ^ bit; shift; XOR 0x2F.
  function automatic logic [7:0] spec_step(input logic [7:0] crc, input logic bit_value);
    logic feedback;
    feedback = crc[7] ^ bit_value;
    return {crc[6:0], 1'b0} ^ (feedback ? 8'h2F : 8'h00);
  endfunction

  task automatic step_byte(inout logic [7:0] crc, input logic [7:0] data);
    for (int i = 7; i >= 0; i--) begin
      crc_in = crc;
      bit_in = data[i];
      #1;
      crc = crc_out;
    end
  endtask

  initial begin
    string check_text;
    logic [7:0] crc;
    logic [7:0] example[6];
    logic [7:0] example_reg[6];
    for (int value = 0; value < 256; value++) begin
      for (int b = 0; b < 2; b++) begin
        crc_in = 8'(value);
        bit_in = b[0];
        #1;
        if (crc_out !== spec_step(8'(value), b[0])) begin
          errors++;
          $display("FAIL crc %02x bit %0d: %02x, expected %02x", value, b, crc_out, spec_step(
                   8'(value), b[0]));
        end
      end
    end
    check_text = "123456789";
    crc = 8'hFF;
    for (int i = 0; i < check_text.len(); i++) step_byte(crc, 8'(check_text[i]));
    if ((crc ^ 8'hFF) !== 8'hDF) begin
      errors++;
      $display("FAIL check value %02x, expected DF", crc ^ 8'hFF);
    end
    example = '{8'h05, 8'h00, 8'h00, 8'h00, 8'h00, 8'h20};
    example_reg = '{8'hD1, 8'h84, 8'h5F, 8'hD2, 8'hF5, 8'h38};
    crc = 8'hFF;
    foreach (example[i]) begin
      step_byte(crc, example[i]);
      if (crc !== example_reg[i]) begin
        errors++;
        $display("FAIL example byte %0d: register %02x, expected %02x", i, crc, example_reg[i]);
      end
    end
    // The frame's CRC byte 0xC7 steps the register to the residue 0x42.
    step_byte(crc, 8'hC7);
    if (crc !== 8'h42) begin
      errors++;
      $display("FAIL residue %02x, expected 42", crc);
    end
    if (errors == 0) $display("PASS tb_spi2jtag_crc8");
    else $display("FAIL tb_spi2jtag_crc8: %0d errors", errors);
    $finish;
  end

endmodule
