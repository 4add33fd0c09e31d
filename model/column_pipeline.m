-- Column pipeline cycle model

const
  ROWS : 2;
  REGION_WORDS : 2;
  LONG_WORDS : 2;
  WIN_DEPTH : 2;
  TAG_MOD : 4;
  EG_CREDITS : 2;
  CT_THRESHOLD : 1;
  DONE_TAG_RESET : TAG_MOD - 1;
  PUSH_SNOOP : true;
  IN_FLIGHT_CHECK : true;
  SECOND_ROW_LONG : true;
  SECOND_ROW_ACTIVE : false;
  FIRST_ROW_CLASS0 : true;

type
  row_t : 0..ROWS - 1;
  class_t : 0..1;
  tag_t : 0..TAG_MOD - 1;
  words_t : 0..REGION_WORDS;
  queue_len_t : 0..REGION_WORDS;
  queue_index_t : 0..REGION_WORDS - 1;
  credit_t : 0..WIN_DEPTH;
  window_len_t : 0..WIN_DEPTH;
  window_index_t : 0..WIN_DEPTH - 1;
  egress_t : 0..EG_CREDITS;

  -- Row bus word: idle, first word (class, declared words), next word, last word with error, early end
  row_input_t : enum { IN_IDLE, IN_FIRST_0_1, IN_FIRST_0_L, IN_FIRST_1_1, IN_FIRST_1_L,
                       IN_NEXT, IN_LAST_ERROR, IN_SHORT };
  -- Head of a class of row 0 passes its timeout
  timeout_input_t : enum { TO_NONE, TO_ROW0_C0, TO_ROW0_C1 };
  -- Row 1 sends clean class 1 packets only
  second_input_t : enum { IN1_IDLE, IN1_FIRST_1, IN1_FIRST_L, IN1_NEXT };
  op_t : enum { OP_READ, OP_DISCARD };

  packet_t : record
    tag : tag_t;
    declared : words_t;
    written : words_t;
    closed : boolean;
    errored : boolean;
    expired : boolean;
  end;

  region_t : record
    length : queue_len_t;
    packet : array [queue_index_t] of packet_t;
    pushed : queue_len_t;
    head_read : words_t;
    used : words_t;
    credit : credit_t;
  end;

  push_t : record
    valid : boolean;
    class : class_t;
    tag : tag_t;
    words : words_t;
    complete : boolean;
    mark : boolean;
  end;

  export_t : record
    open_valid : boolean;
    open_tag : tag_t;
    open_words : words_t;
    done_tag : tag_t;
    done_words : words_t;
  end;

  timeout_t : record
    valid : boolean;
    tag : tag_t;
  end;

  crosspoint_t : record
    region : array [class_t] of region_t;
    open : boolean;
    open_class : class_t;
    next_tag : tag_t;
    push : push_t;
    export : export_t;
    timeout : array [class_t] of timeout_t;
  end;

  -- Scheduler entry
  entry_t : record
    tag : tag_t;
    words : words_t;
    complete : boolean;
    mark : boolean;
  end;

  window_t : record
    length : window_len_t;
    entry : array [window_index_t] of entry_t;
  end;

  next_t : record
    valid : boolean;
    row : row_t;
    entry : entry_t;
  end;

  current_t : record
    valid : boolean;
    row : row_t;
    class : class_t;
    entry : entry_t;
    read : words_t;
  end;

  target_t : record
    valid : boolean;
    row : row_t;
    class : class_t;
  end;

  -- Window head picked for a side discard, with its tag kept to check the head
  pick_t : record
    valid : boolean;
    row : row_t;
    class : class_t;
    tag : tag_t;
    words : words_t;
  end;

  command_t : record
    valid : boolean;
    row : row_t;
    op : op_t;
    class : class_t;
    first : boolean;
    last : boolean;
    words : words_t;
    tag : tag_t;
  end;

