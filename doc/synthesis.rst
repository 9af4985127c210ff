.. ===========================================================================
.. synthesis.rst : synthesis and timing of the whole subsystem
.. ===========================================================================

=====================
Redondo-DSP Synthesis
=====================

.. sectnum::

Run
===

``make synth`` synthesizes ``rdn_dsp_top`` at full size, with every unit,
from ``rtl/top/top.f`` and times the netlist against
``syn/rdn_dsp_top.sdc``. It writes the netlist, the cell and area reports,
the layout estimate (``estimate.txt``), the slack of every endpoint
(``endpoints.txt``), the worst path of each unit (``units.txt``, with one
``unit_*.txt`` report per unit) and the worst paths each way between
``clk`` and the serial clocks (``crossings.txt``) into ``$(BUILD)/synth``.
The synthesis tool, its script and its version are described in
``tools/README.rst``. A
whole run takes 145 to 540 s of processor time and up to about 2.1 GB of
memory. Its wall time has been 101 s with four threads, 4 to 9 minutes on
eight cores, and 50 minutes on a heavily loaded machine. No layout is run
by this target.

Synthesis builds for 85 % of each clock period. The path report, from
which the slacks below come, times large nets without the buffers that the
layout estimate counts on. Built for the full period, every path was given
up to area until the layout estimate had nothing to spare, and the path
report then read 100 to 250 ps short of the core clock on paths that the
estimate met. At 90 % single core paths still read up to 162 ps short.
Both reports count slack against the full period of the constraints.

The standard cells are the ASAP7 RVT libraries at the slow corner (SS). The
SRAM and register-file macros are read as the kit's Liberty models, and
their simulation models in ``rtl/common/macros`` are black boxes, so the
kit's timing stands in for them. ``rdn_clk_gate_cell`` is a black box as
well. The library set is in ``syn/asap7.mk``. The clock mux
(``rdn_clk_mux``) is kept as a module so that its output pin can carry the
serial clocks.

Every module that is laid out as a unit (``syn/pnr/units.txt``) is also kept
whole. Each instance is built where it stands, with the times of the whole
design, but no logic crosses its ports. The netlist therefore has the
borders of the layout, and the port budgets of the layout units are read
from it (``make budgets``, described in the layout document). Names of
cells inside such an instance follow it after a ``/`` (for example
``g_tdm[0].u_tdm/u_div.bclk_reg``), and the constraints name the TDM cells
that way.

The target fails when a library is missing, when synthesis stops, when a
constraint does not apply or names no object, when a register is reached by
no clock, when a timing report is missing, or when ``crossings.txt`` has no
timed path in either direction, since every such path is held by a delay
limit. Negative slack is reported and does not fail the target. Synthesis times setup only, so the minimum
delays below serve layout.

Constraints
===========

Clocks
------

The clocks of the constraints are listed below. The master bit clocks are
timed at ``DIV`` = 0, the fastest divider setting.

==================  ===============================  ===========  =================================
Clock               Source                           Period (ps)  Note
==================  ===============================  ===========  =================================
``clk``             port ``clk``                     2778         core, 360 MHz
``mclk``            port ``mclk``                    20345        49.152 MHz
``bclk``\ p         port ``tdm_bclk_i[p]``           40690        slave bit clock of port p
``bclk_div``\ p     ``u_div.bclk_reg`` of port p     40690        falling ``mclk`` edges 2, 4 and 6
``bclk_pin``\ p     ``u_div.pin_reg`` of port p      40690        drives ``tdm_bclk_o[p]``
``sclk_master``\ p  ``u_clk_mux/clk_out`` of port p  40690        generated from ``bclk_div``\ p
``sclk_slave``\ p   ``u_clk_mux/clk_out`` of port p  40690        generated from ``bclk``\ p
==================  ===============================  ===========  =================================

Exceptions
----------

The constraints hold clock groups, delay limits on the storage of the frame
FIFOs, and false paths from the static configuration and into the first
flop of each synchronizer. They hold no multicycle path. The clock groups
are listed below.

