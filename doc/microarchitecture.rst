Microarchitecture
=================

The agent is built from seven units around one shared package (``tst_pkg``).
Every unit is one or more ``tst_`` modules that take ``CFG`` (a ``tst_cfg_t``)
and the struct types they carry as type parameters. Units that serve one ring
(the ring stop and the snoop engine) are instantiated once per ring with the
``RING`` parameter; everything else is shared by both rings. The channels
between units are the structs of the package's channel section. This page says
who drives each channel and what a unit may rely on at its boundary.

Unit boundaries
---------------

.. code-block:: text

                 core_req core_wb      core_rsp probe probe_rsp
                     |      |             ^       ^      |
                  +--v------v-------------+-------+------v--+
                  |               tst_core_port             |
                  +--+------+----------+-----------+--------+
        alloc/merge  |      | victim   | tag rd/upd| data rd/beat
                  +--v----+ +--v------+ +v---------+ +-------v---+
                  | mshr  | | evict   | | tag      | | data      |
                  | file  | |         | | array    | | array     |
                  +-+-+---+ +--+---+--+ +----+-----+ +---+-------+
             take | | out      | out         | snoop rd/wr | snoop rd
                  | |  +-------v---v---------v-----------v---+
                  | |  |     tst_snoop_engine (one per ring)  |
                  | |  +---+----------------+--------------+--+
                  | |      ^ snoop_req      | tok/data out | ret
                  +-v------+----------------v--------------v--+
                  |       tst_ring_stop (one per ring)        |
                  +---+-----------------------------------+---+
                 ring in (req, tok, data)        ring out

Ownership rules
---------------

The snoop copy of the tags is the reference for token counts of every line
that has no outstanding MSHR, and the snoop engine is the only unit that
lowers such a count. Once an MSHR is outstanding the MSHR holds the line's
token state and the snoop engine records requests for it instead of answering
from the tags. The core port is the only unit that writes the L1 bits and the
only unit that drives the L1's probe channel.

Every token or data message this agent sends on a ring leaves through that
ring's outbound queue in the snoop engine, in the order the messages were
decided. Snoop answers are pushed by the snoop pipeline itself and never wait;
MSHR hand-ons and forwards and victim messages are pushed through valid/ready
ports that yield to it. Data is attached just before injection, from the data
array or the victim buffer.

