-- Credit protocol message model

const
  REGION_WORDS : 3;
  MAX_WORDS : 2;
  COUNT_MOD : 4;
  CHANNEL_DEPTH : 1;
  DRAINS : 2;
  EPOCH_RULE : true;
  QUEUE_DEPTH : REGION_WORDS;

type
  class_t : 0..1;
  words_t : 1..MAX_WORDS;
  written_t : 0..MAX_WORDS;
  space_t : 0..REGION_WORDS;
  count_t : 0..COUNT_MOD - 1;
  owed_t : 0..COUNT_MOD;
  queue_len_t : 0..QUEUE_DEPTH;
  queue_index_t : 0..QUEUE_DEPTH - 1;
  channel_len_t : 0..CHANNEL_DEPTH;
  channel_index_t : 0..CHANNEL_DEPTH - 1;
  epoch_t : 0..1;
  mode_t : enum { MODE_ONE, MODE_TWO };
  reason_t : enum { FREE_READ, FREE_MARKED, FREE_TIMEOUT, FREE_DISABLE, FREE_DRAIN };

  -- Packet stored in a class region
  packet_t : record
    declared : words_t;
    written : written_t;
    closed : boolean;
  end;

  region_t : record
    length : queue_len_t;
    packet : array [queue_index_t] of packet_t;
    used : space_t;
  end;

  -- Sideband word as the adapter sees it after a good check
  credit_word_t : record
    count : array [class_t] of count_t;
    mode : mode_t;
    epoch : epoch_t;
  end;

  flow_t : record
    free : space_t;
    length : queue_len_t;
    size : array [queue_index_t] of words_t;
    last : count_t;
    based : boolean;
  end;

var
  -- Crosspoint and row ingress
  region : array [class_t] of region_t;
  row_open : boolean;
  row_open_class : class_t;
  violation : boolean;

  -- Row credit unit
  credit_count : array [class_t] of count_t;
  credit_mode : mode_t;
  credit_epoch : epoch_t;

  -- Sideband channel, in order
  channel_length : channel_len_t;
  channel : array [channel_index_t] of credit_word_t;

  -- Adapter
  adapter_mode : mode_t;
  adapter_epoch : epoch_t;
  adapter_out_of_step : boolean;
  flow : array [class_t] of flow_t;

  -- Row drain
  draining : boolean;
  drains_left : 0..DRAINS;

  -- Ghost state
  owed : array [class_t] of owed_t;
  leaked : boolean;

function class_used(mode : mode_t; c : class_t) : boolean;
begin
  return mode = MODE_TWO | c = 0;
end;

function region_size(mode : mode_t; c : class_t) : space_t;
begin
  if class_used(mode, c) then
    return REGION_WORDS;
  else
    return 0;
  end;
end;

function crosspoint_empty() : boolean;
begin
  return !row_open & region[0].length = 0 & region[1].length = 0;
end;

-- Words still to come for the open packet of class c
function open_remaining(c : class_t) : written_t;
var
  tail : packet_t;
begin
  if row_open & row_open_class = c then
    tail := region[c].packet[region[c].length - 1];
    return tail.declared - tail.written;
  else
    return 0;
  end;
end;

procedure clear_region(c : class_t);
begin
  region[c].length := 0;
  region[c].used := 0;
  undefine region[c].packet;
end;

procedure reset_adapter();
begin
  adapter_mode := credit_mode;
  adapter_epoch := credit_epoch;
  adapter_out_of_step := false;
  for c : class_t do
    if class_used(adapter_mode, c) then
      flow[c].free := region_size(adapter_mode, c);
      flow[c].length := 0;
      undefine flow[c].size;
      undefine flow[c].last;
      flow[c].based := false;
    else
      undefine flow[c];
    end;
    owed[c] := 0;
  end;
  leaked := false;
end;

-- Charge the adapter for a packet
procedure charge(c : class_t; w : words_t);
begin
  flow[c].free := flow[c].free - w;
  flow[c].size[flow[c].length] := w;
  flow[c].length := flow[c].length + 1;
end;

-- First word at the crosspoint with its region check
procedure first_word(c : class_t; w : words_t; short : boolean);
var
  n : queue_len_t;
