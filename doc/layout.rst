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
441,000 cells is far past the 40,000 cells up to which a block is taken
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

Three units hold the own logic of modules that contain other units:
``l2`` holds ``rdn_l2`` with its lookup and read stages (``rdn_l2_lookup``
and ``rdn_l2_read``), ``core`` holds ``rdn_core`` with ``rdn_fetch``, and
``top`` holds ``rdn_dsp_top`` with ``rdn_dma``, ``rdn_dmem`` and
``rdn_asrc``. Before the first step, ``scripts/pnr_body.py`` reads the RTL
of such a body with Yosys, with the module of every unit below it as a
black box, and cuts each instance of those modules out, so ``top`` cuts
out ``rdn_core`` and ``rdn_l2`` whole. The pins of an instance become
ports of the body, named after the instance path below the body and the
pin with every other character replaced by ``_`` (in ``core``,
``u_fetch.u_align`` pin ``wb_pc`` becomes ``u_fetch_u_align__wb_pc``). A
port that is only copied to another port is a wire between two units with
no cell on it, and both are left out. Every other port bit must have a
budget, or the run stops. Only the clock pins and, in ``top``, the pins of
the subsystem, which ``syn/pnr/unit.sdc`` times, are let through. The
three steps then read the cut sources in place of the unit's file list.
The cut itself is Yosys's reading of the RTL and is not checked against
it, so the equivalence check of a body compares the routed netlist with
the cut sources. Every cell of the design lies in exactly one unit.

``scripts/pnr_report.py`` then reads the reports of each unit into one
table (section `Results`_), with the commit that each unit ran from. It
fails on negative setup or hold slack at either corner, on a DRC violation
left by the router, on an unrouted or open net, on an equivalence check
that does not pass (an undecided check included), on a run from
uncommitted changes, on a negative crossing slack of the TDM port, and on
a missing report, a missing section or a line that it cannot read.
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
``top``        die of 215.46 by 215.46 µm, the 32 register   about 12,200 port bits, which take under half
               files in four rows of eight, mirrored, pin    the pin tracks of that die, and as for
               edges at 17.5 µm plus multiples of            ``asrc_buf``, the register files placed by the
               24.192 µm, rows 38.88 µm apart                macro placer left corner spacing faults on M4
                                                             beside their power rails
``core``       die of 119.88 by 119.88 µm                    about 8,400 port bits, as for ``top``
``l2``         die of 59.94 by 59.94 µm                      about 2,700 port bits, as for ``top``
``l1i``        the five register files in one row,           as for ``asrc_buf``, the tie-cell wires of the
               mirrored, pin edges at 17.5 µm plus           tag file's unused pins touched their
               multiples of 24.192 µm, the SRAMs where the   neighbours where the macro placer left the
               macro placer put them                         pin edges
``l2_sets``    die of 110.16 by 110.16 µm, the four          as for ``l1i``
               register files in one row, mirrored, pin
               edges at 17.5 µm plus multiples of
               24.192 µm
``asrc_buf``   die of 200.88 by 60.48 µm, the eight          the macro placer left some pin edges at
               register files in one row, mirrored, pin      offsets from the M4 and M5 tracks where the
               edges at 17.5 µm plus multiples of            router extended the pins into the 24 nm gap
               24.192 µm                                     before the register files' M4 power rails
=============  ============================================  ==============================================

Units
=====

The layout units are listed below with the size of their netlists in
cells, with macros counted apart. "In synth" counts the cells of the
unit's module in the netlist of ``make synth`` on the files of commit
b22a0eb (the largest instance where there are several, and for a body the
cells of its module outside every kept module). "Unit synth" counts the
cells of the unit's own synthesized netlist before layout, as ``make pnr``
gave them in the run of section `Results`_. A unit of the design with
several instances is laid out once. Every cell of the design is inside
exactly one of these units.

