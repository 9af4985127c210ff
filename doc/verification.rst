.. ===========================================================================
.. verification.rst : top-level verification plan and assembler syntax
.. ===========================================================================

==================================
Redondo-DSP Top-Level Verification
==================================

.. sectnum::

Method
======

Programs run on the real top level, ``rdn_dsp_top``, and every bundle the
core commits is compared with an instruction-set simulator (ISS) in
lockstep. The ISS is written in C from the Redondo-DSP Instruction Set and
the commit trace of the Redondo-DSP Unit Interfaces, without reference to
the RTL. It executes one bundle per call and returns a commit record with
the fields of the trace. The testbench calls it over DPI-C each time
``u_core.trace_valid`` is seen, compares every field, and stops at the
first difference with the PC, the field, the expected and the seen value.

Programs are written in the project's assembly language (section
`Assembler`_) and built into hex images by ``dv/asm/rdn_asm.py``. The
directed programs are in ``dv/tests/cases``; random programs come from
``dv/asm/rdn_randprog.py`` on fixed seeds.

The testbench components are listed below.

================  ======================================================
Component         Function
================  ======================================================
``tb_top``        clocks (``clk`` 360 MHz, ``mclk`` 49.152 MHz with a
                  random phase), resets, APB4 driver, boot sequence,
                  lockstep comparison, fault and interrupt monitor,
                  cover points, watchdogs
``tb_axi_mem``    AXI4 slave memory loaded from the code image, with
                  random address acceptance, latency (4 to 40 cycles)
                  and data-valid gaps, bursts of different IDs returned
                  out of order, SLVERR on demand, and protocol
                  assertions on the master (payload held, 16-byte INCR
                  reads, at most eight transactions outstanding)
``tb_tdm_codec``  one codec per port: BCLK at 24.576 MHz with jitter,
                  16 x 32-bit TDM frames with a slot pattern on SDIN,
                  SDOUT capture, and flags for a missing, early or late
                  FSYNC and a stopped BCLK
ISS (``dv/iss``)  reference model, DPI-C entry points, standalone runner
================  ======================================================

Lockstep rules
==============

A bundle's record is compared field by field. GPR, accumulator and
address-register writes are compared as sets, because the trace gives them
in no set order. Stores are compared in slot order, with the data masked to
the access size. A faulting bundle must report no write. Writes to r0 are
ignored on both sides.

Some values are not modelled by the ISS and are taken from the design. They
are listed below.

====================  ===================================================
Value                 Handling
====================  ===================================================
MFSR of CYCLE         the design's value is copied into the ISS register
register-space loads  the testbench records each ``mmio_ack`` of the core
                      and the ISS replays it; the address, direction and
                      write data must match the program's access
interrupts            a trace entry with cause 16 makes the ISS take the
                      interrupt before the bundle it would have run;
                      STATUS.IE must be set
late divide writes    each divide queues its expected result at commit;
                      ``trace_div_*`` writes are matched in order and
                      none may be left over at the end
injected faults       the testbench tells the ISS what it injected (a
                      poisoned code range, a poisoned DMEM word, a line
                      that answers SLVERR), and the ISS raises causes 3,
                      4 and 7 from that alone (section `Error injection`_)
``rst_n`` mid-run     the ISS returns to reset, zeroes its DMEM and drops
                      its poisoned words and poisoned code ranges, as the
                      initialization walk and the cache reset do; a core
                      soft reset keeps DMEM on both sides
====================  ===================================================

Test conventions
================

The core boots at address 0 of system memory unless ``+boot`` says
otherwise. The testbench releases the resets, writes BOOT_ADDR and sets
CORE_CTRL.RUN over APB, and starts the comparison.

A program ends with ``TRAP 0xFF0`` for a pass and ``TRAP 0xFF1`` for a
failure, and the testbench ends the run on the commit of that trap. It
then waits up to 64 cycles for outstanding divide results, prints the run
statistics and ``TEST PASSED`` if nothing failed.

Programs do not rely on DMEM contents after reset. A program clears every
word it reads, and every word it writes in part, with 64-bit stores first,
because a partial store merges into the word's existing check bits. The
shared helper ``clear_dmem`` does this. ``reset_dmem`` is the exception:
it reads words it never wrote, which the initialization walk must have
zeroed.

The shared handler sits at ``0x8000``. It leaves the cause, EPC and BADADDR
in r20 to r22 and counts entries in r24. An exception resumes at the
address in r25, which the program sets before each deliberate fault and the
handler then clears. An exception with r25 clear ends the test as a
failure. An interrupt resumes at EPC.

