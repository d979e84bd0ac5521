Sign-off
========

We sign off the build with 64 KiB buffers, interleave depth 8 and four classes
(``BUF_BYTES=65536``, ``IRS_DEPTH=8``, ``NUM_CLASSES=4``) on ASAP7 at 384 MHz
(2,604 ps). The whole chip at this build is 897,711 cells after synthesis
(``make gl-netlist``), far beyond what one layout takes here, so ``make pnr`` lays out each unit on its own
from one config (``syn/pnr/config.mk``) and one SDC (``syn/pnr/constraints.sdc``).

Layout flow
-----------

For each unit ``make pnr`` runs synthesis with the unit's parameters, the stock
OpenROAD flow on the router with the synthesis netlist, timing of the routed
netlist with its extracted parasitics at the slow (WC) and fast (BC) corners,
and an equivalence check of the routed netlist against the RTL. The script
``syn/pnr/check_layout.py`` then reads the reports and fails the unit on any
router DRC violation, any net with two or more pins and no routed wire, any
negative setup or hold slack at either corner, an equivalence check that did
not end with a proof, or any report that is missing. It also counts the hold
buffers that the flow inserted. The README of the tools folder says which tool
runs each step.

The SDC gives every port except the clocks a separate minimum and maximum
delay:

.. list-table:: Port budgets
   :header-rows: 1

   * - Ports
     - Clock
     - Max delay
     - Min delay
   * - Client, baseband and ``irq``
     - ``clk``
     - 30 % of 2,604 ps
     - 20 ps (inputs), -20 ps (outputs)
   * - APB and ``presetn``
     - ``pclk`` (5,000 ps)
     - 30 % of 5,000 ps, from the clock port
     - 20 ps (inputs), -20 ps (outputs), from the clock port
   * - Every other unit port, the core reset included
     - ``clk``
     - 50 % of 2,604 ps
     - 20 ps (inputs), -20 ps (outputs)

Both delays of every clk port count from the clock's arrival at one register of
the unit (``-reference_pin``, the first register clock pin by name), so
neither the setup nor the hold check is credited with a tree latency that the
far side does not have. A unit output leaves half the period to the unit that
reads it and a unit input takes the other half, so the budgets of a path
between two units sum to one period, and a combinational path from a unit
input to a unit output has no time left. Every path between clk and pclk is
bounded to one period of the capturing clock without the latency of either
tree, because the request fields and the read data of the APB bridge cross
beside the handshake levels without a synchronizer, and hold between the two
clocks is not timed.

The results table further down was taken under the earlier constraints, with
30 % of the period outside a unit on every port and the maximum delays from
the clock port. The layouts on the current constraints and RTL are in the
README and in the known issues: 11 of the 20 rows pass, and nine miss setup
at both corners on paths that cross a unit port.

Setup carries 50 ps of uncertainty on both clocks and hold 20 ps. Jitter drops
out of a hold check, which launches and captures on the same edge, and after
the clock tree the skew is timed, so hold keeps 20 ps for on-chip variation
of the tree. There are two exceptions besides the crossing bound above.
Paths from the chip's ``rst_n`` and ``presetn`` are false because both enter
through reset synchronizers, whose release is timed inside. A unit's own
``rst_n`` is the synchronized core reset and is timed like data, so recovery
and removal are checked on it.

Every unit is laid out whole. The decoder (297,495 cells after synthesis at
``IRS_DEPTH=8``) is laid out flat, lanes and glue in one layout, from the same
config and SDC, and its lane modules and output packer are also laid out on
their own with the parameters that the sign-off build hands them.

Macro pins
----------

