Protocol models
===============

The link protocol (go-back-N streams with BUSY refusals, overruns and sessions) and the
receive pipeline that runs it were model-checked with Murphi models before their RTL was
written. Both models are in ``model/`` and run with ``make model``, which is not part of
CI. This page says what each model covers, what it leaves out and what it found. The
rules at the end are binding on the RTL and belong in the interface specification.

Go-back-N with BUSY and sessions
--------------------------------

``model/gbn_busy.m`` has two nodes. Each node owns one send stream to the other and one
receive stream from it, with the acknowledgement of its receive stream carried in slot 0
of every frame it sends, data and control alike. Frames carry the sender session, the
echoed receiver session, the sequence number and one acknowledgement (ACK, NAK or BUSY
with a sequence number). A node sends a data frame per message.

The channel of each direction is a FIFO with a budget of losses (a lost, corrupted or
truncated frame is simply gone), duplications, BUSY refusals and overruns. Control frames
may be overtaken by later frames, because the switch may hold acknowledgements back.
Nothing else is reordered, as one switch path keeps order. The retransmit timer, the end
of a BUSY backoff, a peer-down (or CSR restart command) and a node reset with a new
incarnation are events that can fire at any time. The receiver can refuse the expected
frame with BUSY, or drop it as overrun and answer NAK with its own number.

BUSY belongs to the request class and overrun to the response class, so a run uses one or
the other, and the stream in it stands for a stream of that class. An overrun of a gap or
a duplicate is answered like a whole frame, so only an overrun of the expected frame costs
budget. An overrun is not the same as a loss of the expected frame followed by a gap. The
NAK comes even when no later frame is in flight, and it comes again when the replayed
frame overruns once more, where a gap would not be NAKed a second time. Both change when
the sender replays, so the model has the overrun as an event of its own.

A frame carries ghost fields that the hardware does not have: the stream epoch of the
sender (it advances every time the sender restarts its send stream), the message index
within that epoch, and how often the receiver had restarted when the frame was sent. They
let the model check delivery directly.

Timed runs
~~~~~~~~~~

With ``TIMED`` set, a tick stands for one ``RTX_TIMEOUT`` interval. Every frame in flight
reaches its receiver before the next tick, except a frame that the switch holds back
(``HOLDS``), which later frames may overtake and which is dropped once it has lived
``LIFE_T`` ticks. That is the frame lifetime of the specification, scaled to intervals.
Within each tick a node sends what it owes: its acknowledgements, the replay that a timer
expiry asks for, the frames its window allows, one session request while its session is
down, and one answer to a wrong echo. Timers expire only at ticks. A restart (peer down or
restart command) advances the restart count at once if it has not advanced in this tick,
and otherwise at the next tick (``SPACING``). ``DOWNS_AT`` picks the node that restarts.

The timed runs add further checks. A frame sent before its receiver restarted is never
delivered, and a node that records a newer session of its peer never delivers an older
stream of that peer again (``FLOOR_NEWER``). After a node reset, both nodes must echo each
other's current sessions within ``RECOVER_T`` ticks while either has a message waiting.
An expected frame that overran is taken before the next tick, so its NAK and not the
retransmit timer brings it back.

The model checks these properties:

* Within a stream epoch, messages are delivered exactly once and in order, starting at
  the first message of the epoch. Epochs never go backwards at the receiver.
* Nothing is delivered from a stream that the receiver has abandoned (its own peer-down,
  restart command or reset).
* An acknowledgement never frees a frame that the receiver has not delivered.
* No sequenced frame is outstanding while the session is down.
* A gap NAK never ends a BUSY backoff that started after the NAK was generated.
* From every reachable state, a state is reachable where every message has been sent
  and acknowledged (liveness, which also rules out deadlock).

Sizes and run times
~~~~~~~~~~~~~~~~~~~

