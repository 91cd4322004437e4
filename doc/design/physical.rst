Synthesis and layout
====================

The block is synthesized and laid out with the stock OpenROAD flow on the ASAP7 PDK at 533.33 MHz, a clock period of 1.875 ns. One flow configuration (``syn/config.mk``) and one constraint file (``syn/constraint.sdc``) serve the full design and every unit. Synthesis maps to the slow-corner cells, and every timing figure is taken at both the slow corner (WC) and the fast corner (BC). The full design is well over 40,000 cells, so it is synthesized and timed whole, and laid out unit by unit. The downconverter, the phase demodulator and the pulse compressor are each past 40,000 cells too, and they are laid out in reduced form (see Reduced layouts).

Running the flow
----------------

The flow is found through ``FLOW_HOME``. Every report goes under the build folder, never into the repository.

==========================================  ===============================================================
Command                                     Result
==========================================  ===============================================================
``make synth``                              Synthesis of ``jd_top`` and its timing at WC and BC
``make synth JD_DESIGN=jd_phase_demod``     The same for one unit, named by its module
``make pnr``                                Every unit in turn, from synthesis to the finished layout
``make pnr JD_DESIGN=jd_dc_hb1``            The layout of one unit or of one reduced layout
``make pnr-summary``                        One line per unit or reduced layout: routed, DRC count, slacks, cells
``make pnr-keep``                           A copy of the finished layouts' reports in ``syn/layouts``
``make gate-reset``                         The synthesized ``jd_top`` in Icarus, from an unknown state
``make gate-smoke``                         The synthesized ``jd_top`` in ``tb_top``, test ``top_smoke``
``make gate-e2e``                           Test ``top_e2e`` on the bench that ``make gate-smoke`` built
``make gate-chirp``                         Test ``chirp_smoke`` on the bench that ``make gate-smoke`` built
==========================================  ===============================================================

``JD_DESIGN`` can hold a list of names, which are run one after the other. A name is a module, run at full size, or one of the reduced layouts that ``syn/config.mk`` defines. ``NUM_CORES`` sets the threads of each OpenROAD step (4 by default). You can read the reports of a design in ``$(BUILD)/syn/<design>/reports/asap7/<design>/base``. The first lines of ``jd_timing_synth.txt`` (after synthesis), ``jd_timing_cts.txt`` (after the clock tree) and ``jd_timing_finish.txt`` (after routing) give the worst slack, the total negative slack and the number of failing endpoints for setup and hold at each corner. The worst register-to-register setup slack at WC follows, then the worst recovery and removal slack at each corner over the paths that end at an asynchronous set or clear pin, then the number of paths from an input straight to an output, and last the worst paths. The setup and hold lines leave recovery and removal out. In ``jd_timing_synth.txt`` the recovery and removal lines say that these checks are not timed at that stage (see Constraints). A netlist without any asynchronous set or clear pin has no reset release to time there, and its recovery and removal lines say "no asynchronous pins". This is the case of the spectral product, whose only reset register, the valid pipeline, feeds assertions alone and is removed by synthesis. Its ``rst_ni`` reaches no pin at all.

``make pnr`` runs the designs one after the other. When a flow step fails or a timing report is missing, the design is marked failed and the run goes on to the next one. At the end it prints the summary of ``make pnr-summary`` for the designs it ran, taken from the build folder alone, and fails if a design was marked failed or a row misses a check. ``make pnr`` therefore passes only if every layout it ran is routed, has no DRC violation and meets setup, hold, recovery and removal at both corners. ``make synth`` stops at the first error. The timing steps print STA-1140 warnings, because both corners read the fakeram libraries, and STA-1111 warnings, which the Checks not run section explains.

``make pnr-summary`` reads the route and finish metrics and ``jd_timing_finish.txt`` of every unit and fails when a report is missing, a line cannot be parsed, or a unit misses a check. Its recovery and removal columns give the worst slack of each check over both corners. A finish report without recovery and removal lines shows "not timed" in both columns and counts as missed, and a line below the table names the layout. A layout without asynchronous pins shows "no pins" in both columns, which is not a miss, and a line below the table names it too. It prints a row for every unit and reduced layout, and a unit without a finished layout gets a row that says so. A build folder does not outlive its machine, so ``make pnr-keep`` copies these reports, the finish and DRC reports and the synthesis statistics of each finished layout to ``syn/layouts/<design>``, with the SHA-1 and size of the routed databases in place of the databases themselves, and the copies are committed. ``make pnr-summary`` takes a unit's row from its build folder when that holds a routed layout and from the kept copy otherwise, and its last column says which. The source column gives the commit that the layout was started from, with ``+changes`` when the tree had local changes, as ``source_version.txt`` in the design's build folder records it. Its cell count is that of the finished layout without filler cells, so it includes tap cells, buffers and the macros. You can name units after the build folder when you call ``syn/pnr_summary.py`` yourself. The script looks for each unit in a folder of its own name, so layouts made in separate build folders can be summarized together through a folder of symbolic links to them.

Layout takes far longer than synthesis. The phase demodulator (40,715 cells) needed 1.0 GB in placement and more than 12 GB in detailed routing, so you should run layouts side by side only as far as the memory allows.

Flow settings
-------------

=========================  =========================================  ===================================================
Setting                    Value                                      Reason
=========================  =========================================  ===================================================
SYNTH_HDL_FRONTEND         slang                                      The RTL is SystemVerilog with packages and structs
SYNTH_ARGS                 ``-noabc``                                 Cells are mapped once, by the final ABC pass
SYNTH_MEMORY_MAX_BITS      4096                                       A larger array must be a macro
SYNTH_HIERARCHICAL         1                                          ABC maps each module on its own
ADDITIONAL_LEFS, _LIBS     fakeram7_256x256, fakeram_256x64,          The shapes of the RAM wrapper
                           fakeram_256x128, fakeram7_2048x39
CORNER                     WC                                         Synthesis maps to the slow cells
CORNERS                    WC, BC                                     Both corners are timed
CORE_UTILIZATION           40 %                                       Room for hold buffers and routing
                           8 % event queue, 15 % H memory and         The event queue's 1,680 pins must fit on the core's
                           output buffer, 20 % flags and forward      edge, and each tall macro must fit in its core
                           delay line, 25 % block former and
                           inverse delay line
PLACE_DENSITY              0.60
MACRO_PLACE_HALO           2 µm x 2 µm
HOLD_SLACK_MARGIN          20 ps, 35 ps for the matched filter        Routed wires come out faster than the estimate
                           at 8 taps                                  that hold repair works from
=========================  =========================================  ===================================================

Hold repair works from the wires that global routing estimates, and the wires extracted after detailed routing come out a few picoseconds faster. A fakeram macro needs 50 ps of hold on its data pins, more than the clock-to-output delay of a flip-flop at the fast corner, so the paths from a register straight to a macro data pin need hold buffers, and without a margin some of them missed by up to 5.5 ps at BC in earlier layouts (gauge filter) and by 0.7 ps with a margin of 20 ps (matched filter at 8 taps). A margin of 35 ps for the streamer made detailed placement fail to place an inserted buffer (DPL-0036), so the wider margin is kept for the one layout that needs it.

The corners are those of the PDK's libraries: WC is the SS library at 0.63 V and 100 °C, and BC is the FF library at 0.77 V and 25 °C. Note that the fakeram macros have one Liberty file, which is used at both corners.

Constraints
-----------