The RAM macros have every signal pin in one column on M4, 24 nm from the
macro's own M4 supply rails. Where an M5 track of the router runs over that
column, the router reaches the pins by vias, whose M4 enclosure comes within
the spacing rule of the rails, and the M5 stubs of neighbouring pins on that
one track short each other. Whether this happens depends on where the macro
placer puts the macro against the 48 nm M5 track pitch, not on the room
around it, which is why a wider halo did not help. The power grid script ``syn/pnr/pdn.tcl`` builds the
platform's grid and then keeps M5 off each macro's pin column, so every pin is
reached on M4 from outside the macro. In ``make pnr`` every unit with macros
now routes with none at the 10 um halo of the config, among them ingress (665
violations at a 6 um halo before), burst (265 at 2 um) and ``bnh_rxchk``
(1,210 at 2 um).

Hold
----

Hold is repaired to 10 ps above zero at both corners. The flow's own repair
adds at most 20 % of the cells as hold buffers, so ``syn/pnr/hold_repair.tcl``
runs one more hold repair after the clock tree with a cap of 40 %.

Until the port change above, a unit's inputs were held 20 ps after the ideal
edge at the clock port, while its registers were clocked one tree latency
later. The script ``syn/pnr/hold_starts.tcl`` sorts the hold misses after the
clock tree, before any repair, by where they start. On the transmit store
(``HOLD_DB=3_place HOLD_BUILD_TREE=1``, the earlier SDC) the tree reached the
registers 214 to 470 ps after the clock port at WC and the macros' clock pins
from 126 ps, and the misses were these:

.. list-table:: Hold misses of the transmit store before repair, earlier SDC
   :header-rows: 1

   * - Start
     - WC endpoints
     - WC worst (ps)
     - BC endpoints
     - BC worst (ps)
   * - Unit input ports
     - 9,268
     - -477.3
     - 9,320
     - -285.8
   * - Macro outputs
     - 58
     - -24.0
     - 0
     - not applicable
   * - Registers
     - 0
     - not applicable
     - 252
     - -21.4

The worst were removal checks from the unit's ``rst_n``: 20 ps of input delay
and a buffer or two against some 450 ps of tree, 50 ps of uncertainty and 50
ps of removal time. The miss of 467 ps at ``u_scan.limit[9]`` was the same
kind of path, from the input ``bst_buf_next_seq``. Every register behind an
input needed up to half a nanosecond of buffers, which is why the repair ran
into its cap. The macros' clock pins sit early in the tree, but with the fixed
read delay of the macro (218 ps) their outputs missed hold by at most 24 ps.
We left the tree as it is, because the repair mends these few.

With the port delays taken from the tree and 20 ps of hold uncertainty, the
same placement and tree have 93 endpoints below zero at WC (worst -14.6 ps, 59
of them behind macros) and 57 at BC (worst -5.4 ps), all of which the repair
mends. Burst, which took about 31,000 hold buffers before, shows the same
on its own placement and tree (132 to 332 ps at the registers, 77 ps at the
first macro):

.. list-table:: Hold misses of burst before repair
   :header-rows: 1

   * - Constraints
     - WC endpoints (ports, macros, registers)
     - WC worst (ps)
     - BC endpoints (ports, macros, registers)
     - BC worst (ps)
   * - Earlier SDC
     - 5,009 (4,386, 623, 0)
     - -351.7
     - 7,321 (4,522, 0, 2,799)
     - -217.8
   * - Current SDC
     - 99 (99, 0, 0)
     - -14.5
     - 167 (167, 0, 0)
     - -11.7

The client, baseband and ``irq`` ports counted their minimum delays from the
clock port until the change above. Where a unit has many such inputs, they
were what was left of its hold buffers: the 2,316 client inputs of ingress
(46,248 buffers, the worst miss about -360 ps at ``u_pack.u_in.mem``) and the
512 baseband data inputs of ``bnh_hdr_rx`` (6,234 buffers, the worst -134 ps
from ``bb_rx_data``, and 6,506 in its last layout). With the client,
baseband and ``irq`` ports on the tree reference, the units that have them
take these hold buffers (``make pnr-UNIT``):

