Sample path design
==================

The sample path is two units, the capture and the downconverter, joined by the ``adc_beat_t`` stream of one beat per cycle. Both are straight pipelines with no stall and no handshake. The window of a pulse is decided once, at the capture, and then travels with the samples as sideband bits through the same registers as the data, so each later stage sees a pulse start exactly where its own data starts. The arithmetic you see at the unit boundaries is specified in the interface specification (sample path section). This page explains how it is built and why.

Structure
---------

==================  ===========================================================================================
Module              Contents
==================  ===========================================================================================
jd_adc_capture      Input registers, window controller, sideband, events and status
jd_cap_trim         Offset, gain, rounding and saturation of one sample (four instances)
jd_cap_tp_check     Ramp and PRBS-15 checker of one channel (two instances)
jd_downconverter    Chain of the four stages below and the output assertions
jd_dc_mixer         NCO, quarter-wave tables, eight mixing multipliers, slot-phase counter, NCO phase output
jd_dc_hb1           First half-band, 15 taps, both channels
jd_dc_hb2           Second half-band, 39 taps, both channels folded over the two cycles of a slot
jd_dc_csd           Constant-coefficient sum of a half-band in signed digits, two stages
jd_dc_mf            Matched filter, tap banks, coefficient memory, output rounding
jd_dc_mul           Signed multiplier, carry-save partial products and one final add
jd_dc_tree          Adder tree of four-input stages with a register after every stage
jd_dc_sine_table    Generated quarter-wave table, 1,024 entries of 15 bits in four ROMs
jd_dc_pkg           Widths, half-band coefficients and the internal sideband type
==================  ===========================================================================================

The sine table is the only generated file. It is written by ``rtl/gen/gen_dc_sine_table.py``, and you regenerate it with ``python3 rtl/gen/gen_dc_sine_table.py rtl/jd_dc_sine_table.sv``.

Pipeline
--------

The table gives the register that holds a sample in each cycle, counted from the port cycle c of the sample. For the filters the cycle is counted from the port cycle of the output's centre sample, because each filter waits for its newest input.

=====  ==============================================================================
Cycle  Register contents
=====  ==============================================================================
c+1    Converter codes, test-pattern comparison
c+2    Code shifted by two plus offset (17 bits), code overrange
c+3    Two partial products of the gain, one per gain byte
c+4    Full product (34 bits), sideband of the cycle decided
c+5    Trimmed sample and overrange, capture output
c+6    NCO phases of both lanes
c+7    NCO phases on ``nco_phase_o``
c+7    Table magnitudes and quadrant signs
c+8    Signed cos and -sin (16 bits)
c+10   Mixer products (two multiplier stages)
c+11   Mixer output, rounded to 18 bits
c+21   First half-band output for centre c (inputs up to c+3 are needed)
c+48   Second half-band output for slot start c (inputs up to c+19 are needed)
c+81   Matched-filter operands of bin b when c = c_0 + 2b (inputs up to c+32 are needed)
c+91   Downconverter output of that bin
=====  ==============================================================================

The downconverter has 72 general multipliers: 8 in the mixer and 64 in the matched filter. The capture has four more for the gain. Each multiply in ``jd_dc_mul`` is split over two stages. The first stage forms one partial product per bit of the second operand, each only as wide as the first operand. Product bits of one sign bit and one magnitude bit count negative, so they are inverted, and a constant row of 2^(P-1) + 2^(A-1) + 2^(B-1) for A by B bits restores the sum (the modified Baugh-Wooley form), which leaves no sign extension to add. Full adders reduce the rows to a sum and a carry word, which are registered. The second stage adds the two words. No stage holds more than one carry-propagate add, because the operands are 34 to 40 bits wide and two such adds in series do not fit in 1.875 ns at the slow corner.

