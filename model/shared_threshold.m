-- Shared-threshold credit model

const
  CROSSPOINT_WORDS : 8;
  RESERVE_WORDS : 2;
  MAX_WORDS : 2;
  COUNT_MOD : 8;
  CHANNEL_DEPTH : 1;
  DRAINS : 2;
  SHARE_SETTINGS : 4;
  POOL_WORDS : CROSSPOINT_WORDS - 2 * RESERVE_WORDS;
  CLASS_LIMIT : RESERVE_WORDS + POOL_WORDS;
  QUEUE_DEPTH : CLASS_LIMIT;

type
  class_t : 0..1;
  words_t : 1..MAX_WORDS;
  held_t : 0..CROSSPOINT_WORDS;
  code_t : 0..7;
  setting_t : 0..SHARE_SETTINGS - 1;
  count_t : 0..COUNT_MOD - 1;
  owed_t : 0..COUNT_MOD;
  queue_len_t : 0..QUEUE_DEPTH;
  queue_index_t : 0..QUEUE_DEPTH - 1;
  channel_len_t : 0..CHANNEL_DEPTH;
  channel_index_t : 0..CHANNEL_DEPTH - 1;
  epoch_t : 0..1;

  -- Widen the verifier's value type, signed, for the alpha compare
  product_t : -1024..1023;

  -- Declared words of the packets held, oldest first
  region_t : record
    length : queue_len_t;
    packet : array [queue_index_t] of words_t;
    used : held_t;
  end;

  -- Sideband word as the adapter sees it after a good check
  credit_word_t : record
    count : array [class_t] of count_t;
    epoch : epoch_t;
  end;

  flow_t : record
    held : held_t;
    length : queue_len_t;
    size : array [queue_index_t] of words_t;
    last : count_t;
    based : boolean;
  end;

var
  -- Row settings, committed at a drain end
  share : array [class_t] of code_t;

  -- Crosspoint and row ingress
  region : array [class_t] of region_t;
  row_open : boolean;
  row_open_class : class_t;
  violation : boolean;

  -- Row credit unit. Every count is held relative to the unit's own count,
  -- which stays at zero, so the eight shifted copies of a state are one.
  credit_epoch : epoch_t;

  -- Sideband channel, in order
  channel_length : channel_len_t;
  channel : array [channel_index_t] of credit_word_t;

  -- Adapter
  adapter_epoch : epoch_t;
  adapter_out_of_step : boolean;
  flow : array [class_t] of flow_t;

  -- Row drain
  draining : boolean;
  drains_left : 0..DRAINS;

  -- Ghost state
  owed : array [class_t] of owed_t;
  leaked : boolean;

-- Alpha codes of each setting: 1/2 and 4, 1 and 1, 1/4 and 2, none and 16
function setting_code(s : setting_t; c : class_t) : code_t;
begin
  switch s
    case 0: if c = 0 then return 2; else return 5; end;
    case 1: return 3;
    case 2: if c = 0 then return 1; else return 4; end;
  else
    if c = 0 then return 0; else return 7; end;
  end;
end;

-- Alpha in quarters, so alpha = 2^(k-3) becomes 2^(k-1) and code 0 stays 0
function alpha_quarters(k : code_t) : 0..64;
begin
  switch k
    case 0: return 0;
    case 1: return 1;
    case 2: return 2;
    case 3: return 4;
    case 4: return 8;
    case 5: return 16;
    case 6: return 32;
  else
    return 64;
  end;
end;

function borrowed(used : held_t) : held_t;
begin
  if used > RESERVE_WORDS then
    return used - RESERVE_WORDS;
  else
    return 0;
  end;
end;

-- Admission of w words of class c on one view of occupancy
function admits(used0 : held_t; used1 : held_t; c : class_t; w : words_t) : boolean;
var
  used : held_t;
  total : 0..2 * CROSSPOINT_WORDS;
  before : held_t;
  after : 0..CROSSPOINT_WORDS + MAX_WORDS;
  limit : product_t;
begin
  total := borrowed(used0) + borrowed(used1);
  if c = 0 then
    used := used0;
  else
    used := used1;
  end;
  before := borrowed(used);
  if used + w > RESERVE_WORDS then
    after := used + w - RESERVE_WORDS;
  else
    after := 0;
  end;

  -- Compare 4 x b' with alpha4 x (S - U), exact for alpha of 1/4 and 1/2
  limit := alpha_quarters(share[c]) * (POOL_WORDS - total);
  return 4 * after <= limit & total - before + after <= POOL_WORDS;