Measurements are stored at fixed DMEM words, which the testbench reads from
the ISS image after the run (the stores have already been compared with the
design's).

=======  ================================================
Address  Contents
=======  ================================================
0x3FF00  kernel cycles (CYCLE delta)
0x3FF04  MAC syllables in the kernel (MACS delta)
0x3FE00  timing checks, two words each: seen and expected
=======  ================================================

Running
=======

Each program runs in the one testbench ``tb_top`` with its image passed by
plusarg. ``make sim-top CASE=<name>`` assembles ``dv/tests/cases/<name>.s``
and runs it in Verilator, ``TOP_SIM=sim4`` selects the four-state simulator
and ``RANDINIT=1`` starts the design from a random state. ``make top-tests``
runs every directed program and the random seeds in all three ways. A
program can ask for plusargs on a line that starts with ``// plusargs:``.
``make dv-selftest`` runs the assembler and ISS self-tests.

The plusargs of ``tb_top`` are listed below. Mid-run events count cycles
from the first RUN write, because the boot waits 4,096 cycles for the
initialization walk. Counted from the release of ``rst_n``, as they were
before, the resets of ``reset_core`` and ``reset_chip`` came before the
first bundle.

==============================  ===================================================
Plusarg                         Meaning
==============================  ===================================================
``+prog=<file>``                code image, loaded into system memory and the ISS
``+data=<file>``                DMEM image, written over APB before boot
``+boot=<hex>``                 boot address (default 0)
``+seed=<n>``                   random seed (default 1)
``+instance_id=<n>``            strap value (default 1)
``+timeout=<n>``                cycle limit (default 400,000)
``+hang=<n>``                   limit on cycles without a commit (default 20,000)
``+axi_error=<hex>``            read or write bursts that cover this address answer
                                SLVERR
``+axi_error_count=<n>``        number of such bursts (default 1)
``+axi_error_prefetched=<n>``   how many of the first SLVERR answers the program
                                lets a next-line prefetch take, with no event
``+axi_error_flushed=<n>``      how many of the first SLVERR answers go to a
                                prefetch or to a fetch on a flushed path, with an
                                optional ``L2_BUS`` event; the ISS and the
                                required events get the answers left over
``+axi_error_either``           any answer may go to a read that no bundle sees;
                                a bus error that the design takes at a bundle
                                touching the line is given to the ISS, at most
                                one per answer, and every event is optional
``+axi_hole=<hex>``             reads of the line and of ``+axi_hole_lines`` - 1
                                lines after it, outside every code aperture,
                                answer DECERR every time
``+axi_hole_lines=<n>``         lines of the hole (default 1)
``+axi_hole_taken=<n>``         bundles that run into the first hole line and
                                take the bus error, each logged once on
                                ``L2_BUS`` (default 0, nothing may be logged and
                                no fault pin may rise)
``+axi_hole_reads_min=<n>``     reads of the hole that the run must make
                                (default 1)
``+line_reads=<hex>``           at the end, the line must have been read from
                                system memory at least ``+line_reads_min`` times
                                (default 2)
``+random_cycles``              inject at random cycles as well as at marks
                                (section `Random cycles`_)
``+faults_allowed``             ``fault_uncorrectable`` may rise; set by any
                                injection and by ``+axi_error``
``+inject_percent=<n>``         share of random marks that inject (default 60)
``+event_limit=<n>``            cycles an expected error event may take
                                (default 40,000)
``+host_irq_at=<n>``            host doorbell written over APB n cycles after the
                                first RUN write
``+mac_rate_min=<n>``           report the MAC issue rate, fail below n percent
``+soft_reset_at=<n>``          core soft reset over APB n cycles after the first
                                RUN write, then RUN
``+reset_at=<n>``               ``rst_n`` for 10 cycles, n cycles after the first RUN
                                write, then boot
``+mclk_reset_at=<n>``          ``mclk_rst_n`` for 8 ``mclk`` cycles, n cycles after
                                the first RUN write
``+axi_ready_pct=<n>``          AXI address and write-data ready rate
``+axi_valid_pct=<n>``          AXI read-data and response valid rate
``+axi_latency_max=<n>``        longest AXI response latency in cycles
``+timing_checks=<n>``          print n timing checks from the result table
``+codecs``                     start the codec clocks
==============================  ===================================================

Tests
=====

The directed programs and what each shows are listed below.

======================  =========================================================
Program                 What it shows
======================  =========================================================
``alu``                 every ALU and immediate operation on corner operands in
                        both slots, saturation, shifts by register and immediate,
                        a dependent chain across slots, writes to r0
``mac``                 MUL forms, every MAC flag combination, 64-bit saturation
                        at both ends, 72-bit wrap, accumulator moves, AEXT with
                        rounding and saturation, back-to-back MACs into one
                        accumulator read at once, MAC operands from ALU and MUL
``divide``              every divide form, zero divisor, most-negative dividend,
                        square roots, results used at once, younger work during a
                        divide, a divide committed just before a trap
``divide_loopreg``      an MTSR to each loop register, with a new value and with
                        the value just read, followed 0 to 3 bundles later by
                        each divide and square root function with its result
                        read at once, or by a word load and a bundle that
                        divides and reads the load; run from cold caches and
                        again warm
``divide_flush``        each divide and square root function 0 to 3 bundles
                        behind a RETI whose EPC is the next bundle (also behind
                        a word load) and behind a trap, 0 to 11 bundles behind a
                        core doorbell, 4 bundles behind a WAIT that a watchdog
                        timeout wakes (the interrupt must be taken at the
                        bundle after the WAIT) and after a misaligned load; a
                        handler that divides, reads each result at once, keeps
                        a divide in flight across its RETI and has one on the
                        path that the RETI flushes; every exception and
                        interrupt counted; run from cold caches and again warm
``divide_handler``      each divide and square root function 0 to 3 bundles
                        behind the RETI of a trap handler and of an interrupt
                        handler, on the path that the RETI flushes, and 0 to 7
                        bundles behind a core doorbell; the handlers divide and
                        read each result at once
``flush_reti``          a bundle of each of 36 classes 0 to 3 bundles behind a
                        RETI whose EPC is the next bundle, with the bundles in
                        between reading its destinations; run from cold caches
                        and again warm, like every ``flush_*`` program
``flush_loopreg``       the same classes and distances behind an MTSR that
                        writes each loop register back with its own value,
                        in turn
``flush_exception``     the same classes and distances behind a trap, a
                        misaligned load, an illegal instruction and a
                        register-space error in turn
``flush_irq``           the same classes 0 to 7 bundles behind a core doorbell
``flush_tail``          the same classes and distances on the path that the
                        RETI of a trap handler flushes
``ldst``                every size, offset and post-increment in both directions,
                        circular buffers stepping up and down on one and two
                        slots, bit-reversed order, store-to-load forwarding and
                        partial overlap, two loads to one bank, address-register
                        moves and post-modify chains
``branch``              every condition taken and not, branches beside other
                        syllables, a trained backward loop, alternating
                        directions, J, CALL, JR, CALLR
``loops``               counts 0, 1, 2 and from a register, bodies of one to four
                        bundles with a mispredicted branch in each position,
                        nested loops with inner bodies of one to four bundles,
                        loop registers read and written in the body, a trap in a
                        body, a loop end reached by a jump
``exceptions``          every cause a program can raise, illegal fields of each
                        format, each illegal-bundle rule, priorities and lowest
                        slot, register-space size and count faults, the error
                        response of an absent window, STATUS through entry and
                        RETI, loop registers kept across entry
``sysregs``             every system register read and written, ID, the
                        counters, EI and DI, a moved EVEC
``mmio``                register-space loads and stores next to DMEM traffic in
                        one bundle, a register write after buffered stores
``mmio_mfsr``           a register-space load and an MFSR in one bundle, both
                        results landing at commit
``interrupts``          core doorbell taken, masked until EI, WAIT with
                        interrupts disabled, a doorbell inside a loop, the host
                        doorbell over APB during the run
``fetch_error``         with next-line prefetch on, three SLVERR answers on a
                        line: the prefetch takes the first without an event,
                        the demand that joins or follows it takes the other
                        two as two precise bus errors, each logged on
                        ``L2_BUS``, and the next fetch succeeds
``prefetch_error``      with next-line prefetch on, the only SLVERR answer on
                        a line goes to its prefetch: no event, no bundle sees
                        it, and the line is read again before its code runs
``aperture_return``     a return in the last line of code, followed by a line
                        that answers SLVERR: the prefetch and the fetch past
                        the return read that line, no bundle takes it, and
                        the run logs no event and takes no exception
``fetch_hole_return``   a return in the last word of a code aperture whose
                        address waits for a divide, so fetch runs into the
                        hole beyond it: the demand fill of the hole line
                        answers DECERR on the flushed path, and nothing is
                        logged, no exception is taken and neither fault pin
                        rises; the hole must be read at least twice (the
                        prefetch and the fetch)
``fetch_hole``          a call into a line outside every code aperture: one
                        instruction bus error at the line, logged once on
                        ``L2_BUS``, and the handler resumes after the call
``inject_wrong_path``   a double-bit error in the L2 copy of a line that only
                        a flushed fetch reads (past a branch that waits for a
                        divide): ``L2_DATA`` logged, no machine check, the
                        line read again from system memory, and its code
                        runs clean afterwards
``inject_dmem``         DMEM single-bit errors under a load and a byte store,
                        double-bit errors under a load, a 64-bit load, the
                        second load of a bundle, a halfword store, a word
                        store to the other half, and a halfword store behind
                        an older 64-bit store that hides the error (design
                        review SR-4)
``inject_lock``         check bit error on a locked L1 line whose L2 copy has
                        a double-bit error (design review DR-5)
``inject_l1_syllable``  two flips in one syllable of an L1 packet: the
                        bundle is refetched from L2 and runs as written,
                        with one correctable ``L1I_DATA`` event and no
                        exception
``inject_tags``         single-bit and double-bit errors in the L2 tag entry
                        and the L2 line state word of a line held in L2
                        only, then in the L1 tag entry of the line: each
                        logged with its syndrome, no exception, and the
                        line runs as written after each
``inject_straddle``     a loop end bundle that straddles into a line which is
                        missing (with next-line prefetch on, two SLVERR
                        answers, of which the prefetch and flushed fetches
                        may take both, so the bundle takes one bus error or
                        none, and a bus error that it takes is logged once),
                        poisoned in L2
                        behind an L1 check bit error, and dropped from L1 by a
                        double-bit tag error
``fir64``               64-tap FIR kernel, two outputs a pass, in a zero-overhead
                        loop; MAC issue rate measured with CYCLE and MACS against
                        the 95% target, after a warm-up pass
``fir64_locked``        the same kernel after locking its lines into L1 through
                        the cache control window
``timing``              on a warm pass, timed with CYCLE against reference
                        sequences: ALU, MAC, post-modify and address-register
                        chains issue every cycle, load, multiply and MAC-to-AEXT
                        results follow the latency table, predicted taken
                        branches cost nothing, a mispredicted branch 4 cycles,
                        LOOP 4 cycles once, back edges nothing for bodies of one
                        to four bundles and for one-bundle bodies of two and four
                        syllables at every word of a fetch packet
``reset_core``          ``ldst`` with a core soft reset at cycle 1,200, then a
                        full run from the boot address
``reset_chip``          ``ldst`` with ``rst_n`` at cycle 1,200 while fills and
                        stores are in flight, then boot again
``reset_dmem``          ``rst_n`` at cycle 5,000 while a store loop runs; after
                        the walk every word the first run wrote reads zero
                        without a write, and partial stores merge into zero;
                        a marker from the data image, written at the first
                        boot only, tells the two runs apart
``reset_mclk``          ``mac`` with ``mclk_rst_n`` alone at cycle 100 and the
                        codec clocks running
``slow_bus``            ``branch`` with AXI ready 25% of cycles, data valid 35%
                        and latency up to 120 cycles
``rand_<seed>``         random legal bundles of every class except divide,
                        forward branches, loops of one to four bundles (nested),
                        deliberate faults; seeds 1 to 8
``rand_div_<seed>``     the same with divide and square root; seeds 101 and 102
``rand_ext_<seed>``     the same with register-space reads and branches back to
                        the loop start from a loop's last bundle; seeds 201 to
                        204
``inj_<seed>``          random injection program (section `Error injection`_);
                        seeds 1 and 2 here, 1 to 40 in ``make campaign``
``injc_<seed>``         the same program with injections at random cycles as
                        well; seed 1 here, 1 to 40 in ``make campaign``
======================  =========================================================

The assembler and the ISS have their own self-tests. ``dv/asm/test_asm.py``
checks the encoding of every mnemonic against words encoded by hand from the
syllable formats. ``dv/iss/test_iss.py`` runs small programs in the ISS and
checks registers, accumulators, address registers, system registers and
memory against values worked by hand from the instruction set for every
instruction, each exception cause, the priorities, RETI and an interrupt.

Cover points
============

A cover point is a ``cover property`` statement or a bin of a covergroup.
The points of the programs sit in ``tb_top`` on the commit trace, the
core's register-space port and the AXI model. The points of the units sit
in the SystemVerilog modules of ``dv/cover``, which are bound into the
design and read its signals through their ports. ``dv/cover/cover.f`` lists
them, and every build of both simulators compiles that list, so each test
whose design holds a module carries the points bound to it. A bind whose
target is not in a testbench's design is left out with a warning.

The covergroups are sampled by an explicit ``sample`` call from a clocked
block, because Verilator evaluates a covergroup's clocking event after the
design's registers have taken their new values. Cover properties sample in
the preponed region in both simulators.

``make coverage`` (section `Coverage`_) requires every point below to be
hit in Verilator at seed 1, and lists the tests that hit each one. The
tables give the tests of the runs of section `Coverage results`_. Every point was hit in the run of that section.

The points of ``tb_top`` are listed below.

========================  =============================================================
Cover point               Hit by
========================  =============================================================
``c_access``              exceptions, rand_1, rand_4, rand_5 and 7 more
``c_axi_error``           fetch_error, inject_straddle
``c_axi_reorder``         alu, branch, divide, exceptions and 33 more
``c_back_to_back``        alu, branch, divide, exceptions and 34 more
``c_data_mc``             inject_dmem, inj_1, inj_2
``c_divide``              divide, rand_div_101, rand_div_102, rand_ext_201 and 3 more
``c_divide_with_commit``  divide, rand_ext_201, rand_ext_204
``c_fetch_bus``           fetch_error, inject_straddle
``c_fetch_mc``            inject_lock, inject_straddle, inj_1, inj_2
``c_illegal_bundle``      exceptions, rand_1, rand_2, rand_3 and 10 more
``c_illegal_instr``       exceptions, rand_1, rand_2, rand_3 and 9 more
``c_interrupt``           interrupts
``c_misalign``            exceptions, rand_1, rand_2, rand_4 and 9 more
``c_mmio_err``            exceptions, mmio
``c_mmio_read``           exceptions, fir64_locked, inject_dmem, inject_lock and 7 more
``c_mmio_write``          exceptions, fetch_error, fir64_locked, inject_lock and 3 more
``c_mtsr``                alu, branch, divide, exceptions and 34 more
``c_pair_and_alu``        fir64, fir64_locked, timing, rand_1 and 15 more
``c_trap``                alu, branch, divide, exceptions and 34 more
``c_two_aregs``           fir64, fir64_locked, ldst, reset_chip and 18 more
``c_two_macs``            fir64, fir64_locked, mac, reset_mclk and 13 more
``c_two_stores``          fir64, fir64_locked, inject_dmem, inject_lock and 20 more
========================  =============================================================

The points of the error sources are listed below. A single-bit error of a
SECDED array is a correctable event and a double-bit error an uncorrectable
one with a syndrome other than ``0x03``. An L1 syllable is checked by its
seven check bits for detection only, and every failing syllable sets one
bit of the ``L1I_DATA`` syndrome. ``c_err_l1i_data_single`` and
``c_err_l1i_data_double`` therefore count logs of one and of two failing
syllables, and ``c_l1i_syllable_single`` and ``c_l1i_syllable_double``
count a syllable with one and with two flipped bits, told apart by the
weight of its syndrome. The TDM ports log muted frames (``RX_PAR``,
``TX_PAR``) as uncorrectable and frames with corrected samples
(``RX_CORR``, ``TX_CORR``) as correctable. The DMA logs a muted frame as a
data error and a frame with corrected samples as correctable. A frame FIFO
frame corrected for single-bit errors hits ``c_fifo_par_single``, and one
muted for an uncorrectable sample ``c_fifo_par_double``. ``tb_ctrl``
drives the error inputs of the control unit directly, so a point of
``rdn_cover_err`` is hit by an injected error only where another test is
listed.

===========================  =======================================================
Cover point                  Hit by
===========================  =======================================================
``c_err_dmem_dma_double``    tb_ctrl, tb_system_faults
``c_err_dmem_dma_single``    tb_ctrl, tb_system_faults
``c_err_dmem_load_double``   tb_ctrl, inject_dmem, inj_1, inj_2
``c_err_dmem_load_single``   tb_ctrl, inject_dmem, inj_1, inj_2
``c_err_dmem_scrub_double``  tb_ctrl, tb_system_faults
``c_err_dmem_scrub_single``  tb_ctrl, tb_system_faults
``c_err_l1i_data_double``    tb_ctrl, inj_1, inj_2
``c_err_l1i_data_single``    inject_lock, inject_straddle, inj_1, inj_2
``c_err_l1i_tag_double``     tb_ctrl, inject_straddle, inj_1, inj_2
``c_err_l1i_tag_single``     tb_ctrl, inj_1, inj_2
``c_err_l2_bus``             tb_ctrl, fetch_error, inject_straddle
``c_err_l2_data_double``     tb_ctrl, inject_lock, inject_straddle, inj_1 and 1 more
``c_err_l2_data_single``     tb_ctrl, inj_1, inj_2
``c_err_l2_tag_double``      tb_ctrl, inj_1, inj_2
``c_err_l2_tag_single``      tb_ctrl, inj_1, inj_2
``c_err_l2_state_double``    tb_l2 phase 18 by design, ``make coverage`` not run
``c_err_l2_state_single``    tb_l2 phase 18 by design, ``make coverage`` not run
``c_err_l2_walk_double``     tb_l2 phase 18 by design, ``make coverage`` not run
``c_err_l2_walk_single``     tb_l2 phase 18 by design, ``make coverage`` not run
``c_err_tdm0_rx_par``        tb_system_faults
``c_err_tdm0_tx_par``        tb_system_parity
``c_err_tdm1_rx_par``        tb_system_parity
``c_err_tdm1_tx_par``        tb_system_faults, tb_system_parity
``c_err_tdm2_rx_par``        tb_system_parity
``c_err_tdm2_tx_par``        tb_system_parity
``c_err_tdm3_rx_par``        tb_system_parity
``c_err_tdm3_tx_par``        tb_system_parity
``c_err_asrc_buffer``        tb_asrc
``c_err_asrc_in``            tb_asrc
``c_err_asrc_out``           tb_asrc
``c_err_asrc_buffer_corr``   tb_asrc_edc (B)
``c_err_asrc_in_corr``       tb_asrc_edc (B)
``c_err_asrc_out_corr``      tb_asrc_edc (B)
``c_err_dma_axi``            tb_dma, tb_system_parity
``c_err_dma_data``           tb_dma, tb_system_faults, tb_system_parity
``c_err_lock_lost``          tb_l2
``c_err_lock_refused``       tb_l2
``c_fifo_par_double``        tb_system_faults, tb_system_parity
``c_fifo_par_single``        tb_system_faults, tb_system_parity, tb_tdm_port
``c_err_dma_corr``           tb_system_secded (B)
``c_err_dma_refused``        tb_dma
``c_err_tdm0_rx_corr``       tb_system_secded (B)
``c_err_tdm0_tx_corr``       tb_system_parity (B)
``c_err_tdm1_rx_corr``       tb_system_parity (B)
``c_err_tdm1_tx_corr``       tb_system_secded, tb_system_parity (B)
``c_err_tdm2_rx_corr``       tb_system_parity (B)
``c_err_tdm2_tx_corr``       tb_system_parity (B)
``c_err_tdm3_rx_corr``       tb_system_parity (B)
``c_err_tdm3_tx_corr``       tb_system_parity (B)
``c_l1i_syllable_double``    inject_l1_syllable (B)
``c_l1i_syllable_single``    inject_lock (B)
``c_l1i_tag_fix_deferred``   tb_l1_meet (B)
``c_l1i_tag_forward``        tb_l1_meet (B)
===========================  =======================================================

The machine checks are listed below. They are the three causes of the
instruction set that an error raises (3, 4 and 7).

==================  =======================================================
Cover point         Hit by
==================  =======================================================
``c_mc_data``       tb_core, inject_dmem, inj_1, inj_2
``c_mc_fetch``      tb_core, inject_lock, inject_straddle, inj_1 and 1 more
``c_mc_fetch_bus``  tb_core, fetch_error, inject_straddle
==================  =======================================================

The DMA recoveries are listed below. A TX frame is dropped at a closed sink
either whole, when it reaches the drain while the sink is closed, or in
the frame, after its first sample was offered.

============================  ==============================================================
Cover point                   Hit by
============================  ==============================================================
``c_dma_axi_stop``            tb_dma, tb_system_parity
``c_dma_rx_overrun``          tb_audio, tb_dma, tb_system_faults, tb_system_reset and 3 more
``c_dma_slip_resume``         tb_audio, tb_dma, tb_system_faults
``c_dma_tx_underrun``         tb_audio, tb_dma, tb_system_faults, tb_system_reset and 3 more
``c_dma_mute_axi``            tb_system_parity
``c_dma_mute_dmem``           tb_dma, tb_system_faults
``c_dma_mute_last``           tb_system_parity
``c_dma_mute_parity``         tb_dma, tb_system_faults
``c_dma_rx_cut``              tb_system_cut (B)
``c_dma_tx_closed_in_frame``  tb_system_cut (B)
``c_dma_tx_closed_whole``     tb_system_cut (B)
============================  ==============================================================

The TDM port modes and resyncs are listed below. A mode bin counts frames
moved while the port runs. A late FSYNC is found as a missing one, because
no edge comes at the expected bit, so ``c_tdm_resync_missing`` covers both.

==========================================  =====================================================================
Cover point                                 Hit by
==========================================  =====================================================================
``cg_tdm_mode.cp_format.i2s``               tb_tdm_port
``cg_tdm_mode.cp_format.tdm``               tb_audio, tb_system_faults, tb_system_reset, tb_system_rst and 3 more
``cg_tdm_mode.cp_role.master``              tb_audio, tb_system_faults, tb_system_reset, tb_system_rst and 3 more
``cg_tdm_mode.cp_role.slave``               tb_audio, tb_system_faults, tb_system_reset, tb_system_rst and 2 more
``cg_tdm_mode.cp_width.w16``                tb_tdm_port
``cg_tdm_mode.cp_width.w24``                tb_tdm_port
``cg_tdm_mode.cp_width.w32``                tb_audio, tb_system_faults, tb_system_reset, tb_system_rst and 3 more
``cg_tdm_mode.x_role_format.master_x_i2s``  tb_tdm_port
``cg_tdm_mode.x_role_format.master_x_tdm``  tb_audio, tb_system_faults, tb_system_reset, tb_system_rst and 3 more
``cg_tdm_mode.x_role_format.slave_x_i2s``   tb_tdm_port
``cg_tdm_mode.x_role_format.slave_x_tdm``   tb_audio, tb_system_faults, tb_system_reset, tb_system_rst and 2 more
``cg_tdm_mode.x_role_width.master_x_w16``   tb_tdm_port
``cg_tdm_mode.x_role_width.master_x_w24``   tb_tdm_port
``cg_tdm_mode.x_role_width.master_x_w32``   tb_audio, tb_system_faults, tb_system_reset, tb_system_rst and 3 more
``cg_tdm_mode.x_role_width.slave_x_w16``    tb_tdm_port
``cg_tdm_mode.x_role_width.slave_x_w24``    tb_tdm_port
``cg_tdm_mode.x_role_width.slave_x_w32``    tb_audio, tb_system_faults, tb_system_reset, tb_system_rst and 2 more
``c_tdm_resync_clk_lost``                   tb_system_faults, tb_tdm_port
``c_tdm_resync_lost``                       tb_system_faults, tb_tdm_port
``c_tdm_resync_early``                      tb_system_faults, tb_system_reset, tb_tdm_port
``c_tdm_resync_missing``                    tb_system_faults, tb_tdm_port
==========================================  =====================================================================

The converter channel states, forms and transitions are listed below, as
the Sample-Rate Converter document names them. A state bin counts every
write-back of a channel's state, and a transition counts a write-back whose
new state differs from the stored one.

A channel that loses its input events in ACQ is never written back in
HOLD, so the plan has no point for that transition. The gain is zero in
ACQ, and the gain ramp of the same output event finds it at zero in HOLD,
so the event ends in WAIT (Sample-Rate Converter, sections Loss of events
and Gain ramp). ``c_asrc_acq_in_lost`` counts this loss as a write-back
from ACQ to WAIT at an output event with ``LOSS`` set, and
``tb_cover_asrc`` checks that HOLD is never stored on the way.
``c_asrc_range_refused`` counts a form choice in WAIT whose ratio is below
the rated range, which sets ``RANGE`` and keeps the channel in WAIT.

==================================================  ================================================================
Cover point                                         Hit by
==================================================  ================================================================
``cg_asrc_state.cp_form.direct``                    tb_asrc, tb_asrc_ratios, tb_asrc_random, tb_asrc_full and 2 more
``cg_asrc_state.cp_form.transposed``                tb_asrc, tb_asrc_ratios, tb_asrc_random, tb_asrc_band
``cg_asrc_state.cp_state.acq``                      tb_asrc, tb_asrc_ratios, tb_asrc_random, tb_asrc_full and 2 more
``cg_asrc_state.cp_state.hold``                     tb_asrc
``cg_asrc_state.cp_state.locked``                   tb_asrc, tb_asrc_ratios, tb_asrc_random, tb_asrc_full and 2 more
``cg_asrc_state.cp_state.mute``                     tb_asrc_band
``cg_asrc_state.cp_state.wait_s``                   tb_asrc, tb_asrc_ratios, tb_asrc_random, tb_asrc_full and 2 more
``cg_asrc_state.x_state_form.acq_x_direct``         tb_asrc, tb_asrc_ratios, tb_asrc_random, tb_asrc_full and 2 more
``cg_asrc_state.x_state_form.acq_x_transposed``     tb_asrc, tb_asrc_ratios, tb_asrc_random, tb_asrc_band
``cg_asrc_state.x_state_form.hold_x_direct``        tb_asrc
``cg_asrc_state.x_state_form.hold_x_transposed``    tb_asrc_loss (B)
``cg_asrc_state.x_state_form.locked_x_direct``      tb_asrc, tb_asrc_ratios, tb_asrc_random, tb_asrc_full and 2 more
``cg_asrc_state.x_state_form.locked_x_transposed``  tb_asrc, tb_asrc_ratios, tb_asrc_random, tb_asrc_band
``cg_asrc_state.x_state_form.mute_x_direct``        tb_asrc_band
``cg_asrc_state.x_state_form.mute_x_transposed``    tb_asrc_rules, tb_asrc_loss (B)
``cg_asrc_state.x_state_form.wait_s_x_direct``      tb_asrc, tb_asrc_ratios, tb_asrc_random, tb_asrc_full and 2 more
``cg_asrc_state.x_state_form.wait_s_x_transposed``  tb_asrc_random
``c_asrc_acq_locked``                               tb_asrc, tb_asrc_ratios, tb_asrc_random, tb_asrc_full and 2 more
``c_asrc_acq_wait``                                 tb_cover_asrc, tb_asrc_rules, tb_asrc_loss (B)
``c_asrc_form_to_direct``                           tb_asrc_rules, tb_asrc_loss (B)
``c_asrc_form_to_transposed``                       tb_asrc, tb_asrc_ratios, tb_asrc_random, tb_asrc_band
``c_asrc_hold_wait``                                tb_asrc
``c_asrc_locked_hold``                              tb_asrc
``c_asrc_locked_mute``                              tb_asrc_band
``c_asrc_locked_wait``                              tb_asrc, tb_asrc_random
``c_asrc_mute_hold``                                tb_asrc_loss (B)
``c_asrc_mute_wait``                                tb_asrc_band
``c_asrc_wait_acq_direct``                          tb_asrc, tb_asrc_ratios, tb_asrc_random, tb_asrc_full and 2 more
``c_asrc_wait_acq_transposed``                      tb_asrc, tb_asrc_ratios, tb_asrc_random, tb_asrc_band
``c_asrc_acq_in_lost``                              tb_cover_asrc, tb_asrc_loss (B)
``c_asrc_acq_out_lost``                             tb_cover_asrc (B)
``c_asrc_acq_range``                                tb_asrc_rules (B)
``c_asrc_range_refused``                            tb_cover_asrc (B)
==================================================  ================================================================

The resets are listed below.

========================  =========================================
Cover point               Hit by
========================  =========================================
``c_reset_asrc_channel``  tb_asrc
``c_reset_core_soft``     tb_ctrl, tb_system_soft, reset_core
``c_reset_watchdog``      tb_ctrl
``c_reset_dma_busy``      tb_dma, tb_system_reset
``c_reset_dma_copy``      tb_dma, tb_system_reset, tb_system_parity
``c_reset_dma_rx``        tb_dma, tb_system_reset, tb_system_parity
``c_reset_dma_tx``        tb_dma, tb_system_reset
``c_reset_tdm_port``      tb_system_reset, tb_tdm_port
``c_reset_mclk_rst_n``    tb_system_reset, reset_mclk
``c_reset_rst_n``         tb_system_rst, reset_chip
========================  =========================================

Coverage
========

Measurement
-----------

``make test`` builds every Verilator model with line and user coverage, and
each Verilator run, at seed 1, leaves its counts and its verdict in its run
folder. ``make coverage`` merges the counts of every test from the same
build folder. A test whose counts are missing, or older than its model or
its program, is run again first, and a model older than one of its sources
is built again, so ``make coverage`` also runs alone from an empty build
folder. Line and branch coverage is counted over ``rtl/``, without the
simulation models of the RAM macros, which the kit replaces. The goal is
90 % of lines and 90 % of branches over the whole design. The four-state
simulator counts no coverage and only compiles the cover modules.

The run fails when a build fails, when a test fails or writes no coverage
data (a test listed in ``dv/known_failures.txt`` is reported and does not
fail it), when lines or branches are below the goal, when a cover point of
``dv/cover`` or ``tb_top`` is not hit, and when an exclusion matches no
counted line. It prints the coverage per unit, each cover point with the
tests that hit it, and its time.

Verilator places the coverage table in its slow code, which runs once at
the start. Models are built with the slow code unoptimized and the
evaluation code at ``-O1``. The coverage table of a top-level model is
one function of about 17,000 calls, and ``-O1`` on it had not finished
after 40 minutes.

The cost of coverage was measured on two testbenches, each built with
``-j 2`` on the shared machine at a load average of 40 to 110, so only the
CPU time (user and system, in seconds) is given below. The build of
``tb_top`` is the same for every top-level program, and the run is
``rand_1``.

=================  ===========================  ===========  =========
Testbench          Build                        Build CPU    Run CPU
=================  ===========================  ===========  =========
``tb_asrc_form``   no coverage, all ``-O1``     176          165
``tb_asrc_form``   coverage, all unoptimized    67           over 438
``tb_asrc_form``   coverage, slow code          96           193
                   unoptimized, rest ``-O1``
``tb_top``         no coverage, all ``-O1``     610          0.3
``tb_top``         coverage, all unoptimized    218          2.9
``tb_top``         coverage, slow code          598          0.6
                   unoptimized, rest ``-O1``
=================  ===========================  ===========  =========

The unoptimized run of ``tb_asrc_form`` had not ended after 438 s of CPU
when this was written. Compiled alone, the file of the ``tb_top`` coverage
table took 16 s of CPU without optimization, and with ``-O1
-fno-var-tracking`` it had not finished after 439 s of CPU. The models
are built with the slow code unoptimized and the rest at ``-O1``, because
the converter tests are the longest runs of ``make test``, and
``tb_asrc_form`` with coverage took less CPU to build and run at that
setting (289 s) than without coverage at ``-O1`` throughout (341 s) or
with coverage unoptimized (over 505 s). For ``tb_top`` the setting costs
380 s more to build than an unoptimized build and saves 2.3 s on a run of
``rand_1``. The longer top-level programs and the system testbenches were
not measured, so the setting of ``tb_top`` should be checked on them.

Exclusions
----------

A line that no test can reach is left out of the count by an entry of
``dv/coverage_exclusions.txt``. An entry names a file and either a
function, which leaves out every line from its header to its
``endfunction``, or the text of one line, which must occur exactly once in
the file (spaces are not compared). No entry holds a line number, so an
entry stays on its code when lines are added or removed above it. Every
entry carries its reason. ``make coverage`` fails when an entry names a
missing file, a function that the file does not hold exactly once or a
text that it does not hold exactly once, and when an entry matches no line
that Verilator counted.

An exclusion is accepted only for code that no test can reach by
construction, such as code that runs only at elaboration, and never to
raise a figure.

The file holds 14 entries, all constant functions: the check matrices of
the two SECDED encoders, the syndrome tables of the two decoders and the
macro choice of the two RAM wrappers. Each is called only to set a
``localparam``, so it runs at elaboration. Verilator still counts its
lines, and no simulation can hit them.

Coverage results
----------------

The figures below come from ``make coverage`` in a run of the full test
command on a clean clone of the design as released, with ``JOBS`` left at
the eight cores of the machine. Every test passed in all three runs but
``system/tb_system_regs``, which failed on ``PERIOD`` in that release, and
whose Verilator run therefore wrote no coverage data. The figures cover
every Verilator run of ``make test`` of that release but that one. The
fourteen exclusions of ``dv/coverage_exclusions.txt``, each with its
reason, cover functions that run at elaboration only.

The line and branch coverage is listed below per unit, as measured by
``make coverage``.

===========  =====================  =====================
Unit         Lines                  Branches
===========  =====================  =====================
``asrc``     98.7 % (1362 of 1380)  98.1 % (1628 of 1660)
``axi``      100.0 % (33 of 33)     100.0 % (42 of 42)
``common``   100.0 % (133 of 133)   100.0 % (144 of 144)
``core``     99.7 % (728 of 730)    99.5 % (851 of 855)
``ctrl``     100.0 % (253 of 253)   100.0 % (301 of 301)
``div``      100.0 % (114 of 114)   100.0 % (154 of 154)
``dma``      99.1 % (699 of 705)    99.0 % (862 of 871)
``dmem``     100.0 % (332 of 332)   99.3 % (409 of 412)
``exec``     100.0 % (436 of 436)   100.0 % (521 of 521)
``fetch``    100.0 % (466 of 466)   99.7 % (618 of 620)
``include``  100.0 % (20 of 20)     100.0 % (24 of 24)
``l2``       98.1 % (778 of 793)    97.6 % (955 of 978)
``tdm``      99.1 % (433 of 437)    98.5 % (536 of 544)
all          99.2 % (5787 of 5832)  98.9 % (7045 of 7126)
===========  =====================  =====================

The plan holds 167 cover points, and ``make coverage`` found every one hit
by at least one test. The tests that hit each point are listed in the
tables of section `Cover points`_, where a list marked (B) came from an
earlier partial run of the points added last, and each of those points was
hit again in the run above.

Time of the checks
------------------

CI runs ``make lint elab test coverage formal mutants`` and aims at half
an hour on a clean clone. Every target that runs work in parallel takes
its number of jobs from ``JOBS``, which is the number of cores of the
machine unless it is set. The work is cut in CPU time as well as spread over the cores, so that
the command also suits a machine of two cores:

* Every testbench is built once in Verilator, with coverage, and that
  model serves every test of the testbench, the top-level programs of
  ``tb_top`` included. ``make coverage`` then merges the counts that
  ``make test`` left and builds nothing.
* Tests that would build the same design share one testbench and its
  build, and each stays a test of its own, with its own runs in both
  simulators, its log, its verdict and its coverage data. The 19 system
  tests are scopes of ``tb_system``, which runs the one named by
  ``+test=`` (for example ``+test=tb_system_hang``) and fails on any other
  name. The four tests ``tb_system_bclk_1`` to ``tb_system_bclk_4`` run
  the one scope ``tb_system_bclk``, each at the seed in its name. The body
  of a test that is not chosen never starts, and its monitors are gated
  off. The converter tests that differ only in their script run on the
  build of ``tb_asrc``, each with its own script. The
  ``BENCHES`` words of the ``tests.mk`` files map a test to the testbench
  that it runs on, and ``make sim``, ``make sim4``, the runner and
  ``make coverage`` follow them.
* Verilator copies a task into each place that calls it. ``tb_lsu`` runs
  its cycle task in one process for every caller, because the copies took
  its build to over ten minutes. The system environment drives every APB
  access from one process for the same reason, because each of some 6,000
  copies of the access added delayed assignments that every clock edge
  tested, which made the shared model four times slower than a model of
  one test. A caller waits for any change of the count of finished
  accesses and then compares it with its own ticket, because a wait on its
  ticket alone would give each copy a trigger that every evaluation tests.
* ``tb_top`` and ``tdm/tb_tdm_port`` also drive their register accesses
  from one process. A caller still waits itself for the clock edge that
  ends its access (in ``tb_tdm_port`` for every edge of it), so it resumes
  in the same order among the other processes as before. Every ``tb_top``
  program and the TDM test gave the same log as before, apart from source
  line numbers, in both simulators, from reset and from a random start,
  and hit the same cover points in Verilator. ``tb_top`` makes each
  injection from one call per process and keeps its Hsiao check functions
  out of line (``no_inline_task``), because their unrolled loops had put
  some 3,800 copies of the column function into one process. With coverage
  and two compile jobs, on a machine of eight cores shared with other
  work, the ``tb_top`` build took 123 s and 111 s against 272 s and 292 s
  before, and the ``tb_tdm_port`` build 38 s against 44 s.
* Slow code, which holds the coverage table and runs once, is compiled
  without optimization, and the evaluation code at ``-O1``.
* ``make test`` runs the self-tests, the builds and the runs in one pool
  of ``JOBS`` cores. A Verilator build compiles with two jobs and takes two
  cores of the pool, and every other task takes one, so the pool never
  runs more compilers and simulators than there are cores. A Verilator run
  waits for the build of its testbench, and a four-state run waits for
  nothing. Of the tasks that can start, the one at the head of the longest
  chain of expected time starts first, where a build is followed by the
  longest Verilator run of its testbench. The long builds and runs
  therefore overlap the many short ones instead of ending the command.
* The expected time of a build or a run is the time that it took in the
  last ``make test`` in the same build folder, kept in ``times.txt``
  there. A task without one takes its time from ``dv/test_times.txt``, by
  its name or else by the longest pattern that matches it, so a new
  testbench is placed by its unit. The order changes only the time of the
  command, never which tests run.
* ``make formal`` runs ``JOBS`` / 2 proofs at a time (one on a machine of
  two cores), each with two of its tasks at a time. The proofs have
  wall-clock time limits, which crowding must not use up.
* ``make mutants`` runs each fault in the four-state simulator, which
  compiles in seconds, with the first error ending the run. A fault that
  it does not kill is decided by its proof, or by its waiver, or else is
  built and run in Verilator. Each test named in the table first runs on
  an unmutated copy and must pass. A fault counts as killed only when its
  test fails, by a check, an assertion or the cycle watchdog of the
  testbench, and never by a build error or a time-out.
* ``tb_system_cut`` waits for three stored frames after each port reset
  instead of ten (section `Endpoint closing, late flips and aimed
  resets`_).
* ``tb_system_hang`` waits for two checked TX frames before each trial
  after the first instead of six, because every trial ends on six checked
  TX frames. It makes the same 36 trials with the same checks.

The runner prints the time of every build and run and of the whole
command.

A run of ``.ci/run`` on a clean clone of the release, on a machine of
eight cores with little else running and ``JOBS`` left at eight, is
listed below. ``dv/test_times.txt`` held the times of an earlier run, so
the runner started the longest chains first. Each part is the wall-clock
time of its make target, read from the times that the runner and the
proof tool print and from the start and end of the command.

===============================  ==========
Part                             Time
===============================  ==========
Installs, ``make lint elab``     1.0 min
``make test``                    17.9 min
``make coverage``                0.1 min
``make formal``                  1.5 min
``make mutants``                 3.2 min
Whole command                    23.6 min
===============================  ==========

The 456 runs of ``make test`` all passed, with ``dv/known_failures.txt``
empty. In the second run of the previous release the 315 tasks of
``make test`` took 1,770 s of builds,
each counted on two cores, and 4,402 s of runs. The largest tasks were the
Verilator runs of ``asrc/tb_asrc_form`` (332 s in the first run),
``asrc/tb_asrc_switch``, ``asrc/tb_asrc_rules`` and
``system/tb_system_hang`` (227 to 236 s each), the build of
``system/tb_system`` (206 s) and the run of ``asrc_top/tb_asrc_top``
(198 s). The command therefore meets the half hour on eight cores. On a
machine of two cores the same work, about 7,900 core-seconds in
``make test`` alone, would take more than an hour, which was not
measured. An earlier run on a clean
clone, on a machine shared with a layout run and before the ``tb_top``
build was shortened, took 56.3 minutes in ``make test`` alone.

The last run of ``make mutants`` on the whole table is given in section
`One-line fault table`_.

One-line fault table
====================

The table ``dv/mutants/mutants.tsv`` holds the one-line faults that
``scripts/mutants.py`` drew with ``shuf``, half of them in control logic,
each with the line's old text, its new text and the test that runs it. A
row leaves the table only when it does not build or its line is gone, and
later draws only add rows. The runner applies each row to a copy, on the
line that the table names, or else on the nearest line with the same text.
Each fault ends with one of the verdicts below, and ``make mutants`` fails
on any other, on a test that fails on its unmutated copy, and on more
than two waived rows.

==============  ==============================================================
Verdict         Meaning
==============  ==============================================================
killed          its test fails in the four-state simulator, or in Verilator
                with a failed check in the run log
proved          it survives its test and the proof ``dv/mutants/m<id>.sby``
                shows it equivalent
waived          it survives its test and the table gives a written reason
known           it survives and is listed in ``dv/mutants/known_survivors.txt``
==============  ==============================================================

A Verilator run that ends without a failed check in its log, for example
because its stimulus was not written, counts as not run, never as killed.
An earlier runner counted any failed Verilator run as a kill, and one run
of this release reported every converter fault killed in Verilator while
the converter's stimulus script could not import SciPy. No earlier record
of the table was taken from such a run, because the test command installs
SciPy before it starts.

Rows that came back or changed
------------------------------

Rows that left the table, moved to another statement or changed their
text since they were drawn are listed below. The others are applied today
to the statement that they were drawn on, at a line number that follows
it through the splits of the issue logic, the L2 and the converter lane.

=====  =====================================================================
Row    History
=====  =====================================================================
m11    Drawn on the reset of ``flush_reg`` in ``rdn_tdm_core`` and later
       changed with that line, to the runner's own operator on
       ``flush_reg || serial_reset_seen``. That text is gone, because
       ``rst_n`` now sets the flag, so the row left the table as line gone,
       together with its proof files.
m15    Drawn on the reset of ``loop_small_reg`` in the fetch aligner, from a
       file that was not yet committed (its commit 30 minutes later holds the
       text one line earlier). It was a known survivor when the aligner was
       changed, left the table as line gone, and m31 was drawn in its place.
       It is back on the same reset (``rdn_fetch_align.v``, line 370) and is
       killed by ``fetch/tb_fetch``, whose check of a loop's back edge fails
       because no small loop body is pinned.
m21    Drawn on the interrupt of the AXI error branch of ``rdn_dma``. When
       the file moved by 45 lines, the runner took the nearest line with
       the same text, the interrupt of the data error branch, and a later
       commit wrote that line into the table. It is back on the line that
       was drawn and is killed by ``dma/tb_dma``.
m30    The fault stays the same comparison, but its old and new text took
       in ``rst_n`` when the line was changed to drop the trace write of a
       soft reset cycle.
m34    Drawn on the reset of the converter processor's emission start
       register, a known survivor. The register left the design when the
       processor was split, the row left the table, and m38 was drawn in
       its place. It is back with the same fault on the reset of
       ``job_last_emit`` in ``rdn_asrc_seq``, the register that now carries
       a channel's last emission to the lane, and is proved equivalent.
m36    From the merge of the converter model until the merge of the
       converter's seven-bit storage code, the runner applied the row to
       the same text in the clearing branch instead of the reset. Today the
       line is the reset, as drawn.
m38    Its test changed from ``asrc/tb_asrc``, which enables no rate
       generator, to ``asrc/tb_asrc_gen``, which was written to catch it.
m35,   Their line numbers were brought to where the lines now are in the
m37,   converter lane, which the runner had already found as the nearest
m46    line with the same text.
=====  =====================================================================

m7 and m28 were also drawn from an uncommitted L2 file, one line below the
text in the commit of the draw, and each text occurs once in its file
today. m14 and m47 were waived on a written reason before their
proofs, and m20's reason named a proof run outside the repository before
``m20.sby`` was added, so no row is waived today.

Results
-------

The table holds 45 rows. A row with a proof file is proved when its test
does not kill it, and every other row must be killed, because no row has a
waiver that counts and ``dv/mutants/known_survivors.txt`` lists none. The
verdicts that the table asks for are listed below. ``make mutants`` gives
the verdict of every row and prints these counts.

=========  ====  =============================================================
Verdict    Rows  Faults
=========  ====  =============================================================
killed     37    every row not named below
proved     8     m14, m20, m34, m35, m36, m37, m46, m47
waived     0
known      0
=========  ====  =============================================================

The last run of ``make mutants`` on the whole table was made on the design
as released, in the run of ``.ci/run`` of section `Time of the checks`_.
It passed all 45 rows in 3.2 minutes, with every row as listed above, and
every test named in the table passed on its unmutated copy.

The proofs of m14, m34, m46 and m47 are described in the Redondo-DSP
Formal Proofs, section Faults proved equivalent. m20 is proved by PDR on a
miter of the control block, and m35 and m37 by the equivalence passes of
the proof tool on wrapped lanes, each as the head of its proof file says.

Error injection
===============

Injection
---------

The testbench flips stored bits in the simulation models of the protected
arrays, through the ``flip_bit`` task of the RAM wrappers. The design has no
port, switch or mode for it.
Every hierarchical path is kept in ``dv/top/tb_inject_paths.svh`` and the
injection code in ``dv/top/tb_inject.svh``. Before a flip the testbench
finds the entry that holds the target and checks it against the ISS (valid
bit, stored tag and its check bits, stored data), so a moved path or a
changed layout fails the run instead of damaging the wrong entry.

The arrays and the errors injected into them are listed below. Syndromes
are computed from the (72,64) Hsiao code table (Common Cells, section
SECDED code).

================  ===================  ====================  =======================  ==========================================
Array             Entry                Single                Double                   Expected outcome
================  ===================  ====================  =======================  ==========================================
L1 data, check    256-bit packet and   one bit of a          one bit in each of two   correctable ``L1I_DATA`` event, one
bits              56 check bits, per   syllable, in data     syllables, or two bits   syndrome bit per damaged syllable, packet
                  way                  or check bits         of one syllable          address; line repaired from L2
L1 tags           19-bit tag and 8     one bit               two bits                 single: correctable ``L1I_TAG``, line
                  check bits, 27 bits                                                 address; double: uncorrectable, set
                  of the 54-bit word                                                  index in bits 12:6, line fetched again
                  of the set
L2 data           72-bit word of one   one bit               two bits of one word     single: correctable ``L2_DATA``; double:
                  of eight banks                                                      uncorrectable ``L2_DATA`` and the
                                                                                      instruction machine check (cause 4) at
                                                                                      the first bundle that uses the line
L2 tags           25-bit entry per     one bit               two bits                 correctable or uncorrectable ``L2_TAG`` at
                  way                                                                 the address of the request that read the
                                                                                      set, line fetched again after a double
L2 line state     23-bit word per set  one bit               two bits                 as the L2 tags, and after a double also
                  (valid, refetch,                                                    an uncorrectable ``LOCK`` event (syndrome
                  lock, pin, check)                                                   0x01) at the same address
DMEM              72-bit word, every   one bit               two bits                 single: correctable ``DMEM_LOAD``,
                  bank                                                                corrected data; double: uncorrectable
                                                                                      ``DMEM_LOAD`` and the data machine check
                                                                                      (cause 7) at the load or partial store
================  ===================  ====================  =======================  ==========================================

The seven check bits of an L1 syllable serve for detection only
(Redondo-DSP Interface Specification, section Error window), so every L1
double is repaired from L2 and logged as correctable. The testbench checks
before each L1 injection that the stored check bits of every syllable of
the packet are those of the code, so a change of the layout fails the
injection.

Marks
-----

A program asks for an injection with a mark: one bundle that stores a kind
word and a target address to the mailbox words at ``0x3FF80`` and
``0x3FF84``. The kind word holds ``0xA5`` in bits 31:24, the pass number in
23:16, an option in 15:8 and the kind in 7:0. The testbench sees the mark
in the commit record and injects at the next falling clock edge. The kinds
are listed below.

====  ====================  ====================================================
Kind  Name                  Injection
====  ====================  ====================================================
0     random                chosen by the testbench (section `Random programs`_)
1     ``INJ_L1_DATA``       one data bit of a random syllable of the packet
2     ``INJ_L1_PARITY``     one check bit of a random syllable
3     ``INJ_L1_DOUBLE``     two syllables, one flip each in data or check bits
4, 5  ``INJ_L1_TAG(2)``     one or two bits of the line's L1 tag entry
6, 7  ``INJ_L2_DATA(2)``    one or two bits of one word of the line's L2 copy
8, 9  ``INJ_L2_TAG(2)``     one or two bits of the line's L2 tag entry
10    ``INJ_DMEM``          one bit of the DMEM word
11    ``INJ_DMEM2``         two bits of the DMEM word
12    ``INJ_LOCKED_PAIR``   check bit in the L1 packet and two bits of the
                            L2 copy of its line
13    ``INJ_LOCK_CHECK``    no injection; the line of the last pair must be
                            valid and locked in the L1 way it was locked in
14    ``INJ_L1_SYLLABLE2``  two bits of one syllable, two data bits or a data
                            bit and a check bit
15,   ``INJ_L2_STATE(2)``   one or two bits of the line state word of the
16                          line's L2 set
====  ====================  ====================================================

Option 2 of ``INJ_L2_DATA2`` marks a line that only a flushed fetch will
read. The testbench then tells the ISS of no machine check, expects the
uncorrectable ``L2_DATA`` event, and requires system memory to be read
again for the line before the end of the run.

The directed programs ``inject_dmem``, ``inject_lock``,
``inject_l1_syllable``, ``inject_tags``, ``inject_straddle`` and
``inject_wrong_path`` name the kind and the target, and call
``inject_settle`` after each access, which waits until the testbench has
cleared every log, so that each log holds one event. ``inject_tags`` waits
in a counted branch loop between the mark and the access. The loop's exit
is mispredicted, so fetch reaches the access only after the mark has
committed and the error is in place.

Random programs
---------------

``dv/asm/rdn_injprog.py`` writes ``inj_<seed>`` from a seed. The program
calls eight straight-line functions of random ALU, MAC, load and partial
store bundles in a fixed order, for ``INJECT_PASSES`` passes (30). Four
functions stay in L1. The other four share their L1 sets, so the two called
next are never in L1 and fetch their lines from L2. Each function loads six
DMEM words of its own and writes two more in part, and the 64 words cover
every bank. A table in the code image lists the targets (L1 packets, L2
lines, load words, store words) with the function that reads each one.

A random mark is placed before every call. When no injection is
outstanding and the pass is not one of the last two, the testbench
injects at 60 % of the marks (``+inject_percent``). It chooses one of the
kinds 1 to 11 and 14 to 16 and a target with a generator of its own, seeded
from ``+seed`` and the program seed, so both simulators make the same
choices. Kind 14 is drawn with the weight of one kind among twelve, and its
expected outcome is that of every L1 double: one correctable ``L1I_DATA``
event with the one syndrome bit of the syllable, a repair from L2 and no
machine check. Half of the draws of kinds 8 and 9 become kinds 15 and 16,
which damage the line state word of the same set instead of its tag.
``make campaign`` lists the random injections of each kind and fails when a
kind of the draw was never drawn.
The targets of the next function and of the one after it are left out,
because fetch and the load pipe may already be reading them, and an L2
target must not be held in L1. An injection is outstanding until its
events are checked and the machine check it causes has been taken.

Random cycles
-------------

With ``+random_cycles`` (the ``injc_<seed>`` programs) the testbench also
injects between marks. Marks then inject at 25 % (``+inject_percent``). A
random mark names the function called next, and until the next mark that
function runs. A target of the running function or of the two after it
may be read at any moment and is left out, and every other target is read
only after later marks, so the outcome is the same as at a mark whatever
the cycle.

After a random wait of 20 to 220 cycles the testbench draws one of the
triggers below and injects at the next cycle in which it is seen. A
trigger not seen within 4,000 cycles is counted as skipped. The triggers
are seen at the ports, in the commit trace or on the fault pins, never
inside the design.

=========  ==============================================  =================================
Trigger    Seen as                                         Injection
=========  ==============================================  =================================
time       the cycle drawn, with no injection outstanding  kind 1 to 11 or 14
fill       an AXI read burst accepted and its last beat    kind 1 to 11 or 14
           not yet taken
repair     ``fault_correctable`` rising after an L1        an L1 parity error first; then,
           parity injection, while the repair is in        1 to 3 cycles after the pin
           flight                                          rises, one of kinds 4 to 11
drain      a store committed in the previous cycle, so     kind 10 or 11, in the store's
           the store buffer is writing it                  bank where a target allows
DMA        an AXI write burst of the copy channel open     kind 1 to 11 or 14
scrubber   the scrubber walk running                       one or two bits of a word 2 to 5
                                                           words ahead of ``SCRUB_POS``
=========  ==============================================  =================================

The fill, repair, drain, DMA and scrubber triggers may fire while one
injection is outstanding. The second error then goes to a source with no
awaited event, so each log holds one event, and a double-bit L2 tag error
and an L1 error are never outstanding together, because the tag error
invalidates every unlocked L1 line once it is read.

To give the DMA and scrubber triggers work, the testbench starts two
background jobs over APB before RUN. Copy channel 4 moves 1 KiB from DMEM
``0x38000`` to system memory in jobs of 16 words, and is armed again once
its ring of two descriptors is done, because a copy channel without an
owned descriptor does not poll its ring. The scrubber walks from DMEM
``0x30000`` with ``SCRUB_INTERVAL`` 200, so during a run it stays in an
area that no program uses. A word injected ahead of the walk must be
logged on ``DMEM_SCRUB`` with its syndrome and address, correctable for one
bit and uncorrectable for two. The end of the run waits up to 16 walk
intervals for it.

Reference model
---------------

The testbench tells the ISS what was injected and never what the design
reported. The cause, EPC, BADADDR and the faulting bundle then come from
the ISS alone, as listed below.

=========================  ===================================================
Told to the ISS            Effect in the ISS
=========================  ===================================================
L2 double-bit error        the first bundle whose syllables touch the line
                           raises cause 4 with BADADDR = PC, once; with an L1
                           parity error in front of it, the damaged packet
                           instead of the line
DMEM double-bit error      a load of the word, or a store narrower than 64
                           bits, raises cause 7 with BADADDR = EA until a
                           64-bit store rewrites the word
``+axi_error``             the next n bundles that touch the line raise
                           cause 3 with BADADDR = PC, where n is the count
                           less the answers that ``+axi_error_prefetched``
                           gives to a prefetch
L2 double-bit error for a  nothing: no bundle of a flushed path commits
flushed fetch (option 2)
L2 double-bit error of a   nothing at first; when the design takes cause 4 at
random injection           a bundle whose syllables touch the line, the ISS
                           is made to take it there too, once
=========================  ===================================================

The handler of the injection programs (``rdn_inject_handler.inc``) reads
CAUSE, EPC and BADADDR into r20 to r22, where lockstep compares them. After
cause 3 or 4 it returns to the faulting bundle, which fetches the line
again. After cause 7 it first writes zero to the whole word with a 64-bit
store.

Checks
------

The checks of an injection run are listed below. A run fails on the first
one that is not met.

* Every committed bundle equals the ISS record, machine checks included.
* Every injection gives its expected events. The testbench reads the log of
  the source over APB every 8 cycles, compares the syndrome, the address
  and the class, requires the ``FAULT`` bit and the matching fault output
  to be set, and then clears the log and the bit. An ``L2_TAG`` event
  carries the address of whichever request read the set, so its whole
  address must be the target line or another line address in its set that
  a request can name: a line of the code image or the line after one (a
  prefetch). Every program keeps its code below 32 KiB, so in practice the
  target line is the only one. An event not seen within 40,000 cycles
  (``+event_limit``), or by the end of the run, fails it.
* Each ``L2_BUS`` event stands for one SLVERR answer that reached L1, so no
  second report of it is accepted.
* An optional event (a hidden DMEM error, an SLVERR answer that a prefetch
  or a flushed fetch may take) is checked for its syndrome, address and
  class only. The fault bits are cleared once no required event is
  awaited, so an optional event may find them cleared.
* A line that lost its L2 way to a double-bit error (in its data, its tag
  entry or the line state word of its set) has been read again from system
  memory by the end of the run, and a line named by ``+line_reads`` has
  been read at least ``+line_reads_min`` times. Every SLVERR answer asked
  for has been given.
* Every poisoned code range and DMEM word told to the ISS has been used by
  the end of the run, and every machine check it expects has been taken.
* At the end the error window holds no other event, except a second report
  of an error already checked at the same address.
* A program that places marks and receives no injection fails.

Campaign
--------

``make campaign`` runs the directed programs ``inject_dmem``,
``inject_lock``, ``inject_l1_syllable``, ``inject_tags``,
``inject_straddle``, ``inject_wrong_path``, ``fetch_error`` and
``prefetch_error``, then ``inj_1`` to ``inj_40`` (``CAMPAIGN_SEEDS``) and
``injc_1`` to ``injc_40`` (``CAMPAIGN_CYCLE_SEEDS``), in Verilator and in
the four-state simulator. It writes the sums of the runs to
``campaign/summary.txt`` in the build folder. The campaign fails when a run
fails or has no summary line, when a kind of the random draw is never
drawn, when an array and class of the table below is never injected in one
of the simulators (the scrubber rows only with cycle seeds), and when the
recovered count of a row is less than its injected count. ``make test``
runs the directed programs, ``inj_1``, ``inj_2`` and ``injc_1`` in all
three ways. The four-state simulator compiles the testbench for every run.

The counts below come from ``make campaign JOBS=3`` on the design as
released, with the L1 tags and the L2 line state in RAM, at commit
``ba8f675``, whose RTL is that of the release. Every one of the 176 runs
passed, 88 in each simulator, in 999 s of wall time on the eight-core
machine shared with other work. A run of the same RTL before
``inject_l1_syllable`` and ``inject_tags`` joined the list, and before the
refetch check of the lost L2 ways, also passed all of its 172 runs.

The two simulators draw the AXI model's latencies differently, so the runs
differ in timing and the random choices that follow, and the counts are
given for each. An injection counts as recovered when its events were
checked, any machine check it caused was taken at a bundle that the ISS
accepted, the handler returned and the run passed. The locked pairs count
once under L1 parity and once under L2 data, and one DMEM double is the
error hidden by a 64-bit store, which takes no machine check.

==========  ======  ===================  =================  =============================
Array       Class   Injected and         Injected and       Machine checks
                    recovered in         recovered in
                    Verilator            four-state
==========  ======  ===================  =================  =============================
L1 data     single  246                  237                none expected
L1 data     double  441                  434                none expected
L1 check    single  299                  297                none expected
bits
L1 tags     single  235                  236                none expected
L1 tags     double  201                  198                none expected
L2 data     single  223                  228                none expected
L2 data     double  232                  232                cause 4 at a bundle touching
                                                            the line, see below
L2 data,    double  1                    1                  none, line read again
flushed
fetch
L2 tags     single  119                  109                none expected
L2 tags     double  118                  110                none, line read again
L2 line     single  120                  118                none expected
state
L2 line     double  115                  106                none, line read again
state
DMEM        single  288                  288                none expected
DMEM        double  293                  293                cause 7 at the bundle the ISS
                                                            gave, except the hidden one
DMEM,       single  37                   44                 none expected
scrubber
DMEM,       double  34                   31                 none expected
scrubber
AXI read    SLVERR  2                    3                  cause 3 at the bundle the ISS
                                                            gave
==========  ======  ===================  =================  =============================

Every injection was recovered, in both simulators: 3,004 in Verilator and
2,965 in the four-state simulator. The random draws gave kind 15 119 and
117 times and kind 16 114 and 105 times (Verilator, four-state), and
``inject_tags`` gave one of each of kinds 4, 5, 8, 9, 15 and 16. The L1
data doubles hold both kinds of two-flip injection, one flip in each of two
syllables of a packet (drawn 207 and 197 times at random) and two flips in
one syllable (233 and 236). Of the double-bit L2 data errors of the random
programs, 230 (Verilator) and 229 (four-state) took their machine check,
and one in the four-state simulator was read first by a fetch on a flushed
path and took none, its line read again. The SLVERR rows count the bus
errors that reached bundles. Every ``L2_TAG`` event, of the tags and of the
line state, named its target line exactly.

The injections at random cycles, by trigger, are listed below. The repair
row counts both the L1 parity error and the second error.

========  =========  ==========  ==========  ===========
Trigger   Injected,  Skipped,    Injected,   Skipped,
          Verilator  Verilator   four-state  four-state
========  =========  ==========  ==========  ===========
time      83         3           88          4
fill      53         26          46          19
repair    140        37          129         34
drain     83         8           87          9
DMA       67         17          69          18
scrubber  71         18          75          20
========  =========  ==========  ==========  ===========

The DMEM injections fell on banks 0 to 7 as 104, 71, 67, 64, 62, 72, 69 and
72 in Verilator and 97, 66, 74, 70, 64, 64, 69 and 77 in the four-state
simulator. No run found a fault in the design.

The check that a line which lost its L2 way is read again was tried on a
copy of the design in which a double-bit line state error leaves the
decoded word in place instead of clearing the set. ``inject_tags`` in the
four-state simulator (``make sim-top CASE=inject_tags TOP_SIM=sim4``)
passed on that copy without the check and fails with it, because the
target line is never read again from system memory.

Before the fetch and L2 changes above, further Verilator runs were made
with ``make sim-top CASE=inj_<seed> SEED=<seed>`` and the plusargs named
below, and all passed: seeds 41 to
140 as in the campaign (3,471 injections), seeds 1 to 60 with AXI ready
25 %, data valid 35 % and latency up to 120 cycles (2,086), seeds 1 to 60
from a random start with ``RANDINIT=1`` (2,085), and seeds 1 to 60 with
``+inject_percent=100`` (2,284).

Limits
------

* Random cycles are chosen only among targets that the running function
  and the two after it do not read, so no injection lands on an entry
  that the pipeline is reading in that cycle. The entry being filled,
  repaired, drained, moved by the DMA or read by the scrubber is not
  injected, except the scrubber's word, which is injected ahead of the
  walk.
* A double-bit error is injected only where the program reads it, apart
  from the hidden case below. A line dropped from L2 before it is fetched
  gives no event and is not injected.
* An error hidden by an older full store to the same word is injected with
  option 1 of ``INJ_DMEM2``, which makes its event optional, because
  whether the hidden word is read is not specified. The run then checks
  only that no machine check is taken.
* The L1 valid, lock and LRU flops and the L2 replacement flops carry no
  protection and are not injected.
* Line state errors are injected in ``tb_top`` only into sets whose target
  line is out of L1 and unlocked, and are found by a fetch. A line state
  error found by the invalidate walk, one in a set that holds a lock or pin
  (a real lock loss) and one in a set with a fill outstanding are not
  injected there. Phase 18 of ``tb_l2`` injects the first two and not the
  third.
* The bus-error programs run with next-line prefetch on. In
  ``fetch_error`` and ``prefetch_error`` the first read of the failing line
  is its prefetch, because the prefetch is armed by the demand miss of the
  line before it and L1 has one request outstanding, so that answer must
  not be logged. ``prefetch_error`` lets a flushed fetch of the line join
  the prefetch or not, as timing gives, and checks only the outcome that
  the specification gives to both. In ``inject_straddle`` the line before
  is an L2 hit, and the prefetch and demands on the path flushed by the
  loop set-up may take any of the answers before the loop end bundle asks
  for the line. In the four-state simulator the bundle took the second
  answer, in Verilator neither. The ports do not tell these reads apart,
  so that program accepts one bus error or none at the bundle and makes
  every ``L2_BUS`` event optional, and a logged prefetch answer would pass
  there.
* In the random programs a double-bit L2 error may meet no machine check.
  Fetch runs up to eight packets ahead of the mark, so a line can be read
  just before the flip, and a fetch on a flushed path (a return predicted
  to an old call site) can read the poisoned line first, which logs the
  error and refetches the line without a machine check. The machine check
  is therefore accepted at any bundle that touches the line, or not at
  all when the line has been read again from system memory. The directed
  programs ``inject_lock``, ``inject_straddle`` and ``inject_wrong_path``
  fix each outcome. ``inj_11`` found this after the change that drops a
  flushed poisoned fill.
* ``inject_wrong_path`` needs the branch to be predicted not taken and
  fetch to reach the next line within the divide's 20 cycles. Were it not
  so, the poisoned line would be read by the later call and the model
  would see an unexpected machine check, which fails the run.
* The testbench finds entries through the L1 valid and lock flops by name,
  besides the RAM models. A change of their names or hierarchy needs the
  paths file updated.

Open items
==========

Every program passes in Verilator, in the four-state simulator and from a
random start in both. ``timing`` first found a mispredicted branch and the
LOOP set-up each costing 4 cycles where the instruction set gave 5; the
instruction set now gives the 4 cycles the pipeline delivers. ``mmio_mfsr``
and ``rand_ext_204`` first found that a register-space load and an MFSR in
one bundle both wrote the MFSR value, and pass since the core was changed.
``loops`` first found a taken branch to LS0 in the last bundle of a loop
body decrementing LC0; it passes since the core was changed.

The items below are not yet covered.

* Injection in ``tb_top`` covers the instruction and data side, and DMEM
  words met by the scrubber in the ``injc`` programs. The TDM FIFOs, the
  DMA frame buffers and DMEM errors met by the DMA are injected in the
  system tests below, not in ``tb_top``, where the copy channel only adds
  traffic.
* In ``tb_top`` the codec models run only when ``+codecs`` is given and
  nothing sets their FSYNC and BCLK fault flags. FSYNC and BCLK faults with
  audio flowing are covered by the system tests below.
* The converter is verified in its own testbenches (section
  `Sample-rate converter`_) and end to end by the converter test of section
  `End-to-end converter test`_, not by a program in ``tb_top``.
* In ``tb_top`` ``mclk_rst_n`` is driven alone while the core runs, but
  with no audio traffic. The system tests below apply it with audio
  flowing, and restart the core with one write in the first cycle after
  the core soft reset ends. The first APB access after ``rst_n`` is made in
  its first cycle.
* Random programs do not yet generate MTSR to loop registers, register-space
  writes or interrupts; those are covered by the directed programs only.
* The interrupt program clears IRQ_PENDING by writing ones, as the control
  registers define; its write of zero to a doorbell has no effect.

Assembler
=========

Source
------

A line holds one bundle, a directive or a label. The syllables of a bundle
are separated by ``||``, and the assembler sets the stop bit on the last
one. Comments start with ``//`` or ``#``. Labels end with a colon and may
share a line with a bundle. Names are not case-sensitive. Numbers are
decimal or ``0x`` hexadecimal, and operands may be expressions with
``+ - * / % << >> & | ^ ~``, symbols, ``hi16()`` and ``lo16()``. The
assembler refuses a bundle with more syllables of a class than there are
slots, unless it holds a ``.syl``.

The directives are listed below.

=====================  =====================================================
Directive              Effect
=====================  =====================================================
``.org <addr>``        sets the location counter of the current section
``.align <n>``         aligns it to n bytes (a power of two, at least 4),
                       filling code with NOP bundles and data with zeros
``.word <v>, ...``     emits raw 32-bit words, stop bits untouched
``.space <n>``         emits n bytes of zero words
``.syl <v>``           one raw syllable inside a bundle; the stop bit is
                       set by position
``.equ <name>, <v>``   defines a symbol
``.text``,             ``.data``     select the code image or the DMEM image
``.include "<file>"``  inserts a file, searched beside the source and in
                       ``-I`` folders
``li rd, <v>``         two bundles: LUI then ORI
=====================  =====================================================

Operands
--------

Registers are ``r0``-``r31``, ``a0``-``a7``, ``p0``-``p7``, ``m0``-``m7``,
``b0``-``b7`` and ``l0``-``l7``. System registers are named as in the
instruction set (``status``, ``epc``, ``lc0``) or numbered (``sr15``). The
address forms are listed below.

=======================  ===================  ============================
Form                     Mode                 Example
=======================  ===================  ============================
``[pN]``, ``[pN+off]``   offset               ``ldw r1, [p2-8]``
``[pN] += off``          post-increment       ``std r4, [p1] += 8``
``[pN] circ``            circular             ``ldh r3, [p0] circ``
``[pN] brev``            bit-reversed         ``stw r5, [p6] brev``
=======================  ===================  ============================

Mnemonics
---------

Mnemonics follow the instruction set, with the forms below where the
instruction set gives none.

==================================  =============================================
Syntax                              Instruction
==================================  =============================================
``add rd, ra, rb``                  ALU register forms; ``abs``, ``negs`` and
                                    ``cls`` take ``rd, ra``
``addi rd, ra, imm``                ADDI, ANDI, ORI, XORI, SLTI, SLTIU
``lui rd, imm``                     LUI
``slli``/``srli``/``srai``/         SHIFTI with the SLL, SRL, SRA and SLLS
``sllsi rd, ra, sh``                functions
``mul rd, ra, rb``                  MUL, MULH, MULHU, MULQ
``mac.<flags> aN, ra, rb``          MAC; flags ``sub``, ``frac``, ``set``,
                                    ``dual``, ``sat``, ``uns`` in any order
``aclr aN``                         ACLR
``asetlo aN, ra``                   ASETLO; ``asethi`` and ``asetg`` likewise
``amovlo rd, aN``                   AMOVLO; ``amovhi`` and ``amovg`` likewise
``aext.<rnd>.<sat> rd, aN, sh``     AEXT
``ldb``/``ldbu``/``ldh``/``ldhu``/  loads, ``rd, <address>``
``ldw``/``ldd``
``stb``/``sth``/``stw``/``std``     stores, ``rs, <address>``
``movar xN, rs``                    MOVAR (x is p, m, b or l)
``movra rd, xN``                    MOVRA
``aaddi xN, imm``                   AADDI
``beq ra, rb, label``               also ``bne``, ``blt``, ``bge``, ``bltu``,
                                    ``bgeu``
``j label``                         J; ``call label`` for CALL
``jr ra``                           JR; ``callr ra`` for CALLR
``reti``                            RETI
``loop n, count, end``              LOOP; count is an immediate or a register
``nop``, ``wait``, ``barrier``      system instructions without operands, also
                                    ``ei`` and ``di``
``trap code``                       TRAP
``mfsr rd, sr``                     MFSR; ``mtsr sr, ra`` for MTSR
``div rd, ra, rb``                  also ``divu``, ``rem``, ``remu``;
                                    ``sqrt rd, ra``
==================================  =============================================

Output
------

The code image and the DMEM image are text files of 32-bit words in hex,
one per line, lowest address first. A line ``@<hex>`` sets the word address
(byte address divided by four) of the next word, as ``$readmemh`` reads it.
The listing gives the section, address, word and source line of each word.

End-to-end audio test
=====================

``dv/audio/tb_audio`` runs audio through the whole subsystem. The host boots
the core over APB, and the program ``audio_fir`` is fetched from system
memory through L2 and L1. A codec drives TDM port 0 as bit clock master,
the DMA writes its frames into a ping-pong ring in DMEM, a 64-tap FIR
filters every channel, and a second DMA channel sends the results out of
port 1 to a second codec. Every bundle the core commits is compared with
the ISS in lockstep, as in ``tb_top``, and every sample that reaches a port
is compared with the ISS memory.

Audio path
----------

The ports, codecs and DMA channels of the test are listed below. All ports
carry 16 slots of 32 bits at 48 kHz. The codec bit clock runs at
24.576 MHz with 500 ps of jitter on each half period and is asynchronous to
``clk`` and ``mclk``. The bit clock inputs of the master ports are held low.

====  =============================  ===================================  ==========
Port  Mode and format                Slot map                             Channel
====  =============================  ===================================  ==========
0     slave, FSYNC one bit early,    RX slot s to position 3s + 1 mod 16  0, RX
      one-bit pulse
1     master, FSYNC on bit 0         TX slot s from position s + 4 mod    1, TX
                                     16
2     master, FSYNC one slot wide,   TX slots 0 to 7 from positions 0 to  2, TX
      slots 8 to 15 disabled         7
====  =============================  ===================================  ==========

The source codec sends random 32-bit samples from a fixed seed and logs
every frame. The sink codecs take their format from the CFG value the
program writes, delimit frames by FSYNC and record each slot with a flag
for SDOUT driven on all of its bits.

The program configures the ports and channels through the register space.
The RX ring holds two descriptors of two frames and the TX ring four. Each
block of two frames is filtered for all 16 channels, with two outputs of a
channel per pass of the kernel. The kernel is a zero-overhead loop of four
bundles with two MAC syllables each, fed by 64-bit loads from a circular
history buffer and two coefficient tables. The program hands each result
buffer to channel 1 by setting OWN and returns the RX descriptor. Channel 1
is started by a write of ``CH_CTRL.ENABLE`` once four blocks are waiting,
because the DMA fills the four-frame TX FIFO of the port at once. The run
filters eight blocks.

Expected values
---------------

The ISS is the only reference for data. The testbench keeps its memory
equal to DMEM by copying into it every write accepted on the DMEM DMA port
(``u_dmem.dma_req_*``). The program never loads a word that the DMA may be
writing at that time. It learns of a filled RX buffer from the channel's
pending bit in IRQ_PENDING, which is replayed into the ISS like every
register-space read.

The checks are listed below.

=============================  ================================================
Check                          Rule
=============================  ================================================
lockstep                       every committed bundle equals the ISS record
descriptor hand-off            a committed store that sets OWN in word 1 of a
                               descriptor in a ring registered by ``CH_RING``
                               (up to 16 descriptors) fixes the expected frames
                               of a TX descriptor from the ISS memory at that
                               commit
write-back                     word 3 then word 1 with OWN clear, DONE set, no
                               DATA_ERR or AXI_ERR, SUBST zero on channels 0
                               and 1 and on the first descriptor of channel 2
RX frames                      at the write-back of an RX descriptor, each
                               frame in DMEM equals the next codec frame under
                               the port's slot map, with no frame missing
stream port                    after the first non-silent frame, every frame
                               on port 1 is the next expected frame, with all
                               enabled slots driven
ordering port                  every non-silent frame on port 2 is the next
                               expected frame; silent frames between them are
                               substitutions
disabled slots                 SDOUT is never driven in a disabled slot
fault outputs                  ``fault_uncorrectable`` stays low
=============================  ================================================

The testbench learns the ring address, kind and endpoint of each channel,
and the format, enables and maps of each port, from the program's register
writes, so a program writes ``CH_RING`` and ``CH_CTRL`` before its first
descriptor. After the program's end trap the testbench waits up to 120,000
cycles for the ports to play out every expected frame. It fails if any
check saw nothing.

Ordering case
-------------

Channel 2 runs the store-ordering case of the design review. Eight
descriptors of one 8-sample frame are prepared while every bundle also
carries loads, so the store buffer drains slowly. Each descriptor gets word
0, then its samples as 64-bit stores, then word 1 with OWN. Word 0 and word
1 share a 64-bit word, so a store buffer that merged word 1 into the older
entry would publish OWN ahead of the samples. The first descriptor is
handed over by a doorbell (the ``CH_CTRL.ENABLE`` write right after its
stores), the other seven by OWN alone while the DMA fills the empty port
FIFO and reads each next descriptor after every frame. The buffers hold a
stale pattern beforehand, so a read that overtakes a store shows as a wrong
sample. A doorbell that overtook the stores would find the descriptor not
owned, which shows as SUBST on its write-back.

The testbench measures the time from the OWN word leaving the store buffer
(``u_dmem.sb_req_*``) to the first DMA read of that buffer. In the runs
below the DMA read an ordering buffer 21 cycles after its OWN word landed,
and three frames were substituted where the DMA found the next descriptor
not yet owned.

Results
-------

The runs of the test are listed below. Every run checks 20 RX frames (320
samples), 16 frames on port 1 (256 samples) and 8 frames on port 2 (64
samples), and compares 48,488 bundles with the ISS over 211,600 cycles
(588 us). Times are wall-clock on one core, without the Verilator build of
about 35 s.

======================================  ==================  ===========
Run                                     Seeds passed        Time
======================================  ==================  ===========
Verilator, from reset                   1, 3                2.5 s
four-state, from reset                  1 to 3              4 to 6 s
four-state, random start                1 to 5, 7, 8,       4 to 6 s
                                        10 to 13, 16
Verilator, random start                 1 to 5, 7 to 10     2.5 s
======================================  ==================  ===========

The runs of the table were made on an earlier design and were not
repeated on this one, except the random-start seeds that the table does not
list. They pass on this design with the bit clock inputs of the master
ports held low: seeds 6, 9, 14 and 15 in ``make sim4 RANDINIT=1`` and
seed 6 in ``make sim RANDINIT=1``, each in about 208,000 cycles. The TDM
Serial Ports specification (section Port reset) requires a running
``tdm_bclk_i`` only for a slave port to leave reset.

The expected samples come from the ISS running the same program, so the
test does not check the filter arithmetic against a model of its own. The
lockstep comparison of every MAC and AEXT result covers it instead.

System tests under faults and resets
====================================

The system tests run the top level with no program on the core, except
for the soft reset test. All 19 are tests of one testbench,
``dv/system/tb_system``, whose environment is described in this section.
The host side of the testbench acts as software over APB. The audio path is
checked frame by frame against a model written from the TDM Serial Ports
and Audio DMA specifications, while bits of the storage arrays are flipped,
frames are disturbed on the serial side and each reset is applied alone in
the middle of traffic. The power-up tests ``tb_power_<seed>`` run on a
testbench of their own, ``dv/system/tb_power``, because they bind checkers
that ``tb_system`` leaves out.

Each test and the subsection that describes it are listed below.

============================================  ========================================================
Test                                          Subsection
============================================  ========================================================
``tb_system_faults``                          Injection, Corner cases
``tb_system_reset``                           Resets
``tb_system_rst``                             Resets
``tb_system_soft``                            Resets
``tb_system_parity``                          Frame FIFO parity on every port
``tb_system_group``                           Endpoint closing, late flips and aimed resets
``tb_system_secded``                          Endpoint closing, late flips and aimed resets
``tb_system_hang``                            Endpoint closing, late flips and aimed resets
``tb_system_cut``                             Endpoint closing, late flips and aimed resets
``tb_system_errmeet``                         DMA errors that meet and the register map
``tb_system_regs``                            DMA errors that meet and the register map
``tb_system_ring``                            Rings of one descriptor, late bit clocks and rst_n alone
``tb_system_bclk_1`` to ``tb_system_bclk_4``  Rings of one descriptor, late bit clocks and rst_n alone
``tb_system_rstalone``                        Rings of one descriptor, late bit clocks and rst_n alone
``tb_system_enable``                          ENABLE toggles and PERIOD after a port reset
``tb_system_period``                          ENABLE toggles and PERIOD after a port reset
``tb_power_<seed>``                           Power-up and reset orders
============================================  ========================================================

Audio path
----------

The ports and channels are listed below. Both ports carry four slots of 32
bits with a one-bit FSYNC one bit early, so a frame lasts 1,875 core
cycles. The codec model (``dv/top/tb_tdm_codec``) drives port 0 with a bit
clock of 24.576 MHz and 500 ps of jitter, and the sink model of the
end-to-end audio test captures port 1. Sample ``s`` of codec frame ``n``
holds the port, ``n`` modulo 256, ``s`` and a marker, and sample ``s`` of TX
frame ``t`` holds ``t`` and ``s``, so every sample names its frame.

=======  ===============================  ===================================
Channel  Endpoint and memory              Use
=======  ===============================  ===================================
0        RX from port 0 (slave)           ring of four descriptors of four
                                          frames in DMEM
1        TX to port 1 (master)            ring of four descriptors of four
                                          frames in DMEM
2        RX from port 1, no descriptor    drains the unused RX side of port 1
3        TX to port 0, no descriptor      feeds the unused TX side of port 0
4        copy                             AXI traffic for the resets
=======  ===============================  ===================================

Channels 2 and 3 are needed because a port whose RX side is not read logs
``RX_OVF`` on every frame and a port whose TX side is not fed logs
``TX_UNF``, which would hold ``fault_correctable`` high for good. A channel
without a descriptor drops and substitutes frames without an error event.

The testbench re-arms every descriptor that the DMA writes back, refilling
TX buffers with the next frames, unless a case holds it back. Its pads loop
an enabled bit clock or FSYNC output back to the input, as a bidirectional
pad does.

Frame model
-----------

The model checks every frame at three points, by the rules below. A frame
that the rules do not allow fails the test, as does a sample that differs
from its frame's pattern.

===================  ========================================================
Point                Rule
===================  ========================================================
RX endpoint          the next codec frame in order; a frame marked muted
(``u_dma.s_ep_*``)   arrives as zeros in its place; frames marked dropped
                     (three after a disturbed FSYNC) never arrive; after a
                     port reset or ``mclk_rst_n`` the first frame must lie
                     in the window that the reset handshake allows
RX memory            each frame written by the DMA (``u_dma.dma_req_*``) is
                     the next endpoint frame in the next ring slot, or a
                     later one when the channel had no owned descriptor; a
                     frame muted in the DMA lands as zeros
TX sink              the next frame handed to the DMA; a frame marked muted
                     comes out as zeros in its place; any other silent frame
                     is a substitution or an underflow, and their number
                     must equal ``SUBST`` plus ``UNF_CNT``
===================  ========================================================

Injection
---------

Bits are flipped by the testbench only, through ``flip_bit`` of the DMEM
bank wrappers and by hierarchical writes to the frame FIFO and mover
arrays. A double-bit error in a parity-protected array is made as one bit
in each of two samples of the frame, because two bits in one 33-bit word
cancel in the parity. After each injection the testbench waits for the
expected logs, checks that no other log is valid, checks both fault pins,
the interrupt pending bits and the unit's counters and status, clears them,
and checks that two quiet frames follow. The cases are listed below.

================================  ========================================================
Array and where the bit goes      Expected
================================  ========================================================
TDM RX FIFO, frame being written  frame delivered as zeros, ``PAR_CNT`` 1, ``RX_PAR``,
                                  log TDM0 uncorrectable syndrome 0x01, source 16 and 23
                                  pending
TDM TX FIFO, frame queued behind  frame sent as zeros, ``PAR_CNT`` 1, ``TX_PAR``, log TDM1
the one on the wire               uncorrectable syndrome 0x02
DMA mover entry while an RX       frame written as zeros, log DMA uncorrectable syndrome
frame fills it                    0x01 at the frame's DMEM address, ``DATA_ERR`` in
                                  ``CH_STATUS`` and in the descriptor
DMA mover entry while a TX frame  frame sent as zeros, log DMA syndrome 0x01, ``DATA_ERR``
fills it
DMEM word under a TX frame,       single: frame correct, log DMEM_DMA correctable with the
read by the DMA                   Hsiao syndrome of the bit and the word address,
                                  ``CORR_COUNT`` equal to the log count,
                                  ``FIXED_COUNT`` + 1; double: frame muted, DMEM_DMA and
                                  DMA logs uncorrectable, no write-back
DMEM word in an idle area, found  single: log DMEM_SCRUB correctable, ``FIXED_COUNT`` + 1,
by the scrubber walk              ``LAST_INFO`` source 2, the word reads back clean; double:
                                  log uncorrectable, word left, window read answered with
                                  PSLVERR and zero
================================  ========================================================

Corner cases
------------

The corner cases of the audio path are listed below.

=====================================  =================================================
Case                                   Check
=====================================  =================================================
FSYNC one slot late (codec             frames X to X + 2 dropped, X + 3 delivered,
``late_fsync``)                        ``SYNC_ERR``, ``SYNC_CNT`` 1, log syndrome 0x20
BCLK stopped mid-frame while the       FSYNC comes early, frames X to X + 2 dropped,
codec moves on by 40 bits              X + 3 delivered, ``SYNC_CNT`` 1
BCLK stopped for 16,000 cycles with    ``SYNC_LOST`` and ``CLK_LOST``, log syndrome 0x21
``TIMEOUT`` 5,000, no bit lost         with count 2 (sync loss first), frames resume in
                                       order
scrubber walk over an RX buffer word   eight trials with the walk started from 18 cycles
with a single-bit error while the DMA  before the frame is due to 3 cycles after: one
writes it                              or two correctable events, no uncorrectable one,
                                       the word reads back as the DMA wrote it and clean
RX and TX rings not re-armed for       ``STARVED`` and ``SLIP``, channel interrupts, RX
about six frames                       frames dropped equal to ``SUBST`` in the
                                       descriptors and to ``CH_SUBST``, silent TX frames
                                       equal to ``SUBST`` plus ``UNF_CNT``, both streams
                                       resume in order at a frame boundary
=====================================  =================================================

The specification does not say whether a frame across a BCLK gap longer
than ``TIMEOUT`` is kept, so that case accepts frames X to X + 3 as the
first one after the gap. The design keeps the frame.

Resets
------

Each reset is applied alone with audio flowing, and an access is made in
the first cycle after it ends. The cases are listed below.

==================  ===================  ============================================
Reset               Test                 Check
==================  ===================  ============================================
RX channel reset    ``tb_system_reset``  requested during a frame's DMEM writes: at
                                         most one write after the request, none
                                         later; ``CH_STATUS``, ``CH_FRAMES`` and
                                         ``CH_SUBST`` read zero in the first access
                                         after ``RESET`` reads 0; the port's missing
                                         frames equal ``OVF_CNT``; the ring restarts
                                         at descriptor 0
copy channel reset  ``tb_system_reset``  AXI reads in flight with 60 to 100 cycles of
                                         latency: PSLVERR on ``CH_STATUS`` and
                                         ``CH_FRAMES`` while resetting, no AXI
                                         transaction left, at most one DMEM write
TX channel reset    ``tb_system_reset``  eight requests swept over the frame push: a
                                         frame started on the sink is completed with
                                         zeros, every other silent frame is an
                                         underflow, the new ring plays in order
port reset          ``tb_system_reset``  data-path registers answer PSLVERR, no RX
                                         endpoint valid while in reset, first
                                         ``STATUS`` read after ``IN_RESET`` clears is
                                         served and zero, first frame delivered is
                                         the third after the serial side leaves
                                         reset, port 1 undisturbed
``mclk_rst_n``      ``tb_system_reset``  registers kept and reachable, master BCLK
                                         stopped, master stream unbroken, slave
                                         resynchronizes with ``SYNC_ERR`` and no
                                         ``SYNC_LOST``, APB read in the cycle the
                                         reset ends
``rst_n``           ``tb_system_rst``    AXI writes outstanding and an APB read in
                                         its access phase: AXI valid and ready low
                                         during reset and in the first cycle after,
                                         PREADY low, the read served after the reset,
                                         registers at reset values, port
                                         configuration answered with PSLVERR; the
                                         data memory walk starts from ``rst_n``,
                                         the data window refuses a read and a
                                         write during it, every word reads zero
                                         after it; audio and a copy run again
core soft reset     ``tb_system_soft``   four trials during a store stream, two aimed
                                         at a register-space write: every committed
                                         store reaches memory, a register-space
                                         access in flight is made or answered, audio
                                         undisturbed, one write that clears
                                         SOFT_RESET and sets RUN restarts the core at
                                         ``BOOT_ADDR``
==================  ===================  ============================================

The software of the testbench stops re-arming descriptors before
``rst_n``, and the reset is applied only once the bus has had no owner for
two falling edges and the APB read in its access phase is the ID read. The
software first kept re-arming up to the reset, so one of its writes could
be the access in flight at ``rst_n``, or wait behind it, and reach the data
window during the walk, where it was refused with PSLVERR. Which of the
waiting tasks the simulator resumed first on a clock edge decided the
outcome, so the test passed in one Verilator build and failed in the
coverage build. A first fix waited for one idle falling edge only, and
failed in an earlier coverage run in the same way. The design follows the rule of section Accesses after a
reset of the Redondo-DSP Interface Specification, which now lists when each
window accepts an access after ``rst_n``.

The ``rst_n`` and core soft reset checks follow section Effect of each
reset of the Redondo-DSP Interface Specification, in which ``rst_n`` starts
the initialization walk and a soft reset keeps committed stores and
completes or answers a register-space access. A store counts as committed
when the commit trace reports it, and the bundle at WB in the first cycle
of the soft reset is not reported.

Results
-------

The injections of one run of ``make sim4 TB=system/tb_system_faults``
(seed 1, 471,055 cycles, 3,311 checks in the four-state simulator) are
listed below. The run from a random start gives the same counts. A frame muted by a parity error is
contained, not recovered, and a double-bit error found by the scrubber is
reported and left in the word.

=====================  =====  ========  ======  =========  ===========
Array                  Class  Injected  Logged  Corrected  Frames muted
=====================  =====  ========  ======  =========  ===========
TDM RX FIFO            1 bit  2         2       0          2
TDM RX FIFO            2 bit  1         1       0          1
TDM TX FIFO            1 bit  1         1       0          1
TDM TX FIFO            2 bit  2         2       0          2
DMA buffer, RX frame   1 bit  1         1       0          1
DMA buffer, RX frame   2 bit  1         1       0          1
DMA buffer, TX frame   1 bit  1         1       0          1
DMA buffer, TX frame   2 bit  1         1       0          1
DMEM read by the DMA   1 bit  2         2       2          0
DMEM read by the DMA   2 bit  2         2       0          2
DMEM, scrubber walk    1 bit  2         2       2          0
DMEM, scrubber walk    2 bit  2         2       0          0
=====================  =====  ========  ======  =========  ===========

In the same run 912 RX samples and 912 TX samples were checked. The
scrubber walk found the error first in all eight race trials, and in one
of them the DMA's merge read found it as well before the correction, so
nine correctable events were logged and every word held the DMA's data.
The starved channels dropped 11 RX frames and substituted 11 TX frames,
each equal to the descriptors' ``SUBST`` and ``CH_SUBST``. Each of the
three frame faults dropped exactly the three frames the rule gives, and
the frame across the long BCLK gap was kept. The simulation takes about
20 s of processor time in the four-state simulator and 32 s in Verilator.

The state of the first five tests of the list above, at seed 1, is listed
below.

======================  ==============================================================
Test                    State
======================  ==============================================================
``tb_system_faults``    passes in Verilator, in the four-state simulator and from a
                        random start
``tb_system_reset``     passes in Verilator, in the four-state simulator and from a
                        random start, after the DMA drops a sink frame whose first
                        sample was not yet offered when its channel is reset
``tb_system_rst``       passes in Verilator, in its coverage build, in the
                        four-state simulator and from a random start
``tb_system_soft``      passes in Verilator, in the four-state simulator and from a
                        random start
``tb_system_parity``    passes in Verilator, in the four-state simulator and from a
                        random start
======================  ==============================================================

Two bits flipped in one word of a frame FIFO or of a mover entry cancel in
its parity and pass unnoticed, because those arrays carry one parity bit a
sample. The TX mover case does not check the logged address, because the
destination of a TX frame is an endpoint.

Frame FIFO parity on every port
-------------------------------

``tb_system_parity`` runs ports 1 to 3 as masters in both directions, with
every pad looped back, and port 0 as a master that sends only, because its
RX side belongs to the frame model of the environment. Each direction is
drained or fed by a DMA channel without descriptors, so no port logs an
overrun or an underrun. In every RX FIFO (ports 1 to 3) and every TX FIFO
(ports 0 to 3) the testbench flips one bit in one sample and then one bit
in each of two samples, in the frame being written (RX) or the frame queued
behind the one on the wire (TX). Each error must be logged on its port's
source as uncorrectable with syndrome 0x01 (RX) or 0x02 (TX) and a count
of one, no other log may be valid, ``PAR_CNT`` must read 1 and ``STATUS``
must hold ``RX_PAR`` or ``TX_PAR``. Three quiet frames must follow.

Endpoint closing, late flips and aimed resets
---------------------------------------------

Four more tests of ``tb_system`` use the audio environment. Their checks
are listed below, and their cover points follow the table.

========================  ==========================================================
Test                      Checks
========================  ==========================================================
``tb_system_group``       DMA TX channel 5 on the sink of converter group 1
                          (endpoint 5) with no active converter channel for
                          40,000 cycles: no offer at the sink, ``CH_SUBST``,
                          ``CH_FRAMES``, ``SLIP``, ``DONE`` and the channel
                          interrupt stay zero, ``CH_DESC`` stays at the ring and
                          the descriptor keeps ``OWN`` with its status unwritten;
                          then channel 4 enabled with rate generator 0 at 2,000
                          cycles: at least eight frames taken whole in eight
                          periods, in buffer order; then 16 trials that disable
                          the channel 0 to 76 cycles after enabling it: a frame
                          cut on the sink counts once or twice (with a job still
                          in the mover) in ``CH_SUBST``, with ``SLIP`` and the
                          channel interrupt, no offer more than four cycles and
                          no sample taken more than two cycles after the
                          disable, nothing counted in the next 6,000 cycles,
                          at least one trial cuts a frame, and over the run
                          ``CH_SUBST`` equals the frames cut plus the buffer
                          frames passed over; no log and no fault pin at any
                          point
``tb_system_secded``      besides the injection cases above, one bit
                          (data or check) in the last sample of a frame after
                          its judgement, twice in each of the RX FIFO (once the
                          first sample is taken at the endpoint), the TX FIFO
                          (while slot 1 is on the wire), a DMA entry of an RX
                          frame (once its first sample is written to DMEM) and
                          a DMA entry of a TX frame (in the cycle its first
                          sample is offered): the frame arrives whole and
                          correct, one correctable event (``RX_CORR``,
                          ``TX_CORR``, or DMA syndrome 0x04 with the frame's
                          DMEM address for RX), ``fault_correctable`` only,
                          ``PAR_CNT`` 1 and no ``STATUS`` event on a port, no
                          ``DATA_ERR`` in the DMA
``tb_system_hang``        20 TX port resets aimed at samples 0 to 3 of a TX
                          frame on the sink and four coarse steps over the rest
                          of the frame period, then 12 aimed resets with TX
                          kept: at least half of the aimed resets of each kind
                          must find a TX sample on offer
``tb_system_cut``         24 RX port resets aimed at one to three samples taken
                          (every fourth at the first sample on offer) and three
                          between frames: at least half of the resets aimed
                          inside a frame must cut it after one to three samples;
                          after each reset, three frames stored in codec order
                          from the first frame the port may deliver, a cut frame
                          stored as zeros and counted once in ``CH_SUBST`` with
                          ``SLIP``, ``CH_FRAMES`` equal to the frames stored with
                          data, no ``DATA_ERR``, no log and no disturbance of the
                          TX port
========================  ==========================================================

An aimed reset is written with the APB bus held by the testbench from the
frame before, so that no access of the software model delays it, and its
start is placed from the write latency measured on the same window. Each
aimed trial corrects the aim by the error it saw at its own frame.

The offer of an RX frame moves by up to four cycles against the offer
before it, in both simulators, while its first sample is taken a steady
four cycles after the offer. A reset of ``tb_system_cut`` aimed inside a
frame is therefore timed from the offer of the frame that it cuts, and its
aim is corrected only by a write that was acknowledged in the cycle aimed
at. The earliest write after the offer cuts the frame after two samples,
so the resets aimed at one sample cut it after two. A reset aimed at the
first sample on offer must land before the first take, which leaves no
time to see the offer, so it is timed from the offer of the frame before
and lands before the frame, on its offer or after its first sample.

In ``make sim-run`` of ``tb_system_hang`` on the shared model (Verilator)
all 20 aimed resets and all 12 with TX kept found a TX sample on offer, in
1,318,888 cycles. ``make sim4`` of the same test took 1,318,918 cycles from
reset, with 18 of the 20 aimed resets on an offered sample, and passed from
a random start. In ``make sim`` (Verilator) and ``make sim4`` of
``tb_system_cut`` at seeds 1, 2 and 3, all 18 resets aimed inside a frame
cut it, after two samples (aimed at one or two) or three (aimed at three),
and every design check passed. Each of these runs of ``tb_system_cut``
took some 488,000 cycles.

The late single flips in the frame FIFOs hit ``c_fifo_par_single`` and the
aimed resets ``c_reset_tdm_port``. A correctable DMA event, a port reset
with a frame on the endpoint and a closed group sink have no cover point of
their own. The lists of ``c_fifo_par_single`` and ``c_reset_tdm_port`` in
section `Cover points`_ do not name these tests.

DMA errors that meet and the register map
-----------------------------------------

Two tests of ``tb_system`` need no audio. They are listed below.

=======================  ======================================================
Test                     Checks
=======================  ======================================================
``tb_system_errmeet``    copy channel 4 meets an AXI error answer (SLVERR and
                         DECERR in turn) on the read of its frame from system
                         memory in 48 trials and on the write in 48, and copy
                         channel 5, enabled 0 to 47 cycles after it, reads a
                         data memory word with a double-bit error; the AXI
                         model answers with a fixed latency, so that each
                         delay gives one alignment; in every trial the
                         descriptor of channel 4 ends with ``AXI_ERR`` and
                         without ``DONE``, that of channel 5 with ``DONE``
                         and ``DATA_ERR``, the DMA log holds two uncorrectable
                         events with ``OVERFLOW``, the first of them the AXI
                         error (address the channel number) or the data
                         error (address the destination), ``DMEM_DMA``
                         holds an uncorrectable event, no other log is valid,
                         ``fault_uncorrectable`` is high, ``CH_STATUS`` of
                         each channel holds its error, the frame of channel
                         5 reaches system memory as zeros, and a frame read
                         with an AXI error is stored as zeros
``tb_system_regs``       a table of the 377 registers of the Redondo-DSP
                         Interface Specification, section Registers (control,
                         error unit and its sixteen logs, cache control, data
                         memory control, the four TDM ports, the sixteen DMA
                         channels, the converter and its sixteen channels):
                         each reset value read right after the release of
                         ``rst_n``, then, after the initialization walk,
                         ones written into every reserved bit together with
                         a value of the defined bits that has no side
                         effect, and the value read back; a write to the cache ``STATUS`` must be
                         refused with PSLVERR; the data-path registers of
                         each TDM port are read 1,000 cycles after the port
                         leaves reset as a master with a frame of 7,500
                         cycles, before its second frame event
=======================  ======================================================

Bits whose status the map leaves open are written in ``tb_system_regs`` as
in their reset value and not as ones: bits 31:26 of ``IRQ_ENABLE``,
``IRQ_CORE_MASK`` and ``IRQ_HOST_MASK``, bits 31:20 of ``IRQ_PRIO_HI``,
``WDT_LOAD``, whose width the map does not give, and bits 5:0 of the cache
``START`` and ``END``. ``CYCLES`` of the converter and ``LOCKED`` of each
TDM ``STATUS`` change on their own and are not compared, nor is ``PERIOD``
after the write. In ``make sim`` and ``make sim4`` of
``system/tb_system_regs`` (seed 1) it passed with 377 reset and 377 write
checks in 13,110 cycles.

Rings of one descriptor, late bit clocks and rst_n alone
--------------------------------------------------------

Six more tests of ``tb_system`` are listed below, ``tb_system_bclk_<seed>``
as four tests at seeds 1 to 4. Each runs in Verilator and in the
four-state simulator, from reset and from a random start.

=========================  =====================================================
Test                       Checks
=========================  =====================================================
``tb_system_ring``         RX channel 0, TX channel 1 and copy channel 4, each
                           on a ring of one descriptor with ``WRAP``, first with
                           ``LEN`` 2, 1 and 2 and then resumed with 1, 2 and 1:
                           word 3 written before word 1, exactly one
                           write-back per arming, no DMA read or write of the
                           buffer from the write of word 1 until ``OWN`` is set
                           again, and the words that software writes into the
                           buffer once ``OWN`` reads clear left in place and
                           never sent; over eight idle frames the RX and TX
                           channels count at least six frames in ``CH_SUBST``
                           with ``SLIP``, ``STARVED`` and the channel interrupt,
                           the copy channel stays ``STARVED`` with its
                           destination unchanged, and ``CH_FRAMES`` equals the
                           frames owned; the resumed RX and TX descriptors
                           report in ``SUBST`` exactly the frames dropped or
                           sent silent since the first completion, RX frames
                           are stored in codec order and every TX frame is
                           sent once, in order
``tb_system_bclk_<seed>``  every port a slave of one codec whose bit clock is
                           stopped through ``rst_n`` and ``mclk_rst_n``, starts
                           200 cycles after their release at 24.576 MHz, and
                           the ports configured and released 3,000 cycles
                           later: once both synchronized resets of a port's
                           edge mux are high, no edge of either branch clock
                           with both of its branches open (an unknown enable
                           counts as open), and at least six frames
                           in codec order on every RX endpoint, ``LOCKED`` and
                           ``RX_FRAMES``; seeds 1 to 4, with a random start in
                           Verilator too
``tb_system_rstalone``     port 2 as master with two 16-bit slots and SDOUT
                           looped back to SDIN, TX channel 6 and RX channel 5
                           each on a ring of two descriptors of 16 frames,
                           ``mclk_rst_n`` held high and ``rst_n`` asserted
                           eight times at a random moment 3 to 12 frames into
                           the traffic, for 8 to 60 cycles, both edges at a
                           random point of the clock period, with the port
                           and the rings set up again after each: the
                           occupancy of both frame FIFOs of the port never
                           above four frames from either side once that side
                           has seen a reset; after the last reset the RX ring
                           holds at least 16 TX frames, in order from the
                           first and behind silent frames only, with no
                           ``SUBST``, no ``DATA_ERR`` and no ``RX_OVF``,
                           ``RX_PAR``, ``TX_PAR`` or ``TX_FRAME`` event
=========================  =====================================================

The clock-mux and TDM checkers are not bound into ``tb_system``. These
tests watch the edge mux and frame FIFO invariants themselves, on the same
terms as the bound checkers. At the top level the clock-mux checker and the
frame FIFO checker are bound in ``tb_power`` (section `Power-up and reset
orders`_).

In ``make sim`` and ``make sim4`` of ``system/tb_system_rstalone`` (seed 1)
on this design it passed, with all 32 frames looped back after the last reset
and no silent frame before them.

ENABLE toggles and PERIOD after a port reset
--------------------------------------------

Two more tests of ``tb_system`` are listed below. Both run in Verilator and
in the four-state simulator from reset.

=========================  =====================================================
Test                       Checks
=========================  =====================================================
``tb_system_enable``       RX channel 8 on port 2, TX channel 9 on port 3 (both
                           masters with one to four 32-bit slots and the other
                           direction off) and copy channel 10 from the data
                           memory to system memory, six trials each, each on a
                           ring of three descriptors with ``LEN`` n, n + 1 and
                           n + 2 (n from 3 to 5), ``WIDTH`` equal to the slots
                           less one, ``IRQ`` on the second and ``WRAP`` on the
                           third; ``ENABLE`` is cleared 0 to 40 cycles, or about
                           one frame, after the first access of the last frame
                           of descriptor 0 or of frame 1 to n of descriptor 1;
                           in three trials software waits two to four frames
                           and then until ``CH_STATUS.BUSY`` reads 0, writes
                           new words into all three buffers, writes the three
                           descriptors again and sets ``ENABLE``, in three it
                           sets ``ENABLE`` 0 to 12 cycles after the fall (in
                           the first of them 0 to 8 cycles, with the fall 0 to
                           5 cycles after the first access of the last frame
                           of descriptor 0) and arms again every descriptor
                           that completed before the rise when the fetch at
                           ``CH_RING`` finds descriptor 0 not owned, a copy
                           channel with ``ENABLE`` cleared, ``BUSY`` at 0 and
                           ``ENABLE`` set again; every word 1 written by the
                           DMA is the descriptor's own with ``OWN`` clear and
                           follows its word 3, no descriptor or buffer is
                           touched while software holds it, nothing is
                           written to the ring or its buffers once ``BUSY``
                           has read 0 until ``ENABLE`` is set, after the rise
                           the frames go to descriptor 0 first and then 1 and
                           2, each whole and in order, each descriptor
                           completes with all of its frames, ``DONE``, no
                           error and ``SUBST`` 0 (but descriptor 0 of an RX or
                           TX channel that found it not owned), and
                           ``CH_FRAMES`` counts every frame moved; the RX
                           buffers hold
                           consecutive port frames after the last frame moved
                           before the fall, SDOUT carries the frames of the TX
                           buffers and system memory the copied words, in both
                           cases the ring once through from descriptor 0 with
                           the last words written, behind at most the frames
                           moved before the fall
``tb_system_period``       port 3 as a master with one to four slots of 16, 24
                           or 32 bits and ``DIV`` 0 or 1, each format released
                           from a port reset and then reset again while it
                           runs; ``PERIOD`` read every 5 to 40 cycles for
                           three frames after each release must read 0 until
                           the second frame event at the converter's input
                           after the release and then the distance of the last
                           two events, with three cycles of slack either way
                           around each event, and a nonzero value must lie
                           within one cycle of the frame length computed from
                           the slots, the slot width and ``DIV``
=========================  =====================================================

A write-back between the fall of ``ENABLE`` and the first frame after the
rise is taken in ``tb_system_enable`` only from the descriptor whose last
frame was issued before the fall, once, at its own address and with its own
word 1. It comes only when the job of that frame has ended before the rise,
because a descriptor that has not completed is given up. The test therefore
takes the state of descriptor 0 from the write-backs seen on the DMA port
before the first read of ``CH_RING`` after the rise. An owned descriptor 0
must fill again from its first frame, behind the frame of a job issued
before the fall, which may reach memory after the rise once. A descriptor
that the channel held must keep ``OWN`` and a zero status, which the long
form reads back once ``BUSY`` reads 0. The Redondo-DSP Interface
Specification gives no bound on the cycles a frame event takes to reach the
core side, so ``tb_system_period`` times the events at the converter's input
and allows one cycle either side of the exact frame length for the
synchronizer.

Both tests pass at seed 1 in ``make sim`` and ``make sim4``. Their runs
are listed below, each with the wall-clock time of the run, which for the
four-state simulator includes its compile.

===========================  ==========  =======  ======  ====
Test                         Simulator   Cycles   Checks  Time
===========================  ==========  =======  ======  ====
``system/tb_system_enable``  Verilator   190,534  794     14 s
``system/tb_system_enable``  four-state  222,056  830     7 s
``system/tb_system_period``  Verilator   41,380   1,929   3 s
``system/tb_system_period``  four-state  42,711   2,013   3 s
===========================  ==========  =======  ======  ====

In both simulators ``tb_system_enable`` found descriptor 0 still owned at
the fetch after the rise in one short-form trial, a copy trial, and written
back in the other eight.

Power-up and reset orders
-------------------------

``dv/system/tb_power`` starts ``rdn_dsp_top`` from a random state, releases
``rst_n`` and ``mclk_rst_n`` in an order drawn from the seed, and then runs
audio through all four ports. It binds two checkers only: the clock-mux
checker of the common cells, on the port mux and the edge mux of every
port, and the frame FIFO checker, on both FIFOs of every port. Each seed is
a test of its own, ``tb_power_<seed>``, which runs in Verilator from a
random start (``RANDINIT=1``) and in the four-state simulator from reset and
from a random start. ``dv/system/tests.mk`` lists twelve seeds for
``make test``, and ``make power-loop`` runs a longer list by hand.

Both resets are asserted at time zero and held for 40 ``clk`` cycles. The
orders, by the seed modulo 4, are listed below. Every release falls at a
random point of the ``clk`` period.

==========  ==============================================================
Seed mod 4  Order
==========  ==============================================================
0           both released at once
1           ``mclk_rst_n`` released, then ``rst_n`` 60 to 300 cycles later
2           ``rst_n`` released, then ``mclk_rst_n`` 0 to 300 cycles later
3           both released at once, then ``rst_n`` alone for 8 to 60 cycles
            during the traffic that follows the first check, with at least
            one master port
==========  ==============================================================

Every port loops its SDOUT back to its own SDIN. It is a master or a slave,
with 1 to 16 slots (16-bit slots above eight slots, otherwise 16, 24 or 32
bits), 1 to ``SLOTS`` positions on random slots with one map for both
directions, and random ``FS_DELAY``, ``FS_LOW`` and ``BCLK_FALL``. A master
with at most 128 bits a frame takes ``DIV`` 0 or 1. A slave takes BCLK, with
a half period of 20 to 25 ns, and a one-bit FSYNC from a codec model. The
codec clock of each port either runs from power-up or is idle. An idle
clock of a slave starts 200 cycles after both releases, and a running clock
of a master stops before the port is configured.

Once the initialization walk is done, port p gets RX channel p on a ring of
two descriptors of four frames and TX channel 4 + p on a ring of four
descriptors that outlasts the RX ring by 20,000 cycles, so that its TX FIFO
stays full through the checks. The ports are configured, released and run
until every RX ring has completed. The checks of each port are listed
below.

================  ==========================================================
Item              Check
================  ==========================================================
RX ring           at most two silent frames, then the TX frames in order
                  from the first, every sample equal to the one sent in the
                  bits that its slot carries, and no silent frame after the
                  first TX frame
Descriptors       every RX descriptor and the first TX descriptor with
                  ``DONE`` and nothing else in the status word
Counters          read at the completion of the RX ring: ``OVF_CNT``,
                  ``SYNC_CNT`` and ``PAR_CNT`` zero, ``UNF_CNT`` at most the
                  silent frames, ``RX_FRAMES`` from 8 to 11, ``PERIOD``
                  within two cycles of the frame time
``STATUS``        ``LOCKED``, no event other than ``TX_UNF``, which is set
                  exactly when ``UNF_CNT`` is not zero
``rst_n`` alone   ``UNF_CNT`` unchanged when ``rst_n`` falls, then the whole
                  set-up and every check again with other frame numbers, so
                  that no frame from before the reset can pass
================  ==========================================================

Assertions are switched on at the first release. Before it a mux branch can
keep its power-up state for the edges that its reset synchronizer takes,
and the checker would report the power-up state itself. The frame FIFO
checker is bound through a wrapper that ANDs each of its resets with the
value that reset had at the previous edge of its clock. The checker reads
its reset in the disable condition, on current values, so a simulator that
evaluates the condition after the edge judges the values from before an
edge at which a one-edge reset pulse (the serial reset synchronizers coming
out of their power-up state) has just cleared them. A watchdog ends a run
after 600,000 cycles.

The TDM unit has tests of its own for the same events, described in the
TDM Serial Ports document, section Verification. ``tdm/tb_tdm_powerup``
starts eight ports from a random state at each seed of its list in
``dv/tdm/tests.mk``, in both simulators, through both power-up orders of
the resets and one ``rst_n`` alone in traffic, with the clock-mux checker
and the TDM checkers bound. The last phase of ``tdm/tb_tdm_port`` reads
``PERIOD`` of a master port after two releases from port reset.

Sample-rate converter
=====================

The converter ``rdn_asrc`` is checked on its own testbenches against a
bit-exact model of its channels, written in Python from the Sample-Rate
Converter document without reference to the RTL. Before each run, the
stimulus script ``dv/asrc/asrc_stim.py`` builds the timed steps of one test
(port events, register accesses, feed and drain control, backdoor flips),
runs the model over them and writes the script and the expected results as
hex files. The testbench reads them with ``$readmemh``, drives the unit and
compares every output sample, every parity error event and every register
read with the model. It prints ``TEST PASSED`` only when all of them
matched and every expected sample and error was seen.

Models
------

The models and scripts are listed below. They use NumPy 2.4.6 and SciPy
1.17.1, installed from PyPI.

=============================  ==============================================
File                           Function
=============================  ==============================================
``dv/asrc/asrc_model.py``      bit-exact channel model: states, loop, both
                               filter forms and their choice, gain ramp,
                               FIFOs with parity, status, counters, rate
                               generators and events dropped by a full
                               queue; takes the events in the order they
                               reach the unit
``dv/asrc/asrc_ideal.py``      double-precision band-limited resampler from
                               the event times, with the converter's delay
``dv/asrc/asrc_thdn.py``       THD+N over 20 Hz to 20 kHz and the SciPy
                               ``resample_poly`` reference
``dv/asrc/asrc_stim.py``       test scenarios, model run and hex files
``dv/asrc/asrc_measure.py``    THD+N, relock and lane load from the RTL
``dv/asrc/tb_asrc_body.svh``   testbench, included by every ``tb_asrc*`` top
=============================  ==============================================

The model imports the coefficient table from ``scripts/asrc_coef.py``, the
generator of ``rdn_asrc_coef``. Where the converter document leaves a
detail open, the model takes the reading below. The RTL agreed with each
reading wherever a test reached it.

* An event that enters WAIT during its own steps (loss of output events,
  a step out of range in ACQ, a ramp that reaches zero) is counted in WAIT
  and may choose the form at its end.
* In the transposed form, an input whose loop update leaves the channel in
  WAIT is not spread.
* A partial sum that is uncorrectable when it is read for an addition is
  not logged there. Its error is logged when it is emitted.
* The entry of a FIFO error is the FIFO slot, counted from zero at the last
  emptying.
* ``CH_SAMPLES`` counts the samples that entered the output FIFO.
* The event bits of ``CH_STATUS`` survive a channel reset.
* A marked output event (the first event queued after a drop) enters WAIT
  and counts in WAIT, like an event that enters WAIT by a lost input.
* An output event that finds the input lost in ACQ enters HOLD with a gain
  of zero, so it enters WAIT in the same event.
* The payload of a position that stays on offer through a channel reset is
  taken from the head of the channel's output FIFO when the frame came on
  offer. Had that entry failed parity, it would be offered as zero with no
  error logged (no test reaches this).

The model does not hold the event queue, because the processing time is
not specified. A test that overfills a queue tells the model which events
were dropped (``tb_asrc_evt``, below).

Stimulus and checks
-------------------

Port events carry timestamps ahead of the real cycle count, because the
converter uses only the carried timestamps. Except where a test runs in
real time, each new event instant comes 2,100 cycles after the previous
one, and register reads that depend on an event come 1,100 cycles after it,
so that every event is processed within the latency given by the converter
document. Both rules keep the order of events and accesses the same in the
RTL and in the model.

Input samples are pushed in whole group frames, one group at a time, with
the one payload that the DMA shares between its sinks. A group's feed is
paused around every write that changes a channel's activity, and after a
write that enables a channel or releases its reset the testbench reads
``CH_CTRL`` until ``RESET`` reads 0 before it feeds the group again. All
channels of a group share their event sources, so the four FIFOs of a group
fill and empty together. Output frames are taken with random ready.
Positions of inactive channels must carry zero. A test can also stop a
group's drain at a given position of its next frame, and send a given
number of frames at once, so that a channel reset lands while a position is
on offer or while frames are accepted during the channel's clearing.
Uncorrectable faults are made by sending an input sample with wrong parity,
by flipping two bits of a sample buffer word through the RAM wrapper's
``flip_bit`` task and by flipping two bits of an output FIFO entry. The
model treats all of them as a parity error and holds no single-bit errors,
which only ``tb_asrc_edc`` makes. Interrupt pulses are counted between checks
and must lie between one and the number of enabled event bits the model
set, or be absent when it set none.

Tests
-----

Each test runs in Verilator, in the four-state simulator and in the
four-state simulator from a random start (``make test``). The tests are
listed below. The rate given is output over input.

====================  =========================================================
Test                  What it shows
====================  =========================================================
``tb_asrc``           groups at 48/32 kHz and 32/48 kHz (transposed form);
                      a flipped sample buffer entry in each form, an input
                      sample with bad parity and a flipped output FIFO
                      entry; overflow while a group's output is stalled;
                      underrun while its feed is stopped; input events that
                      stop and come back (HOLD, LOSS, relock); a channel
                      reset in mid-stream, with error answers while in
                      reset and clearing, and a read in the first cycle the
                      bus allows after it ends; bus errors at offsets that
                      hold no register
``tb_asrc_ratios``    ratios 160/147 and 147/160 (both direct form), 4 and
                      1/4 (transposed), each on a group of a 1 kHz tone,
                      white noise at full scale, a 7 kHz tone and a
                      full-scale square wave
``tb_asrc_random``    ratio one (both sources one port) and three random
                      ratios, at least one up and one down, random ramp step
                      and lock count
``tb_asrc_full``      all 16 channels at 96 kHz on both sides in real time,
                      and the lane load from ``LANE_BUSY0``, ``LANE_BUSY1``
                      and ``CYCLES``, which must not exceed half of two lanes
``tb_asrc_switch``    a 44.1 to 48 kHz source switch in mid-stream and back,
                      on the input side of one group and the output side of
                      another; a locked group whose ratio drifts from
                      1.00001 to 0.99999 with no mute, no event bit and no
                      interrupt while its step crosses one
``tb_asrc_band``      a pair at 32 kHz drifting from 0.9998 to 1.012: the
                      transposed channel leaves its band above 1.005, mutes,
                      acquires again in the direct form and ramps up, and
                      the inverse pair stays locked in the direct form
                      while its ratio crosses one, inside the hysteresis of
                      the locked threshold
``tb_asrc_edge``      the form threshold at a 48 kHz input (44 kHz out): a
                      group acquired above it (direct) and one below it
                      (transposed) drift across it while locked and keep
                      their form with no event bit and no interrupt; a
                      third group acquires 1.2 cycles of period below it
                      in the transposed form (review case SR-1)
``tb_asrc_lock``      ``LOCK_COUNT`` of zero: ``CH_STATUS`` and
                      ``CH_PHASE`` read at the driving event before the
                      256th in the window and after it
``tb_asrc_evt``       ``EVT_OVF``: an input and an output event in one
                      cycle and another pair in the next, first on one
                      channel and then on all 16; the flag, the slips, the
                      interrupt, zero samples until the channel has locked
                      again and every sample after it
``tb_asrc_loss``      input loss and unlock in both forms at 48 kHz out: a
                      transposed group from 96 kHz whose input steps to
                      52 kHz unlocks, mutes and reacquires in the direct
                      form; a transposed group whose input stops holds,
                      ramps to zero and reacquires; a group enabled just
                      before that input stops loses it in ACQ and enters
                      WAIT; a direct group from 44.1 kHz stepped to 47 kHz
                      loses its input during the mute ramp and holds
``tb_asrc_fsync``     the locked threshold of the direct form: an 88.2 kHz
                      input that loses one FSYNC in WAIT acquires in the
                      direct form at 88.2 to 48 kHz, is refused the lock
                      with ``RANGE`` and locks in the transposed form
                      (review case AR-3); a 48 to 44.1 kHz channel locked
                      in the direct form mutes when the output drifts
                      below 43.62 to 43.70 kHz and locks again in the
                      transposed form; a 48 kHz input with one extra event
                      in WAIT acquires in the transposed form for a direct
                      ratio and keeps it through the same drift
``tb_asrc_offer``     channel resets at the endpoints: channels reset while
                      their position is on offer (first and last position
                      of a frame) keep the payload, ``last`` included,
                      until the DMA takes it, and a channel reset while an
                      earlier position is on offer gives zero (review case
                      AR-5); a channel in reset discards its position of an
                      input frame, takes both frames accepted during the
                      clearing after its release, and its first samples
                      afterwards match the model (review case AR-6)
``tb_asrc_reen``      channels written with ``ENABLE`` 0 then 1, or ``RESET``
                      1 then 0, while an event of their own is processed:
                      two channels of every group take their output events
                      half a period before the other two, in both forms,
                      and one of them is restarted at each such instant in
                      WAIT, ACQ or LOCKED, the first write 0 to 1,000
                      cycles after the event (every cycle up to 48 or 64),
                      the second 0 to 3 idle bus cycles later; no sample of
                      the old run reaches the DMA, the restarted channel
                      delivers the samples of a fresh channel, and every
                      other channel stays bit-exact
``tb_asrc_mark``      partial sums of a transposed group (96 to 48 kHz)
                      found uncorrectable by a spread, each logged exactly
                      once: one channel disabled and one reset after the
                      spread and before the emission, one emitting its
                      marked entry, and one with the double flip in an
                      entry already emitted
``tb_asrc_gen``       channels driven by the four rate generators, whose
                      timestamp differences do not depend on the cycle in
                      which the enable takes effect
``tb_asrc_form``      a channel at 1,100-cycle periods in the direct form
                      and one at 9,100 cycles in the transposed form, each
                      drifting through a ratio of one, keep their form
``tb_asrc_rules``     directed cases: an 88.2 kHz input losing an event in
                      WAIT against a 48 kHz output (``RANGE`` at the lock
                      decision, then a lock in the transposed form only); a
                      direct-form channel drifting from 1,950 to 1,968
                      cycles against 1,100 (stays locked) and on to 1,990
                      (one unlock, then transposed); a channel reset and
                      released while its sample is on offer (payload kept,
                      the take pops nothing); a channel enabled inside a
                      held output frame (its position zero, no pop); input
                      frames accepted just before and during a channel's
                      clearing (discarded, then pushed, FIFOs empty in the
                      acknowledge cycle); 32 kHz direct-form channels at
                      ratios 1 and 0.875 staying locked; a group without an
                      active channel closed for the whole run, taking no
                      input sample
``tb_asrc_smoke``     smoke test kept with the design
``tb_asrc_edc``       the script of ``tb_asrc``, with single flips added in
                      the sample buffer and both FIFOs of channels that the
                      script leaves alone, every sample equal to the model,
                      and every corrected error matched to a flip by
                      storage, channel, entry and syndrome; the bad input
                      word of the script turned into two flips in its FIFO
                      entry; every single flip of 16 marked 40-bit words
                      decoded as uncorrectable
====================  =========================================================

``tb_asrc_edc`` flips one bit every 20,000 cycles, in the three storages in
turn, and never a second bit in an entry that still holds one. A flip that
is overwritten or popped from an entry already on offer is never read, and
the test reports how many. It fails when a storage logs no corrected error.

In ``tb_asrc_evt`` the processor may have taken the first event of the
burst before the second pair arrives, in which case the channel keeps the
second input and drops only the second output. At most one channel can do
so, because the processor serves one event at a time. The inputs are
constant, so both outcomes give the same samples and the same register
values, except ``CH_COUNT``, whose slip count (one or two) is compared in
bits 31:18 only after it has been cleared before the burst. The test does
not show which channel dropped one event.

``tb_asrc`` first found that a stalled output group kept five samples of
the channel at its first position, because the offered sample had left
the FIFO. Each of the channel's later frames then carried it one sample
behind the others. It passes since the group pops a sample only when the
DMA takes it.

Measurements
------------

``make asrc-measure`` builds the testbench ``tb_asrc_thdn`` once and runs
every measurement stimulus in it, at most three at a time
(``ASRC_MEASURE_JOBS``). The build leaves out the assertions and cover
points and is compiled at ``-O3``. Each run writes its script and the
model's results as the other tests do, and the testbench compares every
output sample, register read and parity error with the model. Every
measured channel must have locked once, stayed locked and played at full
gain over its whole record, or its figure fails. The runs are listed
below.

==========  =====================================================  ===========
Run         Stimulus                                               Figures
==========  =====================================================  ===========
``up``      1, 5, 10, 15, 19 and 20 kHz at -1 dBFS, one channel    RTL
            per tone, 44.1 to 48 kHz, 10,368 output samples
``down``    the same tones, 48 to 44.1 kHz, 10,368 output samples  RTL
``near``    the same tones, 48 kHz to an output 100 ppm fast,      model
            2,400 output samples
``high``    1 kHz at -1 dBFS from 96 and from 192 kHz to 48 kHz    model
            and from 48 kHz to 96 and to 192 kHz, one channel in
            a group each, 2,400 periods of the 48 kHz clock
``relock``  the script of ``tb_asrc_relock``                       RTL
``load``    the script of ``tb_asrc_full``                         RTL
==========  =====================================================  ===========

The 44.1 kHz events come every 8,163.27 cycles on port 0 and the 48 kHz
events every 7,500.02 cycles on port 1, at 360 MHz, with the timestamps
rounded to whole cycles. In the ``high`` run the 48 kHz clock runs
100 ppm fast, so that the step of the 192 kHz channel stays inside the
rated range. The timestamps are those of the event clocks, but each new
event instant reaches the unit 1,000 cycles after the previous one, in
place of the 2,100 cycles of the other tests and the real time of the
former high-rate run. By the cycle counts of the Sample-Rate Converter
document (sections Event processor pipeline and Lane scheduler and
lanes), six channels finish their events in about 800 cycles. An event
dropped or served late would show as a difference from the model.

THD+N is computed on 8,192 output samples from output 2,048, about 1,950
samples after the lock. The channels lock at output 98 (44.1 to 48 kHz)
and 83 (48 to 44.1 kHz), as early as the fill of 90 inputs and the lock
count of 64 allow, and reach full gain 128 samples later. The record
starts later than that because the tracking loop is still settling from
its gear shift. On the model, the 19 kHz figure at 44.1 to 48 kHz is
18 dB worse from output 300 and changes by 0.1 dB between a start at
output 1,536 and at 2,048. The constant and the fundamental are fitted by
least squares and removed, and the rest is integrated over 20 Hz to
20 kHz under a Kaiser window of beta 20.

The 1 kHz and 19 kHz inputs of both directions are also converted by
SciPy's ``resample_poly`` (160/147 up, 147/160 down) through a
Kaiser-windowed low-pass of 17,029 taps at 7.056 MHz, flat to 20 kHz and
150 dB down from 24.1 kHz, the nearest image of a 20 kHz tone converted
from 44.1 kHz. Its floor is about -145.5 dB for a 24-bit tone. The default
filter of ``resample_poly`` has a transition band some 20 kHz wide at
these ratios, and on this input it gave -82.8 dB (up) and -51.7 dB (down)
at 19 kHz, so it is not used. The 1 kHz input upwards also goes through
the ideal resampler.

The ``near`` and ``high`` figures come from a model run of 10,640 output
events at 48 kHz on the same stimulus, whose first samples must equal
those of the RTL run. The RTL must equal the model over at least 2,000
output samples of every channel after its lock. The relock is counted in
output events from the first input at the new rate to the interrupt of
the lock, and the ramps are read from the model's trace of the same run.

The figures below were measured by ``make asrc-measure`` with ``GAIN_CFG``
at its reset value. Every run passed its comparison with the model, and
the RTL matched the model over 10,270 (``up``), 10,285 (``down``), 2,309
(``near``) and at least 2,308 (``high``) output samples of each channel
after its lock. The make target returns a failure, because seven THD+N
figures miss their target.

===========================================  ================================  ===============  ======
Figure                                       Measured                          Target           Source
===========================================  ================================  ===============  ======
THD+N, 44.1 to 48 kHz, 1/5/10/15/19/20 kHz   -127.3, -120.9, -116.0, -113.5,   below -115 dB    RTL
                                             -109.3, -107.4 dB                 at 1 kHz,
                                                                               -110 dB else
THD+N, 48 to 44.1 kHz, 1/5/10/15/19/20 kHz   -130.9, -123.2, -117.8, -114.3,   same             RTL
                                             -112.3, -110.6 dB
THD+N, 48 to 48 kHz +100 ppm,                -116.8, -102.9, -96.7, -93.1,     below -110 dB    model
1/5/10/15/19/20 kHz                          -91.3, -93.3 dB
THD+N, 1 kHz, 96 / 192 to 48 kHz             -116.5 / -115.9 dB                below -110 dB    model
THD+N, 1 kHz, 48 to 96 / 192 kHz             -114.4 / -137.5 dB                below -110 dB    model
Relock after a 44.1 to 48 kHz source         220 output samples                within 4,096     RTL
change                                                                         output samples
Ramp down on unlock, ramp up after lock      128 and 128 output samples        none             model
MAC lane load, 16 channels at 96 kHz         33.70 % of two lanes              at most half of  RTL
(``LANE_BUSY0`` 164,295, ``LANE_BUSY1``                                        two lanes
164,295, ``CYCLES`` 487,459)
===========================================  ================================  ===============  ======

The same inputs give the cross-check figures below.

=======================================  ==================  ===============
Input                                    ``resample_poly``   Ideal resampler
=======================================  ==================  ===============
1 kHz, 44.1 to 48 kHz                    -145.7 dB           -145.7 dB
19 kHz, 44.1 to 48 kHz                   -145.4 dB           not run
1 kHz, 48 to 44.1 kHz                    -145.9 dB           not run
19 kHz, 48 to 44.1 kHz                   -146.1 dB           not run
=======================================  ==================  ===============

The 19 kHz and 20 kHz tones from 44.1 kHz and every tone from 5 kHz up at
48 kHz with a 100 ppm offset miss the target of -110 dB. The 20 kHz tone
from 48 kHz meets it by 0.6 dB. On the design with a ``KP_TRK`` of 7,
the same command gave -126.5, -117.5, -111.8, -108.8, -107.2 and
-105.8 dB at 44.1 to 48 kHz and -129.3, -118.6, -112.8, -109.3, -108.9 and
-107.9 dB at 48 to 44.1 kHz from the RTL, with every sample equal to the
model's.

The whole command took 985 s on a shared machine whose load average
stood between 27 and 37 on its eight cores. The ``up`` and ``down`` runs are the longest, with
19.9 and 21.7 million cycles in 772 s and 852 s. The simulator's cost per
cycle barely depends on the number of active channels, so the event
spacing sets the time. In a profile of the ``up`` stimulus, most of the
time went to the clocked logic of the design, which the simulator
evaluates every cycle, led by the FIFO unit, the lanes, the processor and
the register window. Leaving out the assertions and cover points and
compiling at ``-O3`` saves little against the build of ``make sim``.


One-line faults
---------------

Ten one-line faults of the converter are in the table of ``make
mutants``. m32, m33 and m45 are caught by ``tb_asrc``, and m38 (the fire
condition of a rate generator in ``rdn_asrc_events``) by ``tb_asrc_gen``,
which starts all four generators, stops them between two events and
compares every sample, because ``tb_asrc`` enables no generator. The
other six survive both simulators and are decided equivalent by their
proofs, which ``make mutants`` runs: m35 and m37 by the equivalence
passes of the proof tool on wrapped lanes (the head of each proof file
says how), and m34, m36, m46 and m47 by k-induction of a miter from reset
(Redondo-DSP Formal Proofs, section Faults proved equivalent, for m34,
m46 and m47).

m36 changes the reset value of the flag that sends a cleared channel on to
its history step. Every path into the clearing writes the flag first. Its
miter asks every output and internal register of the sequencer to match,
and the flag to match in the clearing state. It follows the sequencer's
record of 330 bits and compares the half-band write ports, which an
earlier form of it left unconnected.

m34 was first drawn on the reset of the processor's register that held
the emission start of the transposed form. That register left the design
when the processor was split, and the row left the table with it, while
it was a known survivor, and m38 was drawn in its place. The row is back,
with the same fault on the reset of ``job_last_emit``, the register that
now carries the channel's last emission to the lane (Redondo-DSP Formal
Proofs, section Last emission of a job (m34)).

