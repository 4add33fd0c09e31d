// Header CRC-16

`include "mcq_defs.vh"

module mcq_crc16 #(
    parameter DATA_W = `MCQ_HDR_CHECKED_W
) (
    input  wire [    DATA_W-1:0] data,
    output wire [`MCQ_CRC_W-1:0] crc
);

  reg     [`MCQ_CRC_W-1:0] crc_value;
  reg                      feedback;

  integer                  bit_index;

  // Shift the data in from the top bit down
  always @* begin
    crc_value = `MCQ_CRC_INIT;
    for (bit_index = DATA_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      feedback  = crc_value[`MCQ_CRC_W-1] ^ data[bit_index];
      crc_value = {crc_value[`MCQ_CRC_W-2:0], 1'b0} ^ (`MCQ_CRC_POLY & {`MCQ_CRC_W{feedback}});
    end
  end

  assign crc = crc_value;

endmodule
