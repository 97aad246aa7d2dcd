-- Receive pipeline of the stream acceptance, cycle by cycle, two peers on one MAC

const
  SEQ_N: 4;          -- sequence space (2 bits)
  PEERS: 2;          -- source peers, each with a request and a response stream
  READ_STAGE: 1;     -- stage that reads the stream table for a frame's first beat
  WRITE_STAGE: 2;    -- stage that decides a frame at its last beat and writes the table
  LONG_FRAMES: false;  -- frames of two beats as well as one
  REQ_FRAMES: true;  -- request frames on the wire
  RSP_FRAMES: true;  -- response frames on the wire

  -- Behaviour switches; each one off gives a counterexample.
  BYPASS: true;      -- the header read sees the decision being written in the same cycle
  BYPASS_CLASS: true;  -- the bypass compares the class as well as the peer
  RECHECK: false;    -- the decision classifies the frame again from the table
  SET_WINS: true;    -- new acknowledgement news in the cycle of ack_sent stays pending
  OVERRUN_NAK_EVERY: true;  -- an in-order frame that overran is NAKed at every arrival

type
  seq_t: 0..SEQ_N-1;
  peer_t: scalarset(PEERS);
  class_t: enum { Req, Rsp };
  stage_t: 1..WRITE_STAGE;
  order_e: enum { Take, Dup, Gap };
  kind_e: enum { Ack, Nak, Busy };

  beat_t: record
    valid: boolean;
    src: peer_t;
    class: class_t;
    seq: seq_t;
    first: boolean;
    last: boolean;
    good: boolean;     -- on the last beat: FCS and element CRCs good, no early end
    rsv_ok: boolean;   -- on the last beat: every element got its reservation
    overrun: boolean;  -- on the last beat: the response queue was short for an element
    order: order_e;    -- set at READ_STAGE on the first beat, carried to the last
  end;

  stream_t: record
    expect: seq_t;
    nak_sent: boolean;
    busy_hold: boolean;
    pending: boolean;
    kind: kind_e;
  end;

var
  pipe: array [stage_t] of beat_t;
  table: array [peer_t] of array [class_t] of stream_t;
  open: boolean;           -- a frame is arriving on the MAC
  open_src: peer_t;
  open_class: class_t;
  open_seq: seq_t;
  frame_order: order_e;    -- order of the frame between its first and last beat
  ref_expect: array [peer_t] of array [class_t] of seq_t;  -- reference: frames accepted so far

function seq_off(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ_N - b) % SEQ_N;
end;

function classify(s: seq_t; e: seq_t): order_e;
var off: seq_t;
begin
  off := seq_off(s, e);
  if off = 0 then return Take;
  elsif off < SEQ_N / 2 then return Gap;
  else return Dup;
  end;
end;

procedure clear_beat(var b: beat_t);
begin
  undefine b;
  b.valid := false;
end;

-- outcomes a frame of this class can end with
function outcome_ok(class: class_t; good: boolean; rsv: boolean; over: boolean): boolean;
begin
  if class = Req then
    -- a bad frame behaves the same with or without reservations
    return REQ_FRAMES & !over & (good | rsv);
  else
    -- responses reserve nothing, and a bad frame is dropped whether or not it overran
    return RSP_FRAMES & rsv & (!over | good);
  end;
end;

-- One clock: decide at WRITE_STAGE, read at READ_STAGE, shift, take the new beat.
procedure clock(in_valid: boolean; in_first: boolean; in_src: peer_t; in_class: class_t;
                in_seq: seq_t; in_last: boolean; in_good: boolean; in_rsv: boolean;
                in_over: boolean; sent: boolean; sent_src: peer_t);