The untimed model is run three times with different constants, because one run with
sessions, channel faults and sequence wrap together did not finish within five minutes.
The times below are from one run of ``make model`` on the shared 8-core machine while other
jobs kept it busy, with two checker threads each (``MODEL_THREADS``). The whole target took
10 minutes including the C builds, and every run stayed under the five-minute limit.

.. list-table::
   :header-rows: 1

   * - Run
     - Sizes
     - States
     - Time
   * - ``gbn_link``
     - 2-bit sequence numbers, window 2, two frames in flight each way, five messages
       from node 0 (the sequence wraps), one loss, one duplication, one BUSY, no
       resets
     - 2,055,448
     - 77 s
   * - ``gbn_sessions``
     - as above with one frame in flight each way, two messages and no duplication or
       BUSY, plus one peer-down and one node reset, 2-bit incarnation and restart
       count
     - 249,196
     - 5 s
   * - ``gbn_overrun``
     - as ``gbn_link`` with two overruns of the response stream in place of the BUSY
     - 1,698,635
     - 74 s

With two losses the link run grows to 3,953,786 states (315 s) and finds nothing more, and
with three overruns ``gbn_overrun`` grows to 2,489,389 states (96 s) and finds nothing more.

The timed runs use a 3-bit restart count, so that half its space is four advances, and a
frame lifetime of two ticks, in which the count can advance three times. ``alias_a`` holds a
frame of node 0 while node 0 restarts up to four times, so the frame's own session grows
old. ``alias_b`` holds a frame of node 0 while node 1 restarts up to eight times, a full wrap
of the count, so the session that the frame echoes grows old. ``recover`` resets node 1 while
both nodes have messages to send, with no frame lost. ``overrun_timed`` sends three messages
each way on response streams and lets up to four expected frames overrun, the same one
again after its replay included. The times are from the same run.

.. list-table::
   :header-rows: 1

   * - Run
     - Sizes
     - States
     - Time
   * - ``alias_a``
     - one message, two frames in flight each way, one held frame, four restarts of node 0
     - 8,154
     - under 1 s
   * - ``alias_b``
     - as above with eight restarts of node 1
     - 13,705
     - 1 s
   * - ``recover``
     - two messages from node 0 and one from node 1, one reset of node 1
     - 37,968
     - 1 s
   * - ``overrun_timed``
     - three messages each way, four overruns, no reset
     - 611,875
     - 25 s

What the model leaves out: more than one stream per node pair (the two classes are
independent streams, and a run stands for one of them), the retry limit as a count (a peer-down can
happen at any time instead), timer values other than the tick, and any message from the
response class waiting on a request. Node 1 sends no data in the untimed runs, so that the
case of a peer with nothing to send is always present. The timed runs also leave out
losses, duplicates and BUSY, and they bound the network delay by one interval; the
requests behind the messages, and so the abandonment rule's SLVERR and its 1,024-cycle
bound, are not modelled at all. The timed runs send too few messages to wrap the 2-bit
sequence, because they bound a frame's life in ticks and not in acknowledgements, and an
overtaken control frame would then alias (the 16-bit sequence space rules this out on the
wire). Overruns are not combined with sessions, resets or held frames.

The model finds no way for a pair to stay out of session after a node reset while a
message waits. ``recover`` passes even with ``RECOVER_T`` = 1: with nothing lost, the protocol
as specified is back in session within two intervals in every case it explores. The top-level
case in which a pair stayed down for about 40,000 cycles after a reset was a pair with nothing
waiting either way, which the specification does not bound; a trace of its frames showed
neither node sending anything until the test's next request. The node reset tests now put a
request in each direction before they time the recovery.

Receive pipeline
----------------

