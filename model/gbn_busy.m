-- Go-back-N with BUSY refusals and sessions between two nodes over a lossy link

const
  SEQ_N: 4;          -- sequence space (2 bits)
  WIN: 2;            -- frames outstanding per stream, at most SEQ_N / 2
  CHAN: 2;           -- frames in flight per direction
  MSGS_A: 5;         -- messages node 0 sends in all, enough to wrap SEQ_N
  MSGS_B: 0;         -- messages node 1 sends in all
  INC_N: 4;          -- incarnation values
  RST_N: 4;          -- restart count values
  RESETS: 1;         -- node resets in all
  DOWNS: 1;          -- peer-down or restart commands in all
  DOWNS_AT: 2;       -- node that restarts (2: either)
  LOSSES: 2;         -- frames lost, corrupted or truncated in all
  DUPS: 1;           -- frames duplicated in all
  BUSYS: 1;          -- BUSY refusals in all
  OVERRUNS: 0;       -- in-order frames dropped for a short response queue in all
  EPOCHS: 8;         -- ghost stream epochs, enough for the events above
  LIFE: 1;           -- acks a frame may fall behind before the switch must have dropped it
  HOLDS: 0;          -- data frames the switch may hold back while later frames pass

  -- Timed runs: a tick is one RTX_TIMEOUT interval. Frames in flight reach their receiver
  -- before the next tick unless the switch holds them, and a held frame is dropped after
  -- LIFE_T ticks. Timers expire at ticks, a node asks for its session and answers a wrong
  -- echo at most once per tick, and its restart count advances at most once per tick.
  TIMED: false;
  LIFE_T: 2;         -- ticks a held frame may live
  RECOVER_T: 4;      -- ticks within which a reset node is back in session

  -- Behaviour switches; each one off gives a counterexample.
  ANSWER_NEWER: false; -- a newly recorded peer session is answered with a control frame
  ASK_BIT: true;       -- a frame sent while the sender's session is down asks for an answer
  RST_START: 0;        -- restart count of node 1 at the start
  SPLIT_CMP: true;     -- incarnation and restart count are compared as serials of their own
  BUSY_HOLD: true;     -- after BUSY(k) no gap NAK until frame k arrives again
  ACK_WINDOW: true;    -- acks outside the sender's outstanding window are ignored
  SPACING: true;       -- a restart within the tick of the last advance waits for the next tick
  FLOOR_NEWER: true;   -- ghost: recording a newer session abandons the old receive stream
  OVERRUN_NAK_EVERY: true;  -- an in-order frame that overran is NAKed at every arrival

