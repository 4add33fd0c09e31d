// Crosspoint queue and pointer checker

`include "mcq_defs.vh"

module mcq_xpoint_queue_check (
    input wire                                   clk,
    input wire                                   rst,
    input wire                                   class_clear,
    input wire [`MCQ_CLASSES*`MCQ_XP_ADDR_W-1:0] cfg_base,
    input wire [`MCQ_CLASSES*`MCQ_XP_USED_W-1:0] class_size,
    input wire                                   s_row_valid,
    input wire                                   s_row_sel,
    input wire                                   s_row_first,
    input wire                                   s_row_last,
    input wire [               `MCQ_CLASS_W-1:0] s_row_class,
    input wire [               `MCQ_WORDS_W-1:0] s_row_words,
    input wire                                   word_write,
    input wire                                   packet_end,
    input wire [               `MCQ_CLASS_W-1:0] write_class,
    input wire [               `MCQ_UNITS_W-1:0] final_units,
    input wire                                   packet_mark,
    input wire                                   side_error,
    input wire [             `MCQ_XP_ADDR_W-1:0] data_wr_addr,
    input wire [             `MCQ_XP_ADDR_W-1:0] data_rd_addr,
    input wire                                   cmd_valid_reg,
    input wire                                   cmd_op_reg,
    input wire [               `MCQ_CLASS_W-1:0] cmd_class_reg,
    input wire [               `MCQ_WORDS_W-1:0] cmd_words_reg,
    input wire                                   s_cmd_last,
    input wire                                   m_dep_valid,
    input wire [               `MCQ_CLASS_W-1:0] m_dep_class,
    input wire                                   m_push_valid,
    input wire [               `MCQ_CLASS_W-1:0] m_push_class,
    input wire [                 `MCQ_TAG_W-1:0] m_push_tag,
    input wire [               `MCQ_WORDS_W-1:0] m_push_words,
    input wire [               `MCQ_UNITS_W-1:0] m_push_units,
    input wire                                   m_push_mark,
    input wire                                   m_push_errored,
    input wire                                   m_push_complete,
    input wire                                   m_prog_open_valid,
    input wire [                 `MCQ_TAG_W-1:0] m_prog_open_tag,
    input wire [               `MCQ_WORDS_W-1:0] m_prog_open_words,
    input wire [                 `MCQ_TAG_W-1:0] m_prog_done_tag,
    input wire [               `MCQ_WORDS_W-1:0] m_prog_done_words,
    input wire                                   m_evt_credit_viol,
    input wire                                   open_valid_reg,
    input wire [               `MCQ_CLASS_W-1:0] open_class_reg,
    input wire [                 `MCQ_TAG_W-1:0] open_tag_reg,
    input wire [               `MCQ_WORDS_W-1:0] open_words_reg,
    input wire                                   open_pushed_reg,
    input wire [                 `MCQ_TAG_W-1:0] tag_reg,
    input wire [                 `MCQ_TAG_W-1:0] done_tag_reg,
    input wire [               `MCQ_WORDS_W-1:0] done_words_reg,
    input wire [`MCQ_CLASSES*`MCQ_XP_ADDR_W-1:0] class_wr_addr,
    input wire [`MCQ_CLASSES*`MCQ_XP_ADDR_W-1:0] class_rd_addr,
    input wire [`MCQ_CLASSES*`MCQ_XP_ADDR_W-1:0] class_desc_wr_addr,
    input wire [`MCQ_CLASSES*`MCQ_XP_ADDR_W-1:0] class_push_addr,
    input wire [`MCQ_CLASSES*`MCQ_XP_USED_W-1:0] class_unpushed_count,
    input wire [`MCQ_CLASSES*`MCQ_WIN_CREDIT_W-1:0] class_credit,
    input wire [`MCQ_CLASSES*`MCQ_WIN_CREDIT_W-1:0] class_pushed_count,
    input wire                                   stage_valid,
    input wire                                   stage_complete,
    input wire [               `MCQ_CLASS_W-1:0] stage_class,
    input wire [                 `MCQ_TAG_W-1:0] stage_tag,
    input wire                                   push_valid_reg,
    input wire                                   stopped,
    input wire                                   slice_mode
);

  // Check only builds of up to 8 ports
  // At 32 ports the 1,024 instances more than doubled the run time of every
  // top-level test, so the full-size build leaves this checker out.
  if (`MCQ_NUM_PORTS <= 8) begin : g_small

    localparam CLASSES = `MCQ_CLASSES;
    localparam CLASS_W = `MCQ_CLASS_W;
    localparam ADDR_W = `MCQ_XP_ADDR_W;
    localparam USED_W = `MCQ_XP_USED_W;
    localparam WORDS_W = `MCQ_WORDS_W;
    localparam UNITS_W = `MCQ_UNITS_W;
    localparam TAG_W = `MCQ_TAG_W;
    localparam CREDIT_W = `MCQ_WIN_CREDIT_W;
    localparam UNIT_SHIFT = UNITS_W - WORDS_W;
    localparam DESC_ENTRY_W = `MCQ_DESC_W + TAG_W;

    typedef struct packed {
      logic [TAG_W-1:0]        tag;
      logic                    mark;
      logic                    error;
      logic [UNITS_W-1:0]      units;
    } packet_t;

    // Arm the checks after the first reset
    wire armed;

    mcq_check_arm u_arm (
        .clk  (clk),
        .rst  (rst),
        .armed(armed)
    );

    // Check port mode only, up to the next reset
    // The ledgers below follow port packets. A crosspoint of a gang set is
    // covered by the crosspoint and ledger checkers, and these ledgers can
    // only start again from a reset once it has been one.
    logic slice_seen_reg;
    wire  port_armed = armed && !slice_mode && !slice_seen_reg;

    always_ff @(posedge clk) begin
      if (rst) begin
        slice_seen_reg <= 1'b0;
      end else if (slice_mode) begin
        slice_seen_reg <= 1'b1;
      end
    end

    function automatic logic [WORDS_W-1:0] words_of(input logic [UNITS_W-1:0] units);
      return units[UNITS_W-1:UNIT_SHIFT] + WORDS_W'(|units[UNIT_SHIFT-1:0]);
    endfunction

    // Step an address forward inside a circular region
    function automatic logic [ADDR_W-1:0] step(input logic [ADDR_W-1:0] address,
                                               input int count, input logic [ADDR_W-1:0] base,
                                               input logic [USED_W-1:0] size);
      int sum;
      sum = int'(address) + count;
      if (sum >= int'(base) + int'(size)) begin
        sum = sum - int'(size);
      end
      return ADDR_W'(sum);
    endfunction

    // Row bus as the crosspoint should take it
    logic               row_open_reg;
    logic [CLASS_W-1:0] row_class_reg;
    logic [WORDS_W-1:0] row_count_reg;
    logic [  TAG_W-1:0] tag_count_reg;
    logic [WORDS_W-1:0] done_words_expect_reg;
    logic               viol_expect_reg;
    logic [USED_W-1:0]  free_expect;
    logic               first_here;
    logic               fits;
    logic               take_word;
    logic [  TAG_W-1:0] open_tag;
    logic [  TAG_W-1:0] done_tag;

    // Per-class ledgers
    packet_t            packets_q       [CLASSES][$];
    int                 occupancy_reg   [CLASSES];
    int                 pushed_reg      [CLASSES];
    int                 reads_reg       [CLASSES];
    logic [ ADDR_W-1:0] head_addr_reg   [CLASSES];
    logic [ ADDR_W-1:0] write_addr_reg  [CLASSES];
    logic               stopped_seen_reg;

    // Scheduler view of the open packet
    logic               track_open_reg;
    logic [  TAG_W-1:0] track_tag_reg;
    logic [CLASS_W-1:0] track_class_reg;
    logic [WORDS_W-1:0] track_written_reg;
    logic               open_hit;
    logic               done_hit;
    logic               close_now;
    logic               push_incomplete;
    logic               push_open_hit;
    logic               push_done_hit;

    // Progress export expected two cycles late
    logic [        1:0] export_open_valid_reg;
    logic [  TAG_W-1:0] export_open_tag_reg   [2];
    logic [WORDS_W-1:0] export_open_words_reg [2];
    logic [  TAG_W-1:0] export_done_tag_reg   [2];
    logic [WORDS_W-1:0] export_done_words_reg [2];

    logic [TAG_W-1:0] track_distance;

    assign open_tag = tag_count_reg - 1'b1;
    assign track_distance = tag_count_reg - track_tag_reg;
    assign done_tag = tag_count_reg - 1'b1 - TAG_W'(row_open_reg);

    always_comb begin
      free_expect = class_size[s_row_class*USED_W+:USED_W] - USED_W'(occupancy_reg[s_row_class]);
      first_here = s_row_valid && s_row_sel && s_row_first;
      fits = USED_W'(s_row_words) <= free_expect;
      take_word = (first_here && fits) || (s_row_valid && s_row_sel && !s_row_first && row_open_reg);
      open_hit = m_prog_open_valid && m_prog_open_tag == track_tag_reg;
      done_hit = !open_hit && m_prog_done_tag == track_tag_reg;
      close_now = track_open_reg && done_hit;
      push_incomplete = m_push_valid && !m_push_complete;
      push_open_hit = m_prog_open_valid && m_prog_open_tag == m_push_tag;
      push_done_hit = !push_open_hit && m_prog_done_tag == m_push_tag;
    end

    // Keep the last flag of the command the crosspoint applies now
    logic command_last_reg;

    always_ff @(posedge clk) begin
      command_last_reg <= s_cmd_last;
    end

    wire command_ends = cmd_valid_reg && (cmd_op_reg == `MCQ_OP_DISCARD || command_last_reg);
    wire [WORDS_W-1:0] command_free = cmd_op_reg == `MCQ_OP_DISCARD ? cmd_words_reg : WORDS_W'(1);

    // Follow the row, the commands and the pushes
    always_ff @(posedge clk) begin
      if (rst) begin
        row_open_reg              <= 1'b0;
        tag_count_reg         <= '0;
        done_words_expect_reg <= '0;
        viol_expect_reg       <= 1'b0;
        track_open_reg        <= 1'b0;
        export_open_valid_reg <= '0;
        for (int stage = 0; stage < 2; stage++) begin
          export_done_tag_reg[stage]   <= '1;
          export_done_words_reg[stage] <= '0;
        end
      end else begin
        if (first_here && fits) begin
          tag_count_reg <= tag_count_reg + 1'b1;
          row_class_reg    <= s_row_class;
        end
        if (take_word) begin
          row_open_reg   <= !s_row_last;
          row_count_reg <= s_row_first ? WORDS_W'(1) : row_count_reg + 1'b1;
          if (s_row_last) begin
            done_words_expect_reg <= s_row_first ? WORDS_W'(1) : row_count_reg + 1'b1;
          end
        end
        viol_expect_reg          <= first_here && !fits;
        export_open_valid_reg    <= {export_open_valid_reg[0], row_open_reg};
        export_open_tag_reg[1]   <= export_open_tag_reg[0];
        export_open_tag_reg[0]   <= open_tag;
        export_open_words_reg[1] <= export_open_words_reg[0];
        export_open_words_reg[0] <= row_count_reg;
        export_done_tag_reg[1]   <= export_done_tag_reg[0];
        export_done_tag_reg[0]   <= done_tag;
        export_done_words_reg[1] <= export_done_words_reg[0];
        export_done_words_reg[0] <= done_words_expect_reg;
        if (class_clear) begin
          track_open_reg <= 1'b0;
        end else if (push_incomplete) begin
          track_open_reg    <= !push_done_hit;
          track_tag_reg     <= m_push_tag;
          track_class_reg   <= m_push_class;
          track_written_reg <= push_open_hit ? m_prog_open_words : '0;
        end else if (close_now) begin
          track_open_reg <= 1'b0;
        end else if (track_open_reg && open_hit) begin
          track_written_reg <= m_prog_open_words;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst || class_clear) begin
        stopped_seen_reg <= 1'b0;
        for (int index = 0; index < CLASSES; index++) begin
          packets_q[index].delete();
          occupancy_reg[index] <= 0;
          pushed_reg[index]    <= 0;
          reads_reg[index]     <= 0;
        end
      end else begin
        if (stopped) begin
          stopped_seen_reg <= 1'b1;
        end
        for (int index = 0; index < CLASSES; index++) begin
          automatic logic [ADDR_W-1:0] base = cfg_base[index*ADDR_W+:ADDR_W];
          automatic logic [USED_W-1:0] size = class_size[index*USED_W+:USED_W];
          automatic logic write_here = word_write && write_class == CLASS_W'(index);
          automatic logic command_here = cmd_valid_reg && cmd_class_reg == CLASS_W'(index);
          automatic logic open_here = row_open_reg && row_class_reg == CLASS_W'(index);
          automatic int freed = command_here ? int'(command_free) : 0;

          occupancy_reg[index] <= occupancy_reg[index] + int'(write_here) - freed;
          if (write_here && occupancy_reg[index] == 0 && !open_here) begin
            head_addr_reg[index]  <= data_wr_addr;
            write_addr_reg[index] <= step(data_wr_addr, 1, base, size);
          end else begin
            head_addr_reg[index] <= step(head_addr_reg[index], freed, base, size);
            if (write_here) begin
              write_addr_reg[index] <= step(write_addr_reg[index], 1, base, size);
            end
          end
          if (command_here && command_ends) begin
            reads_reg[index] <= 0;
          end else if (command_here) begin
            reads_reg[index] <= reads_reg[index] + 1;
          end
          pushed_reg[index] <= pushed_reg[index] +
              int'(m_push_valid && m_push_class == CLASS_W'(index)) -
              int'(command_here && command_ends);
        end

        // Drop the head on its departure, before the packet that ends now is
        // queued behind it
        if (cmd_valid_reg && command_ends && packets_q[cmd_class_reg].size() != 0) begin
          void'(packets_q[cmd_class_reg].pop_front());
        end
        if (packet_end) begin
          packets_q[write_class].push_back('{
              tag: s_row_first ? tag_count_reg : open_tag,
              mark: packet_mark,
              error: side_error,
              units: final_units
          });
        end
      end
    end

    // Hold the bases the pointers were last set to
    // A repartition moves the bases in or just before the apply, and the
    // pointers follow one cycle after it, so the pointer lemmas rest until then.
    logic [CLASSES*ADDR_W-1:0] set_base_reg;
    wire                       rebasing = class_clear || cfg_base != set_base_reg;

    always_ff @(posedge clk) begin
      if (rst || class_clear) begin
        set_base_reg <= cfg_base;
      end
    end

    // Written words and the ring as the proof harness keeps them
    genvar class_index;

      for (class_index = 0; class_index < CLASSES; class_index++) begin : g_class
        localparam CLASS = class_index;

        wire [ ADDR_W-1:0] base = cfg_base[CLASS*ADDR_W+:ADDR_W];
        wire [ USED_W-1:0] size = class_size[CLASS*USED_W+:USED_W];
        wire [ USED_W-1:0] unpushed = class_unpushed_count[CLASS*USED_W+:USED_W];
        wire [CREDIT_W-1:0] credit = class_credit[CLASS*CREDIT_W+:CREDIT_W];
        wire [CREDIT_W-1:0] age_count = class_pushed_count[CLASS*CREDIT_W+:CREDIT_W];
        wire [ ADDR_W-1:0] wr_ptr = class_wr_addr[CLASS*ADDR_W+:ADDR_W];
        wire [ ADDR_W-1:0] rd_ptr = class_rd_addr[CLASS*ADDR_W+:ADDR_W];
        wire [ ADDR_W-1:0] desc_wr_ptr = class_desc_wr_addr[CLASS*ADDR_W+:ADDR_W];
        wire [ ADDR_W-1:0] push_ptr = class_push_addr[CLASS*ADDR_W+:ADDR_W];
        wire               write_here = word_write && write_class == CLASS_W'(CLASS);
        wire               read_here = cmd_valid_reg && cmd_op_reg == `MCQ_OP_READ &&
            cmd_class_reg == CLASS_W'(CLASS);
        wire               command_here = cmd_valid_reg && cmd_class_reg == CLASS_W'(CLASS);
        wire               push_here = m_push_valid && m_push_class == CLASS_W'(CLASS);
        wire               stage_here = stage_valid && stage_class == CLASS_W'(CLASS);
        wire               push_reg_here = push_valid_reg && m_push_class == CLASS_W'(CLASS);
        wire               open_here = row_open_reg && row_class_reg == CLASS_W'(CLASS);

        int                complete;
        int                held;
        int                granted;
        int                offset;
        logic              in_region;

        // Only some fields of these records are checked
        /* verilator lint_off UNUSEDSIGNAL */
        packet_t           head;
        packet_t           next_push;
        packet_t           youngest_push;
        /* verilator lint_on UNUSEDSIGNAL */

        always_comb begin
          complete = packets_q[CLASS].size();
          granted = pushed_reg[CLASS] + int'(push_reg_here) + int'(stage_here);
          head = complete != 0 ? packets_q[CLASS][0] : '0;
          next_push = pushed_reg[CLASS] < complete ? packets_q[CLASS][pushed_reg[CLASS]] : '0;
          youngest_push = pushed_reg[CLASS] != 0 && pushed_reg[CLASS] <= complete ?
              packets_q[CLASS][pushed_reg[CLASS]-1] : '0;
          held = open_here ? int'(row_count_reg) - (complete == 0 ? reads_reg[CLASS] : 0) : 0;
          foreach (packets_q[CLASS][place]) begin
            held += int'(words_of(packets_q[CLASS][place].units)) -
                (place == 0 ? reads_reg[CLASS] : 0);
          end
          offset = int'(data_wr_addr) - int'(base);
          in_region = offset >= 0 && offset < int'(size);
        end

        // Reads take the oldest word written and not freed
        a_read_order :
        assert property (@(posedge clk) disable iff (rst || !port_armed)
            read_here |-> occupancy_reg[CLASS] != 0 && data_rd_addr == head_addr_reg[CLASS]);

        // Words are written in order inside the region
        a_write_region :
        assert property (@(posedge clk) disable iff (rst || !port_armed) write_here |-> in_region);

        a_write_order :
        assert property (@(posedge clk) disable iff (rst || !port_armed)
            write_here && (occupancy_reg[CLASS] != 0 || open_here) |->
            data_wr_addr == write_addr_reg[CLASS]);

        // Pushes follow the write order of the class
        a_push_tag :
        assert property (@(posedge clk) disable iff (rst || !port_armed)
            push_here && pushed_reg[CLASS] < complete |-> m_push_tag == next_push.tag);

        a_push_open :
        assert property (@(posedge clk) disable iff (rst || !port_armed)
            push_here && pushed_reg[CLASS] >= complete |->
            !m_push_complete && open_here && pushed_reg[CLASS] == complete &&
            m_push_tag == open_tag);

        a_push_fields :
        assert property (@(posedge clk) disable iff (rst || !port_armed)
            push_here && m_push_complete |-> m_push_units == next_push.units &&
            m_push_words == words_of(next_push.units) &&
            m_push_mark == (next_push.mark || next_push.error) &&
            m_push_errored == (next_push.error && !next_push.mark));

        // A close names the complete tracked packet
        a_close_words :
        assert property (@(posedge clk) disable iff (rst || !port_armed)
            close_now && track_class_reg == CLASS_W'(CLASS) |->
            pushed_reg[CLASS] != 0 && pushed_reg[CLASS] <= complete &&
            m_prog_done_words == words_of(youngest_push.units));

        // Ledger lemmas
        l_held :
        assert property (@(posedge clk) disable iff (rst || !port_armed) held == occupancy_reg[CLASS]);

        l_read_head :
        assert property (@(posedge clk) disable iff (rst || !port_armed)
            complete != 0 |-> reads_reg[CLASS] < int'(words_of(head.units)));

        l_pointers :
        assert property (@(posedge clk) disable iff (rst || !port_armed)
            occupancy_reg[CLASS] != 0 || open_here |->
            rd_ptr == head_addr_reg[CLASS] && wr_ptr == write_addr_reg[CLASS]);

        l_idle_pointers :
        assert property (@(posedge clk) disable iff (rst || !port_armed)
            occupancy_reg[CLASS] == 0 && !open_here |-> wr_ptr == rd_ptr);

        l_desc_count :
        assert property (@(posedge clk) disable iff (rst || !port_armed || rebasing)
            step(push_ptr, int'(unpushed), base, size) == desc_wr_ptr);

        // Push accounting, off in a crosspoint stopped by a descriptor error
        l_granted :
        assert property (@(posedge clk) disable iff (rst || !port_armed || stopped_seen_reg || stopped)
            open_here && open_pushed_reg ? unpushed == '0 && granted == complete + 1 :
            granted <= complete && int'(unpushed) == complete - granted);

        l_credit :
        assert property (@(posedge clk) disable iff (rst || !port_armed || stopped_seen_reg || stopped)
            int'(credit) == `MCQ_WIN_DEPTH - granted);

        l_age_count :
        assert property (@(posedge clk) disable iff (rst || !port_armed)
            int'(age_count) == pushed_reg[CLASS]);

        l_track :
        assert property (@(posedge clk) disable iff (rst || !port_armed)
            track_open_reg && track_class_reg == CLASS_W'(CLASS) |->
            pushed_reg[CLASS] > complete ?
            open_here && pushed_reg[CLASS] == complete + 1 && track_tag_reg == open_tag &&
            track_written_reg <= row_count_reg :
            pushed_reg[CLASS] != 0 && track_tag_reg == youngest_push.tag &&
            track_written_reg < words_of(youngest_push.units) &&
            track_distance != '0 && track_distance <= TAG_W'(3) &&
            !push_reg_here && (!stage_here || close_now) &&
            complete - pushed_reg[CLASS] <= int'(track_distance) - 1 - int'(row_open_reg));

        l_pushed_complete :
        assert property (@(posedge clk) disable iff (rst || !port_armed)
            !(track_open_reg && track_class_reg == CLASS_W'(CLASS)) |->
            pushed_reg[CLASS] <= complete);

        l_push_open_alone :
        assert property (@(posedge clk) disable iff (rst || !port_armed)
            push_reg_here && !m_push_complete |-> !stage_here);

        l_stage :
        assert property (@(posedge clk) disable iff (rst || !port_armed)
            stage_here && !stage_complete |-> granted - 1 == complete ?
            open_here && stage_tag == open_tag :
            stage_tag == done_tag && !row_open_reg && granted == complete);

        // Commands as the crosspoint applies them
        l_discard :
        assert property (@(posedge clk) disable iff (rst || !port_armed)
            command_here && cmd_op_reg == `MCQ_OP_DISCARD |->
            complete != 0 && reads_reg[CLASS] == 0 && cmd_words_reg == words_of(head.units));

        l_read_behind :
        assert property (@(posedge clk) disable iff (rst || !port_armed)
            read_here && complete == 0 |-> open_here && reads_reg[CLASS] < int'(row_count_reg));

        l_read_complete :
        assert property (@(posedge clk) disable iff (rst || !port_armed)
            read_here && complete != 0 |->
            reads_reg[CLASS] + int'(!command_last_reg) < int'(words_of(head.units)));

        l_command_tracked :
        assert property (@(posedge clk) disable iff (rst || !port_armed)
            command_here && track_open_reg && track_class_reg == CLASS_W'(CLASS) &&
            pushed_reg[CLASS] == 1 |-> !command_ends && reads_reg[CLASS] < int'(track_written_reg));

        l_read_last :
        assert property (@(posedge clk) disable iff (rst || !port_armed)
            read_here && command_ends |->
            complete != 0 && reads_reg[CLASS] + 1 == int'(words_of(head.units)));

  `ifndef MCQ_RAM_MACROS
        // Every unpushed descriptor waits in the descriptor RAM
        for (genvar slot = 0; slot < `MCQ_WIN_DEPTH; slot++) begin : g_desc
          wire [DESC_ENTRY_W-1:0] stored = u_desc_ram.mem[step(push_ptr, slot, base, size)];
          logic [DESC_ENTRY_W-1:0] expected;
          packet_t entry;
          logic stored_corrected;
          logic stored_uncorrectable;

          // The padding bits of the code are not stored
          /* verilator lint_off UNUSEDSIGNAL */
          logic [`MCQ_LANE_CODE_W-1:0] code;
          logic [`MCQ_LANE_W-1:0] stored_data;
          /* verilator lint_on UNUSEDSIGNAL */

          always_comb begin
            entry = granted + slot < complete ? packets_q[CLASS][granted+slot] : '0;
          end

          mcq_secded_enc u_enc (
              .data({{(`MCQ_LANE_W - `MCQ_DESC_DATA_W - TAG_W) {1'b0}}, entry.tag, entry.mark,
                     entry.error, entry.units}),
              .code(code)
          );

          assign expected = {
            code[`MCQ_DESC_DATA_W+:TAG_W], code[`MCQ_LANE_W+:`MCQ_CHECK_W],
            code[`MCQ_DESC_DATA_W-1:0]
          };

          // Skip an entry with a check error, because error injection and the
          // testbench flip stored bits on purpose
          mcq_secded_dec u_dec (
              .code({stored[`MCQ_DESC_DATA_W+:`MCQ_CHECK_W],
                     {(`MCQ_LANE_W - `MCQ_DESC_DATA_W - TAG_W) {1'b0}},
                     stored[`MCQ_DESC_W+:TAG_W], stored[`MCQ_DESC_DATA_W-1:0]}),
              .data(stored_data),
              .corrected(stored_corrected),
              .uncorrectable(stored_uncorrectable)
          );

          l_desc_entry :
          assert property (@(posedge clk) disable iff (rst || !port_armed || stopped_seen_reg || stopped)
              slot < int'(unpushed) && !(open_here && open_pushed_reg) &&
              !stored_corrected && !stored_uncorrectable |-> stored == expected);
        end
  `endif
      end

    // Writes, refusals and departures
    a_write_taken :
    assert property (@(posedge clk) disable iff (rst || !port_armed) word_write == take_word);

    a_violation :
    assert property (@(posedge clk) disable iff (rst || !port_armed) m_evt_credit_viol == viol_expect_reg);

    a_departure :
    assert property (@(posedge clk) disable iff (rst || !port_armed)
        m_dep_valid == command_ends && (!m_dep_valid || m_dep_class == cmd_class_reg));

    // The progress export shows the open and the last complete packet
    a_export_open :
    assert property (@(posedge clk) disable iff (rst || !port_armed)
        m_prog_open_valid == export_open_valid_reg[1] &&
        (!m_prog_open_valid || m_prog_open_tag == export_open_tag_reg[1] &&
         m_prog_open_words == export_open_words_reg[1]));

    a_export_done :
    assert property (@(posedge clk) disable iff (rst || !port_armed)
        m_prog_done_tag == export_done_tag_reg[1] &&
        m_prog_done_words == export_done_words_reg[1]);

    // An open push in flight comes after the close of the tracked packet
    l_push_untracked :
    assert property (@(posedge clk) disable iff (rst || !port_armed)
        push_valid_reg && !m_push_complete |-> !track_open_reg);

    l_open_pushes :
    assert property (@(posedge clk) disable iff (rst || !port_armed)
        !(stage_valid && !stage_complete && push_valid_reg && !m_push_complete));

    l_stage_untracked :
    assert property (@(posedge clk) disable iff (rst || !port_armed)
        stage_valid && !stage_complete && track_open_reg |-> close_now);

    // Open packet record
    l_tag :
    assert property (@(posedge clk) disable iff (rst || !port_armed)
        tag_reg == tag_count_reg && done_tag_reg == done_tag &&
        done_words_reg == done_words_expect_reg);

    l_open_record :
    assert property (@(posedge clk) disable iff (rst || !port_armed)
        open_valid_reg == row_open_reg && (!row_open_reg || open_class_reg == row_class_reg &&
        open_words_reg == row_count_reg && open_tag_reg == open_tag));

    l_open_pushed :
    assert property (@(posedge clk) disable iff (rst || !port_armed) open_pushed_reg |-> row_open_reg);

  end

endmodule

bind mcq_xpoint mcq_xpoint_queue_check u_queue_check (
    .clk                 (clk),
    .rst                 (rst),
    .class_clear         (class_clear),
    .cfg_base            (cfg_base),
    .class_size          (class_size),
    .s_row_valid         (s_row_valid),
    .s_row_sel           (s_row_sel),
    .s_row_first         (s_row_first),
    .s_row_last          (s_row_last),
    .s_row_class         (s_row_class),
    .s_row_words         (s_row_words),
    .word_write          (word_write),
    .packet_end          (packet_end),
    .write_class         (write_class),
    .final_units         (final_units),
    .packet_mark         (packet_mark),
    .side_error          (side_error),
    .data_wr_addr        (data_wr_addr),
    .data_rd_addr        (data_rd_addr),
    .cmd_valid_reg       (cmd_valid_reg),
    .cmd_op_reg          (cmd_op_reg),
    .cmd_class_reg       (cmd_class_reg),
    .cmd_words_reg       (cmd_words_reg),
    .s_cmd_last          (s_cmd_last),
    .m_dep_valid         (m_dep_valid),
    .m_dep_class         (m_dep_class),
    .m_push_valid        (m_push_valid),
    .m_push_class        (m_push_class),
    .m_push_tag          (m_push_tag),
    .m_push_words        (m_push_words),
    .m_push_units        (m_push_units),
    .m_push_mark         (m_push_mark),
    .m_push_errored      (m_push_errored),
    .m_push_complete     (m_push_complete),
    .m_prog_open_valid   (m_prog_open_valid),
    .m_prog_open_tag     (m_prog_open_tag),
    .m_prog_open_words   (m_prog_open_words),
    .m_prog_done_tag     (m_prog_done_tag),
    .m_prog_done_words   (m_prog_done_words),
    .m_evt_credit_viol   (m_evt_credit_viol),
    .open_valid_reg      (open_valid_reg),
    .open_class_reg      (open_class_reg),
    .open_tag_reg        (open_tag_reg),
    .open_words_reg      (open_words_reg),
    .open_pushed_reg     (open_pushed_reg),
    .tag_reg             (tag_reg),
    .done_tag_reg        (done_tag_reg),
    .done_words_reg      (done_words_reg),
    .class_wr_addr       (class_wr_addr),
    .class_rd_addr       (class_rd_addr),
    .class_desc_wr_addr  (class_desc_wr_addr),
    .class_push_addr     (class_push_addr),
    .class_unpushed_count({
      g_class[3].u_class.unpushed_reg,
      g_class[2].u_class.unpushed_reg,
      g_class[1].u_class.unpushed_reg,
      g_class[0].u_class.unpushed_reg
    }),
    .class_credit        (class_credit),
    .class_pushed_count  ({
      g_class[3].u_age.count_reg,
      g_class[2].u_age.count_reg,
      g_class[1].u_age.count_reg,
      g_class[0].u_age.count_reg
    }),
    .stage_valid         (u_push.stage_valid_reg),
    .stage_complete      (u_push.stage_complete_reg),
    .stage_class         (u_push.stage_class_reg),
    .stage_tag           (u_push.stage_tag_reg),
    .push_valid_reg      (u_push.push_valid_reg),
    .stopped             (stopped),
    .slice_mode          (slice_mode)
);
