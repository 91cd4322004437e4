Synthesis and layout
====================

The block is synthesized and laid out with the stock OpenROAD flow on the ASAP7 PDK at 533.33 MHz, a clock period of 1.875 ns. One flow configuration (``syn/config.mk``) and one constraint file (``syn/constraint.sdc``) serve the full design and every unit. Synthesis maps to the slow-corner cells, and every timing figure is taken at both the slow corner (WC) and the fast corner (BC). The full design is well over 40,000 cells, so it is synthesized and timed whole, and laid out unit by unit.

Running the flow
----------------

The flow is found through ``FLOW_HOME``. Every report goes under the build folder, never into the repository.

==========================================  ===============================================================
Command                                     Result
==========================================  ===============================================================
``make synth``                              Synthesis of ``jd_top`` and its timing at WC and BC
``make synth JD_DESIGN=jd_phase_demod``     The same for one unit, named by its module
``make pnr``                                Every unit in turn, from synthesis to the finished layout
``make pnr JD_DESIGN=jd_phase_demod``       The layout of one unit
==========================================  ===============================================================

``JD_DESIGN`` can hold a list of module names, which are run one after the other. ``NUM_CORES`` sets the threads of each OpenROAD step (4 by default). You can read the reports of a design in ``$(BUILD)/syn/<design>/reports/asap7/<design>/base``. The first lines of ``jd_timing_synth.txt`` (after synthesis), ``jd_timing_cts.txt`` (after the clock tree) and ``jd_timing_finish.txt`` (after routing) give the worst slack, the total negative slack and the number of failing endpoints for setup and hold at each corner. The worst register-to-register setup slack at WC and the number of paths from an input straight to an output follow, and then the worst paths. The script stops with an error when a flow step fails or a timing report is missing.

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
=========================  =========================================  ===================================================

The corners are those of the PDK's libraries: WC is the SS library at 0.63 V and 100 °C, and BC is the FF library at 0.77 V and 25 °C. Note that the fakeram macros have one Liberty file, which is used at both corners.

Constraints
-----------

``core_clock`` is defined on ``clk_i`` with a period of 1,875 ps. Every input except ``rst_ni`` and every output has a maximum delay of 562.5 ps (30 % of the period) and a minimum delay of 93.75 ps (5 %). These budgets hold because every unit registers its outputs, so a path between two units starts at a register.

``rst_ni`` is a false path from the port. At the top level it is released through the reset synchronizer, and the release is timed from the synchronizer's flip-flops as recovery and removal. Before placement the reset net is not buffered, so the synthesis report leaves recovery and removal out and times data pins only. The layout report includes them.

When a unit is laid out alone, the flow adds hold buffers on its inputs, because the 93.75 ps minimum input delay is less than the clock insertion delay (about 225 ps at BC in the phase demodulator). In the full design the driving register sits on the same clock tree, so most of these buffers would not be needed there.

Results
-------

Synthesis of each unit
~~~~~~~~~~~~~~~~~~~~~~

Every row was measured with ``make synth JD_DESIGN=<unit>`` on an earlier version of the RTL, before the failed-write map moved into a macro, the PPS servo loop was added and the time base, scheduler, packer and control were changed, so the rows of those units are out of date. The whole-design run below covers the current RTL. The timing is taken on the synthesized netlist with an ideal clock and without wire parasitics, so it is an early figure and not a sign-off result. Slacks are in picoseconds, a negative slack fails, and the number of failing endpoints is given in parentheses. The last column is the worst WC setup slack between two registers, which leaves out the port budgets.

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

The negative BC hold slacks of the gauge filter and the state streamer come from registers that drive the data pins of a fakeram macro directly (the gauge delay line and the streamer's write buffer in the five worst paths). The macro's Liberty hold time of 50 ps is longer than the clock-to-output delay of a fast-corner flip-flop with an ideal clock. The hold repair after clock tree synthesis is meant to fix such paths, but it was not run on these two units.

Layout of the phase demodulator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The phase demodulator was run with ``make pnr JD_DESIGN=jd_phase_demod`` on four threads. It reached detailed routing, which was stopped before it completed, so the layout has no routed result, no router DRC count and no timing after routing.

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

Synthesis of the whole design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` keeps the hierarchy (``SYNTH_HIERARCHICAL``), so ABC maps each module on its own. It took 50 min 12 s beside other jobs. Mapping the flattened design had not finished after 50 minutes, most of it in the matched filter's 64 multipliers. The timing is taken as for the units.

==================  =======  ==================================================================
Unit                Cells    Worst slow-corner setup slack from its registers (ps)
==================  =======  ==================================================================
jd_downconverter    206,069  +241.8 (matched filter multiplier to adder tree)
jd_phase_demod      41,921
jd_state_streamer   37,583
jd_pps_servo        28,013   +264.9 (integrator multiplier)
jd_time_base        23,656
jd_control          22,130
jd_pulse_scheduler  20,453   -855.2 on 16 endpoints, then +149.0 (multiples to countdown)
jd_gauge_filter     12,666
jd_adc_capture      10,660
jd_trace_packer     10,503
top level           494
jd_top              414,148  -120,058 on the same 16 endpoints, +149.0 on every other path
==================  =======  ==================================================================

A blank slack is at least +290.6 ps, the slack of the twelfth worst endpoint of the design. The 16 failing endpoints are the scheduler's second residual register, which was left out of the reset branch of its stage. Synthesis therefore gave it an enable from the reset synchronizer, whose net has 21,041 loads and no buffer before placement. The register is now reset with its stage, and the scheduler alone then meets the clock at the slow corner with +19.7 ps. The whole design has not been synthesized again since. At the slow corner hold is +47.8 ps, and at the fast corner setup is +1,070.1 ps on every path but the 16 and hold is -1.9 ps on 304 macro data pins, as described for the units above.

Layout of the time base
~~~~~~~~~~~~~~~~~~~~~~~

``make pnr JD_DESIGN=jd_time_base`` finished on two threads in about three hours, of which 1 h 41 min was detailed routing, with every net routed and no DRC violation left by the router. With propagated clocks and extracted parasitics the slow corner has setup +235.0 ps and hold +39.4 ps, and the fast corner setup +916.5 ps and hold +27.6 ps. The layout was of the time base before this release's changes to its step requests and seconds register.

Checks not run
~~~~~~~~~~~~~~

The following checks were not run, or did not complete, and none of them counts as passed.

* The whole design has not been synthesized again after the scheduler's residual register was reset.
* ``make pnr`` finished on the time base only, on its earlier version. The phase demodulator's layout was stopped in detailed routing, and the other eight units were not laid out.
* The synthesized netlist was not simulated, neither with a top-level test nor from an unknown state in Icarus.

The PDK's FF libraries do not have every timing arc of the SS libraries for some XOR2, XNOR2 and half-adder cells, and OpenSTA warns about it when both corners are loaded. The BC figures of paths through these cells have not been checked in any other way.
