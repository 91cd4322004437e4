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

``JD_DESIGN`` can hold a list of names, which are run one after the other. A name is a module, run at full size, or one of the reduced layouts that ``syn/config.mk`` defines. ``NUM_CORES`` sets the threads of each OpenROAD step (4 by default). You can read the reports of a design in ``$(BUILD)/syn/<design>/reports/asap7/<design>/base``. The first lines of ``jd_timing_synth.txt`` (after synthesis), ``jd_timing_cts.txt`` (after the clock tree) and ``jd_timing_finish.txt`` (after routing) give the worst slack, the total negative slack and the number of failing endpoints for setup and hold at each corner. The worst register-to-register setup slack at WC follows, then the worst recovery and removal slack at each corner over the paths that end at an asynchronous set or clear pin, then the number of paths from an input straight to an output, and last the worst paths. The setup and hold lines leave recovery and removal out. In ``jd_timing_synth.txt`` the recovery and removal lines say that these checks are not timed at that stage (see Constraints). The script stops with an error when a flow step fails or a timing report is missing. The timing steps print STA-1140 warnings, because both corners read the fakeram libraries, and STA-1111 warnings, which the Checks not run section explains.

``make pnr-summary`` reads the route and finish metrics and ``jd_timing_finish.txt`` of every unit and fails when a report is missing, a line cannot be parsed, or a unit misses a check. Its recovery and removal columns give the worst slack of each check over both corners. A finish report without recovery and removal lines shows "not timed" in both columns and counts as missed, and a line below the table names the layout. It prints a row for every unit and reduced layout, and a unit without a finished layout gets a row that says so. A build folder does not outlive its machine, so ``make pnr-keep`` copies these reports, the finish and DRC reports and the synthesis statistics of each finished layout to ``syn/layouts/<design>``, with the SHA-1 and size of the routed databases in place of the databases themselves, and the copies are committed. ``make pnr-summary`` takes a unit's row from its build folder when that holds a routed layout and from the kept copy otherwise, and its last column says which. The last column gives the commit that the layout was started from, with ``+changes`` when the tree had local changes, as ``source_version.txt`` in the design's build folder records it. Its cell count is that of the finished layout without filler cells, so it includes tap cells, buffers and the macros. You can name units after the build folder when you call ``syn/pnr_summary.py`` yourself. The script looks for each unit in a folder of its own name, so layouts made in separate build folders can be summarized together through a folder of symbolic links to them.

Layout takes far longer than synthesis. The phase demodulator (40,715 cells) needed 1.0 GB in placement and more than 12 GB in detailed routing, so you should run only one layout at a time on a shared machine.

Flow settings
-------------

=========================  =========================================  ===================================================
Setting                    Value                                      Reason
=========================  =========================================  ===================================================
SYNTH_HDL_FRONTEND         slang                                      The RTL is SystemVerilog with packages and structs
SYNTH_ARGS                 ``-noabc``                                 Cells are mapped once, by the final ABC pass
SYNTH_MEMORY_MAX_BITS      4096                                       A larger array must be a macro
SYNTH_HIERARCHICAL         1                                          ABC maps each module on its own
ADDITIONAL_LEFS, _LIBS     fakeram7_256x256, fakeram_256x64           The shapes of the RAM wrapper
CORNER                     WC                                         Synthesis maps to the slow cells
CORNERS                    WC, BC                                     Both corners are timed
CORE_UTILIZATION           40 %                                       Room for hold buffers and routing
PLACE_DENSITY              0.60
MACRO_PLACE_HALO           2 µm x 2 µm
HOLD_SLACK_MARGIN          20 ps                                      Routed wires come out faster than the estimate
=========================  =========================================  ===================================================

The corners are those of the PDK's libraries: WC is the SS library at 0.63 V and 100 °C, and BC is the FF library at 0.77 V and 25 °C. Note that the fakeram macros have one Liberty file, which is used at both corners.

Constraints
-----------