begin
  if w > region_size(credit_mode, c) - region[c].used - open_remaining(c) then
    violation := true;
  else
    n := region[c].length;
    region[c].packet[n].declared := w;
    region[c].packet[n].written := 1;
    region[c].packet[n].closed := (w = 1) | short;
    region[c].length := n + 1;
    region[c].used := region[c].used + 1;
    if !region[c].packet[n].closed then
      row_open := true;
      row_open_class := c;
    end;
  end;
end;

-- Close the open packet with its last word or a filler word
procedure last_word();
var
  c : class_t;
  n : queue_index_t;
begin
  c := row_open_class;
  n := region[c].length - 1;
  assert !region[c].packet[n].closed "last word for a closed packet";
  assert region[c].packet[n].written < region[c].packet[n].declared "packet longer than declared";
  region[c].packet[n].written := region[c].packet[n].written + 1;
  region[c].packet[n].closed := true;
  region[c].used := region[c].used + 1;
  row_open := false;
  undefine row_open_class;
end;

-- Free the oldest packet of a class and count it once
procedure free_head(c : class_t);
var
  n : queue_len_t;
begin
  n := region[c].length;
  region[c].used := region[c].used - region[c].packet[0].written;
  for i : queue_index_t do
    if i + 1 < n then
      region[c].packet[i] := region[c].packet[i + 1];
    end;
  end;
  undefine region[c].packet[n - 1];
  region[c].length := n - 1;
  credit_count[c] := (credit_count[c] + 1) % COUNT_MOD;
  if !adapter_out_of_step then
    owed[c] := owed[c] + 1;
  end;
end;

procedure pop_channel();
begin
  for i : channel_index_t do
    if i + 1 < channel_length then
      channel[i] := channel[i + 1];
    end;
  end;
  undefine channel[channel_length - 1];
  channel_length := channel_length - 1;
end;

-- Apply one count of a word that passed its check
procedure apply_count(c : class_t; count : count_t);
var
  delta : count_t;
begin
  if !flow[c].based then
    flow[c].last := count;
    flow[c].based := true;
  else
    delta := (count + COUNT_MOD - flow[c].last) % COUNT_MOD;
    assert delta <= flow[c].length "adapter frees space that is not free";
    assert delta <= owed[c] "count names departures that did not happen";
    for i := 1 to QUEUE_DEPTH do
      if i <= delta then
        flow[c].free := flow[c].free + flow[c].size[0];
        for j : queue_index_t do
          if j + 1 < flow[c].length then
            flow[c].size[j] := flow[c].size[j + 1];
          end;
        end;
        undefine flow[c].size[flow[c].length - 1];
        flow[c].length := flow[c].length - 1;
      end;
    end;
    owed[c] := owed[c] - delta;
    flow[c].last := count;
  end;
end;

startstate "core reset"
begin
  for c : class_t do
    clear_region(c);
    credit_count[c] := 0;
  end;
  row_open := false;
  undefine row_open_class;
  violation := false;
  credit_mode := MODE_TWO;
  credit_epoch := 0;
  channel_length := 0;
  undefine channel;
  draining := false;
  drains_left := DRAINS;
  reset_adapter();

  -- Counts start at zero in both, so the adapter starts based
  for c : class_t do
    flow[c].last := 0;
    flow[c].based := true;
  end;
end;

-- Adapter sends a packet it holds credit for
ruleset c : class_t; w : words_t do
  rule "adapter sends packet"
    !draining & !row_open & !adapter_out_of_step & class_used(adapter_mode, c)
    & flow[c].based & flow[c].free >= w
  ==>
  begin
    charge(c, w);
    first_word(c, w, false);
  end;

  rule "adapter sends packet, tlast on first word"
    w > 1 & !draining & !row_open & !adapter_out_of_step & class_used(adapter_mode, c)
    & flow[c].based & flow[c].free >= w
  ==>
  begin
    charge(c, w);
    first_word(c, w, true);
  end;
end;

-- Packet ends
rule "last word"
  row_open
==>
begin
  last_word();
end;

rule "last word with link error"
  row_open
==>
begin
  last_word();
end;

rule "link loss, filler word closes packet"
  row_open
==>
begin
  last_word();
end;

