-- Leaf, node and root of the merge, cycle by cycle

const
  W_DELAY: 2;
  LATENESS: 1;
  LEAD: 0;
  SILENT_TIMEOUT: 2;
  CLAMP: 4;

  -- A leaf holds back a single this far ahead of the W it saw, and clamps its bounds below it. Half
  -- the compare window leaves the other half for items judged against an older W.
  AHEAD_LIMIT: CLAMP / 2;
  CYCLE_LAST: 7;
  SINGLES: 2;
  LINK_1_SINGLES: 1;
  HEARTBEATS: 1;
  LINK_1_HEARTBEATS: 1;
  FIFO_DEPTH: 2;
  SKID_DEPTH: 2;
  STALLS: 2;
  RELEASE_BOUND: 6;
  DRAIN_BOUND: 30;
  HOLD_BOUND: 7;

  -- Link 1 may stamp words up to BEHIND ticks before local time - LATENESS, and up to AHEAD ticks
  -- after local time + LEAD. Link 0 keeps the contract.
  BEHIND: 1;
  AHEAD: 0;

  -- The close delay is scaled to nothing, so that a single one tick past the stop lies past the close
  CLOSE_DELAY: 0;

  -- Rule changes, clear one to reproduce its counterexample
  CLAMP_BOUNDS: true;
  LAGGING_BOUND: true;
  STOP_FAR_TOKEN: true;

  -- Set to 1 to move the silent bound one tick late, which must make a healthy single late
  SILENT_SHIFT: 0;

  NUM_LINKS: 2;
  SPAN: BEHIND + LATENESS + LEAD + AHEAD + 1;
  TIME_LAST: CYCLE_LAST + LEAD + AHEAD + CLOSE_DELAY + 1;
  KEY_LAST: (TIME_LAST + 1) * NUM_LINKS - 1;
  KEY_DONE: KEY_LAST + 1;
  CHOICES: 2 * SPAN;

type
  link_t: 0..NUM_LINKS - 1;
  cycle_t: 0..CYCLE_LAST;
  time_t: 0..TIME_LAST;
  key_t: 0..KEY_DONE;
  seq_t: 0..SINGLES - 1;
  idle_t: 0..SILENT_TIMEOUT;
  latency_t: 0..RELEASE_BOUND;
  choice_t: 0..CHOICES;

  word_kind_t: enum { SINGLE, HEARTBEAT };
  word_t: record
    kind: word_kind_t;
    time: time_t;
    seq: seq_t;
  end;

  entry_kind_t: enum { ITEM, TOKEN, BOUND, DONE };
  entry_t: record
    kind: entry_kind_t;
    key: key_t;
    link: link_t;
    seq: seq_t;
  end;

  beat_t: record
    has_single: boolean;
    key: key_t;
    link: link_t;
    seq: seq_t;
    w: key_t;
  end;

  status_t: enum { IN_FLIGHT, RELEASED, LATE, RANGE };

  link_state_t: record
    singles_sent: 0..SINGLES;
    heartbeats_sent: 0..LINK_1_HEARTBEATS + HEARTBEATS;

    -- ingress
    previous: time_t;
    idle: idle_t;
    silent: boolean;
    lag: idle_t;
    lagging: boolean;
    fifo_count: 0..FIFO_DEPTH;
    fifo: array [0..FIFO_DEPTH - 1] of word_t;

    -- node input
    skid_count: 0..SKID_DEPTH;
    skid: array [0..SKID_DEPTH - 1] of entry_t;

    -- ghost state
    status: array [seq_t] of status_t;
    waited: array [seq_t] of latency_t;
    in_contract: array [seq_t] of boolean;
    far_token: array [seq_t] of boolean;
  end;

var
  -- inputs of the next cycle, chosen one link at a time
  choosing: 0..NUM_LINKS;
  input: array [link_t] of choice_t;

  now: cycle_t;
  stopping: boolean;
  stop_time: cycle_t;
  ended: boolean;
  drain: 0..DRAIN_BOUND;
  stalls_left: 0..STALLS;
  w_pub: key_t;
  w_pipe: array [1..W_DELAY] of key_t;
  node_valid: boolean;
  node_out: entry_t;
  out_valid: boolean;
  out_beat: beat_t;
  sorter_w: key_t;
  sorter_last: key_t;
  link: array [link_t] of link_state_t;