var
  ct_enable : boolean;
  crosspoint : array [row_t] of crosspoint_t;
  window : array [row_t] of array [class_t] of window_t;
  next_packet : array [class_t] of next_t;
  current : current_t;
  round_robin : array [class_t] of row_t;
  egress_used : egress_t;

  -- Command decided last cycle, and where the one before it went
  command : command_t;
  command_previous : target_t;
  side_pick : pick_t;

  -- Derived from the state above, so they add no states
  allowed_input : array [row_t] of array [row_input_t] of boolean;
  allowed_timeout : array [class_t] of boolean;

-- Apply the done export to an entry still being written
function snoop(var entry : entry_t; var export : export_t) : entry_t;
var
  result : entry_t;
begin
  result := entry;
  if !entry.complete & export.done_tag = entry.tag then
    result.complete := true;
    result.words := export.done_words;
  end;
  return result;
end;

-- Words of an entry that the export shows written
function words_known(var entry : entry_t; var export : export_t) : words_t;
begin
  if entry.complete then
    return entry.words;
  elsif export.open_valid & export.open_tag = entry.tag then
    return export.open_words;
  else
    return 0;
  end;
end;

function tracked(var entry : entry_t; var export : export_t) : boolean;
begin
  return entry.complete | (export.open_valid & export.open_tag = entry.tag);
end;

function charged(var region : region_t) : words_t;
var
  total : 0..REGION_WORDS * REGION_WORDS;
begin
  total := 0;
  for i : queue_index_t do
    if i < region.length then
      total := total + region.packet[i].declared;
    end;
  end;
  return total;
end;

procedure clear_push(var push : push_t);
begin
  push.valid := false;
  undefine push.class;
  undefine push.tag;
  undefine push.words;
  undefine push.complete;
  undefine push.mark;
end;

-- Register the timeout request of every class
-- The request is taken from the state at the start of the cycle. The crosspoint
-- here applies a command one cycle after it is decided, one cycle earlier than
-- the design, so a request still names the old head for two cycles after the
-- decision, as in the design.
procedure crosspoint_timeout(var xp : crosspoint_t; var start : crosspoint_t);
begin
  for c : class_t do
    alias region : start.region[c] do
      if region.pushed > 0 & region.packet[0].closed & region.packet[0].expired
         & region.head_read = 0 then
        xp.timeout[c].valid := true;
        xp.timeout[c].tag := region.packet[0].tag;
      else
        xp.timeout[c].valid := false;
        undefine xp.timeout[c].tag;
      end;
    end;
  end;
end;

procedure clear_command(var cmd : command_t);
begin
  undefine cmd;
  cmd.valid := false;
end;

procedure window_pop(var win : window_t);
begin
  for i : window_index_t do
    if i + 1 < win.length then
      win.entry[i] := win.entry[i + 1];
    end;
  end;
  undefine win.entry[win.length - 1];
  win.length := win.length - 1;
end;

-- Free the head packet of a class region
procedure region_free_head(var region : region_t);
begin
  for i : queue_index_t do
    if i + 1 < region.length then
      region.packet[i] := region.packet[i + 1];
    end;
  end;
  undefine region.packet[region.length - 1];
  region.length := region.length - 1;
  region.pushed := region.pushed - 1;
  region.head_read := 0;
  region.credit := region.credit + 1;
end;

-- Crosspoint executes the command issued last cycle
procedure crosspoint_command(var xp : crosspoint_t; var cmd : command_t);
var
  c : class_t;
