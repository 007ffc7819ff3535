Protocol
========

Every 64-byte line has 16 tokens, and one of them is the priority token (P).
An agent reads a line while it holds at least one token and writes it only
while it holds all 16. Requests travel round the ring once and are removed at
their source, and every stop copies a passing request into its snoop pipeline
after forwarding it. Tokens and data travel on the same ring in the same
direction, so a response never overtakes the request it answers. Nothing is
retried and there is no ordering point: P decides who completes next, and the
furthest-destination field (fdest) tells tokens whether to keep moving. The
scheme is RING-ORDER from Coherence Ordering for Ring-based Chip
Multiprocessors (Marty and Hill, sections RING-ORDER and Interfacing with
Memory Controllers). This chapter gives the rules as they were finally model
checked. Where they differ from the architecture plan (section Protocol), the
section Decisions says why.

Each ring is its own coherence domain for the lines mapped to it, so
everything below is about one line on one ring. Distances are measured along
the ring's direction, and "furthest" means furthest from the stop that
compares.

Line state
----------

An agent holds a token count t (0 to 16, P included), the P bit and a dirty
bit. Dirty implies P, and t of at least 1 implies valid data. Memory holds all
16 tokens of a line or none, kept as one bit per line. A message with P carries
the line and the dirty bit as they are when the message leaves the stop, so it
is dirty whenever a store has not yet reached memory, even one the L1 handed
back after the answer was decided.

.. list-table::
   :header-rows: 1

   * - where tokens can be
     - notes
   * - the tags of a line that has no outstanding MSHR
     - the snoop copy is the reference for the count
   * - an MSHR from the cycle its request is injected until hand-on
     - the MSHR owns the line's token state
   * - a victim entry until its message leaves the stop
     - answered like a holder, see Evictions
   * - a return buffer entry
     - never P
   * - an outbound queue entry, decided but not injected
     - in decision order
   * - a token or data message on the ring
     -
   * - the home memory stop
     - all 16 or none

Messages
--------

.. list-table::
   :header-rows: 1

   * - subring
     - carries
     - rules
   * - request
     - line, type (GETS, GETM, COLLECT), source
     - removed only at its source, after one revolution
   * - token
     - line, count 1 to 16, store-pending, fdest, dest
     - P is never on this subring
   * - data
     - line, 512-bit data, count 1 to 16, P, dirty, store-pending, fdest,
       dest
     - P counts as one of the tokens

A response names the requestor it answers in dest, the furthest requestor
the sender knows in fdest, and sets store-pending when a requestor up to
fdest may want to write. Store-pending can be set by the dest itself and is
therefore a hint, never a promise that another writer exists. A message
whose dest and fdest name the home memory stop is a return.

Requests
--------

GETS asks for a readable copy, GETM for all tokens (it also serves
upgrades), and COLLECT is sent by a victim that holds P but not all tokens.
A stop judges a passing request against what it holds for the line, in the
order of the rows below. The first two rows are checked first and stop the
search. Otherwise an outstanding MSHR records the request and nothing else
answers. Without an MSHR, every place that holds tokens answers in the rows
that follow, so a GETM or COLLECT collects the victim entry, the return
buffer and the tags together. A GETM or COLLECT also sets store-pending on a
queued reads-only hand-on of the line, whichever row answers it.

.. list-table:: Request table
   :header-rows: 1

   * - the stop holds
     - GETS
     - GETM or COLLECT
   * - a queued answer with P, not yet injected
     - fdest of that message becomes the furthest of fdest and the source;
       no other answer
     - the same, and store-pending is set
   * - a queued reads-only hand-on, not yet injected
     - fdest and dest of the hand-on become the furthest of fdest and the
       source; no other answer
     - store-pending of the hand-on is set, and the rows below answer
   * - an outstanding MSHR (injected, not yet handed on)
     - records the source: fdest becomes the furthest of the recorded fdest
       and the source
     - the same, and store-pending is set
   * - a victim entry whose message has not left, queued or not
     - with P, the whole entry to the source; without P, nothing
     - the whole entry to the source
   * - a buffered return, or a return queued for re-injection
     - with P (from a COLLECT that recorded nobody), all of it to the source;
       without P, nothing
     - its tokens to the source
   * - tags, P and t of at least 2
     - data and 1 token to the source; P stays
     - everything (P, all tokens, data, dirty) to the source
   * - tags, P and t = 1
     - P and data to the source
     - the same
   * - tags, no P
     - nothing
     - its tokens to the source
   * - memory, all 16
     - all 16, P and data to the source after the memory latency
     - the same
   * - memory, none
     - nothing
     - nothing

The answer to a victim entry or a queued return keeps its queue position and
is turned round to the source (dest and fdest set to the source,
store-pending set for a GETM or COLLECT). A queued victim or return with P
is not an answer, so the first row does not apply to it. Once turned round it
answers the source, and later requests extend it by the first row. A stop's
answers, hand-ons, forwards and returns for one line leave in the order they
were decided.