====================  ====================================================  ====================================
Kind                  Groups                                                Reason
====================  ====================================================  ====================================
asynchronous          ``clk`` against ``mclk`` and every ``bclk_div``\ p,   these clocks reach no frame FIFO, and
                      ``bclk_pin``\ p and ``bclk``\ p                       every crossing from or to them passes
                                                                            a synchronizer
asynchronous          the ``mclk`` family (``mclk`` and every               independent sources
                      ``bclk_div``, ``bclk_pin`` and ``sclk_master``), and
                      ``bclk``\ p with ``sclk_slave``\ p for each port
physically exclusive  ``sclk_master``\ p and ``sclk_slave``\ p              the mux passes one clock at a time
====================  ====================================================  ====================================

``clk`` and the serial clocks at the mux output (``sclk_master``\ p and
``sclk_slave``\ p) share no group, so every path between them is timed
unless the constraints name it. The named paths of each TDM port are
listed below.

=======================================  =========================  ==================================  ==================================================
From (below ``g_tdm[p].u_tdm``)          To                         Exception                           Reason
=======================================  =========================  ==================================  ==================================================
``u_rx_fifo.store_reg``                  ``clk``                    maximum delay of 2778 ps without    the last sample of a frame and its commit leave
                                                                    clock latency, hold cut             on the same bit clock edge, and the core side
                                                                                                        judges the whole head frame from the storage
                                                                                                        about two core periods later, once the Gray
                                                                                                        pointer has passed its synchronizer
``u_tx_fifo.store_reg``                  the serial clocks          maximum delay of 2778 ps without    the same crossing in the other direction
                                                                    clock latency, hold cut
``u_core`` configuration (``cfg_reg``,   the serial clocks          false path                          written only while the port is held in reset and
``rx_en_reg``, ``tx_en_reg``,                                                                           the serial side has acknowledged it, which then
``rx_map_reg``, ``tx_map_reg``,                                                                         leaves reset through two reset synchronizers
``cfg_tx_valid_pos``)
=======================================  =========================  ==================================  ==================================================

The limits leave the clock trees out (``-ignore_clock_latency``), because
the two clocks share no edge, and both timers take that option. Hold is
cut on these paths, because the reader uses a frame only after its pointer
has passed the synchronizer, and the writer leaves it alone until the
reader releases it.

The asynchronous groups leave the paths from ``clk`` to the serial outputs
untimed. These carry static configuration and the run flag that gates
``tdm_sdout_oe[p]``. The flag rises only while the serial enable is low,
and its fall only releases the pin, so neither needs a time.

The layout estimate of synthesis does not see the serial clocks behind the
kept clock mux and times the serial registers as registers of ``clk``. A
crossing that is out of reach, such as one that no exception names and
that is timed between the nearest edges of ``clk`` and a serial clock,
makes synthesis build every path of the core clock only for what it can
reach, so core paths then miss. The synchronizer inputs are therefore cut
by endpoint, with ``set_false_path -to`` the first flop of each
synchronizer, in every TDM port. The endpoints are listed below.

=======================================  ==============================  =========================================
First flop (below ``g_tdm[p].u_tdm``)    Crossing                        Reason the cut holds in silicon
=======================================  ==============================  =========================================
``u_level_sync.stage_reg[0]``            serial clock into ``clk``       a two-flop synchronizer of two single-bit
                                                                         levels (alive toggle and lock)
``u_core.u_ack_sync.stage_reg[0]``       serial clock into ``clk``       a two-flop synchronizer of the serial
                                                                         reset level
``u_*_sync.u_sync.stage_reg[0]``         serial clock into ``clk``       toggle synchronizers of the six event
(frame, sync_err, ovf, unf, par, corr)                                   pulses
``u_rx_fifo`` and ``u_tx_fifo``,         both ways between ``clk`` and   Gray frame pointers that move once per
``u_rd_sync`` and ``u_wr_sync``          the serial clock                frame, so bit skew cannot show a false
                                                                         pointer
``u_serial_rst0.stage_reg[0]``           ``clk`` into the serial clock   the port reset request, held for many
                                                                         serial cycles
