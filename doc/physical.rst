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

We lay out the full-size agent, ``tst_l2c`` in its default configuration,
because that is the block that goes on the chip. Its data array is 32
``fakeram7_256x256`` macros and its tag copies 52 ``fakeregfile_128x64``,
84 macros in all. Synthesis for the layout keeps the units as modules of
their own (``tools/synth_kept.tcl``), so that the routed netlist can be
proved equal to the RTL one unit at a time (section Equivalence). Each unit
is still built where it stands, with the timing of the whole design. The
kept units are the ring stop and snoop engine of each ring, the tag array,
the data array, the MSHR file, the core port, the eviction unit and the
register block. The glue between them (the reset synchronizer, the error and
event gathering) stays in the top module. Both netlists below were
synthesized from this version's RTL under the port budgets of section
Constraints. Attempt 5 of section Results ran on the kept-unit netlist
below, attempt 4 on one of 410,093 cells from the RTL before this version's
writeback repairs, attempt 3 on one of 412,461 cells and attempts 1 and 2 on
one of 394,893 cells.

.. list-table::
   :header-rows: 1

   * - netlist
     - cells
     - registers
     - area (um2)
     - slack by synthesis's layout estimate
   * - flat, ``make synth``
     - 434,334
     - 64,311
     - 164,646
     - +23 ps
   * - units kept, ``make pnr``
     - 448,500
     - 63,879
     - 165,697
     - +3 ps

The 16-set build (``BuildSmall``: two rings, the exclusive grant, 16 sets,
16 MSHRs, 282,641 cells with its tag arrays in flops) stays as
``make pnr-small``, a flat layout of the same flow. It is not part of the
release criteria.

Constraints
-----------

Every port has a budget that closes over one link. The agent talks to three
neighbours on the same 3,000 ps clock: the next stop on each ring, which is
another agent built from this netlist, the L1 of its core, and the APB bridge
and interrupt controller. A path between two blocks starts at a flop of the
sender, crosses the wire between them and ends at a flop of the receiver, so
it has one cycle less the 60 ps uncertainty, 2,940 ps, for the sender's
launch share, the wire and the receiver's capture share. An input's maximum
delay is therefore the sender's launch share plus the wire, and an output's
maximum delay is the wire plus the receiver's capture share. Over one link the
sender's output delay and the receiver's input delay add up to 2,940 ps plus
the wire.

.. list-table::
   :header-rows: 1

   * - link
     - sender's launch share (ps)
     - wire (ps)
     - receiver's capture share (ps)
   * - ring, one stop to the next
     - 840
     - 150
     - 1,950
   * - L1 to L2
     - 500
     - 100
     - 2,340
   * - L2 to L1
     - 1,600
     - 100
     - 1,240
   * - APB bridge to L2
     - 500
     - 300
     - 2,140
   * - L2 to APB bridge and interrupt controller
     - 1,400
     - 300
     - 1,240

On the ring both ends are this block, so the ring output budget and the ring
input budget are fixed together. The take decisions of a stop need most of
the cycle after a message arrives (a third of it has been the input budget
since the first synthesis, and the ring stop alone met it by 1.9 ps in its
fourth layout), so the input keeps 990 ps and the outputs get what is left. For
example, a stop must have ``ring_data_o`` at its pin 840 ps after its clock
edge. The wire brings it to the next stop at 990 ps, which is where that
stop's input delay puts it, and its take decision then has 1,950 ps before
the setup of its flops.

The L1, the APB bridge and the interrupt controller are assumed to drive
their outputs from flops within 500 ps of the edge and to capture ours with
up to 1,240 ps of logic before their flops. The L1 sits beside the agent, and
the bridge and interrupt controller are allowed 300 ps of wire because they
serve the whole chip. The chip's floorplan must keep each wire within its
share, and the L1 must meet the same figures in its own constraints.

.. list-table::
   :header-rows: 1

   * - ports
     - input max (ps)
     - input min (ps)
     - output max (ps)
     - output min (ps)
   * - ``ring_req_*``, ``ring_tok_*``, ``ring_data_*``
     - 990
     - 30
     - 2,100
     - -20
   * - ``core_*``, ``probe_*``
     - 600
     - 30
     - 1,340
     - -20
   * - ``apb_*``, ``irq_o``
     - 800
     - 30
     - 1,540
     - -20
   * - ``rst_ni``
     - 990
     - 30
     -
     -
   * - ``stop_id_i``
     - false path
     -
     -
     -

The sums over each link are 990 + 2,100 = 3,090 ps on the ring (2,940 ps and
150 ps of wire), 600 + 2,440 and 1,340 + 1,700 towards the L1, and
800 + 2,440 and 1,540 + 1,700 towards the bridge, where 2,440 and 1,700 are
the neighbours' own output and input delays. Before this split every input
and every output had a third of the cycle, which added up to 1,980 ps, so a
sender could take up to 1,950 ps to its ring output while the receiver timed
its ring input from 990 ps. Both blocks met their constraints while the link
between them could miss by 960 ps and the wire.

``rst_ni`` reaches only the two flops of the reset synchronizer and keeps a
third of the cycle, so that their recovery and removal checks stay timed.
``stop_id_i`` is a strap that never changes while the clock runs, which is
the reason for the one false path. A unit laid out alone keeps a third of
the cycle each way at the ports that face other units. The ring stop alone
also has two inputs that are flops at the top and reach the ring outputs
through a gate, ``rst_ni`` from the reset synchronizer and ``data_payload_i``
from the data array's output register, and they get 400 ps.

Hold stays as it was. Every input arrives no sooner than 30 ps after the edge
and every receiver holds its input for 20 ps. A sender's output changes no
sooner than 80 ps after its edge (the 60 ps uncertainty and the 20 ps), which
covers the 30 ps that the receiver assumes with any wire.

