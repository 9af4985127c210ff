.. ===========================================================================
.. layout.rst : place and route of the units and their figures
.. ===========================================================================

==================
Redondo-DSP Layout
==================

.. sectnum::

Flow
====

The subsystem is laid out unit by unit, because the whole design of about
470,000 cells is far past the 40,000 cells up to which a block is taken
whole. ``make pnr UNIT=name`` takes one unit of ``syn/pnr/units.txt``
through three steps, and each step writes into ``$(BUILD)/pnr/name``.

#. Synthesis of the unit's top module at the slow corner, with the same
   libraries and macro models as ``make synth``.
#. The stock OpenROAD-flow-scripts flow from that netlist to a routed and
   filled layout, with the router of the flow tools. The flow reads
   ``syn/pnr/config.mk`` and ``syn/pnr/unit.sdc``, which are the same files
   for every unit, and times the layout at the slow (WC) and the fast (BC)
   corner of the ASAP7 kit.
#. An equivalence check of the routed netlist against the unit's RTL, with
   the RAM macros as black boxes compared at their pins.

``scripts/pnr_report.py`` then reads the reports of each unit into one
table (section `Results`_). It fails on negative setup or hold slack at
either corner, on a DRC violation left by the router, on an unrouted or
open net, on an equivalence check that does not pass, and on a missing
report, a missing section or a line that it cannot read.
``make pnr-report`` prints the table of every unit. The tools, their
commands and the hooks of the flow are described in ``tools/README.rst``.
``make pnr`` runs outside CI.

Settings
--------

The settings of ``syn/pnr/config.mk`` are listed below. Every other setting
is the default of the flow for ASAP7.

==========================  ================================================
Setting                     Value
==========================  ================================================
corners                     WC (timing during the flow) and BC
standard cells              RVT, libraries of each corner
macros                      every RAM macro of the design, LEF and Liberty
                            of the kit, one model for both corners, empty
                            GDS allowed
macro halo                  2 µm
core utilization            30 %
placement density           0.60
pins                        every track on M4 and M6 (horizontal), M5 and
                            M7 (vertical)
hold margin                 20 ps over the need, in every repair
hold repair after the tree  without a limit on the cells added
==========================  ================================================

The flow's own hold repair adds at most a fifth of the design in delay
cells. The output pins of the subsystem must hold for 10 % of the period,
which on the AXI master alone takes more than that, so a hook repeats the
repair after the clock tree without the limit. Hold is repaired to 20 ps
over the need, because the slack after extraction moved by about that
much from the estimate that the repair works on (``ctrl`` missed by 13 ps
without the margin). A second hook reports setup
and hold slack at each corner by itself, after extraction, and counts the
signal nets without wires.

Units
=====

The units and the size of their netlists are listed below. Cells are those
of the synthesized netlist of each layout unit before layout, as
``make pnr`` gives them, and macros are counted apart. Where a unit of the
design is past 40,000 cells, the first line gives the whole unit and the
lines below it the modules that were laid out in its place.

=========================  ====================  =======  ========================  ===========================
Unit of the design         Layout unit           Cells    Macros                    Taken as
=========================  ====================  =======  ========================  ===========================
divider                    ``div``               2,881    none                      whole
one MAC/ALU slot           ``mac``               7,052    none                      whole
load-store unit            ``lsu``               12,529   none                      whole
issue                      ``issue``             19,429   none                      whole, without decode
register files             ``regfile``           27,147   none                      whole
decode                     ``decode``            1,298    none                      whole
fetch with the L1 cache    (``rdn_fetch``)       82,929   2 of 256x256              split
                           ``l1i``               31,733   4 of 64x256               L1 at 64 sets of 128
                           ``align``             15,832   none                      whole
                           ``btb``               10,534   none                      whole
AXI master                 ``axi``               2,542    none                      whole
control unit               ``ctrl``              5,892    none                      whole
one TDM port               ``tdm``               22,192   none                      whole
one DMEM bank              ``dmem_bank``         1,417    4 of 2048x39              bank without its arbiter
DMA                        (``rdn_dma``)         45,813   none                      split
                           ``mover``             18,881   none                      whole
L2                         (``rdn_l2``)          76,902   16 of 2048x39, 8 of       split
                                                          256x32
                           ``l2_data``           5,631    16 of 2048x39             whole
                           ``l2_tags``           1,081    8 of 256x32               whole
                           ``l2_decide``         803      none                      whole
                           ``l2_mshr``           777      none                      whole
                           ``l2_cmdq``           604      none                      whole
                           ``l2_ctrl``           1,278    none                      whole