``u_rise_rst``, ``u_fall_rst`` and       ``mclk`` into the slave bit     ``mclk_rst_n``, held for many bit clocks
``u_slave_rst``, ``stage_reg[0]``        clock
``u_edge_mux`` and ``u_clk_mux``,        one mux branch into the other,  the enable handshakes of a glitch-free
``enable0_meta_reg``,                    and the select from ``clk``     mux, each a two-flop synchronizer
``enable1_meta_reg``,
``enable0_seen_meta_reg`` and
``enable1_seen_meta_reg``
=======================================  ==============================  =========================================

A false path by endpoint also cuts the same-domain terms of these flops,
which are the synchronous reset and, in the clock muxes, the seen flag of
the other branch. Each is one gate deep, and a late value there only
delays the handshake by one cycle of the receiving clock. The layout
constraints (``syn/pnr/unit.sdc``) hold the same clock groups, limits and
cuts in the TDM unit.

Port delays
-----------

The port delays are listed below. Serial inputs count from the falling edge
of the bit clock, because the partner launches on the edge opposite the one
that samples. Each serial pin is timed against both the slave pin clock and
the forwarded master clock. ``tdm_bclk_o`` carries ``bclk_pin``\ p itself
and has no delay.

==============  =========================================================  =======================================  ========  ========
Group           Ports                                                      Clock                                    Max (ps)  Min (ps)
==============  =========================================================  =======================================  ========  ========
core inputs     APB and AXI inputs                                         ``clk``                                  833       278
core outputs    APB and AXI outputs, ``irq_host``, ``fault_*``,            ``clk``                                  833       -278
                ``tdm_bclk_oe``, ``tdm_fsync_oe``
core resets     ``rst_n``, ``instance_id``                                 ``clk``                                  833       0
mclk reset      ``mclk_rst_n``                                             ``mclk``                                 6104      0
serial inputs   ``tdm_fsync_i[p]``, ``tdm_sdin[p]``                        falling ``bclk``\ p and ``bclk_pin``\ p  10173     2035
serial outputs  ``tdm_fsync_o[p]``, ``tdm_sdout[p]``, ``tdm_sdout_oe[p]``  rising ``bclk``\ p and ``bclk_pin``\ p   10173     -2035
==============  =========================================================  =======================================  ========  ========

Results
=======

Every figure in this section was measured by ``make synth``, or by the
gate-level target named with it, on the design as committed. The path
report gives the slacks of the netlist under ideal clocks, with wires
estimated from fan-out and with no buffers added on large nets. Synthesis
also gives an estimate that includes the buffers, wires and clock tree of a
layout. Every slack counts against the full period of the constraints. Runs
after small RTL changes elsewhere in the design have moved single paths by
50 to 250 ps, so a margin below that is not firm. The timing after routing
is measured by the layout flow and is not given here.

Released design
---------------

The totals of the design with the L1 tags in RAM, the L2 split into its
lookup and read stages, the split DMA, mover, issue and data memory files,
the converter's half-band stage, the bounded frame FIFO crossing and the
mends of the DMA channel restart, the TDM clock mux and FIFO resets and the
converter channel restart are listed below. They were measured by
``make synth`` at commit ca5efaf with eight synthesis threads, at the slow
corner. The committed port budgets of ``top``, ``dma_desc`` and
``dma_csr``, whose ports changed with these mends, were made from this
netlist, and those of the other layout units from the netlist of commit
b22a0eb, whose unit ports are those of this design. The sections after
this one describe the run at commit 660f043, before those changes.
``make synth`` at commit ed3d99a, which adds only the cut of the TDM clock
mux clears to the constraints, gave the same figures.

=================================  ==============================================
Figure                             Value
=================================  ==============================================
cells                              440,301
registers                          80,130
area, all cells and macros         243,955 µm²
worst slack, ``clk``               +174.8 ps
total negative slack, ``clk``      0 ps
layout estimate, ``clk``           met with 198 ps to spare
worst crossing from ``clk``        +744.9 ps
worst crossing into ``clk``        +1,031.6 ps
processor time                     119 s
peak memory                        1,794 MB
=================================  ==============================================

The netlist holds 107 macros: 48 of ``fakeram7_2048x39``, 2 of
``fakeram7_256x256``, 8 of ``fakeram7_256x32`` and 49 of
``fakeregfile_128x64``.