end;

function crosspoint_admits(c : class_t; w : words_t) : boolean;
begin
  return admits(region[0].used, region[1].used, c, w);
end;

function adapter_admits(c : class_t; w : words_t) : boolean;
begin
  return admits(flow[0].held, flow[1].held, c, w);
end;

function crosspoint_empty() : boolean;
begin
  return !row_open & region[0].length = 0 & region[1].length = 0;
end;

procedure clear_region(c : class_t);
begin
  region[c].length := 0;
  region[c].used := 0;
  undefine region[c].packet;
end;

procedure reset_adapter();
begin
  adapter_epoch := credit_epoch;
  adapter_out_of_step := false;
  for c : class_t do
    flow[c].held := 0;
    flow[c].length := 0;
    undefine flow[c].size;
    undefine flow[c].last;
    flow[c].based := false;
    owed[c] := 0;
  end;
  leaked := false;
end;

-- Charge the adapter for a packet
procedure charge(c : class_t; w : words_t);
begin
  flow[c].held := flow[c].held + w;
  flow[c].size[flow[c].length] := w;
  flow[c].length := flow[c].length + 1;
end;

-- First word at the crosspoint with its admission check. A truncated packet
-- holds its declared words until it leaves, so only the declared words are kept.
procedure first_word(c : class_t; w : words_t);
var
  n : queue_len_t;
begin
  if !crosspoint_admits(c, w) then
    violation := true;
  else
    n := region[c].length;
    region[c].packet[n] := w;
    region[c].length := n + 1;
    region[c].used := region[c].used + w;
    if w > 1 then
      row_open := true;
      row_open_class := c;
    end;
  end;
end;

-- Free the oldest packet of a class and count it once
procedure free_head(c : class_t);
var
  n : queue_len_t;
begin
  n := region[c].length;
  region[c].used := region[c].used - region[c].packet[0];
  for i : queue_index_t do
    if i + 1 < n then
      region[c].packet[i] := region[c].packet[i + 1];
    end;
  end;
  undefine region[c].packet[n - 1];
  region[c].length := n - 1;
  if !adapter_out_of_step then
    owed[c] := owed[c] + 1;
  end;

  -- Step back every count the adapter holds or will see
  if flow[c].based then
    flow[c].last := (flow[c].last + COUNT_MOD - 1) % COUNT_MOD;
  end;
  for i : channel_index_t do
    if i < channel_length then
      channel[i].count[c] := (channel[i].count[c] + COUNT_MOD - 1) % COUNT_MOD;
    end;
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
    assert delta <= flow[c].length "adapter frees words that are not held";
    assert delta <= owed[c] "count names departures that did not happen";
    for i := 1 to QUEUE_DEPTH do
      if i <= delta then
        flow[c].held := flow[c].held - flow[c].size[0];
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

ruleset s : setting_t do
  startstate "core reset"
  begin
    for c : class_t do
      share[c] := setting_code(s, c);
      clear_region(c);
    end;
    row_open := false;
    undefine row_open_class;
    violation := false;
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
end;

-- Adapter sends a packet that passes the rule on its own view
ruleset c : class_t; w : words_t do
  rule "adapter sends packet"
    !draining & !row_open & !adapter_out_of_step & flow[c].based & adapter_admits(c, w)
  ==>
  begin
    charge(c, w);
    first_word(c, w);
  end;
end;

-- Last word, last word with link error, or filler word after link loss
rule "open packet ends"
  row_open
==>
begin
  row_open := false;
  undefine row_open_class;
end;

-- Packet leaves the head of its class, by read or by discard
ruleset c : class_t do
  rule "head packet leaves"
    region[c].length > 0 & !(row_open & row_open_class = c & region[c].length = 1)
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
  for c : class_t do
    word.count[c] := 0;
  end;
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
  if !adapter_out_of_step & word.epoch = adapter_epoch then
    for c : class_t do
      apply_count(c, word.count[c]);
    end;
  end;
end;

-- Lossy sideband. The check code is taken as perfect, so a corrupted word is a lost word.
rule "sideband word lost or corrupted"
  channel_length > 0
==>
begin
  pop_channel();
end;

