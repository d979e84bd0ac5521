Sign-off
========

We sign off the build with 64 KiB buffers, interleave depth 8 and four classes
(``BUF_BYTES=65536``, ``IRS_DEPTH=8``, ``NUM_CLASSES=4``) on ASAP7 at 384 MHz
(2,604 ps). The whole chip at this build is 832,872 cells after synthesis, far
beyond what one layout takes here, so ``make pnr`` lays out each unit on its own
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
not end with a proof, or any report that is missing. The README of the tools folder says
which tool runs each step.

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
     - 20 ps (inputs), -20 ps (outputs), from the clock port
   * - APB and ``presetn``
     - ``pclk`` (5,000 ps)
     - 30 % of 5,000 ps
     - 20 ps (inputs), -20 ps (outputs), from the clock port
   * - Every other unit port, the core reset included
     - ``clk``
     - 30 % of 2,604 ps
     - 20 ps (inputs), -20 ps (outputs), from the clock's arrival at a
       register of the unit

The minimum delays of the unit ports are taken from the clock's arrival at one
register of the unit (``-reference_pin``, the first register clock pin by
name). The neighbouring unit's flops hang from the same clock tree, so they
launch and capture one tree latency after the edge at the clock port, and the
reference follows that latency at each corner. Before the clock tree is built
the reference arrives with the ideal clock, so nothing changes there.

Setup carries 50 ps of uncertainty on both clocks and hold 20 ps. Jitter drops
out of a hold check, which launches and captures on the same edge, and after
the clock tree the skew is timed, so hold keeps 20 ps for on-chip variation
of the tree. There are two exceptions. The clocks are asynchronous to each
other because the APB bridge crosses by toggles and two-flop synchronizers.
Paths from the chip's ``rst_n`` and ``presetn`` are false because both enter
through reset synchronizers, whose release is timed inside. A unit's own
``rst_n`` is the synchronized core reset and is timed like data, so recovery
and removal are checked on it.

A unit is laid out whole where it fits in one layout. The decoder (298,437
cells) does not, so it is taken as its lane modules and output packer, with
the parameters that the sign-off build hands them.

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
reached on M4 from outside the macro. In ``make pnr`` ingress (665
violations at a 6 um halo) and burst (265 at 2 um) now route with none, at
the 10 um halo of the config.

Hold
----

Hold is repaired to 10 ps above zero at both corners. The flow's own repair
adds at most 20 % of the cells as hold buffers, so ``syn/pnr/hold_repair.tcl``
runs one more hold repair after the clock tree with a cap of 40 %.

Until the port change above, a unit's inputs were held 20 ps after the ideal
edge at the clock port, while its registers were clocked one tree latency
later. The script ``syn/pnr/hold_starts.tcl`` sorts the hold misses after the
clock tree, before any repair, by where they start. On the transmit store
(HOLD_DB=3_place HOLD_BUILD_TREE=1, the earlier SDC) the tree reached the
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
     - none
   * - Registers
     - 0
     - none
     - 252
     - -21.4

The worst were removal checks from the unit's ``rst_n``: 20 ps of input delay
and a buffer or two against some 450 ps of tree, 50 ps of uncertainty and 50
ps of removal time. The miss of 467 ps at
``u_scan.limit[9]`` was the same kind of path, from the input
``bst_buf_next_seq``. Every register behind an input needed up to half a
nanosecond of buffers, which is why the repair ran into its cap. The macros'
clock pins sit early in the tree, but with the fixed read delay of the macro
(218 ps) their outputs missed hold by at most 24 ps.

With the port delays taken from the tree and 20 ps of hold uncertainty, the
same placement and tree have 93 endpoints below zero at WC (worst -14.6 ps, 59
of them behind macros) and 57 at BC (worst -5.4 ps), all of which the repair
mends. BURST_EVIDENCE

Results
-------