``core_clock`` is defined on ``clk_i`` with a period of 1,875 ps. Every input of a unit, ``rst_ni`` included, and every output has a maximum delay of 562.5 ps (30 % of the period) and a minimum delay of 93.75 ps (5 %). At the top level (``DESIGN_NAME`` is ``jd_top``) every input except ``rst_ni`` has them. These budgets hold because every unit registers its outputs, so a path between two units starts at a register.

Both input delays count from the clock pin of one flip-flop of the unit (``-reference_pin``, the first flip-flop that the timer lists), because in the full design the registers that drive a unit's inputs hang on the same clock tree. OpenSTA keeps one reference pin for each port and clock edge, so the maximum delay cannot count from the clock port while the minimum counts from the flip-flop. The output delays count from the clock port. Before clock tree synthesis the reference pin has no latency, so synthesis sees the plain budgets. After it, the launch at an input comes as late as the clock at that flip-flop, and the budgets stand for the partner's clock-to-output delay, its logic and the skew between the two leaves. Compared with the clock port as the reference, this makes hold and removal at the inputs easier and setup and recovery harder, by the clock latency at that flip-flop.

A unit's ``rst_ni`` carries the top level's synchronized reset. Each unit layout times its release at every asynchronous set and clear pin, as recovery against the maximum delay and as removal against the minimum delay, at both corners, and ``jd_timing_cts.txt`` and ``jd_timing_finish.txt`` give the worst slack of each. Synthesis, of a unit or of the whole design, does not time recovery and removal, because the reset net is not buffered before placement. At the top level ``rst_ni`` is a false path from the port, because it reaches only the reset synchronizer, whose release is asynchronous by design. The path from the synchronizer's flip-flops to the ``rst_ni`` of each unit is therefore timed by no run. The unit budgets are what that path must meet in the integration, and no layout of the top level exists to check it.

Most layouts in the layout tables below were made with an earlier rule, which counts both input delays from the clock port, and the notes of each table name the layouts that count them from a flip-flop. The earlier rule is stricter for hold at the inputs and more lenient for setup at the inputs, by the clock latency at the reference flip-flop, so the input setup slacks of those layouts do not carry over to the current constraints. Their flow added hold buffers on the inputs to cover the clock insertion delay (about 225 ps at BC in the phase demodulator), most of which the full design would not need.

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
=========================  ================  ========================================  ==========================================

