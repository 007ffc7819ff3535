# Thisted-L2C

Thisted-L2C is the agent between one core's L1 and a snooping ring: a 256 KiB,
8-way, inclusive L2 and its ring stop. Fourteen agents and two memory stops
keep every 64-byte line coherent by token counting (RING-ORDER): 16 tokens per
line, one of them the priority token, no retries and no ordering point. One
333 MHz clock runs the ring, the cache and the core port; the reference flow
is ASAP7.

```
            core_req core_wb        core_rsp probe probe_rsp
                |      |               ^       ^      |
             +--v------v---------------+-------+------v--+
             |                tst_core_port              |  hit pipeline, writebacks,
             +--+-------+----------+-----------+---------+  probe service
      alloc/merge       | victim   | tags      | data
             +--v----+ +v-------+ +v--------+ +v---------+
             | mshr  | | evict  | | tag     | | data     |
             | file  | |        | | array   | | array    |  core and snoop tag copies,
             +--+-+--+ +---+----+ +----+----+ +----+-----+  4 banks, victim buffer
           take | | out    | out       |           |
             +--v-v--------v-----------v-----------v-----+
             |      tst_snoop_engine (one per ring)      |  non-stalling pipeline,
             +---------------------+---------------------+  outbound queue, returns
                                   |
             +---------------------v---------------------+
             |        tst_ring_stop (one per ring)       |  request, token and data
             +-----+-------------------------------+-----+  subrings, reservation
                   ^ ring in                       v ring out
```

## Features

- RING-ORDER token coherence with the priority token, furthest-destination
  tracking, passive forwarding, return buffers and home-slot reservation with
  a slot mark, as specified in `doc/protocol.rst` and model-checked by
  `make model`.
- Two counter-rotating rings (`CFG.RING_COUNT = 2`, a line on ring PA[6]) or
  one, and the exclusive grant (`CFG.EXCLUSIVE_GRANT`), chosen at build time.
  All eight builds (ring count, grant, 512 or 16 sets) are linted and tested.
- 16 MSHRs, each holding up to 4 core requests for its line (the L1 may keep
  several requests per line outstanding), an 8-entry victim buffer, a fixed
  8-cycle hit pipeline that never waits for snoop updates, and a
  non-stalling snoop pipeline per ring.
- Tag and state arrays in masked 1R1W register-file macros, duplicated for
  core and snoop lookups; only the pseudo-LRU bits are flops.
- A probe service that sends the L1 the oldest probe whose line has no
  response on its way, so a held `core_rsp` delays only the probes of its own
  line. Every probe carries its prober's tag and completes out of order.
- APB registers (ID, configuration, error status, mask and capture, event
  counters) and `irq_o`; the C header is `sw/tst_l2c_regs.h`. Malformed ring
  messages are removed by the first agent stop. Every unit reports all the
  error kinds it finds in a cycle as one event, so no error is delayed or
  lost, and every error kind of `doc/interface.rst` has its own top-level
  test.

## Documents

| document | contents |
|---|---|
| `doc/interface.rst` | ports, L1 rules, ring timing, reset, registers |
| `doc/protocol.rst` | the protocol chapter, its decisions and model check |
| `doc/microarchitecture.rst` | units, channels between them, timing contracts |
| `doc/test_plan.rst` | testbench, tests, cover points, targets |
| `doc/design_review.rst` | review findings, fixes and covering tests |
| `doc/physical.rst` | layout, constraints, equivalence and gate-level runs |
| `tools/README.rst` | which tool runs each step, and their versions |

## Building and testing

The test command is `make test`. It compiles every test directory under `dv/`
that has a `tests.list` in Verilator and in the second simulator and runs each
test, except that a directory's `ci_simulator.list` can name the one simulator
that a test runs in. `dv/known_issues.list` names tests known to fail, which
run and are reported without failing the suite. `make regress` runs the same
tests and, in addition, those of every `regress.list` (more seeds of the
random tests, the long load tests and the full-size option builds), each in
both simulators. It is the release regression and stays out of CI. The
top-level directories cover the eight builds:

| rings | exclusive grant | sets | test directories |
|---|---|---|---|
| 2 | on | 512 | `one_agent`, `full_ring` (14 agents, second simulator only) |
| 1 | on | 512 | `full_size_one_ring` (`make regress`, second simulator only) |
| 2 | off | 512 | `full_size_no_exclusive` (`make regress`, second simulator only) |
| 1 | off | 512 | `full_size_one_ring_no_exclusive` (`make regress`, second simulator only) |
| 2 | on | 16 | `four_agents`, `full_ring_small` |
| 1 | on | 16 | `four_agents_one_ring` |
| 2 | off | 16 | `four_agents_no_exclusive` |
| 1 | off | 16 | `four_agents_one_ring_no_exclusive` |

