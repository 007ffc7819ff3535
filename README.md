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
- 16 MSHRs with up to 4 merged core requests each, an 8-entry victim buffer,
  a fixed 8-cycle hit pipeline, a non-stalling snoop pipeline per ring.
- APB registers (ID, configuration, error status, mask and capture, event
  counters) and `irq_o`; the C header is `sw/tst_l2c_regs.h`.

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
are reported without failing the suite. Other targets: `make lint` (Verilator
`-Wall` and slang on the four shipped builds), `make elab` (the synthesis
tool's checks for latches, loops and drivers), `make mutants` (planted test
bugs, `dv/mutants/mutants.tsv`), `make model` (the Murphi models, outside CI),
`make synth` (full-size synthesis and timing at the slow corner). `.ci/run`
runs lint, elab, test and mutants. The tools behind each target are listed in
`tools/README.rst`.

## Measured results

Figures below were measured by the named test, run by `make test`, unless
another target is named. Targets are the requirements'.

| figure | target | measured | where |
|---|---|---|---|
| L2 hit, acceptance to first beat | 8 cycles | 8 cycles (read-shared and read-unique hits) | `one_agent/hit_latency`, `four_agents/hit_under_snoop` |
| L2 hit while snoops take this agent's tokens | reported only | mean 9.8, max 18 cycles | `four_agents/hit_under_snoop` |
| snoop answer injected, ring 75% occupied | 6 cycles | mostly 6, max 7 (missed) | `full_ring/snoop_latency` |
| snoop answer injected, full load | 32 cycles | 20 to 24 cycles | `full_ring/snoop_latency` |
| snoop answer at full load, one agent leaving reset late | 17 cycles, the specification's bound 6 + 2N-1 for N = 6 | 11 to 14 cycles | `four_agents/proto_slot_mark` |
| 14 agents store to one line, last store done | 400 cycles | 281 cycles, zero retries | `full_ring/all_writers` |
| protocol models, every property | pass | pass, 171,160 and 324,402 states | `make model` |
| full-size synthesis at the slow corner, 333 MHz | slack >= 0 | worst slack -9.0 ns, 565,000 cells (missed; run on an earlier RTL of this version) | `make synth` |

The latency and full-ring figures were measured in the second simulator.

## Known issues

Each line is a failing test, a missed target or a part not yet built. The
failing tests are also in `dv/known_issues.list`, so `make test` runs and
reports them without failing.

- Random traffic on four agents (`four_agents/random_1`, `random_2`) can
  return the store before a line's latest one, so data can be lost; the
  ordering of fills, writebacks and victim captures in one way is suspected.
  `four_agents/random_3` stops completing in the second simulator, and
  `four_agents/reset_traffic` fails in Verilator from a random start state.
  None of these is triaged to a cause yet.
- The rule that no local request leaves while a data message for its line is
  queued at the stop (protocol chapter, Local order) is not built; the outbound
  queue does not report queued data lines. `four_agents/proto_request_behind_hand_on`
  shows the GETM leaving first.
- `four_agents/proto_delayed_hand_on` does not yet build its case (second
  review, case 4), so the fdest extension of a queued hand-on is checked only
  by the snoop engine's unit test and the protocol model.
- The snoop answer at 75% ring occupancy takes up to 7 cycles against the
  6-cycle target (`full_ring/snoop_latency`).
- Full-size synthesis misses 333 MHz by far (worst slack -9.0 ns from
  `make synth`, one attempt). The tag state fields fall under the RAM wrappers'
  macro threshold and are built from flops (about 37,000 per tag copy), and
  the longest paths run through them; the arrays and the take paths are not
  yet pipelined or timed unit by unit.
- The snoop engine tracks queued P messages and hand-ons in a 16-entry table;
  when it is full a passing request cannot extend them and can be lost. An
  assertion catches it; no test reaches it.
- A victim handed to a COLLECT is no longer answered from its entry before the
  COLLECT leaves, and a late L1-bit write could land on a reused way; both were
  found by reading the RTL and have no test yet.
- A return that finds no return-buffer room adds a revolution to the
  injection bound (a limit of the protocol). Core lookups are delayed while
  snoops take this agent's tokens (hits up to 18 cycles, a limit of the
  architecture).
- The 16-stop ring (`dv/top/full_ring`) runs in the second simulator only: its
  Verilator build ran past the runner's 20-minute compile limit
  (`dv/top/full_ring/skip_simulators`).
- `.ci/run` takes about 15 minutes on 8 cores, against an aim of ten; most of
  it is the Verilator build of the MSHR file's unit testbench and of the
  four-agent ring.
- Line and branch coverage, formal proofs and place and route (`make pnr`) are
  not built yet. The one-ring and no-exclusive-grant builds are linted and
  checked by `make elab` but not simulated at the top level.