Slack is in picoseconds, as worst slack and total negative slack (TNS) from the
routed netlist and its parasitics. Cells are standard cells after layout
(fill excluded) plus macros. Time is synthesis plus layout on three cores of a
machine shared with seven other jobs, so it says little about the flow itself.
All figures come from ``make pnr``, run unit by unit (``make pnr-UNIT``).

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
     - Equivalence check
     - Time (s)
     - Result
   * - ``bnh_la``
     - none
     - 6,057
     - 213.7 / 0
     - 75.0 / 0
     - 1,017.3 / 0
     - 9.1 / 0
     - 0
     - pass
     - 318
     - pass
   * - ``bnh_csr``
     - 65536, 8, 4
     - 27,034
     - 161.4 / 0
     - 63.7 / 0
     - 1,013.5 / 0
     - 3.5 / 0
     - 0
     - pass
     - 435
     - pass
   * - ``bnh_rs_bm`` (decoder lane)
     - none
     - 18,383
     - 650.2 / 0
     - 85.3 / 0
     - 1,244.9 / 0
     - 11.5 / 0
     - 0
     - pass
     - 335
     - pass
   * - ``bnh_rs_syndrome`` (decoder lane)
     - P=8
     - 5,353
     - 721.1 / 0
     - 76.2 / 0
     - 1,275.8 / 0
     - 9.9 / 0
     - 0
     - pass
     - 301
     - pass
   * - ``bnh_reorder_lookup``
     - 4 classes, 43-bit slots
     - 5,527
     - 489.0 / 0
     - 76.0 / 0
     - 755.3 / 0
     - 10.3 / 0
     - 0
     - pass
     - 274
     - pass
   * - ``bnh_hdr_rx``
     - none
     - 35,233
     - 363.5 / 0
     - 75.6 / 0
     - 1,086.7 / 0
     - 8.4 / 0
     - 0
     - pass
     - 336
     - pass
   * - ``bnh_reorder_egress``
     - ``RAW_DEPTH=8``
     - 51,198
     - 466.3 / 0
     - 67.7 / 0
     - 742.6 / 0
     - 8.3 / 0
     - 0
     - pass
     - 353
     - pass
   * - ``bnh_ack_parse``
     - window 256, 4 classes
     - 35,627 + 8
     - 193.2 / 0
     - 78.6 / 0
     - 1,028.9 / 0
     - 9.7 / 0
     - 0
     - pass
     - 443
     - pass
   * - ``bnh_ingress``
     - 65536, one class
     - 43,695 + 2
     - 126.9 / 0
     - 45.1 / 0
     - 704.6 / 0
     - 8.9 / 0
     - 0
     - pass
     - 439
     - pass
   * - ``bnh_burst``
     - 65536, 4
     - 85,616 + 8
     - 35.1 / 0
     - 24.2 / 0
     - 544.9 / 0
     - 8.8 / 0
     - 0
     - pass
     - 721
     - pass
   * - ``bnh_rs_enc_lane`` (encoder lane, look-ahead form)
     - P=8
     - 16,866
     - 508.1
     - not recorded
     - 1,166.2
     - 11.6
     - 0
     - pass
     - not recorded
     - pass
   * - ``bnh_rs_enc_lane`` (encoder lane, look-ahead form)
     - P=4
     - 11,254
     - 546.9
     - not recorded
     - 1,167.8
     - 10.5
     - 0
     - pass
     - not recorded
     - pass
   * - ``bnh_irs_enc`` (whole encoder)
     - ``IRS_DEPTH=8``
     - 155,959
     - 443.5
     - not recorded
     - 755.0
     - 8.9
     - 0
     - pass
     - not recorded
     - pass
   * - ``bnh_rxchk`` (2 um halo)
     - 65536, 4
     - 54,763 + 18
     - not extracted
     - not extracted
     - not extracted
     - not extracted
     - 1,210
     - pass
     - 2,655
     - fail (DRC)

Parameters are ``BUF_BYTES``, ``IRS_DEPTH`` and ``NUM_CLASSES`` where the unit
takes them. The rows of ``bnh_hdr_rx``, the reorder egress, the ACK parser,
ingress and burst come from layouts with the macro grid script and the hold
repair of the section above. The rows of ``bnh_la``, ``bnh_csr``, the
Berlekamp-Massey and syndrome lanes, the reorder lookup and the encoder lane
come from layouts made before both changes and were not run again. These units
have no macros, so the grid script leaves them as they were, and none of them
reached the flow's cap on hold buffers. The ``bnh_rxchk`` row is from a layout
with a 2 um halo and the platform's grid alone, before the cause of its
violations was found. Its cells are counted after clock tree synthesis,
because its final report stops when extraction refuses the shorted nets.

What passed and what did not
----------------------------

Every unit that was routed is proved equal to its RTL by the equivalence
checker, with exit 0, the macros compared at their pins. Every net with two or
more pins is routed in every unit.

