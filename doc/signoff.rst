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
     - 20 ps (inputs), -20 ps (outputs)
   * - APB and ``presetn``
     - ``pclk`` (5,000 ps)
     - 30 % of 5,000 ps
     - 20 ps (inputs), -20 ps (outputs)
   * - Every other unit port, the core reset included
     - ``clk``
     - 30 % of 2,604 ps
     - 20 ps (inputs), -20 ps (outputs)

Both clocks carry 50 ps of uncertainty. There are two exceptions. The clocks
are asynchronous to each other because the APB bridge crosses by toggles and
two-flop synchronizers. Paths from the chip's ``rst_n`` and ``presetn`` are
false because both enter through reset synchronizers, whose release is timed
inside. A unit's own ``rst_n`` is the synchronized core reset and is timed like
data, so recovery and removal are checked on it.

Units past 40,000 cells are taken by their modules, with the parameters that
the sign-off build hands them. Ingress is taken at one class (23,890 cells)
because at four classes it is 95,292 cells. The IRS encoder (76,439 cells) is
taken as one of its eight lanes, and the decoder (298,437 cells) as its lane
modules and output packer. The reorder unit (149,869 cells) and the ACK unit
(63,356 cells) are taken as their modules. The glue logic of the encoder and
decoder around their lanes, and the four-class scheduler and arbiters of
ingress, are not laid out.

Results
-------

Slack is in picoseconds, as worst slack and total negative slack (TNS) from the
routed netlist and its parasitics. Cells are standard cells after layout
(fill excluded) plus macros. Time is synthesis plus layout on three cores of a
machine shared with seven other jobs, so it says little about the flow itself.
All figures come from ``make pnr``.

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
     - eqcheck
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
     - 35,498
     - 352.2 / 0
     - 46.9 / 0
     - 1,071.5 / 0
     - -6.7 / -547.3
     - 0
     - pass
     - 621
     - fail (hold)
   * - ``bnh_rs_enc_lane`` (encoder lane)
     - P=8
     - 9,742
     - -284.6 / -62,606.8
     - 80.3 / 0
     - 513.6 / 0
     - 12.3 / 0
     - 0
     - pass
     - 370
     - fail (setup)
   * - ``bnh_burst`` (2 um halo)
     - 65536, 4
     - 43,932 + 8
     - not extracted
     - not extracted
     - not extracted
     - not extracted
     - 265
     - pass
     - 1,805
     - fail (DRC)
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
   * - ``bnh_ingress`` (6 um halo)
     - 65536, one class
     - 33,369 + 2
     - not extracted
     - not extracted
     - not extracted
     - not extracted
     - 665
     - pass
     - 899
     - fail (DRC)

Parameters are ``BUF_BYTES``, ``IRS_DEPTH`` and ``NUM_CLASSES`` where the unit
takes them. Cells of the three units that failed DRC are counted after clock
tree synthesis, because their final report stops when extraction refuses the
shorted nets.

What passed and what did not
----------------------------

Every unit that was routed is proved equal to its RTL by the equivalence
checker, with exit 0, the macros compared at their pins. Every net with two or
more pins is routed in every unit.

- ``bnh_la``, ``bnh_csr``, the decoder's Berlekamp-Massey and syndrome lanes
  (``bnh_rs_bm``, ``bnh_rs_syndrome``) and the reorder lookup pass every check at
  both corners. ``bnh_csr`` is checked with
  both clocks, so its crossings are not judged by the equivalence check.
- ``bnh_hdr_rx`` misses hold at the fast corner by 6.7 ps (TNS -547.3 ps),
  worst at ``u_dec_b.g_word[3].u_golay_dec.out_count[0]``. This is a matter of
  hold repair in the layout, whose 10 ps margin is taken from estimated
  parasitics, not of the RTL.
- The encoder lane misses setup at the slow corner by 284.6 ps. At depth 8 a
  lane takes eight symbols a cycle (P=8), and the path runs from the lane's
  message input ``msg[1]`` through the parity update to ``parity_q[213]``. The
  lane's inputs take the unit budget of 30 % of the cycle here. Synthesis of
  the whole chip, where ``msg`` comes from the encoder's own registers, misses
  the clock by 47 ps on the same kind of path, from ``u_irs_enc.s1_type_q[2]``
  to ``u_irs_enc.g_lane[4].u_lane.parity_q[234]``. The lane needs another
  pipeline stage or a split of its parity update at depth 8.
- Every unit with macros ends with router DRC violations at the pin edges of
  its macros (shorts, spacing and end-of-line rules on M4, where the pins lie
  between power rails on the same layer). Extraction refuses the shorted nets,
  so these layouts have no signed-off slack. The violations fell from facing
  pin edges 2 um apart (burst, rxchk) to 6 um (ingress), and the config now
  keeps 10 um. The transmit store was laid out at 6 um (113 violations), but
  its equivalence check was stopped before it ended, so it has no row. The ACK
  builder (16 macros, 10 um) still had 1,874 violations when its routing was
  stopped, so 10 um alone does not clear the macro pins.
- Not laid out yet: the decoder's root count, Chien-Forney and output packer
  modules, five of the six reorder modules, the ACK parser, and a new run of
  the transmit store, burst, rxchk and ingress. Their runs did
  not fit in the time on a machine shared with seven other jobs (load average
  70 to 100 on 8 cores).

Gate level
----------

``make gl`` synthesizes the whole top at the sign-off build and runs its
netlist with the kit's cell models in place of the RTL, through the file list
``dv/gl/bnh_gl.f`` and the wrapper ``dv/gl/bnh_top_gl.sv``, which keeps the
RTL's name and parameters.

The netlist has 832,872 cells (116,308 registers) and misses the clock in
synthesis by 47 ps, on the encoder lane path above.

- Reset from an unknown start (``tb_gl_reset``): the testbench holds both
  resets for 16 cycles with every input idle and known, then runs 200 cycles.
  It checks every control output each cycle, every data output while its
  valid is asserted, and each of the 17,950 flops with an asynchronous reset or
  set, once in reset and once after. It fails: every output is known, and every
  flop is known in reset, but 31 reset flops turn unknown after reset:
  ``u_rxchk.u_data.vop_seq`` (16 bits), ``u_ack.u_build.u_ranges.e_count`` (6),
  ``u_rxchk.sent_blocks`` (5), ``u_rxchk.sent_cls`` (2),
  ``u_rxchk.u_bitmap.m_ok`` and ``u_rxchk.u_bitmap.m_room``. Each is loaded on
  every cycle, with no enable, from a stage that holds no reset, and each is
  read only under its stage's valid, which stays low. They carry no unknown to
  an output in this test, but they are reset state that does not hold its
  reset value.
- Smoke test: the netlist in place of both instances of the top-level
  testbench did not finish. From a random two-state start it was stopped by
  the machine's memory limit twice (5.4 GB, no cycle reported). From an
  unknown start, with four states, it reached link-up at cycle 2,757, the same
  cycle as the RTL, and was stopped by the memory limit three times before the
  first burst completed (a fourth run was stopped by hand to leave memory for
  the layouts). The RTL smoke test of the same build passes in 80,595 cycles
  (``SIM=sim PARAMS=signoff TEST=smoke SEED=1 dv/scripts/run_test.sh``). The gate-level smoke
  test therefore stays unproven.
