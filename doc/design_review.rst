Design review
=============

The architecture plan was reviewed against the requirements before design
work started, and again after the first protocol rules were written. Each
row below is a failing case that a reviewer worked through, with what we
changed. Tests named ``dir/name`` are top-level tests of the test plan
(``test_plan.rst``); the README lists those that still fail. ``make -C model`` and
``make -C model cases`` are the model checks of the same chapter.

.. list-table::
   :header-rows: 1
   :widths: 6 34 9 31 20

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covered by
   * - O1
     - Memory answers a writer with P and all tokens. A reader between memory
       and the writer takes the message whole, reads, keeps everything, and
       the writer waits for ever.
     - serious
     - A requestor that takes a whole data message merges its dest, fdest and
       store-pending (take rule 4), so the reader hands everything on.
     - ``four_agents/reader_between``, ``make -C model``
   * - O2
     - Two writers on opposite sides each take half the tokens, one of them
       with P, and neither passes its half on.
     - serious
     - A writer without P that has recorded a store forwards its tokens at
       once. The model later narrowed take rule 2 so that a writer without P
       takes only messages with P and never holds tokens the P holder needs.
     - ``four_agents/opposite_writers``, ``make -C model``
   * - L1
     - A request is forwarded in stage 0 and decided in stage 1 or 2. A victim
       or upgrade injected in between is answered twice or not at all.
     - serious
     - The stop is the ordering point: the decision uses the MSHR and victim
       state of the cycle the request passed, and local requests, pushes and
       hand-overs for the line wait while it is in the pipeline. The pipeline
       model added that the queue holds the line's message while the request
       is in stage 0 or 1.
     - ``four_agents/victim_crossing``, ``four_agents/snoop_victim_race``, ``make -C model``
   * - L2
     - A read-shared hit grants unique in the cycle a snoop for a GETM takes
       every token without a probe. The L1 keeps a unique copy nobody probes.
     - serious
     - Stage-2 set and way of both pipelines are compared and the core
       replays on a busy line. The pipeline model added return lookups to the
       busy lines.
     - ``four_agents/hit_vs_snoop``, ``four_agents/snoop_lookup_evict``, ``make -C model``
   * - L3
     - Absorbing a return needs a tag lookup that cannot be made before the
       message leaves, so returns circulate until they fill a subring.
     - serious
     - Take decisions use flip-flop state only. Returns without P go into a
       return buffer and are looked up through the snoop pipeline in cycles
       with no request.
     - ``four_agents/random_1`` to ``random_3``, ``make -C model``
   * - L4
     - A reader copies a token from a hand-on before its request reaches the
       P holder, which then sends it P after it has finished. P circulates.
     - serious
     - A reader copies only once its own request has come back, never from a
       return, and a queued hand-on absorbs passing reads (second review,
       case 4). A P message at its fdest untaken is an error.
     - ``four_agents/proto_delayed_hand_on``, ``make -C model``
   * - L5
     - A reservation mark carried by a message that becomes a return, or by a
       malformed message, never comes back, and its owner never reserves
       again.
     - serious
     - Home-slot reservation replaces marks on messages, and the first stop
       that detects a malformed message removes it.
     - ``one_agent/malformed``, ``four_agents/malformed``,
       ``full_ring/snoop_latency``
   * - L6
     - With marks, other stops' reservations stretch the injection bound to
       35 cycles.
     - moderate
     - Home slots bound the wait at 2N - 1 = 31 cycles. A return that finds
       no buffer room adds a revolution and is listed as a limit.
     - ``full_ring/snoop_latency``
   * - L7
     - A snoop reads the array's old copy while an accepted L1 writeback is
       still being written.
     - moderate
     - L1-present is cleared only once the writeback data is in the array,
       and snoop reads take data from a pending writeback or fill.
     - ``four_agents/wb_then_snoop``, ``one_agent/wb_order``
   * - B2
     - The first injection bound was 39 cycles by the plan's own numbers and
       unbounded when a marked message became a return.
     - serious
     - Home-slot reservation with the want bit set after one cycle.
     - ``full_ring/snoop_latency``
   * - B3
     - The 6-cycle snoop target at 75% occupancy had one slot chance.
     - serious
     - The snoop-copy read is issued in stage 0, token answers are ready in
       stage 2 and data in stage 3, which gives four slot chances. The RTL
       still reached the ring a cycle late, because a data answer took its
       slot only once its line was staged. The issue window now offers a data
       answer in stage 2 and the stop sends its line a cycle after the slot,
       straight from the data array's output register.
     - ``full_ring/snoop_latency``, ``dv/unit/snoop_engine`` latency test
   * - B4
     - A descriptor waiting for an L1 probe held up a plain answer behind it
       to cycle 12 or later.
     - serious
     - Only descriptors of the same line keep their order.
     - ``four_agents/probe_then_plain``
   * - B5
     - A reader that copied early drew a second answer, so the 312-entry
       queue had no bound.
     - serious
     - Take rule 3 and per-line order give one answer per outstanding remote
       request. The pipeline model added that a return buffer entry stays
       taken until its return has left, because re-injected returns were not
       in the bound.
     - the queue depth assertion in every random run, ``make -C model``
   * - B6
     - A stream of GETMs to shared lines writes the snoop copy every cycle
       and starves core lookups of one bank.
     - moderate
     - Fixed later. Both tag copies now sit in masked 1R1W register files
       whose write ports are apart from their read ports, and every read
       merges the writes that have not landed, so a core lookup never waits.
       A fill or eviction that changes tokens still waits while snoop writes
       hit its bank every cycle, which limits itself in the same way.
     - ``four_agents/hit_under_token_snoops`` (every hit at 8 cycles),
       ``four_agents/hit_under_snoop``, ``dv/unit/tag_array`` test
       ``token_storm``
   * - R1
     - The L1 evicts a dirty line into its writeback buffer while
       ``core_wb`` is stalled and then reads the line again. The L2 hits with
       the old value and later takes the writeback as if the L1 no longer
       held the line.
     - serious
     - The L1 sends no request for a line until its writeback's last beat is
       accepted, and the L2 orders later requests after the writeback.
     - ``one_agent/wb_order``
   * - R2
     - Two writers record each other, and the second sends P and all tokens
       to the first after the first has finished. The line is discarded.
     - serious
     - Taking P drops the records made before that cycle, and every sender of
       a queued P message adds the requests that pass it.
     - ``four_agents/proto_two_stores``, ``four_agents/proto_two_stores_memory``, ``make -C model cases``
   * - R3
     - A return with P sits in a return buffer while a GETS passes it and
       memory, and reaches memory after the GETS has gone. The reader hangs.
     - serious
     - Only returns without P are buffered. A P return passes to its home
       memory stop unless a requestor takes it.
     - ``four_agents/proto_p_return_overtaken``,
       ``make -C model cases``
   * - R4
     - A reader copies from a delayed hand-on and completes, then receives
       the P answer that its sender queued after the hand-on. P is lost.
     - serious
     - A GETS that passes a queued reads-only hand-on extends its fdest and
       gets no separate answer. A GETM is still answered after it.
     - ``four_agents/proto_delayed_hand_on``, ``make -C model cases``
   * - R5
     - A reader completes with P and two tokens and records another reader.
       Keeping P and a token leaves no tokens to send, and the second reader
       hangs.
     - serious
     - A holder of P with fewer than 16 tokens and only reads recorded sends
       P, all its tokens and the line, and each reader takes it whole in
       turn.
     - ``four_agents/proto_few_token_reader``,
       ``make -C model cases``
   * - R6
     - A stop that leaves reset a cycle early counts the slots one off, fills
       its neighbour's reserved slot every revolution and starves it.
     - serious
     - Stop 0 marks slot 0 after reset and every stop aligns its counter to
       the mark before it injects. Not covered by the models, which do not
       model slots.
     - ``four_agents/proto_slot_mark``, ``four_agents/proto_slot_mark_stop0``, ``dv/unit/ring_stop`` test ``stagger_small_1``

