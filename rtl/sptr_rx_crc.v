// CRC-32 update over one 64-bit beat and over the low half of a beat.
module sptr_rx_crc (
    input  wire [31:0] crc_in,
    input  wire [63:0] data,
    output wire [31:0] crc_beat,
    output wire [31:0] crc_half
);

  // Shared localparam files, of which this unit uses a part.
  /* verilator lint_off UNUSEDPARAM */
  `include "sptr_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Reflected IEEE 802.3 polynomial, data taken least significant bit first. The loop is
  // unrolled at elaboration, so each output bit is a fixed XOR of input bits.
  localparam [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;

  function [CRC_W-1:0] crc_step;
    input [CRC_W-1:0] state;
    input [BEAT_W-1:0] bits;
    input integer count;
    integer bit_index;
    reg [CRC_W-1:0] next;
    begin
      next = state;
      for (bit_index = 0; bit_index < count; bit_index = bit_index + 1) begin
        if (next[0] ^ bits[bit_index]) begin
          next = (next >> 1) ^ CRC_POLY;
        end else begin
          next = next >> 1;
        end
      end
      crc_step = next;
    end
  endfunction

  assign crc_beat = crc_step(crc_in, data, BEAT_W);
  assign crc_half = crc_step(crc_in, data, BEAT_W / 2);

endmodule
