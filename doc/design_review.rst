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
     - ``four_agents/proto_delayed_hand_on`` (a known issue: its sweep does not yet build the case), ``make -C model``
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
       stage 2 and data in stage 3, which gives four slot chances.
     - ``full_ring/snoop_latency``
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
     - None. Each update takes tokens the agent must win back through its own
       misses, so the stream limits itself. Listed as a limit.
     - ``four_agents/hit_under_snoop`` reports hits under such a stream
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
     - ``four_agents/proto_delayed_hand_on`` (a known issue: its sweep does not yet build the case), ``make -C model cases``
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
