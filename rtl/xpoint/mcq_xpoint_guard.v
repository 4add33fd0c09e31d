// Crosspoint residence age guard

`include "mcq_defs.vh"

module mcq_xpoint_guard (
    input  wire clk,
    input  wire rst,
    input  wire clear,
    input  wire s_age_tick,
    input  wire take,
    input  wire leave,
    output wire aged
);

  localparam COUNT_W = `MCQ_XP_USED_W;
  localparam [COUNT_W-1:0] ZERO = 0;
  localparam [COUNT_W-1:0] ONE = 1;

  // Packets held now, at the last tick and at the tick before it
  // A class sends its packets in arrival order, so the packets held at a tick
  // are always the oldest ones, and each count only has to drop as the head
  // leaves. A packet taken in the cycle of a tick counts from the next tick.
  reg  [COUNT_W-1:0] held_reg;
  reg  [COUNT_W-1:0] last_reg;
  reg  [COUNT_W-1:0] before_reg;
  wire [COUNT_W-1:0] held_left;
  wire [COUNT_W-1:0] last_left;
  wire [COUNT_W-1:0] before_left;

  // Remove the leaving head from every count that holds it
  assign held_left   = held_reg - (leave && held_reg != ZERO ? ONE : ZERO);
  assign last_left   = last_reg - (leave && last_reg != ZERO ? ONE : ZERO);
  assign before_left = before_reg - (leave && before_reg != ZERO ? ONE : ZERO);

  // Shift the counts on a tick
  always @(posedge clk) begin
    if (rst || clear) begin
      held_reg   <= ZERO;
      last_reg   <= ZERO;
      before_reg <= ZERO;
    end else begin
      held_reg <= held_left + (take ? ONE : ZERO);
      if (s_age_tick) begin
        last_reg   <= held_left;
        before_reg <= last_left;
      end else begin
        last_reg   <= last_left;
        before_reg <= before_left;
      end
    end
  end

  // The head was held at the tick before last
  assign aged = before_reg != ZERO;

endmodule