Three parts are past 40,000 cells on their own (see Synthesis of the compressor's modules below): the forward engine (118,953 cells at 1,024 points and 47,027 at 64), the inverse engine (156,478 at 1,024 and 84,969 at 64) and the spectral multiply ``jd_pc_spec`` (40,387). Each rotation holds four multipliers, of 2,200 to 3,400 cells each in the forward engine at 64 points and of 4,600 to 5,400 in the inverse engine at 1,024. An engine therefore stays under 40,000 cells only at 16 points, where it has one rotation.

The engines at 16 points keep the stage and rotation modules of the full engines. ``jd_pc_ifft_16`` has the inverse engine's first butterfly, with its delay of 1 and its 37-bit add in one cycle, the split butterflies of delays 2, 4 and 8, a rotation of 38-bit parts and the flop delay lines. ``jd_pc_fft_16`` has the forward engine's first rotation, from 17 to 24 bits, and butterflies of 16 to 26 bits. At 16 points the word widths, twiddle periods and latency differ from the full engines, so the reduced engines are for layout only. Their delay lines are all in flops, so no layout of the compressor contains an FFT delay line in a RAM macro. The inverse engine's rotations grow with its words, and the last one, with 44-bit parts, the 36-bit high add and the twiddle table of period 1,024, is laid out alone at full size as ``jd_pc_ifft_rotate``. The forward engine's wider rotations, of 26 to 30 bits, are not laid out.

``jd_pc_spec`` holds two copies of ``jd_pc_product``, one per channel, beside the H addressing, the X delay and the block settings (about 1,100 cells together). Only ``jd_pc_product`` is laid out, so those parts of ``jd_pc_spec`` are in no layout.

``make lint`` lints the forward engine at 16 and 64 points, the inverse engine at 16 and the rotation, each as the top module. The forward and inverse engines at 64 and 1,024 points are simulated in the FFT testbench, while the configurations at 16 points and the rotation alone are not simulated.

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

Layout of the units
~~~~~~~~~~~~~~~~~~~

Each unit was laid out alone with ``make pnr JD_DESIGN=<unit>`` on four or six threads. Slacks are in picoseconds, with propagated clocks and extracted parasitics. In this table and in that of release 1.1, "met" covers routing, DRC, setup and hold. None of these layouts timed the release of ``rst_ni``, which was a false path when they were made, so ``make pnr-summary`` prints each kept row as missed. A number in parentheses tells the layouts of one unit apart, and the RTL column gives the version that each layout was made from.

============  ==============================================================================================
RTL           Meaning
============  ==============================================================================================
release       The unit's files, with the packages and wrappers it uses, are those of the release
same logic    The files differ from the release only in text that does not reach the unit's netlist
earlier       The unit's logic has changed since the layout
not recorded  The version was not kept
============  ==============================================================================================

The flow writes the commit it was started from, with any local changes, to ``source_version.txt`` in each design's build folder, and ``make pnr-summary`` prints it. The rows marked "printed" in the last column were printed by ``make pnr-summary`` from the build folders of the release's layouts, each started from a commit with the release's RTL. The build folders of the other layouts were not kept, so their rows were read from the flow's reports when each layout finished, and ``make pnr-summary`` cannot print them again. For the layouts that predate ``source_version.txt``, the RTL column was found by comparing each unit's files between the version they were started from and the release.

=========================  ============  ======  ===  ========  =======  ========  =======  ======  ======  ========  ========
Layout                     RTL           Routed  DRC  WC setup  WC hold  BC setup  BC hold  Cells   Macros  Result    Summary
=========================  ============  ======  ===  ========  =======  ========  =======  ======  ======  ========  ========
jd_adc_capture (1)         earlier       yes     0    +447.9    +21.3    +932.7    +24.1    11,820  0       met       not kept
jd_adc_capture (2)         release       yes     0    +305.3    +58.9    +839.7    +24.1    11,565  0       met       printed
jd_dc_mixer (1)            release       yes     0    +400.3    +60.7    +921.7    +26.4    22,794  0       met       not kept
jd_dc_mixer (2)            release       yes     0    +302.1    +60.7    +854.6    +25.8    22,233  0       met       printed
jd_dc_hb1                  release       yes     0    +271.7    +55.0    +894.2    +22.9    15,029  0       met       not kept
jd_dc_hb2                  release       yes     0    +33.2     +53.3    +751.6    +21.7    23,541  0       met       not kept
jd_dc_mf_8taps (1)         release       yes     0    +615.2    +40.1    +940.5    -0.7     37,047  1       missed    printed
jd_dc_mf_8taps (2)         release       yes     0    +617.5    +65.2    +941.5    +10.3    37,252  1       met       printed
jd_phase_demod_1stage      release       yes     0    +339.8    +50.2    +1,091.9  +19.8    34,937  0       met       not kept
jd_state_streamer (1)      same logic    no                                                         4       stopped   not kept
jd_state_streamer (2)      release       yes     0    +286.0    +52.1    +794.6    +22.0    44,892  4       met       not kept
jd_gauge_filter (1)        not recorded  yes     0    +686.4    +43.8    +1,065.4  -5.5     15,395  1       missed    not kept
jd_gauge_filter (2)        release       yes     0    +676.6    +54.6    +1,054.0  +8.2     15,699  1       met       not kept
jd_trace_packer (1)        same logic    yes     0    +484.3    +27.3    +931.3    +19.1    14,017  1       met       not kept
jd_trace_packer (2)        release       yes     0    +304.0    +81.3    +847.9    +19.9    12,499  1       met       printed
jd_time_base (1)           earlier       yes     0    +95.2     +58.6    +891.6    +28.8    22,303  0       met       not kept
jd_time_base (2)           release       yes     0    +76.2     +51.7    +834.4    +25.7    22,132  0       met       not kept
jd_time_base (3)           release       yes     0    +79.9     +62.8    +764.9    +26.1    20,831  0       met       printed
jd_pps_servo               release       yes     0    +530.5    +50.4    +1,025.5  +18.4    26,497  0       met       not kept
jd_pps_servo (2)           release       yes     0    +502.8    +50.1    +923.4    +19.1    24,439  0       met       printed
jd_pulse_scheduler         release       yes     0    +42.7     +55.5    +793.4    +21.3    25,454  0       met       not kept
jd_control                 release       yes     0    +448.4    +53.9    +901.7    +22.7    29,080  0       met       not kept
=========================  ============  ======  ===  ========  =======  ========  =======  ======  ======  ========  ========

In this table "release" is release 1.0. Release 1.1 changed the capture unit, the mixer, the matched filter, the trace packer, the time base, the scheduler and the control unit, so their layouts above are of the earlier RTL. The layouts of release 1.1 follow in their own table. The PPS servo, whose RTL release 1.1 keeps, was laid out again with the input delays counted from a flip-flop clock pin as ``jd_pps_servo (2)``, on two threads beside other jobs, in 2 h 21 min. Every unit and reduced layout has a layout of release 1.0 that met setup and hold at both corners, with every net routed and no DRC violation. The gauge filter and the matched filter at 8 taps missed hold at BC by a few picoseconds at their first attempt and met at their second, with a wider hold margin. The state streamer's first attempt stopped in clock tree synthesis, and its second met every check.

Capture (2), the state streamer (2), both matched filter layouts, the trace packer (2), the time base (3) and the mixer (2) count the input delays from a flip-flop clock pin, as the Constraints section describes. The other layouts were made with the earlier rule, which counts them from the clock port. The mixer (1), both half-band filters, the phase demodulator at one stage, the PPS servo, the control unit, the scheduler and the time base (2) met every check at the first attempt on the release's RTL. The two half-band filters, the PPS servo and the control unit ran on six threads beside other jobs at a load average of 8 to 27, and the half-bands took 44 and 56 min, the servo 29 min and the control unit 41 min. The phase demodulator at one stage took 28 min of run time, the mixer (1) 25 min, the scheduler 30 min on six threads and the time base (2) 25 min. The first time base layout (41 min) is of the RTL before the restart of a sequence that meets an ADDEND write was added, and it met every check too. On six threads with no other job, capture (2) took 13 min 50 s at a peak of 4.8 GB, the trace packer (2) 22 min 20 s at 6.5 GB, of which 12 min was detailed routing, the time base (3) 29 min 46 s at 7.6 GB and the mixer (2) 33 min 19 s at 8.4 GB. The mixer (2) needed 5 hold buffers and the other three none. The time base (3) and the mixer (2) were laid out again from the release so that ``make pnr-summary`` can print their rows.

Layouts of release 1.1
~~~~~~~~~~~~~~~~~~~~~~

The layouts below count the input delays from a flip-flop clock pin. They were made on four threads beside a synthesis, gate-level runs or another layout. In this table "release" is release 1.1. ``make pnr-keep`` copied the reports of every layout in it to ``syn/layouts``, so ``make pnr-summary`` prints each row from any clone, with the commit that the layout was started from.

=========================  ==========  ===  ========  =======  ========  =======  ======  ======  ======  ========  =======
Layout                     RTL         DRC  WC setup  WC hold  BC setup  BC hold  Cells   Macros  Result  Time      Memory
=========================  ==========  ===  ========  =======  ========  =======  ======  ======  ======  ========  =======
jd_dc_hb1                  earlier     0    +270.7    +55.1    +881.1    +22.3    13,940  0       met     26 min    5.1 GB
jd_dc_hb2                  earlier     0    +82.6     +53.5    +752.8    +21.9    22,774  0       met     43 min    7.9 GB
jd_gauge_filter            same logic  0    +607.4    +52.8    +986.8    +8.4     14,402  1       met     28 min    5.5 GB
jd_chirp_gen               release     0    +731.0    +61.1    +1,030.2  +29.0    23,454  0       met     31 min    7.8 GB
jd_control                 release     0    +401.4    +62.2    +873.8    +26.3    36,198  0       met     68 min    11.2 GB
jd_pulse_scheduler         same logic  0    +61.8     +53.7    +737.9    +21.9    27,120  0       met     43 min    8.6 GB
jd_pc_output               release     0    +793.8    +86.9    +1,054.1  +39.7    1,456   0       met     5 min     1.8 GB
jd_pc_hmem                 release     0    +573.3    +108.4   +925.6    +53.9    4,712   2       met     12 min    5.8 GB
jd_pc_outbuf               release     0    +653.4    +73.1    +992.8    +12.3    4,584   1       met     9 min     3.2 GB
jd_pc_product              release     0    +430.6    +100.1   +879.9    +49.5    20,283  0       met     21 min    6.6 GB
=========================  ==========  ===  ========  =======  ========  =======  ======  ======  ======  ========  =======

Every layout was routed. Both half-bands were laid out before the carry-save stage of the downconverter's multiplier moved into its own module with an enable, which the compressor and the chirp generator share, so their logic is that of the release but their RTL is not. The gauge filter's files differ from the release only in package constants of the compressor, and the scheduler's only in the unread top bit of a register that synthesis removes. The control unit's detailed routing started from 10,519 violations, which its repair iterations brought to 0. An earlier layout of the control unit was stopped in the first repair iteration. The compressor's H memory holds its two 2048x39 macros, which are 166.6 um tall, in a core at 15 % utilization. The event queue's first layout stopped in pin placement, because its 1,680 pins did not fit on the perimeter of a core at 40 %, and the flags' first layout stopped in macro placement, because the 42 um macro did not fit in the core. ``syn/config.mk`` now gives each of them, the output buffer and the block former a lower utilization.

The gauge filter's first attempt missed hold at BC on 39 data pins of its delay-line macro, by up to 5.5 ps (118 ps in all). Each of these paths goes from a flip-flop straight to a ``wd_in`` pin, and the macro needs 50 ps of hold at both corners, which a fast-corner flip-flop does not give with its 51.5 ps clock-to-output delay and the clock skew to the macro. The flow's hold repair after the clock tree inserted 1,012 buffers, and after global routing it found no violation, but the wires extracted after detailed routing were a few picoseconds faster than the global-route estimate. The flow therefore repairs hold to a margin of 20 ps (``HOLD_SLACK_MARGIN``). With it the second attempt inserted 1,314 hold buffers after the clock tree and two after global routing, and met every check, with 8.2 ps of hold slack left at BC.

The matched filter at 8 taps missed in the same way at its first attempt, with the 20 ps margin. Four data pins of its coefficient memory failed hold at BC by up to 0.7 ps (1.6 ps in all), on paths from the store register (``store_data_q``) through two hold buffers to ``wd_in``, with the memory's clock 26 ps later than the register's. The repair after global routing had raised 71 endpoints to the margin with 144 buffers, so the routed wires came out about 21 ps faster than the estimate on these paths. Every other check was met, with 0 DRC violations and 37,047 cells. The run took about 42 min, not counting 23 min in which it was paused, at a peak of 11.9 GB in detailed routing. The second attempt repairs hold to a margin of 35 ps, which ``syn/config.mk`` sets for this layout alone. It inserted 194 hold buffers after the clock tree and 161 after global routing, and met every check with 10.3 ps of hold slack left at BC. It took 42 min 35 s at a peak of 11.9 GB, of which 22 min was detailed routing.

The state streamer's first attempt stopped in clock tree synthesis. Its RTL differs from the release only in assertions, which synthesis leaves out. After the clock tree, the flow's hold repair found 4,779 endpoints failing hold, by up to 433.8 ps and 358.8 ns in all. It inserted 8,380 hold buffers, the most that the resizer allows, and stopped with 268.7 ps still missing on ``u_read/req_q[0]``, a register fed from an input port. The streamer's clock tree has 7,133 register sinks in six levels and its four macros on a separate branch, so its insertion delay, at the slow corner in particular, is far above the 93.75 ps minimum input delay of the port budgets. In the whole design these inputs come from registers of other units on the same clock tree, so most of the failures are an artefact of laying the unit out alone. Because the flow writes no database when the repair fails, the clock tree step was run again on a copy with the repair skipped (``SKIP_CTS_REPAIR_TIMING=1``) and timed with placement parasitics. The clock reaches the registers after 527 ps at WC and 380 ps at BC, of which 163 ps and 129 ps are the root buffer and 147 ps and 117 ps one leaf buffer. Before any repair, 2,600 endpoints fail hold at WC, every one fed from an input port, and 4,097 at BC, 3,251 of them from input ports and 846 from registers.

The second attempt counts the minimum input delay from a flip-flop clock pin of the unit, so the clock latency inside the unit is part of the input hold budget. It met every check. The flow inserted 2,174 hold buffers after the clock tree and 825 after global routing, and the layout took 1 h 42 min on six threads, at a peak of 16.9 GB in detailed routing.

The first trace packer layout is of the RTL before this release's area changes, made before the hold margin was set. The packer's own file is the same in the release. The RAM wrapper has since gained a branch that keeps shapes without a macro in flip-flops, which the packer's ``fakeram7_256x256`` shape does not select, and the shared package has gained a servo type that the packer does not use. That layout took 2 h 18 min in all beside other jobs, of which 87 min was detailed routing, at a peak of 6.3 GB, and the flow inserted 1,518 hold buffers after the clock tree. The packer's core is 10,666 µm² at 42 % utilization, including the 2,793 µm² macro.

The first capture layout is of the RTL before the capture unit announced the latest launch's ring index outside a window, refused launches included, so that a refused launch loads its NCO increment. It took 28 min in all at a peak of 4.3 GB, and the flow inserted 237 hold buffers after the clock tree. Its core is 3,376 µm² at 42 % utilization.

Layouts with the reset release timed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The layouts below were made under the current constraints, with ``rst_ni`` given the port budgets, and time its release as recovery and removal at both corners. The rows ``jd_state_streamer 3`` to ``5`` are the third to fifth layouts of the streamer, and ``jd_time_base 1`` and ``2`` the two layouts of the time base under these constraints. The control unit and the streamer's third layout were laid out on six threads, and the later layouts on four, each beside a synthesis, gate-level runs or simulations. ``make pnr-keep`` copied the reports of the control unit, the streamer's fifth layout and the time base's second to ``syn/layouts``. Recovery and removal are the worst slack of each check over both corners.

===================  ===  ========  =======  ========  =======  ========  =======  ======  ======  ======  ========  =======
Layout               DRC  WC setup  WC hold  BC setup  BC hold  Recovery  Removal  Cells   Macros  Result  Time      Memory
===================  ===  ========  =======  ========  =======  ========  =======  ======  ======  ======  ========  =======
jd_control           0    +412.4    +62.4    +878.2    +25.5    +674.4    +124.5   36,199  0       met     60 min    11.5 GB
jd_state_streamer 3  0    +318.1    +59.8    +827.1    -4.0     +723.8    +104.1   44,773  4       MISS    40 min    17.0 GB
jd_state_streamer 4  0    +279.0    +54.9    +842.9    +13.5    +740.0    +94.8    45,551  4       met     72 min    16.3 GB
jd_state_streamer 5  0    +125.3    +57.1    +724.2    +22.0    +675.6    +98.7    46,692  4       met     109 min   19.6 GB
jd_time_base 1       0    +54.5     +60.8    +735.8    +26.2    +716.7    +75.7    22,345  0       met     34 min    7.0 GB
jd_time_base 2       0    +78.8     +58.9    +751.9    +28.3    +761.2    +131.8   22,406  0       met     42 min    7.6 GB
===================  ===  ========  =======  ========  =======  ========  =======  ======  ======  ======  ========  =======

The control unit met every check at the first attempt. The streamer's third layout is of the RTL whose read-ahead hold after a drain ended at the bin 0 request of a reinitialized pulse. It met every check but hold at BC, which it missed by up to 4.0 ps on 32 data pins of its prefetch memories (46.4 ps in all), because the wires after detailed routing came out faster than the global-route estimate that hold repair works from, as for the gauge filter and the matched filter at 8 taps above. Its worst setup path starts at an input port, and its worst path between registers has +504.6 ps. The second attempt repaired hold to a margin of 35 ps and stopped in global route, where detailed placement could not place one of the inserted buffers (DPL-0036), so ``syn/config.mk`` keeps the margin of 20 ps and the miss stands. A layout of the RTL before the read side held its issue after a drain for pulses that were not launched (one register and one term of the issue decision fewer) met every check with the same flow, with +0.6 ps of hold at BC, 45,239 cells and 19.4 GB in detailed routing. The memory is the peak of detailed routing, which took 44 min for the control unit and 26 min for the streamer's third layout. Its fourth layout is of the RTL whose hold ends when the next pulse's entry reads reinitialized, before the read side marked the pulse after a refused launch, and it met every check with the same flow and margin of 20 ps, in 72 min of which 44 min was detailed routing. The fifth is of the current RTL and met every check at its first attempt with the same flow, at a peak of 19.6 GB in detailed routing beside the whole-design synthesis. The time base's first layout is of the RTL whose PPS countdown is placed against ``jd_tb_window`` and whose event operands still took their interval with the count, and met every check in 34 min, of which 18 min was detailed routing. Its second is of the current RTL, with the event operands' interval registers loaded in the preload cycle, and met every check at its first attempt. Every other layout in the tables above was made while ``rst_ni`` was a false path and was not laid out again under these constraints.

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

The negative BC hold slacks of the gauge filter and the state streamer come from registers that drive the data pins of a fakeram macro directly (the gauge delay line and the streamer's write buffer in the five worst paths). The macro's Liberty hold time of 50 ps is longer than the clock-to-output delay of a fast-corner flip-flop with an ideal clock. The hold repair after clock tree synthesis is meant to fix such paths. It did so in the second layouts of the gauge filter and the state streamer.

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

As described for the unit runs above, the macro's hold time is longer than the clock-to-output delay of a fast-corner flip-flop under an ideal clock. These paths are left to the hold repair after clock tree synthesis. In the routed trace packer, whose FIFO macro is also driven straight from registers, no endpoint fails hold at either corner.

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
* Of the pulse compressor only the output stage, the H memory, the output buffer and one spectral product were laid out. The block former, the event queue, the flags, the engines at 16 points and the inverse engine's last rotation have no finished layout, and the engines at 16 points and the rotation alone were not simulated.
* The whole design was not laid out, so the BC hold failures on the macro data pins after synthesis were not shown to be repaired in the full design.
* Only the control unit and the state streamer were laid out with the release of ``rst_ni`` timed. No other layout of release 1.0 or 1.1 timed it, because it was a false path when they were made. The streamer's layout misses hold at BC by 4.0 ps on its prefetch memories.
* The path from the top level's reset synchronizer to the ``rst_ni`` of each unit is timed by no run. The unit layouts assume the port budgets for it, the whole-design synthesis does not time recovery and removal, and no layout of the top level exists.
* The build folders of the layouts marked "not kept" in the layout table were not kept. Their rows were read from the reports of those runs, and ``make pnr-summary`` cannot print them again.
* The gate-level tests run without timing, so they show the netlist's function only. No SDF annotation or timing simulation was run.

The PDK's FF libraries do not have every timing arc of the SS libraries for some XOR2, XNOR2 and half-adder cells, and OpenSTA warns about it (STA-1111) when both corners are loaded. In the routed capture unit, ``report_dcalc`` on one XOR2 and one XNOR2 instance showed their BC delays taken from the FF tables. The other cells and arcs of the warnings were not checked.
