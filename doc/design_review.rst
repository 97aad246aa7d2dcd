Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and who worked concrete
cases through it. A second review of the plan added the cases marked SR, and the review of the
target's response units added those marked TR. Rows marked SH come from the later change to the
shaper's grant path, whose cases were worked through in the same way, the cases of tx's line rate
are marked LR, and those of tx's registered port paths PT. The changes of the latest round (the
shaper's grant path, tx's opening take, the HBM read IDs, the complete unit's bank pairs, and the
plans for pooled response units and for a tx front end of two elements a cycle) were reviewed
again from the requirements and the plan alone, and that review's cases are marked RV. Rows marked
PD are faults that were shown at the block's ports after the units had been laid out, and the fixes
for them were reviewed in the same way (RV-08 onward). The cases of the target's registered HBM
inputs and its write release settled off the pick are marked TP, and rows marked TT come from the
registers and queues that moved tx's input and output paths off the slow corner's limits. Each row
gives the failing case, its severity,
the fix now in the design or the specification, and the test or run that covers it. A test named here that does not pass yet is listed with its reason in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A partition with a tiny rate holds all 128 write tags while its requests wait for tokens, so
       every other partition's next AW waits about 35,000 cycles per freed tag.
     - high
     - Per-partition caps in each tag pool. The specification tells the fabric to keep each partition
       within its caps.
     - ``tag_cap`` and ``slow_partition`` (top level)
   * - DR-02
     - An AtomicSwap given only a read tag has nowhere to keep its operands and never gets a B.
     - high
     - A data-returning atomic takes a write tag (operands, B, write order) and a read tag (return
       data); complete returns both R and B.
     - ``atomics``, ``atomic_order`` and ``atomic_race`` (top level), ``complete_atomics`` (unit)
   * - DR-03
     - A tag's deadline passes while its response frame is still arriving. The tag is reused and the
       old frame's acceptance completes the new request with old data.
     - high
     - Tag, generation and responder are matched at the header and again at frame acceptance; a
       mismatch is dropped.
     - ``e2e_late_read`` (top level), ``complete_deadline`` (unit)
   * - DR-04
     - With two whole-frame landing banks, an atomic waiting for an earlier B holds a bank, the next
       frame gets BUSY, and gap NAKs for the frames behind it start the replay at once.
     - medium
     - Landing buffer allocated by line and freed per W beat; writes release in order per source
       only; after BUSY(k) no gap NAK on that stream until frame k arrives again.
     - ``busy_behind_gap`` (top level), ``rx_flood_5`` (unit), ``gbn_busy`` model
   * - DR-05
     - 64-byte reads need an HBM write and a tx read of the same one-port response buffer per
       response, capping responses near 133 Gb/s; 32-byte writes hit the same limit in the write-data
       buffer.
     - medium
     - Both buffers are built of slot-wide macros, so the producer and tx each move a line a cycle;
       tx has priority.
     - ``throughput`` (top level)
   * - DR-06
     - An early read completes and its response leaves before its frame is discarded; the replay
       executes it again and a reused tag receives the first copy.
     - high
     - Responses become visible to tx only after their frame is accepted; the generation advances on
       every tag free.
     - ``early_read_discard`` (top level), ``target_restart`` (unit)
   * - DR-07
     - A window is revoked and the memory given to another partition while a write checked under the
       old table waits at HBM behind an atomic; it then overwrites the new owner's data.
     - high
     - Every checked access carries its table epoch; a commit reads back done only when the old
       epoch has nothing in flight, and software waits for done before reusing memory.
     - ``guard_revoke`` and ``guard_revoke_rw`` (top level)
   * - DR-08
     - A tag times out before WLAST, or while still queued, or four times in a row so that the 2-bit
       generation wraps onto a request still alive at a peer.
     - high
     - The deadline starts at grant; a timed-out generation is stale and never reallocated until its
       late response or a session restart; responses also match on the responding peer.
     - ``e2e_write_wlast`` and ``e2e_late_read`` (top level), ``complete_deadline_burst`` (unit)
   * - DR-09
     - A node resets and restarts its streams at sequence 0; its peer drops frames 0 to 4 as
       duplicates, losing writes and reordering later ones.
     - high
     - Sessions: a new incarnation per boot, session and echo in every frame, a newer session
       restarts both directions, stale frames are dropped, nothing sequenced is sent before the echo.
     - ``reset_mid`` and ``reset_mid_rw`` (top level), ``gbn_busy`` model
   * - DR-10
     - A BUSY discard returns the reservations of reads that already issued, so two reads later share
       one response unit.
     - high
     - A discard returns at once only the reservations of elements that never issued; an issued read
       returns its own when its drained data is dropped.
     - ``target_random_1`` to ``target_random_3`` (unit, counters idle at the end)
   * - DR-11
     - A write header in a frame's last beat, or a write queued behind 28 reads, reaches AWVALID 6 to
       26 cycles after good FCS against a 4-cycle target.
     - high
     - The guard RAM read starts in the CRC cycle; writes travel in their own element queue and skip
       the hazard stage, overtaking queued reads.
     - ``latency`` (top level)
   * - DR-12
     - Charging only element bytes leaves 56 bytes of framing per frame unpaid, so partitions get
       93.6% of their rate, and DRR rounds of small reads take about 2,800 cycles.
     - high
     - Each request and response element is charged a framing allowance, and DRR counts the same
       cost (the allowance was raised again by SR-05).
     - ``shaping`` (top level)
   * - DR-13
     - Frame A's writes drain for 8 cycles, B's write waits behind them, and frame C finds no free
       landing bank: BUSY in fault-free line-rate traffic.
     - high
     - Line-allocated landing buffer of 128 lines in two banks, freed per drained beat and counted in
       the reservation.
     - ``rx_flood_5`` (unit), ``throughput`` (top level)
   * - DR-14
     - 224-byte reads need every R beat from both halves of the read-data buffer while rx writes
       three or four of its macros a beat; an all-or-nothing read reaches 90% of the R rate.
     - high
     - complete reads each macro on its own for the lanes a beat needs and gathers a beat over up to
       two cycles, with two beats in assembly.
     - ``complete_full_rate`` and ``complete_rate`` (unit)
   * - DR-15
     - One partition granted on consecutive cycles needs compare, 64-way pick, subtract and refill
       with saturation in one cycle, about 4.1 ns against 3.0 ns.
     - medium
     - Both bucket candidates are computed before the pick and queue heads with their costs sit in
       flops; failing that, a partition is granted at most every other cycle.
     - ``make synth`` (timing of the grant loop)
   * - SR-01
     - A peer resets before this node marks it down. This node's target still holds responses to the
       peer's old requests and sends them in the new session, where they match the reused tag and
       generation of a new request.
     - high
     - At every session restart with a peer (newer peer session, peer down, restart command) the
       target marks every response for that peer, queued or still at HBM, to be drained and dropped.
     - ``peer_reset_old_responses`` (top level)
   * - SR-02
     - Reads lost with a restarted session time out after the restart; their generations are marked
       stale and nothing clears the mark, so the read tags are lost one by one until reads stop.
     - high
     - Each granted tag records whether its peer's session restarted since the grant; at the deadline
       such a tag is freed without a stale mark (old-session responses are dropped, SR-01).
     - ``restart_lost_reads`` (top level)
   * - SR-03
     - A request to a peer that never comes into session is never granted, so its deadline never
       starts and no stream timer runs; it holds its tag and blocks its AXI ID forever.
     - high
     - Session control frames that go unanswered count against the retry limit; the peer is then
       marked down, and waiting requests to it complete with SLVERR. Control frames continue, so a
       returning peer is found.
     - ``peer_never_up`` (top level), tx unit tests
   * - SR-04
     - A target whose response units stay nearly full keeps refusing one source's 32-read frame while
       smaller frames take each freed unit; the source's timer expires without progress until it
       marks the healthy target down.
     - high
     - A received BUSY counts as progress and clears the expiry count. The target holds freed
       resources for the longest-refused source until its frame fits, and drops that claim when the
       source restarts or stops replaying.
     - ``busy_not_down`` (top level); the target-side claim on freed resources is not built
   * - SR-05
     - In a 64-node pod few acknowledgements can piggyback, so acknowledgement control frames add
       about 29 bytes a cycle of unpaid load and partitions get 70 to 75% of their rate.
     - high
     - The allowance per charged element is 140 bytes (56 of framing and an 84-byte acknowledgement
       frame) in the charge, the DRR cost, the quanta, the specification and the reference model.
     - ``shaping`` (top level)
   * - SR-06
     - Writes from one initiator to different HBM channels under one AXI ID can take effect out of
       send order unless the HBM network orders write observation.
     - medium
     - The interface specification requires ordered write observation of the HBM network at this
       port, which is what keeps one source's writes in send order.
     - specification only; no test can show a network's ordering from the block's ports
   * - PM-01
     - A restarted node whose peer has nothing to send never sees its new session echoed, because the
       peer answers only the first frame of a newer session and that answer can be lost.
     - high
     - The link header has an ask bit, set while the sender's session is not up, and every such frame
       is answered (rate-limited per peer).
     - ``gbn_busy`` model, ``lost_session_answer`` (top level)
   * - PM-02
     - A restart count that wraps from 15 to 0 makes a newer session look older when the 20-bit
       session is compared as one serial number, so the peer drops every frame.
     - high
     - Incarnation and restart count are compared apart; a session that differs and is not older is
       newer.
     - ``gbn_busy`` model, ``restart_count_wrap`` (top level)
   * - PM-03
     - Four quick restarts bring a 2-bit restart count back to the value of a frame still in flight,
       which is then accepted into the new stream.
     - medium
     - At most 7 restart commands for one peer without the session coming up in between (4-bit
       count), stated in the specification.
     - ``gbn_busy`` model, ``restart_burst`` (top level)
   * - PM-04
     - A duplicated control frame carries an old ACK that frees frames the receiver never got.
     - high
     - An acknowledgement is taken only inside the window of outstanding frames.
     - ``gbn_busy`` model, ``hsk_tx_replay`` proof, ``stale_ack`` (top level)
   * - PM-05
     - A gap NAK for frames already in flight behind BUSY(k) cuts the backoff short.
     - medium
     - No gap NAK on a stream after BUSY(k) until frame k arrives again.
     - ``gbn_busy`` model, ``hsk_rx_stream_ack`` proof, ``busy_behind_gap`` (top level)
   * - PM-06
     - Two back-to-back frames from one source: the second reads the expected sequence before the
       first one's update and is dropped as a gap.
     - high
     - The header check bypasses the decision written in the same cycle; a frame is decided at most
       one cycle after the next frame's header read.
     - ``rx_pipeline`` model, ``back_to_back`` (top level)
   * - PM-07
     - tx samples the acknowledgement state in the cycle a duplicate is decided, and the news is lost.
     - medium
     - News decided in the cycle of ``ack_sent`` stays pending.
     - ``rx_pipeline`` model, ``ack_sent_cycle`` (top level)
   * - PM-08
     - A frame is built to a peer that restarts twice while it is open; the replay control frees the
       wrong number of lines and a line in use is freed.
     - high
     - A stale frame being built no longer counts against the new session's frames.
     - ``hsk_tx_replay`` proof (``pointers``, ``lines``)
   * - TR-01
     - 32-byte reads at the wire's rate: every read pins a whole 256-byte response unit from its push
       until tx has sent it, the units run out, request frames are refused BUSY and each refusal
       stops the stream for a backoff (``one_way_reads`` at 51% of its rate).
     - high
     - A response unit is one 128-byte line of a data word, 256 units in the same 32 KiB. rx is
       charged one unit in each line an access touches, against a free count per line, and the
       claim holds units per line. A read of both lines takes a whole word. ``one_way_reads`` now
       runs at 70 to 74% of its rate with at most one refusal; the rest of the loss is in the wait
       for tx (TR-05).
     - ``one_way_reads``, ``throughput`` (top level), target unit tests
   * - TR-02
     - Two units share a data word and so an HBM read ID; a beat is written into the wrong unit.
     - high
     - Every unit has a read ID of its own ({1, unit}, 9-bit HBM IDs), so a beat's ID names its
       unit and no two reads at HBM share an ID (TR-07).
     - target unit tests (HBM reorders across IDs, and the testbench fails a read ID issued while
       a read with it is outstanding)
   * - TR-03
     - A read of both lines finds a unit free in each line but no word with both, although rx has
       reserved its units.
     - medium
     - It waits at the head of the read queue. Units are freed only by answers being sent, which
       never wait on the read queue, so the wait ends.
     - ``target_claim`` (unit), where such reads waited 195 cycles in all in its run
   * - TR-04
     - A refused source waits for one of the 16 frame slots as well as for units. Slots were held
       until HBM answered every element, so with 1,500-cycle HBM reads the claimant's frame was
       accepted up to 1,500 cycles after the units it needed were free.
     - high
     - A slot is freed once its frame has ended and every element has taken its response entry or
       been dropped. Entries carry an ended flag, so a reused number never drops or routes an older
       frame's answer. While another source holds the claim, rx starts a frame only when two numbers
       are free.
     - ``refused_source`` (top level), number reuse counted in every target unit test
   * - TR-05
     - The unit budget assumed a hold of 120 cycles. Measured in ``one_way_reads`` with line units,
       a unit is held about 240 cycles (188 in use at 0.78 reads a cycle), mostly waiting for tx,
       whose response frames carry 2.9 answers. At one read a cycle that needs 240 of 256 units.
     - high
     - The budget in the target's document uses the measured hold. Not fixed in the target: the
       hold must come down at tx, which builds short response frames while answers wait.
     - ``one_way_reads`` (top level), still below its floor
   * - TR-06
     - Units are bound to the line of the block, so reads that all touch line 0 of their blocks see
       only 128 units, the figure TR-01 started from.
     - medium
     - None in this tree. The fix that was worked out lets a one-line read take a unit of either
       half of a word (tx reads the block slot from the swapped lane, with the swap bit carried by
       the answer), and has the target report free halves and free whole words, which rx and the
       claim charge 1/0 for a one-line read and 2/1 for a read of both lines or an atomic. It
       removed every BUSY answer from the 32 and 64-byte read phases of ``throughput``. A second
       build fixed the claim's unit test failure (a one-line read could break a free word while a
       half-taken one existed) and RV-02, but it is not in this tree either, because it took
       ``one_way_reads`` below its floor (RV-05). Stated as a limit in the target's document.
     - ``target_line0`` (unit, every read in line 0, no hang); the rate is a known issue
   * - TR-07
     - Two reads on one HBM read ID: an HBM network that holds the second read until the first has
       returned stalls every later read behind the one AR register.
     - medium
     - The HBM ID is 9 bits and a read uses {1, response unit}, so no two reads at HBM share an ID.
       With an HBM that holds same-ID reads, 32-byte reads ran at 0.17 AR a cycle with 162 of 200
       frames refused before the change and at 0.81, the rate of the test's frames, after it.
     - ``target_id_hold`` (unit)
   * - TR-08
     - A read of both lines that waits for a whole word at the head of the read queue holds back the
       reads of every source, although one-line units are free, and rd_queue can run out.
     - medium
     - One-line units fill words whose other unit is taken before they break a free word, which keeps
       whole words for such reads. The read still waits at the head; a discarded one is dropped at
       once. Taking it out of the head into a park slot is not built.
     - ``target_claim`` (unit), which counts the cycles of such a wait
   * - TR-09
     - Answers to 32-byte reads reach tx at one a cycle (64 bytes) and the wire drains 75 bytes a
       cycle, so a cut-through response frame runs dry and closes after about three answers. With
       one opening cycle per frame, tx takes 0.74 answers a cycle, and ``one_way_reads`` reaches
       22.4 bytes a cycle because every read tag then waits for tx.
     - high
     - The first beat of a data frame is held in the output queue until the frame has a lead of
       two beats, its last beat is queued, nothing more can join it, or a control frame is due.
       One-beat, control and replayed frames are never held.
     - ``one_way_reads``, ``throughput``, ``latency``, ``ack_sent_cycle`` (top level), tx unit
       tests, with assertions that a frame's beats stay contiguous and a hold ends within 16
       cycles
   * - SH-01
     - A lone backlogged partition whose deficit after a grant does not cover its next request gets
       no grant in the next cycle, because the pick after a handshake leaves the granted partition
       out. With 32-byte reads (376 bytes) and a quantum of 640 that is one cycle in three.
     - medium
     - When no other partition is eligible, the granted partition's second entry is offered with
       one more quantum, as a move to itself, which is what the pick without a handshake does a
       cycle later. The sums (deficit plus one quantum after a grant that kept the turn, plus two
       quanta after one that moved it) are made per partition ahead of the select.
       Another partition that becomes eligible in that cycle waits one request, as it would behind
       the pick without a handshake.
     - ``shaping``, ``shaping_all``, ``shaping_two_node``, ``loaded_latency``, ``throughput``
   * - SH-02
     - A request enqueued into an idle shaper is offered two cycles after its enqueue. tx closes a
       request run after two cycles without a grant, so while read tags come back one at a time,
       each new read can open a frame of its own.
     - medium
     - An entry enqueued while no grant is offered, no pass is pending, no partition is eligible
       and its own queue is empty goes straight into the grant flops, after the pick's checks made
       on the entry (write data, peer, settings commit, bucket, deficit). It also becomes its
       queue's head, so the grant is handled like any other. An entry whose partition's settings
       are applied in that cycle, or that fails a check, takes the normal path.
     - ``latency`` (AR to first TX beat 8 cycles), ``throughput``, ``shaping*``, and the shaper's
       grant assertions (head, bucket, deficit, write data, peer)
   * - LR-01
     - Every frame costs the packer an opening cycle in which no element is packed. With response
       frames of about six answers, the fetch had no room in about one cycle in six, and
       ``one_way_reads`` reached 27.2 bytes a cycle, although the target offered an answer in every
       cycle.
     - high
     - An element of at most three slots joins slot 0 in the cycle its frame opens. A new frame
       still never opens in the cycle after another one opened. ``one_way_reads`` now reads 28.7
       bytes a cycle, and 32-byte reads in ``throughput`` went from 12.2 to 14.4 to 15.1 to 15.4.
     - ``one_way_reads``, ``throughput``, ``latency``, ``ack_sent_cycle`` (top level), tx unit
       tests, with an assertion that such an element fits beside slot 0
   * - LR-02
     - With both directions loaded each transfer passes tx twice (request and answer), and tx takes
       one element a cycle, so 32-byte reads cannot exceed 16 bytes a cycle (66% of the wire's
       rate), and 64-byte reads and 32-byte writes 89%.
     - high
     - None in this tree. It needs a front end that takes a grant and an answer in one cycle and a
       packer that packs two small elements of a stream a cycle. A build of that, with staging
       queues of eight per class, raised every read size in ``throughput`` (32-byte reads to 65 to
       86% of the wire, 64-byte reads to 87 to 92%), but took ``one_way_reads`` below its floor
       (RV-07) and was not merged. Listed as a known issue, with the limit per access size in the tx
       unit document.
     - ``throughput`` (top level), still below its floor
   * - PT-01
     - With ``sess_restart_valid_i`` registered in tx, a data frame to p can open in the cycle of
       rx's session restart. rx already shows the new session, while our stream still has its old
       sequence number. At sequence 0 the peer takes the frame as the first one of the new session
       and executes requests that complete ends with SLVERR.
     - high
     - The slot 0 CRC of a data or replayed frame that opened in that cycle is inverted when slot 0
       is completed, so the peer discards the frame. An own restart still never reaches rx in the
       cycle of a session restart, and both act in tx a cycle later.
     - tx unit tests (the testbench requires the broken CRC on exactly those frames and checks the
       abandonment two cycles after each restart), ``peer_restart``, ``node_reset_traffic`` (top
       level)
   * - RV-01
     - The shaper document and SH-01 gave the move to itself as one sum, the deficit plus two quanta.
       Written that way, partition 9 alone with a 256-byte write, a 32-byte read and a second write
       (quantum 500, deficit 30) would be offered the second write with 398 + 1,000 against 1,008,
       although 22 + 500 does not cover 632.
     - medium
     - The RTL already picks the sum by how the handshaken grant was made (deficit plus one quantum
       after a kept turn, plus two after a move), so the documents were wrong, not the design. Both
       now state the two sums.
     - the shaper's grant assertion on the deficit, in every shaping and throughput run. No test
       mixes sizes in one lone partition with a quantum below the largest cost.
   * - RV-02
     - Pooled response units: the target picks units from candidates found a cycle ahead, which do
       not see this cycle's frees. Word X full, word Y free, every other word full, a one-line read
       queued. tx frees a unit of X in cycle c, the read breaks Y in c+1, and the counts of c+2 show
       two halves and one word, so rx reserves a read of both lines that finds no whole word and
       waits at the head of the read queue.
     - medium
     - Take the free halves, whole words and half-taken count from the allocator's own view, or
       count a one-line allocation by the word it took before the counts are registered. Built in
       the second build of the pooled units (counts from one snapshot of the allocator's view, less
       the reads and atomics pushed and not yet placed), which is not in this tree (TR-06, RV-05).
     - a target unit test that frees a unit of a full word in the cycle before a one-line read
       allocates, with an assertion that a reserved read of both lines never waits for a word
   * - RV-03
     - The plan for LR-02 (a grant and an answer taken in one cycle, each into a staging queue of
       four, and two elements packed a cycle): answers and grants still arrive at one a cycle (64
       and 32 bytes) against the wire's 75, so a frame closes once its two-beat lead drains. About
       5.3 answers and 11 reads a frame give 111.7 wire bytes a read each way and 21.5 bytes a cycle
       against the floor of 21.7.
     - medium
     - Stage at least eight elements per class, so that a class fills during the other class's
       frame (twelve answers staged fill a response frame), and state the frame size that the rate
       depends on. The build of LR-02 stages eight per class and still frames 32-byte reads at about
       5.5 reads and 7 to 10 answers, against the 7.6 elements its rate needs. It is not in this tree
       (RV-07).
     - ``throughput`` (32-byte read phase), whose stage figures report elements a frame per class
   * - RV-04
     - With 9-bit HBM IDs the specification gives writes {3'b000, source} and atomics
       {3'b010, source}, while the target document still wrote {00, source} and {01, source}, which
       in nine bits reads as {3'b001, source}. A test written from the target document would expect
       AWID 0x065 for an atomic of source 0x25, not 0x0A5.
     - low
     - The target document now uses the specification's form.
     - none. The top-level HBM model answers on whatever ID it is given and does not check the IDs
       against the specification.
   * - RV-05
     - Pooled response units as built: when every half-taken word sits in the descriptor bank that
       the pop reads, the pop waits up to three cycles so that one-line reads fill half-taken words,
       and tx gets no answer in those cycles. ``one_way_reads`` fell from 28.9 bytes a cycle (90.3%)
       to 26.8 (83.7%), and one node per small-read phase of ``throughput`` fell (32-byte reads 15.6
       to 11.5, 64-byte reads 29.4 to 22.2).
     - high
     - Not merged, so this tree keeps units bound to the line (TR-06). The proposed fix holds the
       allocation's descriptor write in a one-entry buffer per bank, so that neither the pop nor the
       allocation waits. Waiting a single cycle (21.9) and making the read wait for the bank (19.9)
       were tried and were worse.
     - ``one_way_reads``, ``throughput``
   * - RV-06
     - The specification accepts the claimant's frame at its first arrival that begins after
       everything it needs is free. The counts that rx reserves from show a freed resource a few
       cycles after it is freed (entries one more cycle since whole-block timing was met by
       registering the frees), so a frame that starts a cycle or two after the last free is refused
       once more and waits another backoff. The bound that the specification derives from the rule
       has 128 cycles of margin, and ``refused_source`` measures 174 cycles against 616.
     - low
     - Not changed. The lag should be given once in the specification's claim paragraph, and the
       claim's unit test should judge "free" from the testbench's own count of frees, not from the
       target's counts.
     - ``refused_source`` (bound held); no directed case releases the last resource 1 to 6 cycles
       before the claimant's arrival
   * - RV-07
     - LR-02 as built: with one class alone (``one_way_reads``), the packer's rules for pairs and
       frame leads lost 0.4 points, 28.76 bytes a cycle against the floor of 28.8, where this tree
       reads 28.9.
     - high
     - Not merged. Packing pairs with one class alone was switched off (28.16 with it); a longer
       lead or none on request frames gave 28.68. The cause is not traced.
     - ``one_way_reads``

   * - PD-01
     - A request frame with one 32-byte write arrives as a single beat with TLAST, good FCS and
       TKEEP on bytes 0 to 103, so its data slot carries 8 of its 32 bytes. The frame was
       acknowledged and the write reached HBM with zeros in block bytes 8 to 31. Atomics and read
       responses cut the same way acted with zero bytes.
     - high
     - The parser counts only whole slots of the last beat for the end check, while a cut slot still
       decodes as padding or as a header. The frame is counted in ``CNT_DISC_TRUNC`` and undone.
     - ``rx_trunc_12`` (rx unit), ``short_last_slot`` (top level)
   * - PD-02
     - An answer of peer P reaches the head of the target's output in the cycle in which tx abandons
       P. tx took it under P's new stream and sent it as response frame 0 of the new session.
     - high
     - The target offers no answer in an abandonment's cycle, and tx takes no answer for the peer it
       abandons in that cycle. A waiting response may be withdrawn in that cycle.
     - ``target_abandon_head`` (target unit), ``tx_abandon_take`` (tx unit), ``abandon_answer`` (top
       level)
   * - PD-03
     - Reads to a silent peer expire in the 256 cycles after a restart of that peer, before the sweep
       ends them. Each expiry marked its generation stale, nothing could clear the mark, and after
       three more generations the tag stayed out of its pool (209 of 256 reads outstanding, falling
       with every such restart). Both pools.
     - high
     - A flag per tag records a restart of its peer since the grant, and an expiry with the flag set
       marks nothing.
     - ``complete_abandon_deadline`` (complete unit), ``restart_tag_pool``,
       ``restart_tag_pool_late`` (top level)
   * - PD-04
     - A response header matches before its tag's deadline and its frame commits after the expiry.
       The request ends with SLVERR, the generation is marked stale, and no later copy of the answer
       comes to clear it, so the tag leaks from its pool.
     - medium
     - The registered walk of every header of an accepted frame clears a mark that names it. The mark
       stays while the header is in the pending store, so DR-03 still holds.
     - ``complete_deadline_close`` (complete unit)
   * - PD-05
     - One node reads 32-byte blocks and the peer packs the answers into full response frames at the
       wire's pace. The 16-beat response ring and 48-item queue ran short, and 22 response frames in
       2,500 cycles were dropped as overrun and replayed (2.78 bytes a cycle).
     - high
     - A frame end after a data-only last beat is merged into the frame's newest queue entry, the
       queue holds 128 items and the ring 64 beats (RAM macros, read-ahead beat in flops), and a
       dropped frame writes nothing into the ring. The sizes cover every outstanding answer of both
       pools sent at once in full frames of answers with data (RV-08 gives what they do not cover).
     - ``rx_rsp_burst_13`` (rx unit), ``dense_answers``, ``dense_answers_6``, ``dense_answers_4``
       (top level)
   * - PD-06
     - HBM holds reads for 1,500 cycles. Software commits a row for partition 2, unchanged rows for
       partitions 0 and 1, then a new row for partition 2. A write of partition 2, 100 cycles later,
       was refused under the oldest row, because the fourth pending swap waited for the oldest epoch
       to drain.
     - medium
     - The swap happens at the next frame boundary that is not a hold cycle, and only the epoch waits.
       ``GUARD_COMMIT.BUSY`` stays set until the accesses checked under replaced rows are answered.
     - ``guard_behind_three_1`` (guard unit), ``guard_commit_queue`` (top level)
   * - PD-07
     - A read's frame goes to a silent peer and software clears ``LINK_EN``. Replays of unacknowledged
       frames left about once a retransmit interval, and the expiries counted toward marking the peer
       down.
     - medium
     - Replays open only with ``LINK_EN`` set, and the stream timers get no tick while it is clear.
     - ``tx_link_off`` (tx unit), ``link_off_replay`` (top level)
   * - PD-08
     - A request frame that opens in the cycle in which rx records a peer's newer session left with
       the new session, the old stream's sequence and a deliberately inverted slot 0 CRC, carrying
       elements of the abandoned stream.
     - medium
     - Such a frame becomes a control frame in the cycle after it opens, with its fields and CRC
       rewritten. Its elements are dropped, and a replayed frame sends only slot 0.
     - ``tx_session_open`` (tx unit), ``abandon_open_frame`` (top level)
   * - PD-09
     - Six peers load the node both ways. An acknowledgement waited behind a data frame to another
       peer and two control frames picked round robin, and reached the wire 21 cycles after its frame.
     - medium
     - Control frames are picked oldest first and can open back to back, and a data frame to another
       peer is closed at its next element once a control frame has waited two cycles. A frame to the
       same peer is handled as in PD-13.
     - ``tx_ack_age`` (tx unit), ``ack_six_peers`` (top level)
   * - PD-10
     - Writes of other blocks and then a read whose header lands in beat 5, beats back to back: the
       read was looked up from the read queue and reached ARVALID 9 cycles after its beat (10 in beat
       7, behind many small writes).
     - medium
     - The write lane looks up the oldest write still waiting from its queue, the frame stage or the
       parser, and a read may be looked up with the last older write.
     - ``rx_read_beats_10`` and ``rx_read_beats_11`` (rx unit), ``read_behind_writes`` (top level)
   * - PD-11
     - Node 0 accepts a request frame of 24 reads from peer P, and a restart command for P reaches
       the target a few cycles later, while rx still holds most of the reads in its read lane. The
       target stamped those pushed after the abandonment with P's new restart count and answered
       them in response frame 0 of the new session. By then P had ended the reads with SLVERR and
       cleared its stale generations, so such an answer can complete a new read of the same tag and
       generation with another block's data. Writes and atomics of such a frame were answered the
       same way.
     - high
     - The target takes each decided frame's source from rx's acknowledgement fields, which come
       with the decision, and marks a frame accepted before an abandonment of its source as old
       until its frame end. Its later elements carry the restart count from before the abandonment
       and are dropped. The specification says that no request taken before an abandonment is
       answered after it.
     - ``target_late_restart`` (target unit), ``abandon_queued_reads`` (top level)
   * - PD-12
     - Node 0 and peer P read each other with 32-byte reads. tx opens a request frame to P whose slot 0
       carries P's newest acknowledgement, which then counts as sent, and holds the frame's first beat
       in its output until the frame has a lead of two beats. The beat reached the wire 19 cycles
       after the frame it answers (20 at worst over the run).
     - medium
     - A data frame records the age of the acknowledgement that it carries. While its first beat is
       still being packed, the frame ends at an element boundary once that age and the beats queued
       ahead reach 12 cycles after rx's report, and a first beat held for its lead goes at 12.
       Cycles in which MAC TX holds a beat are not counted, in tx and in the specification.
     - ``tx_ack_hold`` (tx unit), ``ack_two_way`` and its variants with six peers, backpressure,
       HBM errors and restarts (top level)
   * - PD-13
     - Node 0 writes 256-byte blocks to P in frames of 11 beats, and P sends small frames at random.
       An acknowledgement for P fell due just after such a frame to P had opened. tx ends a data frame
       early only for a control frame to another peer, so the acknowledgement waited for the whole
       frame and reached the wire 17 cycles after its frame.
     - medium
     - While a frame's first beat has not been shown, news for its peer is taken into its slot 0
       again (acknowledgement fields only, and a NAK or BUSY already counted as sent is kept unless
       the stream has moved past it). News that comes later ends the frame at the last element that
       still lets the next frame to the peer leave within 12 cycles of rx's report. Session frames
       that carry no acknowledgement count their wait only to one cycle, so acknowledgements go
       first.
     - ``tx_ack_long_frame``, ``tx_ack_many``, ``tx_ack_restart`` (tx unit), ``ack_long_frame``
       (top level)
   * - PD-14
     - P holds 256 read answers refused SLVERR (one slot each) and sends them back to back in full
       frames of 46. rx's response queue of 128 items overran at frame 5, because the lane takes one
       header a cycle and such answers arrive at 2.26 a cycle. Frames 5 and 6 were dropped without a
       counter or a NAK, so P's retransmit timer brought them back 2,080 cycles later.
     - high
     - The response queue holds 512 items in four register-file banks and the ring 512 beats, which
       covers every answer to a live tag in any frame size, and a backlog in which the peer answers
       each freed tag again at once (377 items and 249 beats at most). A response frame enters the
       lane whole or not at all. A frame that still overruns (answers beyond the tags) makes the
       stream decision of a whole frame but is not taken. An in-order one counts in
       ``CNT_DISC_REFUSED`` and is answered NAK(expected) at every such arrival, which the protocol
       models found necessary.
     - ``rx_rsp_dense_14``, ``rx_rsp_backlog_15``, ``rx_rsp_overrun_16`` (rx unit),
       ``rsp_error_burst``, ``rsp_pools_burst``, ``rsp_single_burst``, ``rsp_mixed_burst`` (top
       level), ``make model`` (``rx_responses``, ``overrun_timed``)
   * - RV-08
     - The response queue and ring sizes assume every read answer carries data. A read answered SLVERR
       or DECERR is one slot, like a write answer, so full frames hold 46 answers. 256 refused reads
       sent back to back in full frames overrun frames 5 and 6 (with the write answers too, frames 5
       to 9), and a mix of write answers, refused reads and 32-byte reads needs 142 items and 74 ring
       beats.
     - medium
     - Fixed by PD-14.
     - ``rx_rsp_dense_14`` (rx unit), ``rsp_error_burst`` (top level)
   * - RV-09
     - A frame of five 32-byte reads, three in beat 0 and two in beat 1, at idle: the read lane looks
       up one read a cycle, so the fifth reaches ARVALID 9 cycles after its beat. The fourth read of a
       beat of four does the same.
     - medium
     - Not changed. HBM's AR channel takes one read a cycle, so a read behind other reads of its frame
       waits for them. The specification gives the 8-cycle figure for a read whose lane holds no
       earlier read.
     - none (``read_beats`` probes one read a frame)
   * - RV-10
     - A restart of peer p reaches complete in cycle s, and tx moves p's stream generation at the end
       of cycle s+1. A grant that tx takes in s+1 is in the old stream, its frame is lost, and its
       deadline armed in s+2 got no restart flag. Its expiry then marks a generation that no answer
       can clear.
     - low
     - A second registered copy of the restart. The flag counts a restart of the tag's peer in the
       arm's own cycle and the two before it. A restart three cycles before the arm is not counted,
       because that grant is in the new generation or ended by tx, so its mark stays (DR-03).
     - ``restart_grant`` (complete unit)
   * - RV-11
     - Review of PD-12: closing a frame for its carried age while its first beat holds only part of
       an element would send an element cut short, which the peer discards at every replay.
     - high
     - The close acts only at an element boundary of a frame that holds at least one element.
     - ``a_first_close`` (assertion in the packer), ``tx_ack_hold`` (tx unit)
   * - RV-12
     - Review of PD-13: a replayed frame of 11 or 12 beats to another peer opens in the cycle in which
       news for P appears, or the cycle after. A replayed frame cannot be ended early, so P's
       control frame leaves 13 or 14 cycles after rx's report (17 or 18 after the frame), and a
       MAC TX stall while the replay opens behind queued beats can add one more. Holding replays
       back for two cycles after each frame end on MAC RX would cover a single frame end, but not
       news that keeps arriving every other cycle, and it starves replays without a cap.
     - medium
     - Fixed by RV-16, with the wait bounded by RV-18.
     - ``tx_ack_replay`` (tx unit)
   * - RV-13
     - Review of PD-13: with slot 0 taken again, one frame can be counted twice in
       ``CNT_NAK_TX``, or a NAK counted that the refreshed slot 0 replaced with a newer ACK.
     - low
     - Not changed. It is listed in the README's known issues.
     - none
   * - RV-14
     - Review of PD-14: a peer whose acknowledgements are late replays one-beat frames of three
       answers, and every duplicate still queues the items of its first beat. After a burst of every
       answer, 281 such duplicates fill the queue, and the in-order frames behind them overrun.
     - low
     - Not changed. No answer is lost: the overrun frames are answered NAK(expected) at each
       arrival. It is listed in the README's known issues.
     - none
   * - RV-15
     - Review of PD-14: with the NAK of an overrun in-order frame sent only once per expected value,
       a replay that overruns again got no answer and waited for the retransmit timer.
     - medium
     - An in-order frame that overran is answered NAK(expected) at every such arrival, and gap NAKs
       stay once per value.
     - ``rx_rsp_overrun_16`` (rx unit), ``make model`` (``rx_responses``, ``overrun_timed``)
   * - TP-01
     - A write refused by the guard posts its fail answer, which the completion path takes in the
       cycle after the allocation. The entry's state is only set up at the end of that cycle, so the
       answer would be routed by the frame number and source of the entry's previous use.
     - high
     - A fail answer taken in that cycle takes the frame number and source from the allocation
       registers, as an atomic's already did.
     - ``target_random_1`` to ``_3`` and ``target_stress`` (target unit), ``a_comp_used``
   * - TP-02
     - A session restart of a write's source falls in the cycle between its allocation and its
       set-up. The restart marks only entries in use, so it misses the new entry, and the answer of
       the abandoned session reaches tx.
     - high
     - The set-up drops the entry for a restart of the allocation cycle (registered) and of its own
       cycle.
     - ``target_restart``, ``target_late_restart`` and ``target_abandon_head`` (target unit)
   * - TP-03
     - With R registered at the port and RREADY taken from the buffer's count alone, a beat accepted
       while the buffer has one free entry, with another beat in the port register, finds no room a
       cycle later.
     - high
     - RREADY (and BREADY) counts the registered beat as taken.
     - ``a_r_room`` and ``a_b_room``, ``target_random_1`` (R and B held by the target's ready)
   * - TP-04
     - An atomic's R looks up its unit and slots in the port register. If it arrived there before
       the atomic's unit and slots were recorded, it would be written into another unit.
     - medium
     - Not changed. The unit is recorded the cycle after the release and the slots the cycle after
       that, while the AW leaves at the earliest the cycle after the release and R follows its
       handshake, so the R is in the port register in the cycle the slots appear at the earliest.
     - ``atomics`` (top level), ``target_random_1`` to ``_3`` (target unit), ``a_r_write_known``
   * - RV-16
     - Node 0 writes 256-byte blocks to Q in frames of 11 beats, one in eight is lost and replayed,
       and P sends one-beat frames at random. A replay to Q opened in the cycle P's news appeared.
       P's control frame followed the 11-beat replay and left 17 cycles after P's frame. With the
       news for Q itself, the replay had sampled Q's old acknowledgement.
     - medium
     - rx announces every request or response frame end two cycles before its news can be pending
       (``ack_soon``). The replay buffer marks frames of 11 lines or more, and such a replay opens
       only when no news can appear in its first two cycles. Nothing new opens while it waits.
     - ``tx_ack_replay_open``, ``tx_ack_replay`` (tx unit)
   * - RV-17
     - Node 0 and P write 64-byte blocks to each other. A request frame of 10 beats to P was not cut
       for P's news, on the assumption that the next frame to P leaves right after it. At its end
       the control frame for P gave way to a response frame to P whose element was still being
       fetched. That frame opened empty and showed its first beat three cycles later, 18 cycles after
       P's frame.
     - medium
     - A due control frame gives way only to a frame to its peer that shows slot 0 as early: a
       replay that opens in that cycle, or a data frame whose first element is queued and joins
       slot 0 as it opens. A data frame with a larger element, or one whose element is still being
       fetched, takes its place only while the news is at most 6 cycles old.
     - ``tx_ack_stage`` (tx unit)
   * - RV-18
     - Review of RV-16: a replay of 12 beats is due to Q while P sends one-beat request frames every
       three cycles. Each frame end holds the replay for two cycles and its control frame takes the
       third, so the replay never opens. Nothing new opens either, so the node sends only control
       frames until P's 256 read tags are outstanding (about 770 cycles, about 6,000 with the load
       spread over eight peers). Capping frames at 40 slots would remove the wait.
     - medium
     - Replaced by RV-24. A cap on the wait let acknowledgements leave 17 or 18 cycles after their
       frame, and a cap of 40 slots would break the four 256-byte writes a frame that the
       requirements ask for.
     - ``tx_ack_soon_always`` (tx unit), ``ack_long_wait`` (top level)
   * - RV-19
     - Review of RV-17: a 64-byte write to P (four slots) is queued as a frame to P ends at age 10.
       The control frame gives way, but the write does not join slot 0 in the opening cycle, so the
       first beat leaves a cycle later than the control frame would, at age 13.
     - medium
     - A queued element of three slots at most joins slot 0 as the frame opens and always gives
       way. A larger one takes the control frame's place only while the news is at most 7 cycles
       old, so its first beat still leaves within 12 cycles.
     - ``tx_ack_stage`` (tx unit)
   * - RV-20
     - tx laid out alone misses setup at the slow corner. The worst path runs from the element
       queue's read pointer through the frame choice to ``ack_sent_valid_o``, with ``sess_up_i``
       into the same choice. Most failing endpoints are registers fed from inputs: ``ack_in_i`` into
       the window adders, ``peer_wanted_i`` and ``sess_up_i`` into the control-frame picks, and
       TREADY into the replay's line reads. In whole-block synthesis the second control-frame pick
       misses at ``next_q``.
     - medium
     - ``link_peer_o``, ``ack_sent_valid_o`` and ``ack_sent_peer_o`` come from flops a cycle after
       the frame choice, and slot 0 is completed with the link state in that cycle, so no cycle is
       added to a frame. A second sample of an open frame's slot 0 names the frame's peer through a
       select from flops. ``ack_in_i`` and the session-due term are registered, and the replay's
       read leaves out the beat leaving in its cycle. The second pick is formed in full for each
       peer that can be shown.
     - ``make pnr PNR_UNITS=hsk_tx``, ``make synth``, tx unit list
   * - RV-21
     - Review of RV-20: with ``ack_sent_valid_o`` registered but the link state still sampled as the
       frame opens, rx would clear in the next cycle news that a frame end of the sample cycle had
       set, and ``ack_pending_i`` would show the sampled peer as due for one more cycle.
     - medium
     - ``link_peer_o`` is registered too, so rx shows, tx samples and rx clears in the same cycle,
       as before. ``hsk_tx_ctrl`` leaves that peer's ``ack_pending_i`` out for the sampling cycle,
       whose news the sample carries.
     - ``ack_sent_cycle``, ``ack_two_way`` (top level), tx unit list
   * - RV-23
     - Review of RV-17 and RV-20: a frame to P closes because the output would run dry, in the cycle
       its last element is packed, with news for P at an age that ``own_take`` allowed. The control
       frame for P opened only in the next cycle, a cycle later than ``own_take`` assumes.
     - low
     - A due control frame opens in the cycle of every frame end. With the frame choice registered
       towards rx, TREADY in that close reaches registers only. No frame opens after a frame that
       ends in the cycle of a second sample of its slot 0, so that two samples never meet.
     - ``tx_ack_stage``, ``tx_ack_restart`` (tx unit)
   * - RV-22
     - Review of RV-20: a frame whose slot 0 is completed in the cycle of rx's session restart or
       the next, or in the cycle after our own restart, samples the new session with a sequence
       number of the old stream. A second sample of slot 0 taken a cycle after its decision would
       let the first beat leave without it, unless that beat is held for a cycle.
     - medium
     - Such a frame becomes a control frame as its slot 0 is completed. A second sample is taken in
       the cycle of its decision, as before, with the ports naming the open frame's peer from flops
       through a short select.
     - ``tx_session_open``, ``tx_ack_hold``, ``tx_ack_restart`` (tx unit)
   * - TT-04
     - rx reports an acknowledgement for P in the cycle of P's session restart. With the register on
       the acknowledgement fields the replay control sees it together with the restart.
     - low
     - The replay control ignores it, which leaves the same counts, because the restart returns
       every ended frame. A NAK or BUSY acts a cycle later, which no bound limits.
     - ``tx_ack_restart``, ``tx_session_open`` (tx unit), ``busy_not_down``, ``restart_burst`` (top
       level)
   * - TT-05
     - A replayed frame reads its next line without counting the beat that leaves in the same
       cycle. With the output full the read waits a cycle, which could leave the output empty inside
       the frame.
     - medium
     - Reads go on every cycle while two or three beats are queued, so the output never runs dry
       before the frame's last line.
     - ``a_tvalid_in_frame`` (assertion in the packer), ``link_drop``, ``packed_replay`` (top level)
   * - TT-06
     - The control-frame waits take MAC TX's stall from a register. A wait that started in a
       stalled cycle and counted the stall a cycle late would read one less than the age that the
       acknowledgement bound counts.
     - medium
     - A wait starts at 1 as though its first cycle were not stalled, so it never reads less than
       that age and at most one more after a stalled cycle.
     - ``tx_ack_hold``, ``tx_ack_many`` (tx unit), ``ack_two_way_bp`` (top level)
   * - TT-07
     - With grants and answers queued in front of tx's front end to take its readies off the ports,
       a read accepted into the grant queue as node 0 restarted its session with node 1 waited for
       that session. The shaper no longer held it and stopped asking for node 1, so no session
       frame fell due and the session never came back (the watchdog of ``abandon_answer``). A
       review also showed a held head blocking every other peer's grants, and a grant waiting across
       an abandonment meeting a reused tag.
     - high
     - The queues are not in the design. The readies stay same-cycle paths. tx's layout keeps
       their pins in one group next to the front end, which meets setup on them.
     - ``abandon_answer`` (top level), ``make pnr PNR_UNITS=hsk_tx``
   * - RV-24
     - Review of RV-18, from a load at the ports: node 0 replays frames of four 256-byte writes to
       node 2 while peer 1 ends response frames about every three cycles. Each frame end holds the
       replay for two cycles, so it waits the whole 64 cycles and opens in the cycle in which the
       news of peer 1's last frame appears. That news waits for the 11 beats and leaves 17 cycles
       after its frame (``ack_replay_storm_rsp``, seeds 9001 to 9003).
     - medium
     - The 64-cycle cap is gone. rx names from flops the frame end that its streams take in each
       cycle, and while a long replay is next the packer sends that frame's peer an early control
       frame, which samples its news in the cycle the news appears. A long replay opens when no
       news of another peer can appear unsampled in its first two cycles, which needs one cycle
       without a frame end of another peer, and it may open as a control frame pushes its beat.
     - ``tx_ack_soon_always``, ``tx_ack_storm_12`` (tx unit), ``ack_replay_storm_rsp``,
       ``ack_replay_storm``, ``ack_replay_storm_12`` (top level)
   * - RV-25
     - Seen in the storm test of RV-24: a replay of 12 beats opens in cycle c behind two beats
       while frames of three other peers end on MAC RX in cycles c - 2, c - 1 and c, and MAC TX
       holds the beat at the head in cycle c. The third peer's control frame follows the replay and
       the two others, 17 cycles after its frame, because the stall came before that frame ended
       and is not left out for it.
     - medium
     - Not changed. Once the replay has opened, its beats and the control frames of the earlier
       frame ends come first, and rx shows the packer no frame end later than c - 3 when the replay
       opens. Each such stall adds a cycle for the third and later frame end (the second stall for
       11-beat replays).
     - ``tx_ack_storm_stall`` (tx unit), the Verilator build of ``ack_long_wait_12`` (top level)
   * - RV-26
     - Review of RV-24: MAC TX holds a beat for 20 cycles while one-read frames of 17 other peers
       end on MAC RX. Each acknowledgement needs a frame of its own, and they leave one a cycle once
       the stall ends, so the 17th leaves 17 counted cycles after its frame, with or without a
       replay. Behind a 12-beat replay at the wire's pace about 17 frames end while the replay
       leaves, and the last control frames reach 17 to 22 cycles.
     - medium
     - Not changed. No order of frames meets the bound there, because stalled cycles are left out
       of each frame's count only after that frame ends, while the frames that answer it leave one
       a counted cycle. It is listed in the README's known issues.
     - none (reasoned, and a cycle model of the review)
   * - RV-27
     - Review of RV-24: a 12-beat replay opens in cycle c, peer 5's frame ends in c - 2 and MAC TX
       holds the replay's first beat from c + 2 to c + 7, during which peer 9's frame ends. Both
       waits start at 1 and stay there through the stall, so the round robin can send peer 9's
       control frame first, and peer 5's leaves 17 cycles after its frame.
     - medium
     - Not changed. The waits leave out stalled cycles from rx's report on, not from the frame's
       end. It is listed in the README's known issues with RV-25.
     - ``tx_ack_storm_stall`` (tx unit)
   * - RV-28
     - Review of RV-24: a long replay opens only in a cycle in which rx takes no frame end of another
       peer, and a MAC RX that handed over frame ends in every cycle would hold it, and every new
       frame, for as long as that lasted. With MAC TX at the wire's pace the output keeps more than
       two beats queued behind the early control frames, which drain only a little faster than the
       frame ends that cause them, so a long replay can wait tens to hundreds of cycles.
     - medium
     - Not changed. MAC RX delivers frames at the wire's rate (a frame of one element takes at least
       88 wire bytes against 75 a cycle), so a cycle without a frame end comes within a few cycles.
       The longest wait is measured by ``ack_long_wait`` and the tx storm tests and given in the
       README, with the cost of one control frame per frame end of another peer during the wait.
     - ``ack_long_wait`` (top level), ``tx_ack_soon_always`` (tx unit)
   * - RV-29
     - Review of RV-24: the link is disabled while a frame from P is arriving, and its frame end
       would be turned into an early control frame on MAC TX with the link disabled.
     - medium
     - No fault: an early control frame goes only while a long replay is next, which needs the link
       enabled, like every other frame.
     - ``a_early_turn`` and ``a_no_start_link_off`` (assertions in the packer); no test drives it
   * - RV-30
     - Seen in the gate-level ``atomics`` run from X after the front end formed its take for each
       value of the two peer hits: with no response offered, the response's unknown peer made its
       hit unknown, and the netlist's select of the take by the hits passed the unknown on, so node
       0 never took its answers and the peers' atomics ended with SLVERR at their deadline. The RTL
       and a netlist from random values were right, because the take is the same for either hit of
       an idle offer.
     - medium
     - The hits are formed only for a valid offer, which leaves the function unchanged.
     - ``make gate GATE_NODES=1`` (``atomics`` from X)
