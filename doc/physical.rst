Physical design
===============

The agent is laid out on ASAP7 by the stock OpenROAD-flow-scripts flow at
333 MHz. Synthesis builds the netlist at the slow corner, and the flow takes
it as ``SYNTH_NETLIST_FILES`` together with one ``syn/config.mk`` and one SDC,
``syn/tst_l2c.sdc``. The same SDC serves synthesis and the layout. The RAM
arrays above 4,096 bits are the kit's ``fakeram7`` and ``fakeregfile`` macros,
which enter the flow through ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``.

What is laid out
----------------

The full-size agent is 380,291 cells after synthesis, far past the 40,000 at
which a reduced layout is allowed. We lay out the 16-set build
(``BuildSmall``: two rings, the exclusive grant, 16 sets, 16 MSHRs) whole,
through the lint top ``tst_l2c_build``. It contains every unit and all of the
control logic of the full size, and only the cache arrays are smaller. It is
still 284,419 cells, because its tag arrays fall under the macro threshold
and are built from flops (48,230 registers). Its data array is eight
``fakeram7_64x256`` macros and its tag copies four ``fakeregfile_128x64``.
We chose it over the full size because it is a quarter smaller and one run
of the flow is easier to state than eight, one for each unit.

Constraints
-----------

Every port but the clock has its own minimum and maximum delay, as the
comments of the SDC explain, and ``stop_id_i`` is the one false path. The
ring data output leaves straight from the data array's output register (see
section Outbound queue of the microarchitecture) and is timed like every
other output, with no exception.

The port delays count from a virtual clock, ``clk_ports``, which stands for
the clock at the flops of the neighbouring stops and the L1. We assume those
flops sit on a clock tree like ours, so ``clk_ports`` reaches them when our
clock reaches our registers, and a port's setup and hold are judged against
the same tree on both sides. Synthesis reads a virtual clock that way by
itself. The router would count the delays from the ideal clock edge, which
sets the whole tree against the inputs' hold and the outputs' setup, so a
hook before the clock tree has it give ``clk_ports`` the arrival of our clock
at the registers as source latency from then on (``tools/README.rst``). The
early value is the soonest arrival and the late value the latest, so the
spread of the tree counts against every port. Before the tree is built both
clocks are ideal. On the routed ring stop, for example, the constraints that
the router writes give ``clk_ports`` a source latency of 81 ps early and
147 ps late, so an input whose minimum delay is 30 ps arrives no sooner than
111 ps after the ideal edge.