For example, stop 5 holds P and 3 tokens and sees a GETS from stop 9: it
queues data and one token for stop 9 and keeps P and 2 tokens. If a GETM from
stop 12 passes next, stop 5 queues P, 2 tokens and the dirty line for stop 12
behind the first answer.

A queued message that a passing request can still change (an answer with P,
a reads-only hand-on, or a victim message or return that a request can turn
round) must never miss that change, however many are queued, and their number
at one stop is bounded. Such a message either answers an outstanding request
of another agent, or goes home from a victim entry or a return buffer entry
that stays allocated until the message has left the stop. No two messages of
the first kind answer the same request, because a line has at most one queued
message with P and one queued hand-on, and they serve different agents. With
A agents on the ring, a stop therefore never holds more than
(A - 1) x ``MSHRS`` + ``VICTIMS`` + ``RETURN_ENTRIES`` of them: 218 in the
full-size build and 58 in the small one. The snoop engine keeps an entry for
each, so no merge is lost.

Taking messages
---------------

A token or data message is taken at a stop by the first rule that applies.
Every take decision is made in the cycle the message arrives, from flip-flop
state only.

.. list-table:: Take rules
   :header-rows: 1

   * - rule
     - who
     - takes
   * - 1
     - a requestor that holds P
     - every message for the line, returns included
   * - 2
     - a GETM or COLLECT requestor without P
     - only data messages that carry P, whole
   * - 3
     - a GETS requestor
     - whole: a data message with P, or one whose dest and fdest both name
       this stop; a copy and one token: a data message that is not a return
       and carries at least two tokens, once its own request has come back
       and only if the message has no store-pending or the reader has
       recorded a GETM or COLLECT (the message goes on with one token fewer)
   * - 4
     - any requestor that takes a whole data message
     - merges the message's dest, fdest and store-pending into its record;
       token messages and returns are not merged
   * - 5
     - a message at its fdest that was not taken whole
     - becomes a return (dest and fdest set to the home memory stop,
       store-pending cleared); with P it is a protocol error instead
   * - 6
     - a return
     - see Returns and the return buffer

A requestor is an MSHR from the cycle its request is injected, that cycle
included, until its hand-on. When a requestor takes P it drops every record it
made before that cycle and keeps the requestors carried by messages taken in
that cycle and any request it records in that cycle or later. The sender of
the P message has accounted for the dropped ones: either it saw them and put
them in the message, or the message passes them before it reaches this stop.

Passive forwarding: a GETM or COLLECT requestor without P that has recorded a
GETM or COLLECT sends every token it holds to its fdest at once, as a token
message with store-pending set. Because of rule 2 such a requestor only holds
the tokens its line had when the request was injected.

Completion and hand-on
----------------------

A GETS completes with valid data and at least one token, a GETM with all 16
tokens and data, and a COLLECT with all 16 tokens. After completion the L1
performs its access (load or store) and is probed as needed, and then the
requestor hands on by what it recorded.

.. list-table::
   :header-rows: 1

   * - recorded
     - holds
     - sends to fdest
     - keeps
   * - a GETM or COLLECT (store-pending)
     - P
     - everything, store-pending set
     - nothing
   * - a GETM or COLLECT (store-pending)
     - no P
     - its tokens
     - nothing
   * - reads only
     - P and fewer than 16 tokens
     - P, all tokens, data, dirty
     - nothing
   * - reads only
     - all 16 tokens
     - data and 14 tokens (reads-only hand-on)
     - P and one token
   * - reads only
     - no P
     - nothing
     - its tokens
   * - nothing
     - anything
     - nothing
     - everything

A COLLECT sends everything to its fdest whatever it recorded, and with
nothing recorded it sends everything home as a return. Each reader on the way
takes a copy and a token from a reads-only hand-on, and the reader at its
fdest takes the rest. A P-carrying hand-on is taken whole by the first
requestor it meets, which reads or writes and hands on in turn.

An MSHR that hands on before its own request has come back stays allocated,
neither recording nor taking, until the request is removed at its source.
The next miss to that line waits for it, so a late request can never be
counted as the new one's.

Local order
-----------

The ring stop is the agent's ordering point. A request that passes the stop
in cycle c is ordered before every local action for its line in cycle c or
later, and its snoop decision uses the MSHR, victim and buffer state of cycle
c. The following rules keep that order in the pipelined design:

* No local request, outbound push, victim hand-over or MSHR hand-on for a
  line happens while a request or a return lookup for that line is in the
  snoop pipeline (stages 0 to 3).
* The outbound queue does not inject a message for a line while a request for
  that line is in stage 0 or 1, so the stage-1 decision can still extend or
  turn round a queued message.