begin
  c := cmd.class;
  alias region : xp.region[c] do
    assert region.length > 0 & region.pushed > 0 "command for a packet never pushed";
    assert region.packet[0].tag = cmd.tag "command not for the oldest packet of its class";
    if cmd.op = OP_READ then
      assert region.head_read < region.packet[0].written "read passes the write pointer";
      assert cmd.first = (region.head_read = 0) "first flag on the wrong word";
      region.head_read := region.head_read + 1;
      region.used := region.used - 1;
      if cmd.last then
        assert region.packet[0].closed & region.head_read = region.packet[0].written
          "last flag before the final word";
        region_free_head(region);
      else
        assert !(region.packet[0].closed & region.head_read = region.packet[0].written)
          "final word read without the last flag";
      end;
    else
      assert region.packet[0].closed "incomplete packet discarded";
      assert region.head_read = 0 "packet both read and discarded";
      assert region.packet[0].errored | region.packet[0].expired "discard of a packet that neither failed nor timed out";
      assert cmd.words = region.packet[0].written "discard frees the wrong word count";
      region.used := region.used - region.packet[0].written;
      region_free_head(region);
    end;
  end;
end;

-- Row bus word into the crosspoint
procedure crosspoint_write(var xp : crosspoint_t; input : row_input_t);
var
  c : class_t;
  n : queue_index_t;
  declared : words_t;
begin
  switch input
  case IN_IDLE:
  case IN_FIRST_0_1, IN_FIRST_0_L, IN_FIRST_1_1, IN_FIRST_1_L:
    if input = IN_FIRST_0_1 | input = IN_FIRST_0_L then c := 0; else c := 1; end;
    if input = IN_FIRST_0_1 | input = IN_FIRST_1_1 then declared := 1; else declared := LONG_WORDS; end;
    alias region : xp.region[c] do
      n := region.length;
      region.packet[n].tag := xp.next_tag;
      region.packet[n].declared := declared;
      region.packet[n].written := 1;
      region.packet[n].closed := declared = 1;
      region.packet[n].errored := false;
      region.packet[n].expired := false;
      region.length := n + 1;
      region.used := region.used + 1;
    end;
    if declared = 1 then
      xp.export.done_tag := xp.next_tag;
      xp.export.done_words := 1;
    end;
    xp.next_tag := (xp.next_tag + 1) % TAG_MOD;
    if declared > 1 then
      xp.open := true;
      xp.open_class := c;
    end;
  else
    c := xp.open_class;
    alias region : xp.region[c] do
      n := region.length - 1;
      region.packet[n].written := region.packet[n].written + 1;
      region.used := region.used + 1;
      if input = IN_LAST_ERROR | input = IN_SHORT then
        region.packet[n].errored := true;
      end;
      if input = IN_SHORT | region.packet[n].written = region.packet[n].declared then
        region.packet[n].closed := true;
        xp.open := false;
        undefine xp.open_class;
        xp.export.done_tag := region.packet[n].tag;
        xp.export.done_words := region.packet[n].written;
      end;
    end;
  end;
end;

function input_allowed(var xp : crosspoint_t; input : row_input_t) : boolean;
var
  c : class_t;
  n : queue_index_t;
  declared : words_t;
begin
  switch input
  case IN_IDLE:
    return true;
  case IN_FIRST_0_1, IN_FIRST_0_L, IN_FIRST_1_1, IN_FIRST_1_L:
    if xp.open then return false; end;
    if input = IN_FIRST_0_1 | input = IN_FIRST_0_L then c := 0; else c := 1; end;
    if input = IN_FIRST_0_1 | input = IN_FIRST_1_1 then declared := 1; else declared := LONG_WORDS; end;
    return charged(xp.region[c]) + declared <= REGION_WORDS;
  else
    if !xp.open then return false; end;
    n := xp.region[xp.open_class].length - 1;
    declared := xp.region[xp.open_class].packet[n].declared;
    switch input
    case IN_NEXT:
      return true;
    case IN_LAST_ERROR:
      return xp.region[xp.open_class].packet[n].written + 1 = declared;
    else
      return xp.region[xp.open_class].packet[n].written + 1 < declared;
    end;
  end;
end;

-- Push select on the crosspoint state at the start of the cycle, class 0 first
procedure crosspoint_push(var xp : crosspoint_t; var start : crosspoint_t);
var
  done : boolean;
  k : queue_index_t;