converter                  (``rdn_asrc``)        82,819   8 of 128x64 (register     split
                                                          files)
                           ``asrc_proc``         24,347   none                      whole
                           ``asrc_lane``         10,504   none                      one of two lanes
                           ``asrc_fifo``         16,628   none                      whole
                           ``asrc_event``        11,426   none                      whole
                           ``asrc_regs``         9,512    none                      whole
                           ``asrc_buf``          294      8 of 128x64 (register     whole
                                                          files)
                           ``asrc_sched``        9        none                      whole
=========================  ====================  =======  ========================  ===========================

The L1 instruction cache alone is 56,658 cells at its full 128 sets, most of
them the tag array, which is held in registers. It is taken with
``SET_W`` = 6 (64 sets), which halves the tags and keeps every other part.
At full size the three modules add up to the 82,929 cells of the whole
fetch unit within 0.1 %, so the fetch unit holds no logic of its own worth
taking apart.

Some units cannot be taken as the requirement names them, because no module
of the RTL holds exactly that unit and the RTL is not changed for layout.

* Issue, decode and the register files are three instances of the core
  (``rdn_issue``, ``rdn_decode``, ``rdn_regfile``), so they are laid out
  apart. Decode holds no register.
* The per-bank arbiter of the data memory is a generate block of
  ``rdn_dmem``, not a module, so the bank (``rdn_dmem_bank``) is laid out
  without it.
* ``rdn_l2`` holds about 67,400 of its 76,902 cells in its own body (the
  per-set state, the pipeline registers and the line ECC), outside the six
  modules below it. Its set count does not shrink that logic (74,669 cells
  at 128 sets), and it cannot be laid out apart from its modules, so it is
  not laid out.
* ``rdn_dma`` holds about 27,000 cells outside its mover (the channel
  scheduler and the descriptor engine), which cannot be laid out apart from
  the mover, so only the mover is laid out.

The converter's modules add up to the whole converter, with its two MAC
lanes taken as one.

Constraints
===========

Clocks
------

Each unit is timed with the clocks of the subsystem's constraints, on the
clock ports that it has. Every unit has the core clock ``clk`` at 2778 ps
(360 MHz). The TDM port also has ``mclk`` at 20345 ps, its slave bit clock
``bclk`` on ``tdm_bclk_i`` at 40690 ps, and the clocks that it derives:
``bclk_div`` and ``bclk_pin`` from the falling edges of ``mclk``, and
``sclk_master`` and ``sclk_slave`` at the output of the clock mux. No clock
is relaxed.

Port delays
-----------

Every port has a maximum and a minimum delay, listed below. The APB, AXI,
interrupt and fault pins and the serial pins of the TDM port are pins of
the subsystem and take the figures of its constraints. Every other port is
a boundary between units. The units on either side of a boundary take
half the period each for setup. A boundary input may change at the clock
edge, and a boundary output must not change before it. Units that meet
setup and hold alone therefore also meet them when they are joined, apart
from the wires between them and the skew of the clock between them, which
the unit layouts do not see.

=====================  =====================================  =================  ========  ========
Group                  Ports                                  Clock              Max (ps)  Min (ps)
=====================  =====================================  =================  ========  ========
boundary inputs        every other input                      ``clk``            1389      0
boundary outputs       every other output                     ``clk``            1389      0
subsystem inputs       ``s_apb_*``, ``m_axi_*``               ``clk``            833       278
subsystem outputs      ``s_apb_*``, ``m_axi_*``,              ``clk``            833       -278
                       ``irq_host``, ``fault_*``,
                       ``tdm_bclk_oe``, ``tdm_fsync_oe``
mclk reset             ``mclk_rst_n``                         ``mclk``           6104      0
serial inputs          ``tdm_fsync_i``, ``tdm_sdin``          falling ``bclk``   10173     2035
                                                              and ``bclk_pin``
serial outputs         ``tdm_fsync_o``, ``tdm_sdout``,        rising ``bclk``    10173     -2035
                       ``tdm_sdout_oe``                       and ``bclk_pin``
=====================  =====================================  =================  ========  ========

``tdm_bclk_o`` carries the forwarded master clock and has no delay, as in
the subsystem's constraints.

Exceptions
----------

The exceptions are listed below, each with its reason. They all belong to
the TDM port. The constraints hold no false path, multicycle path or delay
limit.

========================  ================================  ================================================
Exception                 Applies to                        Reason
========================  ================================  ================================================
asynchronous groups       ``clk``, the ``mclk`` family,     every crossing passes a synchronizer or a Gray
                          ``bclk`` with ``sclk_slave``      frame counter
physically exclusive      ``sclk_master``, ``sclk_slave``   the mux passes one clock at a time
no inferred gating check  gates of ``u_edge_mux`` and       the checks pair the rising and the falling bit
                          ``u_clk_mux``                     clock, which the edge mux never passes together,
                                                            and each mux switches only while its inputs are
                                                            low
========================  ================================  ================================================

Synthesis keeps both muxes as modules and infers no gating check, so the
last exception applies to the layout alone.