==========================  ================  ==========  ==========  ============================  =========
Part of the design          Layout unit       In synth    Unit synth  Macros                        Instances
==========================  ================  ==========  ==========  ============================  =========
divider                     ``div``           3,041       2,885       none                          1
MAC/ALU slot                ``mac``           6,769       6,381       none                          2
load-store unit             ``lsu``           13,908      11,300      none                          1
issue                       ``issue``         19,007      19,173      none                          1
register files              ``regfile``       27,173      25,552      none                          1
decode                      ``decode``        1,126       984         none                          1
L1 instruction cache        ``l1i``           13,841      13,290      2 of 256x256, 5 of 128x64     1
fetch aligner               ``align``         15,828      15,462      none                          1
branch target buffer        ``btb``           10,430      10,218      none                          1
AXI master                  ``axi``           2,577       2,537       none                          1
control unit                ``ctrl``          6,530       5,920       none                          1
TDM port                    ``tdm``           29,273      28,571      none                          4
data memory bank            ``dmem_bank``     1,520       1,325       4 of 2048x39                  8
data memory bank arbiter    ``dmem_arb``      62          59          none                          8
DMA mover                   ``mover``         25,256      23,977      none                          1
DMA channel scheduler       ``dma_sched``     902         914         none                          1
DMA descriptor engine       ``dma_desc``      820         792         none                          1
DMA registers               ``dma_csr``       363         319         none                          1
DMA error queue             ``dma_errq``      441         426         none                          1
DMA memory port             ``dma_port``      438         429         none                          1
L2 tags                     ``l2_tags``       1,095       989         8 of 256x32                   1
L2 data banks               ``l2_data``       5,347       4,900       16 of 2048x39                 1
L2 decision                 ``l2_decide``     868         795         none                          1
L2 MSHRs                    ``l2_mshr``       823         783         none                          1
L2 command queue            ``l2_cmdq``       603         602         none                          1
L2 control                  ``l2_ctrl``       1,331       1,301       none                          1
L2 set state                ``l2_sets``       7,724       7,698       4 of 128x64                   1
L2 sources and arbiter      ``l2_front``      400         405         none                          1
L2 error events             ``l2_events``     610         615         none                          1
converter processor         ``asrc_proc``     27,279      27,099      none                          1
converter MAC lane          ``asrc_lane``     14,942      14,920      none                          2
converter FIFOs             ``asrc_fifo``     19,688      18,997      none                          1
converter registers         ``asrc_regs``     9,733       9,701       none                          1
converter events            ``asrc_event``    11,852      11,337      none                          1
converter sample buffer     ``asrc_buf``      313         308         8 of 128x64                   1
converter scheduler         ``asrc_sched``    10          9           none                          1
own logic of the L2         ``l2``            3,599       3,717       none                          1
own logic of the core       ``core``          1,790       2,937       none                          1
own logic of the subsystem  ``top``           33,011      34,582      32 of 128x64                  1
==========================  ================  ==========  ==========  ============================  =========

Every unit but the three bodies is a module of the RTL, at its full size.
Decode holds no register. The converter's two MAC lanes, the two MAC/ALU
slots, the eight data memory banks with their arbiters and the four TDM
ports are copies of the unit laid out.

``top`` holds the logic of ``rdn_dsp_top``, ``rdn_dma``, ``rdn_dmem`` and
``rdn_asrc`` outside the modules of the other units, with the 32 register
files of the converter's half-band buffers. ``core`` holds that of
``rdn_core`` and ``rdn_fetch``, and ``l2`` that of ``rdn_l2``,
``rdn_l2_lookup`` and ``rdn_l2_read``. Taken together as one unit, as in
the first attempt, this logic held 40,492 cells, just past the 40,000 up
to which a block is taken whole.

Constraints
===========

Clocks
------

Each unit is timed with the clocks of the subsystem's constraints, on the
clock ports that it has. Every unit has the core clock ``clk`` at 2778 ps
(360 MHz). The TDM port also has ``mclk`` at 20345 ps, its slave bit clock
``bclk`` on ``tdm_bclk_i`` at 40690 ps, and the clocks that it derives:
``bclk_div`` and ``bclk_pin`` from the falling edges of ``mclk``, and
``sclk_master`` and ``sclk_slave`` at the output of the clock mux. The
unit ``top`` has ``clk`` and ``mclk``, which clocks only the reset
synchronizer of the master clock there, and the two are asynchronous
groups. ``l2`` and ``core`` have ``clk`` alone. No clock is relaxed.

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

