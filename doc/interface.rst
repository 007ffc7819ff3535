Interface
=========

``tst_l2c`` is one caching agent: the L2 of one core and its stop on the ring.
This page specifies what is seen at its ports and registers. The coherence
rules that decide which messages a stop sends and takes are in the protocol
chapter (``protocol.rst``); here they appear only where they show at a port.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``CFG``
     - ``TstCfgDefault``
     - build configuration (``tst_cfg_t``), see below
   * - ``core_req_t``, ``core_wb_t``, ``core_rsp_t``, ``probe_t``, ``probe_rsp_t``
     - ``tst_pkg`` types
     - L1 channel payloads
   * - ``ring_req_t``, ``ring_tok_t``, ``ring_data_t``
     - ``tst_pkg`` types
     - ring slot formats

.. list-table:: ``tst_cfg_t`` fields
   :header-rows: 1

   * - field
     - full build
     - meaning
   * - ``NUM_STOPS``
     - 16
     - stops on the ring, agents and memory stops together, at most 16
   * - ``MEM_STOP_ID``
     - {15, 7}
     - stop of the home memory for PA[7] = 1 and PA[7] = 0
   * - ``RING_COUNT``
     - 2
     - 1 or 2; with 2, a line uses ring PA[6]
   * - ``EXCLUSIVE_GRANT``
     - 1
     - grant unique to a read-shared when the L2 holds all 16 tokens
   * - ``SETS``, ``WAYS``
     - 512, 8
     - L2 geometry (64-byte lines)
   * - ``MSHRS``, ``MERGES``
     - 16, 4
     - outstanding misses, and core requests one MSHR holds (the one that
       allocated it included)
   * - ``VICTIMS``
     - 8
     - victim buffer entries
   * - ``RETURN_ENTRIES``
     - 2
     - return buffer entries per ring
   * - ``RSP_QUEUE_DEPTH``
     - 312
     - outbound descriptors per ring, (agents - 1) x (MSHRS + VICTIMS)

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - description
   * - ``clk_i``
     - in
     - logic
     - the one clock (333 MHz)
   * - ``rst_ni``
     - in
     - logic
     - asynchronous active-low reset, released synchronously inside
   * - ``stop_id_i``
     - in
     - ``stop_id_t``
     - this stop's position on the ring, static
   * - ``core_req_valid_i``, ``core_req_ready_o``, ``core_req_i``
     - in, out, in
     - ``core_req_t``
     - L1 misses: ID, kind, line address
   * - ``core_wb_valid_i``, ``core_wb_ready_o``, ``core_wb_i``
     - in, out, in
     - ``core_wb_t``
     - L1 writebacks, two beats per line
   * - ``core_rsp_valid_o``, ``core_rsp_ready_i``, ``core_rsp_o``
     - out, in, out
     - ``core_rsp_t``
     - grants, two data beats or one dataless beat
   * - ``probe_valid_o``, ``probe_ready_i``, ``probe_o``
     - out, in, out
     - ``probe_t``
     - invalidate or downgrade the L1's copy of a line
   * - ``probe_rsp_valid_i``, ``probe_rsp_ready_o``, ``probe_rsp_i``
     - in, out, in
     - ``probe_rsp_t``
     - probe answers, in probe order
   * - ``ring_req_i``, ``ring_req_o``
     - in, out
     - ``ring_req_t [1:0]``
     - request subring slot of ring 0 and ring 1
   * - ``ring_tok_i``, ``ring_tok_o``
     - in, out
     - ``ring_tok_t [1:0]``
     - token subring slot of each ring
   * - ``ring_data_i``, ``ring_data_o``
     - in, out
     - ``ring_data_t [1:0]``
     - data subring slot of each ring
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - logic
     - APB control
   * - ``apb_paddr_i``, ``apb_pwdata_i``
     - in
     - logic [11:0], [31:0]
     - APB address and write data
   * - ``apb_prdata_o``, ``apb_pready_o``, ``apb_pslverr_o``
     - out
     - logic [31:0], logic, logic
     - APB read data and response
   * - ``irq_o``
     - out
     - logic
     - an unmasked error status bit is set

Every L1 channel is valid/ready: a transfer happens in a cycle where both are
high, and a valid payload is held until it is accepted. The ring has no
handshake. Ring 0 input comes from the previous stop (ID - 1) and ring 0
output goes to the next (ID + 1); ring 1 runs the other way. In a one-ring
build the ring 1 outputs are held invalid and its inputs are ignored.