begin
  clear_push(xp.push);
  done := false;
  for c : class_t do
    if !done & start.region[c].credit > 0 & start.region[c].pushed < start.region[c].length then
      k := start.region[c].pushed;
      alias p : start.region[c].packet[k] do
        if p.closed then
          done := true;
          xp.push.complete := true;
          xp.push.mark := p.errored;
          xp.push.words := p.written;
        elsif ct_enable & p.written >= CT_THRESHOLD then
          done := true;
          xp.push.complete := false;
          xp.push.mark := false;
          xp.push.words := p.declared;
        end;
        if done then
          xp.push.valid := true;
          xp.push.class := c;
          xp.push.tag := p.tag;
          xp.region[c].pushed := xp.region[c].pushed + 1;
          xp.region[c].credit := xp.region[c].credit - 1;
        end;
      end;
    end;
  end;
end;

-- Open half of the registered progress export
procedure crosspoint_export_open(var xp : crosspoint_t);
var
  n : queue_index_t;
begin
  if xp.open then
    n := xp.region[xp.open_class].length - 1;
    xp.export.open_valid := true;
    xp.export.open_tag := xp.region[xp.open_class].packet[n].tag;
    xp.export.open_words := xp.region[xp.open_class].packet[n].written;
  else
    xp.export.open_valid := false;
    undefine xp.export.open_tag;
    undefine xp.export.open_words;
  end;
end;

function widen(input : second_input_t) : row_input_t;
begin
  switch input
  case IN1_IDLE: return IN_IDLE;
  case IN1_FIRST_1: return IN_FIRST_1_1;
  case IN1_FIRST_L: return IN_FIRST_1_L;
  else return IN_NEXT;
  end;
end;

-- Head can expire while it is complete and no command has reached it
function timeout_allowed(var xp : crosspoint_t; c : class_t) : boolean;
begin
  return xp.region[c].length > 0 & xp.region[c].packet[0].closed & xp.region[c].head_read = 0
         & !xp.region[c].packet[0].expired;
end;

procedure entry_from_push(var entry : entry_t; var push : push_t);
begin
  entry.tag := push.tag;
  entry.words := push.words;
  entry.complete := push.complete;
  entry.mark := push.mark;
end;

-- Command of the last two cycles for this crosspoint and class
function in_flight(x : row_t; c : class_t) : boolean;
begin
  return (command.valid & command.row = x & command.class = c)
         | (command_previous.valid & command_previous.row = x & command_previous.class = c);
end;

-- Window head of this crosspoint and class may be discarded behind a full next register
function side_free(x : row_t; c : class_t) : boolean;
begin
  return next_packet[c].valid & next_packet[c].row != x
         & !(current.valid & current.row = x & current.class = c) & !in_flight(x, c);
end;

-- Timeout request names the tag of a window head
function timeout_match(var timeout : timeout_t; var entry : entry_t) : boolean;
begin
  return timeout.valid & timeout.tag = entry.tag;
end;

-- Timeout request matches a complete entry
function timed_out(var timeout : timeout_t; var entry : entry_t) : boolean;
begin
  return timeout.valid & timeout.tag = entry.tag & entry.complete;
end;

procedure discard_command(var cmd : command_t; x : row_t; c : class_t; var entry : entry_t);
begin
  cmd.valid := true;
  cmd.row := x;
  cmd.op := OP_DISCARD;
  cmd.class := c;
  cmd.first := true;
  cmd.last := true;
  cmd.words := entry.words;
  cmd.tag := entry.tag;
end;

procedure read_command(var cmd : command_t; x : row_t; c : class_t; var entry : entry_t;
                       index : words_t);
begin
  cmd.valid := true;
  cmd.row := x;
  cmd.op := OP_READ;
  cmd.class := c;
  cmd.first := index = 0;
  cmd.last := entry.complete & index + 1 = entry.words;
  cmd.words := 0;
  cmd.tag := entry.tag;
end;

procedure clear_next(c : class_t);
begin
  undefine next_packet[c];
  next_packet[c].valid := false;