The border script follows each border net through every level of the
hierarchy, so the units inside ``rdn_l2`` and ``rdn_core`` are timed as
those at the top are. A body takes the same border times from the other
side. A pin that leaves a unit inside it is an input of the body with the
arrival at that pin as its delay, and a pin that enters such a unit is an
output of the body whose delay is the period less the time at which the
unit needs it. The own pins of ``l2`` and ``core`` are timed as those of
any other unit. In ``top`` the resets and ``instance_id`` take the figures
of the subsystem's constraints (833 ps, and 0 ps for hold). Synthesis
drops port bits that never change or are never read (the low bits of a
word address, for example), so the netlist has no border time for them.
``make budgets`` cuts each body as ``make pnr`` does, and each such port
bit of the cut is budgeted as a pin that no timed path crosses. Each group
of ports is applied to the ports that the cut keeps.

The budgets of commit 615754b were read from the netlist of ``make synth``
on the files of commit b22a0eb. They cover 34,546 pins of unit instances,
17,104 of them inside ``rdn_l2`` and ``rdn_core``, and no border takes
more than the period. The tightest border is the bypass data of the
register files into issue (``u_core/u_regfile`` pin ``byp_gpr_data[23]``),
with 402.8 ps of slack in the timer, where the path report of synthesis
meets the worst path of the core by 131.2 ps. The timer thus reads the
joined paths some 270 ps shorter than synthesis does, and the budgets
leave the two sides of a border that much more between them.

Every budget file changed with this synthesis. Compared with the budgets
of the first attempt, the largest rise of a max delay is 540 ps (in
``asrc_proc``) and the largest fall of a min delay 261 ps (in ``mac``).

Exceptions
----------

The exceptions are listed below, each with its reason. They all belong to
the TDM port and are those of the subsystem's constraints (Redondo-DSP
Synthesis, section Exceptions), written for the unit's own clock names.
The constraints hold no multicycle path.

========================  ================================  ================================================
Exception                 Applies to                        Reason
========================  ================================  ================================================
asynchronous groups       ``clk`` against ``mclk``,         these clocks reach no frame FIFO, and every
                          ``bclk_div``, ``bclk_pin`` and    crossing from or to them passes a synchronizer
                          ``bclk``
asynchronous groups       the ``mclk`` family, ``bclk``     independent sources
                          with ``sclk_slave``
physically exclusive      ``sclk_master``, ``sclk_slave``   the mux passes one clock at a time
maximum delay 2778 ps     ``store_reg`` of ``u_rx_fifo``    the core side judges the head frame about two
without clock latency,    into ``clk``, and of              core periods after its last sample and commit
hold cut                  ``u_tx_fifo`` into the serial     leave on the same bit clock edge
                          clocks
maximum delay 2778 ps     any other path between ``clk``    bounds what no other line names (nothing now),
                          and the serial clocks             and keeps the clocks apart for synthesis
false path                ``u_core`` configuration          written only while the port is held in reset
                          registers into the serial clocks
false path                into the first flop of each       two-flop synchronizers, Gray frame pointers and
                          synchronizer and mux handshake    the mux enable handshakes
no inferred gating check  gates of ``u_edge_mux`` and       the checks pair the rising and the falling bit
                          ``u_clk_mux``                     clock, which the edge mux never passes together,
                                                            and each mux switches only while its inputs are
                                                            low
========================  ================================  ================================================

The unit's constraints stop the run when no frame FIFO storage, no
configuration register or no synchronizer flop matches its name. For the
TDM port, ``syn/pnr/final_corners.tcl`` writes the worst path each way
between ``clk`` and the serial clocks at each corner, and
``scripts/pnr_report.py`` fails when either is missing or has negative
slack.

Synthesis keeps both muxes as modules and infers no gating check, so the
last exception applies to the layout alone.