L1 requests
-----------

``core_req_t`` carries a 6-bit ID chosen by the L1, the kind and the line
address (PA[39:6]). Kinds are:

.. list-table::
   :header-rows: 1

   * - kind
     - L1 holds
     - answer
   * - ``CORE_READ_SHARED``
     - nothing
     - two data beats, grant shared; grant unique when ``EXCLUSIVE_GRANT`` is
       set, the L2 holds all 16 tokens and no other agent's request is
       recorded
   * - ``CORE_READ_UNIQUE``
     - nothing
     - two data beats, grant unique
   * - ``CORE_UPGRADE``
     - a shared copy, which the L1 does not drop silently while the upgrade
       is outstanding
     - one dataless beat with grant unique; two data beats with grant unique
       when the line counts as not held by the L1 at the answer (a probe
       collected the copy, or a writeback of the line was dropped)

A response carries the request's ID. The L1 does not reuse an ID until the
last beat of its response has been accepted. Each data response is two beats,
beat 0 (bytes 0 to 31 of the line) first, with ``last`` set on beat 1 only.
Byte k of a line is bits 8k+7 to 8k of the ring data field, and byte k of a
beat is bits 8k+7 to 8k of the beat's data. A dataless grant is one beat with
``has_data`` clear and ``last`` set. Beats of one response are never
interleaved with another response's.

An L2 hit with the needed permission (at least one token for a read, all 16
for a write) answers with its first beat on ``core_rsp`` 8 cycles after the
request was accepted, unless a snoop data read holds the line's data bank in
the cycle the hit reads it. Snoop lookups and snoop updates of other lines
never delay a hit. The figure assumes that ``core_rsp_ready_i`` is high and
``core_rsp`` is free, that every earlier request of the L1 has been decided
(requests are decided in acceptance order) and that no fill or eviction of
this agent is being written to the same tag bank at that time. A data hit
accepted in the cycle after another data hit has its first beat 9 cycles after
acceptance, because the earlier response holds ``core_rsp`` for its second
beat. Misses, and hits without enough tokens, are answered when the miss
completes on the ring. Up to ``MSHRS`` lines can miss at once. Further
requests for a line that already has a miss outstanding merge into its MSHR
and are answered in acceptance order. An MSHR holds ``MERGES`` requests, the
one that allocated it included. A request that needs an MSHR while none is
free waits in the core port's four-entry request buffer, and the requests
accepted after it wait behind it. ``core_req_ready_o`` is low while that
buffer is full, while the buffered requests and the hit responses not yet sent
on ``core_rsp`` reach six, while a writeback waits for its tag lookup, and in
the cycle after a writeback's last beat. It is also low while the offered request's line has an MSHR for which ``MERGES``
requests have been accepted. It then stays low until that MSHR is released, a
few cycles after its last answer, and requests already accepted for other
lines are served meanwhile.

Responses to different lines are in no fixed order. Responses to one line are
in acceptance order.

The kind of a request matches what the L1 holds when it first offers the
request. While the request waits to be accepted or answered, the answer to an
earlier request for its line may change that. In particular, the L1 can be
granted the line unique and write it while more of its requests for that line
wait. When an answer for a line grants unique, every request for that line
that the L1 offered before that answer's last beat was accepted is answered
only after a probe: the L2 sends ``PROBE_INVALIDATE`` for the line, waits for
the L1's answer, writes a dirty answer into the line and then answers. No
probe is needed when the L1 has written the line back in between, or when
another probe has collected the copy. The rule covers the answers of one MSHR
and a later request that would otherwise hit, which is then answered like a
miss. For example, the L1 sends a
read-unique and then a read-shared for a line that three other agents share.
The read-unique is granted unique, the L1 performs its store, the probe brings
the stored line back, and the read-shared is answered with it. An upgrade
answered after such a probe carries data, as the table above says.

Writebacks
----------

``core_wb`` carries a dirty line in two beats; both beats carry the line
address and beat 1 has ``last`` set. The L1 must not issue a request on
``core_req`` for a line until the last beat of its writeback for that line
has been accepted. The L2 orders every request accepted after that beat
behind the writeback: the request sees the written data. The channel never
waits on ``core_req`` or on a miss, so the L1 can always drain it.