The worst path runs from the MAC operand register of issue
(``u_issue/u_bundle.ex1_mul_op``) into the partial products of
``g_mac[1].u_mac_alu``, at a depth of 47 cells. The worst slack of each
unit in the same run is +174.8 ps for the core and the MAC slots,
+183.0 ps for issue, +192.9 ps for the L2, +227.7 ps for the divider,
+235.6 ps for fetch, +246.2 ps for the converter, +337.5 ps for control,
+370.5 ps for the TDM ports, +380.3 ps for the LSU, +383.2 ps for the data
memory, +392.8 ps for the AXI master, +459.3 ps for the DMA and +923.1 ps
for the register files. The same path met the clock by +35.7 ps at commit
4db7993 and by +131.2 ps at commit 7a00c05, and none of the changes
between those runs touches its logic, so its margin moves by more than
100 ps from run to run. The worst crossings are the TX frame FIFO storage
of port 2 into ``u_serial.tx_word_reg`` and the RX parity judgement of
port 0 (``u_core.m_rx_par``), both bounded to one core period.

Gate-level runs
---------------

The netlist of the run above was simulated from unknown register values in
the four-state simulator, with the kit's cell models, the RAM macros'
models of ``rtl/common/macros`` and no timing. The testbenches are
described in the Redondo-DSP Top-Level Verification, section Gate-level
checks. The results of ``make gate-fir`` and ``make gate-reset`` at commit
ca5efaf, with seed 1 and two simulator threads, are listed below. The
times are wall-clock times of compile and run together, as the targets
print them.

====================  ======  ========  ==============================================
Target                Result  Time      Figures
====================  ======  ========  ==============================================
``make gate-fir``     pass    40 s      6,913 bundles in the ISS, data memory
                                        initialized at cycle 4,102, program ended
                                        within 8,032 cycles of the start, all 148
                                        words (64 of them nonzero) equal to the
                                        ISS, 13,328 cycles in all
``make gate-reset``   pass    3 s       22 of 22 outputs known in every cycle after
                                        the release, every TDM output enable low at
                                        the end
====================  ======  ========  ==============================================

These figures equal those of the runs on the netlists of commits 4db7993,
7a00c05 and 475516b. Both tests run on the synthesized netlist without
timing, not on a routed one.

Totals
------

The totals of the whole design, measured by ``make synth`` at commit
660f043 with the layout units kept whole, are listed below.

=================================  ==============================================
Figure                             Value
=================================  ==============================================
cells                              517,376
registers                          92,473
area, all cells and macros         243,885 µm²
worst slack, ``clk``               +122 ps
total negative slack, ``clk``      0 ps
failing endpoints, ``clk``         0
layout estimate, ``clk``           met with 212 ps to spare
=================================  ==============================================

Built flat, as before the layout units were kept, the same RTL gave 502,825
cells, 91,456 registers and a worst slack of +183 ps. The borders of the
units cost 14,551 cells and 61 ps of the worst path, because no logic is
moved or shared across them.

The macros, measured by ``make synth``, are listed below.

=======================  =====
Macro                    Count
=======================  =====
``fakeram7_2048x39``     48
``fakeram7_256x256``     2
``fakeram7_256x32``      8
``fakeregfile_128x64``   12
=======================  =====

Of the register files, 8 hold the converter's sample buffer and 4 build the
two 256x56 L1 check arrays.

The path report meets the core clock at every endpoint with at least
122 ps (from the write-back PC of issue into the loop state of the fetch
aligner), which is inside the spread of 50 to 250 ps that runs have shown.
The layout estimate meets the clock with 212 ps to spare. It still lists
the reset nets of the slave bit clock into the ``rst1_n`` pins of each TDM
clock mux (-31 ps, same-domain nets that the path report meets by 20.1 ns)
and the slave bit clock pin into the edge mux (-2 ps), neither of which
counts in its clock figure.

Worst path per unit
-------------------

The worst path that ends in each unit, measured by ``make synth``, is
listed below. A unit owns the paths that end in its registers and macro
pins, so a path that starts in another unit is counted where it ends. Names
inside the core leave out ``u_core``, and the cells of a kept layout unit
follow its instance after a ``/``. Depth is the number of cells after the
launching register. ``u_decode`` holds no register, and its logic appears
in the paths that end in other units.