``core_clock`` is defined on ``clk_i`` with a period of 1,875 ps. Every input of a unit, ``rst_ni`` included, and every output has a maximum delay of 562.5 ps (30 % of the period) and a minimum delay of 93.75 ps (5 %). At the top level (``DESIGN_NAME`` is ``jd_top``) every input except ``rst_ni`` has them. These budgets hold because every unit registers its outputs, so a path between two units starts at a register.

Both input delays count from the clock pin of one flip-flop of the unit (``-reference_pin``, the first flip-flop that the timer lists), because in the full design the registers that drive a unit's inputs hang on the same clock tree. OpenSTA keeps one reference pin for each port and clock edge, so the maximum delay cannot count from the clock port while the minimum counts from the flip-flop. The output delays count from the clock port. Before clock tree synthesis the reference pin has no latency, so synthesis sees the plain budgets. After it, the launch at an input comes as late as the clock at that flip-flop, and the budgets stand for the partner's clock-to-output delay, its logic and the skew between the two leaves. Compared with the clock port as the reference, this makes hold and removal at the inputs easier and setup and recovery harder, by the clock latency at that flip-flop.

A unit's ``rst_ni`` carries the top level's synchronized reset. Each unit layout times its release at every asynchronous set and clear pin, as recovery against the maximum delay and as removal against the minimum delay, at both corners, and ``jd_timing_cts.txt`` and ``jd_timing_finish.txt`` give the worst slack of each. Synthesis, of a unit or of the whole design, does not time recovery and removal, because the reset net is not buffered before placement. At the top level ``rst_ni`` is a false path from the port, because it reaches only the reset synchronizer, whose release is asynchronous by design. The path from the synchronizer's flip-flops to the ``rst_ni`` of each unit is therefore timed by no run. The unit budgets are what that path must meet in the integration, and no layout of the top level exists to check it.

Layouts made before this rule counted both input delays from the clock port. That rule is stricter for hold at the inputs and more lenient for setup at the inputs, by the clock latency at the reference flip-flop, and its layouts needed hold buffers on the inputs to cover the clock insertion delay (about 225 ps at BC in the phase demodulator), most of which the full design would not need. Every layout in the layout table below counts them from a flip-flop.

Reduced layouts
---------------

Two units are past 40,000 cells after synthesis: the downconverter (192,505 cells in the whole-design run of the released RTL) and the phase demodulator (41,975). A finished layout adds 25 to 35 % to the synthesized count for buffers and tap cells. Both are therefore laid out in parts of under about 35,000 synthesized cells, with the same configuration and constraint file as every other unit. Each part has a name of its own, which you give to ``JD_DESIGN``. For a reduced layout, ``syn/config.mk`` maps the name to its module and to the module parameters that synthesis applies (``VERILOG_TOP_PARAMS``). The parameter defaults give the full-size RTL, so the design itself is unchanged. At the defaults, Yosys's equivalence checker showed the phase demodulator equal to its RTL from before the ``Stages`` parameter was added. The same check of the matched filter against its RTL from before ``Taps`` was stopped undecided after about 50 minutes with 289,375 of 294,222 points proven, so its default configuration rests on the sample-path and top-level runs, which pass.

=========================  ==============  ==========  ===================================================
Layout (``JD_DESIGN``)     Module          Parameters  Part of the unit
=========================  ==============  ==========  ===================================================
``jd_dc_mixer``            jd_dc_mixer                 Downconverter mixer, full size
``jd_dc_hb1``              jd_dc_hb1                   First half-band filter, full size
``jd_dc_hb2``              jd_dc_hb2                   Second half-band filter, full size
``jd_dc_mf_8taps``         jd_dc_mf        Taps = 8    Matched filter with 8 of its 32 taps
``jd_phase_demod_1stage``  jd_phase_demod  Stages = 1  Phase demodulator with 1 of its 8 CORDIC stages
=========================  ==============  ==========  ===================================================

``make pnr`` without ``JD_DESIGN`` runs these five in place of the two units, and ``make pnr-summary`` reports them under the same names. ``make lint`` also lints the two reduced configurations, each as the top module. Neither reduced configuration is part of a simulation. The pulse compressor's layouts are listed in their own section below.

Downconverter
~~~~~~~~~~~~~

The downconverter is laid out as its four sub-modules. They form a straight pipeline and each of them registers its outputs, so the port budgets of the constraints hold at every boundary between them, as they do between units. Without the matched filter, the other three sub-modules still had about 55,600 cells in an earlier whole-design synthesis, so no reduced configuration of the downconverter in one piece would stay under 40,000 cells. The mixer and the two half-band filters are laid out at full size.

In an earlier whole-design synthesis the matched filter had 134,743 cells, of which 106,368 were its 64 multipliers (two parts, I and Q, of 32 taps). It is laid out with ``Taps = 8``. Every tap that remains has the full-size multiplier, operand select, delay-line and coefficient registers. The rounding, the output stage and the coefficient memory are unchanged, and the memory is the same ``fakeram_256x64`` macro with the set and phase in the same address bits. The adder tree keeps its 34-bit products, its four-input first stage and its 38-bit sum. The path from a multiplier's product register through the first stage of the tree, which is the worst setup path of the matched filter, is therefore present with the same logic.

The reduced filter differs from the full one as follows:

* The adder tree has three register stages instead of five. Its second stage adds two nodes instead of four, and fewer stages pass the root through, so the filter's latency is two cycles shorter. The four-input add at 38 bits of the full tree's second stage is not in the layout.
* The select, bank swap and delay-line enable nets, which reach every tap, drive a quarter of their full-size load. Their buffer trees are shallower than in the full filter.
* A coefficient write to tap 8 or above lands in the word of a lower tap. The reduced filter is for layout only.

Phase demodulator
~~~~~~~~~~~~~~~~~

The phase demodulator has one sub-module, its CORDIC (8,787 of the 41,920 cells in the first whole-design run), and the rest is one pipeline. Splitting that pipeline into modules would put port budgets on paths that run from register to register inside the unit, for example from the CORDIC output to the gain multiplier, which is the unit's worst setup path. It is therefore laid out whole, with ``Stages = 1``.

The eight CORDIC stages are copies of one stage that differ only in their shift amounts and angle constants, so the stage that remains has the same logic as each of them, apart from its constants. The side store parks the fields of each bin from the record meet to the fade decision, which takes 13 cycles plus two for each CORDIC stage, at up to one bin every other cycle. Its depth follows from the parameter: 16 entries at full size and 8 with one stage. The reduced layout keeps the store's word width, write decode and read multiplexer with half the entries. The multipliers, the normalization, the gain scaling, the threshold compare and the output stage are unchanged.

With one stage the angle comes from two micro-rotations while the gain correction assumes sixteen, so the reduced demodulator's phase, magnitude and latency differ from the specification. It is for layout only.

Pulse compressor
~~~~~~~~~~~~~~~~

The pulse compressor is laid out as its sub-modules, which ``make pnr`` runs after the other units. Each sub-module registers its outputs, so the port budgets hold at every boundary between them. The compressor's own logic in ``jd_pulse_compress`` (the enable, the cycle counter, the block settings queue and the gate-mode multiplexer) is small and is not laid out on its own.

