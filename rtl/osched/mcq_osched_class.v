// Output scheduler class pick

`include "mcq_defs.vh"

module mcq_osched_class (
    input  wire                                   clk,
    input  wire                                   rst,
    input  wire [`MCQ_CLASSES*`MCQ_QUANTUM_W-1:0] cfg_quanta,
    input  wire [               `MCQ_CLASSES-1:0] s_ready,
    input  wire                                   s_take,
    input  wire [               `MCQ_UNITS_W-1:0] s_take_units,
    output wire                                   m_choice_valid,
    output wire [               `MCQ_CLASS_W-1:0] m_choice_class
);

  localparam CLASSES = `MCQ_CLASSES;
  localparam CLASS_W = `MCQ_CLASS_W;
  localparam QUANTUM_W = `MCQ_QUANTUM_W;
  localparam UNITS_W = `MCQ_UNITS_W;
  localparam SHARED = CLASSES - 1;
  localparam [CLASS_W-1:0] FIRST_SHARED = 1;
  localparam integer LAST_INDEX = CLASSES - 1;
  localparam [CLASS_W-1:0] LAST_SHARED = LAST_INDEX[CLASS_W-1:0];

  // Deficits are signed and may run into debt by one packet. The floor
  // keeps a class with a zero quantum from wrapping around.
  localparam DEFICIT_W = 10;
  localparam SUM_W = DEFICIT_W + 1;
  localparam signed [SUM_W-1:0] DEFICIT_FLOOR = -(1 <<< (DEFICIT_W - 1));

  reg                               choice_valid_reg;
  reg        [         CLASS_W-1:0] choice_class_reg;
  reg                               choice_refill_reg;
  reg        [         CLASS_W-1:0] pointer_reg;
  reg        [SHARED*DEFICIT_W-1:0] deficit_reg;

  reg        [         CLASS_W-1:0] pointer_next;
  reg        [SHARED*DEFICIT_W-1:0] deficit_next;
  reg                               choice_valid_next;
  reg        [         CLASS_W-1:0] choice_class_next;
  reg                               choice_refill_next;

  reg        [         CLASSES-1:0] positive;
  reg        [         CLASS_W-1:0] candidate;
  reg                               found;

  reg signed [           SUM_W-1:0] balance;
  integer                           class_index;
  integer                           pick_index;
  integer                           pick_step;

  // Charge the taken packet against its class
  // Class 0 is strict and keeps no deficit.
  always @(*) begin
    class_index  = 0;
    pointer_next = pointer_reg;
    deficit_next = deficit_reg;
    balance      = {SUM_W{1'b0}};
    if (s_take && choice_class_reg != {CLASS_W{1'b0}}) begin
      pointer_next = choice_class_reg;
      for (class_index = 1; class_index < CLASSES; class_index = class_index + 1) begin
        balance = {
          deficit_reg[(class_index-1)*DEFICIT_W+DEFICIT_W-1],
          deficit_reg[(class_index-1)*DEFICIT_W+:DEFICIT_W]
        };
        if (choice_refill_reg) begin
          if (balance > 0) begin
            balance = {SUM_W{1'b0}};
          end
          balance = balance +
              $signed({{(SUM_W - QUANTUM_W) {1'b0}}, cfg_quanta[class_index*QUANTUM_W+:QUANTUM_W]});
        end
        if (choice_class_reg == class_index[CLASS_W-1:0]) begin
          balance = balance - $signed({{(SUM_W - UNITS_W) {1'b0}}, s_take_units});
        end
        if (balance < DEFICIT_FLOOR) begin
          balance = DEFICIT_FLOOR;
        end
        deficit_next[(class_index-1)*DEFICIT_W+:DEFICIT_W] = balance[DEFICIT_W-1:0];
      end
    end
  end

  // Pick the class for the next packet
  // A class keeps its turn while its deficit is positive. When no ready
  // class has a positive deficit, the next ready class after the pointer is
  // taken at once and every deficit is refilled, so no cycle is lost.
  always @(*) begin
    pick_index         = 0;
    pick_step          = 0;
    choice_valid_next  = 1'b0;
    choice_class_next  = {CLASS_W{1'b0}};
    choice_refill_next = 1'b0;
    positive           = {CLASSES{1'b0}};
    candidate          = pointer_next;
    found              = 1'b0;
    for (pick_index = 1; pick_index < CLASSES; pick_index = pick_index + 1) begin
      positive[pick_index] = s_ready[pick_index] && !deficit_next[(pick_index-1)*DEFICIT_W+DEFICIT_W-1] &&
          deficit_next[(pick_index-1)*DEFICIT_W+:DEFICIT_W] != {DEFICIT_W{1'b0}};
    end

    if (s_ready[0]) begin
      choice_valid_next = 1'b1;
    end else if (positive != {CLASSES{1'b0}}) begin
      for (pick_step = 0; pick_step < SHARED; pick_step = pick_step + 1) begin
        if (!found && positive[candidate]) begin
          found             = 1'b1;
          choice_class_next = candidate;
        end
        candidate = (candidate == LAST_SHARED) ? FIRST_SHARED : candidate + 1'b1;
      end
      choice_valid_next = 1'b1;
    end else if (s_ready[CLASSES-1:1] != {(CLASSES - 1) {1'b0}}) begin
      for (pick_step = 0; pick_step < SHARED; pick_step = pick_step + 1) begin
        candidate = (candidate == LAST_SHARED) ? FIRST_SHARED : candidate + 1'b1;
        if (!found && s_ready[candidate]) begin
          found             = 1'b1;
          choice_class_next = candidate;
        end
      end
      choice_valid_next  = 1'b1;
      choice_refill_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      choice_valid_reg  <= 1'b0;
      choice_class_reg  <= {CLASS_W{1'b0}};
      choice_refill_reg <= 1'b0;
      pointer_reg       <= FIRST_SHARED;
      deficit_reg       <= {(SHARED * DEFICIT_W) {1'b0}};
    end else begin
      choice_valid_reg  <= choice_valid_next;
      choice_class_reg  <= choice_class_next;
      choice_refill_reg <= choice_refill_next;
      pointer_reg       <= pointer_next;
      deficit_reg       <= deficit_next;
    end
  end

  assign m_choice_valid = choice_valid_reg;
  assign m_choice_class = choice_class_reg;

endmodule
