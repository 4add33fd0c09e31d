// Output scheduler class pick

`include "mcq_defs.vh"

module mcq_osched_class (
    input  wire                                   clk,
    input  wire                                   rst,
    input  wire [`MCQ_CLASSES*`MCQ_QUANTUM_W-1:0] cfg_quanta,
    input  wire [               `MCQ_CLASSES-1:0] s_ready,
    input  wire [               `MCQ_CLASSES-1:0] s_backlog,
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

  // A refill adds 1, 2, 4 and up to 128 rounds of quanta at once. A class
  // runs into debt by at most one packet (127 units), so 128 rounds of the
  // smallest quantum always clear it.
  localparam SHIFTS = 8;
  localparam SHIFT_W = 3;
  localparam REFILL_W = QUANTUM_W + SHIFTS - 1;
  localparam DEFICIT_W = REFILL_W + 1;

  reg                               choice_valid_reg;
  reg        [         CLASS_W-1:0] choice_class_reg;
  reg                               choice_refill_reg;
  reg        [         SHIFT_W-1:0] choice_shift_reg;
  reg        [         CLASS_W-1:0] pointer_reg;
  reg        [SHARED*DEFICIT_W-1:0] deficit_reg;

  reg        [         CLASS_W-1:0] pointer_next;
  reg        [SHARED*DEFICIT_W-1:0] deficit_next;
  reg        [SHARED*DEFICIT_W-1:0] deficit_ready;
  reg                               choice_valid_next;
  reg        [         CLASS_W-1:0] choice_class_next;
  reg                               choice_refill_next;
  reg        [         SHIFT_W-1:0] choice_shift_next;

  reg        [         CLASSES-1:0] positive;
  reg        [         CLASSES-1:0] fitting;
  reg        [  CLASSES*SHIFTS-1:0] reach;
  reg        [          SHIFTS-1:0] reach_any;
  reg        [          SHIFTS-1:0] reach_first;
  reg        [       DEFICIT_W-1:0] debt;
  reg        [        REFILL_W-1:0] refill;
  reg        [         CLASS_W-1:0] candidate;
  reg                               found;

  reg signed [       DEFICIT_W-1:0] balance;
  reg signed [       DEFICIT_W-1:0] spent;
  reg                               emptied;
  integer                           class_index;
  integer                           pick_index;
  integer                           reach_index;
  integer                           pick_step;
  integer                           shift_index;

  // Charge the taken packet against its class
  // Class 0 is strict and keeps no deficit. At a refill, a class that still
  // holds credit keeps it while it has a packet waiting or arriving, and
  // loses it once it has emptied. The pick reads the deficits before that
  // loss. A ready class always has a packet waiting, so the two agree for
  // every class the pick can take, and the push inputs stay out of the pick.
  always @(*) begin
    class_index   = 0;
    pointer_next  = pointer_reg;
    deficit_next  = deficit_reg;
    deficit_ready = deficit_reg;
    balance       = {DEFICIT_W{1'b0}};
    spent         = {DEFICIT_W{1'b0}};
    emptied       = 1'b0;
    refill        = {REFILL_W{1'b0}};
    if (s_take && choice_class_reg != {CLASS_W{1'b0}}) begin
      pointer_next = choice_class_reg;
      for (class_index = 1; class_index < CLASSES; class_index = class_index + 1) begin
        balance = deficit_reg[(class_index-1)*DEFICIT_W+:DEFICIT_W];
        refill = {{(REFILL_W - QUANTUM_W) {1'b0}}, cfg_quanta[class_index*QUANTUM_W+:QUANTUM_W]} <<
            choice_shift_reg;
        emptied = 1'b0;
        if (choice_refill_reg) begin
          if (balance <= 0) begin
            balance = balance + $signed({1'b0, refill});
          end else begin
            emptied = !s_backlog[class_index];
          end
        end
        spent = {DEFICIT_W{1'b0}};
        if (choice_class_reg == class_index[CLASS_W-1:0]) begin
          spent = $signed({{(DEFICIT_W - UNITS_W) {1'b0}}, s_take_units});
        end
        deficit_ready[(class_index-1)*DEFICIT_W+:DEFICIT_W] = balance - spent;
        deficit_next[(class_index-1)*DEFICIT_W+:DEFICIT_W]  = emptied ? -spent : balance - spent;
      end
    end
  end

  // Find the fewest rounds that clear a ready class
  // Only the refill branch below uses this, where no ready class holds
  // credit, so the negated deficit of every ready class is its debt. The
  // largest refill takes every ready class, so that a quantum lowered by a
  // commit between the pick and the take can never leave the pick empty.
  always @(*) begin
    reach_index       = 0;
    shift_index       = 0;
    debt              = {DEFICIT_W{1'b0}};
    reach             = {(CLASSES * SHIFTS) {1'b0}};
    reach_any         = {SHIFTS{1'b0}};
    fitting           = {CLASSES{1'b0}};
    choice_shift_next = {SHIFT_W{1'b0}};
    for (reach_index = 1; reach_index < CLASSES; reach_index = reach_index + 1) begin
      debt = -deficit_ready[(reach_index-1)*DEFICIT_W+:DEFICIT_W];
      for (shift_index = 0; shift_index < SHIFTS - 1; shift_index = shift_index + 1) begin
        reach[reach_index*SHIFTS+shift_index] = s_ready[reach_index] &&
            {1'b0, {{(REFILL_W - QUANTUM_W) {1'b0}}, cfg_quanta[reach_index*QUANTUM_W+:QUANTUM_W]} <<
            shift_index} > debt;
      end
      reach[reach_index*SHIFTS+SHIFTS-1] = s_ready[reach_index];
      reach_any = reach_any | reach[reach_index*SHIFTS+:SHIFTS];
    end

    reach_first = reach_any & ~(reach_any << 1);
    for (reach_index = 1; reach_index < CLASSES; reach_index = reach_index + 1) begin
      fitting[reach_index] = (reach[reach_index*SHIFTS+:SHIFTS] & reach_first) != {SHIFTS{1'b0}};
    end
    for (shift_index = 0; shift_index < SHIFTS; shift_index = shift_index + 1) begin
      if (reach_first[shift_index]) begin
        choice_shift_next = shift_index[SHIFT_W-1:0];
      end
    end
  end

  // Pick the class for the next packet
  // A class keeps its turn while its deficit is positive. When no ready
  // class has a positive deficit, the refill and the pick happen together,
  // so no cycle is lost. The pick is the next ready class after the pointer
  // that the refill brings into credit.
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
      positive[pick_index] = s_ready[pick_index] && !deficit_ready[(pick_index-1)*DEFICIT_W+DEFICIT_W-1] &&
          deficit_ready[(pick_index-1)*DEFICIT_W+:DEFICIT_W] != {DEFICIT_W{1'b0}};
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
        if (!found && fitting[candidate]) begin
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
      choice_shift_reg  <= {SHIFT_W{1'b0}};
      pointer_reg       <= FIRST_SHARED;
      deficit_reg       <= {(SHARED * DEFICIT_W) {1'b0}};
    end else begin
      choice_valid_reg  <= choice_valid_next;
      choice_class_reg  <= choice_class_next;
      choice_refill_reg <= choice_refill_next;
      choice_shift_reg  <= choice_shift_next;
      pointer_reg       <= pointer_next;
      deficit_reg       <= deficit_next;
    end
  end

  assign m_choice_valid = choice_valid_reg;
  assign m_choice_class = choice_class_reg;

endmodule