-- Packet leaves the head of its class, by read or by discard
ruleset c : class_t; reason : reason_t do
  rule "free head packet"
    region[c].length > 0 & region[c].packet[0].closed
    & (reason = FREE_READ
       | reason = FREE_MARKED
       | reason = FREE_TIMEOUT
       | reason = FREE_DISABLE
       | (reason = FREE_DRAIN & draining))
  ==>
  begin
    free_head(c);
  end;
end;

-- Credit unit builds a word whenever its FIFO has room
rule "credit unit builds word"
  channel_length < CHANNEL_DEPTH
==>
var
  word : credit_word_t;
begin
  word.count[0] := credit_count[0];
  if credit_mode = MODE_TWO then
    word.count[1] := credit_count[1];
  else
    undefine word.count[1];
  end;
  word.mode := credit_mode;
  word.epoch := credit_epoch;
  channel[channel_length] := word;
  channel_length := channel_length + 1;
end;

-- Adapter takes a word that passed its check
rule "adapter receives word"
  channel_length > 0
==>
var
  word : credit_word_t;
begin
  word := channel[0];
  pop_channel();
  if !adapter_out_of_step & word.epoch = adapter_epoch & word.mode = adapter_mode then
    for c : class_t do
      if class_used(adapter_mode, c) then
        apply_count(c, word.count[c]);
      end;
    end;
  end;
end;

-- Lossy sideband. The check code is taken as perfect, so a corrupted word is one the adapter drops.
rule "sideband word lost"
  channel_length > 0
==>
begin
  pop_channel();
end;

rule "sideband word corrupted"
  channel_length > 0
==>
begin
  pop_channel();
end;

-- Faults that need a row drain and an adapter reset
ruleset c : class_t; w : words_t do
  rule "header corrupted on the link, dropped unwritten"
    drains_left > 0 & !draining & !row_open & !adapter_out_of_step & class_used(adapter_mode, c)
    & flow[c].based & flow[c].free >= w
  ==>
  begin
    charge(c, w);
    leaked := true;
  end;

  rule "adapter out of step sends without credit"
    drains_left > 0 & !draining & !row_open & !adapter_out_of_step & class_used(adapter_mode, c)
    & flow[c].free < w
  ==>
  begin
    adapter_out_of_step := true;
    for k : class_t do
      owed[k] := 0;
    end;
    first_word(c, w, false);
  end;
end;

-- Row drain
rule "row drain starts"
  drains_left > 0 & !draining
  & (!EPOCH_RULE | adapter_out_of_step | forall c : class_t do !class_used(adapter_mode, c) | flow[c].based end)
==>
begin
  draining := true;
end;

ruleset mode : mode_t do
  rule "row drain ends, adapter reset"
    draining & crosspoint_empty()
  ==>
  begin
    credit_mode := mode;
    credit_epoch := 1 - credit_epoch;
    violation := false;
    draining := false;
    drains_left := drains_left - 1;
    reset_adapter();
  end;
end;

-- Safety
invariant "no credit violation from an adapter in step"
  violation -> adapter_out_of_step;

invariant "region never overfilled"
  forall c : class_t do region[c].used <= region_size(credit_mode, c) end;

invariant "adapter free space never above crosspoint free space"
  adapter_out_of_step | adapter_mode != credit_mode
  | forall c : class_t do
      !class_used(adapter_mode, c)
      | flow[c].free + region[c].used + open_remaining(c) <= region_size(adapter_mode, c)
    end;

invariant "counts never alias"
  forall c : class_t do owed[c] < COUNT_MOD end;

invariant "adapter and crosspoint agree when quiet"
  adapter_out_of_step | leaked | row_open | draining
  | exists c : class_t do owed[c] != 0 end
  | forall c : class_t do
      !class_used(adapter_mode, c)
      | (flow[c].length = region[c].length
         & forall i : queue_index_t do
             i >= flow[c].length | flow[c].size[i] = region[c].packet[i].declared
           end)
    end;

-- Progress
liveness "every charge returns"
  !draining & !adapter_out_of_step & !leaked & crosspoint_empty()
  & forall c : class_t do
      !class_used(adapter_mode, c)
      | (flow[c].based & flow[c].length = 0 & flow[c].free = region_size(adapter_mode, c))
    end;