Results
=======

The figures of the units laid out on the released design are listed
below, as ``make pnr UNIT=name`` measured them and as
``scripts/pnr_report.py`` reads them (``make pnr-report`` prints the same
table). Slacks are in picoseconds, after extraction of the routed layout.
WS is the worst slack and TNS the sum of the negative slacks of all
endpoints, of setup and hold at each corner. DRC counts the violations
left by the router, and unrouted counts the signal nets without wires
together with the opens found in the wiring. Reg WS is the worst setup
slack of the paths from register to register inside the unit, marked -
for a unit without registers. Minutes are the wall time of synthesis,
layout and equivalence together, on a machine shared with other work and
loaded many times over, and the commit is the one that the unit ran from.

==============  ======  =========  ==========  ========  =========  ====  ========  =======  =======  ========  ========
Unit            Corner  Setup WS   Setup TNS   Hold WS   Hold TNS   DRC   Unrouted  Equiv    Minutes  Reg WS    Commit
==============  ======  =========  ==========  ========  =========  ====  ========  =======  =======  ========  ========
``div``         WC      665.4      0           76.6      0          0     0         pass     1.4      665.4     258610c
                BC      1,433      0           39.4      0                                            1,771
``mac``         WC      460.0      0           52.3      0          0     0         pass     2.5      660.4     56ad21b
                BC      1,413      0           28.0      0                                            1,748
``lsu``         WC      452.9      0           50.6      0          0     0         pass     3.0      898.2     56ad21b
                BC      807.2      0           31.1      0                                            1,881
``issue``       WC      285.5      0           41.4      0          0     0         pass     1.7      581.3     00fdddb
                BC      410.6      0           26.4      0                                            1,706
``regfile``     WC      353.2      0           65.0      0          0     0         pass     5.0      2,424     56ad21b
                BC      456.0      0           43.8      0                                            2,609
``decode``      WC      704.4      0           40.2      0          0     0         pass     0.9      -         258610c
                BC      1,420      0           20.6      0                                            -
``l1i``         WC      548.1      0           61.3      0          0     0         pass     1.2      912.5     ec44db5
                BC      1,159      0           30.4      0                                            1,789
``align``       WC      517.0      0           50.0      0          0     0         pass     1.6      580.0     11568f8
                BC      698.6      0           38.2      0                                            1,716
``btb``         WC      659.8      0           59.8      0          0     0         pass     1.2      1,193     ec44db5
                BC      1,228      0           43.1      0                                            2,029
``axi``         WC      904.6      0           25.9      0          0     0         pass     0.8      2,049     ec44db5
                BC      979.5      0           16.3      0                                            2,427
``ctrl``        WC      786.8      0           28.1      0          0     0         pass     0.9      1,042     ec44db5
                BC      942.2      0           23.5      0                                            1,940
``tdm``         WC      543.8      0           47.9      0          0     0         pass     2.1      543.8     ed3d99a
                BC      1,389      0           21.7      0                                            1,728
``dmem_bank``   WC      609.4      0           90.0      0          0     0         pass     0.9      932.1     ec44db5
                BC      1,192      0           30.3      0                                            1,759
``mover``       WC      617.4      0           48.7      0          0     0         pass     1.9      782.0     5998740
                BC      1,006      0           30.2      0                                            1,813
``dma_sched``   WC      878.3      0           71.3      0          0     0         pass     1.2      1,583     258610c
                BC      993.9      0           41.3      0                                            2,204
``dma_desc``    WC      955.0      0           56.7      0          0     0         pass     0.9      1,786     980361e
                BC      982.6      0           22.7      0                                            2,302
``dma_csr``     WC      721.4      0           61.7      0          0     0         pass     0.9      2,164     980361e
                BC      832.5      0           23.5      0                                            2,488
``dma_errq``    WC      1,499      0           31.0      0          0     0         pass     0.6      2,220     ec44db5
                BC      1,525      0           42.4      0                                            2,506
``dma_port``    WC      898.4      0           33.2      0          0     0         pass     0.7      1,950     ec44db5
                BC      958.7      0           22.4      0                                            2,368
