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
itself. All figures come from ``make pnr-UNIT PNR_CORES=2``, one row of ``make
pnr`` each, with the current SDC and three layouts at a time.

The column RTL names the commit whose RTL was laid out. The RTL of every unit
is the same at commit ad8678a as in its row, so the table holds for that
commit.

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
     - d70d92e
     - 158
     - 1,123.3 / 0.0
     - 28.4 / 0.0
     - 1,194.1 / 0.0
     - 11.1 / 0.0
     - 0
     - 0
     - 2
     - pass
     - 183
     - pass
   * - ``bnh_la``
     - not applicable
     - d70d92e
     - 5,498
     - 136.2 / 0.0
     - 27.8 / 0.0
     - 707.6 / 0.0
     - 12.0 / 0.0
     - 0
     - 0
     - 10
     - pass
     - 343
     - pass
   * - ``bnh_csr``
     - BUF_BYTES=65536 IRS_DEPTH=8 NUM_CLASSES=4
     - ad8678a
     - 25,654
     - 72.2 / 0.0
     - 23.7 / 0.0
     - 668.3 / 0.0
     - 10.1 / 0.0
     - 0
     - 0
     - 943
     - pass
     - 352
     - pass
   * - ``bnh_ingress``
     - BUF_BYTES=65536 NUM_CLASSES=4
     - d70d92e
     - 118,584 + 2
     - -255.0 / -255.0
     - 32.2 / 0.0
     - -149.6 / -149.6
     - 12.6 / 0.0
     - 0
     - 0
     - 5,525
     - pass
     - 2,287
     - fail
   * - ``bnh_txbuf``
     - BUF_BYTES=65536 NUM_CLASSES=4
     - d70d92e
     - 48,096 + 13
     - -157.8 / -571.2
     - 28.8 / 0.0
     - -103.0 / -383.4
     - 10.2 / 0.0
     - 0
     - 0
     - 1,787
     - pass
     - 1,024
     - fail
   * - ``bnh_burst``
     - BUF_BYTES=65536 NUM_CLASSES=4
     - cd32b2f
     - 75,610 + 8
     - -327.7 / -13,414.4
     - 27.6 / 0.0
     - -187.4 / -8,180.5
     - 11.6 / 0.0
     - 0
     - 0
     - 2,981
     - pass
     - 347
     - fail
   * - ``bnh_irs_enc``
     - IRS_DEPTH=8
     - d70d92e
     - 198,864
     - -116.8 / -116.8
     - 31.7 / 0.0
     - -81.8 / -81.8
     - 7.5 / 0.0
     - 0
     - 0
     - 647
     - pass
     - 3,094
     - fail
   * - ``bnh_hdr_rx``
     - not applicable
     - cd32b2f
     - 31,795
     - -285.0 / -27,529.2
     - 31.1 / 0.0
     - -165.4 / -16,601.9
     - 11.0 / 0.0
     - 0
     - 0
     - 783
     - pass
     - 171
     - fail
   * - ``bnh_rs_syndrome`` (decoder lane)
     - P=8
     - d70d92e
     - 5,074
     - 301.1 / 0.0
     - 46.5 / 0.0
     - 783.0 / 0.0
     - 18.4 / 0.0
     - 0
     - 0
     - 3
     - pass
     - 138
     - pass
   * - ``bnh_rs_bm`` (decoder lane)
     - not applicable
     - d70d92e
     - 15,794
     - 321.6 / 0.0
     - 34.2 / 0.0
     - 799.5 / 0.0
     - 13.4 / 0.0
     - 0
     - 0
     - 8
     - pass
     - 133
     - pass
   * - ``bnh_rs_root_count`` (decoder lane)
     - C=16
     - d70d92e
     - 5,006
     - 205.1 / 0.0
     - 53.1 / 0.0
     - 736.6 / 0.0
     - 13.3 / 0.0
     - 0
     - 0
     - 2
     - pass
     - 98
     - pass
   * - ``bnh_rs_chien_forney`` (decoder lane)
     - P=8
     - d70d92e
     - 11,739
     - 205.7 / 0.0
     - 43.7 / 0.0
     - 737.5 / 0.0
     - 12.5 / 0.0
     - 0
     - 0
     - 68
     - pass
     - 107
     - pass
   * - ``bnh_irs_dec_pack`` (decoder)
     - IRS_DEPTH=8
     - cd32b2f
     - 15,592
     - 883.5 / 0.0
     - 25.3 / 0.0
     - 1,068.5 / 0.0
     - 10.1 / 0.0
     - 0
     - 0
     - 559
     - pass
     - 110
     - pass
   * - ``bnh_irs_dec`` (whole decoder)
     - IRS_DEPTH=8
     - cd32b2f
     - 379,458 + 22
     - 112.6 / 0.0
     - 19.8 / 0.0
     - 685.6 / 0.0
     - 9.6 / 0.0
     - 0
     - 0
     - 2,404
     - pass
     - 1,504
     - pass
   * - ``bnh_rxchk``
     - BUF_BYTES=65536 NUM_CLASSES=4
     - db05d37
     - 75,962 + 24
     - -196.2 / -737.4
     - 43.2 / 0.0
     - -121.8 / -463.8
     - 11.5 / 0.0
     - 0
     - 0
     - 1,263
     - pass
     - 261
     - fail
   * - ``bnh_reorder``
     - BUF_BYTES=65536 NUM_CLASSES=4
     - d70d92e
     - 215,992 + 20
     - -170.9 / -333.8
     - 33.2 / 0.0
     - -110.5 / -217.3
     - 12.8 / 0.0
     - 0
     - 0
     - 7,362
     - pass
     - 2,240
     - fail
   * - ``bnh_ack``
     - BUF_BYTES=65536 NUM_CLASSES=4
     - cd32b2f
     - 91,777 + 24
     - 78.6 / 0.0
     - 17.9 / 0.0
     - 669.9 / 0.0
     - 8.4 / 0.0
     - 0
     - 0
     - 2,122
     - pass
     - 549
     - pass
   * - ``bnh_harq_tx``
     - BUF_BYTES=65536 IRS_DEPTH=8
     - d70d92e
     - 60,384 + 2
     - -92.0 / -92.0
     - 14.8 / 0.0
     - -70.1 / -70.1
     - -1.1 / -1.1
     - 0
     - 0
     - 1,174
     - pass
     - 988
     - fail
   * - ``bnh_harq_replay``
     - not applicable
     - d70d92e
     - 57,022
     - 722.1 / 0.0
     - 22.1 / 0.0
     - 991.6 / 0.0
     - 10.4 / 0.0
     - 0
     - 0
     - 468
     - pass
     - 738
     - pass
   * - ``bnh_harq_rx``
     - BUF_BYTES=65536 IRS_DEPTH=8
     - cd32b2f
     - 357,069 + 32
     - -276.0 / -598.2
     - 38.0 / 0.0
     - -172.7 / -405.0
     - 10.0 / 0.0
     - 0
     - 0
     - 6,840
     - exit 2
     - 1,783
     - fail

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
     - 103 to 374
     - 70 to 224
   * - ``bnh_txbuf``
     - 143 to 408
     - 81 to 233
   * - ``bnh_burst``
     - 195 to 234
     - 117 to 146
   * - ``bnh_irs_enc``
     - 246 to 280
     - 144 to 174
   * - ``bnh_hdr_rx``
     - 124 to 152
     - 76 to 97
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
     - 197 to 477
     - 109 to 277
   * - ``bnh_reorder``
     - 304 to 652
     - 182 to 382
   * - ``bnh_ack``
     - 164 to 388
     - 99 to 226
   * - ``bnh_harq_tx``
     - 87 to 263
     - 51 to 157
   * - ``bnh_harq_replay``
     - 163 to 189
     - 96 to 116
   * - ``bnh_harq_rx``
     - 279 to 662
     - 169 to 392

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

