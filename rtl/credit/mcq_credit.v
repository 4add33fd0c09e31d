// Row credit unit

`include "mcq_defs.vh"

module mcq_credit (
    input  wire                                   core_clk,
    input  wire                                   core_rst,
    input  wire [             `MCQ_NUM_PORTS-1:0] s_dep_valid,
    input  wire [`MCQ_NUM_PORTS*`MCQ_CLASS_W-1:0] s_dep_class,
    input  wire [                `MCQ_MODE_W-1:0] cfg_mode,
    input  wire                                   cfg_epoch,
    output wire                                   m_dep_idle,
    input  wire                                   link_clk,
    input  wire                                   link_rst,
    input  wire                                   link_core_rst,
    output wire [              `MCQ_CREDIT_W-1:0] m_credit_tdata,
    output wire                                   m_credit_tvalid,
    input  wire                                   m_credit_tready
);

  localparam NUM_PORTS = `MCQ_NUM_PORTS;

  localparam COUNTS = NUM_PORTS * `MCQ_CLASSES;
  localparam GROUP_BITS = `MCQ_CREDIT_COUNTS * `MCQ_COUNT_W;
  localparam GROUP_W = `MCQ_CREDIT_GROUP_W;
  localparam FIFO_W = `MCQ_CREDIT_CHECKED_W;
  localparam COUNT_PAD = `MCQ_COUNT_W - 1;
  localparam [GROUP_W-1:0] GROUP_STEP = 1;

  // Group counts per class mode
  localparam integer LAST_GROUP_ONE = NUM_PORTS / 4 - 1;
  localparam integer LAST_GROUP_TWO = NUM_PORTS / 2 - 1;
  localparam integer LAST_GROUP_FOUR = NUM_PORTS - 1;

  genvar column;
  genvar class_index;
  genvar stage;
  genvar group;

  // Delay the departures across the row

  wire [NUM_PORTS-1:0] dep_valid_stage[0:`MCQ_DEP_STAGES];
  wire [NUM_PORTS*`MCQ_CLASS_W-1:0] dep_class_stage[0:`MCQ_DEP_STAGES];

  assign dep_valid_stage[0] = s_dep_valid;
  assign dep_class_stage[0] = s_dep_class;

  generate
    for (stage = 0; stage < `MCQ_DEP_STAGES; stage = stage + 1) begin : g_dep_stage
      reg [NUM_PORTS-1:0] valid_reg;
      reg [NUM_PORTS*`MCQ_CLASS_W-1:0] class_reg;

      always @(posedge core_clk) begin
        if (core_rst) begin
          valid_reg <= {NUM_PORTS{1'b0}};
        end else begin
          valid_reg <= dep_valid_stage[stage];
        end
      end

      always @(posedge core_clk) begin
        class_reg <= dep_class_stage[stage];
      end

      assign dep_valid_stage[stage+1] = valid_reg;
      assign dep_class_stage[stage+1] = class_reg;
    end
  endgenerate

  // Report an empty departure path
  reg dep_idle_reg;

  integer idle_stage;

  always @(posedge core_clk) begin
    if (core_rst) begin
      dep_idle_reg <= 1'b0;
    end else begin
      dep_idle_reg <= 1'b1;
      for (idle_stage = 0; idle_stage <= `MCQ_DEP_STAGES; idle_stage = idle_stage + 1) begin
        if (dep_valid_stage[idle_stage] != {NUM_PORTS{1'b0}}) begin
          dep_idle_reg <= 1'b0;
        end
      end
    end
  end

  assign m_dep_idle = dep_idle_reg;

  // Register the row configuration

  reg [`MCQ_MODE_W-1:0] mode_reg;
  reg epoch_reg;

  always @(posedge core_clk) begin
    if (core_rst) begin
      mode_reg  <= `MCQ_MODE_ONE;
      epoch_reg <= 1'b0;
    end else begin
      mode_reg  <= cfg_mode;
      epoch_reg <= cfg_epoch;
    end
  end

  reg [GROUP_W-1:0] last_group;

  always @* begin
    case (mode_reg)
      `MCQ_MODE_TWO:  last_group = LAST_GROUP_TWO[GROUP_W-1:0];
      `MCQ_MODE_FOUR: last_group = LAST_GROUP_FOUR[GROUP_W-1:0];
      default:        last_group = LAST_GROUP_ONE[GROUP_W-1:0];
    endcase
  end

  // Pick and build state

  reg  [COUNTS*`MCQ_COUNT_W-1:0] count_reg;
  reg  [             COUNTS-1:0] changed_reg;
  reg  [          NUM_PORTS-1:0] group_changed_reg;
  reg                            pick_valid_reg;
  reg  [            GROUP_W-1:0] pick_group_reg;
  reg                            pick_sweep_reg;
  reg  [          NUM_PORTS-1:0] above_reg;
  reg  [            GROUP_W-1:0] sweep_reg;
  reg                            force_sweep_reg;

  wire                           fifo_full;
  wire                           build_now;
  wire [             COUNTS-1:0] count_set;
  wire [          NUM_PORTS-1:0] column_clear;
  wire [             COUNTS-1:0] changed_next;

  assign build_now = pick_valid_reg && !fifo_full;

  // Count departures and flag changes
  // A flag set in the cycle its group is built survives the clear, because
  // the word carries the counts from before that departure.
  generate
    for (column = 0; column < NUM_PORTS; column = column + 1) begin : g_column
      localparam integer GROUP_ONE = column / 4;
      localparam integer GROUP_TWO = column / 2;
      localparam integer GROUP_FOUR = column;

      wire                    dep_valid;
      wire [`MCQ_CLASS_W-1:0] dep_class;
      reg  [     GROUP_W-1:0] column_group;

      assign dep_valid = dep_valid_stage[`MCQ_DEP_STAGES][column];
      assign dep_class = dep_class_stage[`MCQ_DEP_STAGES][column*`MCQ_CLASS_W+:`MCQ_CLASS_W];

      always @* begin
        case (mode_reg)
          `MCQ_MODE_TWO:  column_group = GROUP_TWO[GROUP_W-1:0];
          `MCQ_MODE_FOUR: column_group = GROUP_FOUR[GROUP_W-1:0];
          default:        column_group = GROUP_ONE[GROUP_W-1:0];
        endcase
      end

      assign column_clear[column] = build_now && column_group == pick_group_reg;

      for (
          class_index = 0; class_index < `MCQ_CLASSES; class_index = class_index + 1
      ) begin : g_class
        localparam INDEX = column * `MCQ_CLASSES + class_index;

        assign count_set[INDEX] = dep_valid && dep_class == class_index;
        assign changed_next[INDEX] =
            (changed_reg[INDEX] && !column_clear[column]) || count_set[INDEX];

        always @(posedge core_clk) begin
          if (core_rst) begin
            count_reg[INDEX*`MCQ_COUNT_W+:`MCQ_COUNT_W] <= {`MCQ_COUNT_W{1'b0}};
            changed_reg[INDEX]                          <= 1'b0;
          end else begin
            count_reg[INDEX*`MCQ_COUNT_W+:`MCQ_COUNT_W] <=
                count_reg[INDEX*`MCQ_COUNT_W+:`MCQ_COUNT_W] + {{COUNT_PAD{1'b0}}, count_set[INDEX]};
            changed_reg[INDEX] <= changed_next[INDEX];
          end
        end
      end
    end
  endgenerate

  // Pack counts into group words for each mode

  wire [NUM_PORTS-1:0] changed_one;
  wire [NUM_PORTS-1:0] changed_two;
  wire [NUM_PORTS-1:0] changed_four;
  wire [NUM_PORTS*GROUP_BITS-1:0] words_one;
  wire [NUM_PORTS*GROUP_BITS-1:0] words_two;
  wire [NUM_PORTS*GROUP_BITS-1:0] words_four;

  function automatic [`MCQ_COUNT_W-1:0] count_of;
    input [COUNTS*`MCQ_COUNT_W-1:0] counts;
    input integer column_index;
    input integer class_number;
    begin
      count_of = counts[(column_index*`MCQ_CLASSES+class_number)*`MCQ_COUNT_W+:`MCQ_COUNT_W];
    end
  endfunction

  generate
    for (group = 0; group < NUM_PORTS; group = group + 1) begin : g_group
      if (group < NUM_PORTS / 4) begin : g_one
        assign changed_one[group] = |changed_next[group*4*`MCQ_CLASSES+:4*`MCQ_CLASSES];
        assign words_one[group*GROUP_BITS+:GROUP_BITS] = {
          count_of(count_reg, 4 * group + 3, 0),
          count_of(count_reg, 4 * group + 2, 0),
          count_of(count_reg, 4 * group + 1, 0),
          count_of(count_reg, 4 * group, 0)
        };
      end else begin : g_no_one
        assign changed_one[group] = 1'b0;
        assign words_one[group*GROUP_BITS+:GROUP_BITS] = {GROUP_BITS{1'b0}};
      end

      if (group < NUM_PORTS / 2) begin : g_two
        assign changed_two[group] = |changed_next[group*2*`MCQ_CLASSES+:2*`MCQ_CLASSES];
        assign words_two[group*GROUP_BITS+:GROUP_BITS] = {
          count_of(count_reg, 2 * group + 1, 1),
          count_of(count_reg, 2 * group + 1, 0),
          count_of(count_reg, 2 * group, 1),
          count_of(count_reg, 2 * group, 0)
        };
      end else begin : g_no_two
        assign changed_two[group] = 1'b0;
        assign words_two[group*GROUP_BITS+:GROUP_BITS] = {GROUP_BITS{1'b0}};
      end

      assign changed_four[group] = |changed_next[group*`MCQ_CLASSES+:`MCQ_CLASSES];
      assign words_four[group*GROUP_BITS+:GROUP_BITS] = count_reg[group*GROUP_BITS+:GROUP_BITS];
    end
  endgenerate

  // Register the changed-group vector
  always @(posedge core_clk) begin
    if (core_rst) begin
      group_changed_reg <= {NUM_PORTS{1'b0}};
    end else begin
      case (mode_reg)
        `MCQ_MODE_TWO:  group_changed_reg <= changed_two;
        `MCQ_MODE_FOUR: group_changed_reg <= changed_four;
        default:        group_changed_reg <= changed_one;
      endcase
    end
  end

  // Pick the next group
  // The pick runs one cycle ahead of the build, so it works from the state
  // that the build of this cycle leaves behind.
  wire [NUM_PORTS-1:0] built_onehot;
  wire [NUM_PORTS-1:0] above_next;
  wire [NUM_PORTS-1:0] pick_request;
  wire [NUM_PORTS-1:0] request_above;
  wire [NUM_PORTS-1:0] grant_above;
  wire [NUM_PORTS-1:0] grant_any;
  wire [NUM_PORTS-1:0] grant;
  wire force_sweep_next;
  wire [GROUP_W-1:0] sweep_step;
  wire [GROUP_W-1:0] sweep_hold;
  wire [GROUP_W-1:0] sweep_next;
  wire built_changed;
  wire pick_sweep;
  reg [GROUP_W-1:0] grant_group;
  wire [GROUP_W-1:0] pick_group;

  integer bit_index;

  // Keep the lowest request through a log-depth prefix OR
  function automatic [NUM_PORTS-1:0] lowest_one;
    input [NUM_PORTS-1:0] request;
    reg [NUM_PORTS-1:0] below;
    integer span;
    begin
      below = request;
      for (span = 1; span < NUM_PORTS; span = span * 2) begin
        below = below | (below << span);
      end
      lowest_one = request & ~(below << 1);
    end
  endfunction

  assign built_changed = build_now && !pick_sweep_reg;

  generate
    for (group = 0; group < NUM_PORTS; group = group + 1) begin : g_pick
      localparam integer GROUP_INDEX = group;

      assign built_onehot[group] = build_now && pick_group_reg == GROUP_INDEX[GROUP_W-1:0];

      if (group == 0) begin : g_first
        assign above_next[group] = !built_changed && above_reg[group];
      end else begin : g_rest
        assign above_next[group] = built_changed ? GROUP_INDEX[GROUP_W-1:0] > pick_group_reg :
            above_reg[group];
      end
    end
  endgenerate

  assign pick_request  = group_changed_reg & ~built_onehot;
  assign request_above = pick_request & above_next;
  assign grant_above   = lowest_one(request_above);
  assign grant_any     = lowest_one(pick_request);
  assign grant         = (request_above != {NUM_PORTS{1'b0}}) ? grant_above : grant_any;

  always @* begin
    grant_group = {GROUP_W{1'b0}};
    for (bit_index = 0; bit_index < NUM_PORTS; bit_index = bit_index + 1) begin
      if (grant[bit_index]) begin
        grant_group = grant_group | bit_index[GROUP_W-1:0];
      end
    end
  end

  assign force_sweep_next = build_now ? !pick_sweep_reg : force_sweep_reg;
  assign sweep_step = (sweep_reg >= last_group) ? {GROUP_W{1'b0}} : sweep_reg + GROUP_STEP;
  assign sweep_hold = (sweep_reg > last_group) ? {GROUP_W{1'b0}} : sweep_reg;
  assign sweep_next = (build_now && pick_sweep_reg) ? sweep_step : sweep_hold;
  assign pick_sweep = force_sweep_next || pick_request == {NUM_PORTS{1'b0}};
  assign pick_group = pick_sweep ? sweep_next : grant_group;

  always @(posedge core_clk) begin
    if (core_rst) begin
      pick_valid_reg  <= 1'b0;
      pick_group_reg  <= {GROUP_W{1'b0}};
      pick_sweep_reg  <= 1'b1;
      above_reg       <= {NUM_PORTS{1'b1}};
      sweep_reg       <= {GROUP_W{1'b0}};
      force_sweep_reg <= 1'b0;
    end else begin
      pick_valid_reg  <= 1'b1;
      pick_group_reg  <= pick_group;
      pick_sweep_reg  <= pick_sweep;
      above_reg       <= above_next;
      sweep_reg       <= sweep_next;
      force_sweep_reg <= force_sweep_next;
    end
  end

  // Build the word of the picked group
  reg  [GROUP_BITS-1:0] build_counts;
  wire [    FIFO_W-1:0] build_word;

  always @* begin
    case (mode_reg)
      `MCQ_MODE_TWO:  build_counts = words_two[pick_group_reg*GROUP_BITS+:GROUP_BITS];
      `MCQ_MODE_FOUR: build_counts = words_four[pick_group_reg*GROUP_BITS+:GROUP_BITS];
      default:        build_counts = words_one[pick_group_reg*GROUP_BITS+:GROUP_BITS];
    endcase
  end

  assign build_word = {
    {`MCQ_CREDIT_RSVD_W{1'b0}}, epoch_reg, mode_reg, pick_group_reg, build_counts
  };

  // Cross to the link clock
  // The check code is added on the link side, so the FIFO holds 48 bits and
  // the CRC tree stays off the core build path.
  wire                         fifo_empty;
  wire                         fifo_read;
  wire [           FIFO_W-1:0] fifo_data;
  // The fill counts are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MCQ_CR_FIFO_ADDR_W:0] fifo_wr_count;
  wire [`MCQ_CR_FIFO_ADDR_W:0] fifo_rd_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mcq_async_fifo #(
      .WIDTH (FIFO_W),
      .ADDR_W(`MCQ_CR_FIFO_ADDR_W)
  ) u_fifo (
      .wr_clk  (core_clk),
      .wr_rst  (core_rst),
      .wr_en   (build_now),
      .wr_data (build_word),
      .wr_full (fifo_full),
      .wr_count(fifo_wr_count),
      .rd_clk  (link_clk),
      .rd_rst  (link_core_rst),
      .rd_en   (fifo_read),
      .rd_data (fifo_data),
      .rd_empty(fifo_empty),
      .rd_count(fifo_rd_count)
  );

  // Drive the sideband port
  wire                     link_hold;
  wire [   `MCQ_CRC_W-1:0] fifo_crc;
  reg                      out_valid_reg;
  reg  [`MCQ_CREDIT_W-1:0] out_data_reg;

  assign link_hold = link_rst || link_core_rst;
  assign fifo_read = !link_hold && !fifo_empty && (!out_valid_reg || m_credit_tready);

  mcq_crc16 #(
      .DATA_W(FIFO_W)
  ) u_crc (
      .data(fifo_data),
      .crc (fifo_crc)
  );

  always @(posedge link_clk) begin
    if (link_hold) begin
      out_valid_reg <= 1'b0;
    end else if (fifo_read) begin
      out_valid_reg <= 1'b1;
    end else if (m_credit_tready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge link_clk) begin
    if (fifo_read) begin
      out_data_reg <= {fifo_crc, fifo_data};
    end
  end

  assign m_credit_tdata  = out_data_reg;
  assign m_credit_tvalid = out_valid_reg;

endmodule
