// One bit of the CRC-8 (AUTOSAR CRC8H2F, polynomial 0x2F), MSB first, not
// reflected: the receive and the transmit CRC registers step through it.

module vox_spi2jtag_crc8 (
    input  wire [7:0] crc_in,
    input  wire       bit_in,
    output wire [7:0] crc_out
);

  `include "vox_spi2jtag_defs.vh"

  wire feedback = crc_in[7] ^ bit_in;

  assign crc_out = {crc_in[6:0], 1'b0} ^ (S2J_CRC_POLY & {8{feedback}});

endmodule