=========================  ================  ========================================  ==========================================
Layout (``JD_DESIGN``)     Module            Parameters                                Part of the unit
=========================  ================  ========================================  ==========================================
``jd_pc_blocks``           jd_pc_blocks                                                Input staging, input memory and feed
``jd_pc_hmem``             jd_pc_hmem                                                  The two H sets
``jd_pc_product``          jd_pc_product                                               Spectral product of one channel
``jd_pc_outbuf``           jd_pc_outbuf                                                Rounding and output buffer
``jd_pc_flags``            jd_pc_flags                                                 Window flags and flag ring
``jd_pc_events``           jd_pc_events                                                Pulse events, output sequencer, busy, idle
``jd_pc_output``           jd_pc_output                                                Output register
``jd_pc_fft_16``           jd_pc_fft         Length = 16                               Forward engine at 16 of its 1,024 points
``jd_pc_ifft_16``          jd_pc_fft         Length = 16, Inverse = 1, InWidth = 36,   Inverse engine at 16 of its 1,024 points
                                             OutWidth = 46, FracBits = 12
``jd_pc_ifft_rotate``      jd_pc_fft_rotate  Length = Period = 1,024, Inverse = 1,     Last rotation of the inverse engine,
                                             InWidth = OutWidth = 44, Shift = 22       full size
``jd_pc_fft_rotate_last``  jd_pc_fft_rotate  Length = 1,024, Period = 16,              Last rotation of the forward engine,
                                             InWidth = OutWidth = 30, Shift = 22       full size
``jd_pc_fft_line_512``     jd_pc_fft_stage   Delay = 512, InWidth = 15                 First butterfly of the forward engine with
                                                                                       its delay line in a fakeram_256x64
``jd_pc_ifft_line_512``    jd_pc_fft_stage   Delay = 512, InWidth = 45, Rotate = 1,    Last butterfly of the inverse engine with
                                             RotateBit = 8, Inverse = 1                its delay line in a fakeram7_256x256
=========================  ================  ========================================  ==========================================

