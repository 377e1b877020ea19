Implementation notes
====================

Allemande-MXP is synthesized, timed, laid out and checked at gate level unit by
unit on ASAP7, with the stock OpenROAD flow and one configuration
(``syn/config.mk``) and one SDC (``syn/constraint.sdc``) for every build. The
block is too large for any of these steps in one piece, so each step works on
unit netlists and joins them only where it must. None of these runs is part of
CI.

Constraints
-----------

The clock is 2,222 ps (450 MHz), with 50 ps of setup and 10 ps of hold
uncertainty. The clock pin of every RAM macro gets 50 ps of hold uncertainty
instead, so the macro inputs are signed off with 40 ps more hold margin than
the flops.
The macro asks for 50 ps of hold on its inputs, and its clock pin can sit a
few picoseconds after that of the flops that drive them. OpenSTA replaces
rather than adds a pin's uncertainty, so the setup uncertainty of 50 ps is
given on that pin as well. On the netlist of ``make pnr-size-tbuf-bank-c8``
this changes exactly the 266 macro input checks at each corner, by 40 ps of
hold slack, and no flop check. Every unit input and output has a maximum delay of 0.3 of the
period and a minimum of 40 ps on inputs and 0 ps on outputs, so a path from an
input straight to an output has 839 ps.

Port delays are taken from the clock pin of one flop of the build (the
reference pin). A neighbouring unit's flops sit on the same balanced tree, so
after the clock tree is built both ends of a port path see its insertion
delay. Without the reference every input fails hold and the reset fails
removal by that delay. Before the clock tree the reference adds nothing.

Synthesis
---------

``make syn-<unit>`` synthesizes one unit and times its netlist at the slow (WC)
corner. Units that ``am_top`` builds with another parameter have builds of
their own (``ohm-port1``, ``ltx-port1``, ``gdm-port1``, ``tbuf-egress``).

``make synth`` synthesizes every unit build, two at a time, and ``am_top``'s
own logic with the units as black boxes. One OpenSTA session then links the
block from the unit netlists and times it with constraints on ``am_top``'s
ports only. The unit syntheses take about two hours, and the OpenSTA session
needs 10 GB. No synthesis log shows a latch, a combinational loop or a
dropped initial value.

The figures below are from ``make synth`` on the RTL of 4aadf65, at the WC
corner before placement, and every unit netlist was synthesized from that
RTL. The block meets by +209.8 ps (TNS 0) over 2,664,795 cells, 358,623 flops
and 50 macros, and its worst path runs from the table bank flag of am_gmx
(``gmx_tx_bank``) to the lag registers of am_pace. The worst hold slack is
-1.7 ps, but it is taken with an ideal clock before any hold repair, so it is
not a sign-off figure. The RTL column is the last change to the unit's file
list at or before 4aadf65. "Inside" is the worst path that starts and ends in
the instance, and "into it" the worst path that ends in it from another unit
or a port.

Timed alone against the port budget of the SDC (``make syn-amp``, RTL of
4aadf65), am_amp meets by +113.8 ps on its unregistered read path from the
mapper to the ingress buffer (``gmx_amp_rd`` to ``amp_tbuf_rd_ctx``), and by
+909.5 ps between its own registers.

