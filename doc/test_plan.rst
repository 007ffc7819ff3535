Test plan
=========

The top-level testbench builds a ring of real ``tst_l2c`` agents, memory stops
and pass-through positions, drives every agent from an L1 model, and checks
everything that crosses a ring link or an L1 channel against a reference model
of RING-ORDER written from the specification. Nothing in it looks inside the
RTL. Expected values come from the reference model and the test's own
prediction of the protocol, never from the design.

Testbench
---------

The testbench is module-based SystemVerilog and runs in Verilator and in the
team's simulator. Its parts live in ``dv/tb/``.

``tst_tb_ring``
   Connects ``NUM_STOPS`` positions in ring order on both rings. Ring 0 output
   of stop i feeds ring 0 input of stop i+1, ring 1 output of stop i feeds
   ring 1 input of stop i-1. A position holds an agent (``tst_l2c`` with
   ``stop_id_i`` set to its position, plus its L1 model), a memory stop, or a
   pass-through register. The ring monitor watches every link.

``tst_tb_mem_stop``
   The memory stop model. It keeps one all-or-none bit per line, set for every
   line at reset, and the line data. A GETS, GETM or COLLECT for a line it
   holds is answered with P, all 16 tokens and the line, 60 cycles after the
   request passed, with dest and fdest set to the source. While that answer
   waits, requests for the line that pass widen its fdest, and a passing GETM
   or COLLECT sets store-pending. It removes a return of all 16 tokens whose
   dest and fdest name it, and keeps its data. It injects only after it has seen the marked slot, uses
   home-slot reservation, and sets the slot mark when it is stop 0. Tests can
   also make it place chosen messages on the ring, put background load on the
   data subrings (see `Targets`_), load its slots at random, or fill every
   slot it passes, reserved ones included, to hold a stop's data answers back
   (``hold_stop``). That breaks home-slot reservation on purpose and is off
   unless a test sets it.

``tst_tb_l1``
   The L1 model of one agent. Tests give it load, store and evict commands.
   It runs up to 24 of them at once, by default one at a time per line, and
   keeps a small cache of state and data. A test can allow several commands
   per line (``line_jobs``), so that requests for one line are outstanding
   together and merge into one MSHR. It checks that the answers for a line
   come in acceptance order, performs the store of an earlier grant before it
   installs the next answer, and chooses a request's kind from what it holds
   when it first offers the request. It answers probes in order and without waiting on
   any other channel, performs a granted store before it answers a probe for
   that line, answers a probe for a line in its writeback buffer with that
   data, and sends no request for a line until the last beat of its writeback
   has been accepted. Every store writes a value unique to that store. Random
   backpressure can be set on every L1 channel, probe answers can be delayed
   at random or held for a fixed number of cycles, and a fixed-timing mode stores in the cycle after the last beat
   and answers a probe in the next cycle. It logs every probe answer for the
   latency measurements.

``tst_tb_ring_monitor``
   Derives each stop's token and P holdings per line from what enters the stop
   and what leaves it one cycle later (a copy take leaves the message one token
   lighter). It logs every injection and take for the directed tests and
   measures snoop answer latency.

``tst_tb_pkg``
   Holds the reference model, the command queues and the shared checks. The
   reference model keeps, for each line, the coherence order of its stores and
   the latest value, and predicts for directed tests which stop answers a
   request, with how many tokens, and which grant the L1 sees.

Configurations
--------------

``CFG`` is a compile-time parameter, so each ring is its own test directory
with its own configuration package. Together the directories cover the eight
builds (one or two rings, exclusive grant on or off, 512 or 16 sets), which
``make lint`` and ``make elab`` also check through ``lint/tst_l2c_builds_pkg.sv``.
A full-size four-agent ring costs about 300 CPU seconds and over 1 GB to build
in Verilator, so the three full-size option directories run in the second
simulator only, and the same options run in both simulators with 16 sets.

.. list-table::
   :header-rows: 1

   * - directory
     - stops
     - agents
     - build
   * - ``dv/top/one_agent``
     - 4: agent 0, pass-through 1 and 3, memory stop 2 (home of every line)
     - 1
     - two rings, exclusive grant, 512 sets
   * - ``dv/top/four_agents``
     - 6: agents 0, 1, 3, 4, memory stops 2 and 5
     - 4
     - ``TstCfgSmall`` (16 sets, so evictions are frequent)
   * - ``dv/top/four_agents_one_ring``
     - as ``four_agents``
     - 4
     - ``TstCfgSmall`` with ``RING_COUNT`` = 1
   * - ``dv/top/four_agents_no_exclusive``
     - as ``four_agents``
     - 4
     - ``TstCfgSmall`` with ``EXCLUSIVE_GRANT`` = 0
   * - ``dv/top/four_agents_one_ring_no_exclusive``
     - as ``four_agents``
     - 4
     - ``TstCfgSmall`` with ``RING_COUNT`` = 1 and ``EXCLUSIVE_GRANT`` = 0
   * - ``dv/top/full_size_one_ring``
     - 16: agents 0, 1, 3 and 4, memory stops 7 and 15, pass-through
       elsewhere
     - 4
     - ``TstCfgDefault`` with ``RING_COUNT`` = 1, second simulator only
   * - ``dv/top/full_size_no_exclusive``
     - as ``full_size_one_ring``
     - 4
     - ``TstCfgDefault`` with ``EXCLUSIVE_GRANT`` = 0, second simulator only
   * - ``dv/top/full_size_one_ring_no_exclusive``
     - as ``full_size_one_ring``
     - 4
     - ``TstCfgDefault`` with both changes, second simulator only
   * - ``dv/top/full_ring``
     - 16: memory stops 7 and 15, agents everywhere else
     - 14
     - ``TstCfgDefault``, second simulator only
   * - ``dv/top/full_ring_small``
     - as ``full_ring``
     - 14
     - ``TstCfgDefault`` with 16 sets, so the ring tests also build in
       Verilator

Running
-------

Each directory has ``files.f`` and ``tests.list``, and ``make test`` compiles
the directory once per simulator and runs every line. A test is chosen with
``+test=NAME`` and seeded with ``+seed=N``. ``+timeout=N`` sets the cycle
watchdog (200,000 cycles unless given) and ``+trace`` prints every L1 channel
handshake. A test prints ``TEST PASSED`` and calls ``$finish`` only when no
check failed. Any failed check calls ``$error``, and the test ends with
``$fatal``. An operation that does not complete within 20,000 cycles, or a
ring that does not drain within 20,000 cycles, also ends the test with
``$fatal``. A directory's tests start as soon as it is built, a test name
listed twice in one directory fails, and ``skip_simulators`` names the
simulators a directory does not build in, with the reason as a comment.

The Verilator runs start from a random state (``+verilator+rand+reset+2`` on
every line of ``tests.list``, with the build made with ``--x-initial unique``).
The other simulator starts from unknown values unless its command line in
``tools/`` asks for a random start of ``tst_l2c``. Reset falls one time unit
after time 0, so every asynchronous reset sees an edge whatever the start
state, and the first clock edge comes with reset already asserted.

CI and the regression
~~~~~~~~~~~~~~~~~~~~~

CI runs ``make test`` on a clean clone, and a CI run must finish within two
hours on two cores, so not every test runs there in both simulators. A
directory's ``ci_simulator.list`` names the one simulator that ``make test``
runs a test in, one test a line with the simulator after its name
(``verilator``, or ``second`` for the second simulator), or ``*`` for every
test of the directory. A directory is built only in the simulators
that run at least one of its tests, and a test that the file leaves with no
simulator fails. ``make regress`` ignores these files and runs every test of
``tests.list`` and ``regress.list`` in both simulators (``skip_simulators``
still applies). A test leaves CI only into its own directory's
``regress.list``, so the regression still runs every test in both simulators.

CI builds in Verilator what the coverage needs: ``four_agents`` with both
options on, ``four_agents_one_ring_no_exclusive`` with both off, and the core
port's bench. Together they reach the same lines, branches and cover point bins
as every Verilator build together (see `Coverage`_). The long tests of those
two rings run in CI in Verilator only, where a run takes about a fifth of its
time in the other simulator. Everything else runs in CI in the other simulator
only.

.. list-table::
   :header-rows: 1

   * - directory
     - ``make test`` (CI)
     - added by ``make regress``
   * - ``four_agents``
     - 89 tests in Verilator, 65 of them also in the other simulator
     - the other 24 in the other simulator, 9 more random seeds
   * - ``four_agents_one_ring_no_exclusive``
     - 53 tests in Verilator, 30 of them also in the other simulator
     - the other 23 in the other simulator
   * - ``four_agents_one_ring``, ``four_agents_no_exclusive``
     - 41 and 40 tests in the other simulator
     - every test in Verilator, the 8 spec-level sweeps, 9 more random seeds
   * - ``full_ring``
     - ``read_miss``, ``sharing`` and ``all_writers`` in the other simulator
     - ``snoop_latency``, ``snoop_probe_latency``, ``hold_behind_data``,
       ``hold_bound``, ``slot_use`` and the five writeback and hand-on race
       tests (never in Verilator)
   * - ``full_ring_small``, ``one_agent``
     - every test in the other simulator
     - every test in Verilator
   * - ``full_size_one_ring``, ``full_size_no_exclusive``,
       ``full_size_one_ring_no_exclusive``
     - not run
     - every test in the other simulator (never in Verilator)
   * - ``dv/unit/core_port``
     - every test in both simulators
     - nothing
   * - the other unit benches
     - every test in the other simulator
     - every test in Verilator

Cost of CI
~~~~~~~~~~

The table gives the CPU seconds of each part of ``.ci/run`` with the set
above. Each part was measured separately on the shared 8-core machine while
other jobs loaded it, and the parts were summed. The test figures are those that
``dv/run_tests.py`` prints for every build and run, the others the CPU time
of the make target. The figure of one build varies with the load
(``four_agents`` took 834 CPU s in the run of the Status section and 536
here).

.. list-table::
   :header-rows: 1

   * - part
     - CPU s
   * - ``make lint``
     - 72
   * - ``make elab``
     - 4
   * - ``make test``, Verilator builds of ``four_agents`` (536),
       ``four_agents_one_ring_no_exclusive`` (522) and ``dv/unit/core_port``
       (153)
     - 1,211
   * - ``make test``, 146 Verilator runs (the longest
       ``four_agents/victim_collect_race``, 74)
     - 616
   * - ``make test``, 299 runs in the other simulator (the longest
       ``full_ring_small/snoop_latency``, 181, and ``snoop_probe_latency``,
       144)
     - 1,657
   * - ``make coverage``
     - 2
   * - ``make mutants``, 30 mutants
     - 207
   * - ``make formal``, 5 proofs
     - 35
   * - total
     - 3,803 (63 minutes)

The Verilator side was measured a second time by ``make coverage`` on an
empty build folder, with the machine less loaded. It built ``four_agents`` in
613 CPU s, ``four_agents_one_ring_no_exclusive`` in 416 and the core port's
bench in 123, and its 146 runs took 544 CPU s, 1,696 in all against 1,827
above.