A writeback is written into the line unless the L1 has answered a probe of
the line since it last accepted a response for the line. Such a writeback was
still in the L1's writeback buffer when the L1 answered from there, so the
answer already carried its data, and it is dropped without an error. The L1
holds no copy after it. The L2 counts the line as not held by the L1 from the
dropped writeback until its next response for the line, so a
``CORE_UPGRADE`` answered in between carries data. A probe of the line can
still come in between, and the L1 answers it without a copy. The first
beat of such a writeback must be accepted in an earlier cycle than the L1
accepts another response for the line, and the L2 takes the beat while that
response waits. A written writeback lands before any later response for its
line, and a request accepted after its last beat is answered with its data.

For example, the L1 holds a line unique and modified and moves it into its
writeback buffer. A snoop's ``PROBE_DOWNGRADE`` arrives, and the L1 answers
with ``had_copy`` and ``dirty`` and the line from the buffer. The writeback
that follows is dropped, and the line counts as not held by the L1, although
the downgrade would otherwise have left it a shared copy.

Probes
------

The L2 sends ``PROBE_INVALIDATE`` before the last token of a line the L1 may
hold leaves the agent, and ``PROBE_DOWNGRADE`` before any token leaves while
the L1 may hold the line unique. A shared copy needs no probe while the agent
keeps a token.
The L1 answers every probe in order on ``probe_rsp``: ``had_copy``, and
``dirty`` with the line in two beats when its copy was modified; otherwise a
single beat with ``last`` set. The L1 must answer without waiting on
``core_req``, ``core_wb`` or ``core_rsp``. It must perform the access that a
grant was for before answering a probe for that line, and answers a probe for
a line still in its writeback buffer with that data (``dirty`` set). The L2
never issues a probe for a line while a response for that line has been sent
and not accepted. It accepts no first beat of a writeback while a probe of its
line is offered or waits for its answer, so a line in the writeback buffer is
still there when the L1 answers.

A probe of a line with a response on ``core_rsp`` waits until the L1 has
accepted that response's last beat. This is the only way ``core_rsp_ready``
holds up a probe. Probes of other lines are sent ahead of the waiting one, as
long as fewer than four probes wait for held responses at the same time. For
example, while the L1 holds back a read response for line A, a snoop that
needs line B still gets its probe of B answered, and the probe of A follows
once the response of A is taken. Probes of one line are sent in the order the
L2 decided them.

After a probe the L1 copy is gone (invalidate) or shared (downgrade). An L1
that answered from its writeback buffer holds no copy at all, and the
writeback that follows the answer is dropped, as Writebacks describes.

Ring
----

Each ring has three subrings, each one register per stop. A message that
arrives on ``ring_*_i`` leaves on ``ring_*_o`` in the next cycle unless this
stop removes it, whatever the agent is doing. The stop injects into an empty
slot, or into the slot it frees by removing a message in the same cycle.
``valid`` flags a message; ``want`` and ``mark`` belong to the slot and are
used for home-slot reservation (see the protocol chapter).

Slots are numbered so that home-slot reservation works whatever the order in
which stops leave reset. The stop with ID 0 sets ``mark`` on the slot it
drives in its first cycle after reset; that slot is slot 0 of its subring, and
``mark`` stays with the slot forever. A stop in reset drives ``mark`` and
``want`` clear with its other ring outputs, so the first mark can be lost.
Stop 0 therefore marks slot 0 again every N cycles until it sees the mark
come back.
Every stop aligns its slot counter when
the marked slot arrives and injects nothing before that, so each stop waits at
most one revolution after reset. Counting on from the mark, slot ``k`` is
stop ``k``'s home slot. If stop 0 is a memory stop, the memory stop sets the
mark by the same rule.

Reset
-----

``rst_ni`` resets the whole agent. After reset the agent walks its tag arrays
to invalid; during the walk ``core_req_ready_o`` and ``core_wb_ready_o`` are
low, no probe is sent, and the stop forwards every ring message and snoops
nothing (the agent holds no tokens). The first request accepted after the walk
is served normally. The ring, every agent and the memory stops are reset
together; resetting one agent alone while others run loses tokens and is
outside the protocol. While ``rst_ni`` is low every ready output is low and
every ring output is invalid.