* No local request for a line is injected while a data message for that line
  waits in this stop's outbound queue. The hold lasts from the cycle after the
  message was queued until the cycle after it was injected, and a stop may
  hold a request longer than that (behind a data message of another line, for
  example) but never shorter. COLLECT requests are held like the others. How
  long the stop holds a request is worked out below.
* The stage-1 decision uses the snoop copy read in stage 0, with the snoop
  write of the previous cycle bypassed, because the register file returns the
  old word on a same-cycle read.
* A snoop write to a line also updates the core-side writes of that line
  still queued towards the snoop copy, which would otherwise overwrite it.
* A return lookup uses a pipeline slot in a cycle with no request and is a
  busy line like a request.
* The core pipeline replays an access whose stage-2 line, or the line of the
  way it chose as a victim, matches a busy line.

The stop keeps this hold in flops, per group of lines (line address bits 5
to 1, 32 groups per ring), and counts the data messages of each group in two
epochs. A data message is counted in the epoch its group had in the cycle it
was pushed, and it carries that epoch until it is injected. A request that
waits to inject flips its group's epoch as soon as the group's other epoch is
empty, so the old epoch then holds only messages pushed up to the flip. The
request waits until the old epoch has emptied and every data message of its
own line pushed after the flip has left. It may also go in any cycle in which
its group has no data message queued at all, which is the usual case.

The wait behind the group is bounded by the queue depth Q (``RSP_QUEUE_DEPTH``)
and the injection bound. The queue holds at most Q descriptors and sends its
ready messages one after another on each subring, each within 2N - 1 cycles,
so every descriptor queued in a cycle has left within Q x (2N - 1) cycles of
it. Take a request that begins to wait in cycle t. If its group's other epoch
is empty, it flips in cycle t and waits only for messages queued by then. If
not, an earlier request of the group flipped it, and the messages of that
epoch were all queued before t. They have left within Q x (2N - 1) cycles, the
request flips then, and it waits for one more such epoch. Its wait behind the
group therefore ends within 2Q x (2N - 1) cycles of t, 19,344 cycles in the
full-size build and 1,584 in the 6-stop small build, plus any time those
messages are not ready (waiting for an L1 probe, or for a request of their line
in stage 0 or 1). Messages queued after that no longer count. Once the hold
ends, the request waits at most 2N - 1 cycles for a slot, like any ready
message.

The messages of the request's own line are the exception, because the rule
itself demands them. Our MSHR becomes a requestor only when its request is
injected, so another agent's request for the line that passes while ours
waits is still answered from the tags, victim entry or return buffer, and our
request waits behind that answer too. At most one request per other agent is
outstanding for a line, so at most A - 1 such answers are queued at once, but
as long as other agents keep reading the line and returning its tokens here,
this part of the wait has no bound of its own. The other lines of the group
can no longer prolong it.

For example, in ``four_agents/hold_behind_data`` agent 0 answers 18 reads of
six lines of one group at full load, and its own read of a seventh line of the
group arrives while the answers stream out. Held behind every data message of
the group, the read waited 177 cycles and left one cycle after the last
answer. With the epochs it waits 82 cycles, and 8 answers of the group leave
after it. On the 16-stop ring (``full_ring/hold_behind_data``) the wait fell
from 2,381 cycles to 974, with 44 of 78 answers leaving after the read. Both
figures are from the second simulator with seed 1.

The pipeline model has a single line, so its group and its line are the same
and it checks the exact rule: our request is injected only while no data
message of the line is queued (section Model check). The epochs, which tell
the lines of a group apart, are checked by the snoop engine and MSHR file
testbenches and by an assertion of the MSHR file that compares every offered
request with a count of queued data messages per line.

Evictions
---------

.. list-table::
   :header-rows: 1

   * - victim
     - action
   * - all 16 tokens
     - P, tokens and the line go home as a return
   * - tokens without P
     - the tokens go home as a return
   * - P with fewer than 16 tokens
     - a COLLECT is sent, and on completion everything goes to the recorded
       fdest or, with nothing recorded, home

Until its message has left the stop, a victim entry is answered from as the
request table says. When a COLLECT victim is answered before its COLLECT
has been injected, the COLLECT is dropped because nothing is left to
collect. The L1 is back-invalidated before the victim's tokens leave.

Returns and the return buffer
-----------------------------

A return without P is removed into the return buffer of the first agent stop
that has room (the registered ``ret_room``), and otherwise passes. A return
with P is a victim with all 16 tokens. It passes every agent stop until a
requestor takes it (rules 1 to 3) or its home memory stop removes it. The
memory stop removes a return only when it carries all 16 tokens.