end;

-- Scheduler cycle on the registered inputs of the column
procedure scheduler_cycle(var push : array [row_t] of push_t; var export : array [row_t] of export_t;
                          var timeout : array [row_t] of array [class_t] of timeout_t; egress_return : boolean);
var
  issued : command_t;
  in_progress : boolean;
  current_ends : boolean;
  candidate_valid : boolean;
  candidate : class_t;
  next_free : array [class_t] of boolean;
  known : words_t;
  wanted : boolean;
  chosen : boolean;
  r : row_t;
  incoming : entry_t;
  stored : array [row_t] of array [class_t] of boolean;
  pick_ok : boolean;
  new_pick : pick_t;
begin
  clear_command(issued);

  -- Note the window heads complete before this cycle
  for x : row_t do
    for c : class_t do
      stored[x][c] := window[x][c].length > 0 & window[x][c].entry[0].complete;
    end;
  end;

  -- Snoop the done export into every held entry
  for x : row_t do
    for c : class_t do
      for i : window_index_t do
        if i < window[x][c].length then
          window[x][c].entry[i] := snoop(window[x][c].entry[i], export[x]);
        end;
      end;
    end;
  end;
  for c : class_t do
    if next_packet[c].valid then
      next_packet[c].entry := snoop(next_packet[c].entry, export[next_packet[c].row]);
    end;
  end;
  if current.valid then
    current.entry := snoop(current.entry, export[current.row]);
  end;

  -- Check every held entry still names a packet the export can describe
  for x : row_t do
    for c : class_t do
      for i : window_index_t do
        if i < window[x][c].length then
          assert tracked(window[x][c].entry[i], export[x]) "window entry lost its progress";
        end;
      end;
    end;
  end;
  for c : class_t do
    if next_packet[c].valid then
      assert tracked(next_packet[c].entry, export[next_packet[c].row]) "next entry lost its progress";
    end;
  end;
  if current.valid then
    assert tracked(current.entry, export[current.row]) "current packet lost its progress";
  end;

  -- Class pick over the next registers, class 0 strictly first
  candidate_valid := false;
  for c : class_t do
    next_free[c] := !next_packet[c].valid;
    if !candidate_valid & next_packet[c].valid then
      candidate_valid := true;
      candidate := c;
    end;
  end;

  -- Pick a window head for a side discard one cycle ahead, behind a full next register
  -- The pick leaves out the window picked last, which may fire in this cycle.
  undefine new_pick;
  new_pick.valid := false;
  for x : row_t do
    for c : class_t do
      if !new_pick.valid & stored[x][c] & side_free(x, c)
         & (window[x][c].entry[0].mark | timeout_match(timeout[x][c], window[x][c].entry[0]))
         & !(side_pick.valid & side_pick.row = x & side_pick.class = c) then
        new_pick.valid := true;
        new_pick.row := x;
        new_pick.class := c;
        new_pick.tag := window[x][c].entry[0].tag;
        new_pick.words := window[x][c].entry[0].words;
      end;
    end;
  end;

  -- Check the registered pick again against this cycle's reasons and rules
  -- Stage one can move the picked head into the next register in the cycle of
  -- the pick, so the window may be empty here. The next register rule refuses
  -- the pick then. A fired pick keeps its own tag, so the crosspoint checks it.
  pick_ok := false;
  if side_pick.valid then
    alias win : window[side_pick.row][side_pick.class] do
      if win.length > 0 then
        pick_ok := side_free(side_pick.row, side_pick.class)
                   & (win.entry[0].mark
                      | timeout_match(timeout[side_pick.row][side_pick.class], win.entry[0]));
      end;
    end;
  end;

  -- Read the next word of the packet in progress
  in_progress := current.valid;
  current_ends := false;
  if in_progress then
    known := words_known(current.entry, export[current.row]);
    if current.read < known & egress_used < EG_CREDITS then
      read_command(issued, current.row, current.class, current.entry, current.read);
      egress_used := egress_used + 1;
      current.read := current.read + 1;
      current_ends := issued.last;
    end;
  end;

  -- Start the candidate, a marked one as one discard
  if !in_progress & candidate_valid then
    alias next : next_packet[candidate] do
      if next.entry.mark then
        discard_command(issued, next.row, candidate, next.entry);
        clear_next(candidate);
        next_free[candidate] := true;
      elsif words_known(next.entry, export[next.row]) > 0 & egress_used < EG_CREDITS then
        read_command(issued, next.row, candidate, next.entry, 0);
        egress_used := egress_used + 1;
        if !issued.last then
          current.valid := true;
          current.row := next.row;
          current.class := candidate;
          current.entry := next.entry;
          current.read := 1;
        end;
        clear_next(candidate);
        next_free[candidate] := true;
      end;
    end;
  end;

  -- Discard a marked or timed-out next register in an idle slot
  -- The candidate with no packet in progress counts as chosen and keeps its turn.
  for c : class_t do
    if !issued.valid & next_packet[c].valid then
      alias next : next_packet[c] do
        if !(in_progress & current.row = next.row & current.class = c) then
          wanted := next.entry.mark;
          if timed_out(timeout[next.row][c], next.entry)
             & !(!in_progress & candidate_valid & candidate = c)
             & !(IN_FLIGHT_CHECK & in_flight(next.row, c)) then
            wanted := true;
          end;
          if wanted then
            discard_command(issued, next.row, c, next.entry);
            clear_next(c);
            next_free[c] := true;
          end;
        end;
      end;
    end;
  end;

  -- Fire the registered pick in an idle slot that no next register discard takes
  if pick_ok & !issued.valid then
    issued.valid := true;
    issued.row := side_pick.row;
    issued.op := OP_DISCARD;
    issued.class := side_pick.class;
    issued.first := true;
    issued.last := true;
    issued.words := side_pick.words;
    issued.tag := side_pick.tag;
    window_pop(window[side_pick.row][side_pick.class]);
    side_pick := new_pick;
  elsif !pick_ok then
    side_pick := new_pick;
  end;

  if current_ends then
    undefine current;
    current.valid := false;
  end;

  -- Stage one, round robin over rows into every free next register
  for c : class_t do
    if next_free[c] then
      chosen := false;
      for k : row_t do
        r := (round_robin[c] + 1 + k) % ROWS;
        if !chosen & window[r][c].length > 0 then
          chosen := true;
          next_packet[c].valid := true;
          next_packet[c].row := r;
          next_packet[c].entry := window[r][c].entry[0];
          window_pop(window[r][c]);
          round_robin[c] := r;
        end;
      end;
    end;
  end;

  -- Write arriving pushes into the windows
  for x : row_t do
    if push[x].valid then
      entry_from_push(incoming, push[x]);
      if PUSH_SNOOP then
        incoming := snoop(incoming, export[x]);
      end;
      alias win : window[x][push[x].class] do
        assert win.length < WIN_DEPTH "window overflow";
        win.entry[win.length] := incoming;
        win.length := win.length + 1;
      end;
    end;
  end;

  -- Egress FIFO drains
  if egress_return then
    egress_used := egress_used - 1;
  end;

  command_previous.valid := command.valid;
  if command.valid then
    command_previous.row := command.row;
    command_previous.class := command.class;
  else
    undefine command_previous.row;
    undefine command_previous.class;
  end;
  command := issued;
