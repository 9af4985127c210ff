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
517,000 cells is far past the 40,000 cells up to which a block is taken
whole. Each unit is timed at its ports by the budget that the whole design
leaves it, which ``make synth`` followed by ``make budgets`` writes into
``syn/pnr/budgets`` (section `Port budgets`_). ``make pnr UNIT=name`` takes
one unit of ``syn/pnr/units.txt`` through three steps, and each step writes
into ``$(BUILD)/pnr/name``.

#. Synthesis of the unit's top module at the slow corner, with the same
   libraries and macro models as ``make synth``.
#. The stock OpenROAD-flow-scripts flow from that netlist to a routed and
   filled layout, with the router of the flow tools. The flow reads
   ``syn/pnr/config.mk``, ``syn/pnr/unit.sdc`` and the unit's budget file,
   and times the layout at the slow (WC) and the fast (BC) corner of the
   ASAP7 kit.
#. An equivalence check of the routed netlist against the unit's RTL, with
   the RAM macros as black boxes compared at their pins.

``scripts/pnr_report.py`` then reads the reports of each unit into one
table (section `Results`_), with the commit that each unit ran from. It
fails on negative setup or hold slack at either corner, on a DRC violation
left by the router, on an unrouted or open net, on an equivalence check
that does not pass (an undecided check included), on a run from
uncommitted changes, and on a missing report, a missing section or a line
that it cannot read.
``make pnr-report`` prints the table of every unit. The tools, their
commands and the hooks of the flow are described in ``tools/README.rst``.
``make pnr`` runs outside CI.

Settings
--------

The settings of ``syn/pnr/config.mk`` are listed below. Every other setting
is the default of the flow for ASAP7. A unit may add settings of its own in
``syn/pnr/units/<unit>.mk``, listed further below.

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

The settings of single units are listed below.

=============  ============================================  ==============================================
Unit           Setting                                       Reason
=============  ============================================  ==============================================
``l2_data``    macro halo 10 µm, core utilization 20 %       the write data runs from the ports to the data
                                                             pins of 16 macros with no register, and its
                                                             hold repair needs rows beside those pins
``asrc_buf``   die of 200.88 by 60.48 µm, the eight          the macro placer left some pin edges at
               register files in one row, mirrored, pin      offsets from the M4 and M5 tracks where the
               edges at 17.5 µm plus multiples of            router extended the pins into the 24 nm gap
               24.192 µm                                     before the register files' M4 power rails
=============  ============================================  ==============================================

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

Every port has a maximum and a minimum delay. The APB, AXI, interrupt and
fault pins and the serial pins of the TDM port are pins of the subsystem
and take the figures of its constraints, listed below.

=====================  =====================================  =================  ========  ========
Group                  Ports                                  Clock              Max (ps)  Min (ps)
=====================  =====================================  =================  ========  ========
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

Every other port is a border between units and takes the time that the
whole design leaves it (section `Port budgets`_).

``tdm_bclk_o`` carries the forwarded master clock and has no delay, as in
the subsystem's constraints.

Port budgets
------------

The budget of a port comes from the timing of the whole design as
``make synth`` builds it. Synthesis keeps every module of
``syn/pnr/units.txt`` whole, so its netlist has the borders of the layout
units. ``make budgets`` reads that netlist with the static timer of the
OpenROAD tools and writes one constraint file per unit,
``syn/pnr/budgets/<unit>.sdc``, which is committed. The flow appends it to
``syn/pnr/unit.sdc``, and a unit without one is not run. The figures of a
port bit are given below.

==========  =========================================  ==================================================
Port        Max delay                                  Min delay
==========  =========================================  ==================================================
input       latest arrival at the pin                  earliest arrival at the pin
output      period less the earliest required time of  less the latest hold need of the loads beyond the
            the loads beyond the pin                   pin (their arrival less their hold slack)
==========  =========================================  ==================================================

Where a module has several instances (the MAC/ALU slots, the data memory
banks, the TDM ports), each bit takes the worst of them. Max times count a
wire load for every sink of a net, at the figure of the synthesis estimate
(0.177 fF), and min times count no wire, which errs on the safe side for
hold. Synthesis does not time hold, and its own path report took some
6 s per pin on the whole design, so the static timer reads the times
instead. A pin that no timed path of the design crosses (a constant, an
unread output or a crossing into another clock) leaves the unit the whole
period and is held at the clock edge. The latest arrival and the earliest
required time of a pin are those of the joined path through it, so the
two sides of a border add up to the period less its slack in the whole
design. ``make budgets`` fails where a border takes more than the period.

The budgets of commit 660f043 cover 29,184 border pins, of which 2,280
have no timed path. No border takes more than the period. The tightest
border is the input of ``u_core.u_fetch.u_align`` from the write-back PC
of issue, with 378 ps of slack in the timer, where the path report of
synthesis meets the same path by 122 ps. The timer thus reads the joined
paths some 250 ps shorter than synthesis does, and the budgets leave the
two sides of a border that much more between them.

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

The figures of the units laid out under the port budgets are listed below,
as ``make pnr UNIT=name`` measured them and as ``scripts/pnr_report.py``
reads them. Slacks are in picoseconds, after extraction of the routed
layout. WS is the worst slack and TNS the sum of the negative slacks of all
endpoints, of setup and hold at each corner. DRC counts the violations left
by the router, and unrouted counts the signal nets without wires together
with the opens found in the wiring. Reg WS is the worst setup slack of the
paths from register to register inside the unit, marked - for a unit
without registers. Minutes are the wall time of synthesis, layout and
equivalence together, on a machine shared with other work and loaded many
times over, and the commit is the one that the unit ran from.

