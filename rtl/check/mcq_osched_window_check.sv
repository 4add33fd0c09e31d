// Scheduler window checker

`include "mcq_defs.vh"

module mcq_osched_window_check (
    input wire                                   clk,
    input wire                                   rst,
    input wire [            `MCQ_WIN_ADDR_W-1:0] wr_ptr_reg,
    input wire [            `MCQ_WIN_ADDR_W-1:0] rd_ptr_reg,
    input wire [             `MCQ_WIN_DEPTH-1:0] valid_reg,
    input wire [             `MCQ_WIN_DEPTH-1:0] complete_reg,
    input wire [             `MCQ_WIN_DEPTH-1:0] mark_reg,
    input wire [`MCQ_WIN_DEPTH*`MCQ_WORDS_W-1:0] words
);

  // Arm the checks after the first reset
  wire armed;

  mcq_check_arm u_arm (
      .clk  (clk),
      .rst  (rst),
      .armed(armed)
  );

  localparam DEPTH = `MCQ_WIN_DEPTH;
  localparam ADDR_W = `MCQ_WIN_ADDR_W;
  localparam WORDS_W = `MCQ_WORDS_W;
  localparam [WORDS_W-1:0] MAX_WORDS = `MCQ_MAX_WORDS;

  // Count the entries and test that they run from the read pointer
  logic [ADDR_W:0] count;
  logic            shaped;
  logic            entries_legal;

  always_comb begin
    count = '0;
    shaped = 1'b1;
    entries_legal = 1'b1;
    for (int entry = 0; entry < DEPTH; entry++) begin
      count = count + (ADDR_W + 1)'(valid_reg[entry]);
    end
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (valid_reg[rd_ptr_reg+ADDR_W'(entry)] != (entry < count)) begin
        shaped = 1'b0;
      end
      if (valid_reg[entry] && (words[entry*WORDS_W+:WORDS_W] == '0 ||
          words[entry*WORDS_W+:WORDS_W] > MAX_WORDS ||
          (mark_reg[entry] && !complete_reg[entry]))) begin
        entries_legal = 1'b0;
      end
    end
  end

  // Entries are contiguous from the read pointer to the write pointer
  a_window_shape :
  assert property (@(posedge clk) disable iff (rst || !armed)
      shaped && wr_ptr_reg == rd_ptr_reg + count[ADDR_W-1:0]);

  // Every entry holds 1 to 10 words, and a marked entry is complete
  a_window_entries :
  assert property (@(posedge clk) disable iff (rst || !armed) entries_legal);

endmodule

bind mcq_osched_window mcq_osched_window_check u_mcq_osched_window_check (
    .clk(clk),
    .rst(rst),
    .wr_ptr_reg(wr_ptr_reg),
    .rd_ptr_reg(rd_ptr_reg),
    .valid_reg(valid_reg),
    .complete_reg(complete_reg),
    .mark_reg(mark_reg),
    .words({
      words_reg[7],
      words_reg[6],
      words_reg[5],
      words_reg[4],
      words_reg[3],
      words_reg[2],
      words_reg[1],
      words_reg[0]
    })
);
