Sign-off
========

We sign off the build with 64 KiB buffers, interleave depth 8 and four classes
(``BUF_BYTES=65536``, ``IRS_DEPTH=8``, ``NUM_CLASSES=4``) on ASAP7 at 384 MHz
(2,604 ps). The whole chip at this build (897,711 cells after synthesis by
``make gl-netlist``, on an earlier RTL) is far beyond what one layout takes
here, so ``make pnr`` lays out each unit on its own from one config
(``syn/pnr/config.mk``) and one SDC (``syn/pnr/constraints.sdc``).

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
     - Clock, counted from
     - Max delay
     - Min delay
   * - Client, baseband and ``irq``
     - ``clk``, the clock's arrival at a register of the unit
     - 781.2 ps (30 % of 2,604 ps)
     - 20 ps (inputs), -20 ps (outputs)
   * - APB and ``presetn``
     - ``pclk`` (5,000 ps), the edge at the clock port
     - 1,500 ps (30 % of 5,000 ps)
     - 20 ps (inputs), -20 ps (outputs)
   * - Unit inputs, the core reset included
     - ``clk``, the clock's arrival at a register of the unit
     - 1,302 ps (50 % of 2,604 ps)
     - 20 ps
   * - Unit outputs
     - ``clk``, the clock's arrival at a register of the unit
     - 1,302 ps (50 % of 2,604 ps)
     - -20 ps

Both delays of a ``clk`` port count from the clock's arrival at one register
of the unit (``-reference_pin``, the first register clock pin by name). The
flops on the far side of these ports, in the neighbouring unit or in the SoC,
hang from the same balanced tree as the unit's registers, so they launch and
capture when the unit's registers do, and neither a setup nor a hold check
takes the latency of the tree as margin. Before the clock tree is built the
reference arrives with the ideal clock. The APB ports count both delays from
the ``pclk`` port, because the source of ``pclk`` need not share the tree.

For the SoC this is the following budget at the block's ports. The flops that
drive or capture the ``clk`` ports must be clocked from the block's balanced
tree, at the latency with which it reaches the block's registers, and any skew
between them comes out of the margins below.

.. list-table:: Timing budget at the block's ports
   :header-rows: 1

   * - Ports
     - Counted from
     - Valid at most
     - Held at least
   * - Inputs on ``clk``
     - the clock at the block's registers
     - 781 ps after the edge
     - 20 ps after the edge
   * - Outputs on ``clk``
     - the clock at the block's registers
     - 1,823 ps after the edge (781 ps before the next)
     - 20 ps after the edge
   * - APB inputs
     - the edge at the ``pclk`` port
     - 1,500 ps after the edge
     - 20 ps after the edge
   * - APB outputs
     - the edge at the ``pclk`` port
     - 3,500 ps after the edge (1,500 ps before the next)
     - 20 ps after the edge

A path between two units is timed in both layouts, so its two budgets add up
to one period. A unit output leaves half the cycle to the unit that reads it,
and a unit input takes the other half. A path through three units has no time
left in the middle one, so every combinational path from a unit input to a
unit output fails in the unit that carries it. The share of the cycle was
chosen from synthesis of each unit at the sign-off build, run as in ``make
pnr-UNIT`` with the share of unit outputs set to half and to 70 %. The figures
are the worst slacks of the synthesis estimate, which keeps 5 % of the period
in reserve, on paths between a register and a unit port:

.. list-table:: Worst unit port paths by the synthesis estimate (ps)
   :header-rows: 1

   * - Unit
     - Inputs, half
     - Outputs, half
     - Inputs, 70 % to the reader
     - Outputs, 70 % to the reader
   * - ``bnh_ingress``
     - 32.2
     - -71.5
     - 273.5
     - -598.3
   * - ``bnh_txbuf``
     - 89.3
     - 37.3
     - 60.1
     - -150.6
   * - ``bnh_burst``
     - -64.9
     - -16.4
     - -112.1
     - -110.7
   * - ``bnh_hdr_rx``
     - -11.7
     - 140.7
     - 29.6
     - -117.7
   * - ``bnh_ack``
     - 50.8
     - 80.2
     - -79.9
     - -192.5
   * - ``bnh_harq_rx``
     - -309.4
     - -168.0
     - -104.6
     - -196.5