``model/rx_pipeline.m`` follows the stream table of rx cycle by cycle. One beat arrives
per cycle from the MAC, with no backpressure. One-beat request and response frames come
from two peers, in any order, back to back or with idle cycles between them. Each peer has
a request and a response stream. A frame's first beat reads its stream's entry (expected
sequence number, NAK-sent and BUSY-hold flags) in the read stage. Its last beat carries
the FCS verdict, whether every element of a request frame got its reservation, and whether
a response frame found the response queue short (overrun). The frame is decided (accept,
BUSY, NAK, duplicate) and the entry written in the decision stage. In every cycle tx may
sample the acknowledgements of one peer, which clears the pending bits of both its streams
and turns their NAK or BUSY back into an ACK. Peers are a scalarset, so the symmetric half
of the state space is not explored.

A response frame that overran is decided like any other whole frame, except that it is
never taken. In order it is answered NAK with its own number, and the NAK-sent flag is set
so that the gap frames behind it are not NAKed again. For example, with response frames 4,
5 and 6 on their way and 5 expected, frame 5 overruns and is answered NAK(5), frame 6 is
dropped as a gap without a second NAK, and the sender replays from 5 a round trip later.
If frame 5 overruns again, it is answered NAK(5) again.

The model checks that no frame is accepted twice or out of order, that a good in-order
frame is never dropped unless it overran (any other drop would cost a NAK and a replay at
line rate), that the reads of an accepted frame were issued at its header, that
acknowledgement news is never lost, that only a request stream held by BUSY reports BUSY,
and that an in-order frame that overran leaves a NAK pending.

The read stage is one cycle ahead of the decision stage. All four streams of two peers at
once did not finish within five minutes, so the model is run three times, and each run
has two streams: the same class from two peers, or both classes of one peer. Two streams
that differ in both peer and class meet in no run. They share no table entry, and a bypass
that left out the peer or the class compare is caught by one of the three runs. The times
are from the same run of ``make model``.

.. list-table::
   :header-rows: 1

   * - Run
     - Streams
     - States
     - Time
   * - ``rx_requests``
     - request streams of two peers, with BUSY
     - 605,022
     - 219 s
   * - ``rx_responses``
     - response streams of two peers, with overrun
     - 125,010
     - 47 s
   * - ``rx_classes``
     - request and response stream of one peer, with BUSY and overrun
     - 550,000
     - 74 s

Longer frames add only time between a header and its decision, so they are left out
(``LONG_FRAMES`` adds two-beat frames). Sessions, the guard lookup and the element work
are not modelled here, and neither is the response queue itself, only its verdict at a
frame's end.

Results
-------

Each rule below was found by switching it off in the model and reading the
counterexample. The switches are constants at the top of each model.