type
  node_t: 0..1;
  seq_t: 0..SEQ_N-1;
  sess_t: 0..INC_N*RST_N-1;
  inc_t: 0..INC_N-1;
  rst_t: 0..RST_N-1;
  epoch_t: 0..EPOCHS;
  idx_t: 0..MSGS_A;
  count_t: 0..MSGS_A;
  fill_t: 0..CHAN;
  ack_e: enum { AckAck, AckNak, AckBusy };
  verdict_e: enum { Whole, Refused, Overran };

  frame_t: record
    ctrl: boolean;
    ask: boolean;
    src_sess: sess_t;
    echo_valid: boolean;
    echo_sess: sess_t;
    seq: seq_t;
    ack_kind: ack_e;
    ack_seq: seq_t;
    g_epoch: epoch_t;     -- ghost: sender stream epoch
    g_idx: idx_t;         -- ghost: message index within the epoch
    g_ack_stamp: idx_t;   -- ghost: deliveries at the sender when stamped
    g_busies: 0..BUSYS;   -- ghost: BUSY answers of the sender when stamped
    g_rcv_restarts: 0..DOWNS+RESETS;  -- ghost: restarts of the receiver when sent
    held: boolean;        -- the switch holds it back
    age: 0..LIFE_T;       -- ticks in flight
  end;

  chan_t: record
    fill: fill_t;
    slot: array [0..CHAN-1] of frame_t;
  end;

  node_s: record
    -- session
    inc: inc_t;
    rst: rst_t;
    peer_valid: boolean;
    peer_sess: sess_t;
    up: boolean;
    answer: boolean;
    -- send stream
    base: seq_t;
    nxt: seq_t;
    snd: seq_t;
    busy_wait: boolean;
    queued: count_t;
    g_epoch: epoch_t;
    g_base_idx: idx_t;
    -- receive stream
    expect: seq_t;
    nak_sent: boolean;
    busy_hold: boolean;
    ack_kind: ack_e;
    ack_pending: boolean;
    g_rx_epoch: epoch_t;  -- ghost: epoch of the last delivery
    g_rx_next: idx_t;     -- ghost: next index expected in that epoch
    g_rx_floor: epoch_t;  -- ghost: sender epochs below this are abandoned
    g_rx_count: idx_t;    -- ghost: deliveries in all
    g_busies: 0..BUSYS;   -- ghost: BUSY answers in all
    g_wait_busies: 0..BUSYS;  -- ghost: BUSY answers known when the backoff started
    g_overran: boolean;   -- ghost: the expected frame overran and has not been taken since
    -- pacing within a tick
    spaced: boolean;      -- the restart count advanced in this tick
    pending: boolean;     -- a restart waits for the next tick
    asked: boolean;       -- a session request went out in this tick
    answered: boolean;    -- a wrong echo was answered in this tick
    g_recover: 0..RECOVER_T+1;  -- ghost: ticks since this node's reset without the session up
    g_recovering: boolean;
    g_restarts: 0..DOWNS+RESETS;  -- ghost: restarts and resets of this node
  end;

var
  node: array [node_t] of node_s;
  chan: array [node_t] of chan_t;   -- chan[n] carries frames sent by node n
  resets_left: 0..RESETS;
  downs_left: 0..DOWNS;
  losses_left: 0..LOSSES;
  dups_left: 0..DUPS;
  busys_left: 0..BUSYS;
  overruns_left: 0..OVERRUNS;
  holds_left: 0..HOLDS;

-- serial arithmetic
function seq_off(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ_N - b) % SEQ_N;
end;

function seq_inc(a: seq_t): seq_t;
begin
  return (a + 1) % SEQ_N;
end;

function sess_newer(a: sess_t; b: sess_t): boolean;
var d: sess_t;
var di: inc_t;
var dr: rst_t;
begin
  if SPLIT_CMP then
    di := (a / RST_N + INC_N - b / RST_N) % INC_N;
    dr := (a % RST_N + RST_N - b % RST_N) % RST_N;
    return (di != 0 & di < INC_N / 2) | (di = 0 & dr != 0 & dr < RST_N / 2);
  end;
  d := (a + INC_N * RST_N - b) % (INC_N * RST_N);
  return d != 0 & d < (INC_N * RST_N) / 2;
end;

function own_sess(n: node_t): sess_t;
begin
  return node[n].inc * RST_N + node[n].rst;
end;

function msgs_max(n: node_t): count_t;
begin
  if n = 0 then return MSGS_A; else return MSGS_B; end;
end;

function outstanding(n: node_t): seq_t;
begin
  return seq_off(node[n].nxt, node[n].base);
end;

-- stream resets
procedure reset_rx(n: node_t);
begin
  node[n].expect := 0;
  node[n].nak_sent := false;
  node[n].busy_hold := false;
  node[n].ack_kind := AckAck;
  node[n].ack_pending := false;
  node[n].g_overran := false;
end;

procedure reset_tx(n: node_t);
begin
  -- outstanding frames are abandoned; their requests end by deadline
  node[n].base := 0;
  node[n].nxt := 0;
  node[n].snd := 0;
  node[n].busy_wait := false;
  assert node[n].g_epoch < EPOCHS "epoch budget too small";
  node[n].g_epoch := node[n].g_epoch + 1;
  node[n].g_base_idx := 0;
end;

-- channel
procedure push(n: node_t; f: frame_t);
begin
  assert chan[n].fill < CHAN;
  chan[n].slot[chan[n].fill] := f;
  chan[n].fill := chan[n].fill + 1;