``dmem_arb``    WC      766.1      0           89.2      0          0     0         pass     0.7      2,295     ec44db5
                BC      867.4      0           39.5      0                                            2,548
``l2_tags``     WC      1,298      0           65.0      0          0     0         pass     0.7      2,347     ec44db5
                BC      1,336      0           46.5      0                                            2,504
``l2_data``     WC      357.6      0           60.3      0          0     0         pass     4.1      2,187     56ad21b
                BC      1,080      0           46.1      0                                            2,487
``l2_decide``   WC      574.5      0           87.1      0          0     0         pass     0.7      -         ec44db5
                BC      1,172      0           46.4      0                                            -
``l2_mshr``     WC      621.5      0           54.8      0          0     0         pass     0.6      2,249     ec44db5
                BC      738.2      0           41.7      0                                            2,523
``l2_cmdq``     WC      1,190      0           52.0      0          0     0         pass     0.7      2,212     ec44db5
                BC      1,318      0           23.4      0                                            2,502
``l2_ctrl``     WC      494.5      0           45.1      0          0     0         pass     0.6      1,383     ec44db5
                BC      964.7      0           41.2      0                                            2,117
``l2_sets``     WC      779.0      0           70.0      0          0     0         pass     1.0      1,173     ec44db5
                BC      993.5      0           22.8      0                                            1,927
``l2_front``    WC      945.3      0           32.5      0          0     0         pass     0.6      2,318     ec44db5
                BC      1,085      0           41.1      0                                            2,564
``l2_events``   WC      1,446      0           30.9      0          0     0         pass     0.6      2,174     ec44db5
                BC      1,476      0           24.1      0                                            2,494
``asrc_proc``   WC      869.1      0           62.8      0          0     0         pass     2.1      869.1     245ae9a
                BC      1,156      0           33.3      0                                            1,850
``asrc_lane``   WC      856.2      0           61.8      0          0     0         exit 2   30.4     968.8     615754b
                BC      1,115      0           31.8      0                                            1,904
``asrc_buf``    WC      1,136      0           40.9      0          0     0         pass     0.8      2,428     ec44db5
                BC      1,296      0           35.7      0                                            2,612
``asrc_fifo``   WC      1,072      0           43.0      0          0     0         pass     1.5      1,073     5998740
                BC      1,195      0           33.7      0                                            1,962
``asrc_regs``   WC      719.6      0           59.0      0          0     0         pass     1.9      1,341     615754b
                BC      834.2      0           39.2      0                                            2,097
``asrc_event``  WC      1,255      0           46.0      0          0     0         pass     1.0      1,255     ec44db5
                BC      1,610      0           32.4      0                                            2,040
``asrc_sched``  WC      1,861      0           112.3     0          0     0         pass     0.7      2,547     ec44db5
                BC      1,930      0           51.8      0                                            2,665
``l2``          WC      582.2      0           60.1      0          0     0         pass     1.9      1,587     c6ba905
                BC      692.5      0           38.3      0                                            2,207
``core``        WC      402.0      0           40.2      0          0     0         pass     2.2      1,487     c6ba905
                BC      402.0      0           20.6      0                                            2,161
``top``         WC      244.1      0           35.6      0          0     0         pass     3.8      799.6     980361e
                BC      705.6      0           20.5      0                                            1,828
==============  ======  =========  ==========  ========  =========  ====  ========  =======  =======  ========  ========

The units ``div``, ``mac``, ``lsu``, ``issue``, ``regfile``, ``decode``,
``l1i``, ``align``, ``btb``, ``axi``, ``ctrl``, ``tdm``, ``dmem_bank``,
``dma_sched``, ``dma_desc``, ``dma_csr``, ``dma_errq``, ``dma_port``,
``dmem_arb``, ``l2_tags``, ``l2_data``, ``l2_decide``, ``l2_mshr``,
``l2_cmdq``, ``l2_ctrl``, ``l2_sets``, ``l2_front``, ``l2_events``,
``asrc_proc``, ``asrc_lane``, ``asrc_buf``, ``asrc_regs``, ``asrc_event``,
``asrc_sched``, ``l2``, ``core`` and ``top`` were laid out again in the
second attempt, on the budgets of commit 615754b (section `Port budgets`_)
and the RTL of the merged design. The three bodies ``l2``, ``core`` and
``top`` replace the single ``top`` of the first attempt.