function key_of(t: time_t; i: link_t): key_t;
begin
  return t * NUM_LINKS + i;
end;

function time_of(k: key_t): time_t;
begin
  return k / NUM_LINKS;
end;

function later(a: key_t; b: key_t): key_t;
begin
  if a > b then
    return a;
  end;
  return b;
end;

-- Choice 0 is no word, then singles and then heartbeats, each from now - LATENESS - BEHIND up
function choice_offset(c: choice_t): 0..SPAN - 1;
begin
  if c > SPAN then
    return c - SPAN - 1;
  end;
  return c - 1;
end;

function choice_time(c: choice_t): time_t;
begin
  return now + choice_offset(c) - LATENESS - BEHIND;
end;

function choice_allowed(i: link_t; c: choice_t): boolean;
begin
  if c = 0 then
    return true;
  end;
  if stopping | now = CYCLE_LAST | link[i].fifo_count = FIFO_DEPTH then
    return false;
  end;
  if (c > SPAN & i = 0 & link[i].heartbeats_sent = HEARTBEATS)
     | (c > SPAN & i = 1 & link[i].heartbeats_sent = LINK_1_HEARTBEATS)
     | (c <= SPAN & link[i].singles_sent = SINGLES)
     | (c <= SPAN & i = 1 & link[i].singles_sent = LINK_1_SINGLES) then
    return false;
  end;
  if now + choice_offset(c) < LATENESS + BEHIND then
    return false;
  end;
  if i = 0 & (choice_offset(c) < BEHIND | choice_offset(c) > BEHIND + LATENESS + LEAD) then
    return false;
  end;
  return isundefined(link[i].previous) | choice_time(c) >= link[i].previous;
end;

-- The bound is behind when the latest accepted time is earlier than local time - LATENESS
function behind(i: link_t): boolean;
begin
  return !isundefined(link[i].previous) & link[i].previous + LATENESS < now;
end;

-- Entry that leaf i presents in this cycle
function leaf_offer(i: link_t): entry_t;
var
  e: entry_t;
  head: word_t;
  ws: key_t;
begin
  ws := w_pipe[W_DELAY];
  undefine e;
  e.kind := BOUND;

  if link[i].fifo_count > 0 then
    head := link[i].fifo[0];
    if head.kind = HEARTBEAT then
      e.key := later(key_of(head.time, i), ws);
    elsif key_of(head.time, i) < ws then
      e.kind := TOKEN;
      e.key := ws;
      e.link := i;
      e.seq := head.seq;
    elsif head.time >= time_of(ws) + AHEAD_LIMIT then
      -- Once stopping, a far single goes to the root as a token, which counts it in the last frame.
      -- W can trail local time by more than the limit at this scale, never at full scale, and a far
      -- single before the stop time then waits as it would while running.
      if STOP_FAR_TOKEN & stopping & head.time >= stop_time then
        e.kind := TOKEN;
        e.key := ws;
        e.link := i;
        e.seq := head.seq;
      else
        e.key := key_of(time_of(ws) + AHEAD_LIMIT - 1, NUM_LINKS - 1);
      end;
    else
      e.kind := ITEM;
      e.key := key_of(head.time, i);
      e.link := i;
      e.seq := head.seq;
    end;
  elsif stopping then
    e.kind := DONE;
    e.key := KEY_DONE;
  elsif link[i].silent | (LAGGING_BOUND & link[i].lagging) then
    e.key := later(key_of(now + SILENT_SHIFT - LATENESS, i), ws);
  elsif isundefined(link[i].previous) then
    e.key := ws;
  else
    e.key := later(key_of(link[i].previous, i), ws);
  end;
  if CLAMP_BOUNDS & e.kind = BOUND then
    if e.key > (time_of(ws) + AHEAD_LIMIT) * NUM_LINKS - 1 then
      e.key := (time_of(ws) + AHEAD_LIMIT) * NUM_LINKS - 1;
    end;
  end;
  return e;
end;

-- Node order: key, then items ahead of bounds, then link
function entry_before(a: entry_t; i: link_t; b: entry_t; j: link_t): boolean;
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

-- Key of a single that is in the tree, KEY_DONE if it is not
function tree_key(i: link_t; s: seq_t): key_t;
var
  k: key_t;