Open items
----------

* The latency of 1,000 cycles is not measured. The tests keep to the event
  spacing that it assumes.
* ``tb_asrc_evt`` overfills the queue with a burst of two cycles only, on
  a channel whose inputs are constant, because which event of a longer
  burst is dropped depends on the processing time, which the converter
  document does not fix.
* A channel reset is checked at the top level while its sample waits in
  its output FIFO for the rest of the frame, and in ``tb_asrc`` with random
  ready. A reset in the few cycles in which a whole frame is on offer at
  the endpoint is not arranged by any test.

End-to-end converter test
=========================

``dv/asrc_top/tb_asrc_top`` runs the sample-rate converter inside the whole
subsystem. The host boots the core over APB, and the program ``audio_asrc``
sets up the ports, the DMA and the converter through the register space.
From then on the program only hands buffers from one DMA channel to the
next. Audio from a codec on port 0 is converted by three channel groups to
three other rates. Groups 0 and 1 play on ports 1 and 2 at the ports' frame
rates, and group 2 writes DMEM at the rate of generator 0. Every sample
that the converter gives, that lands in DMEM and that leaves a port is
compared with the bit-exact model of ``dv/asrc``, which runs after the
simulation on a trace of everything that reached the converter.

Audio path
----------

The ports of the test are listed below. The codec bit clock runs at
24.576 MHz with 500 ps of jitter on each half period and is asynchronous to
``clk`` and ``mclk``. It also drives the bit clock inputs of the master
ports, which their serial sides do not use.