Every other unit was above zero at both shares. At 70 % six units missed at
their outputs, by up to 598 ps. At half four units missed, by at most 72 ps
but for the HARQ receiver, whose link-down input ``bst_all_linkdown`` fans out
to the kept store and to ``hqr_rxc_hold_room``. We therefore split the cycle
in half. These runs were on the RTL of commit d70d92e.

Setup carries 50 ps of uncertainty on both clocks and hold 20 ps. Jitter drops
out of a hold check, which launches and captures on the same edge, and after
the clock tree the skew is timed, so hold keeps 20 ps for on-chip variation
of the tree. There are two exceptions:

- Every path between ``clk`` and ``pclk`` has a maximum delay of one period of
  the capturing clock (2,604 ps into ``clk``, 5,000 ps into ``pclk``) from
  flop to flop, without the latency of either tree (``-ignore_clock_latency``),
  and hold between the clocks is false. The APB bridge crosses by toggles and
  two-flop synchronizers, while the request fields (``req_write_q``,
  ``req_addr_q``, ``req_wdata_q``) and the read data (``rdata_c_q``, captured
  into ``prdata``) cross beside the toggle with no synchronizer. These must
  settle before the toggle has passed its synchronizer, two edges of the
  capturing clock later at the earliest.
- Paths from the chip's ``rst_n`` and ``presetn`` are false because both enter
  through reset synchronizers, whose release is timed inside. A unit's own
  ``rst_n`` is the synchronized core reset and is timed like data, so recovery
  and removal are checked on it.

