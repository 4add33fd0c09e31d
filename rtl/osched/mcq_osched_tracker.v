// Output scheduler open-packet tracker

`include "mcq_defs.vh"

module mcq_osched_tracker (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    s_push_valid,
    input  wire [  `MCQ_TAG_W-1:0] s_push_tag,
    input  wire                    s_push_complete,
    input  wire                    s_prog_open_valid,
    input  wire [  `MCQ_TAG_W-1:0] s_prog_open_tag,
    input  wire [`MCQ_WORDS_W-1:0] s_prog_open_words,
    input  wire [  `MCQ_TAG_W-1:0] s_prog_done_tag,
    input  wire [`MCQ_WORDS_W-1:0] s_prog_done_words,
    output wire                    m_push_done,
    output wire                    m_close_valid,
    output wire [`MCQ_WORDS_W-1:0] m_close_words,
    output wire [`MCQ_WORDS_W-1:0] m_written
);

  localparam TAG_W = `MCQ_TAG_W;
  localparam WORDS_W = `MCQ_WORDS_W;

  reg                open_reg;
  reg  [  TAG_W-1:0] tag_reg;
  reg  [WORDS_W-1:0] written_reg;

  wire               open_hit;
  wire               done_hit;
  wire               push_open_hit;
  wire               push_done_hit;
  wire               push_incomplete;

  // Match the export against the tracked packet
  // The open record wins over the done record because the done tag may
  // still hold an old packet with the same tag value.
  assign open_hit        = s_prog_open_valid && s_prog_open_tag == tag_reg;
  assign done_hit        = !open_hit && s_prog_done_tag == tag_reg;

  // Match the export against an incomplete push
  assign push_incomplete = s_push_valid && !s_push_complete;
  assign push_open_hit   = s_prog_open_valid && s_prog_open_tag == s_push_tag;
  assign push_done_hit   = !push_open_hit && s_prog_done_tag == s_push_tag;

  // Follow the packet until it completes
  always @(posedge clk) begin
    if (rst) begin
      open_reg <= 1'b0;
    end else if (push_incomplete && !push_done_hit) begin
      open_reg <= 1'b1;
    end else if (m_close_valid) begin
      open_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tag_reg     <= {TAG_W{1'b0}};
      written_reg <= {WORDS_W{1'b0}};
    end else if (push_incomplete) begin
      tag_reg     <= s_push_tag;
      written_reg <= push_open_hit ? s_prog_open_words : {WORDS_W{1'b0}};
    end else if (open_reg && open_hit) begin
      written_reg <= s_prog_open_words;
    end
  end

  assign m_push_done   = push_incomplete && push_done_hit;
  assign m_close_valid = open_reg && done_hit;
  assign m_close_words = s_prog_done_words;
  assign m_written     = written_reg;

endmodule