end;

procedure remove(n: node_t; i: fill_t);
begin
  for j: 0..CHAN-1 do
    if j >= i & j + 1 < chan[n].fill then
      chan[n].slot[j] := chan[n].slot[j + 1];
    end;
  end;
  chan[n].fill := chan[n].fill - 1;
  undefine chan[n].slot[chan[n].fill];
end;

-- Only control frames may be overtaken, because the switch may hold acks back. A frame
-- whose ack has fallen more than LIFE frames behind its sender's receive stream has
-- outlived the switch and can only be lost.
function deliverable(n: node_t; i: fill_t): boolean;
begin
  if i >= chan[n].fill then return false; end;
  if node[n].g_rx_count > chan[n].slot[i].g_ack_stamp + LIFE & !TIMED then
    return false;
  end;
  if chan[n].slot[i].held then return true; end;
  for j: 0..CHAN-1 do
    if j < i & !chan[n].slot[j].ctrl & !chan[n].slot[j].held then return false; end;
  end;
  return true;
end;

-- slot 0 of every frame carries sessions and this node's receive ack
procedure stamp(n: node_t; var f: frame_t);
begin
  f.src_sess := own_sess(n);
  f.ask := !node[n].up;
  f.echo_valid := node[n].peer_valid;
  if node[n].peer_valid then
    f.echo_sess := node[n].peer_sess;
  else
    undefine f.echo_sess;
  end;
  f.ack_kind := node[n].ack_kind;
  f.ack_seq := node[n].expect;
  f.g_ack_stamp := node[n].g_rx_count;
  f.g_busies := node[n].g_busies;
  f.held := false;
  f.age := 0;
  f.g_epoch := node[n].g_epoch;
  f.g_rcv_restarts := node[1 - n].g_restarts;
  -- NAK and BUSY are sent once, then the stream reports ACK with the same number
  node[n].ack_kind := AckAck;
  node[n].ack_pending := false;
end;

procedure send_data(n: node_t);
var f: frame_t;
begin
  undefine f;
  f.ctrl := false;
  f.seq := node[n].snd;
  f.g_epoch := node[n].g_epoch;
  f.g_idx := node[n].g_base_idx + seq_off(node[n].snd, node[n].base);
  stamp(n, f);
  push(n, f);
  node[n].snd := seq_inc(node[n].snd);
end;

procedure send_ctrl(n: node_t);
var f: frame_t;
begin
  undefine f;
  f.ctrl := true;
  stamp(n, f);
  push(n, f);
  if TIMED then
    if node[n].answer then node[n].answered := true; end;
    if !node[n].up then node[n].asked := true; end;
  end;
  node[n].answer := false;
end;

-- sender side of an incoming ack
procedure take_ack(n: node_t; kind: ack_e; a: seq_t; g_busies: 0..BUSYS);
var off: seq_t;
var out: seq_t;
begin
  off := seq_off(a, node[n].base);
  out := outstanding(n);
  if !ACK_WINDOW | off <= out then
    if off > 0 then
      -- frames below a are freed, so the receiver must hold them
      assert node[1 - n].g_rx_epoch = node[n].g_epoch
           & node[1 - n].g_rx_next >= node[n].g_base_idx + off
           "ack freed a frame that was never received";
      node[n].g_base_idx := node[n].g_base_idx + off;
      if seq_off(node[n].snd, node[n].base) < off then
        node[n].snd := a;
      end;
      node[n].base := a;
    end;
    if kind = AckNak & off < out then
      -- a NAK stamped after the BUSY that started this backoff must not end it
      assert !(node[n].busy_wait & node[n].snd = a
               & g_busies >= node[n].g_wait_busies) "gap NAK cut a BUSY backoff short";
      node[n].snd := a;
    elsif kind = AckBusy & off < out then
      node[n].snd := a;
      node[n].busy_wait := true;
      node[n].g_wait_busies := g_busies;
    end;
  end;
end;