A buffered return is looked up through the snoop pipeline in a cycle with no
request to snoop, oldest first, and the lookup is a busy line like a request.
The tokens are absorbed by an outstanding MSHR that holds P, or by the tags
when the line is valid, holds tokens, is not leaving and has no outstanding
MSHR. A line that a victim entry holds is leaving, whatever the tags still
show. Otherwise the return is queued for re-injection towards memory. A buffer
entry stays occupied until its re-injected return has left the stop, so the
returns in an outbound queue never exceed the buffer entries. While it waits,
a return is answered from as the request table says, so a GETM that passes is
not left behind the tokens.

Cycles without a request are common, but while the other stops keep the
request subring full a stop sees none. A return that has waited N cycles
without a lookup therefore makes its stop reserve its home slot on the request
subring (section Home-slot reservation and the slot mark). The slot then
reaches the stop with no request of another stop within 2N - 1 cycles, and
again every N cycles for as long as an overdue return waits. With R buffer
entries (``RETURN_ENTRIES``), a return is looked up within (R + 2) x N cycles
of its arrival: N cycles before the reservation, 2N - 1 until the first free
cycle, and N for each older return that goes first. That is 64 cycles in the
full-size build and 24 in the 6-stop small build, whatever the request load.
A return that is then queued for re-injection leaves the stop like any other
queued message (section Local order), and with nothing ahead of it within
2N - 1 cycles, because it reserves its token-subring home slot like any ready
message.

For example, on the full-size ring stop 3 holds P and 15 tokens, and the GETM
of stop 4 passes it just before a one-token return arrives. Stop 3 answers the
GETM and buffers the return, which it cannot absorb. If every cycle then
brings a request, stop 3 reserves its request home slot 16 cycles later, looks
the return up when that slot comes back empty, and re-injects it. Stop 4
holds P by then, so it takes the token as it passes (take rule 1) and
completes.

Pushing an overdue return into the outbound queue without a lookup would not
give a bound. Snoop answers take the queue's push port first, and a stop that
answers every passing request leaves no cycle for it, so the wait would depend
on our own answers. The reserved slot needs no second push port, keeps the
chance to absorb, and decides the return in the pipeline as before, so the
order of our messages for its line is unchanged. It costs one request slot
for part of a revolution, and only after a return has waited N cycles.

Memory stop
-----------

The memory stop keeps one all-or-none bit per line, set for every line at
reset. A request that finds the bit set gets all 16 tokens, P and the line
after the memory latency (60 cycles in the testbench model), and the bit is
cleared when the request passes. While that answer waits, requests that pass
extend it like any queued message with P. A return with all 16 tokens sets the
bit and writes the line if it is dirty. The memory stop never holds a partial
count, and any other message passes it.

Exclusive grant
---------------

Memory always hands over all 16 tokens, so a GETS that finds the line at
memory and records nobody completes with all 16. With ``EXCLUSIVE_GRANT``
set, the L2 grants the L1 unique, and a later store hits in the L1. With it
clear the L1 is granted shared and a later upgrade completes in the L2
without a ring request, because the L2 holds all 16 tokens. Either way the
tokens and the request table are the same, only the L1 grant differs.

Home-slot reservation and the slot mark
---------------------------------------

Each subring has N slots that rotate (N is ``CFG.NUM_STOPS``), and slot k is
stop k's home slot. Any stop may fill an empty slot whose want bit is clear.
A stop that has waited one cycle to inject sets the want bit of its home slot
when the slot next passes, occupied or not. Once the bit is set, a stop that
empties the slot leaves it empty, and the owner fills it and clears the bit.
The home slot comes round within N - 1 cycles, its message is removed within
N hops (a request at its source, a response at its taker, a return at the
next stop with buffer room), and it is back empty N cycles after the bit was
set. A ready message therefore waits at most 2N - 1 = 31 cycles. The one
exception is a return that finds no buffer room, which adds a revolution.

A stop also reserves its request home slot when it needs a cycle with no
request to snoop, for an overdue buffered return (section Returns). The slot
comes back N cycles after the bit was set, empty or carrying the stop's own
request, which the stop does not snoop. So the stop sees such a cycle within
2N - 1 = 31 cycles of asking, and while it keeps asking the slot stays
reserved and comes back so every N cycles. The other stops lose the slot
between its emptying and our stop. The proof ``ring_slot_bound`` shows the
2N - 1 bound for this case as well.

A snoop answer is offered to the stop two cycles after its request arrives,
so a home slot that passed in those two cycles would cost it a whole extra
revolution. The snoop pipeline therefore asks the stop to set the want bit of
its home slots while the request is in stage 0 and stage 1. Stage 1 has
decided and asks only for an answer that exists, on the subring it will take
(data for an answer with P, tokens otherwise). Stage 0 has not read the tags
yet, so it asks for both home slots for every request, with two exceptions
that follow from flop state: a request for a line with an outstanding MSHR is
recorded and never answered, and a GETS asks only for the data slot, because
a read is answered with data or not at all. A snoop answer then leaves within
2N = 32 cycles of its request's arrival at full load. The proof
``ring_slot_bound`` shows the bound as 2N - 1 cycles from the arrival to the
placement, and it fails when the stage-0 reservation is left out. Reserving
only from the stage-1 decision lets a home slot that passes in the arrival
cycle go by, and the answer can then take 2N + 1 = 33 cycles. The bounds hold
for an answer that finds no earlier message of this stop waiting for the same
subring. An answer queued behind others leaves after them, oldest first.