Results
=======

The figures of every unit are listed below, as ``make pnr UNIT=name``
measured them for the unit in the first column and as
``scripts/pnr_report.py`` reads them. Slacks are in picoseconds, after
extraction of the routed layout. WS is the worst slack and TNS the sum of
the negative slacks of all endpoints, of setup and hold at each corner.
DRC counts the violations left by the router, and unrouted counts the
signal nets without wires together with the opens found in the wiring.
Reg WS is the worst setup slack of the paths from register to register
inside the unit, which does not depend on the budgets of its ports. It
is marked - for the units without registers (``decode``, ``l2_decide``)
and for those that ran before it was reported. Minutes are the wall time of
synthesis, layout and equivalence together, on a machine shared with
other work and loaded several times over, and the commit is the one that
the unit ran from.

==============  ======  =========  ==========  ========  =========  ====  ========  =====  =======  ========  ========
Unit            Corner  Setup WS   Setup TNS   Hold WS   Hold TNS   DRC   Unrouted  Equiv  Minutes  Reg WS    Commit
==============  ======  =========  ==========  ========  =========  ====  ========  =====  =======  ========  ========
``div``         WC      200.3      0           66.7      0          0     0         pass   3.2      374.1     496698d
                BC      832.6      0           28.4      0          0     0                         1,612
``mac``         WC      -709.5     -83,455     77.8      0          0     0         pass   4.6      -         4ab52f9
                BC      -347.6     -33,808     27.5      0          0     0                         -
``lsu``         WC      -766.9     -165,169    15.2      0          0     0         pass   6.2      -         4ab52f9
                BC      -373.7     -80,818     8.1       0          0     0                         -
``issue``       WC      -285.4     -138,508    36.7      0          0     0         pass   6        637.3     496698d
                BC      -144.9     -68,470     19        0          0     0                         1,751
``regfile``     WC      -651       -359,212    72.7      0          0     0         pass   7.5      2,270     496698d
                BC      -333.7     -177,915    30.8      0          0     0                         2,539
``decode``      WC      -701.2     -128,521    17.7      0          0     0         pass   1.7      -         496698d
                BC      -344.7     -62,776     9.2       0          0     0                         -
``l1i``         WC      -652.7     -1,922      31.5      0          0     0         pass   11.8     559.9     78ec4ff
                BC      -327.6     -965.8      35.1      0          0     0                         1,715
``align``       WC      -78        -152.2      52.7      0          0     0         pass   5.8      698       74ba02c
                BC      -37.9      -74         27.3      0          0     0                         1,777
``btb``         WC      -1,148     -42,329     76.1      0          0     0         pass   4.5      1,263     45b3cc8
                BC      -570.8     -20,886     34.3      0          0     0                         2,033
``axi``         WC      -84.9      -236.1      53.4      0          0     0         pass   3.3      -         4ab52f9
                BC      -41.5      -116.5      16.7      0          0     0                         -
``ctrl``        WC      568.3      0           79.6      0          0     0         pass   4.2      -         4ab52f9
                BC      1,002      0           24.2      0          0     0                         -
``tdm``         WC      557.4      0           51.2      0          0     0         pass   5.3      1,104     496698d
                BC      1,006      0           24        0          0     0                         1,996
``dmem_bank``   WC      -53.1      -53.1       48.6      0          0     0         pass   3.6      -         4ab52f9
                BC      -26.6      -26.6       24.1      0          0     0                         -
``mover``       WC      -265.4     -21,707     74.6      0          0     0         pass   9.8      851.7     4ab52f9
                BC      -137.8     -10,970     33.7      0          0     0                         1,846
``l2_data``     WC      -23.9      -41.6       -279.6    -1,694     0     0         pass   9.3      2,322     78ec4ff
                BC      613.8      0           -184.2    -2,185     0     0                         2,484
``l2_tags``     WC      323.3      0           101.5     0          0     0         pass   2.6      2,439     78ec4ff
                BC      788.5      0           31.6      0          0     0                         2,537
``l2_decide``   WC      -744.6     -62,745     51        0          0     0         pass   2.4      -         45b3cc8
                BC      -360.8     -30,605     25.5      0          0     0                         -
``l2_mshr``     WC      -146.6     -1,859      57.6      0          0     0         pass   3.1      2,111     78ec4ff
                BC      -73.6      -931.7      23.7      0          0     0                         2,455
``l2_cmdq``     WC      -69.1      -135.1      56        0          0     0         pass   2.5      2,164     78ec4ff
                BC      -32.1      -63.9       22.4      0          0     0                         2,480
``l2_ctrl``     WC      513.9      0           59.6      0          0     0         pass   3.5      1,600     74ba02c
                BC      975.4      0           23.1      0          0     0                         2,215