The bounded-hold tests were added to the lists after these figures were
taken. Their runs in the other simulator in CI took 218 CPU s more (the
longest ``full_ring_small/hold_bound``, 81), and their Verilator runs were
not measured yet, so the set now needs about 4,050 CPU s (68 minutes).
The five writeback and hand-on race tests came later still. In
``four_agents_one_ring_no_exclusive`` their Verilator runs take 15 CPU s
together (the longest ``dirty_prio_after_downgrade``, 5), and their runs in the
other simulator in CI take about 70 CPU s over both four-agent directories,
measured on the loaded machine.

The whole of ``.ci/run`` was then run on clean clones of this
version, each with an empty ``HOME`` and pinned with ``taskset`` to cores of
its own, while another run or a synthesis used the rest of the machine:

.. list-table::
   :header-rows: 1

   * - cores
     - wall time
     - CPU time
     - of it in ``make test``
   * - 2
     - 1,753 s (29.2 minutes)
     - 3,128 s (52 minutes)
     - 1,592 s wall, 2,830 CPU s
   * - 2, with the mutant table corrected
     - 1,855 s (30.9 minutes)
     - 3,299 s (55 minutes)
     - 1,678 s wall, 2,989 CPU s
   * - 6
     - 775 s (12.9 minutes)
     - 4,002 s (67 minutes)
     - 706 s wall, 3,695 CPU s
   * - 8, the machine to itself, the final version
     - 781 s (13.0 minutes)
     - 5,010 s (84 minutes)
     - 691 s wall, 4,609 CPU s
   * - 8, the version before, shared with other jobs at its start
     - 904 s (15.1 minutes)
     - 5,449 s (91 minutes)
     - 813 s wall, 5,042 CPU s
   * - 2, the version before
     - 1,789 s (29.8 minutes)
     - 3,189 s (53 minutes)
     - 1,594 s wall, 2,846 CPU s
   * - 2, this version, beside a full-size layout on six threads
     - 3,181 s (53.0 minutes)
     - 5,756 s (96 minutes)
     - 2,914 s wall, 5,279 CPU s
   * - 8, this version, the machine to itself
     - 1,364 s (22.7 minutes)
     - 8,817 s (147 minutes)
     - 1,230 s wall, 8,167 CPU s

On two cores a Verilator build runs alone with two compiler jobs, so the
three builds come first and took about 12 minutes, and the runs then share
both cores. The CPU time is lower there because fewer jobs compete for the
caches, and it grows with the number of jobs. The runs of the first and third
rows passed every test and check but nine mutant rows whose lines the bounded
hold and the slot reservation had moved. The table now follows those lines.
The run of the second row, of the version with that table, passed every
target (526 passed, 0 failed), with 27 mutants killed, two proved equivalent
and one waived, and so did the run of the last row, after the second
simulator was renamed in the test lists.
The two runs of the version before passed every target (569 passed, 0
failed), with 27 mutants killed, two proved equivalent and one waived. The
two runs of this version passed every target (590 passed, 0 failed) with the
same mutant result. The run on two cores was made before the L1 model's
double-writeback repair and the one on eight cores on this version's final
commit. The run on two cores shared the machine's memory bandwidth with the layout's
routing, which used 16 GB, so its builds took 883, 740 and 255 CPU s and its
CPU time is no measure of the set on a quiet machine. Of it, the writeback
tests added in this version took about 240 CPU s: 107 in Verilator runs and
135 in the other simulator, 92 of them in ``full_ring/dirty_prio_after_writeback``.
The earlier set, with every directory but ``full_ring`` and the full-size ones
in both simulators, took 249 CPU minutes, most of it in the Verilator builds of
``full_ring_small`` (1,809 CPU s) and the MSHR file's bench (1,440) and in the
other simulator's runs of the spec-level sweeps and the ``full_ring`` load
tests.

Checks in every test
--------------------

.. list-table::
   :header-rows: 1

   * - check
     - where
   * - Every load (each data grant and each L1 hit) returns the latest store
       of its line in the reference model's order. A grant is checked when its
       last beat is accepted.
     - reference model
   * - A store is performed only while its agent holds all 16 tokens and no
       other L1 holds a copy.
     - reference model, monitor
   * - A load is served only while its agent holds at least one token, and a
       unique grant only while it holds all 16.
     - reference model, monitor
   * - Per line, tokens at every stop plus tokens on the links equal 16 with
       exactly one P. No stop holds fewer than 0 or more than 16 tokens, a
       memory stop holds 0 or 16, a pass-through stop holds none.
     - monitor
   * - Message formats: a token message carries 1 to 15 tokens and no P, a
       data message 1 to 16 tokens (P counts as one), dirty only with P, and
       all 16 only with P. dest and fdest name a stop of the ring,
       dest is an agent or the line's home memory stop, and the line travels
       on its own ring.
     - monitor
   * - A request passes every stop but its source unchanged in the next cycle
       and is removed at its source. A request is injected only by the agent
       it names as source, for a line some L1 asked for.
     - monitor
   * - A return of all 16 tokens carries P and the line's latest value, and a
       clean one equals the memory copy.
     - memory stop model
   * - L1 channel rules: a response carries the ID of an accepted request, its
       beats are not interleaved, ``last`` marks exactly the final beat, a
       dataless grant answers only an upgrade of a line the L1 still holds,
       read-unique and upgrade are granted unique, read-shared is granted
       unique only with the exclusive grant built in, and an upgrade is
       answered with data only when the L1 holds no copy. No probe appears
       for a line whose response is open.
     - L1 model
   * - An agent's L1 ports bound what its L1 may hold. No token of a line
       leaves while the L1 may hold it unique, and no last token while it may
       hold a copy, unless a probe answer came in between. A request offered
       before a unique grant of its line is answered only after a probe. An
       upgrade carries data exactly when the line counts as not held by the
       L1 (interface chapter, L1 requests and Writebacks). Every data message
       an agent sends carries the latest store, and one with P is dirty
       whenever memory holds other data.
     - coherence checker (``tst_tb_coherence``), one per agent
   * - No L1 holds a copy of a line while its agent holds no token of it, or
       while another stop holds all 16.
     - L1 copy checker of ``tst_tb_tests_wb_clear.svh``
   * - While reset is asserted every ready output and ``apb_pready_o`` is low
       and every ring output is invalid. In the first cycle after release
       ``core_req_ready_o``, ``core_wb_ready_o`` and ``apb_pready_o`` are
       still low and every ring output is still invalid.
     - L1 model, monitor, test
   * - After the test the ring drains, stays empty for four revolutions (no
       return survives) and ``ERR_STATUS`` of every agent reads 0. ``irq_o``
       stays low unless the test expects an error.
     - test
   * - A completed APB read has no unknown bit in its data or
       ``apb_pslverr_o``, and a register compare fails on an unknown bit
       under its mask. Only the second simulator can see such a bit, because
       Verilator has two states.
     - test

The reset check starts at the first clock edge with ``rst_ni`` low and skips
the values sampled at that edge. A flop whose reset net starts low in
simulation sees no falling edge, so it keeps its random start value until the
first clock edge, although in silicon the reset level would already hold it.
From that edge on the check is strict, including a reset asserted between
clock edges later in a test, and it also covers the first cycle after
release.

Note that conservation follows from the way holdings are derived, so it
checks the monitor itself. Faults in the design show up as a stop going below
0 or above 16, a memory stop holding a partial count, a second P, a store
without all 16 tokens, or a hang.

Tests
-----

