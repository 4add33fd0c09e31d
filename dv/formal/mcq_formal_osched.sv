// Output scheduler proof harness

`include "mcq_defs.vh"

module mcq_formal_osched (
    input wire                                   clk,
    input wire [             `MCQ_NUM_PORTS-1:0] in_start,
    input wire [             `MCQ_NUM_PORTS-1:0] in_class,
    input wire [`MCQ_NUM_PORTS*`MCQ_UNITS_W-1:0] in_units,
    input wire [             `MCQ_NUM_PORTS-1:0] in_mark,
    input wire [             `MCQ_NUM_PORTS-1:0] in_write,
    input wire [             `MCQ_NUM_PORTS-1:0] in_cut,
    input wire [             `MCQ_NUM_PORTS-1:0] in_pick,
    input wire [             `MCQ_NUM_PORTS-1:0] in_pick_class,
    input wire [  `MCQ_NUM_PORTS*`MCQ_TAG_W-1:0] in_push_tag,
    input wire [`MCQ_NUM_PORTS*`MCQ_UNITS_W-1:0] in_push_units,
    input wire [             `MCQ_NUM_PORTS-1:0] in_push_mark,
    input wire [             `MCQ_NUM_PORTS-1:0] in_push_errored,
    input wire                                   in_ct_enable,
    input wire [        `MCQ_COL_MODE_THR_W-1:0] in_ct_threshold,
    input wire [`MCQ_CLASSES*`MCQ_QUANTUM_W-1:0] in_quanta,
    input wire                                   in_out_enable,
    input wire [             `MCQ_NUM_PORTS-1:0] in_row_discard,
    input wire [                            1:0] in_credit_return,
    input wire                                   in_track_pick,
    input wire [     $clog2(`MCQ_NUM_PORTS)-1:0] in_track_row,
    input wire                                   in_track_class
);

  localparam N = `MCQ_NUM_PORTS;
  localparam ROW_W = $clog2(N);
  localparam CLASS_W = `MCQ_CLASS_W;
  localparam TAG_W = `MCQ_TAG_W;
  localparam WORDS_W = `MCQ_WORDS_W;
  localparam UNITS_W = `MCQ_UNITS_W;
  localparam CREDIT_W = `MCQ_EG_CREDIT_W;
  localparam COUNT_W = 4;
  localparam CLASSES_USED = 2;
  localparam [COUNT_W-1:0] WINDOW_CREDIT = `MCQ_WIN_DEPTH;
  localparam [WORDS_W-1:0] MAX_WORDS = `MCQ_FORMAL_MAX_WORDS;
  localparam [UNITS_W-1:0] MAX_UNITS = MAX_WORDS * 8;
  localparam [CREDIT_W-1:0] EGRESS_CREDITS = `MCQ_EG_FIFO_DEPTH;

  // Reset for the first two cycles
  reg  [1:0] reset_count_reg = 2'd0;
  wire       rst;

  always @(posedge clk) begin
    if (reset_count_reg != 2'd2) begin
      reset_count_reg <= reset_count_reg + 2'd1;
    end
  end

  assign rst = reset_count_reg != 2'd2;

  // Hold the settings from reset on
  reg                                   ct_enable_reg;
  reg [        `MCQ_COL_MODE_THR_W-1:0] ct_threshold_reg;
  reg [`MCQ_CLASSES*`MCQ_QUANTUM_W-1:0] quanta_reg;
  reg [                      ROW_W-1:0] track_row_reg;
  reg                                   track_class_reg;

  always @(posedge clk) begin
    if (rst) begin
      ct_enable_reg    <= in_ct_enable;
      ct_threshold_reg <= in_ct_threshold;
      quanta_reg       <= in_quanta;
      track_row_reg    <= in_track_row;
      track_class_reg  <= in_track_class;
    end
  end

  // Scheduler inputs driven by the crosspoint models
  wire [        N-1:0] push_valid;
  wire [N*CLASS_W-1:0] push_class;
  wire [  N*TAG_W-1:0] push_tag;
  wire [N*WORDS_W-1:0] push_words;
  wire [N*UNITS_W-1:0] push_units;
  wire [        N-1:0] push_mark;
  wire [        N-1:0] push_errored;
  wire [        N-1:0] push_complete;
  wire [        N-1:0] prog_open_valid;
  wire [  N*TAG_W-1:0] prog_open_tag;
  wire [N*WORDS_W-1:0] prog_open_words;
  wire [  N*TAG_W-1:0] prog_done_tag;
  wire [N*WORDS_W-1:0] prog_done_words;
  wire [        N-1:0] early_view;
  wire [        N-1:0] early_view_class;

  // Scheduler outputs
  wire [        N-1:0] cmd_sel;
  wire                 cmd_op;
  wire [  CLASS_W-1:0] cmd_class;
  wire                 cmd_first;
  wire                 cmd_last;
  wire [  WORDS_W-1:0] cmd_words;
  wire                 meta_valid;
  wire                 meta_drop;
  wire                 meta_filler;
  wire                 out_enable;
  wire [        N-1:0] row_discard;

  // Free an entry of window credit per ending command
  wire [        N-1:0] cmd_end;

  assign cmd_end = cmd_sel & {N{cmd_last || cmd_op == `MCQ_OP_DISCARD}};

  genvar row;
  genvar class_index;

  generate
    for (row = 0; row < N; row = row + 1) begin : g_row
      // Model the row writes of the crosspoint
      // A row writes one packet at a time and tags every packet with the next
      // sequence number (*Crosspoint* in *Memmingen-CICQ architecture*).
      reg                open_valid_reg;
      reg                open_class_reg;
      reg  [  TAG_W-1:0] open_tag_reg;
      reg  [WORDS_W-1:0] open_written_reg;
      reg  [WORDS_W-1:0] open_declared_reg;
      reg  [UNITS_W-1:0] open_units_reg;
      reg                open_mark_reg;
      reg                open_pushed_reg;
      reg  [  TAG_W-1:0] tag_reg;
      reg  [  TAG_W-1:0] done_tag_reg;
      reg  [WORDS_W-1:0] done_words_reg;

      wire [UNITS_W-1:0] start_units;
      wire [WORDS_W-1:0] start_words;
      wire               first_take;
      wire               next_take;
      wire               word_write;
      wire [WORDS_W-1:0] words_total;
      wire [WORDS_W-1:0] declared;
      wire               write_class;
      wire               packet_end;
      wire               packet_pushed;

      assign start_units = in_units[row*UNITS_W+:UNITS_W];
      assign start_words = start_units[UNITS_W-1:3] + {{(WORDS_W - 1) {1'b0}}, |start_units[2:0]};
      assign first_take = !rst && !open_valid_reg && in_start[row];
      assign next_take = !rst && open_valid_reg && in_write[row];
      assign word_write = first_take || next_take;
      assign words_total = open_valid_reg ? open_written_reg + 1'b1 : {{(WORDS_W - 1) {1'b0}}, 1'b1};
      assign declared = open_valid_reg ? open_declared_reg : start_words;
      assign write_class = open_valid_reg ? open_class_reg : in_class[row];
      assign packet_end = word_write && (words_total == declared || in_cut[row]);

      // Pick pushes in arrival order per class, one a cycle, within the window
      // credit of 8. An open packet is pushed only as the oldest unpushed packet
      // of its class (*Crosspoint* in *Memmingen-CICQ architecture*).
      wire [CLASSES_USED*COUNT_W-1:0] unpushed;
      wire [CLASSES_USED*COUNT_W-1:0] window_used;
      wire                            ct_ready;
      wire [        CLASSES_USED-1:0] eligible;
      wire                            pick;
      wire                            pick_class;
      wire                            pick_complete;
      wire                            pick_open;

      assign ct_ready = ct_enable_reg && open_valid_reg && !open_pushed_reg && !open_mark_reg &&
          open_written_reg >= ct_threshold_reg;

      for (
          class_index = 0; class_index < CLASSES_USED; class_index = class_index + 1
      ) begin : g_eligible
        assign eligible[class_index] = window_used[class_index*COUNT_W+:COUNT_W] < WINDOW_CREDIT &&
            (unpushed[class_index*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}} ||
            (ct_ready && open_class_reg == class_index));
      end

      assign pick_class = in_pick_class[row];
      assign pick = !rst && in_pick[row] && eligible[pick_class];
      assign pick_complete = unpushed[pick_class*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}};
      assign pick_open = pick && !pick_complete;
      assign packet_pushed = open_valid_reg && (open_pushed_reg || pick_open);

      always @(posedge clk) begin
        if (rst) begin
          open_valid_reg    <= 1'b0;
          open_class_reg    <= 1'b0;
          open_tag_reg      <= {TAG_W{1'b0}};
          open_written_reg  <= {WORDS_W{1'b0}};
          open_declared_reg <= {WORDS_W{1'b0}};
          open_units_reg    <= {UNITS_W{1'b0}};
          open_mark_reg     <= 1'b0;
          open_pushed_reg   <= 1'b0;
          tag_reg           <= {TAG_W{1'b0}};
          done_tag_reg      <= {TAG_W{1'b1}};
          done_words_reg    <= {WORDS_W{1'b0}};
        end else begin
          if (word_write) begin
            open_valid_reg   <= !packet_end;
            open_written_reg <= words_total;
          end
          if (first_take) begin
            open_class_reg    <= in_class[row];
            open_tag_reg      <= tag_reg;
            open_declared_reg <= start_words;
            open_units_reg    <= start_units;
            open_mark_reg     <= in_mark[row];
            tag_reg           <= tag_reg + 1'b1;
          end
          if (first_take || packet_end) begin
            open_pushed_reg <= 1'b0;
          end else if (pick_open) begin
            open_pushed_reg <= 1'b1;
          end
          if (packet_end) begin
            done_tag_reg   <= open_valid_reg ? open_tag_reg : tag_reg;
            done_words_reg <= words_total;
          end
        end
      end

      for (
          class_index = 0; class_index < CLASSES_USED; class_index = class_index + 1
      ) begin : g_count
        reg  [COUNT_W-1:0] unpushed_reg;
        reg  [COUNT_W-1:0] window_used_reg;
        wire               stored;
        wire               taken;
        wire               picked;

        assign stored = packet_end && !packet_pushed && write_class == class_index;
        assign taken  = pick && pick_complete && pick_class == class_index;
        assign picked = pick && pick_class == class_index;

        always @(posedge clk) begin
          if (rst) begin
            unpushed_reg    <= {COUNT_W{1'b0}};
            window_used_reg <= {COUNT_W{1'b0}};
          end else begin
            unpushed_reg <= unpushed_reg +
                {{(COUNT_W - 1) {1'b0}}, stored} - {{(COUNT_W - 1) {1'b0}}, taken};
            window_used_reg <= window_used_reg +
                {{(COUNT_W - 1) {1'b0}}, picked} -
                {{(COUNT_W - 1) {1'b0}}, cmd_end[row] && cmd_class == class_index};
          end
        end

        assign unpushed[class_index*COUNT_W+:COUNT_W] = unpushed_reg;
        assign window_used[class_index*COUNT_W+:COUNT_W] = window_used_reg;
      end

      // Descriptor read stage and push register
      reg                stage_valid_reg;
      reg                stage_class_reg;
      reg                stage_complete_reg;
      reg  [  TAG_W-1:0] stage_tag_reg;
      reg  [WORDS_W-1:0] stage_words_reg;
      reg  [UNITS_W-1:0] stage_units_reg;
      reg                push_valid_reg;
      reg                push_class_reg;
      reg                push_complete_reg;
      reg  [  TAG_W-1:0] push_tag_reg;
      reg  [WORDS_W-1:0] push_words_reg;
      reg  [UNITS_W-1:0] push_units_reg;
      reg                push_mark_reg;
      reg                push_errored_reg;
      wire [UNITS_W-1:0] stored_units;
      wire [WORDS_W-1:0] stored_words;

      assign stored_units = in_push_units[row*UNITS_W+:UNITS_W];
      assign stored_words = stored_units[UNITS_W-1:3] + {{(WORDS_W - 1) {1'b0}}, |stored_units[2:0]};

      always @(posedge clk) begin
        if (rst) begin
          stage_valid_reg <= 1'b0;
          push_valid_reg  <= 1'b0;
        end else begin
          stage_valid_reg <= pick;
          push_valid_reg  <= stage_valid_reg;
        end
        stage_class_reg    <= pick_class;
        stage_complete_reg <= pick_complete;
        stage_tag_reg      <= open_tag_reg;
        stage_words_reg    <= open_declared_reg;
        stage_units_reg    <= open_units_reg;
        if (stage_valid_reg) begin
          push_class_reg    <= stage_class_reg;
          push_complete_reg <= stage_complete_reg;
          if (stage_complete_reg) begin
            push_tag_reg     <= in_push_tag[row*TAG_W+:TAG_W];
            push_words_reg   <= stored_words;
            push_units_reg   <= stored_units;
            push_mark_reg    <= in_push_mark[row] || in_push_errored[row];
            push_errored_reg <= in_push_errored[row] && !in_push_mark[row];
          end else begin
            push_tag_reg     <= stage_tag_reg;
            push_words_reg   <= stage_words_reg;
            push_units_reg   <= stage_units_reg;
            push_mark_reg    <= 1'b0;
            push_errored_reg <= 1'b0;
          end
        end
      end

      // Export progress two cycles late to line up with the push, with the done
      // tag at all ones after reset (*Output scheduler* in *Memmingen-CICQ
      // architecture*)
      reg [          1:0] export_open_valid_reg;
      reg [  2*TAG_W-1:0] export_open_tag_reg;
      reg [2*WORDS_W-1:0] export_open_words_reg;
      reg [  2*TAG_W-1:0] export_done_tag_reg;
      reg [2*WORDS_W-1:0] export_done_words_reg;
      reg [          2:0] early_reg;
      reg [          2:0] early_class_reg;
      reg [  3*TAG_W-1:0] early_tag_reg;

      always @(posedge clk) begin
        if (rst) begin
          export_open_valid_reg <= 2'b00;
          export_open_tag_reg   <= {(2 * TAG_W) {1'b0}};
          export_open_words_reg <= {(2 * WORDS_W) {1'b0}};
          export_done_tag_reg   <= {(2 * TAG_W) {1'b1}};
          export_done_words_reg <= {(2 * WORDS_W) {1'b0}};
          early_reg             <= 3'b000;
          early_class_reg       <= 3'b000;
          early_tag_reg         <= {(3 * TAG_W) {1'b0}};
        end else begin
          export_open_valid_reg <= {export_open_valid_reg[0], open_valid_reg};
          export_open_tag_reg   <= {export_open_tag_reg[TAG_W-1:0], open_tag_reg};
          export_open_words_reg <= {export_open_words_reg[WORDS_W-1:0], open_written_reg};
          export_done_tag_reg   <= {export_done_tag_reg[TAG_W-1:0], done_tag_reg};
          export_done_words_reg <= {export_done_words_reg[WORDS_W-1:0], done_words_reg};
          early_reg             <= {early_reg[1:0], packet_pushed};
          early_class_reg       <= {early_class_reg[1:0], open_class_reg};
          early_tag_reg         <= {early_tag_reg[2*TAG_W-1:0], open_tag_reg};
        end
      end

      assign push_valid[row] = push_valid_reg;
      assign push_class[row*CLASS_W+:CLASS_W] = {1'b0, push_class_reg};
      assign push_tag[row*TAG_W+:TAG_W] = push_tag_reg;
      assign push_words[row*WORDS_W+:WORDS_W] = push_words_reg;
      assign push_units[row*UNITS_W+:UNITS_W] = push_units_reg;
      assign push_mark[row] = push_mark_reg;
      assign push_errored[row] = push_errored_reg;
      assign push_complete[row] = push_complete_reg;
      assign prog_open_valid[row] = export_open_valid_reg[1];
      assign prog_open_tag[row*TAG_W+:TAG_W] = export_open_tag_reg[2*TAG_W-1:TAG_W];
      assign prog_open_words[row*WORDS_W+:WORDS_W] = export_open_words_reg[2*WORDS_W-1:WORDS_W];
      assign prog_done_tag[row*TAG_W+:TAG_W] = export_done_tag_reg[2*TAG_W-1:TAG_W];
      assign prog_done_words[row*WORDS_W+:WORDS_W] = export_done_words_reg[2*WORDS_W-1:WORDS_W];
      assign early_view[row] = early_reg[1];
      assign early_view_class[row] = early_class_reg[1];

      // Keep packets of 1 to MCQ_FORMAL_MAX_WORDS words in classes 0 and 1
      // For progress the words arrive on consecutive cycles, as the ingress
      // sends them at equal clocks (*Ingress* in *Memmingen-CICQ interface*).
      always @(*) begin
        if (!rst && !open_valid_reg && in_start[row]) begin
          assume (start_units != {UNITS_W{1'b0}});
          assume (start_units <= MAX_UNITS);
`ifdef MCQ_FORMAL_PROGRESS_ONE
          assume (in_class[row]);
`endif
        end
        if (!rst && stage_valid_reg && stage_complete_reg) begin
          assume (stored_units != {UNITS_W{1'b0}});
          assume (stored_units <= MAX_UNITS);
        end
`ifdef MCQ_FORMAL_PROGRESS
        if (!rst && open_valid_reg) begin
          assume (in_write[row]);
        end
`endif
      end
    end
  endgenerate

  // Scheduler under proof
  wire [1:0] credit_return;

  // Keep the output enabled and rows undrained for progress, the conditions of
  // *Progress bound* in *Memmingen-CICQ architecture*
`ifdef MCQ_FORMAL_PROGRESS
  assign out_enable  = 1'b1;
  assign row_discard = {N{1'b0}};
`else
  assign out_enable  = in_out_enable;
  assign row_discard = in_row_discard;
`endif
  assign credit_return = in_credit_return;

  mcq_osched #(
      .NUM_PORTS(N)
  ) u_osched (
      .clk                 (clk),
      .rst                 (rst),
      .s_push_valid        (push_valid),
      .s_push_class        (push_class),
      .s_push_tag          (push_tag),
      .s_push_words        (push_words),
      .s_push_units        (push_units),
      .s_push_mark         (push_mark),
      .s_push_errored      (push_errored),
      .s_push_complete     (push_complete),
      .s_prog_open_valid   (prog_open_valid),
      .s_prog_open_tag     (prog_open_tag),
      .s_prog_open_words   (prog_open_words),
      .s_prog_done_tag     (prog_done_tag),
      .s_prog_done_words   (prog_done_words),
      // Head-of-line timeouts are left out of these proofs
      .s_tmo_valid         ({(N * `MCQ_CLASSES) {1'b0}}),
      .s_tmo_tag           ({(N * `MCQ_CLASSES * TAG_W) {1'b0}}),
      .s_eg_credit_return  (credit_return),
      .cfg_ct_enable       (ct_enable_reg),
      .cfg_ct_threshold    (ct_threshold_reg),
      .cfg_quanta          (quanta_reg),
      .cfg_out_enable      (out_enable),
      .ctl_row_discard     (row_discard),
      .cfg_row_gang        ({N{1'b0}}),
      .cfg_col_gang        (1'b0),
      .cfg_col_lane        (2'd0),
      .s_gang_credit_return(6'd0),
      .m_cmd_sel           (cmd_sel),
      .m_cmd_free_sel      (),
      .m_cmd_op            (cmd_op),
      .m_cmd_class         (cmd_class),
      .m_cmd_first         (cmd_first),
      .m_cmd_last          (cmd_last),
      .m_cmd_words         (cmd_words),
      .m_cmd_lane_pad      (),
      .m_cmd_row_gang      (),
      .m_meta_valid        (meta_valid),
      .m_meta_first        (),
      .m_meta_last         (),
      .m_meta_drop         (meta_drop),
      .m_meta_filler       (meta_filler),
      .m_meta_row          (),
      .m_meta_class        (),
      .m_evt_discard       (),
      .m_evt_discard_reason(),
      .m_egress_idle       ()
  );

  // Egress credits held by the column
  reg  [CREDIT_W-1:0] outstanding_reg;
  wire                egress_read;

  assign egress_read = meta_valid && !meta_drop;

  always @(posedge clk) begin
    if (rst) begin
      outstanding_reg <= {CREDIT_W{1'b0}};
    end else begin
      outstanding_reg <= outstanding_reg + {{(CREDIT_W - 1) {1'b0}}, egress_read} -
          {{(CREDIT_W - 2) {1'b0}}, credit_return};
    end
  end

  // Return only credits of words sent to the column, which holds one per
  // egress FIFO entry (*Output scheduler* in *Memmingen-CICQ architecture*)
  always @(*) begin
    if (!rst) begin
      assume ({{(CREDIT_W - 2) {1'b0}}, in_credit_return} <= outstanding_reg);
    end else begin
      assume (in_credit_return == 2'd0);
    end
  end

`ifdef MCQ_FORMAL_PROGRESS
  // Return every credit within EGRESS_RETURN cycles of its read
  // This is tready high at equal clocks. A word takes 5 cycles from its
  // command to the tree output and one into the egress FIFO, each pointer
  // crossing takes 2, a first word waits one more for its second, and the
  // count and return registers take 2 (*Column read and egress* in
  // *Memmingen-CICQ architecture*).
  localparam EGRESS_RETURN = `MCQ_FORMAL_EGRESS_RETURN;

  reg     [EGRESS_RETURN-1:0] read_history_reg;
  wire    [EGRESS_RETURN-1:0] read_history;
  reg     [     CREDIT_W-1:0] recent_reads;
  integer                     history_index;

  assign read_history = {read_history_reg[EGRESS_RETURN-2:0], egress_read};

  always @(posedge clk) begin
    if (rst) begin
      read_history_reg <= {EGRESS_RETURN{1'b0}};
    end else begin
      read_history_reg <= read_history;
    end
  end

  always @(*) begin
    recent_reads = {CREDIT_W{1'b0}};
    for (
        history_index = 0; history_index < EGRESS_RETURN - 1; history_index = history_index + 1
    ) begin
      recent_reads = recent_reads + {{(CREDIT_W - 1) {1'b0}}, read_history[history_index]};
    end
  end

  always @(*) begin
    if (!rst) begin
      assume (outstanding_reg + {{(CREDIT_W - 1) {1'b0}}, egress_read} -
              {{(CREDIT_W - 2) {1'b0}}, in_credit_return} <= recent_reads);
    end
  end
`endif

  // Hold settings legal, as commits allow (*Commit and safe points* in
  // *Memmingen-CICQ interface*)
  integer quantum_index;

  always @(*) begin
    if (rst) begin
      assume (in_ct_threshold != {`MCQ_COL_MODE_THR_W{1'b0}});
      assume (in_ct_threshold <= MAX_WORDS);
      for (quantum_index = 1; quantum_index < `MCQ_CLASSES; quantum_index = quantum_index + 1) begin
        assume (in_quanta[quantum_index*`MCQ_QUANTUM_W+:`MCQ_QUANTUM_W] != {`MCQ_QUANTUM_W{1'b0}});
      end
    end
  end

  // Follow commands per row and class
  reg drain_seen_reg;

  always @(posedge clk) begin
    if (rst) begin
      drain_seen_reg <= 1'b0;
    end else if (!out_enable || row_discard != {N{1'b0}}) begin
      drain_seen_reg <= 1'b1;
    end
  end

  wire [N*CLASSES_USED-1:0] start_here;
  wire [N*CLASSES_USED-1:0] push_here;
  wire [N*CLASSES_USED-1:0] head_ready;
  wire [N*CLASSES_USED*COUNT_W-1:0] pending;

  generate
    for (row = 0; row < N; row = row + 1) begin : g_order
      for (
          class_index = 0; class_index < CLASSES_USED; class_index = class_index + 1
      ) begin : g_class
        localparam INDEX = row * CLASSES_USED + class_index;

        reg  [COUNT_W-1:0] pending_reg;
        reg                sequence_reg;
        reg  [WORDS_W-1:0] read_count_reg;
        wire               command_here;
        wire [WORDS_W-1:0] read_count;

        assign command_here = cmd_sel[row] && cmd_class == class_index;
        assign start_here[INDEX] = command_here && cmd_first;
        assign push_here[INDEX] = push_valid[row] && push_class[row*CLASS_W+:CLASS_W] == class_index;
        assign read_count = (cmd_first ? {WORDS_W{1'b0}} : read_count_reg) + 1'b1;

        always @(posedge clk) begin
          if (rst) begin
            pending_reg    <= {COUNT_W{1'b0}};
            sequence_reg   <= 1'b0;
            read_count_reg <= {WORDS_W{1'b0}};
          end else begin
            pending_reg <= pending_reg + {{(COUNT_W - 1) {1'b0}}, push_here[INDEX]} -
                {{(COUNT_W - 1) {1'b0}}, start_here[INDEX]};
            if (command_here) begin
              sequence_reg   <= cmd_op == `MCQ_OP_READ && !cmd_last;
              read_count_reg <= read_count;
            end
          end
        end

        assign pending[INDEX*COUNT_W+:COUNT_W] = pending_reg;

        // The head is complete unless it is the early push still open
        assign head_ready[INDEX] = pending_reg != {COUNT_W{1'b0}} &&
            !(pending_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1} && early_view[row] &&
            early_view_class[row] == class_index);

`ifdef MCQ_FORMAL_ONCE
        always @(*) begin
          if (!rst && start_here[INDEX]) begin
            // Start only a packet that is pushed and not yet started
            a_start_pushed : assert (pending_reg != {COUNT_W{1'b0}});
            // Start no packet while the one before it is still being read
            a_start_after_end : assert (!sequence_reg);
          end
          if (!rst && command_here && !cmd_first) begin
            a_read_continues : assert (sequence_reg && cmd_op == `MCQ_OP_READ);
          end
          if (!rst && command_here && cmd_op == `MCQ_OP_READ && cmd_last) begin
            a_read_length : assert (read_count == cmd_words);
          end
        end
`endif
      end
    end
  endgenerate

`ifdef MCQ_FORMAL_ORDER
  // Follow one pushed packet, picked by the solver
  localparam TRACK_INDEX_W = ROW_W + 1;

  wire [TRACK_INDEX_W-1:0] track_index;
  wire                     track_push;
  wire                     track_start;
  wire                     track_command;
  wire                     track_close;
  wire [      WORDS_W-1:0] track_read_count;

  reg                      chosen_reg;
  reg                      started_reg;
  reg                      reading_reg;
  reg  [      COUNT_W-1:0] ahead_reg;
  reg  [        TAG_W-1:0] track_tag_reg;
  reg  [      WORDS_W-1:0] track_words_reg;
  reg                      track_mark_reg;
  reg                      track_complete_reg;
  reg  [      WORDS_W-1:0] track_count_reg;

  assign track_index = {track_row_reg, track_class_reg};
  assign track_push = push_here[track_index] && in_track_pick && !chosen_reg;
  assign track_start = chosen_reg && !started_reg && ahead_reg == {COUNT_W{1'b0}} &&
      start_here[track_index];
  assign track_command = cmd_sel[track_row_reg] && cmd_class == {1'b0, track_class_reg};
  assign track_close = prog_done_tag[track_row_reg*TAG_W+:TAG_W] == track_tag_reg &&
      !(prog_open_valid[track_row_reg] &&
      prog_open_tag[track_row_reg*TAG_W+:TAG_W] == track_tag_reg);
  assign track_read_count = (cmd_first ? {WORDS_W{1'b0}} : track_count_reg) + 1'b1;

  always @(posedge clk) begin
    if (rst) begin
      chosen_reg         <= 1'b0;
      started_reg        <= 1'b0;
      reading_reg        <= 1'b0;
      ahead_reg          <= {COUNT_W{1'b0}};
      track_tag_reg      <= {TAG_W{1'b0}};
      track_words_reg    <= {WORDS_W{1'b0}};
      track_mark_reg     <= 1'b0;
      track_complete_reg <= 1'b0;
      track_count_reg    <= {WORDS_W{1'b0}};
    end else begin
      if (track_push) begin
        chosen_reg <= 1'b1;
        ahead_reg          <= pending[track_index*COUNT_W+:COUNT_W] -
            {{(COUNT_W - 1) {1'b0}}, start_here[track_index]};
        track_tag_reg <= push_tag[track_row_reg*TAG_W+:TAG_W];
        track_mark_reg <= push_mark[track_row_reg];
        track_complete_reg <= push_complete[track_row_reg];
        track_words_reg <= push_words[track_row_reg*WORDS_W+:WORDS_W];
        // A push whose close is already exported is stored complete
        if (!push_complete[track_row_reg] &&
            prog_done_tag[track_row_reg*TAG_W+:TAG_W] == push_tag[track_row_reg*TAG_W+:TAG_W] &&
            !(prog_open_valid[track_row_reg] &&
            prog_open_tag[track_row_reg*TAG_W+:TAG_W] == push_tag[track_row_reg*TAG_W+:TAG_W])) begin
          track_complete_reg <= 1'b1;
          track_words_reg    <= prog_done_words[track_row_reg*WORDS_W+:WORDS_W];
        end
      end else if (chosen_reg && !track_complete_reg && track_close) begin
        track_complete_reg <= 1'b1;
        track_words_reg    <= prog_done_words[track_row_reg*WORDS_W+:WORDS_W];
      end
      if (chosen_reg && !started_reg && start_here[track_index] && ahead_reg != {COUNT_W{1'b0}}) begin
        ahead_reg <= ahead_reg - 1'b1;
      end
      if (track_start) begin
        started_reg <= 1'b1;
      end
      if ((track_start || reading_reg) && track_command) begin
        reading_reg     <= cmd_op == `MCQ_OP_READ && !cmd_last;
        track_count_reg <= track_read_count;
      end
    end
  end

  always @(*) begin
    if (!rst && track_start) begin
      // A marked packet is discarded, never read
      a_marked_discarded : assert (!track_mark_reg || cmd_op == `MCQ_OP_DISCARD);
      // A discard frees exactly the words of the complete packet
      if (cmd_op == `MCQ_OP_DISCARD) begin
        a_discard_words : assert (track_complete_reg && cmd_words == track_words_reg);
        a_discard_reason : assert (track_mark_reg || drain_seen_reg);
      end
    end
    if (!rst && (track_start || reading_reg) && track_command &&
        cmd_op == `MCQ_OP_READ && cmd_last) begin
      // A read ends on the last word of the complete packet
      a_read_words : assert (track_complete_reg && track_read_count == track_words_reg);
    end
  end
`endif

`ifdef MCQ_FORMAL_PROGRESS
  // Wait bound in core cycles at the scheduler boundary
  // One row, picked by the solver, is watched. Every row is served by the
  // same round robin, so any row can take its place.
  localparam BOUND = `MCQ_FORMAL_BOUND;
  localparam WAIT_W = 6;

  wire [   ROW_W:0] watch_index;
  reg  [WAIT_W-1:0] wait_reg;
  wire              waiting;

  assign watch_index = {track_row_reg, 1'b0} + `MCQ_FORMAL_PROGRESS_CLASS;
  assign waiting = head_ready[watch_index] && !start_here[watch_index];

  always @(posedge clk) begin
    if (rst) begin
      wait_reg <= {WAIT_W{1'b0}};
    end else begin
      wait_reg <= waiting ? wait_reg + 1'b1 : {WAIT_W{1'b0}};
    end
  end

  always @(*) begin
    if (!rst) begin
      a_progress : assert (wait_reg <= BOUND);
    end
  end
`endif

`ifdef MCQ_FORMAL_LEMMAS
  // Invariants that make the proofs inductive
  localparam CLASSES = `MCQ_CLASSES;
  localparam WIN_DEPTH = `MCQ_WIN_DEPTH;
  localparam WIN_ADDR_W = `MCQ_WIN_ADDR_W;

  wire cur_valid;
  wire [N-1:0] cur_sel;
  wire [CLASS_W-1:0] cur_class;
  wire [WORDS_W-1:0] cur_index;
  wire [WORDS_W-1:0] cur_words;
  wire cur_complete;

  assign cur_valid = u_osched.u_cmd.cur_valid_reg;
  assign cur_sel = u_osched.u_cmd.cur_sel_reg;
  assign cur_class = u_osched.u_cmd.cur_class_reg;
  assign cur_index = u_osched.u_cmd.cur_index_reg;
  assign cur_words = u_osched.u_cmd.cur_words_reg;
  assign cur_complete = u_osched.u_cmd.cur_complete_reg;

  wire [CLASSES*N-1:0] side_grant;

  assign side_grant = u_osched.u_side.side_grant_reg;

  // Classes 2 and 3 stay empty, and every select is one-hot
  always @(*) begin
    if (!rst) begin
      l_unused_next :
      assert (u_osched.next_valid_reg[CLASSES-1:CLASSES_USED] == {(CLASSES - CLASSES_USED) {1'b0}});
      l_cmd_onehot : assert ((cmd_sel & (cmd_sel - 1'b1)) == {N{1'b0}});
      l_cur_onehot :
      assert (!cur_valid || (cur_sel != {N{1'b0}} && (cur_sel & (cur_sel - 1'b1)) == {N{1'b0}} &&
                                           cur_class < CLASSES_USED));
      l_choice_class : assert (!u_osched.choice_valid || u_osched.choice_class < CLASSES_USED);
      l_cur_words : assert (!cur_valid || (cur_words != {WORDS_W{1'b0}} && cur_words <= MAX_WORDS));
      l_cur_index :
      assert (!cur_valid || (cur_index != {WORDS_W{1'b0}} &&
                                           (!cur_complete || cur_index < cur_words)));
      l_side_valid :
      assert (u_osched.u_side.side_valid_reg ==
                             (u_osched.u_side.side_grant_reg != {(CLASSES * N) {1'b0}}));
      l_side_onehot : assert ((side_grant & (side_grant - 1'b1)) == {(CLASSES * N) {1'b0}});
    end
  end

  // Gang state stays in port mode
  // The gang inputs are tied off, so every gang register keeps its port value
  // and the read and free selects follow the packet's own row.
  always @(*) begin
    if (!rst) begin
      l_gang_settings :
      assert (u_osched.row_gang_reg == {N{1'b0}} &&
          u_osched.set_rows_reg == {N{1'b0}} && u_osched.store_forward_reg == {N{1'b0}} &&
          !u_osched.gang_leader_reg && !u_osched.gang_member_reg);
      l_gang_current :
      assert (u_osched.u_cmd.cur_read_sel_reg == cur_sel &&
          u_osched.u_cmd.cur_free_sel_reg == cur_sel && !u_osched.u_cmd.cur_set_reg &&
          !u_osched.u_cmd.cur_row_gang_reg && u_osched.u_cmd.cur_lane_pad_reg == 4'd0);
      l_gang_command :
      assert (u_osched.u_cmd.cmd_sel_reg == cmd_sel &&
          u_osched.u_cmd.cmd_free_sel_reg == (cmd_sel & {N{u_osched.u_cmd.cmd_last_reg}}) &&
          !u_osched.u_cmd.cmd_row_gang_reg && u_osched.u_cmd.cmd_lane_pad_reg == 4'd0);
      l_gang_lane_credit : assert (u_osched.u_cmd.lane_credit_reg == {3{EGRESS_CREDITS}});
    end
  end

  generate
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_lemma_next
      wire [N-1:0] next_sel;

      assign next_sel = u_osched.next_sel_reg[class_index*N+:N];

      always @(*) begin
        if (!rst) begin
          l_next_mark :
          assert (!u_osched.next_valid_reg[class_index] || !u_osched.next_mark_reg[class_index] ||
                                u_osched.u_next.next_complete_reg[class_index]);
          l_next_words :
          assert (!u_osched.next_valid_reg[class_index] ||
              (u_osched.next_words_reg[class_index*WORDS_W+:WORDS_W] != {WORDS_W{1'b0}} &&
               u_osched.next_words_reg[class_index*WORDS_W+:WORDS_W] <= MAX_WORDS));
          l_next_sel :
          assert ((next_sel & (next_sel - 1'b1)) == {N{1'b0}} &&
                               u_osched.next_valid_reg[class_index] == (next_sel != {N{1'b0}}));
        end
      end
    end


    for (row = 0; row < N; row = row + 1) begin : g_lemma_export
      wire                  tracker_open;
      wire    [  TAG_W-1:0] tracker_tag;
      wire    [WORDS_W-1:0] tracker_written;
      wire                  open_valid;
      wire    [  TAG_W-1:0] open_tag;
      wire    [WORDS_W-1:0] open_written;
      wire    [  TAG_W-1:0] done_tag;
      wire    [WORDS_W-1:0] done_words;
      wire                  open_valid_1;
      wire    [  TAG_W-1:0] open_tag_1;
      wire    [WORDS_W-1:0] open_words_1;
      wire    [  TAG_W-1:0] done_tag_1;
      wire    [WORDS_W-1:0] done_words_1;
      wire                  open_valid_2;
      wire    [  TAG_W-1:0] open_tag_2;
      wire    [WORDS_W-1:0] open_words_2;
      wire    [  TAG_W-1:0] done_tag_2;
      wire    [WORDS_W-1:0] done_words_2;
      wire                  current_open;
      wire    [  TAG_W-1:0] next_tag;
      wire    [  TAG_W-1:0] early_tag_0;
      wire    [  TAG_W-1:0] early_tag_1;
      wire    [  TAG_W-1:0] early_tag_2;
      reg     [        4:0] incomplete;
      integer               window_entry;

      assign tracker_open = u_osched.g_row[row].u_tracker.open_reg;
      assign tracker_tag = u_osched.g_row[row].u_tracker.tag_reg;
      assign tracker_written = u_osched.g_row[row].u_tracker.written_reg;
      assign open_valid = g_row[row].open_valid_reg;
      assign open_tag = g_row[row].open_tag_reg;
      assign open_written = g_row[row].open_written_reg;
      assign done_tag = g_row[row].done_tag_reg;
      assign done_words = g_row[row].done_words_reg;
      assign open_valid_1 = g_row[row].export_open_valid_reg[0];
      assign open_tag_1 = g_row[row].export_open_tag_reg[TAG_W-1:0];
      assign open_words_1 = g_row[row].export_open_words_reg[WORDS_W-1:0];
      assign done_tag_1 = g_row[row].export_done_tag_reg[TAG_W-1:0];
      assign done_words_1 = g_row[row].export_done_words_reg[WORDS_W-1:0];
      assign open_valid_2 = g_row[row].export_open_valid_reg[1];
      assign open_tag_2 = g_row[row].export_open_tag_reg[2*TAG_W-1:TAG_W];
      assign open_words_2 = g_row[row].export_open_words_reg[2*WORDS_W-1:WORDS_W];
      assign done_tag_2 = g_row[row].export_done_tag_reg[2*TAG_W-1:TAG_W];
      assign done_words_2 = g_row[row].export_done_words_reg[2*WORDS_W-1:WORDS_W];
      assign current_open = cur_valid && cur_sel[row] && !cur_complete;
      assign next_tag = g_row[row].tag_reg;
      assign early_tag_0 = g_row[row].early_tag_reg[TAG_W-1:0];
      assign early_tag_1 = g_row[row].early_tag_reg[2*TAG_W-1:TAG_W];
      assign early_tag_2 = g_row[row].early_tag_reg[3*TAG_W-1:2*TAG_W];

      // Count the packets of the row that the scheduler holds open
      always @(*) begin
        incomplete = {4'b0000, current_open};
        for (window_entry = 0; window_entry < WIN_DEPTH; window_entry = window_entry + 1) begin
          incomplete = incomplete +
              {4'b0000, u_osched.g_row[row].g_class[0].u_window.valid_reg[window_entry] &&
               !u_osched.g_row[row].g_class[0].u_window.complete_reg[window_entry]} +
              {4'b0000, u_osched.g_row[row].g_class[1].u_window.valid_reg[window_entry] &&
               !u_osched.g_row[row].g_class[1].u_window.complete_reg[window_entry]};
        end
        incomplete = incomplete +
            {4'b0000, u_osched.next_valid_reg[0] && u_osched.next_sel_reg[row] &&
             !u_osched.u_next.next_complete_reg[0]} +
            {4'b0000, u_osched.next_valid_reg[1] && u_osched.next_sel_reg[N+row] &&
             !u_osched.u_next.next_complete_reg[1]};
      end

      always @(*) begin
        if (!rst) begin
          // Tags count up by one per packet, and each record lags by one cycle
          l_tag_order :
          assert (done_tag == next_tag - 1'b1 - {{(TAG_W - 1) {1'b0}}, open_valid} &&
                                (!open_valid || open_tag == next_tag - 1'b1));
          l_done_lag :
          assert ((done_tag_1 == done_tag && done_words_1 == done_words) ||
                               done_tag_1 == done_tag - 1'b1);
          l_done_lag_2 :
          assert ((done_tag_2 == done_tag_1 && done_words_2 == done_words_1) ||
                                 done_tag_2 == done_tag_1 - 1'b1);
          if (open_valid_1) begin
            l_open_lag :
            assert ((open_valid && open_tag == open_tag_1 && open_written >= open_words_1) ||
                                 (done_tag == open_tag_1 && done_words > open_words_1));
          end
          if (open_valid_2) begin
            l_open_lag_2 :
            assert ((open_valid_1 && open_tag_1 == open_tag_2 && open_words_1 >= open_words_2) ||
                                   (done_tag_1 == open_tag_2 && done_words_1 > open_words_2));
          end
          if (tracker_open) begin
            l_tracker :
            assert ((open_valid_2 && open_tag_2 == tracker_tag && tracker_written <= open_words_2) ||
                                (open_valid_1 && open_tag_1 == tracker_tag && tracker_written <= open_words_1) ||
                                (open_valid && open_tag == tracker_tag && tracker_written <= open_written) ||
                                (done_tag_2 == tracker_tag && tracker_written < done_words_2) ||
                                (done_tag_1 == tracker_tag && tracker_written < done_words_1) ||
                                (done_tag == tracker_tag && tracker_written < done_words));
          end
          l_incomplete : assert (incomplete <= {4'b0000, tracker_open});
          l_early :
          assert ((!g_row[row].open_pushed_reg ||
                              (open_valid && g_row[row].early_reg[0] && early_tag_0 == open_tag)) &&
                             (!g_row[row].early_reg[0] ||
                              (open_valid && g_row[row].open_pushed_reg && open_tag == early_tag_0) ||
                              (!open_valid && done_tag == early_tag_0)) &&
                             (!g_row[row].early_reg[1] ||
                              (g_row[row].early_reg[0] && early_tag_0 == early_tag_1) ||
                              (!g_row[row].early_reg[0] && done_tag_1 == early_tag_1)) &&
                             (!g_row[row].early_reg[2] ||
                              (g_row[row].early_reg[1] && early_tag_1 == early_tag_2) ||
                              (!g_row[row].early_reg[1] && done_tag_2 == early_tag_2)));
          l_tracker_open :
          assert (tracker_open == g_row[row].early_reg[2] &&
                                   (!tracker_open || tracker_tag == g_row[row].early_tag_reg[3*TAG_W-1:2*TAG_W]));
          if (g_row[row].push_valid_reg && !g_row[row].push_complete_reg) begin
            l_push_open :
            assert (g_row[row].early_reg[1] && !g_row[row].early_reg[2] &&
                                  g_row[row].push_tag_reg == g_row[row].early_tag_reg[2*TAG_W-1:TAG_W] &&
                                  g_row[row].push_class_reg == g_row[row].early_class_reg[1]);
          end
          if (g_row[row].stage_valid_reg && !g_row[row].stage_complete_reg) begin
            l_stage_open :
            assert (g_row[row].early_reg[0] && !g_row[row].early_reg[1] &&
                                   g_row[row].stage_tag_reg == g_row[row].early_tag_reg[TAG_W-1:0] &&
                                   g_row[row].stage_class_reg == g_row[row].early_class_reg[0]);
          end
          l_words_range :
          assert ((!open_valid || (open_written != {WORDS_W{1'b0}} &&
                                   open_written < g_row[row].open_declared_reg &&
                                   g_row[row].open_declared_reg <= MAX_WORDS)) &&
                                  done_words <= MAX_WORDS && done_words_1 <= MAX_WORDS &&
                                  done_words_2 <= MAX_WORDS && open_words_1 <= MAX_WORDS &&
                                  open_words_2 <= MAX_WORDS && tracker_written <= MAX_WORDS);
          if (current_open) begin
            l_current_written : assert (cur_index <= tracker_written);
          end
        end
      end
    end

    for (row = 0; row < N; row = row + 1) begin : g_lemma_row
      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_class
        localparam WINDOW = class_index * N + row;
        localparam INDEX = row * CLASSES_USED + class_index;

        wire    [WIN_ADDR_W-1:0] rd_ptr;
        wire    [WIN_ADDR_W-1:0] wr_ptr;
        wire    [ WIN_DEPTH-1:0] valid;
        reg     [  WIN_ADDR_W:0] count;
        reg                      shape;
        integer                  entry;

        assign rd_ptr = u_osched.g_row[row].g_class[class_index].u_window.rd_ptr_reg;
        assign wr_ptr = u_osched.g_row[row].g_class[class_index].u_window.wr_ptr_reg;
        assign valid  = u_osched.g_row[row].g_class[class_index].u_window.valid_reg;

        // Count the window and check its entries run from the read pointer
        always @(*) begin
          count = {(WIN_ADDR_W + 1) {1'b0}};
          shape = 1'b1;
          for (entry = 0; entry < WIN_DEPTH; entry = entry + 1) begin
            count = count + {{WIN_ADDR_W{1'b0}}, valid[entry]};
            if (valid[entry] && u_osched.g_row[row].g_class[class_index].u_window.mark_reg[entry] &&
                !u_osched.g_row[row].g_class[class_index].u_window.complete_reg[entry]) begin
              shape = 1'b0;
            end
            if (valid[entry] && (u_osched.g_row[row].g_class[class_index].u_window.words_reg[entry] ==
                                 {WORDS_W{1'b0}} ||
                                 u_osched.g_row[row].g_class[class_index].u_window.words_reg[entry] >
                                 MAX_WORDS)) begin
              shape = 1'b0;
            end
          end
          for (entry = 0; entry < WIN_DEPTH; entry = entry + 1) begin
            if (valid[WIN_ADDR_W'(rd_ptr+entry)] != (entry < count)) begin
              shape = 1'b0;
            end
          end
        end

        if (class_index >= CLASSES_USED) begin : g_unused
          always @(*) begin
            if (!rst) begin
              l_window_unused : assert (valid == {WIN_DEPTH{1'b0}} && wr_ptr == rd_ptr);
            end
          end
        end else begin : g_used
          wire held;
          wire in_command;
          wire current;
          wire [WORDS_W-1:0] reads;

          assign held = u_osched.next_valid_reg[class_index] &&
              u_osched.next_sel_reg[class_index*N+row];
          assign in_command = start_here[INDEX];
          assign current = cur_valid && cur_sel[row] && cur_class == class_index;
          assign reads = (cmd_first ? {WORDS_W{1'b0}} : g_order[row].g_class[class_index].read_count_reg) +
              1'b1;

          always @(*) begin
            if (!rst) begin
              l_window_shape : assert (shape && wr_ptr == WIN_ADDR_W'(rd_ptr + count));
              l_pending :
              assert (g_order[row].g_class[class_index].pending_reg ==
                                  count + {{WIN_ADDR_W{1'b0}}, held} + {{WIN_ADDR_W{1'b0}}, in_command});
              l_window_credit :
              assert (g_row[row].g_count[class_index].window_used_reg ==
                  g_order[row].g_class[class_index].pending_reg +
                  {{(COUNT_W - 1) {1'b0}}, g_order[row].g_class[class_index].sequence_reg} +
                  {{(COUNT_W - 1) {1'b0}}, g_row[row].stage_valid_reg && g_row[row].stage_class_reg == class_index} +
                  {{(COUNT_W - 1) {1'b0}}, g_row[row].push_valid_reg && g_row[row].push_class_reg == class_index} &&
                  g_row[row].g_count[class_index].window_used_reg <= WINDOW_CREDIT);
              l_current :
              assert (current ==
                  ((g_order[row].g_class[class_index].sequence_reg ||
                    (in_command && cmd_op == `MCQ_OP_READ && !cmd_last)) &&
                   !(cmd_sel[row] && cmd_class == class_index && cmd_last)));
              if (current) begin
                l_current_index :
                assert (cur_index == (cmd_sel[row] && cmd_class == class_index ?
                    reads : g_order[row].g_class[class_index].read_count_reg));
              end
              if (u_osched.u_side.side_grant_reg[WINDOW]) begin
                l_side_pick :
                assert (u_osched.u_side.side_sel_reg == (N'(1) << row) &&
                    u_osched.u_side.side_class_reg == class_index &&
                    (count != {(WIN_ADDR_W + 1) {1'b0}} || held || current ||
                     (cmd_sel[row] && cmd_class == class_index) ||
                     (u_osched.u_cmd.cmd_prev_sel_reg[row] && u_osched.u_cmd.cmd_prev_class_reg == class_index)));
              end
            end
          end
        end
      end
    end
  endgenerate
`ifdef MCQ_FORMAL_PROGRESS
  // Egress credit held or returning, and no drain or stuck egress
  reg     [CREDIT_W-1:0] history_reads;
  integer                history_bit;

  always @(*) begin
    history_reads = {CREDIT_W{1'b0}};
    for (history_bit = 0; history_bit < EGRESS_RETURN - 1; history_bit = history_bit + 1) begin
      history_reads = history_reads + {{(CREDIT_W - 1) {1'b0}}, read_history_reg[history_bit]};
    end
  end

  always @(*) begin
    if (!rst) begin
      l_credit :
      assert (u_osched.u_cmd.credit_reg + outstanding_reg +
                         {{(CREDIT_W - 1) {1'b0}}, egress_read} == EGRESS_CREDITS);
      l_credit_return : assert (outstanding_reg <= history_reads);
      l_no_stuck :
      assert (!u_osched.u_cmd.drain_reg && !u_osched.u_cmd.stuck_reg &&
                           u_osched.u_cmd.stuck_count_reg == 10'd0 &&
                           !u_osched.u_cmd.filler_pending_reg && !meta_drop && !meta_filler);
`ifdef MCQ_FORMAL_PROGRESS_ONE
      l_class_one :
      assert (!u_osched.next_valid_reg[0] && (!cur_valid || cur_class == 2'd1) &&
                            (cmd_sel == {N{1'b0}} || cmd_class == 2'd1));
`endif
    end
  end

  generate
    for (row = 0; row < N; row = row + 1) begin : g_lemma_class_one
`ifdef MCQ_FORMAL_PROGRESS_ONE
      always @(*) begin
        if (!rst) begin
          l_row_class_one :
          assert ((!g_row[row].open_valid_reg || g_row[row].open_class_reg) &&
              g_row[row].g_count[0].unpushed_reg == {COUNT_W{1'b0}} &&
              g_row[row].g_count[0].window_used_reg == {COUNT_W{1'b0}} &&
              (!g_row[row].stage_valid_reg || g_row[row].stage_class_reg) &&
              (!g_row[row].push_valid_reg || g_row[row].push_class_reg) &&
              (g_row[row].early_reg == 3'b000 || g_row[row].early_class_reg == 3'b111 ||
               (g_row[row].early_class_reg | ~g_row[row].early_reg) == 3'b111));
        end
      end
`endif
    end
  endgenerate
`endif
`endif

`ifdef MCQ_FORMAL_ORDER
`ifdef MCQ_FORMAL_LEMMAS
  // Locate the tracked packet and check its copy in the scheduler
  wire                                 track_held;
  wire                                 track_in_command;
  wire    [               COUNT_W-1:0] track_position;
  wire                                 track_current;
  wire    [N*CLASSES_USED*WORDS_W-1:0] window_words_part;
  wire    [        N*CLASSES_USED-1:0] window_mark_part;
  wire    [        N*CLASSES_USED-1:0] window_complete_part;
  wire    [        N*CLASSES_USED-1:0] sequence_part;
  wire    [N*CLASSES_USED*WORDS_W-1:0] read_count_part;
  wire    [                     N-1:0] tracker_part;
  wire    [               WORDS_W-1:0] window_words;
  wire                                 window_mark;
  wire                                 window_complete;
  wire                                 track_sequence;
  wire    [               WORDS_W-1:0] track_read_count_reg;
  wire                                 track_tracker;
  reg     [               WORDS_W-1:0] words_or;
  reg     [               WORDS_W-1:0] count_or;
  integer                              part;

  assign track_held = u_osched.next_valid_reg[track_class_reg] &&
      u_osched.next_sel_reg[{track_class_reg, track_row_reg}];
  assign track_in_command = start_here[track_index];
  assign track_position = ahead_reg - {{(COUNT_W - 1) {1'b0}}, track_in_command} -
      {{(COUNT_W - 1) {1'b0}}, track_held};
  assign track_current = cur_valid && cur_sel[track_row_reg] && cur_class == {1'b0, track_class_reg};

  generate
    for (row = 0; row < N; row = row + 1) begin : g_track_part
      assign tracker_part[row] = track_row_reg == row && g_lemma_export[row].tracker_open &&
          g_lemma_export[row].tracker_tag == track_tag_reg;

      for (
          class_index = 0; class_index < CLASSES_USED; class_index = class_index + 1
      ) begin : g_class
        localparam INDEX = row * CLASSES_USED + class_index;

        wire                  here;
        wire [WIN_ADDR_W-1:0] entry;

        assign here = track_row_reg == row && track_class_reg == class_index;
        assign entry = u_osched.g_row[row].g_class[class_index].u_window.rd_ptr_reg +
            track_position[WIN_ADDR_W-1:0];
        assign window_words_part[INDEX*WORDS_W+:WORDS_W] = here ?
            u_osched.g_row[row].g_class[class_index].u_window.words_reg[entry] : {WORDS_W{1'b0}};
        assign window_mark_part[INDEX] = here &&
            u_osched.g_row[row].g_class[class_index].u_window.mark_reg[entry];
        assign window_complete_part[INDEX] = here &&
            u_osched.g_row[row].g_class[class_index].u_window.complete_reg[entry];
        assign sequence_part[INDEX] = here && g_order[row].g_class[class_index].sequence_reg;
        assign read_count_part[INDEX*WORDS_W+:WORDS_W] = here ?
            g_order[row].g_class[class_index].read_count_reg : {WORDS_W{1'b0}};
      end
    end
  endgenerate

  always @(*) begin
    words_or = {WORDS_W{1'b0}};
    count_or = {WORDS_W{1'b0}};
    for (part = 0; part < N * CLASSES_USED; part = part + 1) begin
      words_or = words_or | window_words_part[part*WORDS_W+:WORDS_W];
      count_or = count_or | read_count_part[part*WORDS_W+:WORDS_W];
    end
  end

  assign window_words = words_or;
  assign track_read_count_reg = count_or;
  assign window_mark = window_mark_part != {(N * CLASSES_USED) {1'b0}};
  assign window_complete = window_complete_part != {(N * CLASSES_USED) {1'b0}};
  assign track_sequence = sequence_part != {(N * CLASSES_USED) {1'b0}};
  assign track_tracker = tracker_part != {N{1'b0}};

  always @(*) begin
    if (!rst) begin
      l_drain_seen : assert (!u_osched.u_cmd.drain_reg || drain_seen_reg);
      l_track_state :
      assert ((!started_reg || chosen_reg) && (!reading_reg || started_reg) &&
                              (!track_mark_reg || track_complete_reg));
    end
    if (!rst && chosen_reg && !started_reg) begin
      l_track_ahead : assert (ahead_reg < pending[track_index*COUNT_W+:COUNT_W]);
      if (ahead_reg >= {{(COUNT_W - 1) {1'b0}}, track_in_command} + {{(COUNT_W - 1) {1'b0}}, track_held}) begin
        l_track_window :
        assert (window_mark == track_mark_reg && window_complete == track_complete_reg &&
                                 window_words == track_words_reg);
      end else if (!track_in_command || ahead_reg != {COUNT_W{1'b0}}) begin
        l_track_next :
        assert (u_osched.next_mark_reg[track_class_reg] == track_mark_reg &&
                               u_osched.next_complete_reg[track_class_reg] == track_complete_reg &&
                               u_osched.next_words_reg[track_class_reg*WORDS_W+:WORDS_W] == track_words_reg);
      end
    end
    if (!rst && reading_reg) begin
      l_track_reading : assert (track_sequence && track_count_reg == track_read_count_reg);
    end
    if (!rst && reading_reg && track_current) begin
      l_track_current :
      assert (cur_complete == track_complete_reg &&
                                (!cur_complete || cur_words == track_words_reg));
    end
    if (!rst && chosen_reg && !track_complete_reg) begin
      l_track_open : assert (track_tracker);
    end
  end

  // Check the registered window-head pick against its head
  generate
    for (row = 0; row < N; row = row + 1) begin : g_lemma_side
      for (
          class_index = 0; class_index < CLASSES_USED; class_index = class_index + 1
      ) begin : g_class
        localparam WINDOW = class_index * N + row;

        always @(*) begin
          if (!rst && side_grant[WINDOW] && u_osched.u_side.side_free[WINDOW]) begin
            l_side_head :
            assert (u_osched.head_valid[WINDOW] && u_osched.head_stored[WINDOW] &&
                u_osched.u_side.side_words_reg == u_osched.head_words[WINDOW*WORDS_W+:WORDS_W] &&
                u_osched.u_side.side_mark_reg == u_osched.head_mark[WINDOW]);
          end
        end
      end
    end
  endgenerate
`endif
`endif

`ifdef MCQ_FORMAL_COVER
  // Two rows of class 0 granted in turn
  reg both_pending_reg;
  reg row_one_first_reg;

  always @(posedge clk) begin
    if (rst) begin
      row_one_first_reg <= 1'b0;
    end else if (start_here[1*CLASSES_USED] &&
                 pending[0*CLASSES_USED*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}}) begin
      row_one_first_reg <= 1'b1;
    end
  end

  // Starts of other rows while the class 0 head of row 0 waits
  reg     [N-1:0] behind_reg;
  integer         behind_index;

  always @(posedge clk) begin
    if (rst || wait_reg == {WAIT_W{1'b0}}) begin
      behind_reg <= {N{1'b0}};
    end
    if (!rst) begin
      for (behind_index = 1; behind_index < N; behind_index = behind_index + 1) begin
        if (waiting && track_row_reg == {ROW_W{1'b0}} && (start_here[behind_index*CLASSES_USED] ||
            start_here[behind_index*CLASSES_USED+1])) begin
          behind_reg[behind_index] <= 1'b1;
        end
      end
    end
  end

  // A discard and a read of row 0
  reg discard_seen_reg;
  reg read_seen_reg;

  always @(posedge clk) begin
    if (rst) begin
      discard_seen_reg <= 1'b0;
      read_seen_reg    <= 1'b0;
    end else if (cmd_sel[0] && cmd_first) begin
      if (cmd_op == `MCQ_OP_DISCARD) begin
        discard_seen_reg <= 1'b1;
      end else begin
        read_seen_reg <= 1'b1;
      end
    end
  end

  always @(*) begin
    if (!rst) begin
      c_two_rows : cover (row_one_first_reg && start_here[0]);
      c_behind_every_row : cover (behind_reg[N-1:1] == {(N - 1) {1'b1}} && start_here[0]);
      c_discard_and_read : cover (discard_seen_reg && read_seen_reg);
    end
  end
`endif

endmodule