``asrc_proc``   WC      208.2      0           74.3      0          0     0         pass   6.3      487.8     496698d
                BC      843.7      0           33.9      0          0     0                         1,675
``asrc_lane``   WC      394.9      0           71.7      0          0     0         pass   4.9      776.1     74ba02c
                BC      896.5      0           32.3      0          0     0                         1,822
``asrc_fifo``   WC      -399.7     -13,863     74.7      0          0     0         pass   4.8      1,706     496698d
                BC      -202.2     -6,988      31.5      0          0     0                         2,255
``asrc_event``  WC      345.6      0           78.8      0          0     0         pass   4.5      1,561     45b3cc8
                BC      904.4      0           34.8      0          0     0                         2,198
``asrc_regs``   WC      -84.2      -272.2      38.8      0          0     0         pass   4.7      1,412     45b3cc8
                BC      -42.5      -135        21        0          0     0                         2,114
                -       not read
``asrc_buf``    WC      -          -           -         -          451   -         none   2.7      -         74ba02c
                BC      -          -           -         -          451   -                         -
``asrc_sched``  WC      -112.5     -312.4      60.4      0          0     0         pass   1.8      2,532     74ba02c
                BC      -52.5      -145.3      25.4      0          0     0                         2,659
==============  ======  =========  ==========  ========  =========  ====  ========  =====  =======  ========  ========

Every unit but ``asrc_buf`` is routed with no DRC violation and no
unrouted net, and the routed netlist of each of them is equivalent to its
RTL. Of the 27 units, 8 meet every figure at both corners (``div``,
``ctrl``, ``tdm``, ``l2_tags``, ``l2_ctrl``, ``asrc_proc``,
``asrc_lane`` and ``asrc_event``). The units at commits 4ab52f9, 78ec4ff
and 74ba02c ran before the third round of core cuts was merged (88263f1).
That round changed only issue, decode, the register files and the
divider, which ran after it. The commits after 4ab52f9 change only the
reports, the units without a clock port and the clock list of the
equivalence check.

Most units miss setup, and the misses are listed in the known issues of
the README. Almost every failing endpoint is an output port, whose path
starts at a register of the unit or at one of its inputs and must arrive
within half the period (1389 ps). The register-to-register paths inside
every unit where they were reported meet the core clock at both corners. A miss of this kind says
that the unit spends more than half of the period on its side of a
boundary, and the unit on the other side may well spend less. Whether the
joined path meets is decided by the whole-design timing of ``make synth``,
not by these figures. The misses of another kind are these:

* ``mac`` also misses on 40 registers that its inputs reach (the operands
  of EX1), within half the period as well.
* ``l2_data`` misses hold at the write-data pins of its 2048x39 macros, by
  up to 280 ps at WC, after its repair had filled the rows it could reach,
  and setup on 3 macro pins by up to 24 ps.
* ``asrc_buf`` ends routing with 451 violations on M4 and M5 around the
  pins of its eight register files, whose rows the floorplan packs close
  together. Extraction then refuses its 6 shorts, so no slack is reported
  for it.
* ``decode`` and ``l2_decide`` hold no register, so all of their paths run
  from an input to an output, and the budgets leave them no time at all.

An earlier set of runs gave the boundaries 30 % of the period outside the
unit, as the subsystem's constraints do for its pins. Under that share
``div``, ``mac``, ``lsu``, ``issue``, ``ctrl``, ``axi``, ``dmem_bank`` and
``tdm`` met setup at both corners (commits 593491d and 7437ca7). Shares of
30 % on both sides of a boundary leave 140 % of the period to the joined
path, so they are not kept.


Equivalence
===========

The routed netlist (``6_final.v``) of each unit is compared with its RTL
by the equivalence checker. The RAM macros are black boxes, compared at
their pins. The check runs in mode ``replace`` with free registers: each
power-up state of the netlist must act as some power-up state of the RTL,
and registers may be merged, copied or moved by synthesis and by the repair
steps of the layout. Every clock port of the unit is listed. The TDM port
has three clocks, so its check runs with the rule on clock and reset pulses
off, which leaves glitches and crossings unchecked. Only a pass counts, and an undecided check
fails the unit. No check was undecided.

Not run
=======

The parts of the design below are not laid out, and nothing is claimed
for them.

* The own logic of ``rdn_l2`` (about 67,400 cells) and of ``rdn_dma``
  outside its mover (about 27,000 cells), for the reasons given in section
  `Units`_.
* The arbiter of each data memory bank, which is a generate block of
  ``rdn_dmem``.
* The logic of ``rdn_core`` and ``rdn_dsp_top`` outside their units, the
  wires between units and the clock tree of the whole design.
* The second MAC/ALU slot, the other seven data memory banks and the other
  three TDM ports, which are copies of the units laid out.

No gate-level simulation of a routed netlist is part of ``make pnr``.
