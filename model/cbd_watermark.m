-- Watermark protocol of the merge, message level

const
  NUM_LINKS: 2;
  FAULTY_LINK: 1;
  TIME_LAST: 5;
  LATENESS: 1;
  LEAD: 1;
  SILENT_TIMEOUT: 1;

  -- W trails local time by up to LATENESS + SILENT_TIMEOUT + 1 ticks as a leaf sees it. CLAMP must
  -- exceed that, as 2^31 units does at full scale, or a far single at a stop can lie before the stop.
  CLAMP: 3;

  -- The close delay is scaled to nothing, so that a single one tick ahead lies past the close point
  CLOSE_DELAY: 0;

  FAULTY_SINGLES: 2;
  FAULTY_HEARTBEATS: 1;
  HEALTHY_SINGLES: 1;
  HEALTHY_HEARTBEATS: 1;
  FIFO_DEPTH: 3;

  -- Rule changes found by this model, clear one to reproduce its counterexample
  LAGGING_BOUND: true;
  STOP_DRAIN: true;
  STOP_FAR_TOKEN: true;

  -- Set to 1 to move the silent bound one tick late, which must make a healthy single late
  SILENT_SHIFT: 0;

  WORD_TIME_LAST: TIME_LAST + LEAD;
  KEY_LAST: (WORD_TIME_LAST + 1) * NUM_LINKS - 1;
  KEY_DONE: KEY_LAST + 1;

type
  link_t: 0..NUM_LINKS - 1;
  local_time_t: 0..TIME_LAST;
  time_t: 0..WORD_TIME_LAST;
  key_t: 0..KEY_DONE;
  seq_t: 0..FAULTY_SINGLES - 1;
  idle_t: 0..SILENT_TIMEOUT;
  lag_t: 0..SILENT_TIMEOUT;

  word_kind_t: enum { SINGLE, HEARTBEAT };
  word_t: record
    kind: word_kind_t;
    time: time_t;
    seq: seq_t;
  end;

  offer_kind_t: enum { ITEM, TOKEN, BOUND, DONE };
  offer_t: record
    kind: offer_kind_t;
    key: key_t;
    seq: seq_t;
  end;

  link_state_t: record
    -- link side
    singles_sent: 0..FAULTY_SINGLES;
    heartbeats_sent: 0..FAULTY_HEARTBEATS;
    healthy: boolean;
    latest_sent: time_t;

    -- ingress
    previous: time_t;
    idle: idle_t;
    silent: boolean;
    lag: lag_t;
    lagging: boolean;
    count: 0..FIFO_DEPTH;
    fifo: array [0..FIFO_DEPTH - 1] of word_t;

    -- leaf
    w_seen: key_t;
    has_offer: boolean;
    offer: offer_t;

    -- ghost state
    outcome_known: array [seq_t] of boolean;
    in_contract: array [seq_t] of boolean;
  end;

var
  now: local_time_t;
  w: key_t;
  stopping: boolean;
  stop_time: local_time_t;
  link: array [link_t] of link_state_t;

function key_of(t: time_t; i: link_t): key_t;
begin
  return t * NUM_LINKS + i;
end;

function time_of(k: key_t): time_t;
begin
  return k / NUM_LINKS;
end;

-- Last key at or before the close point of the last frame
function close_key(): key_t;
begin
  return key_of(stop_time + CLOSE_DELAY, NUM_LINKS - 1);
end;

function later(a: key_t; b: key_t): key_t;
begin
  if a > b then
    return a;
  end;
  return b;
end;

function single_budget(i: link_t): 0..FAULTY_SINGLES;
begin
  if i = FAULTY_LINK then
    return FAULTY_SINGLES;
  end;
  return HEALTHY_SINGLES;
end;

function heartbeat_budget(i: link_t): 0..FAULTY_HEARTBEATS;
begin
  if i = FAULTY_LINK then
    return FAULTY_HEARTBEATS;
  end;
  return HEALTHY_HEARTBEATS;
end;

-- Link contract
function keeps_contract(i: link_t; t: time_t): boolean;
begin
  if !link[i].healthy then
    return false;
  end;
  if t + LATENESS < now | t > now + LEAD then
    return false;
  end;
  if i = FAULTY_LINK then
    return isundefined(link[i].latest_sent) | t >= link[i].latest_sent;
  end;
  return isundefined(link[i].previous) | t >= link[i].previous;
