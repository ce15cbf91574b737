// Sideband CRC-8, x^8 + x^2 + x + 1, initial value 0, most significant bit first

module cd_sbd_crc (
    input  wire [55:0] crc_data,
    output reg  [ 7:0] crc_value
);

  localparam [7:0] CRC_POLY = 8'h07;
  localparam integer CRC_DATA_W = 56;

  integer bit_index;
  reg     crc_feedback;

  always @(*) begin
    crc_value = 8'h00;
    for (bit_index = CRC_DATA_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      crc_feedback = crc_value[7] ^ crc_data[bit_index];
      crc_value    = {crc_value[6:0], 1'b0} ^ (crc_feedback ? CRC_POLY : 8'h00);
    end
  end

endmodule