- ``bnh_la``, ``bnh_csr``, the decoder's Berlekamp-Massey and syndrome lanes,
  the reorder lookup and egress, the ACK parser, ``bnh_hdr_rx``, ingress (2
  macros) and burst (8 macros) pass every check at both corners. ``bnh_csr``
  is checked with both clocks, so its crossings are not judged by the
  equivalence check.
- ``bnh_hdr_rx`` now meets hold at the fast corner with 8.4 ps (it missed by
  6.7 ps when the flow's repair stopped at its buffer cap).
- Ingress, burst and the ACK parser route with no violation at their macros.
  Before the grid script, ingress had 665 violations and burst 265, all at
  the pin column of a macro that lay under an M5 track (the halo was also
  narrower then, 6 and 2 um).
- Hold costs many buffers at these units, because of the 50 ps uncertainty on
  the hold check. Burst took about 31,000 hold buffers (85,616 cells against
  43,932 before its clock tree), ingress about 15,000 and the reorder egress
  about 17,600. Burst meets setup at the slow corner by only 35.1 ps.
- The encoder lane, laid out before its parity update was put in look-ahead
  form, missed setup at the slow corner by 284.6 ps (``msg[1]`` to
  ``parity_q[213]``, 9,742 cells at P=8). The lane now adds the message's
  share of the update one stage earlier, so the loop through ``parity_q`` is
  one constant multiply of the register's top symbols and an XOR tree. Its
  rows above come from ``make pnr-enc_lane`` and, for the whole encoder, from
  the same target with the unit ``bnh_irs_enc IRS_DEPTH=8`` given on the
  command line. Those runs recorded worst slack only, so TNS, WC hold and run
  time are not given.
- The transmit store stopped in its clock tree step with the grid script in
  place. Its hold check misses by 467 ps at ``u_scan.limit[9]`` after the
  clock tree, which no hold buffering mends, and the extra hold repair reached
  its cap there. The repair now lets the layout go on, but the transmit store
  was not laid out again, so it has no row. The 467 ps hold miss is not
  explained yet.
- ``bnh_rxchk`` (18 macros) and the ACK builder (16 macros) were not laid out
  again with the grid script, so their violations at the macro pins stand
  unproven as fixed.
- Not laid out yet: the decoder's root count, Chien-Forney and output packer
  modules, and the reorder receive, allocation, slot and delivery modules.
  They did not fit in the time, with two layouts at a time on a machine
  shared with seven other jobs.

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
     - 895,266 (124,677)
     - 226 ps
     - ``u_ack.u_parse.u_section.g_macros.rd_row_q`` to
       ``u_ack.u_parse.rq_data[0]``
   * - Full size (2097152, 16, 4)
     - ``make synth``
     - 1,174,489 (137,439)
     - 235 ps
     - the same

An earlier synthesis of a netlist of the receive units estimated a miss of
133 ps, on a path that was not recorded then. Neither build above misses, so
that path is gone. At 95 % of the period, where synthesis builds its paths,
the latest path keeps 95.7 ps at the sign-off build and 104.8 ps at full size
(``estimate.txt`` of each run). The next ones at the sign-off build are the
decoder's root count load from ``cnt_fin2_q`` (98.9 ps) and the ACK builder's
CRC (101.0 ps). On one thread the sign-off build took 800 s and 1.9 GB, and
the full size 1,014 s and 3.1 GB.

Gate level
----------

``make gl`` synthesizes the whole top at the sign-off build (``make
gl-netlist``) and runs its netlist with the kit's cell models in place of the
RTL (``make gl-sim``). The wrapper ``dv/gl/bnh_top_gl.sv`` keeps the RTL's
name and parameters. Its parameter ``GATES`` picks the netlist or the RTL,
renamed ``bnh_top_rtl`` at build time, and the second top
``dv/gl/gl_select.sv`` sets it to the RTL for instance B of the top-level
testbench. A second netlist does not fit in the machine's memory.

- Reset from an unknown start (``tb_gl_reset``, file list
  ``dv/gl/bnh_gl.f``): the testbench holds both resets for 16 cycles with
  every input idle and known, then runs 200 cycles. It checks every control
  output each cycle, every data output while its valid is asserted, and each
  of the 17,247 flops with an asynchronous reset or set, once in reset and
  once after. It passes on the whole sign-off netlist with 34,494 flop checks
  and 2,412 port checks.
- Smoke test (file list ``dv/gl/bnh_gl_ab.f``): the netlist as instance A
  starts unknown, with four states, and the RTL as instance B starts from a
  random two-state state, as in the RTL regression. SMOKE_RESULT