CI must finish within two hours on two cores. Its Verilator builds are
therefore limited to what the coverage needs: `four_agents`,
`four_agents_one_ring_no_exclusive` and the core port's unit bench. The long
tests of those two rings run in CI in Verilator only. Every other directory
runs in CI in the second simulator only, the spec-level sweeps of the two
single-option rings and the load tests of `full_ring` run in `make regress`
only, and `doc/test_plan.rst` (Running) lists where each directory runs.

| target | what it does | in CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on all eight builds, and the formatter check of every RTL file against `lint/verible_format.flags` | yes |
| `make elab` | the synthesis tool's checks for latches, loops and drivers, on all eight builds | yes |
| `make test` | the tests of every `tests.list`, in both simulators or in the one named by `ci_simulator.list` | yes |
| `make coverage` | merges the line, branch and cover point counts of `make test`'s Verilator runs and checks 90% per unit (`doc/test_plan.rst`, Coverage) | yes |
| `make formal` | the SymbiYosys proofs in `formal/` (`doc/test_plan.rst`, Formal proofs) | yes |
| `make mutants` | planted test bugs of `dv/mutants/mutants.tsv` against their units' tests, or the top-level test named in the row | yes |
| `make regress` | `make test` plus every `regress.list`, every test in both simulators | no |
| `make model` | the Murphi models of the protocol and the snoop pipeline | no |
| `make synth` | full-size synthesis at the slow corner, with the slack of its layout estimate and, beside it, the ideal-clock slack before repair | no |
| `make pnr`, `make pnr-small`, `make pnr-unit UNIT=...` | synthesis and layout of the full-size agent with its 84 macros, of the 16-set build, or of one unit alone, then the table of the layout's reports (`doc/physical.rst`) | no |
| `make equiv` | the routed full-size netlist against its RTL, one unit at a time | no |
| `make check-budgets` | the port budgets of the unit layouts (`syn/budgets`) against the agent's netlist with its units kept: on every link between units the sender's output delay and the receiver's input delay add up to at least 3,040 ps (the cycle less uncertainty, plus 100 ps of wire), a unit port wired to an agent port is as tight as the agent's, and every unit port has its max delay and the SDC's min delay | no |
| `make check-budgets-test` | that check on a made-up agent of two units, which must pass with budgets that close and fail with each kind of open one | yes |
| `make gates` | a top-level test on a full-size netlist (that of `make synth`, or `GATE_NETLIST`), started from unknown values | no |

`.ci/run` installs what it needs and runs the seven CI targets. The tools behind
each target are listed in `tools/README.rst`.

## Measured results

Figures below were measured by the named test, run by `make test` in the
second simulator with seed 1, unless another target is named. The load tests
of `full_ring` run in `make regress`, and CI runs them in `full_ring_small`;
their figures below were measured on an earlier version by running those
tests alone in the second simulator. This version's CI run passed the
`full_ring_small` ones, which check the same targets. Targets are the
requirements'. The synthesis, layout, equivalence and gate-level figures
rest on commit `0b49f7a`, whose RTL, constraints and flow files are this
version's.