A guess in stage 0 for a request that draws no answer keeps the home slot
empty until it passes again. The cost was measured by
``full_ring_small/slot_use``, which counts the reserved home slots that come
back to their agent stop and those that leave it empty again, at full
background load on the data subrings. The figures are per ring (ring 0,
ring 1) and come from the second simulator with seed 1. Besides the design
we ran three copies: the earlier rule (both home slots while any snooped
request is in stage 0 or 1), the stage-0 guess without its exceptions, and
stage 1 alone.

.. list-table::
   :header-rows: 1

   * - phase
     - reservation
     - token slots passing empty
     - data slots passing empty
     - data messages delivered per cycle
   * - agent 0 answers 26 reads, one at a time
     - any request in stage 0 or 1 (earlier rule)
     - 47 of 47, none
     - 47 of 73, none
     - 1.895, 2.000
   * - the same
     - any request in stage 0, answers in stage 1
     - 24 of 24, none
     - 24 of 50, none
     - 1.931, 2.000
   * - the same
     - stage-0 sign, answers in stage 1 (the design)
     - none
     - 24 of 50, none
     - 1.931, 2.000
   * - the same
     - answers in stage 1 only (33 cycles)
     - none
     - 0 of 26, none
     - 1.968, 2.000
   * - every agent stores to a pool of 32 lines, 1000 cycles
     - any request in stage 0 or 1 (earlier rule)
     - 407 of 421, 389 of 406
     - 327 of 456, 282 of 456
     - 1.206, 1.218
   * - the same
     - any request in stage 0, answers in stage 1
     - 270 of 278, 255 of 262
     - 245 of 336, 209 of 348
     - 1.411, 1.422
   * - the same
     - stage-0 sign, answers in stage 1 (the design)
     - 210 of 217, 195 of 206
     - 221 of 329, 182 of 337
     - 1.434, 1.438
   * - the same
     - answers in stage 1 only (33 cycles)
     - 4 of 4, 3 of 3
     - 66 of 164, 60 of 173
     - 1.623, 1.735

The full-size ring (``full_ring/slot_use``) gives the same picture. Under the
earlier rule 48 of 74 reserved data slots pass empty in the first phase, and
in the second 93 to 98% of the token and 61 to 69% of the data reservations,
with 1.198 and 1.193 data messages delivered per cycle. Under the design it is
24 of 50 in the first phase, and 97 to 98% and 59 to 74% in the second, with
1.403 and 1.455 data messages delivered per cycle.

Under heavy stores the design reserves about half as many token slots and
three quarters as many data slots as the earlier rule, and the data subrings
deliver about a fifth more messages, but most of its stage-0 reservations
still come back empty. Stage 1 alone would deliver another 13 to 21% and
misses the 32-cycle bound. The tests do not show that miss: the first phase
took at most 27 cycles in all four versions, and ``snoop_latency`` at full
load at most 26 cycles under the earlier rule, the design and stage 1 alone
(small caches), because no answered request met its home slot in its arrival
cycle. An exact sign in stage 0 would need the line's state before the tag
read returns it.

Slot numbers come from the slot mark (see ``interface.rst``, section Ring).
Stop 0 sets ``mark`` on the slot it drives in its first cycle after reset,
and every stop aligns its slot counter when the marked slot arrives and
injects nothing before that. This keeps the home slots right when the stops
leave reset in different cycles.

Errors
------

.. list-table::
   :header-rows: 1

   * - detected
     - error kind
     - action
   * - a message with count 0 or above 16
     - ``ERR_TOKEN_COUNT``
     - removed
   * - P on the token subring
     - ``ERR_PRIO_ON_TOKEN_RING``
     - removed
   * - a message with P at its fdest and not taken
     - ``ERR_PRIO_RETURN``
     - removed
   * - a miss, an absorbing line or a snoop answer that would hold more than
       16 tokens
     - ``ERR_MERGE_OVERFLOW``
     - held at 16
   * - a second P for a miss that holds P, or dirty data without P
     - ``ERR_UNEXPECTED_MESSAGE``
     - taken, the extra P or dirty bit ignored

The interface chapter (section Registers) gives the exact conditions.
Conservation is broken once any of these happens. Removing the message keeps
the ring running and the error visible.

Decisions
---------

