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
described in ``tools/README.rst``. A whole run takes about two minutes on
eight cores. No layout is run by this target.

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

The figures in this section were measured by ``make synth`` on the design as
committed, after the fixes to the fetch aligner, the AEXT rounding and the
EX3 accumulate. They are a synthesis estimate without layout. The slacks
are those of the netlist under ideal clocks, with wires estimated from
fan-out and with no buffers added on large nets. Synthesis also gives an
estimate that includes the buffers, wires and clock tree of a layout.

Totals
------

The totals of the whole design are listed below. The macros are 48 of
2048x39, 2 of 256x256 and 8 of 256x32.

=================================  ===========
Figure                             Value
=================================  ===========
cells                              386,750
registers                          72,660
area, all cells and macros         223,527 µm²
worst slack, ``clk``               -284 ps
total negative slack, ``clk``      -159,758 ps
failing endpoints, ``clk``         2,220
worst slack, estimate with layout  -158 ps
=================================  ===========

The core clock is therefore missed at the slow corner. The miss is listed in
the known issues of the README with these figures.

Worst path per unit
-------------------

The worst path that ends in each unit is listed below. A unit owns the paths
that end in its registers and macro pins, so a path that starts in another
unit is counted where it ends. Names inside the core leave out ``u_core``.
Depth is the number of cells after the launching register. ``u_decode``
holds no register, and its logic appears in the paths that end in
``u_issue``.

====================  ==========  =====  ======================================  =============================================
Unit                  Slack (ps)  Depth  Start                                   End
====================  ==========  =====  ======================================  =============================================
``u_core.u_divsqrt``  -284        30     ``u_issue.ex1_syl[98]``                 ``u_divsqrt.divisor_reg[27]``
``u_core.u_issue``    -187        49     ``u_issue.ex1_areg_op[128]``            ``u_issue.ex1_areg_op[40]``
``u_core.u_fetch``    -120        38     ``u_issue.ex1_syl[111]``                ``u_fetch.u_l1i.tag0_reg[30][0]``
``u_dma``             -94         44     ``u_dma.job_chan_reg[3]``               ``u_dma.cur_ptr2_reg[9][30]``
``u_core.g_mac``      -60         48     ``u_issue.ex1_op[81]``                  ``g_mac[1].u_mac_alu.ex2_pp_hl_reg[32]``
``u_l2``              96          37     ``u_l2.c_line_reg[2]``                  ``u_l2.u_cmdq.entry_reg[2][27]``
``u_dmem``            200         36     ``u_dmem.u_scrub_evq.rd_ptr_reg``       ``u_dmem.u_csr.corr_count_reg[29]``
``u_core.u_lsu``      230         40     ``u_issue.ex1_syl[98]``                 ``u_lsu.g_slot[1].u_slot.ex2_mmio_reg``
``u_axi``             451         7      ``m_axi_wready``                        ``u_axi.u_w_slice.main_data_reg[65]``
``u_ctrl``            652         42     ``u_ctrl.u_irq.pending_reg[15]``        ``u_ctrl.u_irq.claim_id_reg[0]``
``u_core.u_regfile``  716         29     ``u_lsu.g_slot[0].u_slot.ex2_ea_reg``   ``u_regfile.ex3_base_reg[0]``
``g_tdm``             1185        18     ``u_ctrl.addr_reg[6]``                  ``g_tdm[1].u_tdm.u_core.rb_rdata[6]``
====================  ==========  =====  ======================================  =============================================

Failing paths
-------------

Every failing path is in the core clock domain. The groups that fail, and
the cuts that would remove them, are listed below.

====================================  =================================================================
Path                                  Cut
====================================  =================================================================
EX1 operands into the divider start   form the divisor normalization from the IS-stage operands, or
(``ex1_syl`` to ``divisor_reg``)      register the leading-zero count; the 20-cycle limit has no spare
                                      cycle for an extra register in front of the unit
address-register loop through the     replace the serial priority bypass over stages and ports with a
IS bypass (``ex1_areg_op``)           one-hot select built from registered indices
EX1 redirect into the L1 tag and      take the same-cycle flush out of the L1 demand miss and cancel
valid writes                          the request one cycle later
DMA scheduler pick into the channel   register the scheduler's pick one cycle ahead
pointers
MAC partial products                  a private copy of the operand register for the MAC slots
====================================  =================================================================