Three parts are past 40,000 cells on their own (see Synthesis of the compressor's modules below): the forward engine (118,953 cells at 1,024 points and 47,027 at 64), the inverse engine (156,478 at 1,024 and 84,969 at 64) and the spectral multiply ``jd_pc_spec`` (40,387). Each rotation holds four multipliers, of 2,200 to 3,400 cells each in the forward engine at 64 points and of 4,600 to 5,400 in the inverse engine at 1,024. An engine therefore stays under 40,000 cells only at 16 points, where it has one rotation.

The engines at 16 points keep the stage and rotation modules of the full engines. ``jd_pc_ifft_16`` has the inverse engine's first butterfly, with its delay of 1 and its 37-bit add in one cycle, the split butterflies of delays 2, 4 and 8, a rotation of 38-bit parts and the flop delay lines. ``jd_pc_fft_16`` has the forward engine's first rotation, from 17 to 24 bits, and butterflies of 16 to 26 bits. At 16 points the word widths, twiddle periods and latency differ from the full engines, so the reduced engines are for layout only. Their delay lines are all in flops. The rotations grow with their words, and the widest of each engine is laid out alone at full size: the inverse engine's last, with 44-bit parts, the 36-bit high add and the twiddle table of period 1,024, as ``jd_pc_ifft_rotate``, and the forward engine's last, with 30-bit parts, as ``jd_pc_fft_rotate_last``. The forward engine's other rotations of 26 and 28 bits are the same module with narrower words and are not laid out.

A delay line of more than 4,096 bits packs two samples per word of a RAM macro. The forward engine's first butterfly, with 511 samples of 32 bits in a ``fakeram_256x64``, and the inverse engine's last, with its split 46-bit add and 510 samples of 92 bits in a ``fakeram7_256x256``, are laid out at full size as ``jd_pc_fft_line_512`` and ``jd_pc_ifft_line_512``. The other macro delay lines (the forward engine's at delays 256 and 128 in ``fakeram_256x128`` macros and the inverse engine's at 64 to 256) are the same module with other depths and widths and are not laid out.

``jd_pc_spec`` holds two copies of ``jd_pc_product``, one per channel, beside the H addressing, the X delay and the block settings (about 1,100 cells together). Only ``jd_pc_product`` is laid out, so those parts of ``jd_pc_spec`` are in no layout.

``make lint`` lints the forward engine at 16 and 64 points, the inverse engine at 16, both rotations and both butterfly stages, each as the top module. The forward and inverse engines at 64 and 1,024 points are simulated in the FFT testbench, while the configurations at 16 points and the rotations and stages alone are not simulated.

Results
-------

Synthesis of the whole design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` keeps the hierarchy (``SYNTH_HIERARCHICAL``), so ABC maps each module on its own. Mapping the flattened design had not finished after 50 minutes, most of it in the matched filter's 64 multipliers. The timing is taken on the synthesized netlist with an ideal clock, without wire parasitics and without recovery and removal checks, so it is an early figure and not a sign-off result. Slacks are in picoseconds, and a negative slack fails.

The run of ``make synth`` on the current RTL, with the compressor, took 66 min of synthesis and 70 s of timing on two threads beside a layout and simulations, at a peak of 2.4 GB in synthesis and 3.7 GB in timing. It has 1,034,259 cells and 194,116 um2. The 2,618 endpoints that fail hold at BC, with -4,684.4 ps in all, have the same count and total as in an earlier run of the release, in which a listing of the failing endpoints showed every one a ``wd_in`` pin of a macro. The endpoints of this run were not listed.

=========  ===========  ===================
Check      Worst slack  Failing endpoints
=========  ===========  ===================
WC setup   +174.8 ps    0
WC hold    +47.9 ps     0
BC setup   +1,021.8 ps  0
BC hold    -1.9 ps      2,618
=========  ===========  ===================

The worst setup path of the current RTL starts at the carry of the scheduler's countdown (``u_countdown.value_carry_o``). In the release's own run the worst paths ended at the scheduler's grid index (``index_q``) and launch offset (``desc_offset_q``). The release needed three runs. The first, on the RTL before the compressor took its cycle parity from the capture, missed WC setup by 12.2 ps at bits 31 and 32 of the scheduler's ``step1_check_q``, on a path from ``arm_count_q`` through the step notice and a carry chain, which the scheduler alone had met by 149.7 ps. The choice between the held and the fresh step notice was moved behind the first-stage adds. The second run then missed by 24.4 ps at two seconds bits of ``launch_desc_o``, from ``desc_ns_q`` through the comparison with one second into the seconds increment, so the descriptor now registers the sum less one second in the nanosecond stage (see Timing design). After the third run the descriptor's nanosecond register lost its top bit, which nothing read any more and which the third run's netlist does not contain, so that netlist is the release's logic. Both changes passed every scheduler and time base run. In the first run every failing hold endpoint was listed from the synthesized database, and every one was a ``wd_in`` pin of a macro, as in release 1.0. The later runs fail hold on the same number of endpoints with the same total of -4,684.4 ps, but their endpoints were not listed.

==============================  ========
Unit                            Cells
==============================  ========
jd_pulse_compress               603,401
jd_dc_mf                        143,201
jd_phase_demod                  41,646
jd_state_streamer               37,824
jd_control                      28,987
jd_chirp_gen                    23,935
jd_dc_mixer                     23,063
jd_pulse_scheduler              22,282
jd_pps_servo                    21,758
jd_dc_hb2                       21,487
jd_time_base                    18,742
jd_dc_hb1                       13,957
jd_gauge_filter                 12,301
jd_trace_packer                 10,876
jd_adc_capture                  10,821
top level and wrappers          633
==============================  ========

The compressor's cells split into the inverse engines (157,007 and 156,977), the forward engines (119,495 and 119,453), the spectral products (19,620 each), the block former (3,440), the output buffer (2,716), the event queue (1,623), the flags (718) and its own logic (2,730). The counts are summed over the netlist's module hierarchy.

The run of ``make synth`` on release 1.0, with the constraints described above, took 22 min 39 s on two threads beside a layout, at a peak of 2.0 GB. It has 386,844 cells, including 7 macros. An earlier run of the same RTL under the earlier input hold rule gave the same cell count and slacks.

=========  ===========  ===================
Check      Worst slack  Failing endpoints
=========  ===========  ===================
WC setup   +215.2 ps    0
WC hold    +47.9 ps     0
BC setup   +1,046.5 ps  0
BC hold    -1.9 ps      304
=========  ===========  ===================

The worst WC setup path runs from the scheduler's countdown to its grid index register. The 304 failing endpoints were listed from the synthesized database with the same corners and constraints, and every one is a ``wd_in`` data pin of a fakeram macro: 256 of the streamer's write buffer (``fakeram7_256x256``) and 48 of the gauge filter's delay line (``fakeram_256x64``). They are left to the hold repair of the layout, which fixed those of the gauge filter in its second layout. The cell counts per unit are from ``synth_stat.txt``. The second of the earlier runs, with the same downconverter RTL, gave it 1,385 fewer cells, so the mapping is not exactly repeatable from run to run.

==================  =======
Unit                Cells
==================  =======
jd_downconverter    192,505
jd_phase_demod      41,975
jd_state_streamer   37,750
jd_control          21,858
jd_pps_servo        21,695
jd_pulse_scheduler  19,068
jd_time_base        18,019
jd_gauge_filter     12,338
jd_adc_capture      10,677
jd_trace_packer     10,444
top level           515
==================  =======

The downconverter's cells split into the matched filter (135,418), the mixer with its sine tables (22,387), the second half-band (20,616) and the first half-band (14,084).

Layouts of the units
~~~~~~~~~~~~~~~~~~~~

The table gives the layout of every unit and reduced layout that ``make pnr`` runs, on the current RTL and constraints, with the release of ``rst_ni`` timed as recovery and removal. Its slack, cell, macro, source and result columns are the output of ``make pnr-summary`` from the reports that ``make pnr-keep`` copied to ``syn/layouts``, and the time and memory columns are from the runs. Slacks are in picoseconds, with propagated clocks and extracted parasitics, and recovery and removal are the worst slack of each check over both corners.

=====================  ===  ========  =======  ========  =======  ========  =======  ======  ======  ===============  ============  ============  ======
Layout                 DRC  WC setup  WC hold  BC setup  BC hold  Recovery  Removal  Cells   Macros  Source           Time (min)    Peak (GB)     Result
=====================  ===  ========  =======  ========  =======  ========  =======  ======  ======  ===============  ============  ============  ======
jd_adc_capture         0    +305.6    +63.4    +846.2    +27.1    +884.7    +90.9    11,673  0       101b636          50            4.0           met
jd_dc_mixer            0    +190.7    +59.4    +802.0    +25.8    +966.4    +85.5    23,519  0       8a65764          84            7.6           met
jd_dc_hb1              0    +263.8    +52.1    +884.6    +17.4    +1,001.1  +87.1    13,952  0       8a65764          36            5.0           met
jd_dc_hb2              0    +81.9     +54.0    +753.6    +24.2    +1,007.2  +74.2    22,785  0       8a65764          59            7.6           met
jd_dc_mf_8taps         0    +609.0    +50.3    +942.3    +5.0     +909.4    +119.0   40,100  1       101b636          not recorded  11.6          met
jd_phase_demod_1stage  0    +387.2    +51.1    +1,098.2  +13.7    +734.1    +97.6    32,196  0       101b636          not recorded  9.2           met
jd_state_streamer      0    +125.3    +57.1    +724.2    +22.0    +675.6    +98.7    46,692  4       0e302c5          109           19.6          met
jd_gauge_filter        0    +687.0    +54.7    +1,021.0  +11.1    +823.4    +112.5   14,419  1       8a65764          49            5.1           met
jd_trace_packer        0    +197.9    +77.6    +784.3    +11.3    +1,041.6  +91.6    12,794  1       8a65764          52            5.6           met
jd_time_base           0    +78.8     +58.9    +751.9    +28.3    +761.2    +131.8   22,406  0       8a65764          62            6.8           met
jd_pps_servo           0    +512.1    +52.8    +932.6    +20.2    +732.8    +83.9    24,459  0       8a65764          58            7.1           met
jd_pulse_scheduler     0    +42.1     +53.0    +720.4    +20.9    +725.7    +101.7   26,962  0       8a65764          71            7.9           met
jd_control             0    +412.4    +62.4    +878.2    +25.5    +674.4    +124.5   36,199  0       8a65764          129           10.4          met
jd_chirp_gen           0    +622.5    +62.1    +983.1    +29.8    +1,003.9  +92.2    23,455  0       8a65764          61            7.3           met
jd_pc_fft_16           0    +471.7    +82.3    +910.1    +37.9    +1,032.9  +96.3    18,928  0       8a65764          43            5.6           met
jd_pc_ifft_16          0    +281.8    +83.7    +801.8    +37.8    +1,053.7  +82.3    36,782  0       4a526fb+changes  71            10.5          met
jd_pc_ifft_rotate      0    +607.8    +82.5    +951.1    +37.0    +1,244.3  +87.0    28,304  0       8a65764          72            8.4           met
jd_pc_blocks           0    +647.6    +67.8    +1,010.7  +11.0    +1,065.7  +76.4    5,704   1       101b636          not recorded  not recorded  met
jd_pc_hmem             0    +792.7    +104.5   +1,037.6  +65.8    +1,120.9  +82.1    4,778   2       8a65764          23            5.1           met
jd_pc_product          0    +427.8    +100.8   +879.4    +49.5    no pins   no pins  20,275  0       101b636          61            6.3           met
jd_pc_outbuf           0    +671.7    +70.7    +997.9    +10.2    +1,162.1  +85.9    4,590   1       8a65764          17            2.6           met
jd_pc_flags            0    +752.1    +85.6    +1,045.7  +16.9    +1,143.0  +98.8    1,491   1       8a65764          10            1.7           met
jd_pc_events           0    +170.1    +89.7    +481.0    +40.4    +1,003.1  +95.8    2,630   0       101b636          not recorded  not recorded  met
jd_pc_output           0    +849.4    +86.5    +1,081.0  +39.7    +996.9    +77.6    1,456   0       8a65764          6             1.3           met
jd_pc_fft_rotate_last  0    +602.8    +81.8    +972.4    +36.8    +1,270.2  +86.3    18,021  0       8a65764          36            5.4           met
jd_pc_fft_line_512     0    +667.6    +74.1    +1,017.1  +11.7    +1,249.1  +93.1    2,444   1       3f2dd76          not recorded  not recorded  met
jd_pc_ifft_line_512    0    +383.4    +83.8    +887.4    +15.0    +1,134.4  +99.9    6,888   1       3f2dd76          not recorded  not recorded  met
=====================  ===  ========  =======  ========  =======  ========  =======  ======  ======  ===============  ============  ============  ======

Every layout in the table was made by ``make pnr BUILD=<folder> JD_DESIGN=<layout>`` in a build folder of its own, on two or three threads (``NUM_CORES``) with up to four layouts side by side on a machine of 8 cores and 24 GB, and the state streamer on four threads beside the whole-design synthesis. The times are therefore those of a loaded machine and not of one layout alone. Time is the wall-clock time of the command and peak memory the largest resident set of any of its steps, both as GNU time (``time -v``) gives them, and "not recorded" marks the runs for which they were not noted. No layout missed a check, and no setting was changed for any of them.

The source column names the commit that each layout was started from. The RTL and ``syn/constraint.sdc`` are the same at every commit in it as at the current one, and ``syn/config.mk`` differs only by the settings of the layouts added since. The flow script differs only in the list of layouts, in the reports of a netlist without asynchronous pins, in going on after a failed design and in the source version, which leave the flow steps and the timing of a netlist with asynchronous pins as they were. The ``+changes`` of the inverse engine at 16 points marks its build folder, which lay inside the checkout and is the only change that its ``source_version.txt`` lists. The flow now leaves its own output folder out of the source version. A layout made again from an unchanged design gives the same reports and a routed database of the same SHA-1, as the control unit, the time base, the forward engine at 16 points, the output buffer, the flags and the output stage did at two commits each.

The state streamer (19.6 GB) was not laid out again after these changes of the flow script, and the inverse engine at 16 points was not laid out again from a clean tree.

A design that fails in a flow step does not stop ``make pnr``. A run of ``make pnr JD_DESIGN="jd_no_such_unit jd_pc_output"`` marked the first design failed in synthesis, laid out the second, printed the summary row of the second and failed at the end, naming the first.

Synthesis of the reduced layouts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each part of the downconverter and the phase demodulator in the layout list was synthesized alone on the released RTL with ``make synth JD_DESIGN=<layout>``, and timed as the whole design above. The full-size matched filter and phase demodulator were run the same way for comparison. The last column names the start and end of the worst WC setup path.

============================  =======  ==========  ================  ========  =======  ========  =======  =============  ==========================================
Layout                        Cells    Area (µm²)  Macros            WC setup  WC hold  BC setup  BC hold  WC reg to reg  Worst WC setup path
============================  =======  ==========  ================  ========  =======  ========  =======  =============  ==========================================
jd_dc_mixer                   22,241   2,824                         582.5     67.2     969.7     30.8     1,068.1        ``adc_i`` input to the sine table index
jd_dc_hb1                     13,146   2,067                         371.2     67.2     912.2     30.8     371.2          Pre-add register to the signed-digit sum
jd_dc_hb2                     21,403   3,509                         188.9     67.2     780.9     30.8     447.8          ``x_i`` input to the pre-add register
jd_dc_mf_8taps                34,936   5,526       1 fakeram_256x64  949.8     58.5     1,166.5   2.4      949.8          Multiplier product to the first tree stage
jd_dc_mf (full size)          135,254  19,524      1 fakeram_256x64  713.3     58.5     1,170.0   2.4      713.3          Multiplier product to the first tree stage
jd_phase_demod_1stage         28,042   3,914                         579.2     67.2     1,232.8   30.8     579.2          CORDIC output to the gain multiplier
jd_phase_demod (full size)    41,372   5,676                         626.7     67.2     1,228.1   30.8     626.7          CORDIC output to the gain multiplier
============================  =======  ==========  ================  ========  =======  ========  =======  =============  ==========================================

Every part meets both corners before placement, and each reduced layout has the same worst path as its full-size unit. In the matched filter that path has 236 ps more slack at 8 taps than at 32. The logic of the four-input add is the same in both. The difference most likely comes from synthesis, which maps the add to a shorter chain of cells (18 against 22) in the smaller module, so the reduced layout is optimistic on this path. The worst path of the second half-band filter starts at its ``x_i`` input, where the 562.5 ps input budget leaves the pre-add +188.9 ps. Inside the downconverter the same pre-add is fed from a register of the first half-band filter. The written constraints of each run (``1_synth.sdc``) give every input except ``clk_i`` and ``rst_ni`` and every output both a minimum and a maximum delay. This was read from the files once, and no make target checks it.

Synthesis of the compressor's modules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each row was measured with ``make synth JD_DESIGN=<run>`` on two threads (``NUM_CORES=2``), on the RTL of this release, and timed as the whole design above. The failing endpoints are given in parentheses. The last column names the start and end of the worst WC setup path, which is a port budget in every run but the rotation alone. The inverse engine and the spectral multiply had not been synthesized before. An earlier run of the forward engine, on earlier RTL, is given in the FFT engine chapter.

======================  =======  ==========  ===================  ========  =============  ==========  ==========================================
Run (``JD_DESIGN``)     Cells    Area (µm²)  Macros               WC setup  WC reg to reg  BC hold     Worst WC setup path
======================  =======  ==========  ===================  ========  =============  ==========  ==========================================
jd_pc_ifft              156,478  32,192      4 fakeram7_256x256   643.3     942.4          -1.9 (712)  ``valid_i`` input to a delay-line address
jd_pc_ifft_64           84,969   11,574                           719.8     797.6          36.3        ``valid_i`` input to a delay-line register
jd_pc_ifft_16           36,359   4,870                            830.5     990.1          37.5        ``valid_i`` input to a butterfly's low add
jd_pc_ifft_rotate       28,001   3,615                            941.0     941.0          36.8        Carry-save pair to the multiplier's low add
jd_pc_fft               118,953  19,104      1 fakeram_256x64,    678.1     938.9          -1.9 (232)  ``valid_i`` input to a delay-line register
                                             2 fakeram_256x128
jd_pc_fft_64            47,027   6,176                            620.9     1,015.9        36.7        ``valid_i`` input to a delay-line register
jd_pc_fft_16            18,577   2,405                            808.1     1,059.5        37.5        ``valid_i`` input to a butterfly register
jd_pc_spec              40,387   5,368                            527.4     1,020.2        38.4        ``first_i`` input to ``last_read_o`` output
jd_pc_product           19,633   2,593                            722.4     1,050.5        48.9        ``coef_i`` input to a multiplier
jd_pc_blocks            3,493    3,255       1 fakeram7_256x256   823.9     1,186.7        -1.9 (240)  ``slot_i`` input to the staging word
jd_pc_hmem              365      6,764       2 fakeram7_2048x39   1,099.3   1,555.3        12.8        ``read_en_i`` input to an H macro
jd_pc_outbuf            2,690    1,816       1 fakeram_256x128    950.4     1,437.1        -1.9 (122)  ``en_i`` input to the buffer macro
jd_pc_flags             706      784         1 fakeram_256x64     928.3     1,408.9        -1.9 (64)   ``ring_idx_i`` input to a flag count
jd_pc_events            1,697    229                              497.2     927.0          39.5        ``ring_idx_i`` input to ``busy_o`` output
jd_pc_output            945      142                              1,112.1   1,571.2        39.5        ``en_i`` input to the output register
======================  =======  ==========  ===================  ========  =============  ==========  ==========================================

Cells include the macros, and areas include the macro area. No run fails setup at either corner, and no register-to-register path fails hold. Every failing endpoint, 1,370 in all, is a ``wd_in`` data pin of a fakeram macro at BC, driven straight from a register, as in the other units. They were listed from each synthesized database with the same corners and constraints and are left to the hold repair of the layout. In the inverse engine at 1,024 they are the 712 data bits of its four delay-line macros.

The inverse engine at 1,024 holds the three carry-propagate adds of more than 32 bits that the FFT engine page names. None of them is on a path near the worst. The worst WC setup path that ends in a register of the first butterfly, which adds 37 bits in one cycle around its feedback register, has 1,108.8 ps of slack, and it starts at the engine's run counter, not at the add. The worst path through the 36-bit high add of the last rotation's multiplier has 1,002.3 ps. The worst register-to-register path of the engine, at 942.4 ps, is in the second stage of that multiplier, from the carry-save pair through the merge to the low 32-bit add. These per-path slacks were read from the synthesized database with the same corners and constraints, grouped by the module of each endpoint. ``jd_pc_spec`` and ``jd_pc_events`` have 15 and 2 paths from an input straight to an output, which meet both budgets. In the RTL these outputs are the H read strobe, set and address, the block pop and the last-read flags of ``jd_pc_spec``, and the bin-0 term of ``comp_busy_o`` in ``jd_pc_events``.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

The checks take the netlist that ``make synth`` writes (``1_2_yosys.v``, the last netlist of synthesis, which the flow reads back into its database). The fakeram macros use the project's own simulation models. The netlist is simulated as it is, without timing.

``make gate-reset`` builds ``dv/gate/tb_gate_reset.sv`` around the netlist and the PDK's RVT cell models in Icarus, where every flip-flop and macro word starts unknown. It holds ``rst_ni`` low for 20 cycles and expects every VALID, ``pready_o``, ``launch_ser_o`` and ``pps_out_ser_o`` to be 0 from the first clock edge on. It then releases reset and checks after each of the next 400 cycles that no control output is unknown. The control outputs are ``pready_o``, ``pslverr_o``, every AXI4 VALID and READY that the block drives, ``m_axis_tvalid_o``, ``irq_o``, the three DAC pins, ``launch_ser_o`` and ``pps_out_ser_o``. Last, ``pready_o`` must be high. The check was also run on a copy of the netlist in which the reset synchronizer's two flip-flops had their reset input tied off, as a deliberate test fault, and it failed there with every control output unknown from the first cycle.

``make gate-smoke`` builds ``tb_top`` around the netlist in Verilator and runs ``top_smoke`` with the arguments of ``make test``. It starts from random initial state, as the RTL runs do. The bench names no signal inside ``jd_top``, so only the RTL file list, the time base's bound assertions and the coverage monitors are left out (``dv/builds/gate_top.f``). ``make gate-e2e`` runs ``top_e2e`` and ``make gate-chirp`` runs ``chirp_smoke``, each with the arguments of ``make test``, on the bench that ``make gate-smoke`` built, and both refuse to run when that bench was built from another netlist. Every test checks as it does on the RTL. ``top_e2e`` compares the traces, written records and phase steps of its pulses with the reference model. ``chirp_smoke`` sends four chirp-mode pulses of 1,024 bins with a 64-bin chirp and a strain tone through the compressor and compares every trace sample, header field, trailer count, written record and launch edge with the model. It and ``chirp_points`` are the shortest chirp-mode runs of ``dv/mk/chirp.mk`` (about 53,400 cycles each), and it compares more values, because every trace sample that ``chirp_points`` expects is the invalid code.

Verilator does not take the netlist with the PDK's Verilog cell models in reasonable time. It weighs the inlining of every cell instance against all other instances of the same cell, which for 385,816 instances had not finished after more than an hour. ``dv/gate/gate_inline.py`` therefore writes every cell instance in place as its function from the PDK's RVT liberty files at the typical corner, which Yosys reads. A gate becomes one continuous assignment per output, and a flip-flop one always block with the clock, asynchronous reset and set and the priority of its liberty model. No cell is left out or merged with another, and the design modules and the fakeram macros stay as they are. What Verilator builds is thus the synthesized netlist with the liberty cell functions written in, not the PDK's Verilog cell models. To show that the two agree, an Icarus bench compares every cell type of the netlist, in the form written into the netlist, with its PDK model before the build, with no difference allowed in four-state values. A gate gets every input word, and a flip-flop gets 4,000 random steps of clock, data, reset and set. The bench reports a deliberate test fault planted in a copy of the liberty cells, in an AND2 or in the asynchronous reset of a flip-flop. Verilator is a two-state simulator, so the unknown values of the PDK models are checked by ``make gate-reset`` only.

Up to release 1.0 a Yosys ``flatten`` wrote the cell functions into the netlist. It writes each function as a chain of two-input gates with a net between each pair, and on the 1,033,733-cell netlist of release 1.1 Verilator had reached 16 GB after 17 minutes with that form, before its C++ output, when the build was stopped. One expression per output halves Verilator's memory, and no Verilator option came near that. The table gives the peak resident memory of Verilator alone with the options of ``make gate-smoke`` (``-O1 --output-split 50000``), changed as each row says. The half-band rows build the second half-band filter (21,487 cells) of the same netlist alone, without the testbench, and the last two rows are the Verilator step of ``make gate-smoke`` on that netlist, the second run with the script's commands by hand. On the second netlist of release 1.1, ``make gate-smoke`` itself took 8.1 GB in that step.

=========================  ====================================  ======================  ===========  =================
Netlist form               Verilator options                     Design                  Peak memory  Time
=========================  ====================================  ======================  ===========  =================
Yosys ``flatten``          as ``make gate-smoke``                Second half-band        356 MB       20 s
Yosys ``flatten``          ``-fno-dfg``                          Second half-band        322 MB       17 s
Yosys ``flatten``          ``-O0``                               Second half-band        395 MB       19 s
Yosys ``flatten``          ``-O0 -fno-dfg``                      Second half-band        395 MB       20 s
Yosys ``flatten``          ``-fno-gate``                         Second half-band        356 MB       23 s
Yosys ``flatten``          ``--x-assign fast --x-initial fast``  Second half-band        356 MB       19 s
Yosys ``flatten``          ``--output-split 5000``               Second half-band        356 MB       19 s
One expression per output  as ``make gate-smoke``                Second half-band        188 MB       13 s
One expression per output  ``-fno-dfg``                          Second half-band        188 MB       11 s
Same, nets renamed short   as ``make gate-smoke``                Second half-band        184 MB       14 s
Yosys ``flatten``          as ``make gate-smoke``                ``tb_top`` and netlist  over 16 GB   stopped at 17 min
One expression per output  as ``make gate-smoke``                ``tb_top`` and netlist  8.1 GB       14 min 33 s
=========================  ====================================  ======================  ===========  =================

Verilator's memory hardly fell in the run after parsing, which alone took 4.9 GB of the 8.1 GB, so options that change later steps save little. Hierarchical Verilation (``--hierarchical`` with each multiplier and chirp lane of the chirp generator as a block) did not lower the peak either, because Verilator first parses the whole design in one process before it builds the blocks: 191 MB against 190 MB for the chirp generator alone. ``make gate-smoke`` therefore keeps its options and takes the netlist in the new form. The Verilator run writes about 1 GB of C++, which is compiled without optimization, file by file, after Verilator has exited, so that the two do not hold memory at the same time. ``JOBS`` sets the parallel compile jobs, and at ``JOBS=2`` the compile took 8 min 50 s at a peak of 1.5 GB for one compiler process.

===================  =============================  =====================================================================
Target               Netlist                        Result
===================  =============================  =====================================================================
``make gate-reset``  First whole-design synthesis   Passed, 0 errors in 20 + 400 cycles
``make gate-reset``  Second whole-design synthesis  Passed, 0 errors in 20 + 400 cycles
``make gate-smoke``  Second whole-design synthesis  Passed, 72 cell types equal to the PDK models, ``top_smoke`` passed
``make gate-e2e``    Second whole-design synthesis  Passed, 60,977 cycles, 6 traces, the same figures as on the RTL
``make gate-reset``  Release 1.0                    Passed, 0 errors in 20 + 400 cycles
``make gate-smoke``  Release 1.0                    Passed, 67 cell types equal to the PDK models, ``top_smoke`` passed
``make gate-e2e``    Release 1.0                    Passed, 60,977 cycles, 6 traces, the same figures as on the RTL
``make gate-reset``  Release 1.1, first synthesis   Passed, 0 errors in 20 + 400 cycles
``make gate-reset``  Release 1.1, second synthesis  Not run to the end. The Icarus build stopped at the 9 GB memory limit
``make gate-reset``  Release 1.1, third synthesis   Passed, 0 errors in 20 + 400 cycles
``make gate-smoke``  Release 1.1, third synthesis   Passed, 75 cell types equal to the PDK models, ``top_smoke`` passed
``make gate-e2e``    Release 1.1, third synthesis   Passed, 60,977 cycles, 6 traces, the same figures as on the RTL
``make gate-chirp``  Release 1.1, third synthesis   Passed, ``chirp_smoke`` with 53,421 cycles, 4 traces, the same figures as on the RTL
``make gate-reset``  Release 1.1, fourth synthesis  Passed, 0 errors in 20 + 400 cycles
``make gate-smoke``  Release 1.1, fourth synthesis  Passed, 75 cell types equal to the PDK models, ``top_smoke`` passed
``make gate-e2e``    Release 1.1, fourth synthesis  Passed, 60,977 cycles, 6 traces, the same figures as on the RTL
``make gate-chirp``  Release 1.1, fourth synthesis  Passed, ``chirp_smoke`` with 53,421 cycles, 4 traces, the same figures as on the RTL
``make gate-smoke``  Release 1.1, second synthesis  Passed, 75 cell types equal to the PDK models, ``top_smoke`` passed
``make gate-e2e``    Release 1.1, second synthesis  Passed, 60,977 cycles, 6 traces, the same figures as on the RTL
``make gate-chirp``  Release 1.1, second synthesis  Passed, ``chirp_smoke`` with 53,421 cycles, 4 traces, the same figures as on the RTL
===================  =============================  =====================================================================

The release 1.0 rows were run on the netlist of that release's ``make synth`` with its testbenches. ``make gate-reset`` took 3 min 33 s and ``make gate-smoke JOBS=2`` 16 min 49 s at a peak of 6.3 GB, beside a layout. In an earlier run of the same steps, Yosys took 2 min 33 s (4.0 GB), the cell comparison 16 s, Verilator 7 min 1 s (6.2 GB) and the C++ compile 6 min 21 s. ``top_smoke`` itself is short. It resets the block and runs 37 cycles of register accesses. It checks the ID, version and status registers after reset, an interrupt enable written and read back, and PSLVERR on a write to a read-only register, with the memory checker, scoreboard and stream parser at zero errors, but it sends no pulse through the sample path.

``top_e2e`` carries six pulses of 2,048 bins from the ADC samples through the memory to the trace stream. ``make gate-e2e`` took 5 min 11 s, and the trace summary and phase-step errors (RMS 0.1754 mrad, peak 1.3104 mrad) are those of the RTL run of ``make test``.

The release 1.1 rows were run with the testbenches of that release. The first synthesis is the release's first whole-design run of ``make synth`` (1,033,733 cells), on the RTL just before the compressor took its cycle parity from the capture. The second was made later on the RTL before the scheduler folded the launch descriptor's second one stage earlier, and its netlist has 1,033,577 standard cells of 75 types and 26 macros. On it, ``make gate-smoke JOBS=2`` passed in 23 min 32 s at a peak of 8.1 GB, beside a layout and another synthesis. Reading the liberty files, writing the cell functions into the netlist and the cell comparison took 13 s together, Verilator 12 min 36 s (8.1 GB, 1.0 GB of C++) and the C++ compile 10 min 52 s. ``make gate-e2e`` took 11 min 47 s and ``make gate-chirp`` 10 min 12 s, each below 100 MB and beside the other. The logs of ``top_e2e`` and ``chirp_smoke`` equal those of the RTL runs line for line, apart from Verilator's closing report, so the traces, records and phase-step errors (``top_e2e`` RMS 0.1754 mrad, peak 1.3104 mrad) are those of the RTL. ``chirp_points`` was also run on that bench before ``make gate-chirp`` took ``chirp_smoke``, and it passed in 10 min 8 s with the log of the RTL run (24 of 24 peaks on their own bin).

The third synthesis is of the release's RTL before the time base took each event operand's interval in the preload cycle and the streamer marked the pulse after a refused launch, and its netlist has 1,034,888 standard cells of 75 types. On it, ``make gate-reset`` passed in 5 min 22 s at a peak of 11.3 GB with no layout beside it. ``make gate-smoke JOBS=2`` passed in 27 min 41 s at a peak of 8.2 GB, ``make gate-e2e`` in 11 min 47 s and ``make gate-chirp`` in 8 min 47 s, beside two layouts. The logs of ``top_e2e`` and ``chirp_smoke`` on it equal those of the RTL runs line for line, apart from Verilator's closing report.

The fourth synthesis is of the release's current RTL, and its netlist has 1,034,233 standard cells of 75 types. On it, ``make gate-reset`` passed in 6 min 6 s beside a layout, with its peak memory not recorded. ``make gate-smoke JOBS=2`` passed in 28 min 0 s at a peak of 8.2 GB, ``make gate-e2e`` in 7 min 31 s and ``make gate-chirp`` in 6 min 31 s, beside a layout. The trace summaries, phase-step errors and chirp comparison of ``top_e2e`` and ``chirp_smoke`` on it are those of the RTL runs.

``make gate-reset`` on the second synthesis stopped in the Icarus build with an allocation failure at the 9 GB memory limit that it was given beside the layout, after 1 min 7 s. The same Icarus build of the second half-band alone with the PDK cell models took 269 MB for 21,487 cells, which scales to about 13 GB for the whole netlist, and the limit was on the address space, not on resident memory. The passing run on the first synthesis took 5 min 38 s.

On the first synthesis of release 1.1 the commands of ``syn/gate.sh`` were run one at a time with the netlist in the new form, before the targets were run on the second. Verilator took 14 min 33 s at 8.1 GB, the C++ compile 8 min 50 s at ``JOBS=2``, and ``top_smoke``, ``top_e2e`` (10 min 9 s) and ``chirp_points`` (8 min 52 s) passed with the logs of the RTL runs of the same tests.

Earlier runs
~~~~~~~~~~~~

The runs below were made on earlier versions of the RTL or stopped before they finished. They are kept because they give figures that the runs above do not, such as the slack of each unit before layout and the size of the full phase demodulator's layout.

Synthesis of each unit on early RTL
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every row was measured with ``make synth JD_DESIGN=<unit>`` on an early version of the RTL, before the failed-write map moved into a macro, the PPS servo loop was added and the time base, scheduler, packer and control were changed. No row is of the released RTL, whose cells per unit are given with the whole design above. The timing is taken as for the whole design, and the number of failing endpoints is given in parentheses. The last column is the worst WC setup slack between two registers, which leaves out the port budgets.

==================  ======  ==========  ==================  ========  =======  ========  ==========  =============
Unit                Cells   Area (µm²)  Macros              WC setup  WC hold  BC setup  BC hold     WC reg to reg
==================  ======  ==========  ==================  ========  =======  ========  ==========  =============
jd_adc_capture      10,000  1,267                           171.0     67.2     762.7     30.8        636.9
jd_phase_demod      40,715  5,610                           592.1     67.2     1,228.1   30.8        592.1
jd_state_streamer   59,969  16,827      3 fakeram7_256x256  693.3     47.9     1,017.3   -1.9 (256)  1,042.9
jd_gauge_filter     12,397  2,616       1 fakeram_256x64    815.7     48.3     1,077.5   -1.7 (48)   1,100.3
jd_trace_packer     9,499   4,079       1 fakeram7_256x256  850.3     75.5     1,094.4   10.3        1,190.9
jd_time_base        17,504  2,519                           433.7     67.2     1,008.1   30.8        433.7
jd_pps_servo        5,805   865                             548.7     67.2     1,037.2   30.8        548.7
jd_pulse_scheduler  17,535  2,625                           12.1      67.2     689.1     30.8        367.2
jd_control          18,732  2,694                           580.8     66.9     962.5     28.3        839.5
==================  ======  ==========  ==================  ========  =======  ========  ==========  =============

Cell counts include the macros, and areas include the macro area. No unit has a path from an input port straight to an output port.

The negative BC hold slacks of the gauge filter and the state streamer come from registers that drive the data pins of a fakeram macro directly (the gauge delay line and the streamer's write buffer in the five worst paths). The macro's Liberty hold time of 50 ps is longer than the clock-to-output delay of a fast-corner flip-flop with an ideal clock. The hold repair after clock tree synthesis is meant to fix such paths. The routed layouts of both meet hold at BC (Layouts of the units).

First whole-design runs
^^^^^^^^^^^^^^^^^^^^^^^

The first whole-design run took 133 min 20 s on two threads beside other jobs. It is of the RTL before this release's area changes to the time base, pulse scheduler, PPS servo and control and its fixes in the sample path and streamer. The timing is taken as for the released RTL.

=========  ===========  ===================
Check      Worst slack  Failing endpoints
=========  ===========  ===================
WC setup   +138.5 ps    0
WC hold    +47.8 ps     0
BC setup   +1,036.2 ps  0
BC hold    -1.9 ps      304
=========  ===========  ===================

The worst WC setup path between two registers is the same +138.5 ps path, and no path runs from an input straight to an output. The table below gives each unit's cells, including its macros, and the worst slack of the endpoints inside it. A WC setup slack of "over +400" means that no endpoint of the unit is below +400 ps.

==================  =======  ======  ====================================================  =======================
Unit                Cells    Macros  WC setup, worst (ps)                                  BC hold, worst (ps)
==================  =======  ======  ====================================================  =======================
jd_downconverter    206,065  1       +241.8 (matched filter multiplier to adder tree)      +2.4
jd_phase_demod      41,920           over +400                                             +30.8
jd_state_streamer   37,580   4       over +400                                             -1.9 on 256 endpoints
jd_pps_servo        28,009           +264.9 (integrator multiplier)                        +30.8
jd_time_base        23,655           over +400                                             +30.8
jd_control          22,129           over +400                                             +30.8
jd_pulse_scheduler  20,482           +138.5 (multiples to countdown)                       +30.8
jd_gauge_filter     12,665   1       over +400                                             -1.7 on 48 endpoints
jd_adc_capture      10,659           over +400                                             +30.8
jd_trace_packer     10,502   1       over +400                                             +10.3
top level           512
jd_top              414,178  7       +138.5                                                -1.9 on 304 endpoints
==================  =======  ======  ====================================================  =======================

The cell counts are from ``synth_stat.txt``. The per-unit slacks were read from the synthesized database with the same corners and constraints as ``jd_timing_synth.txt``, grouped by the hierarchy of each endpoint. Every failing endpoint is a data pin of a fakeram macro at the fast corner:

* In the state streamer, the write buffer register (``bwr_q``) drives the data pins of the write buffer macro directly, at -1.9 ps on all 256 bits.
* In the gauge filter, the delayed phase and step registers (``phase2_q``, ``step2_q``) drive the data pins of the delay line macro, at down to -1.7 ps on 48 bits.

As the Flow settings section describes, the macro's hold time is longer than the clock-to-output delay of a fast-corner flip-flop under an ideal clock. These paths are left to the hold repair after clock tree synthesis. In the routed trace packer, whose FIFO macro is also driven straight from registers, no endpoint fails hold at either corner.

A second run, after the area changes, had 385,816 cells, a WC setup slack of +153.9 ps and the same hold slacks as the run of the released RTL.

Layout of the full phase demodulator
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The full phase demodulator was run with ``make pnr JD_DESIGN=jd_phase_demod`` on four threads, before it was given its reduced layout. It reached detailed routing, which was stopped before it completed, so the layout has no routed result, no router DRC count and no timing after routing.

==================  ====================================================================  ========  ===========
Stage               Result                                                                Time      Peak memory
==================  ====================================================================  ========  ===========
Synthesis           40,715 cells                                                          5.6 min   0.4 GB
Floorplan           Core of 13,998 µm² at 40 % utilization                                2.3 min   0.5 GB
Placement           42,638 cells, 41 % utilization                                        18.6 min  1.0 GB
Clock tree          46,034 cells, 44 % utilization, 2,771 hold buffers                    4.2 min   0.9 GB
Global routing      No overflow on any layer, 202,132 µm of wire                          22.6 min  1.4 GB
Detailed routing    Stopped at 90 % of the first pass with 4,083 violations open          52.3 min  12.4 GB
Finish              Not run
==================  ====================================================================  ========  ===========

Detailed routing was stopped because its memory had grown past 12 GB on a machine of 24 GB shared with other jobs, and its first pass was still incomplete. The violation count of an unfinished first pass says nothing about the final DRC result.

The timing after clock tree synthesis was taken with propagated clocks and placement parasitics, by the same corner report that ``make pnr`` writes for this stage.

======  ===================  ==================
Corner  Setup, worst slack   Hold, worst slack
======  ===================  ==================
WC      373.9 ps             28.7 ps
BC      987.2 ps             0.3 ps
======  ===================  ==================

No endpoint fails setup or hold at either corner after the clock tree, so the total negative slack is zero.

Checks not run
~~~~~~~~~~~~~~

The following checks were not run, or did not complete, and none of them counts as passed.

* The full-size matched filter and phase demodulator were not laid out. Their reduced layouts stand for them as the Reduced layouts section describes.
* Parts of the pulse compressor are in no layout: its own logic in ``jd_pulse_compress``, the H addressing, X delay and block settings of ``jd_pc_spec``, the forward engine's rotations of 26 and 28 bits and the delay lines of the other macro stages, as the Pulse compressor section under Reduced layouts gives. The engines at 16 points, the rotations alone and the two stage layouts are linted and were not simulated.
* The whole design was not laid out, so the BC hold failures on the macro data pins after synthesis were not shown to be repaired in the full design.
* ``make pnr`` was not run over all 27 layouts in one command, so its run time is not known. Each layout was run by name with ``JD_DESIGN``, and the loop over designs with its final check was run with two designs, one of which fails.
* The path from the top level's reset synchronizer to the ``rst_ni`` of each unit is timed by no run. The unit layouts assume the port budgets for it, the whole-design synthesis does not time recovery and removal, and no layout of the top level exists.
* The gate-level tests run without timing, so they show the netlist's function only. No SDF annotation or timing simulation was run.

The PDK's FF libraries do not have every timing arc of the SS libraries for some XOR2, XNOR2 and half-adder cells, and OpenSTA warns about it (STA-1111) when both corners are loaded. In the routed capture unit, ``report_dcalc`` on one XOR2 and one XNOR2 instance showed their BC delays taken from the FF tables. The other cells and arcs of the warnings were not checked.