var w: beat_t;
var next_table: array [peer_t] of array [class_t] of stream_t;
var accept: boolean;
var news: boolean;
var order: order_e;
var e: seq_t;
var b: beat_t;
begin
  w := pipe[WRITE_STAGE];
  accept := false;
  news := false;

  -- tx samples the acknowledgements of one peer, both classes, and clears their news
  next_table := table;
  if sent then
    for c: class_t do
      next_table[sent_src][c].pending := false;
      next_table[sent_src][c].kind := Ack;
    end;
  end;

  -- frame decision at the last beat
  if w.valid & w.last then
    alias t: next_table[w.src][w.class]; old: table[w.src][w.class];
          ref: ref_expect[w.src][w.class] do
      if RECHECK then
        order := classify(w.seq, old.expect);
      else
        order := w.order;
      end;

      -- reads issue early only for frames classed Take at the header
      assert !(order = Take & w.order != Take & w.good) "reads of a taken frame were not issued early";
      accept := order = Take & w.good & w.rsv_ok & !w.overrun;
      assert !accept | w.seq = ref "frame accepted twice or out of order";
      assert accept | !(w.good & w.rsv_ok & !w.overrun & w.seq = ref) "good in-order frame dropped";

      if accept then
        t.expect := (old.expect + 1) % SEQ_N;
        t.nak_sent := false;
        t.busy_hold := false;
        t.kind := Ack;
        news := true;
        ref := (ref + 1) % SEQ_N;
      elsif w.good & order = Take & !w.rsv_ok then
        t.busy_hold := true;
        t.kind := Busy;
        news := true;
      elsif w.good & order = Take & w.overrun then
        if OVERRUN_NAK_EVERY | !old.nak_sent then
          t.nak_sent := true;
          t.kind := Nak;
          news := true;
        end;
      elsif w.good & order = Gap then
        if !old.nak_sent & !old.busy_hold then
          assert seq_off(w.seq, ref) != 0 "NAK for the expected frame";
          t.nak_sent := true;
          t.kind := Nak;
          news := true;
        end;
      elsif w.good & order = Dup then
        news := true;
      end;

      if news & (SET_WINS | !(sent & sent_src = w.src)) then
        t.pending := true;
      end;
      if news & w.good then
        assert t.pending "acknowledgement news lost";
      end;
      if w.good & order = Take & w.overrun then
        assert t.pending & t.kind = Nak "in-order frame overran without a NAK pending";
      end;
    end;
  end;

  -- header read, with the decision of this cycle bypassed
  b := pipe[READ_STAGE];
  if b.valid & b.first then
    e := table[b.src][b.class].expect;
    if BYPASS & accept & w.src = b.src & (w.class = b.class | !BYPASS_CLASS) then
      e := next_table[w.src][w.class].expect;
    end;
    frame_order := classify(b.seq, e);
  end;
  if b.valid & b.last then
    pipe[READ_STAGE].order := frame_order;
    undefine frame_order;
  elsif b.valid then
    -- past the read, only a last beat carries anything
    clear_beat(pipe[READ_STAGE]);
    pipe[READ_STAGE].valid := true;
    pipe[READ_STAGE].last := false;
  end;

  -- shift
  for s: stage_t do
    if WRITE_STAGE + 1 - s > 1 then
      pipe[WRITE_STAGE + 1 - s] := pipe[WRITE_STAGE - s];
    end;
  end;
  clear_beat(pipe[1]);
  if in_valid then
    pipe[1].valid := true;
    pipe[1].first := in_first;
    pipe[1].last := in_last;
    if in_first | in_last then
      pipe[1].src := in_src;
      pipe[1].class := in_class;
      pipe[1].seq := in_seq;
    end;
    if in_last then
      pipe[1].good := in_good;
      pipe[1].rsv_ok := in_rsv;
      pipe[1].overrun := in_over;
    end;
  end;

  table := next_table;
end;

-- input: idle, first beat of a new frame, or the last beat of the open frame. One-beat
-- frames are the worst case, because a longer frame only puts more time between its
-- header and its decision. A beat without a sample names the beat's own peer as sent_src,
-- so that the no-sample cycle is fired once and not once per peer.

ruleset sent: boolean; sent_src: peer_t do

  rule "idle cycle"
    !open
  ==>
    clock(false, false, sent_src, Req, 0, false, false, false, false, sent, sent_src);
  end;

  ruleset src: peer_t; class: class_t; seq: seq_t; last: boolean; good: boolean;
          rsv: boolean; over: boolean do
    rule "first beat"
      !open & outcome_ok(class, good, rsv, over)
      & (last | (LONG_FRAMES & good & rsv & !over)) & (sent | sent_src = src)
    ==>
      clock(true, true, src, class, seq, last, good, rsv, over, sent, sent_src);
      if !last then
        open := true;
        open_src := src;
        open_class := class;
        open_seq := seq;
      end;
    end;
  end;

  ruleset last: boolean; good: boolean; rsv: boolean; over: boolean do
    rule "next beat"
      open & last & outcome_ok(open_class, good, rsv, over) & (sent | sent_src = open_src)
    ==>
      clock(true, false, open_src, open_class, open_seq, last, good, rsv, over, sent, sent_src);
      open := false;
      undefine open_src;
      undefine open_class;
      undefine open_seq;
    end;
  end;

end;

startstate
begin
  assert READ_STAGE < WRITE_STAGE "the header must be read before the decision stage";
  for s: stage_t do
    clear_beat(pipe[s]);
  end;
  for p: peer_t do
    for c: class_t do
      table[p][c].expect := 0;
      table[p][c].nak_sent := false;
      table[p][c].busy_hold := false;
      table[p][c].pending := false;
      table[p][c].kind := Ack;
      ref_expect[p][c] := 0;
    end;
  end;
  open := false;
  undefine open_src;
  undefine open_class;
  undefine open_seq;
  undefine frame_order;
end;

invariant "table follows the reference"
  forall p: peer_t do forall c: class_t do
    table[p][c].expect = ref_expect[p][c]
  end end;

invariant "BUSY only on a held request stream"
  forall p: peer_t do forall c: class_t do
    table[p][c].kind = Busy -> (c = Req & table[p][c].busy_hold)
  end end;