The port delays count from a virtual clock, ``clk_ports``, which stands for
the clock at the flops of the neighbouring stops and the L1. We assume those
flops sit on a clock tree like ours in the same corner, so ``clk_ports``
reaches them when our clock reaches our registers, and a port's setup and
hold are judged against the same tree on both sides. Synthesis reads a
virtual clock that way by itself. The router would count the delays from the
ideal clock edge, which sets the whole tree against the inputs' hold and the
outputs' setup, so a hook before the clock tree has it give ``clk_ports`` the
arrival of our clock at the registers as source latency from then on
(``tools/README.rst``). The early value is the soonest arrival and the late
value the latest, so the spread of the tree counts against every port.
Before the tree is built both clocks are ideal.

Setup and hold are timed at the slow corner (``WC``, the kit's SS libraries)
and at the fast corner (``BC``, FF). The macros have one Liberty view, which
is read for both corners. Each corner is timed in a timing mode of its own,
because a clock has one latency in each mode, and the tree at ``BC`` is about
half as deep in time as at ``WC``. With both corners in one mode the latency
of ``clk_ports`` ran from the soonest arrival at ``BC`` to the latest at
``WC``, 95 to 187 ps in the ring stop's attempt 6 (section Ring stop alone).
At ``BC`` an output's hold was then judged against a neighbour whose clock
came about 90 ps after ours, and at ``WC`` an input's hold and an output's
setup against one whose clock came as much before ours, although both blocks
sit in the same corner. ``syn/corner_modes.tcl`` sets up the modes (section
The flow's settings). On
the routed ring stop, for example, the constraints give ``clk_ports`` a
source latency of 145 ps early and 152 ps late at ``WC`` and of 77 ps and
83 ps at ``BC``, so at ``BC`` an input whose minimum delay is 30 ps arrives no
sooner than 107 ps after the ideal edge.

What the budgets ask of the RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Most outputs leave from flops, and the ring output budget of 840 ps is then
easy. Three paths are not plain flop outputs.

* ``ring_data_o`` is a multiplexer in the ring stop between its own output
  register and the data array's output register. A data message placed in
  the cycle before its line leaves the data array takes the line from the
  data array in the next cycle, and ``data_late_q`` selects which. That
  select drives 512 multiplexer bits. Synthesis merges it with the snoop
  pool's ``sent_early_q``, which is the same register, and under the old
  budget, with 473 ps to spare, it built the select's fan-out from two
  ``INVx8`` cells with 226 and 257 loads and slews near 400 ps, which is why
  the output came about 1,477 ps after the edge. Under the new budget
  synthesis builds a tree of four stages, the output comes 383 ps after the
  flop's output, and the path has 66 ps to spare (section Synthesis).
* The valid bit of every ring output is ``rst_ni && valid``, where the ring
  stop's ``rst_ni`` is the synchronized reset that also drives every reset
  pin of the agent. Its arrival at the gate depends on how the layout
  buffers that net of some 48,000 loads. At reset release the gate cannot
  change the output, because the same reset holds the valid flops clear
  until the next edge, but the path is timed in full. The stop's ``act``,
  which qualifies every take and injection, is gated the same way. A
  registered enable in place of ``rst_ni`` (the stop's ``live_q``, reset
  with the stop and set in every cycle after it) was tried and is not used.
  It gives the same outputs from the first clock edge on, but a flop cannot
  keep them low before that edge when the reset is low from time zero with
  no falling edge, and the gate exists for that case. At the top the stop's
  reset is the synchronizer's output, which starts low with no edge whenever
  its flops start at 0, as they can in Verilator runs from a random state.
  All six four-agent ``read_miss`` runs tried that way stopped at the first
  clock edge on the stop's assertion that nothing valid leaves in reset.
* ``core_req_ready_o`` depends on the address of ``core_req_i`` through the
  merge limit, which compares it with the lines of the MSHRs
  (``tst_core_merge_limit``). That path has 600 ps of input delay and
  1,340 ps of output delay around it and 84 ps to spare in synthesis.
  ``core_wb_ready_o`` likewise depends on ``core_wb_i`` and has 131 ps.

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

Measured by ``make synth SYNTH_THREADS=6`` on this version (commit
``0b49f7a``, whose RTL, constraints and flow files are this version's) with
the port budgets of section Constraints, in 2 minutes 18 seconds of wall time and
3.1 GB, as printed:

.. code-block:: text

   estimate slack 23 ps at 3000 ps, met (the layout estimate, the synthesis figure)
   estimate latest path g_ring[1].g_present.u_snoop_engine.u_pipe.s1_addr[1]$_DFF_PN0_/QN to u_mshr_file.g_entry[1].u_entry.view_q[3]$_DFF_PN0_/D, depth 73 cells, slack 22.7 ps, paths in build/synth/estimate.txt
   ideal-clock slack -450.0 ps, total -2328 ns, timed before repair
   cells 434334, registers 64311, area 164645.6 um2

The RTL before this version's writeback repairs gave +19 ps (398,902 cells)
under the same budgets, on a path of the same kind. The synthesis that
``make pnr`` runs with the units kept gave +3 ps, on a path from
``ring_req_i[46]`` into an MSHR entry's view register, 57 cells deep.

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
   * - snoop engine of ring 1
     - MSHR file
     - 22.7
     - 73
     - ``u_pipe.s1_addr[1]``, ``g_entry[1].u_entry.view_q[3]``
   * - L1 writeback input
     - L1 writeback ready output
     - 122.0
     - 8
     - ``core_wb_i[282]``, ``core_wb_ready_o``
   * - L1 request input
     - L1 request ready output
     - 128.4
     - 11
     - ``core_req_i[16]``, ``core_req_ready_o``
   * - ring request input
     - MSHR file
     - 129.6
     - 31
     - ``ring_req_i[1]``, ``g_entry[11].u_entry.busy_match_q``
   * - ring stop of ring 1
     - ring data output
     - 142.8
     - 6
     - ``data_late_q``, ``ring_data_o[725]``
   * - ring request input
     - snoop engine of ring 1
     - 156.9
     - 36
     - ``ring_req_i[43]``, ``u_outq.queued_q[12]``

All four register-to-register paths of the report run from the snoop
engine's stage-1 address into MSHR entry view registers, and all four
register-to-port paths end at ``ring_data_o`` through the late multiplexer.
The report gives no more than four paths of a kind, so it does not rank the
other units further.

The flow's settings
-------------------

``syn/config.mk`` keeps the flow's defaults apart from these:

.. list-table::
   :header-rows: 1

   * - setting
     - value
     - reason
   * - ``OPENROAD_HIERARCHICAL``
     - 1 (0 for ``make pnr-small`` and ``make pnr-unit``)
     - the kept units stay modules with the ports of the RTL through every
       step, for the proof unit by unit
   * - ``CORE_UTILIZATION``
     - 40 (45 for ``make pnr-small``)
     - the macros fill 104,000 um2 of the 158,600 um2 of cells, and with
       their halos they take 60% of the core
   * - ``CORE_UTILIZATION`` of a unit
     - 20 (``UNIT_UTILIZATION``)
     - a unit's die is sized by its ports (the ring stop has 4,629 pins)
   * - ``PLACE_PINS_ARGS``
     - ``-min_distance 1 -min_distance_in_tracks``
     - pins may take every track, for the same reason
   * - ``MACRO_PLACE_HALO``
     - 12 4
     - every pin of a RAM macro lies on M4 along one long edge (523 on a
       data macro, 84 um long) and leaves sideways; global routing overflows
       beside those edges, by 1,307 tracks with 5 5 (attempt 1) and 1,103
       with 12 4 (attempt 2)
   * - ``MACRO_EDGE_CLEARANCE``
     - 25 um
     - the macro fence of ``syn/macro_fence.tcl`` (below) keeps every macro
       this far inside the core, clear of the pins on the die edge
   * - ``CELL_PAD_IN_SITES_GLOBAL_PLACEMENT``, ``CELL_PAD_IN_SITES_DETAIL_PLACEMENT``
     - 1, 1
     - a free site beside every cell eases pin access on the lower metals;
       the standard cells fill only a quarter of the core
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the macros have no GDS
   * - ``HOLD_SLACK_MARGIN``
     - 10 ps
     - a little margin for the routed wires at the fast corner
   * - ``PLATFORM_TCL``
     - ``syn/corner_modes.tcl``
     - one timing mode for each corner, so that the port clock has each
       corner's own latency (section Constraints)

Setup repair runs in full. The bounds that the 16-set build had
(``TNS_END_PERCENT`` 10, ``SKIP_LAST_GASP``, ``SKIP_INCREMENTAL_REPAIR``)
were there because that RTL missed the period by a fifth at synthesis. The
full size now meets it by synthesis's estimate, so they are gone.

Every flop with an asynchronous reset is the kit's ``DFFASRHQNx1``, whose set
input is tied high, so the flow's tie repair gives some 37,000 flops a tie
cell each in the floorplan step. The router merges neighbouring tie cells
again in its first repair, because ``TIE_SEPARATION`` stays at 0.

Six hooks are used. ``syn/corner_modes.tcl`` takes the place of the
platform's ``PLATFORM_TCL``, which it sources, and so runs at the start of
every step before the libraries are read. It reads the libraries of each
corner, defines one mode and one scene for each corner, leaves out the
flow's own ``define_corners``, which would put both corners into one mode,
and reads every SDC of the step into each mode. The constraints that a step
writes are those of one mode, and the next step reads them into both again,
where the port clock follows each corner's tree anew.
``syn/data_pins_only.tcl`` turns the recovery and removal checks off in the
floorplan and global placement steps, because the synchronized reset drives
some 48,000 flops unbuffered until the resize step buffers it and would
otherwise lead every repair. The checks are on again from
the resize step on, and at sign-off. ``syn/macro_fence.tcl`` runs before
macro placement and gives the macro placer a fence ``MACRO_EDGE_CLEARANCE``
inside the core on every side. The placer pushes macros to the edge of its
region, so without the fence they stand against the die edge among the port
pins. ``syn/layout_summary.tcl`` runs after the final report and writes
``6_layout_summary.rpt``: whether every net is routed, the cell area, the die
size, and the worst setup and hold slack at each corner with the extracted
parasitics. Before the clock tree, the hook in ``tools/`` has the port clock
follow the tree (section Constraints). After it, ``syn/hold_repair.tcl`` runs
hold repair again without the flow's cap of a fifth of the design in
buffers, which the ports of the ring stop outgrew.

The fence was tried by running the flow up to macro placement alone, with
``NUM_CORES=2``, on this RTL's netlist with the units kept as synthesized
under the old port budgets. The fence came out as 27.1 to 612.9 um on the 639.9 um die,
and the macro locations read back from the placed database were:

.. list-table::
   :header-rows: 1

   * - macros
     - count
     - nearest die edge (um)
     - farthest from an edge (um)
   * - data array, ``fakeram7_256x256``
     - 32
     - 27.1
     - 126.5
   * - tag copies, ``fakeregfile_128x64``
     - 40
     - 27.3
     - 89.6
   * - outbound queues, ``fakeregfile_128x64``
     - 12
     - 35.4
     - 137.4

The six outbound-queue macros of ring 0 now stand in the lower left corner,
36 to 101 um from the nearest edge, and those of ring 1 near the middle of
the upper edge, 35 to 137 um from it. Attempt 2 had both groups against the
lower edge. Whether that clears the router's M4
violations is for the next full-size layout to show.

The floorplan's setup repair runs as the stock flow has it. Earlier versions
set ``REMOVE_ABC_BUFFERS``, which the flow lists as deprecated. It makes the
floorplan step remove every buffer of synthesis instead of repairing setup.
On the netlist with the units kept, synthesized from this RTL under the old
port budgets, that removed all 7,240 buffers, and the router added 700 weak
tie cells for loads of buffers that went. Timing-driven global placement removes
the same buffers again anyway, because ``GPL_TIMING_DRIVEN`` is on. So the
flag only skipped the floorplan's repair, which was left out because the
first 16-set attempt spent its floorplan step on the reset's recovery checks.
``syn/data_pins_only.tcl`` has since turned those checks off there. On the
same netlist, with the fault of ring unit attempt 5 below in the SDC, the
repair started at -206,617 ps, because synthesis leaves its
large fan-out trees to layout, and ended at +193 ps after two passes that
removed 4,517 buffers, inserted 1,629 and sized 75,658 cells up. The whole
floorplan step took 4 minutes with ``NUM_CORES=2`` at a load of about 70 on
8 cores.

Running it
----------

``make pnr`` synthesizes the full size with the units kept into
``build/pnr/synth``, runs the flow in ``build/pnr/flow`` with
``NUM_CORES=5`` (``PNR_CORES``), and prints the table of
``syn/pnr_report.py``, then writes each step's time and peak memory to
``steps.txt``. The script reads the summary above and the router's DRC
report. It prints the table first and then exits 1 when a section is
missing or a layout is not met (an unrouted net, a DRC violation, or
negative setup or hold slack at either corner), so the target fails on a
miss. ``make pnr-small`` does the same for the 16-set build in
``build/pnr_small``, and ``make pnr-unit UNIT=ring`` for one unit alone (the
names are those of ``make lint``'s units) in ``build/pnr_ring``.
``make equiv`` proves the routed full-size netlist equal to its RTL unit by
unit, and ``make equiv UNIT=ring`` a unit laid out alone. It fails unless
every job exits 0. ``make gates`` runs a top-level test on the full-size
netlist of ``make synth``, or on another full-size netlist given as
``GATE_NETLIST``, and fails unless the test passes with no error and no
unknown control output. None of these runs in CI.

A second call of the flow's make redoes every step unless it is told that
the netlist and SDC it copied are old. To go on from the last finished step
of ``make pnr``, run the flow's make in ``build/pnr/flow`` by hand with
``-o`` and the paths of ``1_2_yosys.v``, ``1_2_yosys.sdc``, ``1_synth.sdc``
and ``1_synth.odb`` in ``results/asap7/tst_l2c/base``.

Results
-------

The pass criteria are: every net routed, no DRC violation from the router,
and no negative setup or hold slack at either corner at 333 MHz on the
extracted layout, as ``syn/pnr_report.py`` checks them.

Full size
~~~~~~~~~

The full size has not been laid out cleanly in five attempts. The best
figures are still those of attempt 3, before the units kept their ports.

Attempt 5 ran ``make pnr PNR_CORES=6 SYNTH_THREADS=6`` on this version's
RTL (commit ``0b49f7a``), with the hook that keeps the units' ports (section Equivalence) and
otherwise the settings of attempt 3, on the kept-unit netlist of 448,500
cells. Synthesis and layout took 71 minutes of wall time, with a peak of
16.9 GB in detailed routing, while a CI run pinned to two cores shared the
machine. Detailed routing ended its 64 passes with 5,164 violations and
unrouted nets, and the flow stopped there, so there is no routed netlist, no
extraction and no sign-off timing. The equivalence and gate-level runs of
this version took the netlist after global route and its repair
(``5_1_grt.odb`` written as Verilog).

.. list-table::
   :header-rows: 1

   * - figure
     - attempt 5
   * - floorplan
     - core 417,598 um2 at 40%
   * - step times (min) and peaks (GB)
     - floorplan 2.6 (5.9), global placement 6.7 (9.1), resizing and
       detailed placement 2.6 (6.9), clock tree 11.1 (11.3), global route
       18.7 (12.9), detailed routing 26.1 (16.9)
   * - clock tree at ``WC``
     - latency 720 to 748 ps, skew 28 ps
   * - setup at ``WC`` after the tree's repair
     - -949 ps, total -11,021 ns
   * - hold after the tree's repair
     - met, with 81,801 hold buffers
   * - global routing overflow
     - 23,075 tracks on 19,196 gcell edges after its congestion passes,
       most of it on M6
   * - setup at ``WC`` after global route and repair
     - -970 ps, total -14,860 ns; the worst path runs from ``ring_req_i``
       into a data macro of bank 3, and ``core_req_i`` to
       ``core_req_ready_o`` misses by 698 ps
   * - hold after global route and repair
     - 1,578 endpoints missed, worst -25 ps at ``BC`` (``core_wb_i`` into
       the writeback buffer) and -20 ps at ``WC`` (a ring stop's
       ``data_q`` to ``ring_data_o``), after 54,162 more buffers
   * - detailed routing
     - 5,164 violations after 64 passes: 1,352 shorts (1,058 on M6), 1,192
       metal spacing (1,046 on M4), 1,251 end of line and keep-out, 255
       opens and the rest cut, corner and area rules. The router named the
       wires over the data macros as the cause.

Keeping the units' ports costs the layout. The clock tree of attempt 4 was
deeper than attempt 3's (757 to 794 ps against 587 to 612), setup after the
tree missed by more in attempt 5 than in any attempt before, and global
routing overflowed about fifteen times as many tracks as in attempt 3. Repair
can no longer move a unit's output buffer next to the unit that reads it, and
the kept-unit netlist has 36,000 more cells than attempt 3's. Closing the
layout needs the RTL staging of the paths from the ring and L1 inputs into
the data macros and into ``core_req_ready_o`` that the section Deep paths
points at, and pin access at the macros.

Attempt 4 ran ``make pnr PNR_CORES=4 SYNTH_THREADS=2`` on the RTL before this
version's writeback repairs, with the same hook, on a kept-unit netlist of
410,093 cells. The machine was shared with simulations and Verilator builds
that held 10 to 15 GB. The kernel's out-of-memory killer ended global
placement after 25 minutes in that step, at 8.0 GB, when all jobs together
held 23.7 of its 24.1 GB. The flow was then run on from the last finished
step with the flow's make and ``-o`` (section Running it), and global
placement took 10 minutes 35 seconds at a peak of 8.2 GB. The clock tree
step, with its repairs, took 43 minutes at a peak of 11.0 GB. It was stopped
in global routing's repair to give the machine to attempt 5.

.. list-table::
   :header-rows: 1

   * - figure
     - attempt 4
   * - floorplan
     - core 405,405 um2 at 40%, 1,759 dead cells removed, 38,854 ``TIEHI``
       and 1,502 ``TIELO`` cells, 1,569 buffers from the setup repair
   * - clock tree at ``WC``
     - latency 757 to 794 ps, skew 37 ps
   * - setup at ``WC`` after the tree's repair
     - -545 ps, total -4,558 ns, 13,996 endpoints, the worst into a data
       macro
   * - hold after the tree's repair
     - met (+1.2 ps), with 96,838 hold buffers, 4,359 of them from
       ``syn/hold_repair.tcl``
   * - global routing overflow
     - 2,498 tracks after its congestion passes
   * - setup at ``WC`` after global route and repair
     - not finished: -625 ps, total -5,610 ns, in the repair's fourth pass
   * - detailed routing, final report
     - not reached

Attempt 3 ran ``make pnr PNR_CORES=6`` on an earlier version's RTL, with the port
budgets, the timing modes per corner, the macro fence and the floorplan's
setup repair described above, on the kept-unit netlist of 412,461 cells. It
took 30 minutes of wall time at a load of about 10 on 8 cores, with a peak of
13.0 GB in detailed routing.

.. list-table::
   :header-rows: 1

   * - figure
     - attempt 3
   * - die, utilization
     - 641 x 641 um, 45% after routing
   * - clock tree at ``WC``
     - latency 587 to 612 ps, skew 26 ps
   * - setup at ``WC`` after the tree's repair
     - -835 ps, total -7,914 ns
   * - hold after the tree's repair
     - met, with about 83,600 hold buffers
   * - global routing overflow
     - 1,533 tracks on 1,500 gcell edges after its repair passes
   * - setup at ``WC`` after global route and repair
     - -627 ps, total -5,675 ns; the worst path runs from ``ring_req_i``
       through the ring stop of ring 1 into a data macro of bank 2, and
       ``core_req_i`` to ``core_req_ready_o`` misses by 432 ps
   * - hold after global route and repair
     - met (+1.6 ps), 14,211 more buffers
   * - detailed routing
     - 1,817 violations when the router stopped after 5 rounds because the
       count no longer fell: 862 metal spacing, 408 and 271 end of line, 180
       corner spacing, 72 cut spacing, 23 shorts and 1 cut short
   * - final report
     - extraction refused the layout (38 nets touch metal of another net),
       so there are no extracted parasitics and no sign-off timing

Of the 1,817 violations, 1,630 are on M4, the macros' pin layer. 1,404 name
nets of the tag array and 524 nets of the snoop engines, and 1,693 lie in
the left 300 um of the die, where the macro placer stood the tag copies'
52 register-file macros. The fence kept the outbound queues' macros off the
lower edge, where attempt 2's violations were, and the congestion moved to
the pin edges of the tag copies. The routed netlist (``6_final.v``) was
written before the report and passes ``make gates`` (section Gate-level
simulation).

The two earlier attempts below ran on the netlist with the units kept
(394,893 cells) of an older version, on the shared machine,
where six other jobs ran simulations, syntheses and layouts beside them.
Attempt 1 used ``make pnr``'s settings and the SDC of this version. It ran
with ``NUM_CORES=5`` at a load average of 15 to 128 on 8 cores (median 74)
for its first 80 minutes and 8 to 40 later. The kernel's out-of-memory
killer ended its global placement twice, after 5 and 3 minutes in that step,
when the machine had 0.2 to 0.9 GB left; the flow was started again from
the last finished step each time, and the step times below count only the
run that finished. Attempt 2 was started beside it with ``NUM_CORES=4``,
once the load had fallen to about 15; a first start with attempt 1's macro
halos was stopped after 5 minutes, when attempt 1's global routing showed
where its overflow lay.

Attempt 2 differs from attempt 1 in two ways. Its macros keep 12 um clear
beside their pin edges and 4 um above and below (``MACRO_PLACE_HALO``
``12 4``), because global routing of attempt 1 found its overflow at the
macros (below). It also takes the port clock of this version's SDC: every
port is timed against a virtual clock that follows our clock tree, and hold
repair after the tree has no buffer cap. Its settings are those of this
version's ``make pnr``.

.. list-table::
   :header-rows: 1

   * - step
     - attempt 1 (min)
     - attempt 1 peak memory (GB)
     - attempt 2 (min)
     - attempt 2 peak memory (GB)
   * - floorplan and macro placement
     - 8.7
     - 2.2
     - 1.8
     - 2.2
   * - global placement
     - 25.1
     - 4.3
     - 4.7
     - 4.2
   * - resizing and detailed placement
     - 7.7
     - 3.0
     - 2.4
     - 3.0
   * - clock tree and its repair
     - 19.8
     - 6.5
     - 11.2
     - 6.5
   * - global route and its repair
     - stopped by hand after 52 minutes with no output after its hold
       repair for 40 minutes, to give the machine's memory to the CI run
     - 9.9
     - 9.2
     - 6.9
   * - detailed routing
     - not reached
     -
     - 17.2, ended with 638 violations
     - 9.9

.. list-table::
   :header-rows: 1

   * - figure
     - attempt 1
     - attempt 2
   * - die
     - 637 x 637 um
     - 637 x 637 um
   * - clock tree at ``WC``
     - latency 469 to 708 ps, skew 239 ps
     - latency 611 to 626 ps, skew 15 ps
   * - setup at ``WC`` after the tree's repair
     - -362 ps, total -3,299 ns, 13,300 endpoints
     - -657 ps, total -5,304 ns, 13,527 endpoints
   * - hold after the tree's repair
     - -702 ps, the repair stopped at its cap after 110,819 buffers
     - met (+0.6 ps), after 133,424 buffers in all: 107,921 before the
       flow's cap and the rest in the hook and the repairs after it
   * - global routing overflow
     - 1,307 tracks on 1,280 gcell edges, 1,019 of 1,223 congested gcells
       within 6 um of a macro
     - 1,103 tracks on 1,095 gcell edges, 1,059 of 1,090 congested gcells
       within 13 um of a macro
   * - setup at ``WC`` after global route and repair
     - -196 ps, total -903 ns, 12,211 endpoints (worst at ``core_req_ready_o``)
     - -542 ps, total -3,988 ns, 13,357 endpoints (worst at a data macro)
   * - hold after global route and repair
     - -700 ps at the ring inputs, 13,283 more buffers
     - met (+1.0 ps), 14,968 more buffers

Global routing of attempt 1 left 1,307 tracks of overflow on 1,280 gcell
edges, 893 of them on M6 and 245 on M4, and 1,019 of the 1,223 congested
gcells lie within 6 um of a macro. The worst lie in the 6 um gaps between
data macros that stand side by side with the pins of one facing the back of
the other, so the 523 pins of each leave through M6 over the next macro.
Twice the gap in attempt 2 moved the overflow but hardly lowered it: its
tightest spot is right at the pin edge of a data macro, so the pins' own
density and the cells crowding the halo's edge count more than the width of
the gap. Pin access at the macros, through a placement blockage beside the
pin edges or macros turned so that no two pin edges share a gap, is what we
would try next.

Detailed routing of attempt 2 ended after its 64 iterations with 638
violations: 254 metal spacing, 187 and 63 end of line, 124 shorts, 8 cut
spacing and 2 corner spacing. 606 of them are on M4, the macros' pin layer,
and all but one lie in the lowest 180 um of the die. 520 lie in its two lower
corners, among the outbound queues' six register-file macros of each ring,
which the macro placer put against the die's lower edge, and most of the
rest between them. Fill and the final report followed, but the final report
(extraction and sign-off timing) was ended before it finished, when the
layout runs were stopped to free the machine for CI, so this attempt has no
extracted timing and ``syn/pnr_report.py`` no summary to read. Keeping the
register-file macros off the die edge, or giving them the wider halo of the
data macros, is what we would try first, and the macro fence of section The
flow's settings does the former for the next attempt.

Setup is limited in two places. The worst internal paths run from the tag
array's snoop write register through the tag compare, the snoop engine's
lookup and the data array's bank select into a data macro's ``ce_in``, across
the units, which the macro placer puts up to 400 um apart. Under this
version's SDC the outputs also lose the clock tree's 470 to 700 ps, and the
inputs miss hold by as much, which is why attempt 2 took the port clock.
Attempt 1's hold repair stopped at the flow's cap because the 60 ps
uncertainty of the SDC also applies to hold, so that every register that
loads straight from another needs a buffer.

16-set build
~~~~~~~~~~~~

The 16-set build was laid out by ``make pnr`` before the full size, with the
settings then in place (``CORE_UTILIZATION`` 45, ``MACRO_PLACE_HALO`` 2 2,
setup repair bounded). It has not been laid out cleanly. The first two
attempts ran on a machine shared with seven other jobs, at a load of 60 to
100 on 8 cores. The third ran with 4 cores on the RTL of that version, whose
synthesis gave worst slack -492 ps at the slow corner and 282,641 cells.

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

Ring stop alone
~~~~~~~~~~~~~~~

To have the flow, its hooks and the table script tried end to end on a
block that fits the machine's present load, one unit at full size is laid out
as well. The ring stop (``tst_ring_stop``, 7,194 cells, estimate slack 25 ps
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
     - the end, met under the old port budgets of a third of the cycle, with
       both corners in one mode: setup +1.9 ps at ``WC`` and +465.1 ps at
       ``BC``, hold +5.4 ps and +2.5 ps, 14,885 hold buffers, 2,435 um2
   * - 5
     - the end, under the new budgets with a fault that gave the ring
       outputs 2,250 ps of output delay instead of 2,100 ps: routed, no DRC
       violation, setup +5.9 ps at ``WC`` and +121.0 ps at ``BC``, hold
       +21.8 ps at ``WC`` and -49.8 ps at ``BC``, not met. The worst hold path
       runs from ``data_payload_i[306]`` through the late multiplexer to
       ``ring_data_o[306]``, a path from port to port that only the unit
       alone has.
   * - 6
     - the clock tree step, under the budgets of section Constraints and
       without ``REMOVE_ABC_BUFFERS``: the flow's hold repair stopped at its
       cap after 2,434 buffers, and ``syn/hold_repair.tcl`` ended with an
       error when it reached its own bound of about one buffer for each cell
       of the design after 12,122 more, with hold still -102.8 ps at
       ``ring_data_o[6]``. Not met.
   * - 7
     - the floorplan step, with the first version of
       ``syn/corner_modes.tcl``, which left the flow's ``CORNERS`` unset. The
       flow's power report then found two scenes and no corner named, and
       stopped.
   * - 8
     - the end, met, with each corner in its own mode and the ring stop's
       valids gated with a registered enable instead of ``rst_ni`` (section
       What the budgets ask of the RTL), which was not kept: setup +72.1 ps
       at ``WC`` and +326.6 ps at ``BC``, hold +52.9 ps and +7.9 ps, 6,943
       hold buffers, 1,821 um2
   * - 9
     - the end, met (table below), with each corner in its own mode

Attempt 6 fell short because of the port clock, not the late multiplexer. With
both corners in one mode, ``clk_ports`` had a latency of 95 ps early and 187
ps late after the tree, while our own tree's arrivals at each corner lay
within about 10 ps of each other. Every output then had to hold until about 90
ps after our tree's arrival at ``BC``, on top of the 60 ps uncertainty and the
receiver's 20 ps, and every input likewise at ``WC``. At the start of the
clock tree step's hold repair, 2,633 ends were short by up to 121.7 ps and by
174,660 ps in all. The late multiplexer was squeezed from both sides, because
the same 90 ps also came off its setup at ``WC``: its path from
``data_payload_i`` to ``ring_data_o`` had to take at least 153 ps at ``BC``
and at most 347 ps at ``WC``, and a chain of hold buffers is about twice as
slow at ``WC``. The kind of buffer was not the limit. With a mode for each
corner, attempt 9 started that repair with 2,606 ends short by up to 35.1 ps
and by 55,655 ps in all, and the same small buffers (``BUFx2``) met hold at
both corners.

Attempt 9 was measured by ``make pnr-unit UNIT=ring PNR_CORES=3`` on the
RTL before this version's repairs, in 1 minute 13 seconds of wall time,
synthesis included, at a load of 10 to 20 on 8 cores. Synthesis gave 7,194 cells with an estimate slack of
25 ps. The table is the script's own:

.. code-block:: text

   | layout | routed | DRC | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | cell area (um2) | die (um) | runtime (min) | peak memory (GB) | met |
   | ------ | ------ | --- | ------------- | ------------ | ------------- | ------------ | --------------- | -------- | ------------- | ---------------- | --- |
   | ring   | yes    | 0   | 52.6          | 51.8         | 307.7         | 7.5          | 1,784           | 71 x 71  | 1             | 0.6              | yes |

Every net is routed, the router reports no violation, and setup and hold are
met at both corners with no exception in the SDC. Hold is met by padding:
the flow's repair in the clock tree step added 2,419 buffers and stopped at
its cap, ``syn/hold_repair.tcl`` added 3,954 and met hold, and the repair
after global routing added 134, 6,507 in all against 14,885 in attempt 4.
The worst setup path runs from ``ring_data_i[536]`` to ``ret_o[29]``, and
the worst hold path at ``BC`` from ``ring_data_i[458]`` into ``data_q[458]``.
The paths of the ring outputs that the RTL section names have, with the
extracted wires:

.. list-table::
   :header-rows: 1

   * - path
     - setup at ``WC`` (ps)
     - hold at ``BC`` (ps)
   * - ``data_payload_i`` to ``ring_data_o`` through the late multiplexer
     - +248.9
     - +10.2
   * - ``data_late_q`` to ``ring_data_o``
     - +283.7
     - +10.2 or more
   * - ``rst_ni`` to the ring valids, with the 400 ps of the unit alone
     - +168.0
     - +54.7

On this version, whose ring stop also reserves its request home slot for an
overdue return and counts only the returns it makes, ``make pnr-unit
UNIT=ring PNR_CORES=2`` gave 7,181 cells with an estimate slack of 15 ps
and met every criterion, and the routed ring stop is equivalent to its RTL
(``make equiv UNIT=ring``, exit 0):

.. code-block:: text

   | layout | routed | DRC | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | cell area (um2) | die (um) | runtime (min) | peak memory (GB) | met |
   | ------ | ------ | --- | ------------- | ------------ | ------------- | ------------ | --------------- | -------- | ------------- | ---------------- | --- |
   | ring   | yes    | 0   | 59.7          | 34.2         | 323.5         | 4.5          | 1,799           | 71 x 71  | 1             | 0.6              | yes |

Equivalence
-----------

A proof of a netlist of this size in one job has not fitted the machine:
that of the flat 16-set build (284,419 cells) was ended by the out-of-memory
killer after 42 minutes with no answer, and the full size was not tried
whole. ``make equiv`` therefore proves the netlist unit by unit, which is why the layout keeps the units as modules
(``tools/equiv_units.py``). There is one job for each unit instance and one
for the top's glue, each in its own folder under ``build/equiv``:

* a unit's reference is its own RTL module, written flat by the synthesis
  tool's reference command with the parameters of its instance (the ring
  stops and snoop engines differ only in ``RING``, the other units take the
  defaults, as the top does). Its candidate is the unit's module in the
  netlist, which is built to keep the ports of the RTL.
* the glue's reference is the top with every unit as a black box. The units
  take type parameters, which a black box of the plain RTL cannot pass on,
  so this reference is written from the RTL as elaborated by the synthesis
  tool with the same modules kept (``elab.sv``). Its candidate is the
  netlist's top module alone, whose unit instances become the same boxes.
  The checker compares the boxes at their pins.

Every job compares with the tap, filler and decap cells left out, takes the
synthesis stages as hints, and treats an x of the reference as free to take
either value, because synthesis was free to choose it. Only exit 0 of every
job is a pass. While the layout ran, each job had 2 threads and an hour.

Two things of the layout change the units' boundaries, and ``make equiv``
allows for both.

* Repair may place a buffer for a unit's output in the top and leave the
  unit's port without a source. Attempt 3 did that to ``apb_prdata_o[25]``
  of the register block, among others, and every unit job was refused
  (exit 3). The router keeps buffers, clock trees and ties on one side of a
  kept module's port when the design holds that setting, which a hook in
  ``tools/`` stores before the floorplan (``tools/README.rst``). The flow
  variable used before had no effect.
* The floorplan step removes dead logic across the modules. It drops the
  drivers of unit outputs that the top never reads (521 bits of each ring
  stop's ``take_tok_o``, for example) and the top's drivers of unit inputs
  that the unit never reads (bits 9 to 33 of the tag array's
  ``core_rd_addr_i``), and the checker refuses such an undriven pin. The
  script lists these pins in ``unread_pins.txt`` and leaves them out. A
  unit's job compares a wrapper of the unit in which the unread outputs
  read 0, the same on both sides, and the glue's job wraps each box so that
  the inputs that its units never read reach it as 0. The unit's own proof
  shows that its compared outputs do not depend on those inputs, so the
  parts still add up to a proof of the whole netlist.

To see that the wrappers hide nothing else, two faults were put by hand into
the jobs of the floorplan's netlist below. Two glue nets that the eviction
unit reads, swapped in the candidate, gave exit 1, and so did an inverter
added on ``probe_valid_o`` of the eviction unit, which the top reads.

The results, each job with 2 threads. The first two rows are of this
version (commit ``0b49f7a``), the others of the RTL before its writeback
repairs:

.. list-table::
   :header-rows: 1

   * - netlist
     - parts
     - result
   * - attempt 5 after global route and its repair (``5_1_grt.odb``
       written as Verilog), in four calls of ``make equiv
       EQUIV_NETLIST=... EQUIV_PARTS=...`` side by side
     - glue, register block, data array, tag array, core port, eviction
       unit, MSHR file, both ring stops
     - equivalent, in 3, 10, 60, 65, 39, 15, 221, 16 and 14 s
   * - the same
     - snoop engines of rings 0 and 1
     - equivalent, in 936 and 694 s. The four calls took 4.4, 4.3, 16.3 and
       12.2 minutes, the largest job 2.4 GB. This is the first netlist on
       which the snoop engines were proved.
   * - synthesized with the units kept (``make equiv
       EQUIV_NETLIST=build/pnr/synth/tst_l2c.v``)
     - glue, register block, data array, tag array, core port, eviction
       unit, MSHR file, both ring stops
     - equivalent, in 3, 11, 84, 100, 40, 15, 484, 36 and 41 s
   * - the same
     - snoop engine 0
     - no answer: stopped by hand after 1,020 s of search, to give the
       layout its memory
   * - the same
     - snoop engine 1
     - not run
   * - after the clock tree and hold repair of attempt 4 (``4_cts.odb``
       written as Verilog)
     - glue, register block, data array, tag array, core port, eviction
       unit, both ring stops
     - equivalent, in 3, 9, 67, 101, 32, 12, 12 and 14 s (MSHR file and
       snoop engines not finished)
   * - placed and resized in attempt 4 (``3_4_place_resized.odb`` written
       as Verilog)
     - glue, register block, data array, tag array, core port, eviction
       unit, MSHR file, both ring stops
     - equivalent, in 9, 12, 94, 111, 47, 27, 708, 27 and 44 s (18 min 48 s
       for the whole call, 1.3 GB)
   * - floorplan of attempt 4 (``2_1_floorplan.odb`` written as Verilog),
       1 thread
     - glue, register block, eviction unit, ring stop of ring 0
     - equivalent
   * - the same, before the unread pins were left out
     - eviction unit, both ring stops, glue
     - refused, exit 3: an unread pin has no source

The earlier checks of smaller netlists still stand:

.. list-table::
   :header-rows: 1

   * - netlist
     - command
     - result
     - wall time
   * - synthesized 16-set build, flat (284,419 cells)
     - the job of ``make equiv``, by hand
     - exit 2 (no answer): the checker was ended by the out-of-memory killer
       after 2,476 s of search
     - 41 min 53 s
   * - synthesized ring stop (7,279 cells)
     - ``make equiv UNIT=ring EQUIV_NETLIST=build/pnr_ring/synth/tst_ring_stop.v``
     - equivalent, exit 0 (the checker's own certificate was accepted)
     - 3 min 46 s
   * - routed ring stop of this version (``make pnr-unit UNIT=ring``)
     - ``make equiv UNIT=ring``
     - equivalent, exit 0
     - 5 s

Gate-level simulation
---------------------

``make gates`` runs one test of the one-agent directed set (``read_miss`` by
default, ``GATE_TEST`` picks another) on a full-size netlist in the second
simulator, with the kit's cell models and no timing. The netlist is that of
``make synth`` unless ``GATE_NETLIST`` names another, such as the one that
``make pnr`` synthesizes with the units kept or the routed one. The bench in
``dv/gate/`` is the top-level testbench with a 16-stop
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

Measured by ``make gates`` on this version's netlists (commit ``0b49f7a``),
seed 1:

.. list-table::
   :header-rows: 1

   * - netlist
     - test
     - result
     - cycles checked after reset
     - control outputs unknown
     - wall time
   * - ``make synth``, flat (434,334 cells)
     - ``read_miss``
     - TEST PASSED
     - 890
     - none
     - 6 s
   * - attempt 5 after global route and its repair, ``5_1_grt.odb``
       written as Verilog (``GATE_NETLIST``)
     - ``read_miss``
     - TEST PASSED
     - 890
     - none
     - 8 s

On the RTL before this version's writeback repairs, the flat netlist of
``make synth`` (398,902 cells) and attempt 4's netlist after the clock tree
passed the same test, and so did the routed netlist of attempt 3.

The earlier version's netlist (376,597 cells) also passed ``hit_latency``
with 8 cycles on all three hits and 1,068 cycles checked; that test was not
run again on this version.

To see that the check can fail, a copy of the stand-in with a constant x among
the watched outputs was run once by hand. The simulator reported the error on
the first cycle after reset and exited 1.