The half-bands have no multipliers. Their coefficients are constants, so ``jd_dc_csd`` recodes each one into nonadjacent signed digits at elaboration and adds or subtracts the pair sum shifted by each digit's position. The terms are summed in groups of eight in the first stage, and the groups, the centre tap and the rounding constant in the second. Synthesis maps each group to a carry-save sum with a single carry-propagate add. The first half-band has 21 digits per part and the second 48 (against 24 and 63 ones in the binary magnitudes of the coefficients). The sums are finished after these two stages, and four registers on the 18-bit result keep each filter's latency at its specified value.

``jd_dc_tree`` adds four nodes per stage in the same way, so the 32 products of the matched filter are summed in three stages with 11 carry-propagate adds instead of 31, and the root then passes through registers for the remaining two stages of the five that a binary tree would take. Each stage keeps only the bits of its own growth, two per stage, up to the 38 bits that the specification gives for the accumulator. The matched filter's stages are therefore 36, 38 and 38 bits wide.

Capture
-------

The four codes are registered at the port. Each trim instance adds the offset to the code shifted left by two, multiplies by the gain in two byte halves, adds the halves and then rounds and saturates. The rounding adds bit 13 of the product to the product shifted right by 14, which is the same as adding 2^13 before the shift and needs only an increment of the upper bits.

Window controller
~~~~~~~~~~~~~~~~~

The launch is registered, and in the next cycle the controller reads the launch's ring entry and forms 4·``win_offset`` + 8 + ``ser_bin`` in one 25-bit add. The upper 22 bits are a count of cycles and the lower three bits the position of the window start within its cycle. The constant 8 makes the count reach zero exactly when the sideband stage (cycle c+3 of the data) holds the port cycle that contains p. At a count of 1 the stage holds the cycle before. If that cycle starts a slot, the window opens there with alignment phase 8 plus the lower bits. Otherwise it opens one cycle later, at a count of 0, with the lower bits alone. Because p is never earlier than the launch edge, c_0 is never earlier than the cycle before the launch, and a count of at least 1 is always loaded.

An open window counts its remaining bins at each slot start. The sideband of the first slot carries ``sop``, the last slot ``eop``, and both are held over the two cycles of the slot. The slot phase is a single toggle flip-flop that is reset, so slot parity is fixed by reset in both units. The downconverter keeps its own toggle, and an assertion checks that every ``sop`` starts on it.

In chirp mode the controller loads WIN_LENGTH + COMP_BINS - 1 as the window length, with one 18-bit add in the cycle that reads the ring entry, so the look-ahead bins are ordinary bins of the window and ``eop`` falls on the last of them. When a chirp-mode window closes, an 11-bit counter is loaded with 1,024 cycles (one hop of 512 bins) and counts down to zero. A window start while the counter is not zero is refused like a start while the previous window is still open, with the same ``win_overlap`` event, so a launch is refused when its c_0 lies before c_0 + 2·(W + C - 1 + 512) of the previous accepted window. Only an accepted window loads the counter. The counter is ignored in gate mode, so the gate-mode window and its refusals are those of release 1.0, and it does not hold ``idle_o``, because no pulse data lies behind it.

``cap_desc_o`` and the sideband leave from the output register together with the trimmed samples. The ``ovr_bin`` event needs both cycles of a slot, so it is registered one cycle after the second cycle leaves.

Test-pattern checker
~~~~~~~~~~~~~~~~~~~~

Each checker keeps the last two codes of its channel. While unlocked they are the received codes, and while locked they are the expected codes, so a wrong code is counted once and does not disturb the prediction of the next one. The prediction of lane 1 is taken from lane 0 of the same cycle (received or expected), which chains two short predictors in one cycle. For the ramp the predictor is an increment, and for PRBS-15 it is one XOR per bit. Mismatches are registered, then added to a 33-bit sum whose carry saturates the 32-bit count.

Downconverter
-------------

NCO and mixer
~~~~~~~~~~~~~