.. list-table::
   :header-rows: 1

   * - Instance
     - Netlist
     - Worst slack inside (ps)
     - Worst slack into it (ps)
     - Cells
     - Flops
     - Macros
     - RTL
   * - am_top own logic
     - am_top
     - 2,042.8
     - 1,634.4
     - 5,122
     - 2,666
     - 0
     - 4f4d493
   * - u_amp
     - am_amp
     - 909.5
     - 615.2
     - 389,578
     - 50,105
     - 0
     - 4f4d493
   * - u_csr
     - am_csr
     - 622.3
     - 899.4
     - 71,202
     - 9,764
     - 2
     - d20bec3
   * - u_fecd0
     - am_fecd
     - 1,288.5
     - 1,797.3
     - 185,235
     - 20,819
     - 4
     - 7ae692d
   * - u_fecd1
     - am_fecd
     - 1,288.5
     - 1,809.4
     - 185,235
     - 20,819
     - 4
     - 7ae692d
   * - u_gdm0
     - am_gdm
     - 1,084.8
     - 896.5
     - 92,023
     - 17,103
     - 2
     - 9904f79
   * - u_gdm1
     - am_gdm_port1
     - 1,084.8
     - 896.5
     - 92,023
     - 17,103
     - 2
     - 9904f79
   * - u_gmx
     - am_gmx
     - 858.4
     - 959.1
     - 181,541
     - 24,827
     - 0
     - 550faf4
   * - u_looh
     - am_looh
     - 782.8
     - 857.8
     - 244,659
     - 35,935
     - 19
     - e8ef1df
   * - u_lrx0
     - am_lrx
     - 1,416.1
     - 1,436.8
     - 18,722
     - 2,331
     - 0
     - d20bec3
   * - u_lrx1
     - am_lrx
     - 1,416.1
     - 1,433.6
     - 18,722
     - 2,331
     - 0
     - d20bec3
   * - u_ltx0
     - am_ltx
     - 1,377.5
     - 1,388.1
     - 113,867
     - 19,428
     - 0
     - d20bec3
   * - u_ltx1
     - am_ltx_port1
     - 1,319.1
     - 1,394.2
     - 114,198
     - 19,428
     - 0
     - d20bec3
   * - u_ohm0
     - am_ohm
     - 1,477.1
     - 1,456.1
     - 24,126
     - 4,105
     - 0
     - 7ae692d
   * - u_ohm1
     - am_ohm_port1
     - 1,475.7
     - 1,446.5
     - 24,155
     - 4,105
     - 0
     - 7ae692d
   * - u_pace
     - am_pace
     - 537.6
     - 209.8
     - 215,431
     - 27,436
     - 0
     - 5828e89
   * - u_snc
     - am_snc
     - 1,604.3
     - 1,333.4
     - 8,948
     - 1,207
     - 1
     - d20bec3
   * - u_tbuf_egr
     - am_tbuf_egress
     - 354.1
     - 907.9
     - 369,457
     - 39,949
     - 8
     - dc30703
   * - u_tbuf_ing
     - am_tbuf
     - 693.8
     - 264.7
     - 310,551
     - 39,162
     - 8
     - dc30703

The pacer and the egress buffer meet through a registered read and a
registered refusal. The unit outputs that still follow a unit input in the
same cycle are listed in the interface (Paths between units).

Layout builds
-------------

``make pnr-<build>`` lays out one build in ``build/pnr/<build>`` and ends with
``scripts/pnr_summary``, which fails on an unrouted net, a router DRC
violation or negative setup or hold slack at WC or BC. ``make pnr`` runs every
build in turn and lists the ones that missed. ``make pnr-size-<build>`` stops
after synthesis and prints the cells and macros, which decides how a unit is
split.

We split the block into builds as follows:

* A unit of up to about 40,000 cells is laid out whole (``snc``, ``lrx``,
  ``ohm``).
* A larger unit whose size follows the context count is laid out with 8
  contexts on the full 80 slots (``csr-c8``, ``gmx-c8``, ``pace-c8``). The
  reduced build is described in the specification (Reduced build). A
  reduced build takes its netlist from ``make synth-units SYN_CONTEXTS=8``
  when one is in ``PNR_SYN_BUILD``.
* A unit or sub-module that is still larger is split along its own
  hierarchy. Each sub-module is laid out alone, and the logic around the
  sub-modules is cut out by ``syn/pnr_cut.tcl`` as a build of its own
  (``-own``). This splits am_fecd and am_ltx, which keep their size at any
  context count, and am_gdm, am_looh and am_amp at 8 contexts.
* am_tbuf is laid out whole at a reduced size in each direction, and one of
  its banks at 8 contexts for the RAM macro.
* A build that stands for one instance of ``am_top`` takes the parameters of
  that instance, which ``scripts/pnr_params`` reads from an elaboration of
  ``am_top``.

The flow runs at 40% utilization and a placement density of 0.55. Hold is
repaired 20 ps past zero after the clock tree, and setup 20 ps past zero, to
cover the change from placement estimates to routed parasitics.
``tbuf-small-egress`` repairs setup 100 ps past zero instead (Setup in the
reduced egress buffer). At the RAM macro inputs the hold repair works to 50 ps
more hold uncertainty than the SDC gives (Hold at the RAM macros). The
incremental repair after global route is skipped, because on this flow it has
left detailed routing stopping on DRT-9419. Slack at WC and BC is read from
the routed database and its extracted parasitics, one corner at a time, by
``syn/pnr_corners.tcl``. The flow stops at its final report, and no GDS is
written.