| figure | target | measured | where |
|---|---|---|---|
| L2 hit, acceptance to first beat | 8 cycles | 8 cycles (read-shared and read-unique hits) | `one_agent/hit_latency` |
| L2 hit while snoops take this agent's tokens without data | 8 cycles | 8 cycles on all 64 hits | `four_agents/hit_under_token_snoops` |
| L2 hit while the agent's own loads queue behind each other under snoop load | reported only | mean 8.4, max 14 cycles | `four_agents/hit_under_snoop` |
| snoop answer injected, ring 75% occupied | 6 cycles | 3 to 6 cycles | `full_ring/snoop_latency` |
| snoop answer injected, random 75% load | reported, held to 32 cycles | 3 to 9 cycles | `full_ring/snoop_latency` |
| snoop answer injected, full load | 32 cycles | 18 to 23 cycles (26 with small caches) | `full_ring/snoop_latency`, `full_ring_small/snoop_latency` |
| snoop answer after an L1 probe, idle ring | 6 cycles after the probe answer | 3 cycles clean and dirty | `full_ring/snoop_probe_latency` |
| snoop answer after an L1 probe, ring 75% occupied | 6 cycles after the probe answer | at most 6 cycles clean and dirty | `full_ring/snoop_probe_latency` |
| snoop answer after an L1 probe, random 75% load | reported only | 3 to 9 cycles | `full_ring/snoop_probe_latency` |
| snoop answer at full load, one agent leaving reset late | 17 cycles, the specification's bound 6 + 2N-1 for N = 6 | 5 to 12 cycles | `four_agents/proto_slot_mark`, `proto_slot_mark_stop0` |
| 14 agents store to one line, last store done | 400 cycles | 282 cycles, zero retries | `full_ring/all_writers`, `full_ring_small/all_writers` |
| local request held behind data answers of its line group at full load | within the protocol chapter's bound (2N cycles after the last answer queued before its epoch flip) | 50 cycles behind 7 answers, 125 answers of the group leaving after it (`four_agents`); 415 cycles behind 14, 39 after it (`full_ring`, `make regress`); 511 behind 16 (`full_ring_small`) | `hold_bound` |
| protocol models, every property | pass | pass, 171,168 and 324,402 states; every case of `make -C model cases` refuted with its rule off (run on the version before; this version changes no modelled rule) | `make model` |
| line and branch coverage of the RTL | 90% per unit and in total | 100% of line points and 99.1% of branch points in total (650 of 650, 900 of 908) over the 189 Verilator runs of CI, every unit at least 98.3% of branch points, 48 of 48 cover point bins hit | `make coverage` |
| formal proofs of the ring stop's flow, the slot bound, the outbound queue, the MSHR entry's single writer and the evict unit's entries | every proof complete and passing | 5 of 5 complete and passing, every cover reached | `make formal` |
| `.ci/run` on a clean clone, all six targets | about 30 minutes on 8 cores, well inside 2 hours on 2 | 22.7 minutes and 147 CPU minutes on 8 cores (590 passed, 0 failed); 53.0 minutes and 96 CPU minutes pinned to 2 cores while a full-size layout used the rest of the machine, before a testbench repair (590 passed, 0 failed). The version before took 29.8 minutes pinned to 2 cores (`doc/test_plan.rst`, Cost of CI) | `.ci/run` |
| full-size synthesis at the slow corner, 333 MHz, with the port budgets of `doc/physical.rst` | slack >= 0 | slack +23 ps by the layout estimate (met), latest path from the snoop engine of ring 1 into an MSHR entry's view register, 73 cells deep; 434,334 cells, 64,311 registers. Timed before repair with ideal clocks, worst slack -450 ps and total -2,328 ns (`doc/physical.rst`, Synthesis) | `make synth` |
| layout of the full-size agent (448,500 cells with the units kept, 84 macros): routed, no router DRC, no negative setup or hold slack at WC and BC, 333 MHz | pass | missed after five attempts. Attempt 5, on this version with the units keeping their ports: detailed routing stopped with 5,164 violations (1,352 shorts) and unrouted nets, so there is no routed netlist and no sign-off timing; setup -970 ps at WC after global route and its repair (ring request input into a data macro, and `core_req_i` to `core_req_ready_o` -698 ps), hold missed at 1,578 endpoints by up to 25 ps. The best figures are attempt 3's, on an earlier RTL without kept ports: 1,817 violations, setup -627 ps, hold met (`doc/physical.rst`, Results) | `make pnr` |
| layout of the ring stop at full size (7,181 cells), same criteria | pass | routed, 0 DRC, setup +59.7 ps at WC and +323.5 ps at BC, hold +34.2 ps at WC and +4.5 ps at BC (met), 1,799 um2 on a 71 x 71 um die | `make pnr-unit UNIT=ring` |
| equivalence of the routed full-size netlist to its RTL, unit by unit | exit 0 for every unit and the glue | not established, because attempt 5 left no routed netlist. On its netlist after global route and its repair, the glue and all 10 units are equivalent (exit 0), the snoop engines in 936 and 694 s (`doc/physical.rst`, Equivalence) | `make equiv` |
| equivalence of the routed ring stop to its RTL | exit 0 | exit 0 (equivalent), 5 s | `make equiv UNIT=ring` |
| full-size netlist of this version, one top-level test from X (`read_miss`) | TEST PASSED, every control output known after reset | passed on the netlist of `make synth` (434,334 cells) and on attempt 5's netlist after global route and its repair, control outputs known on all 890 cycles after reset | `make gates` |

The layout table printed by `make pnr-unit UNIT=ring` for the ring stop
(`make pnr` has produced none for the full size, whose extraction refused
the routed layout):

| layout | routed | DRC | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | cell area (um2) | die (um) | runtime (min) | peak memory (GB) | met |
| ------ | ------ | --- | ------------- | ------------ | ------------- | ------------ | --------------- | -------- | ------------- | ---------------- | --- |
| ring   | yes    | 0   | 59.7          | 34.2         | 323.5         | 4.5          | 1,799           | 71 x 71  | 1             | 0.6              | yes |

## Release status

This version is not release 1.0. A release needs every feature built and
tested, no known data corruption or hang, `make synth` and `make pnr` meeting
the clock, coverage and proofs passing, and `make regress` passing. What holds
it back is in the list below: the full-size layout, which misses, the
equivalence of a routed full-size netlist, which is not established, and
`make regress`, which has not been run on this version.