====  =====================================  ==========  ======================
Port  Mode and format                        Frame rate  Use
====  =====================================  ==========  ======================
0     slave, FSYNC one bit early, 16 slots   48 kHz      input and input events
      of 32 bits, RX slots 0 to 3 to                     of groups 0 to 2
      positions 0 to 3
1     master, BCLK ``mclk`` / 4, 12 slots    42.667 kHz  output and output
      of 24 bits, TX slots 0 to 3                        events of group 0
2     master, BCLK ``mclk`` / 2, 15 slots    51.2 kHz    output of group 1
      of 32 bits, TX slots 0 to 3
====  =====================================  ==========  ======================

The source codec plays a tone of 700 + 1,300 s Hz at -2 dBFS in slot s,
with the slot number in bits 7:0, which the converter must ignore. Group 0
converts from 48 kHz to 42.667 kHz in the transposed form, group 1 to
51.2 kHz and group 2 to 88.2 kHz in the direct form. Generator 0 runs with
``GEN_PERIOD`` = 1,044,898, a period of 4,081.63 cycles. Generators 1 and 2
run at the frame rate of port 2 (``GEN_PERIOD`` = 1,799,940, 7,031.02
cycles), generator 1 started 3,500 cycles after generator 2. Channel 5
therefore holds each of its samples for about half a period before
channels 4 and 6 complete the frame of group 1. The converter channels are
listed below.