.. list-table::
   :header-rows: 1

   * - Rule switched off
     - Counterexample
   * - Ask bit (``ASK_BIT``)
     - Node 0 restarts its session and sends control frames while its session is
       down. Node 1 records the newer session but has nothing to send, so node 0 never
       sees its new session echoed and never sends its messages. Answering only the
       first frame of a newer session (``ANSWER_NEWER``) is not enough, because that one
       answer can be lost.
   * - Separate session compare (``SPLIT_CMP``)
     - Node 1 starts with restart count 2 and restarts twice, so its count wraps to 0
       with the same incarnation. Compared as one 20-bit serial number the new session
       looks older than the recorded one, node 0 drops every frame as stale, and the
       link never recovers without a new incarnation.
   * - Restart count reuse (``DOWNS`` = 4 with a 2-bit count)
     - A frame sent to node 1's first session is still in flight when node 1 has
       restarted four times and is back at the same session value. The frame is
       accepted into the new stream.
   * - Ack window (``ACK_WINDOW``)
     - A duplicated control frame carries ACK(0) while the sender has frames 2 and 3
       outstanding. Without the window check the sender frees frames 2 and 3, which were
       never received.
   * - Acknowledgement lifetime (``LIFE`` = 2 with 2-bit sequence numbers)
     - A delayed ACK(0) arrives after the receiver has advanced by two frames and the
       sender's window has wrapped, so it aliases a valid acknowledgement.
   * - BUSY hold (``BUSY_HOLD``)
     - After BUSY(0), frame 1 (already in flight) arrives and the receiver NAKs the gap
       at 0. The sender replays at once and the backoff never applies.
   * - Header bypass (``BYPASS``)
     - A one-beat frame with sequence 0 is followed on the next cycle by a copy of itself
       (a replay that crossed the acknowledgement). The copy reads the table in the cycle
       the original is accepted, sees the old expected value and is accepted as well, so
       its writes would execute twice. With a new frame instead of the copy, the new
       frame is taken for a gap and NAKed.
   * - Decision two stages after the read (``WRITE_STAGE`` = 3)
     - The second frame reads the table while the first is still undecided, and a good
       in-order frame is dropped. A bypass cannot help, and classifying again at the
       decision stage (``RECHECK``) accepts a frame whose reads were never issued early.
   * - Set wins over clear (``SET_WINS``)
     - tx samples the acknowledgement state in the cycle a duplicate is decided, and the
       news is lost, so the duplicate is never re-acknowledged.
   * - Bypass compares the class (``BYPASS_CLASS``)
     - Request frame 0 and response frame 0 of one peer come back to back. The response
       frame reads the table while the request frame is accepted, takes the request
       stream's new expected value through the bypass, and is dropped as a duplicate.
   * - NAK at every in-order overrun (``OVERRUN_NAK_EVERY``)
     - Response frame 0 overruns and is answered NAK(0), which tx sends. Its replay
       overruns too, but NAK-sent is still set, so no NAK follows and the stream waits for
       the sender's retransmit timer although nothing was lost. The same happens when
       frame 0 was lost and NAKed as a gap before its replay overran. In ``overrun_timed``
       the frame is not taken before the next tick.
   * - Restart spacing, own session (``SPACING`` in ``alias_a``)
     - Node 0 sends frame 0, which the switch holds, and restarts four times within one
       tick. Node 1 records the newest session from node 0's control frame. Frame 0 then
       arrives with a session four advances older, half the serial space, so it does not
       compare older. Node 1 takes it as a newer session and delivers a frame of a stream
       it had abandoned.
   * - Restart spacing, echoed session (``SPACING`` in ``alias_b``)
     - Node 0 sends frame 0 while node 1 restarts eight times with nothing to send. The
       count wraps to the value that frame 0 echoes, so node 1 takes a frame sent before
       its last restart.

Rules for the RTL
-----------------

These rules go into the specification as they stand.

Sessions
~~~~~~~~

1. The link header has an ask bit. A node sets it in every frame to a peer while its
   session with that peer is not up. A receiver that passes the session checks of such
   a frame, or that drops it for a wrong echo, answers with a control frame (at most one
   per retransmit interval and peer).
2. Incarnations are compared as 16-bit serial numbers, and restart counts, when the
   incarnations are equal, as 12-bit serial numbers. A source session that differs from
   the recorded one and is not older counts as newer.
3. A node's restart count for one peer advances at most once per ``RTX_TIMEOUT`` interval,
   and a restart that comes sooner waits for the interval to pass. With a frame lifetime
   of 2\ :sup:`20` cycles and ``RTX_TIMEOUT`` of at least 1,024 cycles, the count advances
   at most 1,024 times while a frame lives, so an abandoned session always compares older.
   A sender with frames outstanding replays them every interval, and the answer to their
   wrong echo tells it of the receiver's restart within two intervals, long before the
   count could wrap.
4. Recording a newer source session resets the receive stream from that peer and restarts
   the send stream to it at sequence 0, in that order and in one step. Recording the
   first session from a peer does the same (both streams are empty then).
5. Acknowledgement fields are taken only from frames whose source session is the recorded
   one and whose echo is the current own session. A frame with a wrong echo updates
   nothing but the recorded session.
6. No sequenced frame is sent to a peer whose session is not up.

Streams
~~~~~~~

7. An ACK(n) is taken only if n lies between the oldest unacknowledged frame and the next
   new one, both included, as serial numbers. A NAK(n) or BUSY(n) frees the frames below
   n under the same check and replays from n only if n is below the next new frame.
