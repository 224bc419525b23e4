// One 32-bit word into the reflected IEEE 802.3 CRC-32 register, least significant bit first.
module amb_crc32 (
    input  logic [31:0] crc_in,
    input  logic [31:0] data,
    output logic [31:0] crc_out
);

  localparam logic [31:0] Poly = 32'hEDB8_8320;

  // The loop unrolls into one XOR network of two levels of parity per output bit.
  always_comb begin
    crc_out = crc_in ^ data;
    for (int step = 0; step < 32; step++) begin
      crc_out = (crc_out >> 1) ^ (crc_out[0] ? Poly : 32'h0);
    end
  end

endmodule