end;

-- Leaf
function head_far(i: link_t): boolean;
begin
  if link[i].count = 0 then
    return false;
  end;
  if link[i].fifo[0].kind != SINGLE then
    return false;
  end;
  return link[i].fifo[0].time >= time_of(link[i].w_seen) + CLAMP;
end;

-- Once the last frame is set, a far single stops waiting and is counted in the last frame
function stop_token(i: link_t): boolean;
begin
  return STOP_FAR_TOKEN & stopping & head_far(i);
end;

function head_waits(i: link_t): boolean;
begin
  return head_far(i) & !stop_token(i);
end;

function leaf_bound(i: link_t): key_t;
var
  ws: key_t;
begin
  ws := link[i].w_seen;
  if head_waits(i) then
    return key_of(time_of(ws) + CLAMP - 1, NUM_LINKS - 1);
  elsif stopping then
    if STOP_DRAIN then
      return KEY_DONE;
    end;
    return later(key_of(stop_time, i), ws);
  elsif link[i].silent | (LAGGING_BOUND & link[i].lagging) then
    if now + SILENT_SHIFT > LATENESS then
      return later(key_of(now + SILENT_SHIFT - LATENESS, i), ws);
    end;
    return later(key_of(0, i), ws);
  elsif isundefined(link[i].previous) then
    return ws;
  end;
  return later(key_of(link[i].previous, i), ws);
end;

-- A leaf that has not yet taken its next word has nothing to show the root
function leaf_ready(i: link_t): boolean;
begin
  return link[i].has_offer | link[i].count = 0 | head_waits(i);
end;

-- What the root sees from a ready leaf: its single or late token, else a fresh bound
function root_view(i: link_t): offer_t;
var
  o: offer_t;
begin
  if link[i].has_offer then
    return link[i].offer;
  end;
  o.key := leaf_bound(i);
  o.seq := 0;
  if o.key = KEY_DONE then
    o.kind := DONE;
  else
    o.kind := BOUND;
  end;
  return o;
end;

-- Root order: key, then singles and tokens ahead of bounds, then link
function offer_before(a: offer_t; i: link_t; b: offer_t; j: link_t): boolean;
var
  a_item: boolean;
  b_item: boolean;
begin
  if a.key != b.key then
    return a.key < b.key;
  end;
  a_item := a.kind = ITEM | a.kind = TOKEN;
  b_item := b.kind = ITEM | b.kind = TOKEN;
  if a_item != b_item then
    return a_item;
  end;
  return i < j;
end;

function smallest(): link_t;
var
  pick: link_t;
begin
  pick := 0;
  for i: link_t do
    if offer_before(root_view(i), i, root_view(pick), pick) then
      pick := i;
    end;
  end;
  return pick;
end;

-- Coarse time
function quiet(): boolean;
var
  o: offer_t;
begin
  for i: link_t do
    if !leaf_ready(i) then
      return false;
    end;
    if !link[i].has_offer & link[i].count > 0 & !head_waits(i) then
      return false;
    end;
  end;
  o := root_view(smallest());
  return o.kind = BOUND & o.key <= w;
end;

function at_rest(): boolean;
begin
  return quiet() & forall i: link_t do link[i].w_seen = w end;
end;

function silence_due(): boolean;
begin
  return exists i: link_t do
    !link[i].silent & link[i].count = 0 & link[i].idle = SILENT_TIMEOUT
  end;
end;

function lagging_due(): boolean;
begin
  return exists i: link_t do
    !link[i].lagging & link[i].lag = SILENT_TIMEOUT
  end;
end;

-- The bound is behind when the latest accepted time is earlier than local time - LATENESS
function behind(i: link_t): boolean;
begin
  return !isundefined(link[i].previous) & link[i].previous + LATENESS < now;
end;

-- Ghost counts
function singles_in_flight(i: link_t): 0..FAULTY_SINGLES;
var
  n: 0..FAULTY_SINGLES;
