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

The same groups leave the paths from ``clk`` to the serial outputs untimed.
These carry static configuration and the run flag that gates
``tdm_sdout_oe[p]``. The flag rises only while the serial enable is low,
and its fall only releases the pin, so neither needs a time.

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
as committed, after the third round of cuts in the core. The path report
gives the slacks of the netlist under ideal clocks, with wires estimated
from fan-out and with no buffers added on large nets. Synthesis also gives
an estimate that includes the buffers, wires and clock tree of a layout.
Synthesis builds for 90 % of each period, as described with the flow
tools, and every slack below counts against the full period of the
constraints. Runs after small RTL changes elsewhere in the design have
moved single paths by 50 to 250 ps, so a margin below that is not firm.
The timing after routing is measured by the layout flow and is not given
here.

Totals
------

The totals of the whole design are listed below. The macros are 48 of
2048x39, 2 of 256x256, 8 of 256x32 and 8 register files of 128x64 (the
converter's sample buffer).

=================================  ==============================================
Figure                             Value
=================================  ==============================================
cells                              476,973
registers                          90,390
area, all cells and macros         238,024 µm²
worst slack, ``clk``               +42 ps
total negative slack, ``clk``      0 ps
failing endpoints, ``clk``         0
worst slack, estimate with layout  -31 ps, TDM serial clocks (reset pins of the
                                   clock muxes, see `Serial clock estimate`_)
clock miss of the estimate         128 ps, see `Serial clock estimate`_
=================================  ==============================================

The path report meets the core clock at every endpoint, but the worst
margin, 42 ps on the address-register loop, is below the spread that runs
have shown, so the core clock is not closed with a firm margin.

A later run of ``make synth`` on the design with the TDM, DMA and L2
changes merged, and with the same core RTL, gave -162 ps on the same path
group (``u_issue.ex1_areg_fwd`` through the post-modify adders into
``u_issue.ex2_areg_data``) and a total negative slack of -1,033 ps. The
core clock is therefore not met, and the tables below are those of the
earlier run.

Worst path per unit
-------------------

The worst path that ends in each unit is listed below. A unit owns the paths
that end in its registers and macro pins, so a path that starts in another
unit is counted where it ends. Names inside the core leave out ``u_core``.
Depth is the number of cells after the launching register. ``u_decode``
holds no register, and its logic appears in the paths that end in
``u_issue``.

====================  ==========  =====  =======================================================  =======================================================
Unit                  Slack (ps)  Depth  Start                                                    End
====================  ==========  =====  =======================================================  =======================================================
``u_core.u_issue``    +42         49     ``u_issue.ex1_areg_fwd[0]``                              ``u_issue.ex2_areg_data[4]``
``u_core.u_divsqrt``  +106        54     ``u_divsqrt.carry_reg[0]``                               ``u_divsqrt.result_reg[1]``
``u_core.g_mac``      +115        42     ``u_issue.ex1_mul_op[18]``                               ``g_mac[0].u_mac_alu.ex2_pp_hh_reg[32]``
``u_asrc``            +235        43     ``u_asrc.u_proc.output_reg``                             ``u_asrc.u_proc.period_reg[31]``
``u_core.u_lsu``      +311        42     ``u_issue.ex1_areg_fwd[0]``                              ``u_lsu.g_slot[0].u_slot.ex2_mmio_write_reg``
``u_core.u_fetch``    +312        40     ``u_fetch.u_align.loop_state_reg[34]``                   ``u_fetch.f1_word_reg[29]``
``u_dma``             +400        33     ``u_dma.sched_pick_reg[2]``                              ``u_dma.cur_ptr2_reg[2][31]``
``u_ctrl``            +416        47     ``u_ctrl.u_irq.pending_reg[1]``                          ``u_ctrl.u_irq.claim_id_reg[0]``
``u_dmem``            +503        34     ``u_dmem.g_bank[6].u_bank.u_ram.g_macros.read_row_reg``  ``u_dmem.u_load_evq.entry_reg[0][40]``
``u_l2``              +558        24     ``u_l2.u_data.g_bank[1].u_ram.g_macros.read_done_reg``   ``u_l2.e_synd_reg[0]``
``u_core.u_regfile``  +702        22     ``u_lsu.u_sb.count_reg[2]``                              ``u_regfile.gpr_reg[26][1]``
``u_axi``             +863        22     ``u_dma.u_mover.drain_ptr_reg[0]``                       ``u_axi.u_w_slice.main_data_reg[5]``
``g_tdm``             +950        16     ``u_ctrl.addr_reg[7]``                                   ``g_tdm[2].u_tdm.u_core.tx_map_reg[32]``
====================  ==========  =====  =======================================================  =======================================================

Cuts
----

The cuts of the third round are listed below with the slack that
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

The run between the cuts (the divider with one last cycle but the sign
still applied by an incrementer) left 14 ps short in the F1 fetch address
loop (``u_fetch.f1_word_reg``) and 20 ps of margin in the divider's last
cycle, both below the spread of runs.

Serial clock estimate
---------------------

The layout estimate reports its worst paths in the serial clock domains,
from the slave reset synchronizers (``u_slave_rst`` and ``u_fall_rst``)
into the ``rst1_n`` pins of the clock muxes, short by 30 to 31 ps. The
clock muxes are built apart, so the estimate gives their pins a time of
their own. The path report times the same nets at the data pins of the
mux registers, at the half period of the slave bit clock through the
inverted branch of the edge mux, and there they meet by 20.1 ns. The path
from ``u_fall_rst`` into ``u_edge_mux`` has one clock net at both ends,
so no pair of edges through a mux is involved in it. These are reset nets
timed before placement, which buffers them, and before placement only
data pins are timed. They were not changed, and the estimate is reported
as the tool gives it.

The estimate's clock summary reports a miss of 128 ps, and its path
note names the path behind that figure: the handshake from
``enable0_reg`` to ``enable0_seen_meta_reg`` inside ``rdn_clk_mux``,
between a falling and a rising edge. In ``u_edge_mux`` of each TDM port,
``clk1`` is the inverse of ``clk0``, so this handshake, which is meant as
a crossing between two unrelated clocks, is timed from one edge of the
slave bit clock to the same edge seen through the inverter. That is a
real structure of the serial clock path and was not changed in this
round. The same figure of 128 ps was reported before and after every cut
in the core.