One agent (``dv/top/one_agent``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - what it does
     - passes when
   * - ``read_miss``
     - A load of a line on each ring, then a second load.
     - One GETS from the agent, one data message from the memory stop with P
       and 16 tokens to the agent, nothing sent by the agent, the predicted
       grant (unique with the exclusive grant), the agent then holds all 16,
       and the second load hits in the L1.
   * - ``write_miss``
     - A store to a line on each ring, more hits, a writeback and a load.
     - One GETM, the memory's answer with P and 16 tokens, a unique grant to
       the read-unique, L1 hits after it, and the load after the writeback is
       answered by the L2 without a second ring request.
   * - ``hit_latency``
     - Each kind of L2 hit with ``core_rsp_ready_i`` held high: read-shared
       of a clean line, read-unique, and read-shared of a line the L1 wrote
       back. The upgrade hit needs a second agent and is ``upgrade_hit``.
     - The first beat is on ``core_rsp`` exactly 8 cycles after the request
       was accepted, and the data is the latest value. The figures are
       printed.
   * - ``wb_order``
     - A dirty line is written back and the same line is read at once, with
       the writeback's second beat held back by 0 to 7 cycles. Then pairs of
       writebacks, each followed by a read of its line.
     - Every read sees the written data.
   * - ``evict_clean``, ``evict_dirty``
     - Nine lines of one set are read (or written), one more than the ways.
     - Exactly one line goes home as one data message with P and 16 tokens,
       with dirty matching the case, the L1 loses its copy, the holdings match
       the model, the memory takes the latest value, and reading the victim
       again brings it back from memory.
   * - ``first_access``
     - Reset is asserted four times with a load or store waiting, and released.
     - The request is accepted in the first cycle ``core_req_ready_o`` is high
       after the tag walk, and is served correctly.
   * - ``reset_traffic``
     - Random traffic with backpressure, reset asserted between clock edges at
       a random point for 1 to 12 cycles, three times, then more traffic.
     - Outputs obey the reset rule, and traffic after each reset passes every
       check.
   * - ``regs``
     - Reads and writes of the register block, and the counters around one
       miss and one hit.
     - ``ID``, ``CONFIG`` and ``STOP_ID`` match the build, ``STATUS`` shows
       the walk done, ``ERR_MASK`` reads back, an unmapped offset reads 0 with
       ``apb_pslverr_o``, the hit and miss counters read 1 and clear to 0.
   * - ``counters_reset``
     - The seven counters of every agent are read after the first reset and
       again 40 cycles later. Random traffic on two hot lines is then reset
       three times, each time a few cycles after one agent has sent another
       a message, and the counters are read after each walk in the same way.
       With several agents, all agents also miss on one fresh line in the
       same cycle (all loads, all stores, then loads and stores, on each
       ring), and reset is asserted at every cycle from 8 before to 2 after
       the first hand-on of the stores on ring 0 and of the loads on the last
       ring. The misses are repeated after the last reset. Also in
       ``four_agents`` and ``four_agents_one_ring``.
     - Every counter reads exactly 0 with no unknown bit after each reset and
       40 cycles later. In the same-cycle misses every request has gone round
       the ring before the memory stop answers, so no agent can answer from
       its tags, and counter 3 of each agent must equal the token and data
       messages the monitor saw it send to other agents (returns and victims
       go home and are not counted). The test fails if a case is not built
       that way or no agent hands the line on. With one agent, counter 3
       reads 0 after eight misses.
   * - ``malformed``
     - The memory stop places a token message with no tokens, a token message
       with P and a data message with 20 tokens on the ring, then a masked
       one.
     - The first agent downstream removes each one, sets the matching
       ``ERR_STATUS`` bit, ``ERR_CAPTURE`` and ``ERR_ADDR``, raises ``irq_o``
       until the bit is cleared, and keeps ``irq_o`` low for the masked kind.
       No later agent records the error.
   * - ``random_1``, ``random_2``
     - 1,500 random loads, stores and evictions over lines that crowd two sets,
       with 25% backpressure on every L1 channel, on fixed seeds.
     - Every check above holds and the system drains.
   * - ``apb_after_reset``
     - Reset is released 2, 5 or 8 time units after a rising edge, and the
       test drives an APB access with its setup phase in cycle 0 to 3 after
       the release (cycle 0 ends at the first rising edge after it): a read
       of ``ID``, and in cycles 0 to 2 a write of ``ERR_MASK`` and a read of
       it after another reset. Also in both small four-agent directories.
     - ``ID`` reads 0x74324C01 and no access sets ``apb_pslverr_o``, the
       written mask reads back, and ``ERR_MASK`` reads 0 after reset.

Four agents (``dv/top/four_agents``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - what it does
     - passes when
   * - ``read_miss``
     - As with one agent, on a ring with two memory stops.
     - As with one agent.
   * - ``upgrade``
     - Agent 0 reads a line (all 16 tokens), agent 1 reads it (one token,
       shared grant), then agent 1 stores.
     - Agent 1 sends one GETM, agent 0 answers with P, its 15 tokens and the
       line, agent 1's upgrade is granted unique, agent 1 ends with all 16 and
       agent 0's L1 has no copy.
   * - ``upgrade_hit``
     - Agent 0 reads a line, agent 1 reads it, then agent 1 fills that set so
       its one token goes back and ends at agent 0, whose L1 still has a
       shared copy. Then agent 0 stores.
     - The upgrade is answered without a ring request by one dataless beat,
       granted unique, exactly 8 cycles after acceptance. The case is checked
       first (agent 0 holds all 16 and its L1 a copy), and the test fails if
       it could not be built.
   * - ``sharing``
     - Agent 0 stores, agents 1 and 2 read, agent 1 stores, agent 0 reads.
     - Each read is answered by the holder with the line and one token, the
       second writer gets P and 14 tokens from the old owner and one token
       from the other reader, the holdings match the model after every step
       and every load sees the latest store.
   * - ``wb_then_snoop``
     - Agent 0 writes a line back while agent 1 reads it, at 12 offsets.
     - Agent 1 sees agent 0's store in every case.
   * - ``reader_between``
     - A writer's GETM is answered by memory while a reader between the memory
       stop and the writer also asks, at 8 offsets.
     - Both complete with the right values and the system drains.
   * - ``opposite_writers``
     - The tokens are spread over all four agents, then two agents on opposite
       sides of the ring store in the same cycle (or one cycle apart).
     - Both stores complete, and later loads see them in one order.
   * - ``victim_crossing``
     - An eviction of a line holding P is forced while another agent reads or
       writes that line, at 16 offsets.
     - Both complete with the right values and the tokens go where the
       protocol sends them.
   * - ``read_during_collect``
     - Agent 1 stores to a line whose tokens are spread, and reads from two
       agents arrive while it collects them, at 12 offsets.
     - Every operation completes with the right value.
   * - ``tokens_before_data``
     - A writer whose token messages arrive before the data message from the
       P holder.
     - The store completes and the holdings match the model.
   * - ``mshr_full``
     - Agent 0 keeps 24 misses open while the other agents read and write
       lines it holds every cycle.
     - Every operation completes with the right value.
   * - ``hit_vs_snoop``
     - Agent 0 hits in its L2 on a line while agent 1's GETM for it passes, at
       24 offsets.
     - Every load and store sees the right value and no L1 keeps a copy that
       a store has overtaken.
   * - ``probe_then_plain``
     - Agent 0 holds two lines on one ring, one with an L1 copy (its answer
       needs a probe) and one without. Agent 1 reads both, the second 0 to 3
       cycles after the first.
     - Agent 0's answer for the line without a copy leaves within 6 cycles of
       the request, whatever the probe does.
   * - ``reset_traffic``, ``malformed``
     - As with one agent.
     - As with one agent.
   * - ``hit_under_snoop``
     - Agent 0 holds eight lines with no L1 copy and loads them again and
       again while the other agents store to a pool of 64 lines, so a GETM
       passes agent 0 nearly every cycle. In the second phase agent 0 also
       reads the pool, so the GETMs take its tokens.
     - Every load returns the latest store. In the first phase every hit
       returns its first beat exactly 8 cycles after acceptance. The second
       phase only reports its figures, because review finding B6 leaves hits
       starved by snoop updates as a limit.
   * - ``random_1`` to ``random_3``, ``random_28``
     - 3,000 random loads, stores and evictions from all agents over lines
       that crowd three sets of the 16-set caches, with 25% backpressure.
       Seed 28 is kept because it once lost a token at an eviction.
     - Every check holds, including the drained-ring check, which catches a
       return that never settles.
   * - ``random_bp_1`` to ``random_bp_8``
     - 6,000 random operations per seed with random backpressure on all five
       L1 channels, random probe-answer delays and bursts of 2 to 6 commands
       for one line, so requests merge into MSHRs. Also in
       ``four_agents_one_ring`` and ``four_agents_no_exclusive``.
     - Every check holds, and some line had ``MERGES`` requests outstanding
       at once.
   * - ``random_delay_1`` to ``random_delay_4``
     - As ``random_bp`` without the same-line bursts. Also in the two other
       four-agent builds.
     - Every check holds.
   * - ``merge_into_store``
     - Agent 0 issues a read-unique and then a read-shared for one line, so
       the read merges into the store's MSHR while it collects the tokens,
       from three sharers at offsets 0, 1 and 4 and from memory at offsets 0,
       10 and 40. Also in the two other four-agent builds.
     - One GETM and no GETS, the read accepted before the store's first beat
       and answered after it, and the read sees agent 0's own store.
   * - ``merge_limit``
     - Agent 0 issues ``MERGES`` requests of mixed kinds for one line, then a
       request for another line, then one more for the first line, over four
       rounds. Also in the two other four-agent builds.
     - The first ``MERGES`` requests and the other line's request are
       accepted before the miss answers, the extra request only after it, and
       every answer comes in acceptance order with the right data.
   * - ``proto_delayed_hand_on``
     - Memory stop 5 fills every data slot into stop 0, reserved ones
       included. Stop 0 reads with stop 3's read recorded, then stops 1 and 4
       read, and the slots are released once both reads have passed stop 0.
     - Stop 0 sends one message, after both reads passed it, with 14 tokens,
       no P, dest and fdest 4, and the holdings end as P and one token at
       stop 0, one at stops 1 and 3 and 12 at stop 4.
   * - ``open_overflow``
     - Stop 0 holds 24 lines whole with its slots held. Stops 1 and 3 store
       to 12 of them each and stop 4 reads all 24.
     - More than 16 answers were queued at stop 0, every read that passed one
       extended it, and every operation completes with the latest store.
   * - ``victim_collect_race``
     - Stop 0 holds P and 15 tokens of a line. An eighth load of the set makes
       it a COLLECT victim while stop 4 reads or writes it, at offsets -8 to
       24, in three sweeps (home 5, home 5 with an L1 copy, home 2).
     - Each round's holdings match the outcome of the order seen on the ring,
       and at least one read meets the unsent victim entry.
   * - ``l1_bit_reuse``
     - 64 rounds. Agent 0 fills a set, refills it after 0 to 31 cycles (with
       or without writebacks), then another agent stores to all 16 lines.
     - Each line the L1 holds gets exactly one probe and no other line does,
       and every load sees the latest store.
   * - ``hit_under_token_snoops``
     - Agent 0 holds one token of 96 lines that other agents store to, one
       store every 4 cycles, while its L1 hits on 8 other lines.
     - Every hit returns its first beat exactly 8 cycles after acceptance,
       192 token answers are seen and at least 16 hits overlap one.
   * - ``no_exclusive_upgrade``
     - Stop 0's L1 holds a shared copy while its L2 holds all 16 tokens, clean
       or dirty (from a load without the exclusive grant, from stop 1's read
       and a set fill with it). Stop 0 stores, stop 3 reads in the dirty
       round, then stop 4 stores. In all four small builds.
     - The upgrade is one dataless beat granted unique 8 cycles after
       acceptance, with no ring request for the line. The read gets a
       ``PROBE_DOWNGRADE`` answered dirty, the writer's ``PROBE_INVALIDATE``
       finds the copy, and both see stop 0's store.
   * - ``exclusive_grant``
     - A read-shared answered with all 16 tokens in the L2, from memory, from
       stop 1's victim entry (met while memory stop 5 fills the data slots of
       stops 0 and 1, at 4 offsets) and merged behind another read-shared.
       Then a store and a read from stop 4. In every build.
     - Granted unique with ``EXCLUSIVE_GRANT`` and shared without. The store
       is an L1 hit with no ``core_req``, or the local upgrade. The merged
       read is answered after a ``PROBE_INVALIDATE``, and stop 4 sees the
       store.
   * - ``upgrade_vs_probe``
     - Stop 1 holds P and 15 tokens, stop 0 one token and a shared copy. Stop
       0 upgrades while stop 3 or stop 1 stores, at offsets -4 to +12, with
       fixed L1 timing and again with random probe, store and response
       delays.
     - The answer carries data exactly when a probe collected stop 0's copy
       first, both stores are performed, every agent reads the later one and
       both outcomes occur.
   * - ``rsp_backpressure_snoop``
     - Stop 0's L1 holds ``core_rsp_ready`` low for 300 or 600 cycles with a
       store hit and a read miss pending. Stop 4 stores to both lines while
       stops 1 and 3 use 8 other lines of stop 0, half with L1 copies.
     - No probe of a line with an open response, the other lines finish while
       ready is low, and everything completes (design review F29).
   * - ``victims_full``
     - Stop 0 owns every way of the 8 ring-0 sets, memory stop 5 fills every
       data slot of stops 0 and 1, stop 0 misses twice per set and other
       agents use the old lines. Also in the one-ring builds.
     - At least ``VICTIMS`` victims wait at once (counted from the ring as
       first misses sent less old lines gone), a request meets a waiting
       victim, and every value is the latest.
   * - ``queued_probe_victim``
     - Fourteen downgrades ahead of one line's keep its probe in stop 0's
       outbound queue while a store misses in its set and picks its way.
     - The GETM leaves only after the L1 answers that probe, and later reads
       and writes of both lines match the reference model.
   * - ``evict_offer_wait``
     - A COLLECT victim's offer waits because all 16 MSHRs are taken while
       another agent's read or write makes its line busy and claims the entry.
     - Both eviction-offer cover points of the COLLECT path are hit and every
       value is the latest.
   * - ``evict_return_wait``
     - A return offer waits behind a stream of snoop answers, sweeping the
       eviction delay and the access offset over 48 rounds.
     - Both eviction-offer cover points of the return path are hit and every
       value is the latest.
   * - ``victim_token_probe``
     - Stop 0 holds one token and a shared copy of a line. With every probe
       channel stopped behind fourteen downgrades, stop 1 writes the line and
       stop 0 writes it 0 to 84 cycles later. Then stop 3 reads it and stop
       0 evicts it on the COLLECT route. Also in the three full-size option
       builds.
     - Where stop 0 answered with its token first, its GETM and COLLECT leave
       only after the L1 answers the invalidation, the line ends at memory,
       and at least one round is of that kind. Stop 4 then loads the latest
       store.
   * - ``victim_moved_read``
     - Stop 0 holds a written line with P and all tokens. Stop 1 reads it and
       stop 0 evicts it 0 to 44 cycles later. In 12 rounds memory stop 5
       holds stop 0's data slots full and two reads of other lines take the
       line buffers, and in 16 rounds the L1 keeps the line written, so the
       copy waits for a dirty downgrade. Also in the three full-size option
       builds.
     - The holdings match the order seen on the ring, the line reaches
       memory with the store, stop 4's load sees it, and at least one round
       moves the copy's array read to the victim buffer.
   * - ``hold_behind_data``
     - Agent 0 owns six lines of one line group with every token, the other
       agents read them all at full data load, and agent 0 misses on a
       seventh line of the group while its answers are queued. Also in the
       other four-agent builds, ``full_ring_small`` and ``full_ring`` and the
       full-size option directories.
     - Every read is answered, the request leaves after at least one answer
       of the group that left after it was accepted, and within 2N cycles of
       the last one. The wait is reported.
   * - ``hold_bound``, ``hold_bound_two``
     - Agent 0 owns six lines of one set with every token. At full data load
       the other agents load them in turn, each with lines of its own from
       memory in the same set between them, more lines than the set has ways,
       so every load misses again and agent 0 answers with data for as long
       as the readers run. After 400 cycles of answers agent 0 misses on
       another line of the set, in ``hold_bound_two`` on a second one 16
       cycles later, and the readers go on for at least 1,200 cycles more.
       Both also run in the other four-agent builds, and ``hold_bound`` in
       ``full_ring_small`` and ``full_ring``, with two lines per reader
       there.
     - Each GETS leaves at most 2N cycles after the last answer of its group
       queued by its epoch flip, and within 2Q x (2N - 1) + 2N - 1 cycles of
       beginning to wait (protocol chapter, section Local order). The first
       read flips when it begins to wait, the second in the cycle after the
       last answer of the first one's old epoch left, if that is later.
       Answers of the group still leave after each read, at least one was
       queued ahead of it, and the answers span at least 1,500 cycles. Only
       acceptance is seen at the ports, so a read counts as waiting one hit
       latency after it, and every answer to a request that reached stop 0
       by a flip counts as queued by it. Both bounds and the wait are
       reported.
   * - ``hold_own_line``
     - Agent 0 owns a line and five more of its group, and agent 1 takes one
       token of the line. At full data load agents 1 to 3 read the five
       lines, agent 0 stores to the line 20 cycles later, and agents 2 and 3
       read it 16 cycles before to 96 cycles after the store, in eight
       rounds. In odd rounds agent 0's L1 loads the line first, so the store
       is an upgrade. Also in the other four-agent builds.
     - No GETM of agent 0 leaves stop 0 in or before the cycle a data
       answer for its line leaves, where that answer's request reached
       stop 0 before the GETM left. At least one such answer is decided
       after the GETM became ready, and both an upgrade and a read-unique
       store occur.
   * - ``err_token_count``, ``err_data_no_tokens``
     - Token messages with count 0, 17 to 31, and 16 with P, data messages
       with count 0 (P clear or set, clean or dirty) and 17 to 31, each sent
       to the second agent downstream. Also in ``one_agent``.
     - The first agent removes the message and records
       ``ERR_PRIO_ON_TOKEN_RING`` for a well-counted P on the token subring
       and ``ERR_TOKEN_COUNT`` otherwise, with the line captured.
   * - ``err_capture``
     - Two error kinds without a clear, then a kind masked before it happens.
     - The capture keeps the first error until ``ERR_STATUS`` is all clear,
       and a masked error is recorded with ``irq_o`` low.
   * - ``err_prio_return``
     - A data message with P whose fdest is an agent with no miss for the
       line, in four forms, and a 16-token return with P to home.
     - ``ERR_PRIO_RETURN`` at the fdest only, the holder still hands exactly
       16, and the return raises nothing.
   * - ``err_overflow_miss``, ``err_overflow_early``, ``err_overflow_return``
     - Extra tokens sent behind memory's answer to a store and to a load,
       before it, or as a return to a whole-line holder.
     - ``ERR_MERGE_OVERFLOW`` at the miss or holder, which keeps 16 and later
       hands exactly 16.
   * - ``err_unexpected_p``, ``err_unexpected_dirty``
     - A planted P behind the real one, and a dirty data message without P
       taken by a read miss.
     - ``ERR_UNEXPECTED_MESSAGE`` at the reader, and the dirty bit is
       dropped.
   * - ``err_l1_answer``, ``err_l1_writeback``
     - Probe answers with no probe waiting, clean with two beats, dirty with
       one, a second dirty beat without ``last``; writebacks of one beat with
       ``last``, a second beat without ``last`` or of another line.
     - ``ERR_L1_PROTOCOL`` with the address the interface page gives, and
       the line is usable after its next store.
   * - ``spec_collect_token_snoop_0`` to ``_3``
     - Stop 0 holds P and 15 tokens with a shared L1 copy, stop 3 one token.
       A set fill evicts the line on the COLLECT route, and at 21 offsets
       stop 4 reads or writes it or stop 3 evicts its own copy, while both
       L1s answer probes at once, 6 or 20 cycles late, or after a random
       delay (one test each), so the back-invalidation and stop 3's token
       answers wait.
     - Stop 0 keeps nothing, a request that meets the outstanding COLLECT
       ends with all 16 tokens and P, a write leaves stop 4 the writer, two
       evictions leave the line at home, and both a request meeting a
       COLLECT and stop 3's token answer to it occur.
   * - ``spec_victim_dirty_read_0`` to ``_3``
     - Stop 0 holds a written line with all 16 tokens, stores again (its L1
       keeping the line, or writing it back at once) and evicts it 0 or 8
       cycles later, while stop 4 or 1 reads or writes it 6 cycles before to
       14 cycles after the eviction. The line is then sent home and a third
       agent loads it.
     - No agent sends a data message with P clean while a store has not
       reached memory, memory answers the last load with all 16 tokens, and
       the load sees the latest store.
   * - ``spec_err_three_kinds``
     - The memory stops place a count out of range, P on the token subring
       and P at its fdest so that they reach one stop within two cycles, on
       both subrings in all eight arrangements, with two counts in one
       cycle, and in two-ring builds with P at its fdest arriving over the
       other ring as well. ``ERR_MASK`` varies between cases.
     - ``ERR_STATUS`` reads every kind at that stop and nothing elsewhere,
       ``ERR_CAPTURE`` and the address registers hold the error the rule for
       errors found in one cycle picks (interface chapter, section
       Registers), and ``irq_o`` follows the mask.
   * - ``spec_hold_behind_stream``
     - Stop 0 holds six lines of one line group, the memory stops fill every
       data slot they can, stops 1, 3 and 4 read all six lines, and stop 0
       reads a seventh line of the group 0 to 40 cycles later.
     - Stop 0's GETS leaves at most 2N cycles after the last data answer of
       its group that left before it (protocol chapter, Local order), and at
       least one round holds it behind an answer. The wait is printed.
   * - ``victim_turn_round``
     - Stop 1 holds a line whole, and memory stop 5 fills every data slot
       into stops 0 and 1 while a ninth load of the set evicts it, so its
       return with P waits. Stop 4 reads and stop 3 writes the line 0 to 4
       cycles later, and the slots are released once both requests have
       passed stop 1. Home at stop 2 and at stop 5. Also in
       ``four_agents_one_ring_no_exclusive``.
     - The victim leaves with P and 16 tokens, dest and fdest 4, both
       requests complete within 1,500 cycles, and stop 3 ends the writer
       with all 16 tokens.
   * - ``return_meets_victim``
     - Stop 3 holds P and 15 tokens, stop 1 the last token, each with the line
       oldest in a full set. Ninth loads evict the line at both stops, so
       stop 1's return reaches stop 3 as it hands the line to a victim entry.
       Stop 3 loads 11 to 5 cycles after stop 1, or 14 cycles after it with
       the request subring full until 2 to 10 cycles after stop 3's load, so
       the return's lookup waits. Odd rounds give stop 3 an L1 copy, and
       stop 4 reads the line 6 cycles after the later load. Also in
       ``four_agents_one_ring_no_exclusive``.
     - Every request completes within 1,500 cycles, stop 3 keeps no token,
       and a later write from stop 4 gathers all 16.
   * - ``return_under_load``
     - Stop 1 holds P and 15 tokens with no L1 copy, stop 0 one token. Both
       memory stops keep the request subring full, and stop 3 writes the line
       while memory stop 5 holds stop 1's data answer back for 28 to 60
       cycles, so stop 0's token reaches stop 3 first and goes on as a
       return. Also in ``four_agents_one_ring_no_exclusive``.
     - The write completes within 400 cycles while the load goes on, at all
       9 offsets. The empty request slots each agent saw are printed.
   * - ``returns_counter``
     - Stop 3 holds P and 15 tokens, and stop 1 evicts its one token, which
       stop 3 takes into its return buffer and absorbs, three times. Also in
       ``four_agents_one_ring_no_exclusive``.
     - Counter 6 of stop 3 advances by exactly the returns the ring monitor
       saw it take (1 each time), and stop 3 ends with all 16 tokens.
   * - ``apb_after_reset``
     - As in ``one_agent``.
     - As in ``one_agent``.
   * - ``counters_reset``
     - As in ``one_agent``, with the same-cycle misses and the resets around
       their hand-ons.
     - As in ``one_agent``.
   * - ``dirty_prio_after_downgrade``
     - Stop 1 stores a line from memory and its L1 keeps it written. A read
       from stop 0 and a write from stop 4 pass stop 1 with the GETM -12 to
       +24 cycles from the GETS, and stop 1's L1 answers each probe 6 cycles
       late. Also in ``four_agents_one_ring_no_exclusive``.
     - No agent sends a data message with P clean while a store has not yet
       reached memory (protocol chapter, Line state), and stop 1 answered
       both requests in at least one round.
   * - ``wb_after_probe_answer``
     - Stop 1's L1 sends two read-unique requests for a line. After the first
       store the invalidation for the second arrives, and the L1 moves the
       line into its writeback buffer and answers from there, with the beats
       0 to 20 cycles later. The L1 takes the second grant only after the
       writeback's first beat (interface chapter, Writebacks), stores it too,
       and stop 0 reads the line at once or 24 cycles later. Also in
       ``four_agents_one_ring_no_exclusive``.
     - In every round the dirty answer comes between the two grants and the
       first writeback beat between the answer and the second grant, and in
       at least 8 of the 22 rounds the second grant waited for that beat.
       Stop 0's read draws a probe of stop 1's L1 that finds the copy, every
       load sees the second store, the line goes home with it and a load from
       memory sees it.
   * - ``upgrade_after_wb_probe``
     - Stop 1's L1 holds a shared copy of a line that stop 3 wrote, and
       offers two upgrades 11 to 19 cycles apart, the second before the first
       is granted. Stop 0 reads 10 to 18 cycles after the first, so the
       hand-on to it needs a downgrade, which the L1 takes 10 cycles late
       after moving the line into its writeback buffer. Also in
       ``four_agents_one_ring_no_exclusive``.
     - In each of the 15 rounds both stores go out as upgrades and a probe
       collects the copy before the second answer, which carries two data
       beats. Every load sees the last store, also after the line went home.
   * - ``hand_on_passed_by_getm``
     - Stop 3 reads a line from memory stop 2 with stop 1's read recorded, so
       it owes stop 1 a hand-on of 14 tokens, which waits behind data slots
       that the memory stop fills or behind a downgrade answered 20 cycles
       late. Stop 4 stores 0 or 8 cycles after stop 3's grant, and stop 0
       reads once the GETM has passed stop 3, with the hand-on let go 0 to 4
       cycles after stop 0's request came back. Also in
       ``four_agents_one_ring_no_exclusive``.
     - A data message without P that stop 3 sends towards an fdest beyond
       stop 4 three or more cycles after the GETM passed it carries
       store-pending (protocol chapter, Messages), at least one round sends
       one, and every operation completes within 3,000 cycles.
   * - ``hit_after_writeback``
     - Stop 0's L1 writes a line back and reads it again, the read offered 1
       to 8 cycles after the last writeback beat was accepted, and then the
       same with a read of another line. Also in
       ``four_agents_one_ring_no_exclusive``.
     - Every read is a hit with its first beat exactly 8 cycles after
       acceptance (interface chapter, L1 requests), and the read was offered
       at the intended offset.
   * - ``dirty_prio_after_writeback``
     - Stop 1 stores a line from memory and five more lines, all kept written
       in its L1. Stop 3 writes the five lines while stop 1's L1 holds
       ``probe_ready`` low for 40 cycles after each probe, so the probe
       service fills, and stop 4 then writes the first line. Stop 1's L1
       writes that line back 0 to 40 cycles after stop 4's store is issued,
       one round per delay. In ``four_agents_one_ring_no_exclusive`` and in
       ``full_ring`` (holder 1, writers 13 and 14, home 7, every sixth
       delay). ``+wb_delay`` runs one round.
     - No agent sends a data message with P clean while a store has not yet
       reached memory (protocol chapter, Line state), the line then goes home
       and a load from memory sees the latest store. Every round builds the
       case, and at least one lands the writeback between the GETM's pass and
       its probe.
   * - ``wb_clear_recorded_read``
     - Stop 1 holds a line shared and offers two upgrades, and stop 4 holds
       it written. Stop 1's L1 stores after the first grant, moves the line
       into its writeback buffer and answers the invalidation for the second
       from there 10 cycles late. Stop 0's read passes 2 to 18 cycles after
       the move and the writeback starts 11 to 23 cycles after it, with and
       without stop 0's 14 tokens coming back, and stop 4 then stores. In
       ``four_agents_one_ring_no_exclusive``.
     - A ``PROBE_INVALIDATE`` answer comes before stop 1's last token
       leaves, and stop 1's next load is not served from its old copy
       (interface chapter, Writebacks and Probes).
   * - ``wb_clear_shared_upgrade``
     - As ``wb_clear_recorded_read``, with stop 1 storing again at the end.
     - Stop 1's upgrade is answered without data while its L1 holds the
       shared copy.
   * - ``wb_clear_late_read``
     - Stop 0 holds a line shared and offers two upgrades, and stop 3 holds
       it written. The L1 stores after the first grant and answers the
       invalidation for the second from its writeback buffer. The dropped
       writeback starts 10 to 20 cycles after the move, its second beat
       alongside the first beat of the second grant, and the L1 stores again.
       Stop 3 reads 6 to 36 cycles after the move. In
       ``four_agents_one_ring_no_exclusive``.
     - Stop 0's L1 is probed before stop 0's first message to stop 3 leaves
       while it holds a copy, and stop 3 reads the newer store.
   * - ``random_wb``
     - Random traffic in which most lines are written and many evicted soon
       after. Each L1 moves a written line into its writeback buffer when a
       probe of it shows up (``+move_percent``, 60 unless given), holds
       ``probe_ready`` low for a while after a probe (``+probe_hold_percent``,
       40), delays first writeback beats and keeps 2 to 5 upgrades of one
       line outstanding. Seeds 1, 2, 3, 11 and 102 in
       ``four_agents_one_ring_no_exclusive``, 7 in ``four_agents`` and 1 in
       ``four_agents_no_exclusive``, more in ``make regress`` (among them
       204, 207 and 209 of ``four_agents_one_ring``).
     - The checks of every test.

Every error test checks ``ERR_STATUS`` at the recording stop and at no other,
``ERR_CAPTURE``, ``ERR_ADDR_LO`` and ``ERR_ADDR_HI``, ``irq_o`` under
``ERR_MASK`` and after the clear, and then runs a store, a writeback and loads
on another line through the reference model. Planted tokens count as a
surplus on their line until a stop drops them, so conservation stays checked.
The four small builds run the error, grant and evict tests, and the full-size
option directories run the directed tests that their options change.

The random test also takes ``+pool_sets``, ``+pool_ways``, ``+load_percent``,
``+store_percent``, ``+hot_percent``, ``+hot_lines`` and ``+backpressure``.
The listed seeds leave them out and run unchanged. They were used for a soak
of 407 random runs on new seeds over every build, 144 of them from a random
start state, which all passed in the second simulator on the RTL before the
timing changes of this version.

``random_wb`` was also run on this version with seeds 201 to 212 in
``four_agents_one_ring``, ``four_agents_no_exclusive`` and
``four_agents_one_ring_no_exclusive`` in the second simulator, and all 36
runs passed. A first run of those seeds failed 5 times, each on a unique
grant whose data missed the line's latest store. The trace of seed 204 showed
a fault of the L1 model, which kept one writeback buffer entry per line: a
line granted again between its writeback's two beats, stored and written back
once more lost its second writeback. With each writeback kept apart, all 5
pass, and seeds 204, 207 and 209 of ``four_agents_one_ring`` stay in its
``regress.list``.

Full ring (``dv/top/full_ring``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - what it does
     - passes when
   * - ``read_miss``, ``sharing``
     - As on the four-agent ring.
     - As on the four-agent ring.
   * - ``all_writers``
     - All 14 agents store to one line in the same cycle, the L1 models in
       fixed-timing mode and the line at memory.
     - The last store is performed within 400 cycles of the first request,
       and every agent sends exactly one GETM.
   * - ``snoop_latency``
     - Agent 0 holds lines its L1 has written back, and the other agents read
       them, first on an idle ring, then with every fourth data slot free,
       then with every data slot loaded, then with 75% of the data slots
       loaded at random.
     - Agent 0 answers within 6 cycles on the idle and on the 75% loaded
       ring, and within 32 cycles at full load and under random load, whose
       distribution is reported.
   * - ``snoop_probe_latency``
     - 26 reads, each needing a downgrade probe of the holder's L1, on an idle
       ring, with one data slot in four free, and under random 75% load.
     - No answer leaves before the probe answer, and except under random load
       none leaves later than 6 cycles after it.

   * - ``slot_use``
     - At full data load, first agent 0 answers reads one at a time, then
       every agent stores to a pool of 32 lines for 1000 cycles.
     - The reads are answered within 32 cycles. For each phase, ring and
       subring the ring monitor reports the reserved home slots that came
       back to their agent stop, how many of them left it empty, and the
       messages delivered per cycle. No reservation seen is a failure.

``full_ring_small`` runs the same tests with 16-set caches. In CI the load
tests (``snoop_latency``, ``snoop_probe_latency``, ``hold_behind_data``,
``hold_bound`` and ``slot_use``) run in ``full_ring_small`` only, because each
takes one to several minutes at full size. ``full_ring`` runs them in ``make regress``.

``make regress`` also runs ``dirty_prio_after_downgrade``,
``wb_after_probe_answer``, ``upgrade_after_wb_probe``,
``hand_on_passed_by_getm`` and ``hit_after_writeback`` of the four-agent ring
in ``full_ring``, where the reader and writer of the first test are stops 14
and 13 and the line's home is stop 7, the second test reads from stop 14, and
the hand-on goes from stop 8 to stop 6 past the writer at stop 9. Each takes
1 to 8 CPU minutes there.

Unit testbenches
----------------

The hardest units have testbenches of their own under ``dv/unit/``, each with
its own model of the unit's channels. These tests cover cases that are hard to
reach from the ports.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``snoop_engine/return_wait``
     - A read of another agent is in the stop's input register in every cycle
       the ring does not keep free, and returns arrive at the usual rate. The
       bench plays the request subring and leaves the stop's home slot empty
       a revolution after the engine reserved it. Every return must be looked
       up within (R + 2) x N = 24 cycles of its arrival (protocol chapter,
       Returns), and at least 10 requests per ring must be held back for the
       reservation. With the reservation tied off, the first return misses
       the bound.
   * - ``snoop_engine/open_burst``
     - With the ring closed, up to the open-message bound less four queued
       messages with P, more than 16 open at once and at least 100 merges.
       The queued-line report is checked every cycle.
   * - ``snoop_engine/queued``
     - With the ring closed, a reads-only hand-on or a victim with all 16
       tokens is queued, and then a write and reads, or a read and a write,
       pass for its line. Each hand-on leaves with store-pending, and each
       victim leaves turned round to the read, with fdest and store-pending
       from the write.
   * - ``mshr_file/getm``
     - Besides the writer cases, a writer takes a P message whose dest names
       the home stop and whose fdest names a stop further on, and sends
       everything there with store-pending.
   * - ``snoop_engine/dirty_race``
     - A GETS downgrades a stored line, which the L1 answers dirty, and a GETM
       1 to 24 cycles later draws P. Every P message leaves dirty, at least 20
       per ring were queued at the answer and at least 10 were decided before
       the tag copy showed it.
   * - ``snoop_engine/victim_return``
     - A line with P and 15 tokens goes to a victim entry while a one-token
       return of it arrives and the tag copy still shows the 15. The return is
       re-injected, never absorbed, at least 100 times per ring.
   * - ``snoop_engine/wb_race``
     - A line that the L1 holds written and whose 16 tokens are here draws P
       for a GETM while another line's probe heads the probe queue and the L1
       takes no probe. The L1's writeback of the line lands 4 cycles before
       to 12 after the GETM, its tag write held 0 to 3 cycles at the tag
       port. Every P message of the line queued at the tag write, or decided
       from a tag read after it, leaves dirty.
   * - ``evict/collect_window``
     - A request passes 0 to 8 cycles after a victim is handed to its
       COLLECT. Every victim has exactly one outcome (answered or injected),
       and both outcomes occur.
   * - ``evict/full_mixed``, ``evict/offer_withdrawn``
     - Eight victims of all three kinds held while the receivers refuse them,
       a ninth refused, claims while offers wait, and every offer held until
       taken or dropped after its claim.
   * - ``core_port/wb_after_collect``
     - A writeback that arrives after a COLLECT's back-invalidation is
       dropped, and the line now in the way is unchanged.
   * - ``core_port/probe_after_refill``
     - A probe waits while its way is evicted and filled with another line.
       The new line's L1 bits and tag are unchanged.
   * - ``tag_array/token_storm``
     - A token write waits at least 30 cycles under snoop writes to its bank
       while younger writes of other lines pass it, and core lookups are
       never refused after the clear walk.
   * - ``ring_stop`` random tests
     - Half the data offers take their line a cycle after the slot, and a
       home slot is reserved while a snooped request is in stage 0 or 1,
       both against the bench's reference model.
   * - ``ring_stop`` random and full-load tests
     - Agent stops reserve their request home slot at random and keep it
       reserved until a cycle with no request to snoop, as a waiting return
       does. At full request load such a cycle must come within 2N - 1
       cycles.
   * - ``core_port/probe_after_hand_over``
     - A snoop's probe reaches the port after its way was handed to the evict
       unit and refilled. The new line's L1 bits are unchanged.
   * - ``core_port/probe_behind_queue``
     - A snoop's probe waits behind five others while a miss in its set picks
       the line's way. The allocation waits until the probe is done.
   * - ``core_port/probe_past_held``
     - With a response of line A held, probes of other lines from every
       prober reach the L1 and are done, so snoop engine 0 sees its later
       probe done first (design review F29).
   * - ``core_port/probe_out_of_order``
     - With responses of lines A and B held, the MSHR side probes A and then
       C, and the evict unit B and then D. Both see their second probe done
       first, and A and B follow once the L1 takes the responses.
   * - ``evict``, ``mshr_file`` and ``snoop_engine`` tests
     - The benches' probe service answers probes of different lines in a
       random order and returns each probe's tag. The unit must release the
       named entry or slot, and probes of one line are answered in order.
   * - ``core_port/l1_errors``
     - Every broken L1 beat raises ``ERR_L1_PROTOCOL`` with its address. The
       bench also checks that a snoop's probe is done in the cycle after the
       L1's last beat and that its dirty data is in the array or forwarded.
   * - ``core_port/hit_after_wb``
     - A read of a line 1 to 7 cycles after the last beat of its writeback
       hits with its first beat exactly 8 cycles after acceptance and returns
       the written data, and the writeback completes once.
   * - ``core_port/wb_crossed_snoop``
     - The L1 answers a snoop's downgrade from its writeback buffer. The
       writeback that follows is dropped, writes no beat, and leaves the line
       with L1-present and L1-unique clear.
   * - ``core_port/wb_crossed_mshr``
     - The second of two read-uniques goes to an MSHR, whose invalidate the
       L1 answers from its writeback buffer. The writeback that follows is
       dropped, the MSHR is told once that the L1 holds no copy, and the L1
       bits of the MSHR's later grant stay set.
   * - ``core_port/wb_clear_before_answer``
     - As ``wb_crossed_mshr``, with the dropped writeback's last step held by
       a snoop of its line while the MSHR answers the L1. The MSHR must be
       told that the L1 holds no copy before that answer, not after it.
   * - ``core_port/wb_clear_answer_on_way``
     - As ``wb_crossed_mshr``, with the MSHR's answer held on ``core_rsp``
       when the dropped writeback's first beat is taken, and released 0 to 6
       cycles later. The answer is the L1's next response, so neither the
       MSHR nor the tags may lose the L1 bits it grants.
   * - ``core_port/wb_clear_upgrade``
     - A second upgrade waits while the L1 stores after the first and answers
       a snoop's downgrade from its writeback buffer. The dropped writeback's
       clear waits behind an older writeback, and the second upgrade,
       answered after the first beat, must carry the stored line.
   * - ``core_port/unique_after_wb``
     - A snoop holds an older writeback at the head of the buffer, the L1
       writes a second line back and offers two read-uniques of it. The
       first hits and takes over the writeback's last step, the second misses
       behind the unique grant. Its allocation counts the L1's unique copy,
       and exactly one ``PROBE_INVALIDATE`` of the line comes before its
       answer.
   * - ``snoop_engine/overflow``, ``mshr_file/errors``, ``ring_stop`` directed
     - Each error kind of the unit, including two in one cycle, is raised
       with the table's outcome. Two in one cycle leave in one event with
       both kinds, and on a tie the token subring's address.
   * - ``mshr_file/error_masks``, ``small_error_masks``
     - Takes on both rings in one cycle raise an overflow beside a second P,
       two overflows on two rings and two on one ring. One event carries
       every kind, with the address of the lowest kind and then of the first
       take (ring 0 before ring 1, token before data).
   * - ``regs/error_masks``
     - Masks of several kinds from several units in one cycle, and new
       errors in the cycle of a clear. Every kind is set and the capture
       follows the interface page's rule.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs in ``formal/``, one ``.sby`` file
each, and writes one ``formal:NAME pass|fail`` line per proof to
``build/checks/formal.txt``. Each proof places the real RTL module at a small
build in a harness of its own. The harness drives every input freely, except
for the assumptions listed below, which state what the neighbouring units
guarantee, and checks the property at the module's ports wherever it can. A
proof passes only when its prove task passes and its cover task reaches every
cover statement, which shows that the case the property is about really
occurs under the assumptions. An undecided proof, an unreached cover or a
solver that runs out of its 300 CPU seconds is a failure.

.. list-table::
   :header-rows: 1

   * - proof
     - module and size
     - property
     - engine and kind
     - result and CPU time
   * - ``ring_stop_flow``
     - ``tst_ring_stop``, 4 stops, one ring, 2 MSHRs
     - In a cycle without an error report, every token or data message that
       arrives leaves in the next cycle, is taken or goes to the return
       buffer, exactly once, and the tokens that leave (on the ring, in takes
       and to the return buffer) equal those that arrived plus those injected.
       No cycle doubles a message or a token, errors included.
     - smtbmc (yices), k-induction, complete at depth 4
     - pass, 5 s and 2 s
   * - ``ring_slot_bound``
     - four ``tst_ring_slot`` on a closed subring, N = 4
     - An aligned stop places a held message within 2N-1 = 7 cycles, whatever
       the other stops offer or reserve, and a snoop answer within 7 cycles
       of its request's arrival when the stop reserves its home slot in the
       arrival cycle and the next. A stop that keeps its home slot reserved
       sees an arrival that does not pass it within 7 cycles. The covers
       reach all three waits of exactly 7.
     - abc pdr, complete
     - pass, 2 s and 2 s
   * - ``outq_order``
     - ``tst_snoop_outq``, 4 entries
     - One push source a cycle, each taken whole into its descriptor. Every
       push reaches the issue window exactly once and in push order, and
       never when the window is full.
     - smtbmc (yices), k-induction, complete at depth 6
     - pass, 10 s and 2 s
   * - ``mshr_single_writer``
     - ``tst_mshr_entry``, 2 merges
     - The L1 is granted unique only while the entry holds all 16 tokens and P,
       counted from its ports. No token is handed on while the L1 may hold the
       line unique, and a tag write that leaves the L1 unique keeps 16 tokens.
     - abc pdr, complete
     - pass, 8 s and 3 s
   * - ``evict_entries``
     - ``tst_evict``, 2 entries, one ring
     - Each victim takes exactly one entry. Its tokens leave once (home, by
       its COLLECT's injection or to a claiming snoop), and the entry frees
       only after that and after every message that reads its buffered line
       has released it.
     - abc pdr, complete
     - pass, 22 s and 6 s

The times are sby's CPU time for the prove task and then the cover task,
from one ``make formal JOBS=2`` run that used 61 CPU seconds in all. Its wall
time was 16 minutes on a machine with a load average near 90, so we give CPU
time. Run one at a time on the same machine, each proof took between 5 seconds
and 2 minutes of wall time.

The assumptions of each harness are:

* ``ring_stop_flow``: the MSHR view never shows two entries of one line, and
  injected token messages carry 1 to 16 tokens and no P. Arriving messages
  are unconstrained, so malformed ones and P returns are in the proof.
* ``ring_slot_bound``: every message is removed by the N-th stop it reaches,
  and an offer stays up until it is placed. A tracked answer's request
  arrives at an aligned stop with nothing pending, and its answer is offered
  two cycles later. A return that finds no buffer room, which the protocol
  chapter allows a second revolution, is outside it.
* ``outq_order``: the window frees entries on its own and fills them only by
  inserts, and the pipeline pushes only within the queue's bound.
* ``mshr_single_writer``: the file, the stop and the core port keep each
  handshake, every take is one the entry accepts, and the line has at most
  16 tokens and one P. Allocations and holder notes carry legal line states.
  The core port clears the entry's L1 copy for a dropped writeback only in an
  entry that answers the L1, counts it not unique unless the entry's own
  probe is still out, and is not given a unique copy by a holder note in that
  cycle.
* ``evict_entries``: a claim comes from a request of its line in the snoop
  pipeline, and the takers refuse an offer while its line is there. A claim
  of an entry already handed to a COLLECT leaves the COLLECT nothing to
  collect, so the MSHR drops it and the claim's answer is the only reader.
  Lines are told apart by three address bits.

The outbound queue proof names the queue's pointers and read register in
helper invariants, because k-induction needs them. Every other proof reads
only ports. The probe service has no proof yet, and the victim buffer's own
storage is left to simulation.

Every proved property is also a concurrent assertion at the end of its RTL
module, so both simulators check it in every test:

.. list-table::
   :header-rows: 1

   * - module
     - assertions
   * - ``tst_ring_stop``
     - ``a_arrival_once``, ``a_tokens_balance``, ``a_nothing_doubled``,
       ``a_copy_passes_on``
   * - ``tst_ring_slot``
     - ``a_home_slot_used``, ``a_home_slot_reserved``
   * - ``tst_snoop_outq``
     - ``a_one_push_source``, ``a_push_whole``, ``a_insert_pushed``,
       ``a_insert_in_order`` (against a shadow queue)
   * - ``tst_mshr_entry``
     - ``a_unique_needs_all_tokens``, ``a_no_tokens_leave_unique``,
       ``a_unique_kept_whole``
   * - ``tst_evict``
     - ``a_one_entry_per_victim``, ``a_tokens_leave_once``,
       ``a_free_when_done``

The slot bound needs a whole ring, so ``tst_ring_slot`` carries the two
steps at the home slot that the bound rests on. The MSHR entry's assertions
use the entry's own token count, where the proof counts from the ports.

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - test
     - how it is measured
   * - An L2 hit returns its first beat 8 cycles after acceptance.
     - ``one_agent/hit_latency``, ``four_agents/upgrade_hit``
     - The L1 model notes the cycle of the request handshake and the first
       cycle ``core_rsp_valid_o`` is high for that ID, with
       ``core_rsp_ready_i`` held high.
   * - A snoop answer leaves within 6 cycles at 75% ring occupancy.
     - ``full_ring/snoop_latency``
     - The monitor notes the cycle a request is on the holder's ring input and
       the cycle the holder's answer to that source is on its ring output.
       The memory stops keep every data slot whose number is not a multiple
       of 4 loaded with lines going home to the other memory stop, so one slot
       in four passes the holder free. The holder's L1 has no copy, so no
       probe is needed.
   * - The same answer leaves within 32 cycles at full load.
     - ``full_ring/snoop_latency``
     - As above with every data slot loaded. The memory stops refill a slot
       they empty only when its want bit is clear, so the holder gets its
       home slot.
   * - 14 writers to one line finish within 400 cycles against the 60-cycle
       memory.
     - ``full_ring/all_writers``
     - From the cycle the 14 stores are issued to the cycle the reference
       model records the last of them.

   * - An L2 hit keeps its 8-cycle latency while snoops pass the agent.
     - ``four_agents/hit_under_snoop``, ``four_agents/hit_under_token_snoops``
     - As for ``hit_latency``, with the other agents storing in the
       background. Held to 8 cycles while the snoop lookups miss and while
       GETMs take tokens without data. ``hit_under_snoop`` only reports its
       second phase, in which agent 0's own loads queue behind each other.
   * - A snoop answer that waits for the L1 leaves within 6 cycles of the
       probe answer at 75% occupancy.
     - ``full_ring/snoop_probe_latency``
     - From the last beat of the L1's probe answer to the answer on the
       holder's ring output, with the same background load as above.

The snoop measurement loads the data subrings only, because a holder with P
answers a read with data. Token-only answers under load are not measured.

Cover points
------------

Each test prints one ``cover NAME COUNT`` line per cover point that it hit,
and every point of the list below is also a bin of the covergroup
``plan_cover_cg`` in ``tst_tb_pkg``, so that the Verilator runs keep it in
their coverage data and ``make coverage`` can merge it over every test (see
`Coverage`_). The covergroup ``probe_cover_cg`` crosses each L1 probe's kind
with what the L1 held for it (nothing, a clean copy, a dirty copy, or the
line in its writeback buffer).

.. list-table::
   :header-rows: 1

   * - cover point
     - counted by
   * - ``request GETS``, ``request GETM``, ``request COLLECT``
     - monitor, a request injected at its source
   * - ``memory answer``, ``memory answer widened by a later request``
     - monitor
   * - ``everything handed on``, ``P and line handed on with some tokens``,
       ``line and tokens without P``, ``token answer``
     - monitor, an agent's answer by what it carries
   * - ``answer with store-pending``, ``answer with fdest beyond dest``
     - monitor
   * - ``victim home with all tokens``, ``tokens home``
     - monitor, an agent's message to a memory stop
   * - ``copy take``, ``return formed``
     - monitor, a message that leaves a stop one token lighter, or with dest
       and fdest changed to the memory stop (checked to carry no P and no
       store-pending)
   * - ``home slot reserved``
     - monitor, an agent sets a want bit
   * - ``probe PROBE_INVALIDATE``, ``probe PROBE_DOWNGRADE``,
       ``probe answered dirty``, ``probe answered from the writeback buffer``
     - L1 model
   * - ``read-shared granted unique``, ``read-shared granted shared``,
       ``dataless upgrade grant``, ``upgrade answered with data``
     - L1 model
   * - ``upgrade completed in the L2``, ``store hit after an exclusive
       grant``, ``all 16 tokens from another agent``, ``merged read-shared
       over all 16 tokens``, ``victim buffer full``, ``request met a waiting
       victim``
     - the grant and victim tests
   * - ``evict COLLECT offer`` and ``evict return offer`` (waited, dropped)
     - the evict tests, from the eviction unit's offer signals (cover points
       only)

Protocol counterexample tests
-----------------------------

The protocol chapter (section Counterexample tests) gives each case on the
16-stop ring. We run them on the four-agent ring, so the stations are mapped
onto stops 0, 1, 3 and 4 with the same order along ring 0 and the same side of
the home memory stop (2 for PA[7] = 0, 5 for PA[7] = 1). From outside the
agent we cannot place an event in one exact cycle, so each test sweeps the
offset between its stimuli over a range that contains the cycle of the case.
Every test also runs the checks of every test, so a lost token, a stale load,
a second P, an ``ERR_PRIO_RETURN`` or a hang fails it.

.. list-table::
   :header-rows: 1

   * - test
     - stations and sequence here
     - passes when
   * - ``proto_two_stores``
     - Stop 0 holds the line dirty, stops 1 and 4 store 0 to 2 cycles apart.
       The answer for stop 4 passes stop 1 first.
     - Both stores complete, and with both in one cycle the last store is
       stop 4's and stop 4 ends with all 16 tokens.
   * - ``proto_two_stores_memory``
     - The same with the line at memory (home stop 5).
     - As above.
   * - ``proto_p_return_overtaken``
     - Stop 4 holds a dirty line and is made to evict it, stop 3 reads it 0
       to 11 cycles later, stop 0 has a free return buffer, home is stop 2.
     - The read completes, and at least one offset sent the victim home with
       all 16 tokens (otherwise the case was not built and the test fails).
   * - ``proto_delayed_hand_on``
     - With every data slot loaded, stop 0 stores a line from memory while
       stop 4 reads it, and stops 1 and 3 read as soon as the store is done.
     - Every read completes and stops 1, 3 and 4 each hold a token.
   * - ``proto_few_token_reader``
     - Stop 0 stores while stop 4 reads, leaving stop 0 with P and one more
       token, then stop 0 is made to evict the line while stops 1 and 3 read.
     - Every read completes.
   * - ``proto_slot_mark``, ``proto_slot_mark_stop0``
     - The agent at stop 3 (or at stop 0, which sets the mark) leaves its
       first reset one cycle after the rest of the ring (``+late_stop=N``).
       Every agent then holds lines with no L1 copy, and with every data slot
       loaded each agent answers one read per round, all agents in the same
       round.
     - Every read is answered, and every answer leaves within 17 cycles of
       its request. That is the 6-cycle answer of an idle ring plus the
       2N - 1 cycles a ready message may wait for its home slot (N = 6).
   * - ``proto_writer_without_p``
     - Stop 1 reads from memory with stop 3's read recorded and stores at
       once, stop 3 stores after its read, stop 0 reads, swept over 8 offsets.
     - Every request completes.
   * - ``proto_no_copy_from_return``
     - Stop 0 stores from memory with stop 3's read recorded, stop 1 reads
       around the hand-on, swept over 12 offsets.
     - Every request completes.
   * - ``proto_token_forward_stale``
     - Stops 0 and 1 read from memory together, stop 3 stores, swept over 12
       offsets.
     - Every request completes.
   * - ``proto_request_behind_hand_on``
     - With every data slot loaded, stop 0 reads with stop 3's read recorded
       and stores at once, stop 1 reads in between.
     - Every request completes, and stop 0's GETM leaves after its hand-on.
   * - ``proto_take_in_inject_cycle``
     - Memory's answer to stop 1 passes stop 0 while stop 0 sends its GETS,
       swept over 16 offsets.
     - Both reads complete.
   * - ``proto_late_own_request``
     - Stop 4 reads while memory's answer to stop 0 passes it, drops its copy
       and reads again at once, swept over 16 offsets.
     - Every read completes with the right value.
   * - ``snoop_back_to_back``
     - Stop 0 holds a line its L1 has written back, stops 1 and 3 store 0 to
       3 cycles apart in both orders.
     - Both stores complete and the holdings stay consistent.
   * - ``snoop_fill_in_queue``
     - Stop 1 stores while memory's answer fills stop 0, swept over 20
       offsets.
     - Both complete, and no token is duplicated.
   * - ``snoop_victim_race``
     - ``victim_crossing`` with stores only.
     - As ``victim_crossing``.
   * - ``core_fill_evict``
     - Stop 0 misses on 12 lines of one set at once while stop 1 stores to
       one of them.
     - Every request completes and no token is lost.
   * - ``core_snoop_same_way``
     - ``hit_vs_snoop``, whose 24 offsets include -3 to 3 around the meeting.
     - As ``hit_vs_snoop``.
   * - ``snoop_lookup_evict``
     - Stop 1 is made to evict its token of a line (a return towards stop 0)
       while stop 0 is made to evict the same line.
     - Every request completes and no token is lost.

Design review findings
----------------------

.. list-table::
   :header-rows: 1

   * - finding
     - test
   * - O1, a reader takes a P-carrying answer meant for a writer
     - ``four_agents/reader_between``
   * - O2, two writers on opposite sides split the tokens
     - ``four_agents/opposite_writers``
   * - L1, a request classified against victim and MSHR state that changes
     - ``four_agents/victim_crossing``, ``four_agents/snoop_victim_race``,
       ``four_agents/hit_vs_snoop``
   * - L2, a core hit and a snoop decide in the same cycle
     - ``four_agents/hit_vs_snoop``, ``four_agents/core_snoop_same_way``,
       ``four_agents/core_fill_evict``
   * - L3, returns that cannot be absorbed at once
     - ``four_agents/random_1`` to ``random_3`` with the drained-ring check
   * - L4, a P-carrying message that could become a return
     - ``four_agents/proto_delayed_hand_on``, and the ``ERR_STATUS`` check at
       the end of every test
   * - L5, reservation marks and malformed messages that circulate
     - ``one_agent/malformed``, ``four_agents/malformed``,
       ``full_ring/snoop_latency`` at full load
   * - L6 and B2, the full-load injection bound
     - ``full_ring/snoop_latency`` at full load
   * - L7, a snoop reads the array's older copy during a writeback
     - ``four_agents/wb_then_snoop``, ``one_agent/wb_order``
   * - B3, the 6-cycle snoop target at 75% occupancy
     - ``full_ring/snoop_latency``
   * - B4, a descriptor waiting for a probe blocks other lines
     - ``four_agents/probe_then_plain``
   * - B5, the response queue bound
     - the design's own queue depth assertion in every random run
   * - B6, hits starved by snoop updates
     - ``four_agents/hit_under_token_snoops``, ``four_agents/hit_under_snoop``
   * - F1 to F12, faults found in the landed RTL
     - the tests named in the review record

Status
------

The table gives the result of one run of ``.ci/run`` on a clean clone of this
version's final commit on the 8-core machine, with the reduced set of
`CI and the regression`_: 590 passed, 0 failed, and ``dv/known_issues.list``
is empty. Each test runs in the simulators that its directory's
``ci_simulator.list`` names.

.. list-table::
   :header-rows: 1

   * - directory
     - Verilator
     - the other simulator
   * - ``one_agent``
     - not built in CI
     - 22 of 22 pass
   * - ``four_agents``
     - 95 of 95 pass
     - 68 of 68 pass
   * - ``four_agents_one_ring``
     - not built in CI
     - 41 of 41 pass
   * - ``four_agents_no_exclusive``
     - not built in CI
     - 41 of 41 pass
   * - ``four_agents_one_ring_no_exclusive``
     - 67 of 67 pass
     - 33 of 33 pass
   * - ``full_ring``
     - not built (``skip_simulators``)
     - 4 of 4 pass
   * - ``full_ring_small``
     - not built in CI
     - 8 of 8 pass
   * - unit testbenches under ``dv/unit/``
     - 27 of 27 pass (``core_port``)
     - 122 of 122 pass
   * - ``full_size_one_ring``, ``full_size_no_exclusive``,
       ``full_size_one_ring_no_exclusive`` and every ``regress.list``
     - not run (``make regress``)
     - not run (``make regress``)

The ``random_wb`` seeds of the two ``regress.list`` files (23 in
``four_agents_one_ring_no_exclusive`` and 6 in ``four_agents``) were run on
this version by hand in the other simulator and passed. The other tests of
``make regress``, among them the load tests and race tests of ``full_ring``,
were not run on this version. The ``full_ring`` figures below come from
earlier versions, and the ``full_ring_small`` figures from an earlier
version's CI run.

Measured figures, all from the other simulator with seed 1:

.. list-table::
   :header-rows: 1

   * - figure
     - value
     - test
   * - L2 hit latency, idle
     - 8 cycles for every kind
     - ``one_agent/hit_latency``
   * - L2 hit latency while GETMs miss the snoop copy
     - 8 cycles on all 64 hits
     - ``four_agents/hit_under_snoop``
   * - L2 hit latency while GETMs take tokens without data
     - 8 cycles on all 64 hits, 192 token answers
     - ``four_agents/hit_under_token_snoops``
   * - L2 hit latency while the agent also reads the stored pool
     - mean 8.40 cycles, max 14 cycles over 64 hits
     - ``four_agents/hit_under_snoop``
   * - snoop answer, idle 16-stop ring
     - 3 cycles on all 26 answers
     - ``full_ring/snoop_latency``
   * - snoop answer, one data slot in four free (75%)
     - 3 to 6 cycles (target 6)
     - ``full_ring/snoop_latency``
   * - snoop answer, random 75% load
     - 3 to 9 cycles, reported only
     - ``full_ring/snoop_latency``
   * - snoop answer, every data slot loaded
     - 18 to 23 cycles (target 32), 21 to 26 with 16-set caches
     - ``full_ring/snoop_latency``, ``full_ring_small/snoop_latency``
   * - snoop answer after an L1 probe, idle
     - 3 cycles (clean and dirty) after the probe answer's last beat
     - ``full_ring/snoop_probe_latency``
   * - snoop answer after an L1 probe, one data slot in four free
     - 4 to 6 cycles (clean), 3 to 6 (dirty), target 6
     - ``full_ring/snoop_probe_latency``
   * - snoop answer after an L1 probe, random 75% load
     - 3 to 9 cycles (clean and dirty), reported only
     - ``full_ring/snoop_probe_latency``
   * - snoop answer at full load with every agent answering, one stop out
       of reset a cycle late, 6 stops
     - 5 to 12 cycles (bound 17)
     - ``four_agents/proto_slot_mark``, ``proto_slot_mark_stop0``
   * - 14 writers to one line
     - last store 282 cycles after the first request (target 400)
     - ``full_ring/all_writers``, ``full_ring_small/all_writers``
   * - local read held behind its group's data answers, full load
     - 82 cycles on 6 stops, with 8 answers of the group leaving after it,
       and 974 cycles on 16 stops, with 44 of 78 answers after it (177 and
       2,381 cycles, each 1 cycle after the last answer, with the hold per
       line group that the epochs replaced)
     - ``four_agents/hold_behind_data``, ``full_ring/hold_behind_data``
   * - local read behind a stream of its group's data answers, full load
     - 50 cycles behind 7 answers on 6 stops, 415 behind 14 on 16 stops and
       511 behind 16 with 16-set caches, each within 2N cycles of the last
       answer queued by its epoch flip, with 125, 39 and 41 answers of the
       stream leaving after it. A second read 16 cycles after the first on 6
       stops waits 99 cycles behind 14 answers, 44 cycles after the last
       answer queued before it began to wait.
     - ``four_agents/hold_bound``, ``full_ring/hold_bound``,
       ``full_ring_small/hold_bound``, ``four_agents/hold_bound_two``
   * - reserved home slots passing empty, stores from every agent at full
       load, 16 stops
     - token 95 to 97%, data 54 to 67%, data messages delivered 1.43 to 1.44
       per cycle per ring (``full_ring_small``, this version)
     - ``full_ring/slot_use``, ``full_ring_small/slot_use``

Coverage
--------

The Verilator build of every test directory is also its coverage build. It is
made with line coverage, in which Verilator counts each statement block as a
line point and each arm of an ``if``, ``case`` or ``?:`` as a branch point,
and with user coverage for the covergroups. Every run writes its counts to
``build/test/verilator/<directory>/coverage/<test>.dat``, so ``make test``
leaves the data behind and ``make coverage`` only merges and reports it.

``make coverage`` merges the runs of every directory that builds in Verilator
with ``verilator_coverage`` and reads the merged file with
``dv/coverage/report_coverage.py``. A directory is run first (``make test``'s
Verilator side only) when it has no build, when one of its tests has no log,
or when a file that its ``files.f`` names is newer than its build. The target
writes:

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``build/coverage/report.txt``
     - lines and branches per unit and in total, the cover points, the runs
       that left no data, and exclusions that matched nothing
   * - ``build/coverage/holes.txt``
     - every point never hit and every point excluded, with its source line
   * - ``build/coverage/annotated/``
     - the sources annotated by ``verilator_coverage``
   * - ``build/checks/coverage.txt``
     - ``coverage:<unit> pass`` or ``fail`` for each unit and the total,
       ``coverage:cover_points``, counted by CI with the tests

A point belongs to the unit of its file, ``rtl/<unit>/``, and
``rtl/top/tst_l2c_regs.sv`` is the unit ``regs``. ``rtl/top/tst_l2c.sv``,
``rtl/lib/`` and ``rtl/pkg/`` count in the total only. A new file or unit
directory is picked up without a change to the script. Points are merged over
builds, parameter sets and instances, so a branch counts as hit when any build
took it. A unit, or the total, passes with at least 90% of its line points and
90% of its branch points hit. The cover point check passes when every bin is
hit or listed with its reason. A line of the coverage data that the script
cannot read, or a count that differs from ``verilator_coverage``'s own
summary, fails the target, and so does a directory without data.
``make coverage TEST_DIRS=...`` reports on those directories alone and fails,
because the figures are partial.

The second simulator counts no coverage, so only the tests that ``make test``
runs in Verilator count: those of ``four_agents``,
``four_agents_one_ring_no_exclusive`` and ``dv/unit/core_port`` (see
`CI and the regression`_). The runs of ``make regress`` are written under
``build/regress`` and are not merged.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds every exclusion with its reason, and
nothing else leaves the figures. Only code that cannot be reached in a
correct design goes there. The assertions and the logic that only feeds them
sit between ```ifndef SYNTHESIS`` and its ```endif``, and one entry takes all
of them out of the units (not out of ``rtl/lib/``, where the same guard holds
the RAM models that the simulation uses). Unhit cover points are listed in the
same file. The list below gives the current entries.

.. list-table::
   :header-rows: 1

   * - entry
     - points
     - reason
   * - ```ifndef SYNTHESIS`` blocks of every unit
     - 144 in the data of the CI set
     - assertions and the logic that only feeds them are not product code

Figures
~~~~~~~

Note that Verilator gives continuous assignments no point, so the figures
cover the procedural blocks (``always_comb``, ``always_ff`` and functions).

The figures below were measured by ``make coverage`` on an empty build
folder, which first ran the Verilator side of ``make test``: 146 runs in 3
directories, all passing (see `Cost of CI`_). They are the same as those of
the 352 runs in 14 directories of the earlier set, in the clean-clone run of
the Status section.

.. list-table::
   :header-rows: 1

   * - unit
     - line points hit
     - branch points hit
   * - core
     - 179 of 179 (100%)
     - 222 of 224 (99.1%)
   * - data
     - 33 of 33 (100%)
     - 32 of 32 (100%)
   * - evict
     - 42 of 42 (100%)
     - 54 of 54 (100%)
   * - mshr
     - 94 of 94 (100%)
     - 199 of 202 (98.5%)
   * - regs
     - 29 of 29 (100%)
     - 28 of 28 (100%)
   * - ring
     - 34 of 34 (100%)
     - 54 of 54 (100%)
   * - snoop
     - 128 of 128 (100%)
     - 189 of 190 (99.5%)
   * - tag
     - 75 of 75 (100%)
     - 58 of 58 (100%)
   * - total, with ``rtl/lib``
     - 617 of 617 (100%)
     - 846 of 852 (99.3%)

Every one of the 48 cover point bins was hit. The six branches never taken
are the two refilled-entry branches of ``tst_core_wb``, three arms of
``tst_mshr_merge`` for a take that is not valid, a copy and a take of every
token, and the issue window's arm that frees a way on a token answer. They
are not excluded.

Cost of the instrumentation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Coverage is always on in the Verilator build, with assertions (``--assert``)
as before. The C++ is built at ``-O1`` instead of Verilator's ``-Os``, and
``dv/coverage/coverage.vlt`` turns line coverage off for every file under
``dv/``, so only the RTL carries line and branch points while the
covergroups still count. ``make test`` prints the CPU seconds of every build
and run. In the run of the Status section the Verilator builds took 7,408
CPU s, their runs 1,290 CPU s and the other simulator's runs 6,115 CPU s.

.. list-table::
   :header-rows: 1

   * - Verilator build
     - CPU s
   * - ``full_ring_small``
     - 1,809
   * - ``dv/unit/mshr_file``
     - 1,440
   * - ``four_agents``, ``four_agents_no_exclusive``
     - 834, 827
   * - ``four_agents_one_ring_no_exclusive``, ``four_agents_one_ring``
     - 694, 563
   * - ``one_agent``
     - 304
   * - the other six unit benches
     - 54 to 238

The cost against a build without coverage was not measured on an idle
machine. At ``-O0`` the ``four_agents`` build took 338 CPU s against 536 at
``-O1`` on the same day, but its runs were five to seven times slower
(``read_miss`` 2.3 CPU s against 0.4, and ``spec_collect_token_snoop_0`` was
stopped after 121 CPU s against 16), so the build stays at ``-O1``.

Not covered yet
---------------

The ``ERR_MERGE_OVERFLOW`` case of a snoop answer gathering more than 16 tokens
from the tags, a victim entry and returns is reached by the snoop engine's
bench only. The eviction unit's offer paths are reached by the two directed
evict tests and rarely by random seeds.