begin
  n := 0;
  for j: 0..FIFO_DEPTH - 1 do
    if j < link[i].count then
      if link[i].fifo[j].kind = SINGLE then
        n := n + 1;
      end;
    end;
  end;
  if link[i].has_offer then
    n := n + 1;
  end;
  return n;
end;

function singles_settled(i: link_t): 0..FAULTY_SINGLES;
var
  n: 0..FAULTY_SINGLES;
begin
  n := 0;
  for s: seq_t do
    if s < link[i].singles_sent then
      if link[i].outcome_known[s] then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function all_done(): boolean;
begin
  return stopping & forall i: link_t do
    link[i].count = 0 & !link[i].has_offer & singles_settled(i) = link[i].singles_sent
  end;
end;

-- Outcome counters are left out, so a single only records that it has one
procedure settle(i: link_t; s: seq_t; released: boolean);
begin
  assert !link[i].outcome_known[s] "single released or counted twice";
  if !released then
    assert i = FAULTY_LINK "single from a link within its contract was not released";
    assert !link[i].in_contract[s] "single from a link within its contract was not released";
  end;
  link[i].outcome_known[s] := true;
  undefine link[i].in_contract[s];
end;

-- A single at or after the stop time that the root counts without releasing it
procedure settle_range(i: link_t; s: seq_t);
begin
  assert !link[i].outcome_known[s] "single released or counted twice";
  link[i].outcome_known[s] := true;
  undefine link[i].in_contract[s];
end;

procedure pop_fifo(i: link_t);
begin
  for j: 0..FIFO_DEPTH - 2 do
    if j + 1 < link[i].count then
      link[i].fifo[j] := link[i].fifo[j + 1];
    end;
  end;
  undefine link[i].fifo[link[i].count - 1];
  link[i].count := link[i].count - 1;
end;

startstate "enable"
begin
  now := 0;
  w := 0;
  stopping := false;
  undefine stop_time;
  for i: link_t do
    link[i].singles_sent := 0;
    link[i].heartbeats_sent := 0;
    link[i].healthy := true;
    undefine link[i].latest_sent;
    undefine link[i].previous;
    link[i].idle := 0;
    link[i].silent := false;
    link[i].lag := 0;
    link[i].lagging := false;
    link[i].count := 0;
    undefine link[i].fifo;
    link[i].w_seen := 0;
    link[i].has_offer := false;
    undefine link[i].offer;
    undefine link[i].outcome_known;
    undefine link[i].in_contract;
  end;
end;

-- Link word at the ingress
ruleset i: link_t; t: time_t; kind: word_kind_t do
  rule "word arrives"
    !stopping
    & t <= now + LEAD
    & (kind = SINGLE -> link[i].singles_sent < single_budget(i))
    & (kind = HEARTBEAT -> link[i].heartbeats_sent < heartbeat_budget(i))
    & (i != FAULTY_LINK -> keeps_contract(i, t))
    & quiet()
  ==>
  var
    word: word_t;
  begin
    word.kind := kind;
    word.time := t;
    word.seq := 0;
    if kind = SINGLE then
      word.seq := link[i].singles_sent;
      link[i].singles_sent := link[i].singles_sent + 1;
    else
      link[i].heartbeats_sent := link[i].heartbeats_sent + 1;
    end;

    -- contract bookkeeping
    if i = FAULTY_LINK then
      if keeps_contract(i, t) then
        link[i].latest_sent := t;
      else
        link[i].healthy := false;
        undefine link[i].latest_sent;
      end;
    end;
    if kind = SINGLE then
      link[i].outcome_known[word.seq] := false;
      link[i].in_contract[word.seq] := link[i].healthy;
    end;

    -- order check
    if !isundefined(link[i].previous) then
      if t < link[i].previous then
        if kind = SINGLE then
          settle(i, word.seq, false);
        end;
        return;
      end;
    end;

    -- accept, and only a timely word ends lagging
    link[i].previous := t;
    link[i].idle := 0;
    link[i].silent := false;
    if t + LATENESS >= now then
      link[i].lag := 0;
      link[i].lagging := false;
    end;
    assert link[i].count < FIFO_DEPTH "ingress FIFO overflow";
    link[i].fifo[link[i].count] := word;
    link[i].count := link[i].count + 1;
  end;
end;