=========  ======  =======  ================================================
Channel    IN_SRC  OUT_SRC  Operation
=========  ======  =======  ================================================
0 to 3     0       1        run for the whole test
4 and 6    0       5        run for the whole test
5          0       6        reset once 6 port 2 buffers are handed over,
                            released at 9, then acquires again
7          0       2        enabled and held in reset for the whole test
8 to 11    0       4        run for the whole test
=========  ======  =======  ================================================

Acquisition is shortened to lock after eight driving events inside
2^-8 sample (``LOCK_CFG`` = 0x0004_0808), with tracking gains 5 and 12
(``GAIN_CFG`` = 0x0C05_0602) and a ramp over 16 samples (``RAMP_CFG`` =
0x800). The DMA channels are listed below. Every buffer holds four frames
of four samples.

=======  ====  ======================  =========================================
Channel  Kind  Endpoint                Descriptors
=======  ====  ======================  =========================================
0        RX    port 0                  ring of eight, the last wrapping
1        TX    group 0 input (4)       ping-pong pair, buffers of channel 0
2        RX    group 0 output (4)      ring of eight
3        TX    port 1                  ping-pong pair, buffers of channel 2
4        TX    group 1 input (5)       ping-pong pair, buffers of channel 0
5        RX    group 1 output (5)      ring of eight
6        TX    port 2                  ping-pong pair, buffers of channel 5
7        TX    group 2 input (6)       ping-pong pair, buffers of channel 0
8        RX    group 2 output (6)      ring of eight, each buffer given back
                                       as soon as it is written back