Each rule below was changed or decided while the models were written. A case
name is a ``make -C model cases`` target, which turns the rule off and
expects the model to refute it. The tests are listed under Counterexample
tests.

.. list-table::
   :header-rows: 1

   * - rule
     - reason
   * - Taking P drops the records made before that cycle, and a queued
       message with P collects the requests that pass its sender, memory
       included (second review, amendment 1).
     - Two writers otherwise record each other, and the second sends P and
       every token to the first after it has finished (``two_stores``).
   * - Records made in the cycle P is taken are kept.
     - A request injected in the cycle the P message passes its source
       travels beside the message and was seen by no sender.
   * - Only returns without P are buffered (amendment 2).
     - A buffered P return is overtaken by a GETS that then never completes
       (``p_return_buffered``).
   * - A GETS that passes a queued reads-only hand-on extends it and gets no
       separate answer (amendment 3).
     - Otherwise the reader copies from the hand-on and finishes before its
       P answer arrives (``delayed_hand_on``).
   * - A reads-only hand-on with P and fewer than 16 tokens sends everything
       (amendment 4).
     - Otherwise the hand-on carries no token (``few_token_reader``).
   * - A writer without P takes only data messages with P (take rule 2).
     - A writer without P took a hand-on meant for a reader and forwarded
       it, and another writer without P took the tokens and held them with
       no record of the P holder. Both writers and the reader waited for ever
       (``writer_takes_tokens``). Tokens that pass reach the P holder as
       returns instead. For the same reason a buffered return is absorbed
       only by an MSHR that holds P or by a valid line.
   * - Take rule 4 merges only data messages, never token messages or returns.
     - A token forward named a reader that had long been served, and the P
       holder that took it sent P there (``merge_token_message``).
   * - A local request waits while a data message for its line is queued at
       the stop.
     - A reader sent everything to a writer and missed again at once. Its new
       GETS left ahead of that message, the writer recorded it before taking
       P, dropped the record and kept the line, and the reader waited for
       ever (``request_before_data``). An earlier version of the model showed
       the same with a reads-only hand-on and a copy taken behind a GETM.
   * - An MSHR is a requestor from its injection cycle.
     - A victim with P passed a stop in the cycle the stop sent its GETS. Both
       reached memory together, memory took the victim after judging the
       request, and the reader waited for ever (``take_in_inject_cycle``).
   * - Stage 1 bypasses the snoop write of the previous cycle.
     - A return lookup right after an answer read the old count and created
       a token (``snoop_bypass``).
   * - The queue holds a line's message while a request for the line is in
       stage 0 or 1.
     - A victim message left in the cycle a request was latched as a victim
       hit, so stage 1 found the entry gone (``hold_injection``).
   * - A return lookup goes through the snoop pipeline and is a busy line.
     - A lookup that absorbed tokens in the cycle the core evicted the line
       lost them.
   * - A return buffer entry stays taken until its re-injected return has
       left.
     - Freed at the push, the entry took return after return while injection
       was blocked, and the outbound queue overflowed.
   * - A reader never copies from a return.
     - Found under an earlier version of rule 3, in which a reader at fdest
       left the rest of a hand-on as a return. With the final rules the model
       does not reach the case, but no sender has accounted for the readers a
       return passes.
   * - A GETS takes whole a data message whose dest and fdest name it.
     - The data-and-one-token answer to a GETS is covered by no other rule,
       and the reader at the end of a hand-on then leaves no return.
   * - A reads-only hand-on with 16 tokens keeps P and one more token.
     - This keeps the architecture plan's wording. 14 tokens serve the at
       most 13 other readers. The model also passes with P kept alone.
   * - An MSHR that hands on before its own request returns waits for it.
     - Otherwise the late request marks the next miss's request as back and
       lets it copy too early. The model did not reach this within five
       minutes with the rule off.
   * - A COLLECT is dropped when its victim entry is answered before it
       leaves, and a merge ignores a dest or fdest naming a memory stop.
     - Nothing is left to collect, and a return names no requestor. The two
       fields are judged apart, because a message that names the home stop
       in dest can still name a reader in fdest.
   * - A GETM or COLLECT that passes a queued reads-only hand-on sets its
       store-pending, and a read that passes then extends the writer's
       answer with P, not the hand-on.
     - Otherwise a reader that joined the writer's answer also copied from
       the hand-on and kept the token, because the writer's request had
       passed it before it became a requestor. The writer waited for ever
       one token short (``handon_store_pending``, four agents).
   * - A reader copies from a message with store-pending once it has
       recorded a GETM or COLLECT.
     - Every reader that the hand-on already names has recorded the writer,
       and it passes the copied token on to the writer. Without this rule a
       named reader past the writer can no longer copy, and the writer,
       which never recorded it, keeps the line (``copy_with_write_record``,
       four agents).
   * - A queued victim or return with P is turned round by any request and
       only then extended as an answer.
     - Extended instead, it kept its dest at the home stop. The memory stop
       removed a COLLECT's return by that dest although its fdest named a
       reader past the memory stop, and the reader waited for ever
       (``victim_turned_round``).
   * - A snoop write updates the core-side writes of its line still queued
       towards the snoop copy.
     - A queued fill would overwrite the decision. The pipeline model cannot
       reach this with one remote requestor, so it rests on that argument.