-- Any timeout up to SILENT_TIMEOUT ticks is allowed
ruleset i: link_t do
  rule "silence timer expires"
    !stopping & !link[i].silent & link[i].count = 0 & link[i].idle >= 1 & quiet()
  ==>
  begin
    link[i].silent := true;
    undefine link[i].idle;
  end;
end;

-- Any lagging timeout up to SILENT_TIMEOUT ticks is allowed
ruleset i: link_t do
  rule "link starts lagging"
    !stopping & !link[i].lagging & link[i].lag >= 1 & quiet()
  ==>
  begin
    link[i].lagging := true;
  end;
end;

ruleset i: link_t do
  rule "leaf takes word"
    link[i].count > 0 & !link[i].has_offer & !head_waits(i)
  ==>
  var
    head: word_t;
  begin
    head := link[i].fifo[0];
    if stop_token(i) then
      assert head.time >= stop_time "far single at a stop lies before the stop time";
      settle_range(i, head.seq);
    elsif head.kind = SINGLE then
      link[i].has_offer := true;
      link[i].offer.seq := head.seq;
      if key_of(head.time, i) < link[i].w_seen then
        link[i].offer.kind := TOKEN;
        link[i].offer.key := link[i].w_seen;
      else
        link[i].offer.kind := ITEM;
        link[i].offer.key := key_of(head.time, i);
      end;
    end;
    pop_fifo(i);
  end;
end;

-- The leaf may see any published value late, but never one the root has not published
ruleset i: link_t do
  rule "leaf sees watermark"
    link[i].w_seen < w
  ==>
  begin
    link[i].w_seen := w;
  end;
end;

rule "root takes smallest offer"
  forall i: link_t do leaf_ready(i) end
==>
var
  pick: link_t;
  o: offer_t;
  before: key_t;
begin
  before := w;
  pick := smallest();
  o := root_view(pick);

  -- In the last frame, a bound past the close point leaves W alone and a single past it is counted
  switch o.kind
  case DONE:
    w := later(w, key_of(stop_time + CLOSE_DELAY + 1, 0));
  case BOUND:
    if !stopping | o.key <= close_key() then
      w := later(w, o.key);
    end;
  case TOKEN:
    assert o.key <= w "late token keyed above the published watermark";
    settle(pick, o.seq, false);
  case ITEM:
    if o.key < w then
      settle(pick, o.seq, false);
    elsif stopping & o.key > close_key() then
      settle_range(pick, o.seq);
    else
      w := o.key;
      settle(pick, o.seq, true);
    end;
  end;

  assert w >= before "watermark went back";
  if link[pick].has_offer then
    link[pick].has_offer := false;
    undefine link[pick].offer;
  end;
end;

rule "tick"
  !stopping & now < TIME_LAST & at_rest() & !silence_due() & !lagging_due()
==>
begin
  if now >= LATENESS + SILENT_TIMEOUT then
    assert w >= key_of(now - LATENESS - SILENT_TIMEOUT, 0)
      "watermark held back past the silence timeout";
  end;
  now := now + 1;
  for i: link_t do
    if !link[i].silent & link[i].idle < SILENT_TIMEOUT then
      link[i].idle := link[i].idle + 1;
    end;
    if !behind(i) then
      link[i].lag := 0;
    elsif !link[i].lagging & link[i].lag < SILENT_TIMEOUT then
      link[i].lag := link[i].lag + 1;
    end;
  end;
end;

rule "stop"
  !stopping & quiet()
==>
begin
  stopping := true;
  stop_time := now;
  for i: link_t do
    link[i].silent := false;
    link[i].lagging := false;
    link[i].lag := 0;
    undefine link[i].idle;
    undefine link[i].latest_sent;
    undefine link[i].previous;
  end;
end;

invariant "leaf sees a watermark the root has not published"
  forall i: link_t do link[i].w_seen <= w end;

invariant "watermark ahead of local time by more than the lead"
  stopping | w <= key_of(now + LEAD, NUM_LINKS - 1);

invariant "single neither settled nor in flight"
  forall i: link_t do
    singles_settled(i) + singles_in_flight(i) = link[i].singles_sent
  end;

liveness "merge drains after stop"
  all_done();