-- Faults that need a row drain and an adapter reset
ruleset c : class_t; w : words_t do
  rule "header corrupted on the link, dropped unwritten"
    drains_left > 0 & !draining & !row_open & !adapter_out_of_step
    & flow[c].based & adapter_admits(c, w)
  ==>
  begin
    charge(c, w);
    leaked := true;
  end;

  rule "adapter out of step sends against the rule"
    drains_left > 0 & !draining & !row_open & !adapter_out_of_step & !adapter_admits(c, w)
  ==>
  begin
    adapter_out_of_step := true;
    for k : class_t do
      owed[k] := 0;
    end;
    first_word(c, w);
  end;
end;

-- Row drain
rule "row drain starts"
  drains_left > 0 & !draining
  & (adapter_out_of_step | forall c : class_t do flow[c].based end)
==>
begin
  draining := true;
end;

-- Drain end applies a share setting and the adapter is reset with it
ruleset s : setting_t do
  rule "row drain ends, adapter reset"
    draining & crosspoint_empty()
  ==>
  begin
    for c : class_t do
      share[c] := setting_code(s, c);
    end;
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

invariant "crosspoint never holds more than its size"
  region[0].used + region[1].used <= CROSSPOINT_WORDS
  & borrowed(region[0].used) + borrowed(region[1].used) <= POOL_WORDS;

invariant "adapter view never below the crosspoint"
  adapter_out_of_step
  | forall c : class_t do flow[c].held >= region[c].used end;

invariant "adapter view differs only by departures not yet heard"
  adapter_out_of_step | leaked
  | forall c : class_t do
      flow[c].length = owed[c] + region[c].length
      & forall i : queue_index_t do
          i >= region[c].length | flow[c].size[owed[c] + i] = region[c].packet[i]
        end
    end;

invariant "counts never alias"
  forall c : class_t do owed[c] < COUNT_MOD end;

invariant "a class never borrows past its alpha limit"
  forall c : class_t do
    (4 + alpha_quarters(share[c])) * borrowed(region[c].used)
    <= alpha_quarters(share[c]) * (POOL_WORDS + MAX_WORDS)
  end;

invariant "a packet that fits the reserve is always admitted"
  adapter_out_of_step
  | forall c : class_t do
      forall w : words_t do
        flow[c].held + w > RESERVE_WORDS | adapter_admits(c, w)
      end
    end;

invariant "code zero is the region fit"
  forall c : class_t do
    share[c] != 0
    | forall w : words_t do
        crosspoint_admits(c, w) = (region[c].used + w <= RESERVE_WORDS)
        & (adapter_out_of_step | adapter_admits(c, w) = (flow[c].held + w <= RESERVE_WORDS))
      end
  end;

-- Coverage
function at_alpha_limit(c : class_t) : boolean;
begin
  return (4 + alpha_quarters(share[c])) * (borrowed(region[c].used) + 1)
         > alpha_quarters(share[c]) * (POOL_WORDS + MAX_WORDS);
end;

cover "alpha 1/4 borrows up to its limit"
  exists c : class_t do share[c] = 1 & borrowed(region[c].used) > 0 & at_alpha_limit(c) end;

cover "alpha 1/2 borrows up to its limit"
  exists c : class_t do share[c] = 2 & borrowed(region[c].used) > 0 & at_alpha_limit(c) end;

cover "alpha 1 borrows up to its limit"
  exists c : class_t do share[c] = 3 & borrowed(region[c].used) > 0 & at_alpha_limit(c) end;

cover "one class borrows the whole pool"
  exists c : class_t do borrowed(region[c].used) = POOL_WORDS end;

cover "both classes borrow and the pool is full"
  borrowed(region[0].used) > 0 & borrowed(region[1].used) > 0
  & borrowed(region[0].used) + borrowed(region[1].used) = POOL_WORDS;

cover "crosspoint refuses a packet"
  violation;

cover "alpha refuses an adapter in step with pool words free"
  !adapter_out_of_step & !draining & !row_open
  & borrowed(flow[0].held) + borrowed(flow[1].held) < POOL_WORDS
  & exists c : class_t do share[c] != 0 & flow[c].based & !adapter_admits(c, 1) end;

-- Progress
liveness "every charge returns"
  !draining & !adapter_out_of_step & !leaked & crosspoint_empty()
  & forall c : class_t do flow[c].based & flow[c].length = 0 & flow[c].held = 0 end;
