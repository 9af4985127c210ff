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

The figures in this section were measured by ``make synth``. They are a
synthesis estimate without layout. The slacks are those of the netlist
under ideal clocks, with wires estimated from fan-out and with no buffers
added on large nets. Synthesis also gives an estimate that includes the
buffers, wires and clock tree of a layout. That estimate misses the core
clock by 274 ps on the rounding path of the MAC slots.

Totals
------

The totals of the whole design are listed below. The macros are 48 of
2048x39, 2 of 256x256 and 8 of 256x32.

=================================  ===========
Figure                             Value
=================================  ===========
cells                              389,227
registers                          72,263
area, all cells and macros         223,551 µm²
area of the macros                 169,241 µm²
worst slack, ``clk``               -357 ps
total negative slack, ``clk``      -435,069 ps
worst slack, bit clocks            8,222 ps
worst slack, estimate with layout  -274 ps
=================================  ===========

Worst path per unit
-------------------

The worst path that ends in each unit is listed below. A unit owns the paths
that end in its registers and macro pins, so a path that starts in another
unit is counted where it ends. Names inside the core leave out ``u_core``.
Depth is the number of cells after the launching register. ``u_decode``
holds no register, and its logic appears in the paths that end in
``u_issue``.

====================  ==========  =====  ========================================================  =======================================
Unit                  Slack (ps)  Depth  Start                                                     End
====================  ==========  =====  ========================================================  =======================================
``u_core``            -357        46     ``u_fetch.u_align.cur_ptr_reg[2]``                        ``u_issue.is_gpr_we[2]``
``u_core.u_fetch``    -322        42     ``u_fetch.u_align.cur_ptr_reg[1]``                        ``u_fetch.u_l1i.tag0_reg[108][0]``
``u_core.u_issue``    -357        46     ``u_fetch.u_align.cur_ptr_reg[2]``                        ``u_issue.is_gpr_we[2]``
``u_core.u_regfile``  796         26     ``u_lsu.g_slot[0].u_slot.ex2_ea_reg[5]``                  ``u_regfile.ex3_base_reg[0]``
``u_core.g_mac``      -274        66     ``u_issue.ex1_syl[12]``                                   ``g_mac[0].u_mac_alu.ex2_aext_reg[69]``
``u_core.u_divsqrt``  -19         47     ``u_divsqrt.sum_reg[0]``                                  ``u_divsqrt.magnitude_reg[2]``
``u_core.u_lsu``      344         42     ``u_issue.ex1_syl[65]``                                   ``u_lsu.g_slot[0].u_slot.ex2_load_reg``
``u_l2``              135         37     ``u_l2.c_line_reg[3]``                                    ``u_l2.u_mshr.lock_reg[2]``
``u_axi``             544         24     ``u_dma.u_mover.drain_ptr_reg[0]``                        ``u_axi.u_w_slice.main_data_reg[66]``
``u_dmem``            371         37     ``u_dmem.g_bank[1].u_bank.u_ram.g_macros.read_done_reg``  ``u_dmem.u_load_evq.entry_reg[3][4]``
``g_tdm``             1090        21     ``u_ctrl.addr_reg[4]``                                    ``g_tdm[3].u_tdm.u_core.rb_rdata[10]``
``u_dma``             -13         42     ``u_dma.job_chan_reg[0]``                                 ``u_dma.cur_left_reg[1][15]``
``u_ctrl``            548         38     ``u_ctrl.u_irq.pending_reg[12]``                          ``u_ctrl.u_irq.claim_id_reg[0]``
====================  ==========  =====  ========================================================  =======================================

Failing paths
-------------

Every failing path is in the core clock domain. The failing paths are
listed below by start and end register, worst first, with the number of
failing endpoints in each group.

===================================  ================================================  ==========  =========
Start                                End                                               Slack (ps)  Endpoints
===================================  ================================================  ==========  =========
``u_fetch.u_align.cur_ptr_reg``      ``u_issue.is_*`` (decode result)                  -357        58
``u_fetch.u_align.cur_ptr_reg``      ``u_fetch.u_l1i.tag0_reg``, ``tag1_reg``,         -322        3,199
                                     ``valid_reg``, ``fill_lock_reg``
``u_issue.ex1_syl``                  ``g_mac[*].u_mac_alu.ex2_aext_reg``               -274        22
``u_issue.ex1_op``                   ``g_mac[*].u_mac_alu.ex2_pp_hl_reg``,             -196        13
                                     ``ex2_pp_hh_reg``
``u_issue.rf_ex3_acc_fwd``           ``u_issue.wb_acc_data``                           -169        127
``u_issue.ex1_areg_op``              ``u_issue.ex1_areg_op``, ``ex2_areg_data``        -166        262
``u_issue.ex1_cause``, ``ex1_syl``   ``u_fetch.u_align.loop_state_reg``                -155        5
``u_issue.ex1_op``                   ``u_issue.ex1_op``, ``ex2_gpr_data``              -154        254
``g_mac[*].u_mac_alu.ex2_dual_reg``  ``u_issue.ex1_op``                                -94         6
``u_fetch.u_align.cur_ptr_reg``      ``u_fetch.u_align.pin_valid_reg``,                -93         8
                                     ``left_pred_index_reg``, ``left_pred_valid_reg``
``u_divsqrt.sum_reg``                ``u_divsqrt.magnitude_reg``                       -19         9
``u_dma.job_chan_reg``               ``u_dma.cur_left_reg``                            -13         1
===================================  ================================================  ==========  =========