Cells in the layout table are the instances with a signal pin (logic, buffers
and tie cells), without fill, decap and tap cells. Utilization is those cells
and the macros over the core area. Wall time and peak memory cover the whole
run with synthesis, and were taken with other builds on the machine.

Hold at the RAM macros
~~~~~~~~~~~~~~~~~~~~~~

Hold repair after the clock tree times the tree from placement estimates of
its wires. These put the register clock leaves later than the routed tree
does, because the register tree has long wires whose estimated delay and slew
are two to four times the routed ones. The macro clock runs through a chain of
delay buffers with short wires, and its estimate is within 5 ps of the routed
arrival. The repair therefore counts on skew at the macro inputs that routing
takes away. Flop-to-flop checks see the error at both ends and keep their
margin.

In the third run of ``tbuf-bank-c8`` (377c608) the repair met its 20 ps margin
at every macro input, with +20.1 ps at BC on the worst. The routed database
missed by 28.3 ps at BC on the same pins, with the same 691 hold buffers in
place, since no later stage removes or resizes them. On ``wd_in[54]`` the clock
of the launching flop fell from 167.1 ps to 115.7 ps, the macro clock from
126.2 ps to 121.7 ps and the data path from 82.1 ps to 77.7 ps. Over the 266
macro inputs the loss was 27 to 51 ps in ``tbuf-bank-c8`` and 18 to 47 ps in
``tbuf-bank-egress-c8``. The macro inputs keep more than 29 ps at WC, so BC
decides.

We therefore repair hold at the macro inputs with 50 ps more uncertainty than
the SDC gives (``MACRO_HOLD_REPAIR_MARGIN``), and sign off with the SDC value:

* Before the clock tree is built, ``syn/cts_pre.tcl`` reads the SDC
  uncertainty at each macro clock pin from a hold check at its inputs and adds
  the margin.
* ``syn/cts_post.tcl`` sets the SDC value back before the stage writes its
  database and SDC, so global route, detailed route and the corner checks use
  50 ps.
* The flow's 20 ps hold margin still applies on top and covers the variation
  of the routed tree between runs.
* A margin on the whole build is not used, because 60 ps on every flop reached
  the hold buffer limit at the clock tree step. The limit is 20% of the
  instances, about 2,077 in ``tbuf-bank-c8`` and 2,463 in
  ``tbuf-bank-egress-c8``.

