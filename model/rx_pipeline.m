-- Receive pipeline of the stream acceptance, cycle by cycle, two sources on one MAC

const
  SEQ_N: 4;          -- sequence space (2 bits)
  SRCS: 2;           -- (source, class) streams seen on the wire
  READ_STAGE: 1;     -- stage that reads the stream table for a frame's first beat
  WRITE_STAGE: 2;    -- stage that decides a frame at its last beat and writes the table
  LONG_FRAMES: false;  -- frames of two beats as well as one

  -- Behaviour switches; each one off gives a counterexample.
  BYPASS: true;      -- the header read sees the decision being written in the same cycle
  RECHECK: false;    -- the decision classifies the frame again from the table
  SET_WINS: true;    -- new acknowledgement news in the cycle of ack_sent stays pending

type
  seq_t: 0..SEQ_N-1;
  src_t: scalarset(SRCS);
  stage_t: 1..WRITE_STAGE;
  class_e: enum { Take, Dup, Gap };

  beat_t: record
    valid: boolean;
    src: src_t;
    seq: seq_t;
    first: boolean;
    last: boolean;
    good: boolean;     -- on the last beat: FCS and element CRCs good, no early end
    rsv_ok: boolean;   -- on the last beat: every element got its reservation
    cls: class_e;      -- set at READ_STAGE on the first beat, carried to the last
  end;

  stream_t: record
    expect: seq_t;
    nak_sent: boolean;
    busy_hold: boolean;
    pending: boolean;
  end;

var
  pipe: array [stage_t] of beat_t;
  table: array [src_t] of stream_t;
  open: boolean;           -- a frame is arriving on the MAC
  open_src: src_t;
  open_seq: seq_t;
  frame_cls: class_e;      -- class of the frame between its first and last beat
  ref_expect: array [src_t] of seq_t;   -- reference: in-order frames accepted so far

function seq_off(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ_N - b) % SEQ_N;
end;

function classify(s: seq_t; e: seq_t): class_e;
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

-- One clock: decide at WRITE_STAGE, read at READ_STAGE, shift, take the new beat.
procedure clock(in_valid: boolean; in_first: boolean; in_src: src_t; in_seq: seq_t;
                in_last: boolean; in_good: boolean; in_rsv: boolean;
                sent: boolean; sent_src: src_t);
var w: beat_t;
var next_table: array [src_t] of stream_t;
var accept: boolean;
var news: boolean;
var cls: class_e;
var e: seq_t;
var b: beat_t;
begin
  next_table := table;
  accept := false;
  news := false;
  w := pipe[WRITE_STAGE];

  -- tx samples the ack state of one source and clears its pending bit; the kind (NAK
  -- or BUSY once, then ACK) follows the same priority and is left out
  if sent then
    next_table[sent_src].pending := false;
  end;

  -- frame decision at the last beat
  if w.valid & w.last then
    alias t: next_table[w.src] do
      if RECHECK then
        cls := classify(w.seq, table[w.src].expect);
      else
        cls := w.cls;
      end;
      -- reads issue early only for frames classed Take at the header
      assert !(cls = Take & w.cls != Take & w.good) "reads of a taken frame were not issued early";
      accept := cls = Take & w.good & w.rsv_ok;
      assert !accept | w.seq = ref_expect[w.src] "frame accepted twice or out of order";
      assert accept | !(w.good & w.rsv_ok & w.seq = ref_expect[w.src])
             "good in-order frame dropped";
      if accept then
        t.expect := (table[w.src].expect + 1) % SEQ_N;
        t.nak_sent := false;
        t.busy_hold := false;
        news := true;
        ref_expect[w.src] := (ref_expect[w.src] + 1) % SEQ_N;
      elsif w.good & cls = Take & !w.rsv_ok then
        t.busy_hold := true;
        news := true;
      elsif w.good & cls = Gap then
        if !table[w.src].nak_sent & !table[w.src].busy_hold then
          assert seq_off(w.seq, ref_expect[w.src]) != 0 "NAK for the expected frame";
          t.nak_sent := true;
          news := true;
        end;
      elsif w.good & cls = Dup then
        news := true;
      end;
      if news & (SET_WINS | !(sent & sent_src = w.src)) then
        t.pending := true;
      end;
      if news & w.good then
        assert t.pending "acknowledgement news lost";
      end;
    end;
  end;

  -- header read, with the decision of this cycle bypassed
  b := pipe[READ_STAGE];
  if b.valid & b.first then
    e := table[b.src].expect;
    if BYPASS & accept & w.src = b.src then
      e := next_table[b.src].expect;
    end;
    frame_cls := classify(b.seq, e);
  end;
  if b.valid & b.last then
    pipe[READ_STAGE].cls := frame_cls;
    undefine frame_cls;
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
      pipe[1].seq := in_seq;
    end;
    if in_last then
      pipe[1].good := in_good;
      pipe[1].rsv_ok := in_rsv;
    end;
  end;

  table := next_table;
end;

-- input: idle, first beat of a new frame, or the last beat of the open frame. One-beat
-- frames are the worst case, because a longer frame only puts more time between its
-- header and its decision. A bad frame behaves the same with or without reservations.

ruleset sent: boolean; sent_src: src_t do

  rule "idle cycle"
    !open
  ==>
    clock(false, false, sent_src, 0, false, false, false, sent, sent_src);
  end;

  ruleset src: src_t; seq: seq_t; last: boolean; good: boolean; rsv: boolean do
    rule "first beat"
      !open & (good | rsv) & (last | (LONG_FRAMES & good & rsv))
    ==>
      clock(true, true, src, seq, last, good, rsv, sent, sent_src);
      if !last then
        open := true;
        open_src := src;
        open_seq := seq;
      end;
    end;
  end;

  ruleset last: boolean; good: boolean; rsv: boolean do
    rule "next beat"
      open & last & (good | rsv)
    ==>
      clock(true, false, open_src, open_seq, last, good, rsv, sent, sent_src);
      if last then
        open := false;
        undefine open_src;
        undefine open_seq;
      end;
    end;
  end;

end;

startstate
begin
  assert READ_STAGE < WRITE_STAGE "the header must be read before the decision stage";
  for s: stage_t do
    clear_beat(pipe[s]);
  end;
  for s: src_t do
    table[s].expect := 0;
    table[s].nak_sent := false;
    table[s].busy_hold := false;
    table[s].pending := false;
    ref_expect[s] := 0;
  end;
  open := false;
  undefine open_src;
  undefine open_seq;
  undefine frame_cls;
end;

invariant "table follows the reference"
  forall s: src_t do
    table[s].expect = ref_expect[s]
  end;