The accumulator advances by twice the increment each cycle. Lane 0 takes the accumulator and lane 1 the accumulator plus the increment, so there is one 32-bit add per register. The increment is loaded when the capture announces a new pulse and again at its bin 0 (see the interface specification). Outside a window the capture sends the ring index of the latest launch on the sideband from the launch on, whether the launch is later refused or not, so the downconverter sees every new pulse without a launch port of its own. A refused launch therefore loads its increment just as a taken one does. The change takes effect in the cycle of the load, which avoids a second add in series.

A six-bit counter holds the cycles since the increment last changed, saturating at 53. The filters of a bin reach back 53 cycles from its slot start, so the bin is unsettled while the counter is below 53 at its slot start. The flag travels with the sideband through both half-bands to the matched filter, whose output stage writes zero for such a bin and registers the flag as ``dc_unsettled_o`` in the same cycle, high only together with ``dc_o.hdr.valid``. The compressor needs the flag because it can no longer tell an unsettled bin from its zero output once it has correlated it with its neighbours. Counting at the mixer gives the exact number of unsettled bins for any launch time and window offset, which a rule downstream could only bound.

The NCO phases of both lanes pass through one more register in ``jd_downconverter`` and leave on ``nco_phase_o``, so the phases of port cycle c are on the port in cycle c + 7, loads included. The chirp generator takes its carrier from there. The extra register keeps the long route to the generator off the table address.

Each lane's upper 12 phase bits address two quarter-wave tables, one for sine and one for cosine, after a bit inversion of the lower 10 bits in the mirrored quadrants. The table is sampled at half-step offsets, so no quadrant needs an extra entry and the mirror is a plain inversion. This adds half a step (2^-13 turn) to every phase, the same for every sample and every pulse. The phase is truncated to 12 bits. At the nominal increment of 0x3000_0000 every phase is a multiple of 2^28, so the truncation adds no error. At other increments it adds a phase error of at most 0.77 mrad per sample.

Each table is generated as four ROMs of 256 words (3,840 bits each), and the top two address bits select one of them after the read. The synthesis flow refuses an inferred memory of more than 4,096 bits (``SYNTH_MEMORY_MAX_BITS``), and a single 1,024-word table would be 15,360 bits. The select is a four-way multiplexer in front of the same output register, so the table still takes one cycle and returns the same values.

Eight multipliers form I = s·cos and Q = s·(-sin) for two lanes and two channels. The result is rounded to 18 bits with one fraction bit below the trimmed LSB, because the wanted baseband term is half the product and the extra bit keeps the trim's resolution.

Half-bands
~~~~~~~~~~

Both decimators are polyphase. In the first, the lane-0 samples of each cycle meet only the centre tap of one half, which is a shift, and the lane-1 samples run through a seven-entry delay line whose symmetric pairs are added before they meet the four coefficients. So the first half-band weights four pair sums per part (I and Q of X and Y), 16 constant-coefficient products in all. The second takes one sample per cycle into a delay line of 39 taps and produces one output per slot, so it is folded over the two cycles of the slot. In the cycle in which the centre sample of X starts a slot, ten pair sums of the I part and ten of the Q part are formed from X. In the next cycle the same 20 adders take Y from a line that is one register longer, so Y sees the same samples one cycle later. The 20 constant-coefficient products of ``jd_dc_csd`` therefore serve all four parts, where the unfolded filter needed 40. The X result leaves the shared pipeline one cycle before the Y result and is held for that cycle, so both leave together with the slot's sideband, exactly when the unfolded filter delivered them.

The coefficients were designed by least squares with iterative reweighting over the passband, rounded to 17-bit integers and then adjusted by a few LSB so that each set sums to exactly 2^17 and the DC gain is exactly 1. The responses below are the frequency responses of the integer coefficients, evaluated with NumPy on 200,001 points from 0 to half the input rate.