We ran the clock tree and global route steps of the flow
(``do-4_1_cts``, ``do-4_cts`` and ``do-5_1_grt`` of the flow's Makefile) with
the margin, on copies of the placed databases of the runs above, with one
thread. No detailed route has run with it. The predicted routed slack takes
the global route estimate of each new data path, scaled by the ratio of routed
to estimated delay on the same pin in the earlier run (0.89 to 1.00), and the
clock arrivals of the earlier routed tree. That tree is unchanged, because the
margin acts only after the tree is built. Applied to the earlier run's own
global route, the same prediction came within 9 ps of its routed slack.

.. list-table::
   :header-rows: 1

   * - Build
     - Repair margin at the macros (ps)
     - Hold buffers
     - Worst macro input hold at BC after the clock tree (ps)
     - After global route (ps)
     - Routed (ps)
   * - tbuf-bank-c8
     - 0
     - 691
     - 20.1
     - -9.5
     - -28.3
   * - tbuf-bank-c8
     - 50
     - 1,755
     - 70.0
     - 41.8
     - 14 to 27 (predicted)
   * - tbuf-bank-egress-c8
     - 0
     - 620
     - 20.0
     - 0.9
     - -18.1
   * - tbuf-bank-egress-c8
     - 50
     - 1,678
     - 70.1
     - 45.0
     - 18 to 33 (predicted)

With the margin, the global route estimates of WC setup (34.5 ps and
-3.5 ps, against 32.0 ps and -5.8 ps before) and of BC hold away from the
macros (34.1 ps and 45.2 ps, against 34.1 ps and 44.7 ps) are no worse.
Global route has no overflow in either build. The other builds with macros
(``snc``, ``fecd-delay``, ``csr-c8``, ``gdm-c8`` and ``looh-c8`` with 19)
have not run with the margin, and their hold buffer count against the limit is
not known.

Layout results
~~~~~~~~~~~~~~

The table of finished builds is in the README. The core areas are 9,797 um²
(``snc``), 594 um² (``ltx-scr``) and 10,105 um² (``tbuf-bank-c8``).

* ``snc``: the worst setup check at WC is the recovery of the reset
  (944.7 ps), and the worst register path has 1,010.7 ps. Hold is closest at
  BC on a write data pin of the RAM macro (20.4 ps). The first router
  iteration left 2,887 violations, and seven iterations cleared them.
* ``tbuf-bank-c8`` and ``tbuf-bank-egress-c8`` meet at aba39b0 with the
  repair margin at the macros, at +21.0 and +22.7 ps of BC hold. Their
  earlier runs without it missed hold at BC by 28.3 and 18.1 ps on the write
  data pins of the RAM macro (Hold at the RAM macros). The egress bank has the
  smallest WC setup slack of any build that met (+10.1 ps).
* ``gdm-delay-c8`` (2 macros) meets with +19.2 ps of BC hold at aba39b0.
* ``looh-engine-c8`` (13 macros) stopped in global route at aba39b0 with 656
  overflowing edges, 457 of them on M6, after the repair at the clock tree
  had added 1,870 hold buffers. The whole build uses 15.6% of its routing
  resources, so the overflow is local.
* ``lrx`` met at 5fb123a. Its first router iteration leaves about 10,700
  violations, mostly end-of-line keep-out on M2, which later iterations clear.
* ``tbuf-small-egress`` (aba39b0) routes with no violation and meets hold, but
  missed setup at WC by 37.3 ps on 424 endpoints (Setup in the reduced egress
  buffer).

Setup in the reduced egress buffer
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every failing path of ``tbuf-small-egress`` starts at the read context
register (``ra_ctx_q``). It runs through the context compare of the read
bypass, the read and write steps of the same cycle and the enqueue into the
bank staging queues, about 25 cells with three buffered nets of fanout 18, 23
and 32. The failing endpoints are:

* the tags, data and start flags of the bank staging queues (332);
* the pool chain (57);
* the context state (31);
* the write bypass state (4).

The repair after the clock tree left +26.0 ps at its worst endpoint. On the
cells of the routed worst path (``g_bank[7].u_bank.data_q[14]``) the placement
estimate gave +35.5 ps, global route -22.6 ps and the routed database
-37.3 ps. The data path grew by 73.4 ps, with 50.7 ps in the wires and 24.2 ps
in the cells from the added load and slew. The wires of the three buffered
nets took 15.0 ps (fanout 32), 9.4 ps (fanout 23) and 6.9 ps (fanout 18) of
it. The clock tree came out about 76 ps earlier at both ends, which moved the
check by less than 1 ps. Over the 424 endpoints the slack fell by 46 to 82 ps
from the placement estimate to the routed database, and by 48 to 73 ps of that
at global route.

We therefore repair setup 100 ps past zero in this build only
(``PNR_FLOW_tbuf-small-egress`` in ``syn/pnr.mk``). The clock, the SDC and the
sign-off checks stay those of every build. A larger margin on every build has
not been run, and would change the repair of builds that already meet.

We ran the clock tree and global route steps with the margin on a copy of the
placed database, with one thread. No detailed route has run with it. The
repair resized 19 cells and added 11 buffers, and hold repair added the same 2
buffers as before. Global route has no overflow, and its BC hold estimate is
unchanged at 22.2 ps. The routed slack is predicted from the global route
estimate of each endpoint plus the change from global route to routing on the
same endpoint in the earlier run (-15.6 to +14.1 ps). The lower figure assumes
the largest of those changes on the worst endpoint.

.. list-table::
   :header-rows: 1

   * - Setup repair margin (ps)
     - Worst WC setup after the clock tree (ps)
     - After global route (ps)
     - Routed (ps)
   * - 20
     - 26.0
     - -38.0
     - -37.3
   * - 100
     - 100.1
     - 27.6
     - 12.0 to 21.8 (predicted)

Split builds
~~~~~~~~~~~~

Every sub-module build has the ports and parameters of one instance in the
block, and a cut build holds the logic of one module outside the sub-modules
that are laid out alone.

* am_fecd is laid out as its five sub-modules, and am_ltx as its skew FIFO,
  RS encoder and scrambler and the pipeline around them (``ltx-own``).
* am_gdm has 43,159 cells at 8 contexts. Its payload delay line is laid out
  alone with its two macros (``gdm-delay-c8``), and the rest of the unit is
  cut out around it (``gdm-own-c8``).
* am_looh has 56,717 cells and 19 macros at 8 contexts. Its engine is laid out
  with the state, TTI and counter memories (``looh-engine-c8``, 13 macros),
  and so are one transmit tap (``looh-tap-c8``, the outer one, as the inner
  one is the same) and one of the four receive taps (``looh-tap-rx-c8``). The
  job queues with their six memories, the prepared overhead, the egress stage
  and the registers are cut out around them (``looh-own-c8``).
* am_amp is laid out as its table copy (``amp-tbl-c8``), one receive demux
  (``amp-dmx-c8``, the same in both ports) and the status logic around them
  (``amp-own-c8``). Its transmit mux has 69,121 cells, so the descriptor
  queues (``amp-queue-c8``) and the word assembly (``amp-asm-c8``) are laid
  out alone, and the rest of the mux is cut out around them
  (``amp-mux-own-c8``).

In a cut build every pin of a sub-module instance becomes a port and takes the
unit's port delays. A net that runs from one port to another without passing a
cell is left out, and so is an input that is then left with no load. These
nets are links between two sub-modules (the table copy of am_amp into the mux
and both demuxes) and sub-module pins that are also pins of the unit. They
carry no logic of the cut build, and in the block they run from one end to
the other without crossing it. With them, ``amp-own-c8`` had 8,213 port bits
for 7,599 cells, more than four times the pin slots of its die edge.

The flow's pin placer keeps two tracks between pins on M4 and M5 (0.048 um
pitch), so a die edge of length L has about L / 0.096 um pin slots. We take
the die from the synthesized area at 40% utilization with the 2 um core
margin. This gives 4,340 slots for ``tbuf-bank-c8``, whose layout reported
4,300. No build in the list uses more than 63% of its slots.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Port bits
     - Pin slots
     - Share
   * - ltx-own
     - 42,325
     - 3,195
     - 5,095
     - 63%
   * - gdm-own-c8
     - 35,498
     - 1,183
     - 4,837
     - 24%
   * - looh-own-c8
     - 24,875
     - 3,036
     - 9,419
     - 32%
   * - amp-mux-own-c8
     - 8,450
     - 1,077
     - 2,263
     - 48%
   * - amp-own-c8
     - 2,948
     - 439
     - 1,332
     - 33%
   * - fecd-syn
     - 33,237
     - 2,327
     - 4,571
     - 51%
   * - ltx-rsenc
     - 29,186
     - 2,308
     - 4,594
     - 50%