Faults found in the landed RTL
------------------------------

Random traffic on four agents, directed tests written from the specification
and a read of the RTL found the faults below after the first version landed.
Rows marked open are listed in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 34 9 31 20

   * - id
     - failing case
     - severity
     - fix or reason for none
     - covered by
   * - F1
     - ``random_1``, line 0x44a at cycle 1490. The L2 accepts a writeback
       while a probe of its line waits for the L1's answer, and drops it as
       crossing the probe. The L1 has already emptied its buffer and answers
       clean, so the store is lost.
     - serious
     - The first beat of a writeback waits while a probe of its line is
       offered or unanswered.
     - ``four_agents/random_1``, ``random_2``, ``reset_traffic``
   * - F2
     - ``random_1``, line 0x41a at cycle 3805. A queued answer that keeps P
       reads its array way after that way was evicted and refilled, and sends
       another line's data.
     - serious
     - Once the line's victim entry is prepared, the answer reads the line
       from the victim buffer.
     - ``four_agents/random_1``
   * - F3
     - ``random_1`` in Verilator. The MSHR file drops a forward push when its
       line turns busy, which breaks the valid/ready rule between units.
     - moderate
     - Pushes and tag writes are raised only in a cycle in which they are
       taken.
     - ``four_agents/random_1``, the outbound queue's hold assertion
   * - F4
     - ``random_3``, line 0x455. A stop answers a GETM with P from its tags and
       injects its own GETM before that answer leaves. The receiver records
       the GETM, drops the record when it takes P, and both writers wait.
     - serious
     - The outbound queue reports 32 line groups that have a data message
       queued, and no local request of such a group leaves.
     - ``four_agents/random_3``, ``four_agents/proto_request_behind_hand_on``
   * - F5
     - More than 16 answers with P queued at one stop. A passing reader finds
       no open-message entry and is neither answered nor recorded.
     - serious
     - The table holds (agents - 1) x MSHRS + VICTIMS + RETURN_ENTRIES
       entries, the bound stated in the protocol chapter.
     - ``four_agents/open_overflow``, ``dv/unit/snoop_engine`` test
       ``open_burst``
   * - F6
     - A victim with P and fewer than 16 tokens is handed to its COLLECT, and
       a request passes before the COLLECT is injected. No stop answers it.
     - serious
     - The victim entry answers until its COLLECT is injected, and the MSHR
       file then drops the COLLECT.
     - ``four_agents/victim_collect_race``, ``dv/unit/evict`` test
       ``collect_window``
   * - F7
     - A writeback reaches the L2 after the back-invalidation that collected
       its line, while the line's COLLECT keeps a way that another line now
       uses. Its beats and L1-bit clear land on the other line.
     - serious
     - A COLLECT keeps no writeback, so the writeback is dropped like any
       whose L1-present bit is clear.
     - ``dv/unit/core_port`` test ``wb_after_collect``
   * - F8
     - ``merge_into_store``. A read merged behind the agent's own read-unique
       is answered right after the unique grant, before the L1's store is
       collected, and returns the old line.
     - serious
     - While the MSHR's L1-unique bit is set, it sends PROBE_INVALIDATE and
       answers the next request only after the L1's answer.
     - ``four_agents/merge_into_store`` in all three builds,
       ``dv/unit/mshr_file`` merge cases
   * - F9
     - ``merge_limit``. A request held at the port while an earlier grant made
       the L1 unique is later answered as a hit from the array.
     - serious
     - A request offered while an earlier one for its line is open, and that
       hits a line the L1 holds unique, takes an MSHR that probes first.
     - ``four_agents/merge_limit``, ``dv/unit/core_port`` test ``merge``
   * - F10
     - ``merge_limit``. A request beyond ``MERGES`` is accepted and replays,
       and holds up other lines' requests.
     - moderate
     - The core port counts each MSHR's requests and holds
       ``core_req_ready_o`` low for that line at ``MERGES``.
     - ``four_agents/merge_limit`` in all three builds
   * - F11
     - The eviction unit withdraws a victim message or a COLLECT when its line
       turns busy or its entry is claimed.
     - moderate
     - Offers are held until taken. The outbound queue and the MSHR file's
       COLLECT port refuse an offer while its line is busy and drop one whose
       entry was claimed.
     - ``dv/unit/evict`` tests ``offer_withdrawn``, ``full_mixed``,
       ``collect_window``
   * - F12
     - Taking at the ring stop, merging in the MSHR entry and writing the tag
       array happened in the arrival cycle, 1.5 ns over the clock.
     - serious
     - The take is registered at the stop's boundary and bypassed into the
       view the next decision reads. Registering it opened two races (a take
       in the first hand-on cycle, a forward offered in a take cycle), both
       closed.
     - ``dv/unit/ring_stop``, ``dv/unit/mshr_file``,
       ``four_agents/proto_take_in_inject_cycle``
   * - F13
     - ``random_28``, line 0x420. A COLLECT claims a victim entry without P
       while its back-invalidation is still out, and the entry is freed in the
       cycle it becomes ready. The token answer waiting on it never leaves.
     - serious
     - Every claim holds the victim entry until the snoop pool releases it.
     - ``four_agents/random_28``
   * - F14
     - ``random_33`` in Verilator, line 0x410. An answer from a victim entry
       with P and all tokens leaves clean after the L1 answered its
       back-invalidation dirty, so memory keeps the old line.
     - serious
     - A line read from the victim buffer takes the entry's dirty bit when it
       is sent.
     - ``four_agents/random_33``
   * - F15
     - A probe's, a held hit's or a writeback's L1-bit write lands after its
       way was evicted and refilled, and changes the new line's L1 bits.
     - serious
     - Every L1-bit write names its line. Units holding such a write watch the
       tag array's fills and drop it when its way is filled with another
       line, and an MSHR's own probe writes no tag. A simulation-only shadow
       of the tags checks every L1-bit write.
     - ``dv/unit/core_port`` test ``probe_after_refill``,
       ``four_agents/l1_bit_reuse``, ``four_agents/core_fill_evict``
   * - F16
     - ``random_bp_7`` on one ring. The writeback buffer changes its offered
       beat when an older entry becomes eligible, which breaks the
       valid/ready rule towards the data array.
     - moderate
     - An offered beat stays locked until it is taken, and a writeback whose
       way was refilled writes no further beat.
     - ``four_agents_one_ring/random_bp_7``
   * - F17
     - The hit pipeline shows its MSHR allocation, victim and merge offers for
       one cycle and replays the request if they are not taken.
     - moderate
     - They are offered only in a cycle in which they are taken, and
       assertions check that every offer of the core port is held.
     - ``dv/unit/core_port``, the random tests
   * - F18
     - ``full_ring/snoop_latency`` at full load. The request reaches the
       holder a cycle before its home slot, which passes during snoop stage 1
       with no answer ready, and the answer waits another revolution: 33
       cycles.
     - moderate
     - A stop sets the want bit on its token and data home slots while a
       snooped request is in stage 0 or 1, so the wait counts from the
       request's arrival.
     - ``full_ring/snoop_latency``, ``dv/unit/ring_stop`` random tests
   * - F19
     - ``full_ring/snoop_probe_latency``. An answer that waits for the L1
       leaves up to 8 cycles after the probe answer with one data slot in
       four free.
     - moderate
     - The probe service gives a snoop engine its done pulse in the cycle
       after the L1's last answer beat, the data array lays a probe beat that
       still waits for its write over snoop reads of its line, and the
       answer's slot wakes in the done cycle.
     - ``full_ring/snoop_probe_latency``,
       ``full_ring_small/snoop_probe_latency``, ``dv/unit/core_port``,
       ``dv/unit/snoop_engine``
   * - F20
     - Verilator from a random start state. The ring stop's registered take
       starts set, sees no reset edge and shows a take in reset.
     - minor
     - The registered take's valid is gated with reset, like the ring
       outputs.
     - every top-level test in Verilator
   * - F21
     - ``random_bp``. The testbench L1 chose a request's kind when its command
       started and offered a read for a line it had since been granted unique
       and written, which the interface page does not allow.
     - testbench
     - The L1 model chooses the kind when it first offers the request and
       checks that rule on its own offers.
     - ``random_bp_1`` to ``random_bp_8`` in the three four-agent builds
   * - F22
     - A snoop's downgrade probe waits in the outbound queue, or behind other
       probes, where the core port cannot see it. A miss hands the line's way
       to the evict unit and the new line fills it first, so the late probe's
       L1-bit write clears the new line's L1-unique bit and another agent's
       read of the new line misses the L1's store. A miss for the probed
       line could also take a second way while the first still has
       L1-present set.
     - serious
     - The outbound queue counts each line group's probes until the probe
       service takes them and exports a registered bit per group. Stage 3 of
       the hit pipeline holds a miss or merge while its line's or victim's
       group bit is set, and hits keep their latency.
     - ``four_agents/queued_probe_victim``, ``dv/unit/core_port``
       ``probe_behind_queue`` and ``random_3``
   * - F23
     - A data message with count 0 passes every stop, becomes a return at
       its fdest and trips the return buffer's assertion.
     - moderate
     - The count includes P, and every agent stop removes a message of
       either subring with count 0 as ``ERR_TOKEN_COUNT``.
     - ``four_agents/err_data_no_tokens``, ``dv/unit/ring_stop`` directed
   * - F24
     - A data message with P reaches its fdest untaken while its dest names
       the line's memory stop, and goes on instead of raising
       ``ERR_PRIO_RETURN``.
     - minor
     - The P-return check no longer looks at dest.
     - ``four_agents/err_prio_return``, ``dv/unit/ring_stop`` directed
   * - F25
     - A buffered return is absorbed into a line that holds 16 tokens, or a
       snoop answer gathers more than 16 from the tags, the victim entry and
       the returns. The wrong error kind is raised, an assertion fires and a
       malformed descriptor is sent.
     - moderate
     - The line or answer is held at 16 and ``ERR_MERGE_OVERFLOW`` is raised.
       The assertion now checks only the tag write, which the design bounds
       itself.
     - ``four_agents/err_overflow_return``, ``dv/unit/snoop_engine``
       ``overflow``
   * - F26
     - A miss takes a dirty data message without P and keeps the dirty bit,
       so a clean-looking line is dirty without P.
     - serious
     - The dirty bit of a message without P is dropped and
       ``ERR_UNEXPECTED_MESSAGE`` is raised.
     - ``four_agents/err_unexpected_dirty``, ``dv/unit/mshr_file`` errors
   * - F27
     - Two errors found by one unit in one cycle (a stop's token and data
       subrings, or an overflow beside an unexpected message) record only one.
     - minor
     - The second is reported in the next cycle.
     - ``dv/unit/ring_stop`` directed, ``dv/unit/mshr_file`` errors
   * - F28
     - ``four_agents_one_ring/random_bp_6``. A snoop probe waits in its
       outbound queue while its way is handed to the eviction unit and
       refilled, and its L1-bit write clears the new line's L1-unique bit.
     - serious
     - A probe whose way was handed over is marked stale when it is taken,
       and its L1-bit write is dropped.
     - ``dv/unit/core_port`` ``probe_after_hand_over``,
       ``four_agents_one_ring/random_bp_6``
   * - F29
     - ``rsp_backpressure_snoop``. While the L1 holds ``core_rsp_ready`` low,
       a queued probe of the held response's line blocks every later probe,
       and once the four-entry queue is full the probers too, so snoops of
       other lines wait for the L1.
     - moderate
     - The probe service sends the oldest waiting probe whose line has no
       response, writeback or stage-3 hit on its way, so only a probe of a
       held line waits, while fewer than four such probes wait. Probes of one
       line keep their order. Every probe carries its prober's tag (window
       slot, MSHR or victim index), the done pulse returns it, and each
       prober releases the named probe.
     - ``four_agents/rsp_backpressure_snoop`` in the four small builds,
       ``dv/unit/core_port`` ``probe_past_held`` and ``probe_out_of_order``
   * - F30
     - Found by reading. A victim entry on the COLLECT route is freed once its
       COLLECT's hand-on leaves, and the probe service marks a snoop's probe
       stale only while a victim entry holds the probe's line and way. If a
       snoop answered the line with tokens only and its invalidation still
       waited in the outbound queue, the entry could be freed first and the
       probe's L1-bit write could land on a new line in the way.
     - not reachable
     - No logic change. A probe comes only
       with an answer from the tags, and while a victim entry holds a line the
       tags hold none of its tokens. The entry answers every request until it
       sends, the COLLECT records them after that, and the hit pipeline
       replays any miss of the line while the entry is allocated. The other
       order is closed too: a miss hands over no victim while a snoop's probe
       of the victim's line is counted in its outbound queue's group bits or
       held by the probe service. Our own GETM cannot bring the line back into
       the way before the probe either, because it needs the token that the
       waiting answer carries, and that answer leaves only after the probe.
       Two assertions now state both halves (``a_probe_not_victim`` in the
       snoop pipeline, ``a_victim_not_probed`` in the hit pipeline).
     - ``victim_token_probe`` in the four small and three full-size option
       builds
   * - F31
     - Found by reading. A snoop answer that reads the array after its way was
       handed to a victim entry reads the victim buffer instead, and keeps the
       dirty bit it was decided with. Only a message read as ``SRC_VICTIM``
       takes the entry's dirty bit, which the L1's answer to the
       back-invalidation may have set, so such a moved read could leave clean
       with dirty data and memory would keep the old line.
     - not reachable
     - No logic change. Only a message
       with P carries a dirty bit, and every message with P that reads the
       array leaves its way with P and no tokens until it has left. The core
       never picks such a way as a victim. The reads that are moved belong to
       copies for a GETS and to reads-only hand-ons, which carry no P, and
       the victim buffer holds the line as the L1 last wrote it. The entry's
       own message then takes its dirty bit. The assertion
       ``a_moved_read_without_prio`` in the issue window states the rule.
     - ``victim_moved_read`` in the four small and three full-size option
       builds
   * - F32
     - A ring stop finds errors on both subrings in two cycles running. The
       data subring's error owed from the first cycle is overwritten by the
       second cycle's, so its kind can be missing from ``ERR_STATUS``. The
       MSHR file loses an owed unexpected message the same way, and the core
       port drops a writeback error found beside a probe-answer error.
     - moderate
     - Every unit sends one registered event a cycle with a mask of every
       kind it found and the address of the one it offers for capture. The
       register block ORs the masks into ``ERR_STATUS``, and the interface
       page states which error of one cycle is captured.
     - ``four_agents/spec_err_three_kinds``, ``dv/unit/regs``
       ``error_masks``, ``dv/unit/mshr_file`` ``error_masks``,
       ``dv/unit/ring_stop`` directed and random
   * - F33
     - A local request was held while any data message of its line group
       was queued at its stop. Other agents' reads of this stop's lines of
       the group could keep such messages queued, so the request had no bound
       of its own on its wait (177 cycles behind 18 answers in
       ``four_agents/hold_behind_data``, 2,381 behind 77 in
       ``full_ring/hold_behind_data``).
     - serious
     - The outbound queue counts each group's data messages in two epochs,
       and every data message keeps the epoch it was pushed in. A waiting
       request flips its group's epoch and waits only for the old epoch and
       for the data messages of its own line, so its wait behind the group
       ends within 2Q x (2N - 1) cycles. The protocol chapter gives the proof
       and the own-line exception, and the decision still reads only flops.
     - ``four_agents/hold_bound``, ``hold_bound_two`` and ``hold_own_line``
       (the bound and the own-line rule, checked from the ring monitor) in
       the four small builds, ``hold_bound`` also in ``full_ring_small`` and
       (``make regress``) ``full_ring``, ``four_agents/hold_behind_data`` in the four small
       builds and ``full_ring_small``, ``dv/unit/mshr_file`` ``hold`` and the random
       tests against a stand-in queue, the epoch checks of every
       ``dv/unit/snoop_engine`` test, the MSHR file's per-line assertion
       ``a_inject_not_behind_data`` in every run
   * - F34
     - Home slots were reserved while any snooped request was in stage 0 or
       1. Under stores from every agent at full load in the 16-stop ring,
       about 96% of the reserved token slots and 62 to 72% of the reserved
       data slots came back empty, and the data subrings delivered 1.21
       messages per cycle against 1.62 to 1.74 when only real answers
       reserve.
     - moderate
     - Open, reduced. Stage 1 now reserves only for its answer, on the
       subring the answer takes. Stage 0 still guesses, because a home slot
       that passes in the arrival cycle would otherwise go by and the
       full-load bound would become 2N + 1 = 33 cycles against a target of
       32. Its guess leaves out lines with an outstanding MSHR and the token
       slot for a read. That halves the token reservations and lifts the data
       subrings to 1.43 to 1.44 messages per cycle, but 95 to 97% of the
       reserved token slots and 54 to 67% of the data slots still come back
       empty.
       The figures are in the protocol chapter.
     - ``full_ring_small/slot_use``, ``full_ring/slot_use``, the proof
       ``ring_slot_bound``, and the same test on copies of the design with
       other reservation rules
   * - F35
     - A stop holds a line written by its L1. A GETS draws a downgrade, which
       the L1 answers dirty, and a GETM that passes just before or after it
       draws P. The P answer had its own clean probe answer, or was decided
       before the dirty answer reached the snoop tag copy, and left clean, so
       memory would later keep the old line.
     - serious
     - The outbound pool keeps the lines of the last four dirty L1 answers,
       and stage 1 ORs a matching record into a P answer's dirty bit. P
       messages already queued at the answer take a per-entry flag at
       injection. Four records suffice because the probe service holds four
       probes and writes the tags in answer order.
     - ``four_agents/dirty_prio_after_downgrade`` (GETM offsets -12 to +24)
       in ``four_agents`` and ``four_agents_one_ring_no_exclusive``, in
       ``full_ring`` under ``make regress``, ``dv/unit/snoop_engine``
       ``dirty_race``, the assertion ``a_prio_leaves_dirty``
   * - F36
     - The L1 answers an MSHR's invalidation from its writeback buffer and
       sends the writeback after the answer. The writeback was kept and
       written after the MSHR's next grant of the line, clearing the granted
       copy's L1 bits, so a later GETS was answered without a probe and the
       L1's newer store was lost.
     - serious
     - A writeback is written only while the MSHR that holds the line, or
       else the tags, count the L1 unique. Answered MSHR probes whose done
       pulse is still on its way count as crossing. The interface page states
       the drop rule as the L1 sees it.
     - ``four_agents/wb_after_probe_answer`` in ``four_agents`` and
       ``four_agents_one_ring_no_exclusive``, in ``full_ring`` under ``make
       regress``, ``dv/unit/core_port`` ``wb_crossed_snoop`` and
       ``wb_crossed_mshr``
   * - F37
     - A downgrade answered from the L1's writeback buffer left the line
       counted as held by the L1. The crossing writeback was dropped without
       clearing anything, and a queued UPGRADE was granted unique with one
       dataless beat to an L1 that had no copy.
     - serious
     - A dropped writeback clears the L1 bits in the MSHR of its line (which
       ignores the clear once it has answered the L1 again) or in the tags,
       so the UPGRADE is answered with two data beats.
     - ``four_agents/upgrade_after_wb_probe`` in ``four_agents`` and
       ``four_agents_one_ring_no_exclusive``, in ``full_ring`` under ``make
       regress``, ``dv/unit/core_port`` ``wb_crossed_mshr``
   * - F38
     - A writer's GETM passes a stop whose reads-only hand-on waits for its
       probe answer. The hand-on left without store-pending, a reader on the
       way copied a token from it, and the writer waited for ever one token
       short (or P reached a stop that no longer wanted it).
     - serious
     - A queued hand-on stays open until it leaves, and every passing GETM or
       COLLECT sets its store-pending. The message-level model then showed a
       reader named by the hand-on that lies past the writer waiting for
       ever, so a reader that has recorded a GETM or COLLECT may copy from a
       store-pending message and sends the token on with its record (take
       rule 3).
     - ``four_agents/hand_on_passed_by_getm`` in ``four_agents`` and
       ``four_agents_one_ring_no_exclusive``, in ``full_ring`` under ``make
       regress``, ``dv/unit/snoop_engine`` ``queued``, ``make -C model
       cases`` (``handon_store_pending``, ``copy_with_write_record``)
   * - F39
     - A queued victim with P was extended as a P answer instead of turned
       round. It left with dest naming the home stop and fdest a reader, a
       writer without P took it, and the merge dropped the reader because
       dest named the home stop, so the read was never answered.
     - serious
     - A queued message whose dest names the home stop is a victim or return.
       Any request turns one with P round to its source, and only then is it
       extended as an answer. The merge ignores a dest and an fdest that name
       a memory stop each on its own.
     - ``four_agents/victim_turn_round`` in ``four_agents`` and
       ``four_agents_one_ring_no_exclusive``, ``dv/unit/snoop_engine``
       ``queued``, ``dv/unit/mshr_file`` ``getm``, ``make -C model cases``
       (``victim_turned_round``)
   * - F40
     - A one-token return is looked up between the evict unit's take of a
       victim with P and 15 tokens and its tag write. Stage 1 saw 15 tokens
       in the tag copy and absorbed the return into the leaving way, so a
       token was lost. A request that passed after the entry was claimed
       could be answered from the stale tags as well.
     - serious
     - Stage 0 compares the line with every valid victim entry, and stage 1
       counts no tag tokens of a line that an entry holds, so the return is
       re-injected and a request is answered from the entry alone.
     - ``dv/unit/snoop_engine`` ``victim_return`` and the assertion
       ``a_absorb_not_victim``. ``four_agents/return_meets_victim`` sweeps
       the race at the top level, but it did not reproduce the loss on the
       design before the fix.
   * - F41
     - While the other stops keep the request subring full, a buffered
       return is never looked up, because lookups take cycles with no
       request. A writer that holds P and 15 tokens waits for the last one as
       long as the load lasts.
     - serious
     - A return that has waited N cycles makes its stop reserve its home slot
       on the request subring. The slot comes back free of other stops'
       requests within 2N - 1 cycles, so a return is looked up within
       (R + 2) x N cycles of its arrival for R return-buffer entries (64 at
       full size, 24 in the 6-stop build).
     - ``four_agents/return_under_load`` in ``four_agents`` and
       ``four_agents_one_ring_no_exclusive``, ``dv/unit/snoop_engine``
       ``return_wait``, ``dv/unit/ring_stop`` full-load tests, the proof
       ``ring_slot_bound``, the assertion ``a_lookup_within_bound``
   * - F42
     - An APB read whose setup phase falls in the first two cycles after
       ``rst_ni`` rises is held by ``apb_pready_o`` low until the register
       block leaves reset, and then completes with 0 (ID read 0).
     - moderate
     - An access phase held by ``apb_pready_o`` low decodes again in each
       cycle, so it completes with the registers as they are out of reset.
     - ``one_agent/apb_after_reset`` and the same test in ``four_agents``
       and ``four_agents_one_ring_no_exclusive``, ``dv/unit/regs``
       ``reset_release``, the assertion ``a_response_decoded``
   * - F43
     - A hit of a line that the L1 has just written back took 11 to 14
       cycles when accepted 2 to 6 cycles after the writeback's last beat,
       because the hit pipeline replayed it until the writeback's tag write
       was done.
     - moderate
     - The writeback's lookup starts at its first beat, the hit pipeline
       takes no request in the cycle after a last beat, and a hit in stage 3
       takes over the writeback's tag write.
     - ``four_agents/hit_after_writeback`` in ``four_agents`` and
       ``four_agents_one_ring_no_exclusive``, ``dv/unit/core_port``
       ``hit_after_wb``
   * - F44
     - One return taken into the return buffer advanced the returns counter
       by 2, because the ring stop and the snoop engine both counted it.
     - minor
     - The snoop engine counts returns taken into the buffer and the ring
       stop only the returns it makes.
     - ``four_agents/returns_counter`` in ``four_agents`` and
       ``four_agents_one_ring_no_exclusive``, ``dv/unit/ring_stop``
   * - F45
     - Every port had a maximum delay of a third of the cycle in and out. A
       stop could drive its ring output as late as two thirds into the cycle
       while the next stop timed its ring input from one third, so both met
       their constraints and the link between them missed by a third of the
       cycle. The L1 and APB sides had the same fault.
     - serious
     - Port budgets that close over one link: the sender's launch share, the
       wire and the receiver's capture share add up to the period less the
       uncertainty (physical page, Constraints).
     - ``make synth``, ``make pnr``
   * - F46
     - The slow and fast corners were timed in one mode, so the port clock
       that follows our tree took one latency for both. At the fast corner
       every output's hold was judged against a neighbour clocked about 90 ps
       after us, and the ring stop laid out alone could not meet hold under
       the budgets of F45.
     - serious
     - Each corner is timed in a mode of its own, so the port clock takes
       that corner's tree latency.
     - ``make pnr``
   * - F47
     - A data message with P decided while the L1 still held the line written
       left clean when the L1's writeback landed before the message's own
       probe reached the L1. The writeback's tag write waited for probes that
       the core port had been offered, but not for one still in the outbound
       queue behind other lines' probes, so the probe found no copy and the
       message kept the dirty bit of its decision. Memory then kept the old
       line.
     - serious
     - The core port reports every kept writeback's tag write and every
       stage-3 request that takes that step over. The snoop engine of the
       line's ring marks the queued messages with P of the line dirty a cycle
       later, and a message of the line that leaves in that cycle takes the
       dirty bit directly.
     - ``four_agents/dirty_prio_after_writeback`` in
       ``four_agents_one_ring_no_exclusive`` and ``full_ring``,
       ``dv/unit/snoop_engine`` ``wb_race``
   * - F48
     - A dropped writeback cleared the L1 bits at its last step, which waits
       while a snoop, a probe, the evict unit or a stage-3 request has the
       line. The clear could land after the L1 had been answered again. An
       MSHR took it after a downgrade that followed its next answer, and
       without an MSHR it overwrote the tag write of that answer. Tokens then
       left without the probe that the L1's new copy needed, a reader got
       data older than the L1's store, and a later writeback that had to be
       written was dropped.
     - serious
     - The first beat decides the clear. A response of the line already on
       its way to the L1 makes it void. An MSHR of the line takes it in the
       next cycle and answers nothing in that cycle. Otherwise the tags take
       it at the last step, and until then the hit pipeline answers an
       upgrade of the line with data and an allocation that takes the step
       over starts without an L1 copy.
     - ``four_agents/wb_clear_recorded_read``, ``wb_clear_shared_upgrade``
       and ``wb_clear_late_read`` in ``four_agents_one_ring_no_exclusive``,
       ``dv/unit/core_port`` ``wb_clear_before_answer``,
       ``wb_clear_answer_on_way`` and ``wb_clear_upgrade``, ``random_wb``
   * - F49
     - A request offered before a unique hit of its line, which had taken
       over a writeback's last step, missed and allocated an MSHR with no L1
       copy, because the finished writeback still offered its step. The MSHR
       granted unique with the line from before the L1's store and sent no
       ``PROBE_INVALIDATE``.
     - serious
     - An allocation drops the L1 bits only while the writeback's clear is
       still due (F48).
     - ``dv/unit/core_port`` ``unique_after_wb``,
       ``four_agents/random_wb_102`` in ``four_agents_one_ring_no_exclusive``