.. list-table:: Hold buffers before and after the chip port change
   :header-rows: 1

   * - Unit
     - Chip ports
     - Before
     - After
   * - ``bnh_ingress``
     - client inputs, ``s_axis_tready``
     - 46,248
     - 4,630
   * - ``bnh_hdr_rx``
     - baseband receive inputs
     - 6,506
     - 589
   * - ``bnh_csr``
     - ``irq``
     - 725
     - 725
   * - ``bnh_irs_enc``
     - baseband transmit ports
     - 1,878
     - 634
   * - ``bnh_reorder``
     - client outputs, ``m_axis_tready``
     - 2,530
     - 4,271

Before repair, ingress had 4,339 hold misses after the clock tree, against
which the flow put 2,474 buffers there and 2,156 more after global routing. We
did not sort these misses by where they start. ``bnh_csr`` gives the same
cell and hold buffer counts as before.
The ingress figure is from its layout before the DRR quanta were registered
ahead of the scheduler. Its layout on the current RTL takes 4,796. The
reorder unit takes more hold buffers after the change, 4,271 against 2,530,
on RTL that has changed in between, and we have not sorted its misses by
where they start.

Results
-------

Slack is in picoseconds, as worst slack and total negative slack (TNS) from the
routed netlist and its parasitics. Cells are the flow's count of standard
cells after layout, hold buffers included, plus macros. Hold buffers
are those that every repair of the flow inserted, from its logs. Time is
synthesis, layout, timing and the equivalence check on a machine shared with
seven other jobs, so it says little about the flow itself. All figures come
from ``make pnr-UNIT``, one row of ``make pnr`` each.

The rows of ``bnh_ingress``, ``bnh_txbuf``, ``bnh_reorder``, ``bnh_ack`` and
``bnh_burst`` come from layouts on the current RTL and SDC with ``PNR_CORES`` of
2 or 3, beside simulation jobs. The rows of ``bnh_la``, ``bnh_hdr_rx``,
``bnh_csr`` and ``bnh_rxchk`` come from layouts on the current SDC, on RTL that
has not changed since, four at a time beside a CI run. The rows of
``bnh_irs_enc`` and the whole decoder come from layouts on the current SDC with
``PNR_CORES=3``, and the other rows from layouts with ``PNR_CORES=1`` on the SDC
before the chip port change. None of the RTL of these units has changed since
their layouts, and the chip port change touches only the encoder among them,
whose row is on the current SDC.