=======  ====  ======================  =========================================

The program polls the descriptors of four links in a loop. A full buffer
of a producer ring is handed to its consumers by one 64-bit store of the
buffer address and word 1, so OWN never lands ahead of the address. The
buffer goes back to the producer when every consumer has written it back.
The first hand-off of each link waits for two full buffers, so no consumer
runs dry later. The converter's input FIFOs stay full, so the input
endpoints hold ``ready`` low for most of the run and the TX channels wait on
them.

The channel enables follow a change of port 0 ``RX_FRAMES``, which comes
shortly after a port 0 frame event. The TX channels to the groups start 400
cycles later, after the channels have cleared, because the specification
does not say whether a sample that reaches a group while one of its
channels clears goes to that channel. The reset of channel 5 is written
4,700 cycles after the DMA has moved a frame of group 1 (a change of DMA
channel 5 ``CH_FRAMES``), about 1,500 cycles after the channel's generator
2 event, while the sample of that event waits in its output FIFO for the
frame. The release is written 3,500 cycles after a change of
``RX_FRAMES``, so no input sample meets the clearing that follows. The
program then polls ``CH_CTRL`` of channel 5 until ``RESET`` reads 0 and
reads its ``CH_STATUS`` in the next access, which must answer without an
error in WAIT. The program ends when both output ports have played 24
buffers. It then checks that channels 0 to 6 and 8 to 11 read LOCKED and
that ``CH_STATUS`` of channel 7 answers with an error, and writes its
result word.

