// Output scheduler descriptor window

`include "mcq_defs.vh"

module mcq_osched_window (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    s_push_valid,
    input  wire [  `MCQ_TAG_W-1:0] s_push_tag,
    input  wire [`MCQ_WORDS_W-1:0] s_push_words,
    input  wire [`MCQ_UNITS_W-1:0] s_push_units,
    input  wire                    s_push_mark,
    input  wire                    s_push_errored,
    input  wire                    s_push_complete,
    input  wire                    s_close_valid,
    input  wire [`MCQ_WORDS_W-1:0] s_close_words,
    input  wire                    s_pop,
    output wire                    m_head_valid,
    output wire [  `MCQ_TAG_W-1:0] m_head_tag,
    output wire [`MCQ_WORDS_W-1:0] m_head_words,
    output wire [`MCQ_UNITS_W-1:0] m_head_units,
    output wire                    m_head_mark,
    output wire                    m_head_errored,
    output wire                    m_head_complete,
    output wire                    m_head_stored
);

  localparam DEPTH = `MCQ_WIN_DEPTH;
  localparam ADDR_W = `MCQ_WIN_ADDR_W;
  localparam WORDS_W = `MCQ_WORDS_W;
  localparam UNITS_W = `MCQ_UNITS_W;
  localparam TAG_W = `MCQ_TAG_W;

  reg  [ ADDR_W-1:0] wr_ptr_reg;
  reg  [ ADDR_W-1:0] rd_ptr_reg;
  reg  [  DEPTH-1:0] valid_reg;
  reg  [  DEPTH-1:0] complete_reg;
  reg  [  DEPTH-1:0] mark_reg;
  reg  [  DEPTH-1:0] errored_reg;
  reg  [  TAG_W-1:0] tag_reg       [0:DEPTH-1];
  reg  [WORDS_W-1:0] words_reg     [0:DEPTH-1];
  reg  [UNITS_W-1:0] units_reg     [0:DEPTH-1];

  wire               head_complete;
  wire [WORDS_W-1:0] head_words;
  wire               head_close;

  genvar entry;

  // Advance pointers
  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {ADDR_W{1'b0}};
      rd_ptr_reg <= {ADDR_W{1'b0}};
    end else begin
      if (s_push_valid) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (s_pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
    end
  end

  // Store entries
  // A row has at most one incomplete packet, so a close from the row's
  // tracker applies to whichever stored entry is still incomplete.
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      wire write;
      wire close;

      assign write = s_push_valid && wr_ptr_reg == entry;
      assign close = s_close_valid && valid_reg[entry] && !complete_reg[entry];

      always @(posedge clk) begin
        if (rst) begin
          valid_reg[entry] <= 1'b0;
        end else if (write) begin
          valid_reg[entry] <= 1'b1;
        end else if (s_pop && rd_ptr_reg == entry) begin
          valid_reg[entry] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (write) begin
          complete_reg[entry] <= s_push_complete;
          mark_reg[entry]     <= s_push_mark;
          errored_reg[entry]  <= s_push_errored;
          tag_reg[entry]      <= s_push_tag;
          units_reg[entry]    <= s_push_units;
        end else if (close) begin
          complete_reg[entry] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (write) begin
          words_reg[entry] <= s_push_words;
        end else if (close) begin
          words_reg[entry] <= s_close_words;
        end
      end
    end
  endgenerate

  // Present the head with a close of this cycle applied
  assign head_close      = s_close_valid && !complete_reg[rd_ptr_reg];
  assign head_complete   = complete_reg[rd_ptr_reg] || head_close;
  assign head_words      = head_close ? s_close_words : words_reg[rd_ptr_reg];

  assign m_head_valid    = valid_reg[rd_ptr_reg];
  assign m_head_words    = head_words;
  assign m_head_units    = units_reg[rd_ptr_reg];
  assign m_head_tag      = tag_reg[rd_ptr_reg];
  assign m_head_mark     = mark_reg[rd_ptr_reg];
  assign m_head_errored  = errored_reg[rd_ptr_reg];
  assign m_head_complete = head_complete;
  assign m_head_stored   = complete_reg[rd_ptr_reg];

endmodule