A local request, a local outbound push and a victim or MSHR hand-over for a
line are all held while a request for that line is in the snoop pipeline. The
pipeline exports the line of each of its stages (``busy_line_t``, stages 0 to
3, stage 0 being the request in the stop's input register) for this check.
The MSHR entries compare their own line with stages 1 to 3 only, which are
registers, and the MSHR file compares stage 0 once with the line that each of
its ports offers, so that the ring input does not run through the entries and
their arbiters.

The core pipeline replays an access whose stage-2 line, or the line of the way
it chose as a victim, matches a busy line of either ring. A miss or a merge
also replays while a snoop's probe of its line or of its victim's line has not
reached the core port (see Timing contracts between units).

Channels
--------

.. list-table::
   :header-rows: 1

   * - channel
     - from
     - to
     - type
     - handshake
   * - snoop request
     - ring stop
     - snoop engine
     - ``ring_req_t``
     - none, taken every cycle
   * - return into buffer
     - ring stop
     - snoop engine
     - ``ring_tok_t``
     - stop checks the registered ``ret_room``
   * - token and data injection
     - snoop engine
     - ring stop
     - ``ring_tok_t``, ``ring_data_t``
     - valid/ready, ready means injected this cycle
   * - home-slot reservation
     - snoop engine
     - ring stop
     - one bit each for the token and data subrings
     - none, from stage 0 and stage 1 in the same cycle
   * - request home-slot reservation
     - return buffer
     - ring stop
     - one bit
     - none, from the entries' waiting times and the stage-0 lookup
   * - early data line
     - snoop engine
     - ring stop
     - late flag with the data offer, ``line_data_t``
     - the line of a data message injected with the flag follows in the next
       cycle
   * - request injection
     - MSHR file
     - ring stop
     - ``ring_req_t``
     - valid/ready, ready means injected this cycle
   * - MSHR view
     - MSHR file
     - stop, snoop, core port
     - ``mshr_view_t`` per entry
     - registered state
   * - take
     - ring stop
     - MSHR file
     - ``mshr_take_t``, one per subring and ring
     - registered in the stop, applied in the next cycle
   * - own request back
     - ring stop
     - MSHR file
     - ``req_back_t``
     - none
   * - record, holder note
     - snoop engine
     - MSHR file
     - ``mshr_record_t``, ``mshr_holder_t``
     - none
   * - outbound push
     - MSHR file, evict
     - snoop engine
     - ``out_desc_t``
     - valid/ready
   * - busy lines
     - snoop engine
     - stop, MSHR, evict, core port
     - ``busy_line_t`` x 4
     - registered state (stage 0 is the stop's input)
   * - queued data lines
     - snoop engine
     - MSHR file
     - ``queued_lines_t``
     - registered state
   * - probed lines
     - snoop engine
     - core port
     - ``queued_lines_t``
     - registered state
   * - victim view
     - evict
     - snoop engine, core port
     - ``victim_view_t`` per entry
     - registered state
   * - victim claim, release
     - snoop engine
     - evict
     - ``victim_event_t``
     - none
   * - allocate, merge
     - core port
     - MSHR file
     - ``mshr_alloc_t``, ``mshr_merge_t``
     - valid/ready
   * - collect
     - evict
     - MSHR file
     - ``mshr_alloc_t``
     - valid/ready
   * - request injection
     - MSHR file, ring stop
     - evict
     - ``ring_req_t``
     - the stop's valid/ready, observed only
   * - victim hand-over
     - core port
     - evict
     - ``victim_req_t``
     - valid/ready
   * - MSHR response
     - MSHR file
     - core port
     - ``core_rsp_t`` beats with the line address
     - valid/ready
   * - probe service
     - snoop engines, MSHR, evict
     - core port
     - ``probe_req_t``, ``probe_done_t``
     - valid/ready, done pulses in any order, each with its probe's tag
   * - core tag read
     - core port
     - tag array
     - address, then ``tag_way_t`` x ways next cycle
     - valid/ready
   * - core-side tag write
     - core port, MSHR, evict
     - tag array
     - ``tag_update_t``
     - valid/ready
   * - snoop tag read and write
     - snoop engine
     - tag array
     - address, ``tag_way_t`` x ways, ``snoop_tag_write_t``
     - none
   * - snoop data read
     - snoop engine
     - data array
     - ``data_snoop_read_t``
     - none, data after ``DataReadLatency``
   * - core data read
     - core port
     - data array
     - ``data_line_ref_t``
     - grant in the same cycle, data after ``DataReadLatency``
   * - fill, line load
     - MSHR file
     - data array
     - ``data_fill_t``, ``data_line_ref_t``
     - valid/ready
   * - beat write
     - core port
     - data array
     - ``data_beat_write_t``
     - valid/ready
   * - probe beat forward
     - core port
     - data array
     - ``data_beat_write_t``
     - valid while a probe answer's beat waits for its write
   * - victim capture
     - evict
     - data array
     - ``victim_capture_t``
     - valid/ready, done event when the line is in the buffer
   * - errors, events
     - every unit
     - register block
     - ``error_event_t``, ``event_pulses_t``
     - none

Tag copies
----------

Both tag copies are split into the two ring banks (set bit 0) and kept in
1R1W register files with a per-bit write mask (``fakeregfile_128x64`` at full
size, flops in the small build). In each copy the tag, dirty and L1 bits of
all ways of a set share one word (the line word) and the token counts and prio
bits share another (the token word). Both copies take exactly the same writes,
so they differ only in who reads them: core lookups read the core copy, snoop
lookups the snoop copy, and no lookup ever waits for a write. Only the
pseudo-LRU bits are kept in flops.

.. list-table::
   :header-rows: 1

   * - write port
     - writer
     - when
   * - line word
     - core-side write (tag, dirty, L1 bits)
     - from the cycle after it was accepted, oldest first
   * - token word
     - snoop write
     - in the cycle after the snoop engine presents it, always
   * - token word
     - core-side write that changes tokens or prio
     - with its line fields, in a cycle with no snoop write in its bank

A core-side write names the fields it changes in ``tag_mask_t``. Snoop writes
change only tokens and prio. Core-side writes change the tag, the dirty bit and
the L1 bits, and change tokens and prio only when installing or evicting a
line that the snoop engine cannot touch at that time (an outstanding MSHR's
line, or a way being handed to the evict unit in a cycle with no busy match).

Each core-side writer (core port, MSHR file, evict unit) has a request
register in the tag array. A write is taken into it whenever it is empty or
being written, and the choice of the write of each bank is then made from
these registers alone. The oldest registered request of a bank goes first,
and requests taken in the same cycle count as older in writer order. A request
that waits for the token port holds back younger requests of the same set and
way only. The registered snoop write is newer than every registered core-side
request, so it clears their token and prio fields for its way, which keeps a
stale core-side count from landing after it.

Core-side writes of L1 bits name their whole line and land only while the way
still holds that line. A unit chooses the way some cycles before its write is
taken, and the way can be filled with another line in between. The tag array
therefore shows each tag write one cycle after taking it (``tag_fill_t``).
The hit pipeline's held writes, the writeback buffer and the probe service
(from the cycle a prober offers its probe) mark a waiting write stale when a
fill names its set and way with another line, and the tag array drops stale
writes as well as those taken in the cycle after such a fill. Evictions keep
the tag and are not watched, because the back-invalidation's own write must
still reach the evicted way. An MSHR's own probe writes no tag, since its way
may still hold the victim and the MSHR carries the answer into its fill. A
snoop engine's probe can wait in its outbound queue, before it is offered, and
its way must not be handed to the evict unit and refilled meanwhile. The hit
pipeline therefore hands over no victim while a snoop's probe of its line is
queued or held by the probe service, and while a victim entry holds a line the
tags hold none of its tokens, so no probe of the line is decided then. The
evict unit's tag write lands some cycles after it takes the victim, so until
then the snoop copy still shows the old count. Stage 0 therefore compares its
line with every valid victim entry, and stage 1 counts no tag tokens for a
line that one holds: a request is answered from the entry or not at all, and a
return lookup is queued for re-injection. The hit pipeline replays every
access to a line that a victim entry holds, so no refill of the line meets
this guard.
Assertions in the hit pipeline and the snoop pipeline check both rules, which
keep every victim entry, on the return route or the COLLECT route, apart from
snoop probes of its line. As a second guard, the probe service also marks a
snoop probe stale when a victim entry holds its line and way in the cycle the
probe is taken.

A snoop answer that reads the array can find its way handed to a victim entry
before the read, and the issue window then reads the victim buffer once the
entry is prepared. Only copies for a GETS and reads-only hand-ons are moved
this way. An answer with P leaves its way with P and no tokens until it has
left, and the core never picks such a way as a victim. A moved read therefore
carries no dirty bit, and the entry's own message takes the entry's dirty bit
when it leaves.

A read result is the RAM word with the writes it did not see laid over it,
oldest first: the writes that landed in the cycle of the read, the registered
core-side requests, then the registered snoop write. All of these are flops,
so the merge adds one and-or level after the RAM. The copies therefore always
return the same ways for the same set in the same cycle, which an assertion
checks. The update queues between the copies are thus the request registers
and the registered snoop write, and every lookup compares against both.

Priority of a snoop lookup
--------------------------

A request is judged against, in this order: an outstanding MSHR for the line
(record), an unsent victim entry (answer from the entry), a buffered return
(its tokens go to a GETM or COLLECT source), the tag state (holder answer).
An allocated MSHR that is not yet outstanding does not change the answer, but
the snoop engine sends it a holder note with the line's new state so that the
MSHR's copy of its own line's tokens stays exact until its request leaves.

A victim entry handed to a COLLECT stays unsent until the evict unit sees the
stop inject that COLLECT. A request that passes in between is answered from
the entry, and the holder note it sends leaves the COLLECT with no tokens, so
the MSHR drops it instead of injecting it.

The evict unit raises a victim message or a COLLECT only in a cycle where the
line is in none of snoop stages 1 to 3 and the entry is unclaimed, and then
holds it until it is taken, like every other valid/ready offer. Stage 0 is the
arrival cycle of the request, so the unit leaves it to the takers to keep the
ring inputs off its selection. The takers do the busy check: the
outbound queue and the MSHR file's COLLECT port refuse the offer while its line
is in the snoop pipeline. A request that passes while the entry is on offer
therefore claims the entry and is answered from it, and the taker then takes
the offer and drops it, because the view shows the entry as no longer unsent.
The entry is freed only once its offer is gone. For example, a dirty victim
with all 16 tokens waits for a full outbound queue when a GETS for its line
passes. The GETS gets the line and the tokens from the entry, and in the cycle
after the claim the queue takes the victim message and discards it, even
though it is still full.

Merged requests
---------------

The core port counts, for every MSHR, the requests it has accepted for the
MSHR's line since the allocation, and holds ``core_req_ready_o`` low for that
line once the count reaches ``MERGES``. The count starts from the buffered
requests for the line when the MSHR first shows in its view. The core port
therefore relies on a new allocation showing in the view in the next cycle,
and on an entry's view staying invalid for at least one cycle before the entry
is allocated again. The view's ``full`` bit is set once the entry has taken
``MERGES`` requests, and assertions check that no buffered request waits for a
full MSHR.

An MSHR keeps the L1-unique bit of its line. While that bit is set and a
request is queued, the entry sends ``PROBE_INVALIDATE`` on the probe path it
also uses before a hand-on, and answers only after the done pulse. The hit
pipeline marks a request as behind when, in some cycle of its offer, an
earlier request for its line was still in the request buffer, in an MSHR or on
its way to the L1 in the response path. A behind request that hits a line whose
L1-unique bit is set is not answered by the hit path but allocates an MSHR.
That MSHR already holds the tokens its request needs, so it sends nothing on
the ring and goes straight to answering, probe first. Such a request is
counted as a miss. A request that is not behind keeps the hit latency even
when the L1-unique bit is set, because by the interface rules the L1 then has
dropped its clean copy.

Probe service
-------------

The core port's probe service (``tst_core_probe``) is the only driver of the
L1's probe channel. It takes probes from four probers round robin into four
entries and sends them to the L1 one at a time. Each cycle in which no probe
is on the channel, it picks the oldest waiting entry whose line is free, and
shows that probe from the next cycle until the L1 takes it. A line is free
when no response of the line is between the hit decision and the L1, no
writeback of the line is still short of the array and no hit of the line is
in stage 3. An entry also waits while an older waiting entry holds the same
line, so the probes of one line go out in the order they were taken.

The L1 answers in the order it was asked, so sent entries are kept in a small
list of entry indices in send order. The answer, the beat writes into the
array, the L1-bit write and the done pulse all follow that list. A snoop
engine's done pulse comes in the cycle after the answer's last beat, and the
others once the L1 bits are written, as described under Timing contracts
between units.

Every probe carries a tag chosen by its prober, and the done pulse returns
it, because done pulses now come back in a different order from the one in
which the probes were asked. A prober must not reuse a tag before its done
pulse.

.. list-table::
   :header-rows: 1

   * - prober
     - tag
     - what the done pulse releases
   * - snoop engine, one per ring
     - issue-window slot (0 to 7)
     - the slot's answer, which may leave in the same cycle
   * - MSHR file
     - MSHR index (0 to 15)
     - the entry's hand-on or response
   * - evict unit
     - victim entry (0 to 7)
     - the entry's capture or victim message

The snoop engine sends its probes in slot order and the MSHR and evict units
have at most one probe per entry, so each can take its done pulses in any
order. The issue window still keeps the answers of one line in decision
order, because its slots of one line wait for each other.

The service holds these registers per entry.

.. list-table::
   :header-rows: 1

   * - register
     - meaning
   * - ``valid_q``
     - the entry holds a probe, from the take until its L1 bits are written
   * - ``waiting_q``
     - taken and not yet accepted by the L1
   * - ``asked_q``
     - accepted by the L1, last answer beat not yet taken
   * - ``older_q``, ``same_q``
     - waiting entries taken earlier, and those of them with the same line
   * - ``order_q``
     - sent entries in send order, read at the answer and at completion

For example, the L1 holds ``core_rsp_ready`` low with a read response of line
A in the output register. Snoop engine 0 then asks for a probe of A (tag 2)
and one of B (tag 5), and the evict unit one of C (tag 1). The probe of A
waits, B and C go out and are answered, and snoop engine 0 sees tag 5 done
before tag 2. Once the L1 takes the response, the probe of A goes out.

A probe also waits when all four entries hold probes of lines whose
responses are held, because the service takes no more probes then. The
entries are a fixed set of flops, and the pick is an age compare over four
entries fed by one line compare per entry and response, so no search grows
with the queue.

Timing contracts between units
------------------------------

The tag array takes a core read in every cycle after the reset walk and
returns it in the next cycle. A read accepted in cycle c, core or snoop, sees
every core-side write accepted up to cycle c and every snoop write presented
up to cycle c. Within one cycle the core-side writes are older than the snoop
writes and are ordered core port, MSHR file, evict unit. A read result never
merges a core-side write accepted in the result cycle: every writer holds a
line while it is in snoop stage 0 or 1, so that write cannot name the line
looked up.

A take leaves the stop through a register, so the MSHR file applies it in the
cycle after the message arrived. The take decisions of that cycle must already
see it. The stop therefore decides from the MSHR view with its registered takes
applied (``view_after_take`` in the package): a take with P makes the requestor
take everything, and any take with data ends its copying. For example, a
reader that takes the P message in cycle c takes a token message in cycle c + 1
whole, although its view shows P only from c + 2. The entry checks each take
against the same view, kept from the cycle of the decision. Other effects of a
take wait for the file, and none of them lets the stop take more: an entry that
freezes for its hand-on in the cycle a take arrives goes back to FINISH, and a
passive forward is not offered in a cycle with an arriving take. Records come
from stage 1, so a record that arrives with a take belongs to a request that was
in stage 0 beside the message, and it counts after the message's requestors.
The view also shows whether the entry has recorded a GETM or COLLECT
(``store_recorded``), because such a reader may copy from a store-pending
message. The bit comes from the same next state as the entry's own flop, so it
adds no logic between stage 1 and the view.

The home-slot reservation bits reach only the want bits of the stop's token
and data output registers, and only in a cycle where the home slot passes.
Stage 0 forms them from the stop's input register and the MSHR view, and
stage 1 from its answer decision, which puts the snoop tag compare in front
of those two flops. The protocol chapter (section Home-slot reservation and
the slot mark) gives the rule and the bound.

The return buffer counts, for each waiting entry, the cycles since its arrival
up to N. Once an entry has waited N cycles, the buffer asks for the request
subring's home slot in every cycle until the entry is looked up, except in
the cycle of its own lookup, so the slot is not kept for a further revolution.
The request is an OR of flop compares and the stage-0 lookup, and it reaches
only the want bit of the stop's request output register.

Every valid/ready channel holds its valid and payload until accepted. The MSHR
file raises its outbound push and its tag write only in a cycle where they are
taken, both in the same cycle for a hand-on. Holding them would not work,
because a request for the line that passed while they waited would be recorded
in the MSHR and change what they carry. The outbound queue and the tag array
(for each core-side writer) therefore compute their ready without the valid.
The file raises a push only for a line in no snoop stage, so the queue does
not compare the push with the busy lines again. Each entry takes its match
with stages 1 to 3 a cycle early from stages 0 to 2, because every stage holds
what the stage before it held in the previous cycle, and the file compares
stage 0 itself.

The hit pipeline follows the same rule for its allocation, the victim
hand-over that goes with it and its merge. Stage 3 raises them only in a cycle
where every port it needs is ready, so an allocation and its victim are taken
together, and a request that cannot hand them over replays from stage 1 with
nothing shown. Holding them would not work either, because a snoop that passed
while they waited would change the token counts they carry, and the MSHR that a
merge names can finish meanwhile. The MSHR file's
allocate and merge ports and the evict unit's victim port therefore compute
their ready without the valid as well.

The data array answers snoop reads, core reads and line loads two cycles after
the request or grant, and signals a victim capture done two cycles after its
grant. Its ports are closed in the first cycle after reset. Data reads see
accepted writes and, for snoop reads, the probe beat forward described below.
A snoop that needs data from a writeback still being accepted waits for the
L1-present bit, which is cleared only after the data is in the array.

The writeback unit looks a writeback up from its first beat. It writes the
line only while the L1 holds it unique by our account, which the MSHR of the
line keeps while one holds it and the tags keep otherwise. Any other writeback
crossed a probe answer and is dropped. The L1 holds no copy from the first
beat of a dropped writeback until it takes its next response for the line, so
the clear of the L1 bits is placed between the responses as follows.

* A response of the line that is on its way to the L1 at the first beat, in
  the response path or offered by an MSHR, is the L1's next one. The
  writeback then clears nothing. Such a writeback is always dropped, because
  the L1 cannot have written back a grant it has not taken.
* Otherwise an MSHR that holds the line at the first beat takes the clear in
  the next cycle and decides no response in that cycle, so each of its later
  answers finds the copy gone (an upgrade is answered with data). An MSHR
  that left in the cycle of the first beat has written its tags by then, and
  the clear goes to the tags instead.
* Without an MSHR the clear lands in the tags at the entry's last step, if
  they show the L1 bits. Until then the hit pipeline treats the line as not
  held by the L1: an upgrade that reaches stage 2 is answered with data, and
  a request that commits in stage 3 takes the step over.

The first beat waits while a request of its line is in stage 3, so nothing of
the line is answered or allocated in the cycle the writeback arrives, and the
response path and the MSHR views cover everything decided before it. An MSHR
keeps an L1 copy after a downgrade only if it counted one before, because an
L1 that answers from its writeback buffer keeps none.

A request of the line that reaches stage 3 after the beats are in the array
takes over the writeback's last step: a hit sets dirty with its own L1-bit
write, and an allocation starts with the writeback's dirty bit and, while the
clear is still due, no L1 copy. The request port takes no request in the
cycle after a writeback's last beat, so a hit right after a writeback finds
its beats in the array and keeps its 8 cycles.

For example, the L1 answers an MSHR's invalidate from its writeback buffer,
and the MSHR's grant is in the response path, held by ``core_rsp_ready``,
when the writeback's first beat comes. The writeback is dropped and clears
nothing, and the L1 bits of the grant stay set. Had the grant been decided a
cycle later, the MSHR would have taken the clear first and granted with the
copy gone.

A probe answer reaches its snoop engine before its data is in the array. The
probe service gives a snoop engine its done pulse in the cycle after the
handshake of the answer's last beat, and gives the MSHR file and the evict
unit theirs only once the beats are written and the L1 bits are updated. The
service takes the second beat only after the first is written, so at most one
beat of the line is still missing, and the core port shows it on the probe
beat forward until it is written. A snoop read of the same line and way lays
that beat over the RAM's half. Because a snoop read wins its bank, the beat
cannot be written in the cycle of the read. A snoop answer therefore never
carries older data than the L1's dirty answer. A writeback of the line that is
in the array but not yet in the tags is looked up in the cycle of the answer,
which then counts as dirty, and an invalidation or an MSHR's probe claims the
writeback in that cycle. The MSHR takes the writeback's dirty bit into its own
tag write and does not count such an answer as a copy the L1 kept.

The done pulse also comes before the probe service writes the tags, so the
snoop copy shows a dirty downgrade a few cycles late, while a message with P
must leave dirty once the answer is in. The issue window therefore records
the line of every dirty answer in a few flops (``DirtyLines``, one per probe
service entry) until a message with P of that line leaves, and stage 1 ORs a
matching record into the dirty bit of an answer with P. A newer answer pushes
the oldest record out only when all are in use. The service holds at most that
many probes and writes their tags in answer order, so by then the older
answer's tag write has been taken and the snoop copy shows it. A message with
P decided before the answer, in the issue window or still in the queue RAM,
is marked through a flag that the issue window keeps for each open-message
entry. The flag is set in the cycle after the answer, so an entry allocated
in the answer's cycle is marked too, and the injection ORs it into the dirty
bit.

For example, the L1 holds a stored line unique and the L2 all 16 tokens. A
GETS takes a copy and asks for a downgrade, and a GETM that passes next draws
P and 15 tokens and asks for an invalidation. The L1 answers the downgrade
with the stored line and the invalidation clean. The GETM's message is marked
through its open entry if it was decided before the first answer, and takes
the record in stage 1 if it was decided after it but before the tag write, so
it leaves dirty either way.

A kept L1 writeback hands a store back too. Its last step waits while the
line is in the snoop stages or the probe service, but not while a probe that
a snoop decided still waits in the issue window's probe queue, so a message
with P can be decided clean before the writeback and leave after it. The core
port therefore names the line (``wb_stored``) in the cycle the writeback's tag
write is taken, or a request in stage 3 takes its last step over, and the
snoop engine of the line's ring registers it. Stage-0 reads from that cycle
on find the dirty bit in the tags, or find the MSHR that took the step over,
so writebacks need no record for stage 1. The decision in stage 1 in that
cycle and every message with P of the line decided before it are marked
through their open-entry flags in the next cycle, and a message of the line
that leaves in that cycle takes the registered line into its dirty bit. In
the cycle of the tag write itself no message with P of the line can leave
clean, because every such message waits for an invalidation, and the L1
answers an invalidation dirty once the writeback's beats are in.

For example, a GETM draws P and all 16 tokens of a line the L1 holds stored
and unique, while the probe service is full and its invalidation waits in the
probe queue. The L1 then writes the line back and the writeback's tag write
lands. The invalidation later finds no copy and is answered clean, but the
message was marked when the tag write landed and leaves dirty.

Local order, as the protocol chapter finally states it, adds three holds to
the busy-line rule: the outbound queue injects nothing for a line that has a
request in stage 0 or 1, a return lookup takes a pipeline slot and is a busy
line, and no local request for a line leaves while a data message for that line
is queued at this stop.

For the last hold the outbound queue counts its data messages, from the push
to the injection, in 32 groups of lines (line address bits 5 to 1, bit 0 being
the ring) and in two epochs per group. A descriptor takes its group's current
epoch when it is pushed and keeps it in the queue RAM and the issue window,
which reports it with the data message it injects. The MSHR file flips a
group's epoch for an entry that waits to inject, and the queue carries out the
flip only while the group's other epoch is empty. The queue's state and what
it shows the MSHR file (``queued_view_t``) are all flops:

.. list-table:: Outbound queue, per ring
   :header-rows: 1

   * - register
     - bits
     - holds
   * - ``held_q``
     - 32 x 2 x 9 (7 in the small builds)
     - data messages queued per group and epoch
   * - ``epoch_q``
     - 32
     - current epoch of each group
   * - ``empty_q``
     - 2 x 32
     - the epoch's count is zero
   * - ``queued_q``
     - 32
     - the group has a data message in either epoch
   * - ``left_q``
     - 36
     - the data message injected in the previous cycle: valid, line, epoch

Each MSHR entry keeps its own part of the hold while it waits to inject. In its
first such cycle it asks for a flip of its group's epoch, and in the cycle the
flip is carried out it notes the old epoch. From then on it sets a flag once
the old epoch's count is zero, and it counts the data messages of its own line
that the pipeline or the evict unit pushes, comparing the line with this
cycle's push (``queued_push_t``), and the departures of its line, comparing
with ``left_q``. A departure counts only if it left from the new epoch, or
after the old epoch was seen empty, because only then was its push counted.
The file itself never pushes a data message for a line whose entry waits to
inject, so its own pushes need no compare.

.. list-table:: MSHR file, per entry
   :header-rows: 1

   * - register
     - bits
     - holds
   * - ``flipped_q``
     - 1
     - the entry's flip has been carried out
   * - ``wait_epoch_q``
     - 1
     - the old epoch the entry waits for
   * - ``drained_q``
     - 1
     - the old epoch was seen empty after the flip
   * - ``own_q``
     - 9 (7 in the small builds)
     - own-line data messages pushed after the flip and not seen leaving
   * - ``hold_q``
     - 1
     - the entry may not inject while its group has a data message

``hold_q`` is written from the next state of the other four, so the request
injection reads only flops: the entry's ``hold_q`` and its group's bit of
``queued_q``, as before. The push compare lies on the paths from the
pipeline's stage-1 decision and the evict unit's grant into the entry's
counter and does not reach the injection.
The departure is seen a cycle late, which holds a request one cycle longer
than the rule needs, never shorter. A request is thus held behind the data
messages its group had queued when it began to wait, and behind its own
line's, rather than for as long as its group stays busy (section Local order
of the protocol chapter).

A snoop's L1 probe can wait in the outbound queue, or behind other probes in
the issue window, long after its request has left stage 3. The core port sees
a probe only once its prober offers it, so the outbound queue also counts the
probes of each line group, from the decision until the core port's probe
service takes the probe, and exports one registered bit per group
(``probing``). Both events pass a register before they are counted, so a
group bit is set from the cycle the request reaches stage 3 and is cleared a
cycle after the probe has entered the probe service's own queue, whose lines
the core port already checks. The hit pipeline replays a miss or a merge while
the bit of its line's group, or of its victim's group, is set. Without this
hold a miss could take the way of a line whose downgrade probe still waits,
the new line could fill the way, and the late probe would then clear the new
line's L1-unique bit. A probe that waits also keeps an MSHR from granting the
L1 a copy which that probe would then take away. Hits do not wait: the answer
behind such a probe holds some of the line's tokens, so the line only hits a
read, which is granted shared and which the probe then finds shared. A
simulation-only list of the lines each snoop engine has probed and not yet
seen done checks that no MSHR and no victim entry is taken for one of them.

Outbound queue
--------------

The queue keeps its descriptors in a RAM in decision order. Messages that a
passing request can still change also hold an entry of the open-message
table, which stage 1 compares every cycle and which gives the message its
final dest, fdest and store-pending bit when it is injected. The entry's kind
says how a request changes it.

.. list-table::
   :header-rows: 1

   * - kind
     - message
     - change
   * - answer with P
     - a snoop answer or MSHR hand-on with P
     - fdest moves further, and a writer sets store-pending
   * - hand-on
     - a reads-only hand-on
     - a read moves dest and fdest further, a writer sets store-pending
   * - turn
     - a victim or return without P
     - a writer turns it round to itself, and the entry closes
   * - turn with P
     - a victim or return with P
     - any request turns it round to itself, and it becomes an answer with P

A message is filed as a victim or return when it is pushed with dest naming
the line's home stop. Every entry except a turned-round one without P stays
open until its message is injected. The table has
(A - 1) x ``MSHRS`` + ``VICTIMS`` + ``RETURN_ENTRIES`` entries for A agents,
the bound of the protocol chapter (section Requests), so a snoop answer with P
always finds one. The MSHR file and the evict unit keep a reserve of four free
entries, counted from the previous cycle's state.

A snoop answer moves through the engine as follows, counted from the cycle
the request is in the stop's input register.

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - 0
     - MSHR and victim compare, snoop-copy read
   * - 1
     - tag compare and decision, push into the issue window, data read
   * - 2
     - token message offered, or a data message offered with the late flag
   * - 3
     - the line leaves the data array's output register
   * - 3 to 6
     - the answer is on the ring output

A data message offered in cycle 2 takes its slot in the stop's output register
without its line, and the stop puts the line from the data array's output
register on the ring output in cycle 3. The line thus reaches the next stop
from a flop in the data array rather than from the stop's output register, and
that path must be kept short in the layout. With one data slot in four free, a
data answer that needs no probe has four slot chances, in cycles 2 to 5, and
is on the ring by cycle 6.

An answer that waits for an L1 probe keeps its descriptor in the issue window
until the done pulse. Counted from the handshake of the probe answer's last
beat, it then moves on as follows.

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - 0
     - last beat of the probe answer accepted
   * - 1
     - done pulse, token message offered, or data read issued
   * - 2
     - data message offered with the late flag
   * - 3 to 6
     - the answer is on the ring output

With one data slot in four free such an answer is on the ring by cycle 6, and
on an idle ring in cycle 3, clean or dirty.

Error reports
-------------

Each reporting unit sends the register block one ``error_event_t`` a cycle:
a mask with a bit per error kind and one line address. A unit ORs every kind
it found in a cycle into the mask, so it never has to hold an error back, and
the address is that of the error the unit offers for capture (the lowest kind,
then ring 0 before ring 1 and the token subring before the data subring). The
package function ``error_merge`` combines two events of one unit by that rule.
The register block ORs all masks into ``ERR_STATUS`` and, when the status is
all clear, captures the lowest kind and the address of the lowest-numbered
unit that reports.

Every unit registers its event, so the register block sees an error one cycle
after the unit found it, and nothing from the ring inputs reaches the capture
registers in the arrival cycle.

.. list-table::
   :header-rows: 1

   * - unit
     - finds
     - registered in
   * - ring stop
     - malformed and P-return messages in their arrival cycle
     - the stop
   * - snoop engine
     - merge overflow in stage 1
     - the engine, behind the pipeline's combinational output
   * - MSHR file
     - overflow and unexpected messages in the cycle its takes arrive
     - the file
   * - core port
     - L1 rule breaks in the cycle the beat is accepted
     - the probe service and the writeback path
   * - eviction unit
     - inconsistent probe, capture, claim and release pulses
     - the unit