-- receiver side of a data frame in a current session
procedure take_data(n: node_t; f: frame_t; verdict: verdict_e);
var off: seq_t;
begin
  off := seq_off(f.seq, node[n].expect);
  if off = 0 & verdict = Overran then
    -- only response frames overrun, and a response stream is never held by BUSY
    assert !node[n].busy_hold "overrun on a stream held by BUSY";
    node[n].g_overran := true;
    if OVERRUN_NAK_EVERY | !node[n].nak_sent then
      node[n].nak_sent := true;
      node[n].ack_kind := AckNak;
      node[n].ack_pending := true;
    end;
  elsif off = 0 then
    node[n].busy_hold := false;
    if verdict = Refused then
      node[n].ack_kind := AckBusy;
      node[n].busy_hold := BUSY_HOLD;
      node[n].g_busies := node[n].g_busies + 1;
    else
      assert f.g_epoch >= node[n].g_rx_floor "delivered from an abandoned session";
      assert f.g_rcv_restarts = node[n].g_restarts "delivered a frame sent before the receiver restarted";
      assert f.g_epoch >= node[n].g_rx_epoch "delivered from an older stream";
      if f.g_epoch = node[n].g_rx_epoch then
        assert f.g_idx = node[n].g_rx_next "lost, duplicated or reordered delivery";
      else
        assert f.g_idx = 0 "new stream did not start at its first message";
      end;
      node[n].g_rx_epoch := f.g_epoch;
      node[n].g_rx_next := f.g_idx + 1;
      node[n].g_rx_count := node[n].g_rx_count + 1;
      node[n].expect := seq_inc(node[n].expect);
      node[n].nak_sent := false;
      node[n].ack_kind := AckAck;
      node[n].g_overran := false;
    end;
    node[n].ack_pending := true;
  elsif off < SEQ_N / 2 then
    -- gap
    if !node[n].nak_sent & !node[n].busy_hold then
      node[n].nak_sent := true;
      node[n].ack_kind := AckNak;
      node[n].ack_pending := true;
    end;
  else
    -- duplicate, acknowledged again
    node[n].ack_pending := true;
  end;
end;

-- rx of node n takes the head-eligible frame i sent by the other node
procedure receive(n: node_t; i: fill_t; verdict: verdict_e);
var f: frame_t;
var p: node_t;
begin
  p := 1 - n;
  f := chan[p].slot[i];
  remove(p, i);

  -- source session
  if node[n].peer_valid & sess_newer(node[n].peer_sess, f.src_sess) then
    return;
  end;
  -- A session that differs and is not older counts as newer, half-way jumps included.
  if !node[n].peer_valid | f.src_sess != node[n].peer_sess then
    -- The send stream is empty at a first session; the reset only moves the ghost epoch.
    reset_tx(n);
    reset_rx(n);
    if FLOOR_NEWER & node[n].peer_valid & f.g_epoch > node[n].g_rx_floor then
      node[n].g_rx_floor := f.g_epoch;
    end;
    node[n].peer_valid := true;
    node[n].peer_sess := f.src_sess;
    if ANSWER_NEWER then
      node[n].answer := true;
    end;
  end;

  -- echoed session
  if !f.echo_valid | f.echo_sess != own_sess(n) then
    node[n].answer := true;
    return;
  end;
  node[n].up := true;
  if ASK_BIT & f.ask then
    node[n].answer := true;
  end;

  take_ack(n, f.ack_kind, f.ack_seq, f.g_busies);
  if !f.ctrl then
    take_data(n, f, verdict);
  end;
end;

procedure restart(n: node_t);
begin
  node[n].rst := (node[n].rst + 1) % RST_N;
  node[n].up := false;
  node[n].spaced := true;
  node[n].pending := false;
  node[n].g_restarts := node[n].g_restarts + 1;
  reset_rx(n);
  reset_tx(n);
  -- In timed runs the peer may keep sending in its stream long after this restart without
  -- learning of it; the restart check above covers what this node abandoned.
  if !TIMED then
    node[n].g_rx_floor := node[1 - n].g_epoch + 1;
  end;
end;