No line contents survive a reset. Once the walk is done the L2 holds no copy
and no token, and the data of every line it or its L1 held is lost, dirty
lines included. The L1 is reset with its agent, because the L2 answers no
request accepted before the reset and no longer knows which lines the L1
holds. Each memory stop leaves reset holding all 16 tokens of every line it is
home to and returns every line with the contents it had at power-up. A store
made before a reset is therefore never seen after it. A load after a reset
returns the latest store made since the reset, or the power-up contents when
there is none, and the testbench's reference model starts the store order of
every line again at each reset.

Registers
---------

The register block is an APB slave with 32-bit registers at word addresses.
Accesses complete in one cycle (``apb_pready_o`` high in the access phase) and
read data is sampled in the setup phase. The register block leaves reset
through the agent's two-stage reset synchronizer, and ``apb_pready_o`` is low
while ``rst_ni`` is low and until the third rising edge of ``clk_i`` after
``rst_ni`` rises. An access set up in that time, or in its access phase when
``rst_ni`` falls, waits with ``apb_pready_o`` low and then completes normally,
with its read data sampled in the cycle before ``apb_pready_o`` rises. For
example, a read of ``ID`` set up in the cycle in which ``rst_ni`` rises
completes at the fourth rising edge with 0x74324C01.
An access to an unmapped or misaligned
address reads 0, writes nothing and sets ``apb_pslverr_o``. Writes to
read-only registers are ignored without an error, and ``COUNTER_CLEAR`` reads
0. ``PENABLE`` may be shared with other slaves. The C header
``sw/tst_l2c_regs.h`` carries the same map.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x000
     - ``ID``
     - RO
     - block identifier 0x74324C01
   * - 0x004
     - ``CONFIG``
     - RO
     - [4:0] NUM_STOPS, [5] two rings, [6] EXCLUSIVE_GRANT, [11:8]
       MEM_STOP_ID[0], [15:12] MEM_STOP_ID[1], [19:16] log2 SETS, [31:24]
       MSHRS
   * - 0x008
     - ``STOP_ID``
     - RO
     - [3:0] ``stop_id_i``
   * - 0x00C
     - ``STATUS``
     - RO
     - [0] tag walk done, agent active
   * - 0x010
     - ``ERR_STATUS``
     - RW1C
     - one sticky bit per error kind (bit = ``error_kind_e`` value)
   * - 0x014
     - ``ERR_MASK``
     - RW
     - 1 masks the error kind from ``irq_o``; bits 31:6 read 0 and ignore
       writes; reset 0
   * - 0x018
     - ``ERR_CAPTURE``
     - RO
     - [31] valid, [3:0] kind of the first error since ``ERR_STATUS`` was
       last all clear
   * - 0x01C
     - ``ERR_ADDR_LO``
     - RO
     - line address [31:0] of the captured error
   * - 0x020
     - ``ERR_ADDR_HI``
     - RO
     - [1:0] line address [33:32] of the captured error
   * - 0x03C
     - ``COUNTER_CLEAR``
     - WO
     - writing 1 to bit n clears counter n
   * - 0x040 + 4n
     - counters
     - RO
     - 32 bits, wrapping, reset 0; counter n counts:

       * 0 hits, requests answered by the hit pipeline
       * 1 misses, MSHR allocations for L1 requests
       * 2 snoop responses, answers queued for other agents' requests
       * 3 forwards, hand-ons and forwards sent by the MSHRs
       * 4 evictions, victims taken by the eviction unit
       * 5 collects, COLLECTs started, those dropped before injection
         included
       * 6 returns, returns taken into the return buffer or made at this
         stop

       Two returns made at one stop in the same cycle, one on each subring,
       count once.

Error kinds:

.. list-table::
   :header-rows: 1

   * - bit
     - kind
     - raised when
     - what happens to the cause
   * - 0
     - ``ERR_TOKEN_COUNT``
     - a token or data message with count 0 or above 16 arrives (the count
       includes P, so a message with P carries at least 1)
     - the message is removed
   * - 1
     - ``ERR_PRIO_ON_TOKEN_RING``
     - a token message with P set and a count of 1 to 16 arrives
     - the message is removed
   * - 2
     - ``ERR_PRIO_RETURN``
     - a well-formed data message carrying P arrives at the stop named by its
       fdest (and fdest is not the line's memory stop) and no requestor here
       takes it
     - the message is removed
   * - 3
     - ``ERR_MERGE_OVERFLOW``
     - an outstanding miss takes tokens that would give it more than 16, a
       buffered return is absorbed into a line that would then hold more
       than 16, or a snoop answer would gather more than 16 from the line's
       tags, victim entry and buffered returns
     - the miss, line or answer keeps 16 tokens and goes on
   * - 4
     - ``ERR_UNEXPECTED_MESSAGE``
     - an outstanding miss takes a data message with P while it already
       holds P, or takes a data message that is dirty without P
     - the message is taken and its P or dirty bit ignored
   * - 5
     - ``ERR_L1_PROTOCOL``
     - the L1 breaks a rule of this page: a probe answer while no probe waits
       for one, a first probe-answer beat with ``dirty`` equal to ``last``, a
       second dirty beat without ``last``, a first writeback beat with
       ``last`` set, or a second writeback beat without ``last`` or with
       another line address
     - the beat is accepted. A broken writeback is discarded. A broken probe
       answer counts as complete, the probed line's data is undefined from
       then on, and the beats that follow are taken as the next answer

Ring messages are checked at every agent stop they reach once its tag walk is
done, so the first such stop removes a malformed message and records it.
Memory stops do not check. The captured address is the message's line
address, the probed line for a probe answer, 0 for a probe answer with no
probe waiting, or the address of the writeback beat that broke the rule. Note that token conservation no longer holds once any ring
error has happened, so software should treat the error as fatal for the
ring. The agent keeps running and later errors are recorded the same way.

``irq_o`` is high while any ``ERR_STATUS`` bit is set and not masked. A
counter advances by the number of units pulsing it in a cycle, and the pulses
are registered first, so a read sees an event from the second cycle after its
pulse. A counter clear wins over event pulses in the same cycle.
``ERR_CAPTURE`` and the address registers read 0 while not valid.

Errors found in one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~

Each unit finds its errors in a fixed cycle, given in the table below, and
passes every kind it found in that cycle to the register block in the next
cycle as one event with a mask of kinds. The register block ORs the masks of
all units into ``ERR_STATUS`` together, so every error found in a cycle sets
its kind's bit and none is delayed or lost, however many arrive at once.

.. list-table::
   :header-rows: 1

   * - unit
     - reporter
     - kinds
     - cycle in which the error is found
   * - 0
     - ring 0 stop
     - 0, 1, 2
     - the message arrives on ``ring_tok_i[0]`` or ``ring_data_i[0]``
   * - 1
     - ring 0 snoop engine
     - 3
     - the snooped request or buffered return is in snoop stage 1, the cycle
       after it entered stage 0
   * - 2
     - ring 1 stop
     - 0, 1, 2
     - the message arrives on ``ring_tok_i[1]`` or ``ring_data_i[1]``
   * - 3
     - ring 1 snoop engine
     - 3
     - as unit 1, on ring 1
   * - 4
     - MSHR file
     - 3, 4
     - the cycle after the taken message arrived at the stop
   * - 5
     - core port
     - 5
     - the offending ``probe_rsp`` or ``core_wb`` beat is accepted
   * - 6
     - eviction unit
     - 4
     - its own checks of probe answers, captures, claims and releases fail

In a one-ring build units 2 and 3 are absent and never report.

The capture registers keep the first error since ``ERR_STATUS`` was last all
clear. When several errors are found in that first cycle, the captured one is
chosen by these rules, each applied only to break a tie left by the one
before:

1. the lowest-numbered unit,
2. within that unit, the lowest kind bit,
3. among errors of that kind in one unit, ring 0 before ring 1 and the token
   subring before the data subring (the MSHR file orders its takes by the
   message they came from in the same way), and in the core port a probe
   answer before a writeback beat.

Errors found in later cycles only set their ``ERR_STATUS`` bits until the
status is all clear again. For example, ring 0's stop receives in one cycle a
token message with P and a count of 3 (kind 1) and a data message with a
count of 0 (kind 0), while ring 1's stop receives a data message with a count
of 17 (kind 0). In the next cycle ring 0's stop receives a data message with
P addressed to it as fdest that nobody takes (kind 2). ``ERR_STATUS`` then
reads 0x7, and ``ERR_CAPTURE`` holds kind 0 with the line address of ring 0's
data message in ``ERR_ADDR_LO`` and ``ERR_ADDR_HI``.