====================  ==========  =====  ============================================================  =========================================================
Unit                  Slack (ps)  Depth  Start                                                         End
====================  ==========  =====  ============================================================  =========================================================
``u_core.u_fetch``    +122        40     ``u_issue/u_stages.wb_seq_pc[13]``                            ``u_fetch.u_align/loop_state_reg[94]``
``u_core.u_issue``    +144        40     ``u_issue/u_stages.wb_seq_pc[13]``                            ``u_issue/u_commit.loop_reg[95]``
``u_core.g_mac``      +154        44     ``u_issue/ex1_mul_op[154]``                                   ``g_mac[1].u_mac_alu/ex2_pp_hh_reg[32]``
``u_asrc``            +234        34     ``u_asrc.g_lane[0].u_lane/u_mac.s1_b_reg[8]``                 ``u_asrc.g_lane[0].u_lane/u_mac.s2_pp_reg[1][20]``
``u_core.u_divsqrt``  +253        50     ``u_divsqrt/carry_reg[0]``                                    ``u_divsqrt/result_reg[21]``
``u_ctrl``            +356        39     ``u_ctrl/u_irq.enable_reg[20]``                               ``u_ctrl/u_irq.claim_id_reg[0]``
``u_dmem``            +382        33     ``u_dmem.u_scrub_evq.rd_ptr_reg``                             ``u_dmem.u_csr.uncorr_count_reg[27]``
``u_dma``             +443        26     ``u_ctrl/addr_reg[7]``                                        ``u_dma.fetch_addr_reg[11][13]``
``u_axi``             +490        29     ``u_dma.u_mover/drain_ptr_reg[0]``                            ``u_axi/u_w_slice.main_data_reg[97]``
``u_l2``              +502        25     ``u_l2.c_line_reg[8]``                                        ``u_l2.u_ctrl/next_line_reg[11]``
``g_tdm``             +509        23     ``g_tdm[2].u_tdm/u_rx_fifo.rd_bin_reg[1]``                    ``g_tdm[2].u_tdm/u_core.m_rx_par``
``u_core.u_lsu``      +527        34     ``u_lsu/u_sb.count_reg[0]``                                   ``u_lsu/u_sb.data_reg[0][34]``
``u_core.u_regfile``  +728        31     ``u_lsu/g_slot[1].u_slot.ex2_ea_reg[5]``                      ``u_regfile/ex3_base_reg[46]``
====================  ==========  =====  ============================================================  =========================================================

The estimate names the MAC operand path (``u_issue/ex1_mul_op`` into the
partial products of ``g_mac[1].u_mac_alu``) as its latest path.

Cuts
----

The changes of the latest round are listed below with the slack that
``make synth`` gave each path on the design before them. That run met the
core clock in the path report by 2.5 ps (in ``u_core.u_fetch``), and its
layout estimate missed by 87 ps on 11 crossing paths and reported a miss
of 967 ps for the whole clock.

====================================  ==========  =================================================================
Path                                  Slack (ps)  Change
====================================  ==========  =================================================================
TDM serial registers into             -87 (est.)  false paths to the first flop of every synchronizer, see
``u_level_sync`` and                              `Exceptions`_. With these paths out of reach, synthesis had
``u_ack_sync``                                    built the whole design for what it could reach, so every path
                                                  of the core gained with this change.
dual MAC flag (``ex2_dual_reg``)      +80         the high product of a dual MAC is kept in a register of its own
into the product sum and                          at the low end of the sum, so no select on the dual flag sits
``ex3_gpr_data``                                  ahead of the sum. The cross products are zero for a dual MAC and
                                                  need no select. Built in ``rdn_mac_alu``.
dual MAC flag into                    +107        the same change
``ex3_operand_reg``
====================================  ==========  =================================================================

The other core paths below 150 ps in that run were the address-register
loop (+73 ps), the accumulator forward into ``wb_acc_data`` (+84 ps) and
the F1 fetch address loop (+2.5 ps, ``u_fetch.f1_word_reg``). They were
not changed in the RTL, and the run after the changes above read them
above 183 ps.

The cuts of the round before are listed below with the slack that
``make synth`` gave each path on the design before them. That run missed
the core clock by 164 ps in the path report over 146 endpoints.