-- A node sends what it owes within the tick: answers, asks, acknowledgements, replays and
-- frames its window allows, as tx does when nothing else holds it up.
function owes(n: node_t): boolean;
begin
  return (node[n].answer & !node[n].answered) | node[n].ack_pending
       | (!node[n].up & node[n].queued > 0 & !node[n].asked)
       | (node[n].up & !node[n].busy_wait
          & (node[n].snd != node[n].nxt | (node[n].queued > 0 & outstanding(n) < WIN)));
end;

function both_up(r: node_t): boolean;
begin
  return node[r].up & node[r].peer_valid & node[r].peer_sess = own_sess(1 - r)
       & node[1 - r].up & node[1 - r].peer_valid & node[1 - r].peer_sess = own_sess(r);
end;

function in_flight(n: node_t): boolean;
begin
  for i: 0..CHAN-1 do
    if i < chan[n].fill & !chan[n].slot[i].held then return true; end;
  end;
  return false;
end;

-- one RTX_TIMEOUT interval passes
procedure tick();
begin
  for n: node_t do
    -- held frames age and die at the end of their lifetime
    for k: 0..CHAN-1 do
      if CHAN-1-k < chan[n].fill then
        if chan[n].slot[CHAN-1-k].age = LIFE_T then
          remove(n, CHAN-1-k);
        else
          chan[n].slot[CHAN-1-k].age := chan[n].slot[CHAN-1-k].age + 1;
        end;
      end;
    end;
    node[n].spaced := false;
    node[n].asked := false;
    node[n].answered := false;
    if node[n].base != node[n].nxt then
      node[n].snd := node[n].base;
      node[n].busy_wait := false;
    end;
    if node[n].pending then
      restart(n);
    end;
    -- the NAK of an overrun brings the frame again within the interval
    assert !node[n].g_overran "an overrun frame waited for the retransmit timer";
    if node[n].g_recovering then
      if both_up(n) | (node[0].queued = 0 & node[1].queued = 0) then
        node[n].g_recovering := false;
      else
        node[n].g_recover := node[n].g_recover + 1;
      end;
    end;
  end;
end;

-- rules

rule "tick"
  TIMED & !in_flight(0) & !in_flight(1) & !owes(0) & !owes(1)
==>
  tick();
end;