begin
  k := KEY_DONE;
  for j: 0..SKID_DEPTH - 1 do
    if j < link[i].skid_count then
      if link[i].skid[j].kind = ITEM & link[i].skid[j].seq = s then
        k := link[i].skid[j].key;
      end;
    end;
  end;
  if node_valid then
    if node_out.kind = ITEM & node_out.link = i & node_out.seq = s then
      k := node_out.key;
    end;
  end;
  if out_valid then
    if out_beat.has_single & out_beat.link = i & out_beat.seq = s then
      k := out_beat.key;
    end;
  end;
  return k;
end;

-- Last key at or before the close point of the last frame
function close_key(): key_t;
begin
  return key_of(stop_time + CLOSE_DELAY, NUM_LINKS - 1);
end;

function in_tree(i: link_t; s: seq_t): boolean;
begin
  for j: 0..SKID_DEPTH - 1 do
    if j < link[i].skid_count then
      if (link[i].skid[j].kind = ITEM | link[i].skid[j].kind = TOKEN)
         & link[i].skid[j].seq = s then
        return true;
      end;
    end;
  end;
  if node_valid then
    if (node_out.kind = ITEM | node_out.kind = TOKEN)
       & node_out.link = i & node_out.seq = s then
      return true;
    end;
  end;
  if out_valid then
    if out_beat.has_single & out_beat.link = i & out_beat.seq = s then
      return true;
    end;
  end;
  return false;
end;

function all_settled(): boolean;
begin
  for i: link_t do
    if link[i].fifo_count > 0 then
      return false;
    end;
    for s: seq_t do
      if s < link[i].singles_sent then
        if link[i].status[s] = IN_FLIGHT then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

procedure settle(i: link_t; s: seq_t; outcome: status_t);
begin
  assert link[i].status[s] = IN_FLIGHT "single released or counted twice";
  if outcome = LATE then
    assert !link[i].in_contract[s] "single from a link within its contract was late";
  end;
  link[i].status[s] := outcome;
  undefine link[i].waited[s];
  undefine link[i].in_contract[s];
  undefine link[i].far_token[s];
end;

startstate "enable"
begin
  choosing := 0;
  undefine input;
  now := 0;
  stopping := false;
  undefine stop_time;
  ended := false;
  undefine drain;
  stalls_left := STALLS;
  w_pub := 0;
  for d: 1..W_DELAY do
    w_pipe[d] := 0;
  end;
  node_valid := false;
  undefine node_out;
  out_valid := false;
  undefine out_beat;
  sorter_w := 0;
  sorter_last := 0;
  for i: link_t do
    link[i].singles_sent := 0;
    link[i].heartbeats_sent := 0;
    undefine link[i].previous;
    link[i].idle := 0;
    link[i].silent := false;
    link[i].lag := 0;
    link[i].lagging := false;
    link[i].fifo_count := 0;
    undefine link[i].fifo;
    link[i].skid_count := 0;
    undefine link[i].skid;
    undefine link[i].status;
    undefine link[i].waited;
    undefine link[i].in_contract;
    undefine link[i].far_token;
  end;
end;

ruleset i: link_t; c: choice_t do
  rule "link word"
    choosing = i & choice_allowed(i, c)
  ==>
  begin
    input[i] := c;
    choosing := choosing + 1;
  end;
end;