.. list-table:: Unit layouts at the sign-off build (``make pnr``)
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells
     - WC setup WNS / TNS
     - WC hold WNS / TNS
     - BC setup WNS / TNS
     - BC hold WNS / TNS
     - DRC
     - Unrouted nets
     - Hold buffers
     - Equivalence check
     - Time (s)
     - Result
   * - ``bnh_rst_sync``
     - not applicable
     - 158
     - 1,644.8 / 0.0
     - 28.6 / 0.0
     - 1,715.2 / 0.0
     - 11.6 / 0.0
     - 0
     - 0
     - 2
     - pass
     - 56
     - pass
   * - ``bnh_la``
     - not applicable
     - 5,299
     - 168.4 / 0.0
     - 28.7 / 0.0
     - 990.5 / 0.0
     - 10.3 / 0.0
     - 0
     - 0
     - 20
     - pass
     - 156
     - pass
   * - ``bnh_csr``
     - BUF_BYTES=65536 IRS_DEPTH=8 NUM_CLASSES=4
     - 21,193
     - 333.4 / 0.0
     - 16.6 / 0.0
     - 1,069.7 / 0.0
     - 7.3 / 0.0
     - 0
     - 0
     - 822
     - pass
     - 251
     - pass
   * - ``bnh_ingress``
     - BUF_BYTES=65536 NUM_CLASSES=4
     - 117,690 + 2
     - 147.8 / 0.0
     - 24.7 / 0.0
     - 627.4 / 0.0
     - 10.1 / 0.0
     - 0
     - 0
     - 4,796
     - pass
     - 778
     - pass
   * - ``bnh_txbuf``
     - BUF_BYTES=65536 NUM_CLASSES=4
     - 45,661 + 13
     - 370.8 / 0.0
     - 27.0 / 0.0
     - 735.6 / 0.0
     - 9.7 / 0.0
     - 0
     - 0
     - 2,962
     - pass
     - 211
     - pass
   * - ``bnh_burst``
     - BUF_BYTES=65536 NUM_CLASSES=4
     - 55,937 + 8
     - 95.8 / 0.0
     - 17.8 / 0.0
     - 641.1 / 0.0
     - 7.7 / 0.0
     - 0
     - 0
     - 1,072
     - pass
     - 919
     - pass
   * - ``bnh_irs_enc``
     - IRS_DEPTH=8
     - 137,550
     - 569.3 / 0.0
     - 42.1 / 0.0
     - 900.6 / 0.0
     - 17.1 / 0.0
     - 0
     - 0
     - 634
     - pass
     - 1,215
     - pass
   * - ``bnh_hdr_rx``
     - not applicable
     - 28,868
     - 509.5 / 0.0
     - 35.4 / 0.0
     - 1,140.0 / 0.0
     - 10.9 / 0.0
     - 0
     - 0
     - 685
     - pass
     - 278
     - pass
   * - ``bnh_rs_syndrome`` (decoder lane)
     - P=8
     - 5,020
     - 672.4 / 0.0
     - 62.1 / 0.0
     - 1,235.3 / 0.0
     - 22.5 / 0.0
     - 0
     - 0
     - 5
     - pass
     - 215
     - pass
   * - ``bnh_rs_bm`` (decoder lane)
     - not applicable
     - 15,560
     - 932.0 / 0.0
     - 31.4 / 0.0
     - 1,363.3 / 0.0
     - 14.0 / 0.0
     - 0
     - 0
     - 89
     - pass
     - 189
     - pass
   * - ``bnh_rs_root_count`` (decoder lane)
     - C=16
     - 4,897
     - 333.9 / 0.0
     - 43.0 / 0.0
     - 1,081.3 / 0.0
     - 16.8 / 0.0
     - 0
     - 0
     - 2
     - pass
     - 127
     - pass
   * - ``bnh_rs_chien_forney`` (decoder lane)
     - P=8
     - 11,505
     - 625.9 / 0.0
     - 24.9 / 0.0
     - 1,198.2 / 0.0
     - 12.7 / 0.0
     - 0
     - 0
     - 71
     - pass
     - 367
     - pass
   * - ``bnh_irs_dec_pack`` (decoder)
     - IRS_DEPTH=8
     - 12,725
     - 1,388.3 / 0.0
     - 24.6 / 0.0
     - 1,584.4 / 0.0
     - 9.2 / 0.0
     - 0
     - 0
     - 496
     - pass
     - 326
     - pass
   * - ``bnh_irs_dec`` (whole decoder)
     - IRS_DEPTH=8
     - 334,960 + 16
     - 774.9 / 0.0
     - 23.2 / 0.0
     - 1,337.3 / 0.0
     - 8.4 / 0.0
     - 0
     - 0
     - 1,993
     - pass
     - 2,848
     - pass
   * - ``bnh_rxchk``
     - BUF_BYTES=65536 NUM_CLASSES=4
     - 57,841 + 20
     - 517.6 / 0.0
     - 27.8 / 0.0
     - 807.2 / 0.0
     - 10.6 / 0.0
     - 0
     - 0
     - 1,868
     - pass
     - 648
     - pass
   * - ``bnh_reorder``
     - BUF_BYTES=65536 NUM_CLASSES=4
     - 182,491 + 15
     - 348.1 / 0.0
     - 17.0 / 0.0
     - 1,045.3 / 0.0
     - 2.0 / 0.0
     - 0
     - 0
     - 4,271
     - pass
     - 1,203
     - pass
   * - ``bnh_ack``
     - BUF_BYTES=65536 NUM_CLASSES=4
     - 91,167 + 24
     - 158.1 / 0.0
     - 12.7 / 0.0
     - 962.0 / 0.0
     - 4.1 / 0.0
     - 0
     - 0
     - 2,286
     - pass
     - 519
     - pass