ruleset n: node_t do

  rule "send new frame"
    node[n].up & node[n].queued > 0 & !node[n].busy_wait
    & node[n].snd = node[n].nxt & outstanding(n) < WIN & chan[n].fill < CHAN
  ==>
    node[n].queued := node[n].queued - 1;
    node[n].nxt := seq_inc(node[n].nxt);
    send_data(n);
  end;

  rule "resend frame"
    node[n].up & !node[n].busy_wait & node[n].snd != node[n].nxt & chan[n].fill < CHAN
  ==>
    send_data(n);
  end;

  rule "retransmit timer"
    !TIMED & node[n].base != node[n].nxt
  ==>
    node[n].snd := node[n].base;
    node[n].busy_wait := false;
  end;

  rule "busy backoff ends"
    node[n].busy_wait
  ==>
    node[n].busy_wait := false;
  end;

  rule "send control frame"
    chan[n].fill < CHAN
    & ((node[n].answer & !node[n].answered) | node[n].ack_pending
       | (!node[n].up & node[n].queued > 0 & !node[n].asked))
  ==>
    send_ctrl(n);
  end;

  rule "peer down or restart command"
    downs_left > 0 & (DOWNS_AT = 2 | DOWNS_AT = n)
  ==>
    downs_left := downs_left - 1;
    if TIMED & SPACING & node[n].spaced then
      node[n].pending := true;
    else
      restart(n);
    end;
  end;

  rule "node reset"
    resets_left > 0
  ==>
    resets_left := resets_left - 1;
    node[n].inc := (node[n].inc + 1) % INC_N;
    node[n].rst := 0;
    node[n].peer_valid := false;
    undefine node[n].peer_sess;
    node[n].up := false;
    node[n].answer := false;
    node[n].spaced := false;
    node[n].pending := false;
    node[n].asked := false;
    node[n].answered := false;
    node[n].g_restarts := node[n].g_restarts + 1;
    node[n].g_recover := 0;
    node[n].g_recovering := TIMED;
    reset_rx(n);
    reset_tx(n);
    node[n].g_rx_floor := node[1 - n].g_epoch + 1;
  end;

  ruleset i: fill_t do
    rule "receive frame"
      deliverable(1 - n, i)
    ==>
      receive(n, i, Whole);
    end;

    rule "receive frame, refuse busy"
      busys_left > 0 & deliverable(1 - n, i) & !chan[1 - n].slot[i].ctrl
    ==>
      busys_left := busys_left - 1;
      receive(n, i, Refused);
    end;

    -- Overruns are spent only on the expected frame, because a gap or duplicate that
    -- overran is answered like a whole one.
    rule "receive frame, overrun"
      overruns_left > 0 & deliverable(1 - n, i) & !chan[1 - n].slot[i].ctrl
      & chan[1 - n].slot[i].seq = node[n].expect
    ==>
      overruns_left := overruns_left - 1;
      receive(n, i, Overran);
    end;

    rule "lose frame"
      losses_left > 0 & i < chan[n].fill
    ==>
      losses_left := losses_left - 1;
      remove(n, i);
    end;

    -- an expired frame is dropped by the switch and costs no loss
    rule "expire frame"
      i < chan[n].fill & !deliverable(n, i) & (i = 0 | chan[n].slot[0].ctrl)
    ==>
      remove(n, i);
    end;

    rule "duplicate frame"
      dups_left > 0 & i < chan[n].fill & chan[n].fill < CHAN
    ==>
      dups_left := dups_left - 1;
      push(n, chan[n].slot[i]);
      chan[n].slot[chan[n].fill - 1].held := false;
    end;

    rule "switch holds frame"
      holds_left > 0 & i < chan[n].fill & !chan[n].slot[i].ctrl & !chan[n].slot[i].held
    ==>
      holds_left := holds_left - 1;
      chan[n].slot[i].held := true;
    end;
  end;

end;

startstate
begin
  -- overruns belong to the response class and BUSY to the request class
  assert OVERRUNS = 0 | BUSYS = 0 "one stream class per run";
  for n: node_t do
    undefine node[n];
    node[n].inc := 0;
    node[n].rst := (n = 1) ? RST_START : 0;
    node[n].peer_valid := false;
    node[n].up := false;
    node[n].answer := false;
    node[n].queued := msgs_max(n);
    node[n].g_epoch := 0;
    reset_rx(n);
    reset_tx(n);
    node[n].g_rx_epoch := 0;
    node[n].g_rx_next := 0;
    node[n].g_rx_floor := 0;
    node[n].g_rx_count := 0;
    node[n].g_busies := 0;
    node[n].g_wait_busies := 0;
    node[n].spaced := false;
    node[n].pending := false;
    node[n].asked := false;
    node[n].answered := false;
    node[n].g_recover := 0;
    node[n].g_recovering := false;
    node[n].g_restarts := 0;
    chan[n].fill := 0;
    undefine chan[n].slot;
  end;
  resets_left := RESETS;
  downs_left := DOWNS;
  losses_left := LOSSES;
  dups_left := DUPS;
  busys_left := BUSYS;
  overruns_left := OVERRUNS;
  holds_left := HOLDS;
end;

-- properties

invariant "stream state in range"
  forall n: node_t do
    outstanding(n) <= WIN
    & seq_off(node[n].snd, node[n].base) <= outstanding(n)
  end;

invariant "back in session within RECOVER_T ticks of a reset"
  forall n: node_t do
    node[n].g_recover <= RECOVER_T
  end;

invariant "no sequenced frame before the session is up"
  forall n: node_t do
    node[n].base != node[n].nxt -> node[n].up
  end;

liveness "every message is sent and acknowledged"
  forall n: node_t do
    node[n].queued = 0 & node[n].base = node[n].nxt
  end;