====================================  ==========  =================================================================
Path                                  Slack (ps)  Cut
====================================  ==========  =================================================================
EX1 operands and syllable into the    -164        the signs are removed and the leading zeros counted in the start
divider start                                     cycle, and the normalizing shift takes a cycle of its own from
                                                  registers. The correction, the scaling and the sign then share
                                                  one last cycle, with the sign folded into the correction sums and
                                                  the restoring divisor summed during the steps, so the latency
                                                  stays 20 cycles. Built in ``rdn_divsqrt``.
dual MAC (``ex2_dual_reg``) into the  -89         a multiply result is forwarded from its EX3 register and no
EX1 operands                                      longer from the EX2 product sum, so no operand path passes the
                                                  MAC pipeline and the bypass in one cycle. MUL and AEXT results
                                                  now have a latency of 3. Built in ``rdn_issue`` and
                                                  ``rdn_regfile``.
aligner offset into ``is_badaddr``    -46         decode hands on the read and write sets unmasked, IS clears them
and the IS write enables                          from its registered cause, and the exception address is chosen
                                                  at IS from the registered PC and TRAP code. Built in
                                                  ``rdn_decode`` and ``rdn_issue``.
address-register loop                 -43         an address register written in EX1 is forwarded to the next
                                                  bundle from its EX2 register beside the address units, with a
                                                  one-hot select registered at IS, and no longer passes the IS
                                                  bypass. Built in ``rdn_issue`` and ``rdn_regfile``.
====================================  ==========  =================================================================

The cuts of the first two rounds are listed below, with the slack that
``make synth`` gave each path on the design before them, built for the full
period. That run missed by 252 ps in the path report (2,220 failing
endpoints) and by 158 ps in the layout estimate.

====================================  ==========  =================================================================
Path                                  Slack (ps)  Cut
====================================  ==========  =================================================================
EX1 redirect into the L1 tag and      -252        a demand miss no longer looks at the same-cycle redirect; its
valid writes                                      way is claimed a cycle later and a miss redirected in F2 is
                                                  dropped there, built in ``rdn_l1i``
DMA scheduler pick into the channel   -248        the scheduler and the descriptor engine pick their channel a
pointers                                          cycle ahead, built in ``rdn_dma``
EX3 accumulate into ``wb_acc_data``   -247        none, it meets once synthesis builds for 90 % of the period
address-register loop through the     -211        one-hot selects from registered indices with one AND-OR level,
IS bypass (``ex1_areg_op``)                       also for the GPR bypass, built in ``rdn_regfile``
L2 line state into the valid bits     -166        none, it meets once synthesis builds for 90 % of the period
MAC partial products                  -144        a private operand register with one copy of the 17-bit operands
                                                  per product, formed at IS, built in ``rdn_issue`` and
                                                  ``rdn_mac_alu``
EX1 operands into the divider start   -23         the leading zeros are counted on the operand beside its
                                                  negation, so only the negation and the normalizing shift are in
                                                  series, and each shifter has its own amount, built in
                                                  ``rdn_divsqrt`` with the latency kept at 20 cycles
====================================  ==========  =================================================================

Serial clock estimate
---------------------

The layout estimate still lists two kinds of path in the serial clock
domains that miss. Neither counts in its figure for the clock, which is
met.

The reset synchronizers ``u_slave_rst`` and ``u_fall_rst`` reach the
``rst1_n`` pins of the clock muxes 30 to 33 ps late (``make synth`` at
commit 4db7993). The clock muxes are built apart, so the estimate gives
their pins a time of their own. These are same-domain reset nets timed
before placement, which buffers them. The path report times the same nets
at the data pins of the mux registers, where they meet by 20.1 ns.

Inside ``rdn_clk_mux`` the estimate times the branch enable
(``enable0_reg``, on the falling edge of ``clk0``) into the clock gate at
``clk_out`` and misses by 49 ps, against a period of 2778 ps that it
takes for the module. The enable changes only while its clock is low, so
the gate has half a bit clock (20.3 ns) in silicon. The run at commit
4db7993 gives the same -48.8 ps, and the estimate is reported as the tool
gives it.