``mover`` and ``asrc_fifo`` were laid out again on the same budgets after
the other units, at commit 5998740, which differs from the others in the
layout documents only.

``issue`` was laid out again on the same budgets at commit 00fdddb, with
the mend of the issue stage. ``top``, ``dma_desc`` and ``dma_csr`` were
laid out again at commit 980361e, with the mends of the DMA channel
restart and of the converter channel restart, on budgets that
``make budgets BUDGET_UNITS="top dma_desc dma_csr"`` took from
``make synth`` at commit ca5efaf, because the ports of ``dma_desc`` and
``dma_csr`` changed. ``tdm`` was laid out again at commit ed3d99a, with
the mends of the TDM clock mux clears, the FIFO flush under ``rst_n`` and
``PERIOD`` and the cut of the mux clears, on its earlier budget. The worst
crossing between ``clk`` and the serial clocks of ``tdm`` has a slack of
543.8 ps at WC and 1,728 ps at BC, as ``syn/pnr/final_corners.tcl``
reports it. The other units' RTL and constraints are unchanged since
their runs.

``l1i`` missed on its first attempt at commit 33238eb. Placed by the macro
placer, the pin edges of its register files fell at offsets from the
tracks where the wires of the tie cells on the unused pins of the tag file
touched their neighbours, and extraction stopped on 83 such faults, so no
timing was reported. Its next run, still in the first attempt, places the
five register files in one row at fixed offsets (section `Settings`_), as
in ``asrc_buf``, and the unit meets every figure. ``l2_sets`` stopped in
extraction the same way on its first run at commit 992adf2 (87 faults),
and its next run places its four register files in the same way on a die
of fixed size.

Known misses
------------

The units below miss a figure after their second attempt.

* ``asrc_lane`` meets every layout figure (setup 856.2 ps and hold
  61.8 ps at WC, no DRC violation), but its equivalence check, now from
  two cycles of reset, again ended undecided (exit 2). Its search for a
  relation between the registers used up its share at 1,691 s of the
  1,800 s limit, on the same multiplier cones as before. The checker
  proposed to let the registers that the reset leaves unset take any
  value after the reset, which would weaken the claim further, and that
  run was not made.

``top`` missed once in the second attempt before it met. On a die of
179.82 µm with its register files placed by the macro placer (commit
56ad21b), it met setup after global routing (102.6 ps), but detailed
routing stopped with 2,546 violations after 7 rounds, most of them corner
spacing faults on M4 beside the power rails of the register files, and
extraction stopped on 217 wiring faults. With the register files in four
fixed rows on a die of 215.46 µm (commit 11568f8) it meets every figure.


Equivalence
===========

The routed netlist (``6_final.v``) of each unit is compared with its RTL
by the equivalence checker. The RAM macros are black boxes, compared at
their pins. The check runs in mode ``replace`` with free registers: each
power-up state of the netlist must act as some power-up state of the RTL,
and registers may be merged, copied or moved by synthesis and by the
repair steps of the layout. Every clock port of the unit is listed. The
check of ``asrc_lane`` starts after two cycles of reset (``rst_n`` low),
because from an arbitrary power-up state its multiplier cones were left
undecided. Its claim is therefore weaker, and covers only the states that
the reset reaches. The TDM port has three clocks, so its check runs with
the rule on clock and reset pulses off, which leaves glitches and
crossings unchecked. Only a pass counts, and an undecided check fails the
unit.

Not run
=======

The parts of the design below are not laid out, and nothing is claimed
for them.

* The wires between units, the clock tree of the whole design and the
  floorplan that places the units beside each other.
* The copies of units with several instances (section `Units`_).


No gate-level simulation of a routed netlist is part of ``make pnr``.