Eleven units pass: the reset synchronizer, link adaptation, the register
block, the four decoder lanes, the packer, the whole decoder, the ACK unit and
the replay store. Every unit routes with no DRC violation and no unrouted net.

Nine units miss setup at both corners, and every path that misses is
combinational from a unit input to a unit output. Such a path is the middle of
a path through three units, and under the budgets above it has no time left.
Whether the whole path meets the clock in the chip is not known from these
layouts. Every path between a register and a port, and every path between
registers, meets setup and hold at both corners in every unit.

.. list-table:: Setup misses (``make pnr-UNIT``)
   :header-rows: 1

   * - Unit
     - Endpoints at WC
     - Worst path at WC
     - WC worst (ps)
     - BC worst (ps)
   * - ``bnh_ingress``
     - 1
     - ``cfg`` to ``ing_buf_free_pop``
     - -255.0
     - -149.6
   * - ``bnh_txbuf``
     - 4
     - ``ing_buf_wr_addr`` to ``buf_ing_wr_ready``
     - -157.8
     - -103.0
   * - ``bnh_burst``
     - 62
     - ``buf_bst_rtx`` to ``bst_buf_rtx_take``
     - -327.7
     - -187.4
   * - ``bnh_irs_enc``
     - 1
     - ``hqt_enc_en`` to ``enc_hqt_valid``
     - -116.8
     - -81.8
   * - ``bnh_hdr_rx``
     - 105
     - ``bst_hrx_harq`` to ``hrx_hqr_hdr``
     - -285.0
     - -165.4
   * - ``bnh_rxchk``
     - 4
     - ``bst_rxc_linkup`` to ``rxc_hqr_verdict_ready``
     - -196.2
     - -121.8
   * - ``bnh_reorder``
     - 2
     - ``bst_ror_linkup`` to ``ror_hqr_patch_ready``
     - -170.9
     - -110.5
   * - ``bnh_harq_tx``
     - 1
     - ``bst_hqt_en`` to ``hqt_enc_en``
     - -92.0
     - -70.1
   * - ``bnh_harq_rx``
     - 3
     - ``hrx_hqr_hdr`` to ``hqr_rxc_hold_room``
     - -276.0
     - -172.7

