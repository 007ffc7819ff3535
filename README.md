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
- APB registers (ID, configuration, error status, mask and capture, event
  counters) and `irq_o`; the C header is `sw/tst_l2c_regs.h`. Malformed ring
  messages are removed by the first agent stop, and every error kind of
  `doc/interface.rst` has its own top-level test.

## Documents

| document | contents |
|---|---|
| `doc/interface.rst` | ports, L1 rules, ring timing, reset, registers |
| `doc/protocol.rst` | the protocol chapter, its decisions and model check |
| `doc/microarchitecture.rst` | units, channels between them, timing contracts |
| `doc/test_plan.rst` | testbench, tests, cover points, targets |
| `doc/design_review.rst` | review findings, fixes and covering tests |
| `tools/README.rst` | which tool runs each step, and their versions |

## Building and testing

The test command is `make test`. It compiles every test directory under `dv/`
(a directory with a `tests.list`) in Verilator and in the second simulator and
runs each test; `dv/known_issues.list` names tests known to fail, which run and
are reported without failing the suite. The top-level directories cover the
eight builds:

| rings | exclusive grant | sets | test directories |
|---|---|---|---|
| 2 | on | 512 | `one_agent`, `full_ring` (14 agents, second simulator only) |
| 1 | on | 512 | `full_size_one_ring` (second simulator only) |
| 2 | off | 512 | `full_size_no_exclusive` (second simulator only) |
| 1 | off | 512 | `full_size_one_ring_no_exclusive` (second simulator only) |
| 2 | on | 16 | `four_agents`, `full_ring_small` |
| 1 | on | 16 | `four_agents_one_ring` |
| 2 | off | 16 | `four_agents_no_exclusive` |
| 1 | off | 16 | `four_agents_one_ring_no_exclusive` |

A full-size four-agent ring takes about 300 CPU seconds to build in
Verilator, so the full-size option directories run in the second simulator
and the same options run in both simulators with 16 sets. Other targets:
`make lint` (Verilator `-Wall` and slang on all eight builds), `make elab`
(the synthesis tool's checks for latches, loops and drivers, on all eight),
`make mutants` (planted test bugs,
`dv/mutants/mutants.tsv`), `make model` (the Murphi models, outside CI),
`make synth` (full-size synthesis and timing at the slow corner). `.ci/run`
runs lint, elab, test and mutants. The tools behind each target are listed in
`tools/README.rst`.

## Measured results

Figures below were measured by the named test, run by `make test` in the
second simulator with seed 1, unless another target is named. Targets are the
requirements'.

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
| snoop answer at full load, one agent leaving reset late | 17 cycles, the specification's bound 6 + 2N-1 for N = 6 | 5 to 10 cycles | `four_agents/proto_slot_mark`, `proto_slot_mark_stop0` |
| 14 agents store to one line, last store done | 400 cycles | 282 cycles, zero retries | `full_ring/all_writers`, `full_ring_small/all_writers` |
| protocol models, every property | pass | pass, 171,160 and 324,402 states | `make model` |
| full-size synthesis at the slow corner, 333 MHz | slack >= 0 | worst slack -621 ps, total negative slack -6,199 ns, 376,597 cells, 62,402 registers (missed) | `make synth` |

## Known issues

Each line is a failing test, a missed target, a weakness or a part not yet
built. Failing tests are also in `dv/known_issues.list`, so `make test` runs
and reports them without failing.

- Full-size synthesis misses 333 MHz: worst slack -621 ps and total negative
  slack -6,199 ns from `make synth` (from -1,075 ps and -18,306 ns in the
  previous version). The worst path starts at the ring request inputs and runs
  through snoop stage 0, the MSHR file's push gate, the outbound queue's
  grant and the issue window's same-cycle data read into the data banks'
  arbitration (46 logic levels). Reading a pushed line one cycle after it
  enters the window would cut it at the cost of about a cycle per data
  hand-on. Next come the issue window's stage 0 and 1 checks into the slot
  pick (about -570 ps) and the MSHR entry's hand-on decision. Place and route
  (`make pnr`) is not built.
- While the L1 holds `core_rsp_ready` low, a probe that must wait for the held
  response blocks every later probe, so other agents' snoops that need this
  L1 wait for it (`rsp_backpressure_snoop` in the four small builds,
  `dv/unit/core_port` `probe_past_held`). Every prober matches done pulses to
  its probes in asking order, so the fix needs tagged done pulses.
- Home slots are reserved while any snooped request is in snoop stage 0 or
  1, before the stop knows whether it must answer. With every agent storing
  at full load (`full_ring_small/slot_use`), 62 to 72% of the reserved data
  slots and 96% of the token slots come back empty, and the data subrings
  deliver 1.21 messages per cycle against 1.62 to 1.70 when only real answers
  reserve. Reserving only for answers would raise the full-load answer bound
  to 33 cycles, past the 32-cycle target, so the guess stays for now (see
  the protocol chapter, home-slot reservation).
- The `ERR_MERGE_OVERFLOW` case of a snoop answer that would gather more
  than 16 tokens from the tags, a victim entry and returns is tested only by
  the snoop engine's bench.
- Found by reading and not analysed: a victim entry that takes the COLLECT
  route might be freed before a snoop's probe of its line is taken, when that
  snoop's answer carries tokens only; and a data read moved to the victim
  buffer does not take the victim entry's dirty bit, which could send dirty
  data marked clean. No test has shown either.
- A local request held behind queued data of its line group leaves within
  2N cycles of the group's last queued data message (`hold_behind_data`:
  177 cycles behind 18 answers in `four_agents`, 2,381 cycles behind 77 in
  `full_ring`), but other agents' reads can
  keep that group's answers coming, so the wait has no bound of its own. A
  hold per line, or behind only the messages queued before the request,
  would bound it; both change the MSHR file's request injection and the
  outbound queue, which are being retimed.
- A return that finds no return-buffer room adds a revolution to the
  injection bound (a limit of the protocol).
- Line and branch coverage and formal proofs are not built yet. `.ci/run`
  on a clean clone (lint, elab, 740 tests and checks over the eight builds,
  30 mutants) passed in 18 to 24 minutes on 8 cores in the last two runs, so
  CI is well past the ten-minute aim of the per-landing checks.
