// SECDED (72,64) decoder

`include "mcq_defs.vh"

module mcq_secded_dec (
    input  wire [`MCQ_LANE_CODE_W-1:0] code,
    output wire [     `MCQ_LANE_W-1:0] data,
    output wire                        corrected,
    output wire                        uncorrectable
);

  localparam HAMMING_W = `MCQ_CHECK_W - 1;

  // Place data bits as the encoder does
  function automatic [HAMMING_W-1:0] data_position;
    input integer index;
    integer position;
    integer data_index;
    begin
      data_position = {HAMMING_W{1'b0}};
      data_index    = 0;
      for (position = 3; position < `MCQ_LANE_CODE_W; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (data_index == index) begin
            data_position = position[HAMMING_W-1:0];
          end
          data_index = data_index + 1;
        end
      end
    end
  endfunction

  // Select the data bits a Hamming bit covers
  function automatic [`MCQ_LANE_W-1:0] cover_mask;
    input integer check_index;
    integer data_index;
    begin
      cover_mask = {`MCQ_LANE_W{1'b0}};
      for (data_index = 0; data_index < `MCQ_LANE_W; data_index = data_index + 1) begin
        cover_mask[data_index] = ((data_position(data_index) >> check_index) & 1) != 0;
      end
    end
  endfunction

  wire [`MCQ_LANE_W-1:0] data_in;
  wire [  HAMMING_W-1:0] check_in;
  wire [  HAMMING_W-1:0] syndrome;
  wire [`MCQ_LANE_W-1:0] flip;
  wire                   parity_error;
  wire                   syndrome_zero;
  wire                   syndrome_in_range;

  genvar bit_index;

  assign data_in  = code[`MCQ_LANE_W-1:0];
  assign check_in = code[`MCQ_LANE_W+:HAMMING_W];

  // Recompute each Hamming bit over its positions
  generate
    for (bit_index = 0; bit_index < HAMMING_W; bit_index = bit_index + 1) begin : g_syndrome
      localparam [`MCQ_LANE_W-1:0] COVER = cover_mask(bit_index);

      assign syndrome[bit_index] = check_in[bit_index] ^ (^(data_in & COVER));
    end
  endgenerate

  // Flip the data bit that the syndrome names
  generate
    for (bit_index = 0; bit_index < `MCQ_LANE_W; bit_index = bit_index + 1) begin : g_flip
      localparam [HAMMING_W-1:0] POSITION = data_position(bit_index);

      assign flip[bit_index] = parity_error && syndrome == POSITION;
    end
  endgenerate

  // Classify the error
  // A parity error with a syndrome past the last position cannot come from a
  // single flip, so it is reported as uncorrectable.
  assign parity_error = ^code;
  assign syndrome_zero = syndrome == {HAMMING_W{1'b0}};
  assign syndrome_in_range = syndrome < `MCQ_LANE_CODE_W;
  assign data = data_in ^ flip;
  assign corrected = parity_error && syndrome_in_range;
  assign uncorrectable = (!parity_error && !syndrome_zero) || (parity_error && !syndrome_in_range);

endmodule