Model check
-----------

``make model`` at the top level (``make -C model``) generates each model
with rumur, compiles it with ``-O2 -mcx16``, runs it with a five-minute
limit and prints the states explored. ``make -C model cases`` runs every case
of the table above with its rule turned off and expects a counterexample, and
runs the scenario cases with every rule on and expects none. All thirteen
cases were refuted, in 60 to 196,889 states and at most 9 s each, and the
seven scenarios passed, the four-agent one in 163,870 states and 13 s.

.. list-table::
   :header-rows: 1

   * - model
     - covers
     - size
     - states
     - run time
   * - ``ring_order.m``
     - message level: request, token and data subrings in lockstep, one hop
       a tick, with the request table, take rules, completion, hand-on, the three
       victim cases, the return buffer, the memory bit with a nondeterministic
       latency, the L1 access between completion and hand-on, outbound queues
       with any injection delay
     - 3 agents, 1 memory stop, 1 line, 4 tokens (one P), queues of 4, one
       buffer entry per agent, 782-bit state
     - 171,168
     - 34 s
   * - ``snoop_pipeline.m``
     - one agent cycle by cycle: stages 0 to 3, snoop and core tag copies with
       both update queues, the core pipeline with replay, one MSHR, one
       victim entry, one return buffer entry, the outbound queue with
       token-only answers ready in stage 2 and data in stage 3, L1 probes,
       and the rest of the ring as an environment with one remote requestor
     - 1 line, 4 tokens, queue of 3, update queues of 2, 259-bit state
     - 324,402
     - 96 s

The run times were measured on an 8-core machine that other jobs kept at a
load of 50 to 80, so an idle machine runs faster. Each model also has cover
points, and ``make -C model`` fails when one is not reached: in the
message-level model a writer without P forwarding, queued P messages and
hand-ons being extended, a writer marking a queued hand-on store-pending,
victims and returns turned round, a holder absorbing
a return, records dropped on taking P, a victim taken on its way home, a copy
take, a take in the injection cycle, a COLLECT completing and a reader handing
P on. In the pipeline model they are a request meeting a queued fill or
eviction and a victim entry, a take completing the MSHR while a request is in
stage 0, core and snoop in stage 2 on the same line, and our request waiting
for a request in stage 0.

Properties of the message-level model: token conservation with exactly one P,
memory all or none, memory current whenever it holds the line, a store only
by an agent holding all tokens with none elsewhere, every load and every copy
holding a token current (a version kept as current or stale, which is all
that comparing with the latest store needs), no P-carrying message becoming
a return, no message without tokens, bounded queues, no stuck state, and a
liveness property: from every reachable state a state with no request,
message or return left is reachable. Requests are never withdrawn, so that
state can only be reached after every request has completed. Rumur checks
liveness in this form (always eventually reachable), not under fairness.

Properties of the pipeline model: token conservation across tags, MSHR,
victim, buffer, queue and environment, every stage-1 decision equal to the
message-level decision of the cycle the request passed, tags equal to the
message-level state whenever the pipeline is empty, the L1 holding only what
the agent may grant, current data, no requestor answered twice, no record
for an MSHR that has already handed on, and liveness of our request and of
the remote requestor.

What the models leave out:

* The full message-level model is cut down to fit the time limit: it starts
  from ten token placements (memory owns the line, one agent owns it, one
  agent holds P and a token while the others hold one each, or one agent
  holds P alone and another the rest) and allows three agent actions (miss,
  store hit, eviction) in total after that. An earlier version without the
  limit passed 20 million states in half an hour without finishing. The review cases run
  separately from their own start states, which the limit would not reach,
  and the cases found from memory run without a limit until refuted.
* One line and four tokens: with 16 tokens and 14 agents the hand-on counts
  differ, which the reads-only hand-on rule covers by argument (14 tokens
  for at most 13 readers). Three agents cannot place a writer and two
  readers past a hand-on's sender, so the hand-on cases run with four
  agents, one action each, and five tokens. With four tokens their hand-on
  of two would serve only one copy, and the model then finds a reader that
  no token is left for.
* The slot mark and home-slot reservation, and so the injection bounds, are
  not modelled. Slot contention is only an arbitrary delay of outbound
  messages. A request leaves in the first tick with a free request slot, so
  its timing varies only with the moment the miss is raised.