======  ====  ==========================  ========================  ==============================  ===========
Filter  Taps  Passband                    Passband deviation        Stopband                        Attenuation
======  ====  ==========================  ========================  ==============================  ===========
First   15    0 to 0.1 fs (106.7 MHz)     ±4.7·10^-5 (0.0004 dB)    0.4 fs (426.7 MHz) to 0.5 fs    ≥ 86.6 dB
Second  39    0 to 0.19 fs (101.3 MHz)    ±1.3·10^-4 (0.0011 dB)    0.31 fs (165.3 MHz) to 0.5 fs   ≥ 77.6 dB
======  ====  ==========================  ========================  ==============================  ===========

Here fs is the filter's own input rate (1,066.67 MHz and 533.33 MHz). The first stopband starts at the lower edge of where the mixer's image (centred at -400 MHz) can land in the output band after decimation. The second stopband leaves the bin-rate signal, sampled at 266.67 MHz, alias-free to 77 dB inside 101.3 MHz, which is what the sub-bin interpolation of the matched filter needs. Signal between 101.3 and 133.3 MHz can alias within the transition band, and the matched filter of any pulse longer than about 10 ns suppresses it.

Matched filter
~~~~~~~~~~~~~~

The filter is in direct form. The bin-rate samples of both channels shift into a 32-entry delay line once per slot, and the sideband shifts with them as far as tap 16, which is the bin being computed. Direct form lets a new pulse take over between two bins without flushing anything: when the entry that carries ``sop`` reaches tap 16, the shadow tap bank and shadow shift are copied into the active bank in the same clock edge as the shift.

The 16 phases of a set exist because the window start can fall on any of the 16 serializer positions of its slot, while the bin-rate samples sit on slot starts. Phase a holds the template delayed by a/16 of a bin, so the filter interpolates between bin-rate samples and centres bin b on p + 16b whatever the launch position. The interpolation is exact only for a band-limited signal, which is why the second half-band's stopband sets the quality of the alignment. Choosing a phase costs nothing at run time, because only the load address changes.

The 64 multipliers compute X in the first cycle after the shift and Y in the second, with a two-way multiplexer on each operand. Two 32-input trees (I and Q) follow. The X result is held for one cycle so that both channels leave together in one ``dc_bin_t`` beat. The output shift by 12 + ``mf_shift`` keeps a guard bit and a sticky bit in one stage, and the next stage rounds half to even and saturates symmetrically to ±16383.

The coefficient memory is one fakeram_256x64 macro behind ``jd_ram_sp``, four taps per word. Writes are staged in a 48-bit register for lanes 0 to 2, and the lane-3 write stores the full word in the next cycle. A store always has the port, so it is never delayed. When bin 0's sample leaves the second half-band, the pulse's set, alignment phase and shift are latched and eight reads fill the shadow bank. A read waits one cycle when a store has the port, and at most two stores can fall in the load because the control takes two cycles per write. The read data is registered before it is written into the shadow bank, so the load ends within 12 cycles of its start, 20 cycles before bin 0 needs the bank. The previous pulse's bank change happens at least 32 cycles before the next load starts, because a window is at least 32 bins long, so a load never overwrites a shadow bank that is still waiting to take over. Assertions check both.

Fixed-point formats
-------------------