ruleset ready: boolean; stop: boolean do
  rule "cycle"
    choosing = NUM_LINKS
    & (!ready -> (out_valid & stalls_left > 0))
    & (stop -> (!stopping & input[0] = 0 & input[1] = 0))
    & (!stopping & now = CYCLE_LAST -> stop)
  ==>
  var
    out_free: boolean;
    pick: link_t;
    offer: array [link_t] of entry_t;
    skid_room: array [link_t] of boolean;
    skid_replace: array [link_t] of boolean;
    tail: 0..SKID_DEPTH;
    word: word_t;
    c: choice_t;
    k: key_t;
    c0: choice_t;
    c1: choice_t;
  begin
    c0 := input[0];
    c1 := input[1];
    choosing := 0;
    undefine input;
    if !ready then
      stalls_left := stalls_left - 1;
    end;
    -- W may stand still in a stall cycle, so the bound counts ready cycles
    if !stopping then
      assert time_of(w_pub) + HOLD_BOUND + STALLS - stalls_left >= now
        "watermark trails local time past the hold bound";
    end;

    -- Leaf offers and release timing, from the state at the start of the cycle
    for i: link_t do
      offer[i] := leaf_offer(i);
      skid_room[i] := link[i].skid_count < SKID_DEPTH;
      skid_replace[i] := skid_room[i];
      if !skid_room[i] then
        skid_replace[i] := link[i].skid[SKID_DEPTH - 1].kind = BOUND;
      end;
    end;
    for i: link_t do
      for s: seq_t do
        if s < link[i].singles_sent then
          if link[i].status[s] = IN_FLIGHT & link[i].in_contract[s] then
            k := tree_key(i, s);
            if k != KEY_DONE & isundefined(link[i].waited[s]) then
              if offer[1 - i].key > k then
                link[i].waited[s] := 0;
              end;
            end;
            -- waited counts the ready cycles since the other leaf offered a key above the single
            if !isundefined(link[i].waited[s]) & ready then
              assert link[i].waited[s] < RELEASE_BOUND "single not released within the bound";
              link[i].waited[s] := link[i].waited[s] + 1;
            end;
          end;
        end;
      end;
    end;

    -- Sorter
    out_free := !out_valid;
    if out_valid & ready then
      if out_beat.has_single then
        assert out_beat.key >= sorter_last "singles reach the sorter out of order";
        assert out_beat.key >= sorter_w "single reaches the sorter behind a watermark that covers it";
        sorter_last := out_beat.key;
        settle(out_beat.link, out_beat.seq, RELEASED);
      end;
      assert out_beat.w >= sorter_w "watermark at the sorter went back";
      sorter_w := out_beat.w;
      out_valid := false;
      undefine out_beat;
      out_free := true;
    end;

    -- Root
    -- In the last frame, a bound past the close point leaves W alone and a single past it is counted.
    if node_valid & out_free then
      switch node_out.kind
      case BOUND:
        if node_out.key > w_pub & (!stopping | node_out.key <= close_key()) then
          w_pub := node_out.key;
          out_valid := true;
          out_beat.has_single := false;
          out_beat.w := w_pub;
        end;
      case TOKEN:
        assert node_out.key <= w_pub "late token keyed above the published watermark";
        if link[node_out.link].far_token[node_out.seq] then
          settle(node_out.link, node_out.seq, RANGE);
        else
          settle(node_out.link, node_out.seq, LATE);
        end;
      case ITEM:
        if node_out.key < w_pub then
          settle(node_out.link, node_out.seq, LATE);
        elsif stopping & node_out.key > close_key() then
          settle(node_out.link, node_out.seq, RANGE);
        else
          w_pub := node_out.key;
          out_valid := true;
          out_beat.has_single := true;
          out_beat.key := node_out.key;
          out_beat.link := node_out.link;
          out_beat.seq := node_out.seq;
          out_beat.w := w_pub;
        end;
      case DONE:
        assert all_settled() "stream ended with a single still in the merge";
        ended := true;
        if w_pub < key_of(stop_time + CLOSE_DELAY + 1, 0) then
          w_pub := key_of(stop_time + CLOSE_DELAY + 1, 0);
          out_valid := true;
          out_beat.has_single := false;
          out_beat.w := w_pub;
        end;
      end;
      if stopping & !ended then
        assert w_pub <= close_key() "watermark passed the close point before every stream ended";
      end;
      node_valid := false;
      undefine node_out;
    end;

    -- Node
    -- An end of stream sorts after every key, so it leaves the node only when both inputs have ended.
    if !node_valid & link[0].skid_count > 0 & link[1].skid_count > 0 then
      if link[0].skid[0].kind != DONE & link[1].skid[0].kind != DONE then
        -- The 37-bit compare is exact only for keys less than 2^31 units apart, which CLAMP stands for
        assert link[0].skid[0].key < link[1].skid[0].key + CLAMP * NUM_LINKS
          & link[1].skid[0].key < link[0].skid[0].key + CLAMP * NUM_LINKS
          "node compares keys a half window or more apart";
      end;
      if link[0].skid[0].kind = DONE & link[1].skid[0].kind != DONE then
        pick := 1;
      elsif link[1].skid[0].kind = DONE then
        pick := 0;
      elsif entry_before(link[0].skid[0], 0, link[1].skid[0], 1) then
        pick := 0;
      else
        pick := 1;
      end;
      node_valid := true;
      node_out := link[pick].skid[0];
      for j: 0..SKID_DEPTH - 2 do
        link[pick].skid[j] := link[pick].skid[j + 1];
      end;
      undefine link[pick].skid[SKID_DEPTH - 1];
      link[pick].skid_count := link[pick].skid_count - 1;
    end;

    -- Leaves
    -- Anything but a single replaces a bound at the tail of the skid buffer, as in the node queues.
    for i: link_t do
      if offer[i].kind = ITEM & skid_room[i] | offer[i].kind != ITEM & skid_replace[i] then
        if offer[i].kind = TOKEN & stopping & link[i].fifo[0].time >= time_of(offer[i].key) + AHEAD_LIMIT then
          link[i].far_token[offer[i].seq] := true;
        end;
        tail := link[i].skid_count;
        if offer[i].kind != ITEM & tail > 0 then
          if link[i].skid[tail - 1].kind = BOUND then
            tail := tail - 1;
          end;
        end;
        link[i].skid[tail] := offer[i];
        link[i].skid_count := tail + 1;
        if link[i].fifo_count > 0
           & (offer[i].kind = ITEM | offer[i].kind = TOKEN | link[i].fifo[0].kind = HEARTBEAT) then
          for j: 0..FIFO_DEPTH - 2 do
            link[i].fifo[j] := link[i].fifo[j + 1];
          end;
          undefine link[i].fifo[FIFO_DEPTH - 1];
          link[i].fifo_count := link[i].fifo_count - 1;
        end;
      end;
    end;

    -- Ingress
    for i: link_t do
      if i = 0 then
        c := c0;
      else
        c := c1;
      end;
      if c != 0 then
        word.time := choice_time(c);
        if c > SPAN then
          word.kind := HEARTBEAT;
          word.seq := 0;
          link[i].heartbeats_sent := link[i].heartbeats_sent + 1;
        else
          word.kind := SINGLE;
          word.seq := link[i].singles_sent;
          link[i].status[word.seq] := IN_FLIGHT;
          link[i].in_contract[word.seq] := word.time + LATENESS >= now;
          link[i].far_token[word.seq] := false;
          link[i].singles_sent := link[i].singles_sent + 1;
        end;
        link[i].fifo[link[i].fifo_count] := word;
        link[i].fifo_count := link[i].fifo_count + 1;
        link[i].previous := word.time;
        link[i].idle := 0;
        link[i].silent := false;
        if word.time + LATENESS >= now then
          link[i].lagging := false;
        end;
      elsif !stopping & !link[i].silent then
        if link[i].idle < SILENT_TIMEOUT then
          link[i].idle := link[i].idle + 1;
        end;
        if link[i].idle = SILENT_TIMEOUT & link[i].fifo_count = 0 then
          link[i].silent := true;
          undefine link[i].idle;
        end;
      end;

      -- lagging after SILENT_TIMEOUT cycles behind and not silent
      if stopping | link[i].silent then
        link[i].lag := 0;
        link[i].lagging := false;
      elsif !behind(i) then
        link[i].lag := 0;
      elsif !link[i].lagging then
        link[i].lag := link[i].lag + 1;
        if link[i].lag = SILENT_TIMEOUT then
          link[i].lag := 0;
          link[i].lagging := true;
        end;
      end;
    end;

    -- Watermark back to the leaves
    for d: 0..W_DELAY - 2 do
      w_pipe[W_DELAY - d] := w_pipe[W_DELAY - d - 1];
    end;
    w_pipe[1] := w_pub;

    -- Drain after stop
    if stopping & !(ended & !out_valid) & ready then
      assert drain < DRAIN_BOUND "merge did not drain after stop";
      drain := drain + 1;
    end;

    -- Local time
    if stop then
      drain := 0;
      stopping := true;
      stop_time := now;
      for i: link_t do
        undefine link[i].previous;
        undefine link[i].idle;
        link[i].silent := false;
        link[i].lag := 0;
        link[i].lagging := false;
      end;
    elsif !stopping then
      now := now + 1;
    end;
  end;
end;

invariant "every single is released or in flight"
  forall i: link_t do
    forall s: seq_t do
      s < link[i].singles_sent ->
        (link[i].status[s] != IN_FLIGHT
         | in_tree(i, s)
         | exists j: 0..FIFO_DEPTH - 1 do
             j < link[i].fifo_count & link[i].fifo[j].kind = SINGLE & link[i].fifo[j].seq = s
           end)
    end
  end;