Setup is timed at the slow corner (``WC``, the kit's SS libraries) and hold
at the fast corner (``BC``, FF). The macros have one Liberty view, which is
read for both corners.

Synthesis
---------

Synthesis builds the netlist for its own estimate of the layout: wires from
a rough placement, a clock tree and buffers at the ports, with factors fitted
to the router. The slack of that estimate is the synthesis figure, and its
criterion is a slack of 0 or more at 3,000 ps. The extracted layout remains
the sign-off.

``make synth`` prints the estimate's slack and its latest path, writes the
paths behind it to ``build/synth/estimate.txt``, and lists them by unit in
``build/synth/estimate_paths.txt``. Beside the estimate it prints the worst
and total negative slack of the synthesis results, labelled as timed before
repair. Those reports (``results.txt``, ``paths.txt``,
``failing_endpoints.txt``) time the same netlist with ideal clocks and wires
by fan-out alone, before the buffering and sizing of layout, and are no
criterion. The target fails when a figure is missing or cannot be read, and
when synthesis found the clock out of reach and built the netlist for a
slower one, which it does when the estimate misses by more than 15%. A
smaller miss is printed as ``missed`` and the target still succeeds, so that
the layout targets can go on.

Measured by ``make synth`` on this version with ``SYNTH_THREADS=3``, as
printed:

.. code-block:: text

   estimate slack 3 ps at 3000 ps, met (the layout estimate, the synthesis figure)
   estimate latest path g_ring[0].g_present.u_snoop_engine.u_pipe.s1_addr[6]$_DFF_PN0_/QN to u_mshr_file.g_entry[0].u_entry.view_q[2]$_DFF_PN0_/D, depth 75 cells, slack 2.8 ps, paths in build/synth/estimate.txt
   ideal-clock slack -943.0 ps, total -6673 ns, timed before repair
   cells 380291, registers 62297, area 157442.8 um2

The run took 15 minutes 22 seconds on the shared machine at a load of about
100 on 8 cores, with 232 s of CPU time by the synthesis tool's own count and
a peak of 2.2 GB. A run with the same result at a lighter load took 5 minutes
10 seconds. With the port delays still counted from the ideal edge, an
earlier run of the same RTL met the clock with 28 ps to spare, its latest
path running from the evict unit's ``entry_q`` into an MSHR entry's
``view_q``. The ideal-clock figures of that run were -686 ps and -6,182 ns.

Deep paths
----------

The estimate report of ``make synth`` holds the four latest paths of each
kind (port to port, port to register, register to port, register to
register). The table gives the latest path for each pair of units that
appears there, from the run above. The depth counts the cells after the
start (the launching register or the port's driver), with the buffers that
the estimate leaves to layout.

.. list-table::
   :header-rows: 1

   * - start unit
     - end unit
     - slack (ps)
     - depth (cells)
     - from, to
   * - snoop engine of ring 0
     - MSHR file
     - 2.8
     - 75
     - ``u_pipe.s1_addr[6]``, ``g_entry[0].u_entry.view_q[2]``
   * - ring request input
     - data array
     - 67.1
     - 44
     - ``ring_req_i[45]``, ``wd_in[26]`` of a ``fakeram7_256x256`` in bank 2
   * - ring request input
     - core port
     - 72.0
     - 45
     - ``ring_req_i[45]``, ``u_hit_pipe.s1_q[41]``
   * - L1 request input
     - L1 request ready output
     - 78.3
     - 11
     - ``core_req_i[24]``, ``core_req_ready_o``
   * - ring stop of ring 1
     - ring data output
     - 825.7
     - 3
     - ``data_late_q``, ``ring_data_o[682]``

All four register-to-register paths of the report end in the view registers
of MSHR entry 0, and all four port-to-register paths start at
``ring_req_i[45]``. Every other pair of units, and every path that starts
or ends in the tag array, the evict unit or the registers, has more slack
than the fourth path of its kind: 34.8 ps between registers, 75.6 ps from an
input to a register, 259.9 ps from an input to an output and 827.6 ps from a
register to an output. The report gives no more than four paths of a kind,
so it does not rank those units further.

The flow's settings
-------------------

``syn/config.mk`` keeps the flow's defaults apart from these:

.. list-table::
   :header-rows: 1

   * - setting
     - value
     - reason
   * - ``CORE_UTILIZATION``
     - 45
     - the macros and 18,000 tie cells need room beside the logic
   * - ``CORE_UTILIZATION`` of a unit
     - 20 (``UNIT_UTILIZATION``)
     - a unit's die is sized by its ports (the ring stop has 4,629 pins)
   * - ``PLACE_PINS_ARGS``
     - ``-min_distance 1 -min_distance_in_tracks``
     - pins may take every track, for the same reason
   * - ``MACRO_PLACE_HALO``
     - 2 2
     - the kit's recommendation for its macros
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the macros have no GDS
   * - ``REMOVE_ABC_BUFFERS``
     - 1
     - the floorplan's setup repair is skipped, because the netlist is
       already sized by synthesis
   * - ``TNS_END_PERCENT``, ``SKIP_LAST_GASP``, ``SKIP_INCREMENTAL_REPAIR``
     - 10, 1, 1
     - setup repair is bounded, because the RTL misses the period at
       synthesis and an unbounded repair runs for hours
   * - ``HOLD_SLACK_MARGIN``
     - 10 ps
     - a little margin for the routed wires at the fast corner

Four hooks are used. ``syn/data_pins_only.tcl`` turns the recovery and
removal checks off in the floorplan and global placement steps, because the
synchronized reset drives some 48,000 flops unbuffered until the resize step
buffers it and would otherwise lead every repair. The checks are on again from
the resize step on, and at sign-off. ``syn/layout_summary.tcl`` runs after the
final report and writes ``6_layout_summary.rpt``: whether every net is
routed, the cell area, the die size, and the worst setup and hold slack at
each corner with the extracted parasitics. Before the clock tree, the hook
in ``tools/`` has the port clock follow the tree (section Constraints).
After it, ``syn/hold_repair.tcl`` runs hold repair again without the flow's
cap of a fifth of the design in buffers, which the ports of the ring stop
outgrew.

Running it
----------

``make pnr`` synthesizes the 16-set build into ``build/pnr/synth``, runs the
flow in ``build/pnr/flow`` with ``NUM_CORES=4``, and prints the table of
``syn/pnr_report.py``. The script reads the summary above and the router's
DRC report, and fails if a section is missing. ``make pnr-unit UNIT=ring``
does the same for one unit at full size (the names are those of
``make lint``'s units) in ``build/pnr_ring``. ``make equiv`` proves the routed
16-set netlist equal to its RTL, and ``make equiv UNIT=ring`` a unit's.
``make gates`` runs a top-level test on the full-size netlist of
``make synth``. None of these runs in CI.

Results
-------

The pass criteria are: every net routed, no DRC violation from the router,
and no negative setup slack at ``WC`` or hold slack at ``BC`` at 333 MHz.

The 16-set build has not been laid out cleanly. The first two attempts ran
on a machine shared with seven other jobs, at a load of 60 to 100 on 8 cores.
The third ran ``make pnr`` with 4 cores on the RTL of this version, whose
synthesis gives 282,641 cells and a worst slack of -492 ps timed with ideal
clocks before repair.

.. list-table::
   :header-rows: 1

   * - attempt
     - where it ended
     - best figures
   * - 1
     - stopped by hand in the floorplan step after 6 minutes, because the
       floorplan's setup repair was working on the reset's recovery checks at
       -25,404 ps. The recovery hook and ``REMOVE_ABC_BUFFERS`` came from this.
     - none
   * - 2
     - global placement (``3_3_place_gp``), ended by the kernel's
       out-of-memory killer (signal 9) after 16 minutes in that step and 45
       minutes in the flow, at a peak of 2.5 GB, when the machine ran out of
       memory
     - floorplan: die 350 x 350 um, cell area 54,100 um2 (40,527 um2 of
       standard cells and 13,572 um2 of macros), utilization 45%. The
       floorplan's timing (setup -52,320 ps, hold -49.6 ps) is before
       placement and buffering and says nothing about the layout.
   * - 3
     - the final report (``6_report``), after 54 minutes: detailed routing
       left 428 violations (106 shorts, 164 metal spacing, 95 and 50 end of
       line, 5 cut spacing, 6 dead ends, 2 corner spacing), and extraction
       refused the layout with 125 faults, so there is no sign-off timing
       and ``syn/pnr_report.py`` fails on the missing summary
     - after global route at ``WC``: setup -103.9 ps, hold -609.0 ps; cell
       area 65,389 um2 (51,817 um2 of standard cells, 13,572 um2 of macros)
       on the 350 x 350 um die

To have the flow, its hooks and the table script tried end to end on a
block that fits the machine's present load, one unit at full size is laid out
as well. The ring stop (``tst_ring_stop``, 7,214 cells, estimate slack 15 ps
at synthesis) was chosen because it holds the ring inputs and outputs.

.. list-table::
   :header-rows: 1

   * - attempt
     - where it ended
   * - 1
     - pin placement (``3_2_place_iop``): 4,629 pins found 1,980 places on a
       196 um perimeter at 45% utilization. ``UNIT_UTILIZATION`` and
       ``PLACE_PINS_ARGS`` came from this.
   * - 2
     - the end, GDS included, with the port delays counted from the ideal
       edge: setup met, hold -143.0 ps at ``WC`` and -106.8 ps at ``BC``. The
       worst hold path ran from ``ring_data_i[260]`` through its port buffer
       into a take register whose clock came about 120 ps late through the
       tree.
   * - 3
     - the end, with the port clock following the tree: hold -93.2 ps at
       ``WC`` and -88.1 ps at ``BC``, setup 18.7 ps at ``WC``. Hold repair
       found 2,615 ports' paths short and stopped at its cap of a fifth of the
       design (2,441 buffers), because each path needs some 90 ps: the 60 ps
       uncertainty, the tree's spread of about 65 ps and the register's hold
       time, against the 30 ps minimum input delay and the port buffer.
       ``syn/hold_repair.tcl`` came from this.
   * - 4
     - the end, met (table below)

The last attempt was measured by ``make pnr-unit UNIT=ring`` with
``PNR_CORES=3`` on this version, in 5 minutes 17 seconds of wall time at a
load of about 70 on 8 cores. The table is the script's own:

.. code-block:: text

   | layout | routed | DRC | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | cell area (um2) | die (um) | runtime (min) | met |
   | ------ | ------ | --- | ------------- | ------------ | ------------- | ------------ | --------------- | -------- | ------------- | --- |
   | ring   | yes    | 0   | 1.9           | 5.4          | 465.1         | 2.5          | 2,435           | 71 x 71  | 3             | yes |

Every net is routed, the router reports no violation, and setup and hold are
met at both corners with no exception in the SDC. Hold is met by padding.
The second hold repair added 12,444 buffers to the 2,441 of the first, and
the cell area grew from 1,433 um2 in attempt 3 to 2,435 um2. The setup slack
at ``WC`` fell from 18.7 ps to 1.9 ps. The worst setup path now runs from
``ring_data_i[549]`` into a data register through three buffers that hold
repair put before that register for its short paths.

Equivalence
-----------

``make equiv`` writes a flat reference of the RTL with the synthesis tool,
copies the routed netlist and the synthesis stages beside it, and runs the
equivalence job in ``tools/``. The job compares the two with the tap,
filler and decap cells left out, and treats the reference's one constant x as
free to take either value, because synthesis was free to choose it. Only a
proof of equivalence is a pass.

With no routed 16-set netlist, the job has so far been run on synthesized
netlists, which are the flow's input:

.. list-table::
   :header-rows: 1

   * - netlist
     - command
     - result
     - wall time
   * - routed 16-set build
     - ``make equiv``
     - not run, no routed netlist
     -
   * - synthesized 16-set build (284,419 cells)
     - the job of ``make equiv``, by hand
     - exit 2 (no answer): the checker was ended by the out-of-memory killer
       after 2,476 s of search
     - 41 min 53 s
   * - synthesized ring stop (7,279 cells)
     - ``make equiv UNIT=ring EQUIV_NETLIST=build/pnr_ring/synth/tst_ring_stop.v``
     - equivalent, exit 0 (the checker's own certificate was accepted)
     - 3 min 46 s
   * - routed ring stop, port clock on the tree, 14,890 hold buffers
       (attempt 4 above)
     - ``make equiv UNIT=ring``
     - equivalent, exit 0
     - 13 s

Gate-level simulation
---------------------

``make gates`` runs one test of the one-agent directed set (``read_miss`` by
default, ``GATE_TEST`` picks another) on the full-size netlist of
``make synth`` in the second simulator, with the kit's cell models and no
timing. The bench in ``dv/gate/`` is the top-level testbench with a 16-stop
ring in the default configuration and the agent at stop 0, because the
netlist is built for that configuration only. ``dv/gate/tst_l2c.sv`` stands in
for the RTL top around the netlist, and ``dv/gate/tst_gate_macros.sv`` holds
behavioural models of the RAM macros, which the kit does not ship. A one-port
model leaves its output unknown after a write, so the wrappers' hold of the
last read word is exercised.

The simulator starts every flop and RAM word unknown. From the first clock
after ``rst_ni`` is released, the stand-in checks on every falling edge that
the valids, readies, ``irq_o`` and the APB outputs are known, and reports an
error otherwise. The eviction cover monitors of the testbench look inside the
RTL and are left out of gate-level runs (``TST_GATE_LEVEL``).

Measured by ``make gates`` on the netlist of ``make synth`` (376,597 cells),
seed 1:

.. list-table::
   :header-rows: 1

   * - test
     - result
     - cycles checked after reset
     - control outputs unknown
     - wall time
   * - ``read_miss``
     - TEST PASSED
     - 890
     - none
     - 49 s
   * - ``hit_latency`` (8 cycles on all three hits)
     - TEST PASSED
     - 1,068
     - none
     - 53 s

To see that the check can fail, a copy of the stand-in with a constant x among
the watched outputs was run once by hand. The simulator reported the error on
the first cycle after reset and exited 1.