==========================  =======  =========================================================================
Quantity                    Bits     Growth and rounding
==========================  =======  =========================================================================
Converter code              14       Two's complement
Code shifted plus offset    17       One bit of growth from the add
Gain product                34       17 x 17 signed (gain zero-extended), exact
Trimmed sample              16       Round half up by 14 bits, saturate
NCO phase                   32       Modulo 2^32, upper 12 bits address the table
Carrier                     16       ±32767 from a 15-bit magnitude and a quadrant sign
Mixer product               32       Exact
Mixer output                18       Round half up by 14 bits, \|m\| ≤ 65534, no saturation
Half-band pair sum          19       Exact
First half-band group       39       Up to eight signed-digit terms of the pair sums, exact
First half-band sum         39       Three groups, the centre term and 2^16 for rounding, exact
First half-band output      18       Round half up by 17 bits, \|y1\| ≤ 83,918, no saturation
Second half-band group      40       Up to eight signed-digit terms of the pair sums, exact
Second half-band sum        40       Six groups, the centre term and 2^16 for rounding, exact
Second half-band output     18       Round half up by 17 bits, \|u\| ≤ 131,062, no saturation
Matched-filter product      34       18 x 16 signed, exact
Matched-filter sum          38       32 terms, \|acc\| < 2^37, stages of 36, 38 and 38 bits
Output                      15       Shift by 12 to 27, round half to even, saturate to ±16383
==========================  =======  =========================================================================

The bounds of the half-band outputs follow from the sums of the absolute coefficients (1.2805 and 1.5618 of the DC gain). Assertions check all three bounds in simulation.

Latency
-------

=====================================================  =======
Path                                                   Cycles
=====================================================  =======
Port to capture output                                 5
Capture output to mixer output                         6
Mixer output of the newest input to first half-band    7
First half-band output of the newest input to second   8
Second half-band output of the newest input to output  11
Port cycle of bin b's slot start to its output         91
=====================================================  =======

The 91 cycles are made of 5 in the capture, 6 in the mixer, 3 of look-ahead and 7 of pipeline in the first half-band, 19 of look-ahead and 8 of pipeline in the second, and 32 of look-ahead and 11 of pipeline in the matched filter.

Assertions
----------

Each module carries its own assertions, which are compiled out for synthesis.

==================  ==============================================================================
Module              Property
==================  ==============================================================================
jd_adc_capture      No launch while a window is pending, no window opens while another is open
jd_adc_capture      A pending window opens on a slot start, ``sop`` and ``eop`` only inside the window
jd_adc_capture      ``sop`` lasts exactly two cycles
jd_dc_mixer         Bin 0 starts on the downconverter's own slot start, the window covers whole slots
jd_dc_mixer         Mixer outputs within their bound
jd_dc_hb1           Outputs within their bound
jd_dc_hb2           Outputs within their bound
jd_dc_mf            No bank change while a load is running, no load starts while one is running
jd_downconverter    Output valid never on two consecutive cycles, one ``sop`` per pulse
jd_downconverter    No bin outside ``sop`` .. ``eop``, bins ascend by one
==================  ==============================================================================

The capture and the downconverter have no testbench of their own, and the top-level tests exercise them.

Area
----

The downconverter's sub-modules were synthesized alone with ``JD_DESIGN=<module> make synth`` (ASAP7, hierarchy kept). Each run puts the SDC's port budgets on the sub-module's own ports, and every run met timing at both corners.

================  =======  ===========  =====================================================
Module            Cells    Area (µm²)   Main contents
================  =======  ===========  =====================================================
jd_dc_mixer        22,241      2,824.4  Four sine tables (2,031 cells each), 8 multipliers
jd_dc_hb1          13,146      2,066.8  16 signed-digit sums
jd_dc_hb2          21,403      3,509.1  20 signed-digit sums, folded delay lines
jd_dc_mf          134,743     19,475.3  64 multipliers (1,671 cells each), two adder trees
================  =======  ===========  =====================================================

The matched filter's multipliers are most of the downconverter, so their partial products carry no sign extension and the adder trees only the growth of each stage.

Limitations
-----------

The downconverter rotates with the carrier only for an echo whose envelope stays within about 200 MHz of the carrier, because the converter samples a real signal. The interface specification (sample path, image rejection) gives the figures and ``dv/scripts/check_image.py`` computes them from the coefficients in ``jd_dc_pkg``. The mixer's image reaches the second half-band at a quarter of its rate, where no half-band attenuates more than 6 dB, so the first half-band and the matched filter set the image rejection.