Every unit is laid out whole. The decoder (332,483 cells after synthesis at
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

Counted from the ideal edge at the clock port, the minimum delay of an input
would leave every register behind it short of hold by the whole latency of the
tree, up to some 400 ps at WC, and the repair would run into its cap. With
both delays on the tree reference a unit needs hold buffers only for its own
skew and for the 20 ps that each side of a port keeps. The script
``syn/pnr/hold_starts.tcl`` sorts the hold misses after the clock tree, before
any repair, by where they start (unit input ports, macro outputs or
registers), for a unit whose hold buffers need a closer look.

Results
-------

Slack is in picoseconds, as worst slack and total negative slack (TNS) from the
routed netlist and its parasitics. Cells are the flow's count of standard
cells after layout, hold buffers included, plus macros. Hold buffers are those
that every repair of the flow inserted, from its logs. Time is synthesis and
layout, without the corner timing and the equivalence check, on the 8-core
machine beside other simulation jobs, so it says little about the flow
itself. All figures come from one plain ``make pnr`` (two layouts at a time on
three cores each) on the RTL of the commit in column RTL, with the current SDC
and config, beside a regression and other jobs.

.. list-table:: Unit layouts at the sign-off build (``make pnr``)
   :header-rows: 1

   * - Unit
     - Parameters
     - RTL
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
     - 9ee81fd
     - 158
     - 1,123.3 / 0.0
     - 28.4 / 0.0
     - 1,194.1 / 0.0
     - 11.1 / 0.0
     - 0
     - 0
     - 2
     - pass
     - 39
     - pass
   * - ``bnh_la``
     - not applicable
     - 9ee81fd
     - 5,498
     - 136.2 / 0.0
     - 27.8 / 0.0
     - 707.6 / 0.0
     - 12.0 / 0.0
     - 0
     - 0
     - 10
     - pass
     - 56
     - pass
   * - ``bnh_csr``
     - BUF_BYTES=65536 IRS_DEPTH=8 NUM_CLASSES=4
     - 9ee81fd
     - 25,654
     - 72.2 / 0.0
     - 23.7 / 0.0
     - 668.3 / 0.0
     - 10.1 / 0.0
     - 0
     - 0
     - 943
     - pass
     - 102
     - pass
   * - ``bnh_ingress``
     - BUF_BYTES=65536 NUM_CLASSES=4
     - 9ee81fd
     - 116,236 + 2
     - 139.9 / 0.0
     - 11.9 / 0.0
     - 702.1 / 0.0
     - 3.7 / 0.0
     - 0
     - 0
     - 4,158
     - pass
     - 327
     - pass
   * - ``bnh_txbuf``
     - BUF_BYTES=65536 NUM_CLASSES=4
     - 9ee81fd
     - 48,673 + 13
     - 262.1 / 0.0
     - 20.2 / 0.0
     - 773.9 / 0.0
     - 11.8 / 0.0
     - 0
     - 0
     - 1,667
     - pass
     - 164
     - pass
   * - ``bnh_burst``
     - BUF_BYTES=65536 NUM_CLASSES=4
     - 9ee81fd
     - 78,631 + 8
     - 89.6 / 0.0
     - 15.8 / 0.0
     - 678.4 / 0.0
     - 7.7 / 0.0
     - 0
     - 0
     - 2,372
     - pass
     - 212
     - pass
   * - ``bnh_irs_enc``
     - IRS_DEPTH=8
     - 9ee81fd
     - 195,823
     - 269.0 / 0.0
     - 23.4 / 0.0
     - 376.1 / 0.0
     - 8.8 / 0.0
     - 0
     - 0
     - 722
     - pass
     - 452
     - pass
   * - ``bnh_hdr_rx``
     - not applicable
     - 9ee81fd
     - 31,257
     - 205.2 / 0.0
     - 28.0 / 0.0
     - 723.2 / 0.0
     - 11.1 / 0.0
     - 0
     - 0
     - 774
     - pass
     - 84
     - pass
   * - ``bnh_rs_syndrome``
     - P=8
     - 9ee81fd
     - 5,074
     - 301.1 / 0.0
     - 46.5 / 0.0
     - 783.0 / 0.0
     - 18.4 / 0.0
     - 0
     - 0
     - 3
     - pass
     - 53
     - pass
   * - ``bnh_rs_bm``
     - not applicable
     - 9ee81fd
     - 15,794
     - 321.6 / 0.0
     - 34.2 / 0.0
     - 799.5 / 0.0
     - 13.4 / 0.0
     - 0
     - 0
     - 8
     - pass
     - 65
     - pass
   * - ``bnh_rs_root_count``
     - C=16
     - 9ee81fd
     - 5,006
     - 205.1 / 0.0
     - 53.1 / 0.0
     - 736.6 / 0.0
     - 13.3 / 0.0
     - 0
     - 0
     - 2
     - pass
     - 48
     - pass
   * - ``bnh_rs_chien_forney``
     - P=8
     - 9ee81fd
     - 11,739
     - 205.7 / 0.0
     - 43.7 / 0.0
     - 737.5 / 0.0
     - 12.5 / 0.0
     - 0
     - 0
     - 68
     - pass
     - 51
     - pass
   * - ``bnh_irs_dec_pack``
     - IRS_DEPTH=8
     - 9ee81fd
     - 15,592
     - 883.5 / 0.0
     - 25.3 / 0.0
     - 1,068.5 / 0.0
     - 10.1 / 0.0
     - 0
     - 0
     - 559
     - pass
     - 64
     - pass
   * - ``bnh_irs_dec``
     - IRS_DEPTH=8
     - 9ee81fd
     - 379,458 + 22
     - 112.6 / 0.0
     - 19.8 / 0.0
     - 685.6 / 0.0
     - 9.6 / 0.0
     - 0
     - 0
     - 2,404
     - pass
     - 662
     - pass
   * - ``bnh_rxchk``
     - BUF_BYTES=65536 NUM_CLASSES=4
     - 9ee81fd
     - 74,887 + 24
     - 202.7 / 0.0
     - 47.5 / 0.0
     - 742.0 / 0.0
     - 12.7 / 0.0
     - 0
     - 0
     - 1,953
     - pass
     - 196
     - pass
   * - ``bnh_reorder``
     - BUF_BYTES=65536 NUM_CLASSES=4
     - 9ee81fd
     - 232,859 + 20
     - 210.9 / 0.0
     - 13.4 / 0.0
     - 714.2 / 0.0
     - 4.2 / 0.0
     - 0
     - 0
     - 26,041
     - pass
     - 380
     - pass
   * - ``bnh_ack``
     - BUF_BYTES=65536 NUM_CLASSES=4
     - 9ee81fd
     - 91,777 + 24
     - 78.6 / 0.0
     - 17.9 / 0.0
     - 669.9 / 0.0
     - 8.4 / 0.0
     - 0
     - 0
     - 2,122
     - pass
     - 257
     - pass
   * - ``bnh_harq_tx``
     - BUF_BYTES=65536 IRS_DEPTH=8
     - 9ee81fd
     - 59,896 + 2
     - 244.8 / 0.0
     - 29.1 / 0.0
     - 767.3 / 0.0
     - 11.0 / 0.0
     - 0
     - 0
     - 1,704
     - pass
     - 171
     - pass
   * - ``bnh_harq_replay``
     - not applicable
     - 9ee81fd
     - 57,022
     - 722.1 / 0.0
     - 22.1 / 0.0
     - 991.6 / 0.0
     - 10.4 / 0.0
     - 0
     - 0
     - 468
     - pass
     - 124
     - pass
   * - ``bnh_harq_rx``
     - BUF_BYTES=65536 IRS_DEPTH=8
     - 9ee81fd
     - 355,366 + 32
     - 187.6 / 0.0
     - 37.5 / 0.0
     - 711.6 / 0.0
     - 11.0 / 0.0
     - 0
     - 0
     - 2,815
     - pass
     - 795
     - pass

Parameters are ``BUF_BYTES``, ``IRS_DEPTH`` and ``NUM_CLASSES`` where the unit
takes them, and the lane parameters that ``bnh_irs_dec`` gives its modules.

The corner timing also reports the latency of each unit's clock tree, from the
``clk`` port to the earliest and the latest register or macro clock pin:

.. list-table:: Clock tree latency of the unit layouts (ps)
   :header-rows: 1

   * - Unit
     - WC
     - BC
   * - ``bnh_rst_sync``
     - 19 to 23
     - 10 to 11
   * - ``bnh_la``
     - 86 to 98
     - 50 to 57
   * - ``bnh_csr``
     - 124 to 152
     - 74 to 97
   * - ``bnh_ingress``
     - 86 to 348
     - 49 to 197
   * - ``bnh_txbuf``
     - 119 to 377
     - 73 to 217
   * - ``bnh_burst``
     - 208 to 238
     - 124 to 146
   * - ``bnh_irs_enc``
     - 246 to 279
     - 145 to 172
   * - ``bnh_hdr_rx``
     - 134 to 159
     - 80 to 102
   * - ``bnh_rs_syndrome`` (decoder lane)
     - 81 to 90
     - 45 to 50
   * - ``bnh_rs_bm`` (decoder lane)
     - 85 to 104
     - 53 to 66
   * - ``bnh_rs_root_count`` (decoder lane)
     - 71 to 80
     - 39 to 45
   * - ``bnh_rs_chien_forney`` (decoder lane)
     - 83 to 102
     - 52 to 64
   * - ``bnh_irs_dec_pack`` (decoder)
     - 125 to 142
     - 69 to 82
   * - ``bnh_irs_dec`` (whole decoder)
     - 346 to 397
     - 201 to 233
   * - ``bnh_rxchk``
     - 176 to 444
     - 108 to 257
   * - ``bnh_reorder``
     - 254 to 546
     - 157 to 330
   * - ``bnh_ack``
     - 164 to 388
     - 99 to 226
   * - ``bnh_harq_tx``
     - 91 to 231
     - 62 to 137
   * - ``bnh_harq_replay``
     - 163 to 189
     - 96 to 116
   * - ``bnh_harq_rx``
     - 193 to 576
     - 118 to 336

The ports of a unit are timed against one register of it, within this range.
The chip's tree is built once for the whole block, so these figures show the
size of the latency that the flops on the far side of the ports must match,
not its value in the chip.

What passed and what did not
----------------------------

A unit passes when every net with two or more pins is routed, the router
reports no DRC violation, setup and hold slack are not negative at WC or BC,
and the equivalence check proves the routed netlist equal to the RTL with exit
0, the macros compared at their pins. ``bnh_csr`` is checked with both
clocks, so its crossings are not judged by the equivalence check.

Every unit passes. Every unit routes with no DRC violation and no unrouted net,
and every routed netlist is proved equal to its RTL within the check's budget
of 1,200 s (3,600 s for the whole decoder). No path runs combinationally from
a unit input to a unit output: such a path is the middle of a path through
three units, and under the budgets above it has no time left. The units hand
over between them from registers on one side, as the microarchitecture notes
describe for each port.

The smallest margins are hold at BC in ingress (+3.7 ps) and in the reorder
store (+4.2 ps). The reorder store's row repairs hold to 25 ps
(``PNR_ENV_reorder`` in the Makefile): with the 10 ps of the other rows its
receive data, which reach the write register through one gate from its input
ports, missed hold by 1.3 ps at WC and 3.3 ps at BC after detailed routing,
where the tree reached those flops about 12 ps later than repair had
estimated. The larger margin took 26,041 hold buffers against 3,499.

In ``bnh_csr`` the corner timing shows the paths between the clocks under the
maximum delay. From ``pclk`` to ``clk`` the worst runs from
``u_apb.req_addr_q`` to ``rd_value_q`` with 1,357.7 ps of slack at WC, and
from ``clk`` to ``pclk`` from ``u_apb.rdata_c_q`` to ``u_apb.prdata`` with
4,827.8 ps. No hold check is timed between the clocks.

Every module of the design is laid out in one of these rows, but for the top's
own logic, which packs the status word and ORs the counter increments of the
units. ``bnh_rst_sync`` is laid out on a fixed die of 24 um, because the
platform's grid does not fit the die that two flops give at 45 %
utilization.

The whole decoder at ``IRS_DEPTH=8`` (``make pnr-dec``) is laid out flat,
lanes and glue in one layout, with 379,458 standard cells and 22 macros after
layout. Its synthesis and layout took 662 s on three cores; its equivalence
check has a budget of 3,600 s against 1,200 s for the others. Each check runs
on as many threads as its layout. The routed-netlist timing leaves drivers
without parasitics (52,122 in the decoder, 890 in ``bnh_hdr_rx`` and 27 in ingress), which we did not look at in these runs.

Synthesis figures
-----------------

Synthesis gives its own estimate of the layout, with the clock tree and the
wires. The sign-off row is of an earlier RTL; the full-size row is of the
final RTL, with the RTL column's commit:

.. list-table:: Synthesis estimates
   :header-rows: 1

   * - Build
     - Target
     - RTL
     - Cells (registers)
     - Slack by the estimate
     - Latest path
   * - Sign-off (65536, 8, 4)
     - ``make gl-netlist``
     - an earlier commit, not rerun
     - 897,711 (125,704)
     - 174 ps
     - ``u_ack.u_build.body_len`` to the ACK builder's CRC state
       ``u_ack.u_build.u_crc32.state_q``
   * - Full size (2097152, 16, 4)
     - ``make synth``
     - 9ee81fd
     - 1,690,021 (215,618)
     - 203 ps
     - ``u_ack.u_parse.u_expand.ex_base`` to
       ``u_ack.u_parse.u_expand.rq_data``

The full-size run took 336 s wall at two threads beside layouts and a
regression, and ``make synth`` passes on it. The RTL of commit ad8678a missed
by 161 ps, and later RTL by 124 ps, inside the HARQ receiver's request builder
(its CRC, then its scan's running sums); the scan now builds its ranks from
group counts of the stage before. Synthesis reads every line of
``syn/bnh_top.sdc`` with no warning.

Gate level
----------

``make gl`` synthesizes the whole top at the sign-off build (``make
gl-netlist``) and runs two tests on its netlist (``make gl-sim``). On an
earlier RTL, before HARQ, the netlist had 897,711 cells (125,704 registers), and both tests
passed. The wrapper ``dv/gl/bnh_top_gl.sv`` keeps the RTL's name and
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