* The pipeline model has one remote requestor, so the extension of queued
  messages by several passing requests is checked only at message level.
  Ring timing outside the stop is abstract, and L1 data and writebacks are
  left to the top-level tests.
* The message-level model frees a return buffer entry when its return is
  queued for re-injection, and it bounds the queue at four instead. The
  pipeline model holds the entry as specified above.
* Second ring, exclusive-grant mode differences and the register block are
  outside both models.

Counterexample tests
--------------------

Each counterexample of the models, and each case of the second review,
becomes a directed top-level test. ``full_ring`` tests use the stop numbers
of the 16-stop ring 0 with memory stops 7 and 15, and ``four_agents`` tests
use a line on ring 0 whose home is memory stop 5, so that stops 1, 3 and 4
play the model's agents 0, 1 and 2. The memory model keeps its 60-cycle
latency. Each test sweeps the named events over a few cycles of offset,
because the failing interleavings are narrow, and checks the standard
properties of the test plan besides its own outcome. The cases
``handon_store_pending``, ``copy_with_write_record`` and
``victim_turned_round`` have no top-level test yet. The snoop engine, MSHR
file and ring stop benches check their rules.

.. list-table::
   :header-rows: 1

   * - test
     - stations and sequence
     - expected outcome
   * - ``full_ring/two_stores``
     - Stop 0 holds all 16 tokens dirty. Stops 4 and 12 inject GETM in the
       same cycle, so stop 4 takes the P message meant for 12 on its way.
       Repeated with memory holding the line.
     - Both stores complete, 4 before 12, the line ends at 12, and no
       ``ERR_PRIO_RETURN``.
   * - ``full_ring/p_return_overtaken``
     - Stop 5 holds all 16 tokens dirty for a line homed at 7 and evicts it.
       Stop 4 issues a GETS 0 to 3 cycles after the victim leaves, and stop 6
       has a free return buffer.
     - The return passes stop 6, memory takes it and answers stop 4, which
       completes.
   * - ``full_ring/delayed_hand_on``
     - Stop 1 stores with a GETS from stop 10 recorded while background
       load keeps its data slots full. GETS from stops 3 and 5 pass stop 1
       before the hand-on leaves.
     - The hand-on's fdest becomes 10, stops 3, 5 and 10 each take a copy and
       a token, and no stop gets a second answer.
   * - ``full_ring/few_token_reader``
     - Stop 3 holds P and one more token and stop 12 the other 14. Stop 3
       evicts, a GETS from stop 6 meets the victim entry, and a GETS from
       stop 10 passes stops 3 and 6 afterwards.
     - Stop 6 sends P, both tokens and the line to stop 10, and both reads
       complete.
   * - ``full_ring/slot_mark``
     - Stop 6 leaves reset one cycle before the others, and every stop
       injects at full load for 2,000 cycles.
     - No stop waits more than 31 cycles to inject.
   * - ``four_agents/writer_without_p``
     - Stop 4 reads, then stops 1 and 3 store in the same cycle. Stop 1 takes
       memory's answer on its way, stores and hands on to stop 4, and stores
       again as soon as its first store completes.
     - Stop 3 lets the hand-on and later token messages pass, and all five
       operations complete.
   * - ``four_agents/token_forward_stale``
     - Stops 1 and 3 read together from memory, stop 1 takes the answer on
       its way, and stop 4 stores while stop 3 still has stop 1 recorded.
     - Stop 4 completes and never sends the line to stop 1.
   * - ``four_agents/request_behind_answer``
     - Stop 1 reads while stop 4 stores. Stop 1 takes memory's answer on its
       way, reads, and sends everything to stop 4, then misses the line again
       while that message waits for a slot.
     - Stop 1's new GETS leaves after the message, and stop 4 serves it
       after its store.
   * - ``four_agents/take_in_inject_cycle``
     - Stop 3 evicts a line with all 16 tokens while stop 4 issues a GETS, so
       that the GETS is injected in the cycle the victim passes stop 4.
     - Stop 4 takes the victim whole and completes.
   * - ``four_agents/write_then_lookup``
     - Stop 1 holds P and 3 tokens and has a buffered return. A GETS from
       stop 3 passes, and the lookup follows in the next cycle.
     - Stop 1 ends with P and 3 tokens, and conservation holds.
   * - ``four_agents/victim_race``
     - A GETM from stop 3 passes stop 1 in the cycle stop 1's queued victim
       message could be injected.
     - The victim message goes to stop 3, not home.
   * - ``four_agents/lookup_evict``
     - Stop 1 looks up a buffered return in the cycle its core evicts the
       line.
     - The core access replays and no token is lost.
   * - ``four_agents/return_flood``
     - Stop 1 holds no copy and its injection is blocked by background load
       while returns pass it every few cycles.
     - At most ``RETURN_ENTRIES`` returns wait at stop 1, and all reach a
       holder once the load stops.
