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
the slack of every endpoint (``endpoints.txt``) and the worst path of each
unit (``units.txt``, with one ``unit_*.txt`` report per unit) into
``$(BUILD)/synth``. The synthesis tool, its script and its version are
described in ``tools/README.rst``. A whole run takes about three minutes on
eight cores and 1.8 GB of memory. No layout is run by this target.

Synthesis builds for 90 % of each clock period. The path report, from
which the slacks below come, times large nets without the buffers that the
layout estimate counts on. Built for the full period, every path was given
up to area until the layout estimate had nothing to spare, and the path
report then read 100 to 250 ps short of the core clock on paths that the
estimate met. Both reports still count slack against the full period of
the constraints.

The standard cells are the ASAP7 RVT libraries at the slow corner (SS). The
SRAM and register-file macros are read as the kit's Liberty models, and
their simulation models in ``rtl/common/macros`` are black boxes, so the
kit's timing stands in for them. ``rdn_clk_gate_cell`` is a black box as
well. The library set is in ``syn/asap7.mk``. The clock mux
(``rdn_clk_mux``) is kept as a module so that its output pin can carry the
serial clocks.

The target fails when a library is missing, when synthesis stops, when a
constraint does not apply, when a register is reached by no clock, or when a
timing report is missing. Negative slack is reported and does not fail the
target. Synthesis times setup only, so the minimum delays below serve
layout.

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

The constraints hold no false path, multicycle path or delay limit. The
clock groups below are the only exceptions.

====================  ====================================================  ====================================
Kind                  Groups                                                Reason
====================  ====================================================  ====================================
asynchronous          ``clk``, the ``mclk`` family (``mclk`` and every      every crossing passes a synchronizer
                      ``bclk_div``, ``bclk_pin`` and ``sclk_master``), and  or a Gray frame counter
                      ``bclk``\ p with ``sclk_slave``\ p for each port
physically exclusive  ``sclk_master``\ p and ``sclk_slave``\ p              the mux passes one clock at a time
====================  ====================================================  ====================================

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

The figures in this section were measured by ``make synth`` on the design
as committed, with the converter and after two rounds of cuts. The path
report gives the slacks of the netlist under ideal clocks, with wires
estimated from fan-out and with no buffers added on large nets. Synthesis
also gives an estimate that includes the buffers, wires and clock tree of
a layout. Synthesis builds for 90 % of each period, as described with the
flow tools, and every slack below counts against the full period of the
constraints. Runs after small RTL changes elsewhere in the design have
moved single paths by 50 to 250 ps, so a margin below that is not firm.

Totals
------

The totals of the whole design are listed below. The macros are 48 of
2048x39, 2 of 256x256, 8 of 256x32 and 8 register files of 128x64 (the
converter's sample buffer).

=================================  ============================
Figure                             Value
=================================  ============================
cells                              472,911
registers                          90,395
area, all cells and macros         237,895 µm²
worst slack, ``clk``               -164 ps
total negative slack, ``clk``      -10,600 ps
failing endpoints, ``clk``         146
worst slack, estimate with layout  -31 ps, TDM serial clocks
=================================  ============================

The core clock is therefore still missed at the slow corner, by the paths
listed in section `Failing paths`_. Every failing endpoint lies in the
core. The worst path of the layout estimate runs in the serial clock
domain of each TDM port, from the slave reset synchronizer
(``u_slave_rst.stage_reg[1]``) into the reset pin of the clock mux, and
misses by 31 ps. The estimate lists only the worst paths of the whole
design, so it gives no separate figure for the core clock.

Worst path per unit
-------------------

The worst path that ends in each unit is listed below. A unit owns the paths
that end in its registers and macro pins, so a path that starts in another
unit is counted where it ends. Names inside the core leave out ``u_core``.
Depth is the number of cells after the launching register. ``u_decode``
holds no register, and its logic appears in the paths that end in
``u_issue``.

====================  ==========  =====  ===========================================  ===========================================
Unit                  Slack (ps)  Depth  Start                                        End
====================  ==========  =====  ===========================================  ===========================================
``u_core.u_divsqrt``  -164        30     ``u_issue.ex1_syl[98]``                      ``u_divsqrt.dividend_low_reg[13]``
``u_core.u_issue``    -89         43     ``g_mac[0].u_mac_alu.ex2_dual_reg``          ``u_issue.ex1_op[0]``
``u_core.u_fetch``    61          40     ``u_fetch.u_align.offset_hot_reg[0]``        ``u_fetch.u_align.offset_hot_reg[0]``
``u_core.g_mac``      79          44     ``u_issue.ex1_mul_op[18]``                   ``g_mac[0].u_mac_alu.ex2_pp_hh_reg[32]``
``u_dmem``            98          37     ``u_dmem.u_scrub_evq.rd_ptr_reg``            ``u_dmem.u_csr.uncorr_count_reg[29]``
``u_core.u_lsu``      169         39     ``u_lsu.u_sb.count_reg[0]``                  ``u_lsu.u_sb.data_reg[4][22]``
``u_asrc``            191         43     ``g_lane[1].u_lane.state_reg[2]``            ``u_regs.lane_busy1_reg[31]``
``u_dma``             324         36     ``u_dmem`` bank 5 ``read_done_reg``          ``u_dma.u_mover.buf_reg[36][32]``
``u_ctrl``            454         46     ``u_ctrl.u_irq.enable_reg[8]``               ``u_ctrl.u_irq.claim_id_reg[0]``
``u_core.u_regfile``  473         19     ``u_lsu.u_sb.count_reg[0]``                  ``u_regfile.areg_reg[19][17]``
``u_l2``              516         23     ``u_l2.u_data`` bank 3 ``read_done_reg``     ``u_l2.e_synd_reg[0]``
``u_axi``             568         21     ``u_dma.u_mover.drain_ptr_reg[0]``           ``u_axi.u_w_slice.main_data_reg[120]``
``g_tdm``             665         20     ``u_ctrl.addr_reg[3]``                       ``g_tdm[3].u_tdm.u_core.rb_rdata[14]``
====================  ==========  =====  ===========================================  ===========================================

Cuts
----

The paths that missed the core clock before the cuts of the first two
rounds are listed below, with the slack that ``make synth`` gave them on
the design before the cuts, built for the full period. That run missed by 252 ps in the path report
(2,220 failing endpoints) and by 158 ps in the layout estimate, whose worst
path was the address-register loop.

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

Failing paths
-------------

Four groups of paths still miss the core clock after two rounds of cuts.
The groups are listed below by the register where they start.

====================================  ==========  =========  =================================================
Start                                 Slack (ps)  Endpoints  End
====================================  ==========  =========  =================================================
``u_issue.ex1_syl[98]``               -164        64         divider start (``dividend_low_reg``, ``sum_reg``)
``g_mac[0].u_mac_alu.ex2_dual_reg``   -89         22         ``u_issue.ex1_op`` (dual MAC into the IS stage)
``u_fetch.u_align.offset_hot_reg``    -46         36         ``u_issue.is_badaddr`` and IS write enables
``u_issue.ex1_areg_op``               -43         24         address-register loop
====================================  ==========  =========  =================================================

The divider start misses again on a different register after its cut: the
syllable decode in EX1 still sits in front of the negation and shift. The
next cut is to decode the operation at IS and register it beside the
operands. These misses are listed in the known issues of the README.