## Known issues

Each line is a failing test, a missed target, a weakness or a part not yet
built. Failing tests are also in `dv/known_issues.list`, so `make test` runs
and reports them without failing.

- The full-size layout (`make pnr`) misses after five attempts. Attempt 5,
  on this version with the units keeping their ports (which the proof unit
  by unit needs), stopped in detailed routing with 5,164 violations (1,352
  shorts, most on M6 over the data macros) and unrouted nets. Setup at WC
  was -970 ps after global route and its repair, on paths from the ring
  request inputs into the data macros and from `core_req_i` to
  `core_req_ready_o` (-698 ps), and hold missed at 1,578 endpoints by up to
  25 ps. The best figures remain those of attempt 3, on an earlier RTL
  without kept ports: 1,817 router DRC violations, setup -627 ps, hold met,
  and extraction refused that layout. Closing it needs RTL staging of the
  input paths into the data macros and into `core_req_ready_o`, and pin
  access at the macros (`doc/physical.rst`, Results).
- Full-size synthesis meets 333 MHz by its layout estimate with 23 ps to
  spare (`make synth`). Its latest paths run 73 cells deep from the snoop
  engine's stage-1 address into the MSHR entries' view registers, so any
  added logic there can miss the clock.
- The routed full-size netlist is not proved equal to its RTL, because
  attempt 5 left none. Its netlist after global route and its repair is
  proved equal unit by unit, the glue and all ten units, and passes
  `make gates`.
- The ring valid outputs and the ring stop's `act` term are gated by the
  synchronized reset, a net of about 48,000 loads. A registered enable would
  differ from it before the first edge of a reset held from time zero, which
  the stop's own assertion and the tests check, so the gating stays. The
  ring stop laid out alone meets timing, but the full-size layout is where
  these paths are judged.
- A local request still waits behind data answers of its own line that are
  decided while it waits, as the local-order rule demands, and other agents'
  reads of that line can keep such answers coming, so that part of the wait
  has no bound of its own. Its wait behind the other lines of its group is
  at most 2Q x (2N - 1) cycles for a queue of depth Q (19,344 cycles at full
  size) plus the L1 probe waits of those messages (protocol chapter, section
  Local order).
- Snoop stage 0 still reserves the home slots on a guess, before the tags are
  read, for every passing request except those of lines with an outstanding
  MSHR (and only the data slot for a read). With every agent storing at full
  load (`full_ring_small/slot_use`), 95 to 97% of the reserved token slots
  and 54 to 67% of the data slots come back empty, and the data subrings
  deliver 1.43 to 1.44 messages per cycle against 1.62 to 1.74 when only
  real answers reserve. Reserving only for answers would raise the full-load
  answer bound to 33 cycles, past the 32-cycle target (see the protocol
  chapter, home-slot reservation).
- While four probes wait for held responses of their lines, the probe service
  takes no further probe until the L1 accepts one of those responses
  (`doc/interface.rst`, section Probes).
- The probe service has no formal proof: its proof of one done pulse per
  probe stayed undecided after about 180 CPU seconds and is not in
  `make formal`. Its rules are concurrent assertions that run in every test.
- The `ERR_MERGE_OVERFLOW` case of a snoop answer that would gather more
  than 16 tokens from the tags, a victim entry and returns is tested only by
  the snoop engine's bench.
- A return that finds no return-buffer room adds a revolution to the
  injection bound (a limit of the protocol).
- Two returns made at one stop in the same cycle, one on each subring,
  advance the returns counter by one, because each unit reports one pulse per
  counter a cycle (`doc/interface.rst`, Registers).
- `four_agents/return_meets_victim` sweeps a return that meets its line's
  hand-over to a victim entry, but it did not reproduce the lost token on the
  design before the fix. That fault is reproduced only by the snoop engine's
  bench (`victim_return`).
- `counters_reset` catches a forward event left pending by reset (mutant
  m034) through the counters' start-up value: unknown bits in the second
  simulator, a non-zero count in Verilator from random initial values. Run
  in Verilator from all-zero initial values, that mutant passed the test,
  because no case yet resets the agent in the cycle after its MSHRs send on
  both rings at once.
- The records of dirty L1 answers in the outbound pool are bounded by the
  probe service's four entries and its answer order, which the
  microarchitecture page states and no assertion across the two units
  checks.
- A return that waits N cycles for its lookup reserves the stop's request
  home slot. With returns in 30% of cycles and a full request subring, the
  snoop engine's bench held back about 10% of the request slots that way.
- `make regress` builds `full_ring_small` and the MSHR file's bench in
  Verilator, which take about 1,800 and 1,400 CPU seconds. On a heavily loaded
  machine both builds ran past the 1,200 s build time-out of
  `dv/run_tests.py` and were reported as failed builds.
