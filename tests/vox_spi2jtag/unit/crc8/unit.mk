# vox_spi2jtag_crc8 alone: every register value and input bit against the
# specification's bit step, the check value and the worked example.
UNITS += spi2jtag_crc8
VOX_SPI2JTAG_UNITS += spi2jtag_crc8
spi2jtag_crc8_SRCS := rtl/vox_spi2jtag_crc8.v tests/vox_spi2jtag/unit/crc8/tb_spi2jtag_crc8.sv
spi2jtag_crc8_TOP := tb_spi2jtag_crc8
spi2jtag_crc8_SEEDS := 1