Builds above 40,000 cells
~~~~~~~~~~~~~~~~~~~~~~~~~

Three builds stay above 40,000 cells, and each would need a change to the
RTL to be split further.

* ``fecd-kes`` (46,750 cells) is the key-equation solver. Its ring of four
  iteration stages can be laid out as one stage (9,132 cells), but the logic
  around the ring then keeps the row queue, whose 2,048-bit input of
  syndromes gives it 2,922 port bits for 9,598 cells, 107% of its pin slots.
  If the row queue (``queue_q`` with its count and tag) moved into
  am_fecd_syn, the solver would take the 16 syndromes of one codeword at a
  time, and the ring stage and the logic around it could be laid out alone.
* ``ltx-fifo`` (47,524 cells) is the 32-entry skew FIFO of 264-bit entries,
  held in flops with one enable per entry and read through a 32-way
  multiplexer. Its only size parameter is the depth, and a shallower FIFO
  would lose a level of the read multiplexer. If the entry array and its read
  multiplexer became a module with a width parameter, instanced once for each
  half of an entry (the MFAS byte with lanes 0 and 1, then lanes 2 and 3),
  each half could be laid out alone at about half the cells.
* ``ltx-own`` (42,325 cells) is the seven-stage transmit pipeline around the
  FIFO, RS encoder and scrambler. It has 6,583 flops, 1,920 of them in seven
  256-bit registers and one 128-bit register, and no hierarchy left to cut.
  If stages 4 to 7 (FEC symbol pairs, parity insertion and the scrambled
  output) became a sub-module of am_ltx, the pipeline would be laid out as
  two builds of roughly half the size.

