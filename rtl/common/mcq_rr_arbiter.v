// Round-robin arbiter

module mcq_rr_arbiter #(
    parameter WIDTH = 4
) (
    input  wire             clk,
    input  wire             rst,
    input  wire [WIDTH-1:0] req,
    input  wire             advance,
    input  wire [WIDTH-1:0] served,
    output wire [WIDTH-1:0] grant
);

  // Grant the first request above the last grant
  reg  [WIDTH-1:0] above_reg;
  wire [WIDTH-1:0] req_above;
  wire [WIDTH-1:0] grant_above;
  wire [WIDTH-1:0] grant_any;

  assign req_above   = req & above_reg;
  assign grant_above = req_above & (~req_above + {{(WIDTH - 1) {1'b0}}, 1'b1});
  assign grant_any   = req & (~req + {{(WIDTH - 1) {1'b0}}, 1'b1});
  assign grant       = (req_above != {WIDTH{1'b0}}) ? grant_above : grant_any;

  // Move the priority past the served request
  // A user that serves its grant in the same cycle passes the grant back as
  // served. A user that registers the grant and serves it a cycle later
  // passes the registered grant.
  always @(posedge clk) begin
    if (rst) begin
      above_reg <= {WIDTH{1'b1}};
    end else if (advance && served != {WIDTH{1'b0}}) begin
      above_reg <= ~((served << 1) -{{(WIDTH - 1) {1'b0}}, 1'b1});
    end
  end

endmodule