Model replay
------------

The testbench records at the ports of ``u_asrc`` every frame event with
its ``frame_time``, every register write that the converter acknowledges
without error, every sample taken on an input or output group and the
first cycle with the converter's ``rst_n`` high, each with its cycle. After the program's end trap and a drain of 60,000 cycles
it closes the trace and runs ``dv/asrc_top/asrc_replay.py`` with
``$system``. The replay feeds the model the events, writes and input
samples in the order of their cycles and writes the model's output frames,
which the testbench reads back. It exits non-zero on any difference, so a
mismatch fails the run in both simulators.

The replay takes the items of one cycle in the order register writes,
input samples, output samples, events. A write of ``CH_CTRL`` or
``ASRC_CTRL`` takes effect in the cycle the converter acknowledges it, an
input event is given the samples its group accepted in or before its
arrival cycle, and a channel that is not active gives zero at its position
from the cycle of the write, also inside a frame already on offer
(Sample-Rate Converter, sections Sources, Order and queue, and Sample FIFOs
and group endpoints). Each output sample is therefore decided in the cycle
the DMA takes it, and the model gives one outcome for every sample: the
first input event of channel 5 after its release finds its FIFO empty
exactly when no sample of the channel was accepted in or before its
arrival cycle.

The events of the generators do not appear at the ports of the converter.
The model makes them from the ``GEN_PERIOD`` and ``GEN_EN`` writes seen at
the converter: a generator enabled by a write reads the cycle count of the
write's acknowledge, and an event reaches the channel queues in the cycle
in which the count equals its time. The count, like the ports' frame
timestamps, is zero in the first cycle after the converter's own ``rst_n``
is released. That reset comes from the core-domain synchronizer, and the
testbench records its first cycle in the trace. In the runs below it is
trace cycle 2.