8. At most 2\ :sup:`SeqW-1` frames are outstanding per stream, and the sequence space must
   also cover the receiver's advance during the lifetime of a frame in the network.
   With 16-bit sequence numbers this holds for any network. The 3-bit proofs must bound
   the window to 3 and the channel's delay accordingly.
9. The receiver classifies a sequence number against its expected value as a serial
   number: equal is taken, 1 to 2\ :sup:`SeqW-1`-1 ahead is a gap, anything else is a
   duplicate.
10. A gap is NAKed once (the NAK-sent flag clears when the expected value advances).
    After BUSY(k) the stream sends no gap NAK until frame k arrives again, accepted or
    refused. A duplicate sets acknowledgement pending.
11. A whole, good response frame that overran is never taken and is otherwise decided
    like any whole frame. In order, it is answered NAK(expected) at every arrival and sets
    NAK-sent. A gap is NAKed under rule 10, and a duplicate sets acknowledgement pending.
    Response frames are never refused BUSY, and request frames never overrun.
12. rx presents NAK or BUSY until tx has sent it once and then reports ACK with the same
    number. News decided in the cycle of ``ack_sent`` stays pending, and a NAK or BUSY
    decided in that cycle is kept.

Receive pipeline
~~~~~~~~~~~~~~~~

13. A frame is decided, and its stream entry written, at most one cycle after a frame
    that starts on the next cycle reads the stream table for its header. The header read
    must bypass the decision written in the same cycle for the same source and class
    (compare both, since another source may be deciding).
14. A frame is taken only if its header was classified as taken. Reads are issued early
    only for such frames and are undone if the frame is then discarded.

Tests
-----

Each counterexample becomes a directed test in the top-level testbench.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - Lost session answer
     - Restart node A's session with B (CSR restart command) while B has nothing to
       send, and drop B's first control frame to A. A must come up and send its
       requests.
   * - Restart count wrap
     - Issue 17 restart commands from A to B, letting the session come up between them.
       Traffic must resume after each.
   * - Restart burst
     - Issue 7 restart commands from A to B back to back with a frame held in the
       switch, then release it. The frame must be dropped.
   * - Restart aliasing, both sides
     - Hold a request frame from node 0 to node 1 in the switch while restart commands
       arrive faster than one per interval, at node 0 (``restart_alias_a``) or at node 1
       (``restart_alias_b``), then release it once the session is up. It must be dropped,
       and the restart count must advance at most once per ``RTX_TIMEOUT``. The long runs
       hold the frame for nearly 2\ :sup:`20` cycles.
   * - Recovery after a reset
     - Reset each node alone, under traffic and with a transfer on every port in its first
       cycle (``node_reset_alone``, ``node_reset_traffic``, ``node_reset_first``). Both
       sides must be in session within 4 x ``RTX_TIMEOUT`` of ``LINK_EN``.
   * - Stale acknowledgement
     - Duplicate and delay a control frame from B while A has frames outstanding past
       it. No request may complete before it executes.
   * - BUSY behind a gap
     - Make B refuse a frame with BUSY while later frames of the same stream are in
       flight. A must wait the backoff before replaying.
   * - Back-to-back frames
     - Send one-beat request frames from one source on consecutive cycles, and
       interleave a second source. Every frame must be accepted without a NAK.
   * - Ack in the sent cycle
     - Deliver a duplicate frame in the cycle tx samples the acknowledgement for its
       source. A re-acknowledgement must follow within 16 cycles.
   * - Request and response back to back
     - Send a request frame and then a response frame from one peer on consecutive
       cycles, each with its stream's expected sequence number. Both must be taken.
   * - Overrun twice
     - Make the expected response frame from a peer find the response queue short, with
       later frames of that stream behind it, and make its replay overrun again. Each
       arrival must be answered NAK with the frame's sequence number within 16 cycles, the later frames
       must get no NAK of their own, and the frame must be taken at its third arrival with
       no retransmit timer expiry.