end;

procedure refresh_allowed();
begin
  for x : row_t do
    for input : row_input_t do
      allowed_input[x][input] := input_allowed(crosspoint[x], input);
    end;
  end;
  for c : class_t do
    allowed_timeout[c] := timeout_allowed(crosspoint[0], c);
  end;
end;

startstate "core reset"
begin
  ct_enable := true;
  for x : row_t do
    undefine crosspoint[x];
    for c : class_t do
      crosspoint[x].region[c].length := 0;
      crosspoint[x].region[c].pushed := 0;
      crosspoint[x].region[c].head_read := 0;
      crosspoint[x].region[c].used := 0;
      crosspoint[x].region[c].credit := WIN_DEPTH;
      window[x][c].length := 0;
      undefine window[x][c].entry;
    end;
    crosspoint[x].open := false;
    crosspoint[x].next_tag := 0;
    clear_push(crosspoint[x].push);
    crosspoint[x].export.open_valid := false;
    crosspoint[x].export.done_tag := DONE_TAG_RESET;
    crosspoint[x].export.done_words := 0;
    for c : class_t do
      crosspoint[x].timeout[c].valid := false;
      undefine crosspoint[x].timeout[c].tag;
    end;
  end;
  for c : class_t do
    undefine next_packet[c];
    next_packet[c].valid := false;
    round_robin[c] := ROWS - 1;
  end;
  undefine current;
  current.valid := false;
  egress_used := 0;
  clear_command(command);
  undefine command_previous;
  command_previous.valid := false;
  undefine side_pick;
  side_pick.valid := false;
  refresh_allowed();