The am_gdm decoder alone (``am_gdm_dec``, 10,029 cells) has 2,855 port bits,
110% of its pin slots, which is why am_gdm is cut around its delay line
instead.

am_amp cannot be laid out whole at a reduced size the way am_tbuf is. It has
no size parameter, its 20 carrier entries and 256-bit words are fixed in
``am_pkg``, and at 8 contexts it has 161,786 cells, of which about 2,600 per
context. A whole am_amp under 40,000 cells would need the carrier count and
the word width as parameters of am_amp and its sub-modules, as am_tbuf has
``DATA_BITS``. With the port-to-port nets left out of the cut, ``amp-own-c8``
no longer needs that.

The am_tbuf builds
~~~~~~~~~~~~~~~~~~

am_tbuf is laid out whole at a reduced size in each direction (``tbuf-small``,
``tbuf-small-egress``), with the 4 contexts on 4 slots and the 12 pool pages
with a cap of 2 of the formal harness and a one-byte word. Their banks are 16
words deep, which the RAM wrapper keeps in flops, so they have no macro. One
of the eight RAM banks of each direction is laid out at 8 contexts with its
macro and write staging queue (``tbuf-bank-c8``, and ``tbuf-bank-egress-c8``
with the two writers of the egress buffer), because these are the only
am_tbuf builds with the macro. The reduced builds have 981 port bits, 23% and
21% of their pin slots.

At the 8-byte word of the harness the reduced builds have 79,529 and 89,061
cells, and at a 2-byte word 36,943 and 43,415, nearly all of the difference in
the bank arrays and staging queues.

The tables, pool and own logic of am_tbuf at 8 contexts are not laid out
alone. The cut builds of its own logic had 9,166 (ingress) and 11,451
(egress) port bits, because the pins of all eight banks became ports, which
is about twice the pin slots of their die edge. Leaving out the port-to-port
nets brings them to 8,667 and 11,249 only.

Build sizes
~~~~~~~~~~~

The rows with a make target come from ``make pnr-size-<build>`` at 23ba39c,
whose RTL is that of aba39b0. They were run one at a time under ``nice`` with
``PNR_CORES=1`` while other layout runs used the machine. The wall time is
that of the make command, and the memory is the peak of the flow's synthesis
step. The whole units and sub-modules that are split come from
``make pnr-size-<build>`` on the build list of aba39b0 (``looh-c8``,
``gdm-c8``, ``amp-mux-c8``) and from earlier syntheses at 8 contexts (the
whole am_amp from ``make synth-units SYN_CONTEXTS=8`` at f154359, the whole
ingress am_tbuf before that). None of the builds has been laid out at 23ba39c.