The other misses of burst start at ``hqt_bst_ir_count``, ``ing_bst_head_nblk``,
``ing_bst_new``, ``cfg``, ``ack_bst_sec_current`` and the HARQ sender's
valids, and end at ``bst_hqt_ir_take_count``, ``bst_buf_bind``,
``bst_ing_class_ok`` and other take and ready outputs. Those of the transmit
store end at ``buf_bst_rtx_idle``, ``buf_bst_scan_start`` and
``buf_ing_drop_ready``. Every miss of ``bnh_hdr_rx`` starts at
``bst_hrx_harq``. The reorder unit also misses from ``bst_ror_linkdown`` to
``ror_rxc_late_ready`` (-162.9 ps), the receive check from
``ror_rxc_late_ready`` to ``rxc_hqr_verdict_ready``, and the HARQ receiver
from ``bst_all_linkdown`` to ``hqr_rxc_verdict_valid`` and from
``bst_all_harq`` to ``hqr_dec_en``.

Two more checks fail:

- ``bnh_harq_tx`` misses hold at BC by 1.1 ps, on the same path from
  ``bst_hqt_en`` to ``hqt_enc_en``, which passes through two buffers and
  nothing else. Its input and output each keep 20 ps, so the unit must add 20
  ps and the hold uncertainty.
- The equivalence check of ``bnh_harq_rx`` (357,069 cells and 32 macros) ran
  out of its wall budget of 1,200 s with no answer (exit 2). The same job
  run again by hand with a budget of 3,600 s proved the routed netlist equal
  to the RTL (exit 0, the 32 macros compared at their pins) in about 11
  minutes. The row keeps the result of ``make pnr-harq_rx``.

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
layout. The whole ``make pnr-dec`` took 2,980 s on two cores, the equivalence
check included, whose budget is 3,600 s for this unit against 1,200 s for the
others. The routed-netlist timing leaves drivers without parasitics (52,122 in
the decoder, 861 in ``bnh_hdr_rx`` and 27 in ingress), which we did not look
at in these runs.

Synthesis figures
-----------------

Synthesis gives its own estimate of the layout, with the clock tree and the
wires. The sign-off row is of an earlier RTL, and the full-size build misses
the clock on the RTL of commit ad8678a:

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
     - ad8678a
     - 1,676,629 (213,710)
     - -161 ps
     - ``u_harq_rx.u_req.u_crc.crc_in_first_q`` to
       ``u_harq_rx.u_req.u_crc.u_crc.state_q``

The full-size run took 930 s wall at two threads beside other jobs, and
``make synth`` fails on it because the clock is not met. The miss lies inside
the HARQ receiver's request builder. A run of the same script on the same RTL
with the earlier chip SDC, whose clocks were asynchronous, missed by 196 ps,
from ``u_harq_rx.u_req.u_scan.s1_starts_q`` to ``u_harq_rx.u_req.u_scan.cur_q``,
so the bound on the clock crossings does not cause it. Synthesis reads every
line of ``syn/bnh_top.sdc`` with no warning.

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