end;

-- One core clock cycle with the row words, timeout and egress drain chosen freely
ruleset in0 : row_input_t; second : second_input_t; request : timeout_input_t; egress_return : boolean do
  rule "clock"
    allowed_input[0][in0] & allowed_input[1][widen(second)]
    & (SECOND_ROW_LONG | second != IN1_FIRST_L)
    & (SECOND_ROW_ACTIVE | second = IN1_IDLE)
    & (FIRST_ROW_CLASS0 | (in0 != IN_FIRST_0_1 & in0 != IN_FIRST_0_L & request != TO_ROW0_C0))
    & (!egress_return | egress_used > 0)
    & (request = TO_NONE
       | (request = TO_ROW0_C0 & allowed_timeout[0])
       | (request = TO_ROW0_C1 & allowed_timeout[1]))
  ==>
  var
    start : array [row_t] of crosspoint_t;
    push : array [row_t] of push_t;
    export : array [row_t] of export_t;
    timeout : array [row_t] of array [class_t] of timeout_t;
    cmd : command_t;
    input : row_input_t;
    c : class_t;
  begin
    -- Sample the registers at the start of the cycle
    start := crosspoint;
    cmd := command;
    for r : row_t do
      push[r] := crosspoint[r].push;
      export[r] := crosspoint[r].export;
      timeout[r] := crosspoint[r].timeout;
    end;

    scheduler_cycle(push, export, timeout, egress_return);

    for r : row_t do
      if r = 0 then input := in0; else input := widen(second); end;
      crosspoint_push(crosspoint[r], start[r]);
      if cmd.valid & cmd.row = r then
        crosspoint_command(crosspoint[r], cmd);
      end;
      crosspoint_write(crosspoint[r], input);
      crosspoint_export_open(crosspoint[r]);
      crosspoint_timeout(crosspoint[r], start[r]);
    end;

    -- Expire the chosen head
    if request != TO_NONE then
      if request = TO_ROW0_C0 then c := 0; else c := 1; end;
      if timeout_allowed(crosspoint[0], c) then
        crosspoint[0].region[c].packet[0].expired := true;
      end;
    end;
    refresh_allowed();
  end;
end;

-- Safety
invariant "region never overfilled"
  forall x : row_t do forall c : class_t do
    crosspoint[x].region[c].used <= REGION_WORDS
  end end;

invariant "window credit covers every held entry"
  forall x : row_t do forall c : class_t do
    crosspoint[x].region[c].credit + crosspoint[x].region[c].pushed = WIN_DEPTH
  end end;

-- Progress
liveness "column drains"
  !current.valid & !command.valid
  & forall c : class_t do !next_packet[c].valid end
  & forall x : row_t do
      !crosspoint[x].open & !crosspoint[x].push.valid
      & forall c : class_t do crosspoint[x].region[c].length = 0 end
    end;