===================  ==================================  =======  ======  =========  ======  =====================================
Build                Why this build                      Cells    Macros  Wall time  Memory  Make target
===================  ==================================  =======  ======  =========  ======  =====================================
snc                  whole unit                          8,947    1       0.4 min    0.3 GB  ``make pnr-size-snc``
lrx                  whole unit                          18,722   0       0.6 min    0.4 GB  ``make pnr-size-lrx``
ohm                  whole unit, ``PORT`` 0              24,126   0       0.7 min    0.4 GB  ``make pnr-size-ohm``
fecd-syn             sub-module, syndromes               33,237   0       1.5 min    0.4 GB  ``make pnr-size-fecd-syn``
fecd-kes             sub-module, key-equation solver     46,750   0       1.3 min    0.4 GB  ``make pnr-size-fecd-kes``
fecd-chien           sub-module, one of 4 Chien engines  11,876   0       0.9 min    0.3 GB  ``make pnr-size-fecd-chien``
fecd-delay           sub-module, beat delay line         21,491   4       0.5 min    0.4 GB  ``make pnr-size-fecd-delay``
fecd-apply           sub-module, correction and output   36,734   0       1.3 min    0.4 GB  ``make pnr-size-fecd-apply``
ltx-fifo             sub-module, skew FIFO               47,524   0       0.8 min    0.4 GB  ``make pnr-size-ltx-fifo``
ltx-rsenc            sub-module, RS encoder              29,186   0       1.0 min    0.4 GB  ``make pnr-size-ltx-rsenc``
ltx-scr              sub-module, scrambler               1,268    0       0.2 min    0.3 GB  ``make pnr-size-ltx-scr``
ltx-own              unit logic outside the sub-modules  42,325   0       1.0 min    0.4 GB  ``make pnr-size-ltx-own``
csr-c8               reduced unit                        39,814   2       1.1 min    0.4 GB  ``make pnr-size-csr-c8``
gmx-c8               reduced unit                        34,417   0       1.1 min    0.4 GB  ``make pnr-size-gmx-c8``
pace-c8              reduced unit                        34,392   0       1.5 min    0.4 GB  ``make pnr-size-pace-c8``
gdm-delay-c8         sub-module, payload delay line      7,775    2       0.3 min    0.3 GB  ``make pnr-size-gdm-delay-c8``
gdm-own-c8           unit logic outside the delay line   35,498   0       0.9 min    0.4 GB  ``make pnr-size-gdm-own-c8``
looh-engine-c8       sub-module, overhead engine         13,383   13      0.6 min    0.3 GB  ``make pnr-size-looh-engine-c8``
looh-tap-c8          sub-module, transmit tap            4,216    0       0.3 min    0.3 GB  ``make pnr-size-looh-tap-c8``
looh-tap-rx-c8       sub-module, one of 4 receive taps   3,515    0       0.3 min    0.3 GB  ``make pnr-size-looh-tap-rx-c8``
looh-own-c8          unit logic outside engine and taps  24,875   6       1.4 min    0.4 GB  ``make pnr-size-looh-own-c8``
amp-tbl-c8           sub-module, table copy              5,068    0       0.2 min    0.3 GB  ``make pnr-size-amp-tbl-c8``
amp-queue-c8         sub-module of the mux, queues       39,118   0       0.8 min    0.4 GB  ``make pnr-size-amp-queue-c8``
amp-asm-c8           sub-module of the mux, assembly     27,050   0       0.6 min    0.4 GB  ``make pnr-size-amp-asm-c8``
amp-mux-own-c8       mux logic outside its sub-modules   8,450    0       0.5 min    0.3 GB  ``make pnr-size-amp-mux-own-c8``
amp-dmx-c8           sub-module, one of 2 demuxes        36,476   0       0.9 min    0.4 GB  ``make pnr-size-amp-dmx-c8``
amp-own-c8           unit logic outside the sub-modules  2,948    0       0.2 min    0.3 GB  ``make pnr-size-amp-own-c8``
tbuf-small           whole ingress unit, reduced size    29,248   0       1.4 min    0.4 GB  ``make pnr-size-tbuf-small``
tbuf-small-egress    whole egress unit, reduced size     36,086   0       2.0 min    0.4 GB  ``make pnr-size-tbuf-small-egress``
tbuf-bank-c8         sub-module, one of 8 ingress banks  9,211    1       0.5 min    0.3 GB  ``make pnr-size-tbuf-bank-c8``
tbuf-bank-egress-c8  sub-module, one of 8 egress banks   11,010   1       0.5 min    0.3 GB  ``make pnr-size-tbuf-bank-egress-c8``
looh-c8              whole reduced unit, split           56,717   19
gdm-c8               whole reduced unit, split           43,159   2
amp-mux-c8           sub-module, split                   69,121   0
amp                  whole unit at 8 contexts, split     161,786  0
tbuf                 whole ingress unit at 8 contexts    135,181  8
===================  ==================================  =======  ======  =========  ======  =====================================

The port 1 builds of am_ohm and am_gdm are not laid out.

Gate-level checks
-----------------