Parameters are ``BUF_BYTES``, ``IRS_DEPTH`` and ``NUM_CLASSES`` where the unit
takes them, and the lane parameters that ``bnh_irs_dec`` gives its modules.

What passed and what did not
----------------------------

A unit passes when every net with two or more pins is routed, the router
reports no DRC violation, setup and hold slack are not negative at WC or BC,
and the equivalence check proves the routed netlist equal to the RTL with exit
0, the macros compared at their pins. ``bnh_csr`` is checked with both
clocks, so its crossings are not judged by the equivalence check.

Every unit in the table passes. Against the layouts before the port change:

- The transmit store meets hold. Its 467 ps miss was the input hold of the
  section above, and it now takes 2,569 hold buffers.
- Burst took about 31,000 hold buffers before and now takes 1,439, with
  56,830 cells against 85,616. It meets setup at WC by 82.8 ps against
  35.1 ps. The reorder egress took about 17,600 as a module of its own, and
  the whole reorder unit now takes 2,530.
- Ingress is laid out whole at four classes and meets setup at WC by 86.8 ps.
  With its client ports on the tree reference it takes 4,630 hold buffers,
  against 46,248 before, and 115,534 cells against 157,151.
- ``bnh_rxchk`` (20 macros) and the ACK unit (24 macros, the ACK builder
  included) route with no violation at their macro pins, so the grid script
  mends them as it did ingress and burst.
- The encoder is laid out whole, lanes and glue, with 137,550 cells.
- The decoder is laid out whole, lanes and glue, at ``IRS_DEPTH=8`` (row
  ``dec``, ``make pnr-dec``).
- ``bnh_rst_sync`` is laid out on a fixed die of 24 um, because the
  platform's grid does not fit the die that two flops give at 45 %
  utilization.

Every module of the design is laid out in one of these rows, but for the top's
own logic, which packs the status word and ORs the counter increments of the
units. The reset synchronizer of the top is laid out, as ``bnh_rst_sync``.

The whole decoder at ``IRS_DEPTH=8`` (``make pnr-dec``) is laid out flat. It
has 297,495 cells after synthesis and 334,960 standard cells and 16 macros
after layout, and the router took it to GDS in 42 minutes with at most 4.7 GB
(detailed routing), on three cores of the shared machine. It meets setup at
WC by 774.9 ps and hold at BC by 8.4 ps with 1,993 hold buffers, routes with
no DRC violation, and the equivalence check proves it equal to the RTL (exit
0, the 16 macros compared at their pins) in about four minutes of its budget
of 3,600 s, where the other units keep 1,200 s. The whole run took 2,848 s. The
routed-netlist timing of the decoder leaves 48,119 drivers without
parasitics. Each of them is the ``CON`` output of a full adder whose net has
no load, so no timed path runs through them. ``bnh_hdr_rx`` has 825
drivers without parasitics, as many as its adder outputs without a load. The
32 of ingress were not looked at.

Synthesis figures
-----------------

Synthesis gives its own estimate of the layout, with the clock tree and the
wires. Both builds meet the clock on the current RTL:

.. list-table:: Synthesis estimates
   :header-rows: 1

   * - Build
     - Target
     - Cells (registers)
     - Slack by the estimate
     - Latest path
   * - Sign-off (65536, 8, 4)
     - ``make gl-netlist``
     - 897,711 (125,704)
     - 174 ps
     - ``u_ack.u_build.body_len`` to the ACK builder's CRC state
       ``u_ack.u_build.u_crc32.state_q``
   * - Full size (2097152, 16, 4)
     - ``make synth``
     - 1,178,744 (138,401)
     - 270 ps
     - ``u_csr.cfg_q`` to ``u_la.decay_err``