==============  ======  =========  ==========  ========  =========  ====  ========  =====  =======  ========  ========
Unit            Corner  Setup WS   Setup TNS   Hold WS   Hold TNS   DRC   Unrouted  Equiv  Minutes  Reg WS    Commit
==============  ======  =========  ==========  ========  =========  ====  ========  =====  =======  ========  ========
``decode``      WC      779.9      0           40.4      0          0     0         pass   2.5      -         660f043
                BC      1,520      0           20.6      0          0     0                         -
``div``         WC      653.1      0           70.0      0          0     0         pass   2.8      653.1     660f043
                BC      1,478      0           37.4      0          0     0                         1,761
``mac``         WC      442.2      0           59.9      0          0     0         pass   2.2      645.8     660f043
                BC      1,042      0           36.2      0          0     0                         1,741
``lsu``         WC      416.9      0           55.2      0          0     0         pass   2.6      715.7     ac01b92
                BC      718.3      0           30.9      0          0     0                         1,807
``regfile``     WC      403.3      0           56.7      0          0     0         pass   4.7      2,449     7419474
                BC      480.2      0           43.7      0          0     0                         2,625
``align``       WC      469.8      0           54.7      0          0     0         pass   3.0      555.4     7419474
                BC      488.8      0           36.3      0          0     0                         1,698
``btb``         WC      561.5      0           68.0      0          0     0         pass   2.2      1,206     ac01b92
                BC      1,266      0           43.2      0          0     0                         2,014
``l2_data``     WC      253.8      0           55.3      0          0     0         pass   7.0      2,181     660f043
                BC      1,049      0           44.7      0          0     0                         2,485
``l2_tags``     WC      1,270      0           81.6      0          0     0         pass   2.8      2,356     660f043
                BC      1,294      0           47.8      0          0     0                         2,497
``l2_mshr``     WC      957.7      0           61.3      0          0     0         pass   2.1      2,170     660f043
                BC      1,071      0           41.7      0          0     0                         2,484
``l2_cmdq``     WC      1,262      0           47.7      0          0     0         pass   2.0      2,250     660f043
                BC      1,382      0           26.7      0          0     0                         2,525
``l2_ctrl``     WC      434.2      0           54.1      0          0     0         pass   1.7      1,493     660f043
                BC      928.5      0           40.6      0          0     0                         2,172
``dmem_bank``   WC      596.7      0           87.3      0          0     0         pass   1.9      846.5     660f043
                BC      1,124      0           42.0      0          0     0                         1,733
``axi``         WC      748.1      0           25.4      0          0     0         pass   2.3      1,755     660f043
                BC      755.2      0           15.1      0          0     0                         2,286
``ctrl``        WC      637.9      0           28.6      0          0     0         pass   2.0      717.2     660f043
                BC      790.4      0           23.8      0          0     0                         1,778
``asrc_buf``    WC      1,356      0           75.3      0          0     0         pass   6.8      2,473     660f043
                BC      1,449      0           54.0      0          0     0                         2,633
``asrc_sched``  WC      1,841      0           109.1     0          0     0         pass   2.3      2,555     660f043
                BC      1,899      0           50.3      0          0     0                         2,670
==============  ======  =========  ==========  ========  =========  ====  ========  =====  =======  ========  ========

Every unit above meets setup and hold at both corners, routes with no
violation and no unrouted net, and its routed netlist is equivalent to its
RTL. Commits ac01b92 and 7419474 differ from 660f043 in the documents
alone.

Only the units above ran under the budgets. The other units of
``syn/pnr/units.txt`` (``issue``, ``l1i``, ``tdm``, ``mover``,
``l2_decide`` and the converter's ``asrc_proc``, ``asrc_lane``, ``asrc_fifo``, ``asrc_regs`` and
``asrc_event``) were not laid out under them, and no figure is given for
them here. Runs under the earlier rule, which gave every border half
the period on each side, are superseded and are not listed.

``l2_data`` meets hold at the write-data pins of its macros. Its repair
after the clock tree inserted 6,118 hold buffers, which the channels of
20 µm between the macros hold beside the pins (section `Settings`_). With
a halo of 2 µm and half the period at every border it had missed hold
there by 280 ps.

``asrc_buf`` routes with no violation since its register files are placed
in one row at fixed offsets from the tracks (section `Settings`_). Placed
by the macro placer with a halo of 8 µm on a larger die, it had ended
routing with 858 violations, and with M4 blocked beside the pins, with more
than 4,000.

Equivalence
===========

The routed netlist (``6_final.v``) of each unit is compared with its RTL
by the equivalence checker. The RAM macros are black boxes, compared at
their pins. The check runs in mode ``replace`` with free registers: each
power-up state of the netlist must act as some power-up state of the RTL,
and registers may be merged, copied or moved by synthesis and by the repair
steps of the layout. Every clock port of the unit is listed. The TDM port
has three clocks, so its check runs with the rule on clock and reset pulses
off, which leaves glitches and crossings unchecked. Only a pass counts, and
an undecided check fails the unit.

Not run
=======

The parts of the design below are not laid out, and nothing is claimed
for them.

* The units of ``syn/pnr/units.txt`` that are not in section `Results`_.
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