``make gls`` first synthesizes the block bottom-up at 8 contexts on the full
80 slots (``make gls-netlist``, the same as
``make synth-units SYN_CONTEXTS=8``). This leaves one netlist per unit build
and one of ``am_top``'s own logic in ``build/synth-c8/netlist``. A unit whose
elaboration at 8 contexts equals its full-size one, compared without source
line attributes, takes the full-size netlist from ``build/syn`` when one is
there. Two checks then run on that netlist, and ``make gls`` fails when the
synthesis or either check fails.

* ``make gls-top`` runs ``test-top-odu0-p0`` (``+TEST=odu0 +PORT=0``, seed 3)
  in the top-level testbench in Verilator, from random initial state. The
  bench's buffer and protection probes reach into the RTL hierarchy, so they
  are off. Yosys writes a model of every standard cell from the flow's
  Liberty files into ``build/gls``, and the RAM macros use the models in
  ``rtl/sim``. The PDK's own cell models ran about 17 times slower in
  Verilator on am_snc and gave other outputs from the first reset cycle.
* ``make gls-x`` runs ``dv/gls/tb_gls_reset.sv`` in Icarus with the PDK's own
  cell models and no initial values. It holds ``rst_n`` low for 10 cycles with
  the clock running, every valid low, every ready high and all data zero, and
  then releases it. It fails if any of the 15 control output bits
  (``tx0_valid``, ``tx1_valid``, ``egr_tvalid``, ``egr_tuser``,
  ``ing_tready``, the three AXI4-Lite readies, ``bvalid``, ``rvalid``,
  ``bresp``, ``rresp`` and ``irq``) is not 0 or 1 in the last cycle of reset
  or on any cycle from the 16th to the 512th after release. Unknown bits on the
  data outputs are counted but do not fail it.

In one piece Verilator would need about 27 KB per cell, some 35 GB for the
block. ``make gls-libs`` therefore verilates each unit netlist alone into a
library, two at a time (``GLS_LIB_JOBS``), and the bench links the libraries.
Verilator's own hierarchical mode is not used, because each of its block runs
parses the whole netlist. ``gls-top`` prints a ``PROGRESS`` line every 10,000
cycles (``+PROGRESS=``). Both checks fail when a netlist file is missing, and
at a wall-clock limit of 4 hours (``gls-top``) or 1 hour (``gls-x``).

Both checks passed on the netlist of the RTL of 4aadf65. am_lrx, am_fecd,
am_ltx and am_ohm (both ports) took their full-size netlists, and am_gdm's
port 1 took the netlist of port 0. ``gls-top`` ran 481,403 cycles in 983 CPU
seconds with 0 scoreboard errors, and ``gls-x`` passed with all 15 control
output bits known. The Icarus build of ``gls-x`` peaks at about 16 GB, so it
must not run beside a layout. In the
builds with 8 contexts some reads still go through a truncated context index
whose value is then discarded (the mapper, demapper and LO tap state of a slot
that is not a context), and none of them writes anything.

Simulation builds
-----------------

The top-level benches are built without coverage, because coverage adds about
75,000 points (one per instance) and makes the build several times longer.
``make COVERAGE=1 test-top-<name>`` still measures one. A plain -O1 build of
the top-level model runs 3,200 to 3,800 cycles per CPU second, and about 90%
of a run is spent in the RTL model.

* ``sim-top`` is built with profile feedback from gcc. Its per-cycle code is
  first built with counters and run on three short tests (a direct mix, AMP
  carriers, and LO overhead on carriers), and then built again from the
  counts. The model holds about 10 MB of code that runs every cycle, and the
  profile lays out the common paths together. A top-level test then takes 10
  to 40% less CPU time, and the build takes about 2.5 times as long (927
  against 371 CPU seconds on a loaded machine). The other builds are left
  plain, because each serves few test runs.
* ``sim-top-c8`` compiles its per-cycle code at -Og, because it serves one
  test.
* ``sim-top-facing`` splits its functions at 2,000 statements, because
  Verilator emits the scheduled functions of ``am_top`` once per chip (147 MB
  of C++ against 85 MB for ``sim-top``). This cuts its compile by about 30%
  at the same run time.
* A mutant copy compiles through the shared compiler cache, so only the
  output groups that its line changes are compiled again. No mutant runs a
  top-level test.
* ``make ci`` starts the top-level builds, the long tests and the mutants of
  long tests first, and the mutants of short tests fill the tail of the pool.
