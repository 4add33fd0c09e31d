// SECDED (72,64) encoder

`include "mcq_defs.vh"

module mcq_secded_enc (
    input  wire [     `MCQ_LANE_W-1:0] data,
    output wire [`MCQ_LANE_CODE_W-1:0] code
);

  // Hamming bits cover positions 1 to 71 and the top check bit is overall
  // parity.
  localparam HAMMING_W = `MCQ_CHECK_W - 1;

  // Select the data bits a Hamming bit covers
  // Data bit 0 sits at position 3 and the rest fill the positions that are
  // not powers of two in order.
  function automatic [`MCQ_LANE_W-1:0] cover_mask;
    input integer check_index;
    integer position;
    integer data_index;
    begin
      cover_mask = {`MCQ_LANE_W{1'b0}};
      data_index = 0;
      for (position = 3; position < `MCQ_LANE_CODE_W; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          cover_mask[data_index] = ((position >> check_index) & 1) != 0;
          data_index             = data_index + 1;
        end
      end
    end
  endfunction

  wire [HAMMING_W-1:0] hamming;
  wire                 parity;

  genvar check_bit;

  generate
    for (check_bit = 0; check_bit < HAMMING_W; check_bit = check_bit + 1) begin : g_check
      localparam [`MCQ_LANE_W-1:0] COVER = cover_mask(check_bit);

      assign hamming[check_bit] = ^(data & COVER);
    end
  endgenerate

  assign parity = ^{data, hamming};
  assign code   = {parity, hamming, data};

endmodule