The replay fails the run on any differing sample, on an input sample taken
within 80 cycles after a channel was enabled or released (its clearing),
and when no channel was stopped while it held a sample for its group,
which the reset of channel 5 must do. The log gives the samples held at
each stop and the positions given zero.

Checks
------

The checks are listed below. The converter, data memory and port checks
each fail the run when they see fewer than 150 samples with sound in any
of groups 0 to 2.

======================  ======================================================
Check                   Rule
======================  ======================================================
converter output        every frame taken from groups 0 to 2 equals the
                        model's frame in data and parity, with zero at the
                        positions of channels that are not active
data memory             every word the DMA writes into the three output rings
                        lies at the next address in ring order and equals the
                        model's sample
ports 1 and 2           after leading silent frames, the frames of the played
                        buffers leave the port in order with slots 0 to 3
                        driven and equal the model's frames, and only silence
                        follows
group inputs            every non-silent input frame is the next codec frame
                        in slots 0 to 3, and silent frames, sent by the DMA
                        without a buffer, come only before the first one or
                        after the program's end
handshakes              input ``ready`` held inside a frame, ``last`` on the
                        fourth sample in both directions, output ``valid``
                        held and payload stable until taken, even parity and
                        bits 7:0 zero on the output
descriptors             DONE without DATA_ERR or AXI_ERR on the output rings
                        and port TX rings, no output frame dropped, no port
                        underrun after the first port descriptor
unused group            group 3 moves no frame
program                 channels 0 to 6 and 8 to 11 locked at the end,
                        exactly one register error answer, from channel 7
fault outputs           ``fault_uncorrectable`` stays low
======================  ======================================================

Results
-------

The runs with ``TB=asrc_top/tb_asrc_top`` and seed 1 are listed below.
The run takes about 980,000 cycles. The converter gives 112 frames on
group 0, 133 on group 1 and 230 on group 2, all equal to the model, and
the replay places 514 generator events. Channel 5 is stopped holding one
sample for its group, and 11 of its positions are given zero while it is
in reset. The checks see 400, 329 and 820 samples with sound at the
converter, 400, 314 and 820 in DMEM, and 336 and 218 on ports 1 and 2.
The CPU time is that of the simulator process, with the model replay, on
a machine that ran many other jobs.

====================================  ======  ===================================
Run                                   Result  Note
====================================  ======  ===================================
Verilator, from reset                 pass    45 s of CPU time
four-state, from reset                        not run on this design
four-state, random start                      not run on this design
====================================  ======  ===================================

Before the converter changes that this test checks, the replay found
1,152 differing samples on the earlier program (the form of group 0 and
the generator start), and that program never stopped a channel while it
held a sample. The present program was not run on that design.

``make asrc-top-long`` runs ``audio_asrc_long`` in Verilator, with 250
buffers played on each port (1,000 frames), outside ``make test``. It has
not been run on the present program and design.

Instruction cache collisions
============================

Three unit testbenches make a state write of a cache meet an access to the
same set in the cycles around it. Each takes its expected outcomes from the
order rules of the Redondo-DSP Fetch Unit and L1 Instruction Cache (section
Order of state writes and lookups) and the L2 Instruction Cache (sections
Line state updates and Invalidate walk), through a model of its own, and
drives only the ports of the unit.

L1 lookups against state writes
-------------------------------

``fetch/tb_l1_order`` drives ``rdn_l1i`` alone with an L2 model that answers
six cycles after a request or when the test releases it. Lines A and B fill
the two ways of set 5, so that a miss of a third line C takes A's way. Each
case resets the cache, makes one write in cycle t and plans one lookup with
F1 in t - 3 to t + 3 (from t - 1 for a claim, from t for a repair or a tag
error), either of the written line or of the line in the other way. The outcome of every planned lookup (not taken, dropped behind a
rewind, rewind, or a hit with its packet) is compared with the rules. The
cases are listed below.

==============  ===========================================  ===========================================
Write           Cycle t                                      Outcome required
==============  ===========================================  ===========================================
invalidate A    two cycles after the command is taken        A hits up to t - 2, is not taken in t - 1
                                                             (the command's tag read) and rewinds from
                                                             t on; B hits; A is requested once more
lock A          two cycles after the command is taken        every lookup hits; no lock request; after
                                                             a plain invalidate-all A still hits and C
                                                             fills the other way
claim by C      first cycle of C's request                   A is dropped in t - 1 and rewinds from t
                                                             on; B hits; C and A are each requested
                                                             once more
fill of C       second beat written, found from              C rewinds or is not taken before t, is not
                ``lk_ready``                                 taken in t and hits from t + 1 on; B hits
repair of A     F2 of the lookup that finds a flipped check  the lookup in t is dropped; A rewinds after
                bit                                          it with no second request; one check event,
                                                             one refetch, A and B read back
tag error       F2 of a lookup of A that finds one or two    the lookup in t is dropped; after a single
                flipped bits in the tag of way 0             error both lines hit from t + 1 on with no
                                                             request; after a double error one line is
                                                             requested again; one event, uncorrectable
                                                             only for two bits
==============  ===========================================  ===========================================

A lock of A is also sent with a miss of C looked up 3 cycles before to 3
cycles after the command, so that C's claim of A's way meets the lock. C
must be requested once, A must be preloaded at most once, and A must be
locked afterwards. In two more cases one tag bit of either way is flipped
after C's tag read and B is looked up with F1 in the cycle of C's claim.
B's lookup must get the claim's word by forwarding, so it must hit with no
tag event, and C and B must then read back with one request each. The test
fails unless every write met a lookup of each line with F1 in t + 1.

L2 accesses to one set
----------------------

``l2/tb_l2_set`` drives ``rdn_l2`` with ``rdn_axi_master`` against an AXI
memory that answers eight cycles after an address and can hold the last
beat of a line until a chosen cycle, an L1 model that checks every beat,
and the control window. Before each case the set is emptied by a forced
invalidate-all and filled with four lines, which leaves ways 0 to 3 in
order and the tree at zero whatever it held. The sources are an L1 demand,
a prefetch (armed by a demand hit on the line before), a lock walker
command (LOCK_L2), an invalidate by line (INV_RANGE) and a fill completion
(the held last beat of an earlier prefetch). Each source's stage A cycle
relative to its trigger is measured once on a quiet set against the
demand, by the AXI address of a miss, the first beat of a hit or the line
invalidate sent to L1.

Each pair of sources is run with the second one -4 to +4 cycles from the
first, in three forms: both on one line (a hit, a join or a cancel), on
different present lines, and on different missing lines. The model applies
the two in the order they reached stage A, the fill completions in the
order of their last beats, and then checks the AXI reads of every line of
the set and the line invalidates sent to L1 (evictions and the
invalidate's own). Three probes follow, each checked the same way: a new
line, whose eviction shows the victim, a hit on every line the model holds
and a second new line, and a plain invalidate-all after which only the
locked lines may hit. The demand and the prefetch never meet within four
cycles, because L1 has one request outstanding and a prefetch follows an L1
request, and the walker and the invalidate never meet, because the window
runs one command at a time. The pairs run are demand with walker,
invalidate and completion, prefetch with walker, invalidate and
completion, walker and invalidate with completion, and two completions.
The test fails unless every pair met in both orders at 1, 2 and 3 cycles
apart (two completions in one order). Refetch marks and pins are not among
the sources.

L2 invalidate walk
------------------

``l2/tb_l2_walk`` uses the same bench. The walk length is taken from the
``RDN_L1_CMD_INV_ALL`` that the walk queues in its last cycle in stage C,
and must be 515 cycles. A hit on a locked line, taken 1, 100, 300 and 510
cycles into the walk, must wait, be granted in the command's decision
cycle (cycle 514 of the walk) and return beat 0 in cycle 518. The first
request after reset, to a line of set 511, must be read from AXI after the
512 cycles of the clearing walk.

Twenty walks then run with a plain line, a locked line (LOCK_L2), a pinned
line (LOCK_L1) and a held prefetch fill in sets spread over the walk. A
demand of a plain line early or late in the walk is taken in the middle of
the walk or 513 to 518 cycles after it began, and the held fill ends its
last beat in the middle or at the same points. An access taken during the
walk must be granted in cycle 514, or in cycle 515 when the fill ended its
last beat during the walk, which is checked from the cycle of its AXI
read. Every access must miss and be read again, the fill must be answered and not installed, and after the
walk the other plain line must miss, the locked and pinned lines must hit
for a plain walk and miss for a forced one, and no lock may be reported
lost. One ``RDN_L1_CMD_INV_ALL`` must leave with the command's force.

Results
-------

The three testbenches were run on the present design, with seed 1, as
listed below.

==================  =========  ==============  ==================  ===============================
Testbench           Verilator  four-state      four-state, random  Cases
                                               start
==================  =========  ==============  ==================  ===============================
``tb_l1_order``     pass       pass            pass                85
``tb_l2_set``       pass       pass            pass                225, every pair in both orders
                                                                   at 1, 2 and 3 cycles
``tb_l2_walk``      pass       pass            pass                walk of 515 cycles, 20 walks
==================  =========  ==============  ==================  ===============================

Each test was also run in Verilator on a copy of the design with one
fault planted, and fails on each, as listed below. ``tb_l2_walk`` fails
on the design before the walk, where an INV_ALL took one cycle and reset
cleared the line state at once.

====================================================  ============  ======================================
Fault in the copy                                     Testbench     Failed at
====================================================  ============  ======================================
tag word written in F1 not forwarded to F2            tb_l1_order   lock against a miss one cycle before
                                                                    the command, lock of A lost
line state write of the cycle before not forwarded    tb_l2_set     two misses one cycle apart take one
to the read                                                         way (``reserved_not_valid``)
line state write not merged into stage B              tb_l2_set     the same
replacement tree not forwarded into stage B           tb_l2_set     demand hit and walker in consecutive
                                                                    cycles, wrong victim
walk clears locked and pinned lines when not forced   tb_l2_walk    first walk, a lock left on a line no
                                                                    longer held (``owned_held``)
====================================================  ============  ======================================

Formal proofs
=============

``make formal`` runs the SymbiYosys proofs of the four properties listed
below. The Redondo-DSP Formal Proofs document describes them with their
engines, depths, time limits and run times.

=============================================  =================================  ===============================
Property                                       Proof                              Status
=============================================  =================================  ===============================
Locked lines are never evicted or lost on      ``l1_lock`` on ``rdn_l1i``         unbounded, every property
refetch
Each fill response is delivered exactly once   ``l2_fill`` on ``rdn_l2``          unbounded, every property,
                                                                                  with stalls of the arbiter and
                                                                                  of stage C bounded to 5 cycles
                                                                                  and the wait of a finished read
                                                                                  bounded to 16 cycles
The asynchronous FIFOs neither drop nor        ``fifo`` on ``rdn_frame_fifo``     unbounded, any clock ratio
duplicate samples
Slot mapping survives resync                   ``slotmap`` on ``rdn_tdm_serial``  unbounded, full configuration
                                                                                  range, slave and master
=============================================  =================================  ===============================

The L1, L2 and FIFO proofs run at a reduced size, for the reasons given in
the Redondo-DSP Formal Proofs. The slot map proof runs at full size.
Each property also runs as concurrent SVA in a bound checker in the unit
testbenches ``fetch/tb_fetch``, ``fetch/tb_l1_race``, ``fetch/tb_l1_replace``,
``fetch/tb_l1_wrong_path``, ``l2/tb_l2`` and ``tdm/tb_tdm_port``, in both
simulators. The FIFO proof's checks of clean reads and good parity have no
simulation form, because ``tb_tdm_port`` damages stored samples on purpose.

Gate-level checks
=================

The netlist of ``make synth`` is simulated in the four-state simulator from
unknown register values, with the kit's cell models, the RAM macros' models
of ``rtl/common/macros`` and no timing. ``make gate`` runs both tests below,
and ``make gate-fir`` or ``make gate-reset`` runs one. Each synthesizes first
when the netlist is missing or older than the RTL. The runs are outside CI.

Tests
-----

``tb_top`` and ``tb_audio`` compare the commit trace of the core with the
ISS and read unit ports inside the design, which the netlist does not keep.
The gate-level tests therefore use the top-level ports alone.

``dv/gate/tb_gate_fir`` runs the 64-tap FIR program ``fir64`` on the whole
netlist. The ISS first runs the program alone to its end trap. The testbench
then boots the core over APB from the AXI memory model, as ``tb_top`` does,
polls the program's result word in the data memory over APB until the
program has ended, and compares the FIR output buffer (``0x5FF0`` to
``0x623F``, 148 words) read over APB with the ISS memory. The fault outputs
and the host interrupt must stay low. ``make sim4 TB=gate/tb_gate_fir`` runs
the same testbench on the RTL.

``dv/gate/tb_gate_reset`` starts the netlist with every register unknown,
holds ``rst_n`` and ``mclk_rst_n`` low for 64 core cycles with both clocks
running and every input idle, releases them, and samples the control
outputs on every falling core clock edge for 200 cycles. It names each of
the 22 outputs it checks: ``fault_correctable``, ``fault_uncorrectable``,
``irq_host``, ``s_apb_pready``, ``s_apb_pslverr``, ``m_axi_awvalid``,
``m_axi_wvalid``, ``m_axi_bready``, ``m_axi_arvalid``, ``m_axi_rready``, and
``tdm_bclk_oe``, ``tdm_fsync_oe`` and ``tdm_sdout_oe`` of each of the four
ports. An output that is unknown in any of these cycles fails the test.

Results
-------

The runs below used the netlist of ``make synth`` at commit 475516b
(438,794 cells), seed 1 and one simulator thread (``GATE_THREADS=1``), on
the machine shared with other jobs. The times are wall-clock times of
compile and run together, as the make targets print them.

====================  ======  ========  ==============================================
Target                Result  Time      Figures
====================  ======  ========  ==============================================
``make gate-fir``     pass    236 s     6,913 bundles in the ISS, data memory
                                        initialized at cycle 4,102, program ended
                                        within 8,032 cycles of the start, all 148
                                        words (64 of them nonzero) equal to the
                                        ISS, 13,328 cycles in all
``make gate-reset``   pass    15 s      22 of 22 outputs known in every cycle,
                                        every TDM output enable low at the end
====================  ======  ========  ==============================================

The same testbenches pass on the RTL with ``make sim4 TB=gate/tb_gate_fir``
(18 s) and ``make sim4 TB=gate/tb_gate_reset`` (3 s). Before the gate,
``tdm_sdout_oe`` of all four ports was unknown up to cycle 69 after the
release on the RTL and up to cycle 127 on the netlist, because the serial
side of a port is reset only through the port reset handshake once
``rst_n`` has risen and the divider clock reaches it.