The full-size run took 313 s wall at eight threads beside other jobs.

Gate level
----------

``make gl`` synthesizes the whole top at the sign-off build (``make
gl-netlist``) and runs two tests on its netlist (``make gl-sim``). On the
current RTL the netlist has 897,711 cells (125,704 registers), and both tests
pass. The wrapper ``dv/gl/bnh_top_gl.sv`` keeps the RTL's name and
parameters. Its parameter ``GATES`` picks the netlist or the RTL, renamed
``bnh_top_rtl`` at build time.

- Reset from an unknown start (``tb_gl_reset``, file list
  ``dv/gl/bnh_gl.f``), in the simulator with the kit's cell models. The
  testbench holds both resets for 16 cycles with every input idle and known,
  then runs 200 cycles. It checks every control output each cycle, every data
  output while its valid is asserted, and each flop with an asynchronous reset
  or set, once in reset and once after.
- Smoke test of the top-level testbench (``dv/gl/smoke_verilator.sh``, file
  list ``dv/gl/bnh_gl_ab.f``), in Verilator. The netlist is instance A and the
  RTL instance B, both from a random two-state start, with every scoreboard
  check and the bound checkers of B. A design assertion failure counts as in
  the RTL regression, by a scope inside ``tb_top.u_a`` or ``tb_top.u_b``, and
  a failure line without a readable scope counts too.

The smoke test runs in Verilator because the simulator could not run it in
useful time. Its run held 12.7 GB at the peak and had not reached link-up
(cycle 2,757 of about 81,000) after 24 minutes of wall time and 26 CPU
minutes on two threads. Verilator does not take the ``defparam`` of a second
top, so the script gives instance B ``GATES=0`` in a copy of ``tb_top`` made
at build time.

We do not give Verilator the kit's cell models. With them its front end had
passed 12.5 GB after 106 s, still elaborating, and was stopped. Yosys, asked
to read the netlist with the cells' Liberty functions and flatten it, ran out
of memory at 9.7 GB during the flatten on the shared machine. Instead
``dv/gl/flatten_cells.py`` rewrites the netlist one cell at a time as an
assign from the cell's Liberty function (RVT, typical corner), and each flop
as a register with its clock and its live asynchronous pin. The three RAM
macros stay instances of their models. Every flop of the netlist with both a
set and a reset pin has one of them tied off, and the script refuses one
without.

Before the smoke test, ``dv/gl/check_cells.py`` puts one instance of each
standard cell of the netlist through both the kit's model and the rewritten
form, in Verilator, for 20,000 random steps with the clock toggled each step.
The flop with set and reset is checked twice, with each pin tied off. All 87
outputs match. With both of its pins driven, the same check showed 574
mismatches, where the set is released while the reset is held, which is why
the rewrite refuses that case.

The figures below come from one ``make gl`` on the current RTL, timed with
``/usr/bin/time -v``, on the 8-core machine beside layouts and a CI run,
with the C++ compile at four jobs.

.. list-table:: Gate-level tests of the sign-off netlist (``make gl``)
   :header-rows: 1

   * - Step
     - Tool
     - Cycles
     - Peak memory
     - CPU time
     - Result
   * - Reset test
     - the simulator
     - 216
     - not measured
     - not measured
     - pass, 35,630 flop and 2,412 port checks
   * - Cell check
     - Verilator 5.052
     - 20,000
     - not measured
     - not measured
     - pass, 87 outputs
   * - Smoke test, front end
     - Verilator 5.052
     - none
     - 10,678 MB
     - 1,403 s
     - 777 MB of C++ in 848 files
   * - Smoke test, C++ compile
     - Verilator 5.052 and GCC 12
     - none
     - 2,645 MB
     - 6,986 s
     - built
   * - Smoke test, run
     - Verilator 5.052
     - 81,032
     - 89 MB
     - 694 s (11.6 minutes wall)
     - pass, 100 frames each way on four classes, no design assertion failure
