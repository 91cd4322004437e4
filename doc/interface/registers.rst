Registers
=========

The registers sit behind the APB4 slave. Addresses are byte addresses of 32-bit words, so ``paddr_i[1:0]`` must be zero. From cycle R + 1 every access completes with zero wait states (``pready_o`` is high in every access phase). While the block is in reset and in cycle R ``pready_o`` is low, so an access started in the first cycles after ``rst_ni`` rises waits until cycle R + 1. The address is decoded in the setup cycle. ``pprot_i`` is ignored.

Access rules
------------

The access types used in the tables are the following.

========  ==================================================================================
Type      Behaviour
========  ==================================================================================
RW        Read and write. Byte lanes whose ``pstrb_i`` bit is 0 keep their value.
RO        Read only. A write is ignored and answered with PSLVERR.
W1C       Read, and a write of 1 in a strobed byte lane clears the bit. A write of 0 leaves it.
W1S       Write of 1 in a strobed byte lane issues the command. Reads return 0.
CLR       Read only count. A write of any value clears the counter, whatever ``pstrb_i`` holds.
========  ==================================================================================

PSLVERR is asserted, and a write has no effect, in these cases:

* the address is not in the map, or ``paddr_i[1:0]`` is not zero,
* a write to an RO register,
* a write to a shadow configuration register (0x040 to 0x07C and 0x300 to 0x318) while APPLY is pending,
* a write to COEF_DATA while APPLY is pending, or while ENABLE is 1 or STATUS.IDLE is 0 and COEF_ADDR's set is the set of the most recently launched pulse or of the next pulse (see `ADC capture and matched filter`_),
* a write to H_DATA_Q that the compressor's set rule refuses (see `Chirped launch and pulse compression`_),
* a write to LAUNCH_MODE unless CTRL.ENABLE is 0 and STATUS.IDLE is 1,
* a write to DAC_LATENCY while STATUS.ARMED is 1 or an ARM is in progress,
* CMD.STEP while STATUS.STEP_BUSY is 1,
* CMD.STEP while SERVO_CTRL.LOOP_EN is 1 and STEP_NS or STEP_FRAC is not 0, because the servo would take the step for a phase error (a step of whole seconds, with both 0, is taken),
* a write to ADDEND_NS, ADDEND_FRAC, SER_LATENCY or DES_LATENCY while STATUS.ARMED is 1 or an ARM is in progress (the same condition that refuses a second ARM), because the scheduler's countdown and launch lead are derived from them,
* a write to REF_INTERVAL, SER_LATENCY, DES_LATENCY, ADDEND_NS or ADDEND_FRAC while SERVO_CTRL.LOOP_EN is 1, because the servo would take the change for a phase error,
* a write to ADDEND_NS or ADDEND_FRAC while STATUS.STEP_BUSY is 1, whatever LOOP_EN and the scheduler hold, because a step or resynchronization in progress predicts the time from the addend it started with,
* CMD.ARM while ENABLE is 0, while the scheduler is armed, or while an earlier ARM is still in progress, that is, not yet answered by STATUS.ARMED or IRQ ARM_REFUSED (see `APPLY and arming`_). The refusal is also reported through IRQ ARM_REFUSED.

A CMD write of which one bit is refused is refused as a whole. Every refusal is decided in the setup cycle of the transfer, from the registers and the status as they stand in that cycle, and a condition that arises only in the access cycle does not refuse the write.

The rules on CMD.STEP and on the ADDEND, latency and REF_INTERVAL writes are the timing rules. A write refused by at least one of them loads WRITE_REFUSAL (see below).

Reads of unused bits return 0. Fields wider than their register are given with their bit range. All reset values apply at the release of ``rst_ni``.

General
-------

=======  ==============  ======  ===========  ==============================================================
Address  Name            Type    Reset        Fields
=======  ==============  ======  ===========  ==============================================================
0x000    ID              RO      0x4A444153   Block identifier
0x004    VERSION         RO      0x00010001   [31:16] major, [15:0] minor
0x008    CTRL            RW      0x0          [0] ENABLE
0x00C    CMD             W1S     0x0          [0] APPLY, [1] ARM, [2] DISARM, [3] STEP, [4] TP_CLEAR
0x010    STATUS          RO      see below    [0] IDLE, [1] ENABLE, [2] ARMED, [3] APPLY_PENDING, [4] LOCKED, [5] HOLDOVER, [6] REF_LOST, [7] TP_LOCK_X, [8] TP_LOCK_Y, [9] ACTIVE_MF_SET, [10] STEP_BUSY, [11] DAC_BUSY, [12] LAUNCH_MODE, [13] ACTIVE_COMP_SET, [15:14] COMP_BUSY
0x014    IRQ_STATUS      W1C     0x0          Interrupt sources, see below
0x018    IRQ_ENABLE      RW      0x0          One enable per IRQ_STATUS bit
0x01C    APPLY_STATUS    RO      0x0          [0] last APPLY accepted, [1] last APPLY rejected, [7:4] APPLY reason, [8] last ARM accepted, [9] last ARM refused, [15:12] ARM reason
0x020    PULSE_INDEX_LO  RO      0x0          Grid index of the last launch, bits 31:0
0x024    PULSE_INDEX_HI  RO      0x0          Bits 47:32
0x028    WRITE_REFUSAL   RO      0x0          Last write refused by a timing rule: [0] ARMED, [1] LOOP_EN, [2] STEP_BUSY, [27:16] byte address
=======  ==============  ======  ===========  ==============================================================

STATUS.IDLE reads 1 after reset and is described under `Reset and drain`_. STATUS.STEP_BUSY is 1 in the three cycles after reset (R to R + 2), from the cycle after the access cycle of an accepted CMD.STEP until the time base has finished that step, and from the cycle after any step or resynchronization starts until the cycle before its cycle J, a restart included (see the timing section). Because it is already 1 in the cycle after the access cycle, a CMD.STEP that follows another one back to back is refused. A write to REF_INTERVAL, SER_LATENCY or ADDEND starts a resynchronization only once the time base is free and, for ADDEND, once the new value has been on the time base's input for four cycles. STEP_BUSY reads 0 until the cycle after that start, so an ADDEND write or a CMD.STEP set up in between is taken. A step or resynchronization whose start meets such an ADDEND write (taken in an access cycle from three cycles before its start cycle to one cycle after it) is restarted on the new addend, which delays its cycle J by up to five cycles and keeps the time exact.

STATUS.ACTIVE_MF_SET and STATUS.ACTIVE_COMP_SET give the MF_SET and COMP_SET of the next pulse, which are those of the configuration captured by the last ARM that passed its checks or at the last launch, whichever came later. Before the first ARM after reset they are the sets of the reset configuration, both 0. Set 0 of each coefficient memory is then the next pulse's set for the COEF_DATA and H_DATA_Q refusals, and STATUS.COMP_BUSY[0] reads 1 once ENABLE is set.

WRITE_REFUSAL is loaded in the access cycle of every write that a timing rule refuses, and a read whose setup cycle follows that access cycle returns the new value. Bits [2:0] give every timing rule that refused the write, from the conditions of its setup cycle, and [27:16] hold ``paddr_i`` of the write. A bit is set only when its rule applies to the register written:

==========  =============================================  ===================================================
Bit         Condition in the setup cycle                   Refuses
==========  =============================================  ===================================================
ARMED       STATUS.ARMED is 1 or an ARM is in progress     ADDEND_NS, ADDEND_FRAC, SER_LATENCY, DES_LATENCY, DAC_LATENCY
LOOP_EN     SERVO_CTRL.LOOP_EN is 1                        REF_INTERVAL, SER_LATENCY, DES_LATENCY, ADDEND_NS, ADDEND_FRAC, and CMD.STEP when STEP_NS or STEP_FRAC is not 0
STEP_BUSY   STATUS.STEP_BUSY is 1                          ADDEND_NS, ADDEND_FRAC, CMD.STEP
==========  =============================================  ===================================================

For example, a REF_INTERVAL write with LOOP_EN at 1 and the scheduler armed loads only LOOP_EN, and an ADDEND_FRAC write with all three conditions true loads all three bits. A CMD write with STEP set is a CMD.STEP for these rules, whatever its other bits hold. A write refused only for another reason (an address out of the map, an RO register, a pending APPLY, a refused ARM, a COEF_DATA rule) leaves WRITE_REFUSAL unchanged, and so does every write that is taken.

The reason fields of APPLY_STATUS hold one bit per failed check: bit 0 period, bit 1 window, bit 2 trace selection, bit 3 field range (listed under `APPLY and arming`_). The ARM reason uses the same bits. An ARM refused because ENABLE is 0, because the scheduler is armed, because an earlier ARM is still in progress or because the scheduler finds T0 out of its range reports the reason 0.

``irq_o`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set. An event sets its IRQ_STATUS bit whatever IRQ_ENABLE holds. A W1C clear in the same cycle as a new event of the same bit leaves the bit set. The cycle from which an event shows in IRQ_STATUS is given under `Counters`_.

============  =================  ==================================================================
IRQ bit       Name               Set by
============  =================  ==================================================================
0             APPLIED            An APPLY was captured at a launch, or consumed by ARM
1             REJECTED           An APPLY failed its checks at a launch or at an ARM
2             ARM_REFUSED        ARM refused by a check, or by the scheduler's time range
3             STEP_DISARM        A time step beyond the scheduler's range disarmed it
4             LATE               A record was late
5             SKIPPED            A read burst was skipped
6             STALE              A record was stale
7             DROPPED            A write burst was dropped
8             RERR               An R error response
9             BERR               A B error response
10            HOST_LOST          A sample was lost to a full trace FIFO
11            TRACE_SKIPPED      A trace could not start
12            LAUNCH_SKIPPED     A grid point was skipped
13            FADE               A bin was faded
14            OVERRANGE          An in-window bin was overranged
15            REF_LOSS           The reference was declared lost
16            GLITCH             A reference glitch was rejected
17            DOUBLED            A second reference edge in one interval
18            MISSING            A reference edge was missing
19            OUTSIDE            A reference edge outside the acceptance window
20            LOCK_GAINED        The servo declared lock
21            LOCK_LOST          The servo left lock
22            TP_ERR             The test-pattern checker counted an error
23            IDLE               STATUS.IDLE rose after ENABLE was cleared
24            TS_NEW             A new reference timestamp was stored
25            REF_RETURN         The reference returned after a loss
26            WIN_OVERLAP        A launch was refused because its window would overlap the previous one
27            COMP_SAT           A compressor output bin was clamped
============  =================  ==================================================================

Shadow configuration
--------------------

These registers are copied into the configuration ring when a set is applied or armed (see `APPLY and arming`_). A value written here has no effect on the running pulses until then.

=======  ==============  ======  ===========  ==============================================================
Address  Name            Type    Reset        Fields
=======  ==============  ======  ===========  ==============================================================
0x040    PERIOD_NS       RW      491524       [23:0] launch period, whole nanoseconds
0x044    PERIOD_FRAC     RW      0x0          [31:0] launch period, fraction in 2^-32 ns
0x048    ROUND_TRIP_NS   RW      0x0          [23:0] fiber round trip in ns (checked, not captured)
0x04C    WIN_OFFSET      RW      0x0          [21:0] window offset in ADC samples after the launch edge
0x050    WIN_LENGTH      RW      131072       [17:0] window length in bins
0x054    STATE_BASE_LO   RW      0x0          [31:12] state area address bits 31:12, [11:0] read 0
0x058    STATE_BASE_HI   RW      0x0          [7:0] state area address bits 39:32
0x05C    NCO_INC         RW      0x30000000   [31:0] NCO increment per ADC sample
0x060    DC_CFG          RW      0x0          [0] MF_SET, [7:4] MF_SHIFT
0x064    FADE_THRESH     RW      0x0          [31:0] fading threshold on abs(z)
0x068    GAUGE           RW      0x1          [8:0] gauge length L in bins, 1 to 256
0x06C    FILTER          RW      0x0          [4:0] HP_K (0 bypass, 4 to 16), [9:8] OUT_MODE, [14:12] AVG_LOG2, [20:16] OUT_SHIFT
0x070    TRACE_START     RW      0x0          [17:0] first selected bin
0x074    TRACE_COUNT     RW      131072       [17:0] number of selected bins
0x078    TRACE_STRIDE    RW      0x1          [17:0] bin stride
0x07C    GATE_BINS       RW      43           [9:0] launch gate width in serializer bins, 43 to 854
=======  ==============  ======  ===========  ==============================================================

OUT_MODE is 0 for phase, 1 for strain rate and 2 for raw differential phase. The trace selection fields travel with every pulse. A trace carries TRACE_COUNT samples from bin TRACE_START in steps of TRACE_STRIDE bins, as the gauge filter and trace packer section describes.

Scheduler and time base
-----------------------

=======  ==============  ======  ===========  ==============================================================
Address  Name            Type    Reset        Fields
=======  ==============  ======  ===========  ==============================================================
0x080    T0_SEC_LO       RW      0x0          Launch grid origin, TAI seconds bits 31:0
0x084    T0_SEC_HI       RW      0x0          [15:0] TAI seconds bits 47:32
0x088    T0_NS           RW      0x0          [29:0] nanoseconds
0x0A0    ADDEND_NS       RW      0x1          [3:0] time advance per cycle, whole ns
0x0A4    ADDEND_FRAC     RW      0xE0000000   [31:0] time advance per cycle, 2^-32 ns
0x0A8    TIME_SEC_LO     RO      0x0          TAI seconds bits 31:0. Reading it latches the four TIME registers.
0x0AC    TIME_SEC_HI     RO      0x0          [15:0] latched seconds bits 47:32
0x0B0    TIME_NS         RO      0x0          [29:0] latched nanoseconds
0x0B4    TIME_FRAC       RO      0x0          [31:0] latched fraction
0x0B8    STEP_SEC_LO     RW      0x0          Commanded step, signed seconds bits 31:0
0x0BC    STEP_SEC_HI     RW      0x0          [15:0] signed seconds bits 47:32
0x0C0    STEP_NS         RW      0x0          [30:0] signed nanoseconds, magnitude below 10^9
0x0C4    STEP_FRAC       RW      0x0          [31:0] fraction in 2^-32 ns, added with the sign of a positive quantity
0x0C8    REF_INTERVAL    RW      1000000000   [29:0] reference interval in ns, must divide 10^9
0x0CC    PPS_WIDTH       RW      4267         [15:0] output PPS width in serializer bins
0x0D0    SER_LATENCY     RW      0x0          [7:0] external serializer latency in serializer bins
0x0D4    DES_LATENCY     RW      0x0          [7:0] external deserializer latency in serializer bins
=======  ==============  ======  ===========  ==============================================================

The step is the signed quantity STEP_SEC + STEP_NS·10^-9 + STEP_FRAC·2^-32·10^-9 seconds. The TIME registers return the time of the setup cycle of the TIME_SEC_LO read, that is ``time`` one cycle before the access phase. All four come from that one cycle, so a read of a value while it increments is always consistent.

PPS servo
---------

=======  ==============  ======  ===========  ==============================================================
Address  Name            Type    Reset        Fields
=======  ==============  ======  ===========  ==============================================================
0x100    SERVO_CTRL      RW      0x0          [0] LOOP_EN, [1] DAC_MANUAL
0x104    DAC_WORD        RW      0x80000      [19:0] DAC word. A write sends it when DAC_MANUAL is 1.
0x108    DAC_DIV         RW      0x4          [7:0] DAC serial clock divider
0x10C    GLITCH_MIN      RW      0x8          [7:0] minimum reference pulse width in serializer bins
0x110    ACCEPT_WIN      RW      1000         [15:0] acceptance window half-width in ns, used once locked
0x114    SERVO_KP        RW      0x0          [15:0] proportional gain
0x118    SERVO_KI        RW      0x0          [15:0] integral gain
0x11C    LOCK_THRESH     RW      0x0          [15:0] lock threshold on the phase error in 2^-8 ns
0x120    LOCK_COUNT      RW      0x8          [7:0] consecutive intervals under the threshold for lock
0x124    LOSS_COUNT      RW      0x3          [7:0] consecutive missing intervals for reference loss
0x128    REF_TS_SEC_LO   RO      0x0          Last reference timestamp, seconds bits 31:0. Reading it latches the four REF_TS registers.
0x12C    REF_TS_SEC_HI   RO      0x0          [15:0] latched seconds bits 47:32
0x130    REF_TS_NS       RO      0x0          [29:0] latched nanoseconds
0x134    REF_TS_FRAC     RO      0x0          [31:0] latched fraction
0x138    PHASE_ERR       RO      0x0          Signed phase error of the last timestamp used by the loop, 2^-16 ns, saturated
0x13C    DAC_AVG         RO      0x0          [19:0] averaged DAC word, held in holdover
0x140    SERVO_SHIFT     RW      0x40000      [4:0] KP_SHIFT, [12:8] KI_SHIFT, [19:16] AVG_LOG2
0x144    SERVO_FREQ      RW      0x0          [15:0] FREQ_GAIN, [20:16] FREQ_SHIFT
=======  ==============  ======  ===========  ==============================================================

The loop runs while LOOP_EN is 1 and DAC_MANUAL is 0. SERVO_SHIFT holds the right shifts of the proportional term (KP_SHIFT, 0 to 31) and the integral term (KI_SHIFT, 0 to 31), and the weight 2^-AVG_LOG2 (AVG_LOG2 0 to 15) of each new word in the DAC average. SERVO_FREQ holds the gain FREQ_GAIN and right shift FREQ_SHIFT that turn the frequency error measured during acquisition into a DAC correction, so software folds the reference interval and the VCXO slope into them and the block needs no divider. The arithmetic, the states and recommended settings for a 1 ms and a 1 s interval are given in the PPS servo section.

ADC capture and matched filter
------------------------------

=======  ==============  ======  ===========  ==============================================================
Address  Name            Type    Reset        Fields
=======  ==============  ======  ===========  ==============================================================
0x180    TRIM_X_OFFSET   RW      0x0          [15:0] signed offset, X
0x184    TRIM_X_GAIN     RW      0x4000       [15:0] gain, 0x4000 is 1.0, X
0x188    TRIM_Y_OFFSET   RW      0x0          [15:0] signed offset, Y
0x18C    TRIM_Y_GAIN     RW      0x4000       [15:0] gain, Y
0x190    TP_CTRL         RW      0x0          [0] enable the checker, [1] PRBS (0 ramp)
0x194    TP_ERR_X        RO      0x0          Test-pattern errors, X
0x198    TP_ERR_Y        RO      0x0          Test-pattern errors, Y
0x1C0    COEF_ADDR       RW      0x0          [9] set, [8:5] phase, [4:0] tap
0x1C4    COEF_DATA       W       n/a          [15:0] coefficient, taken whatever ``pstrb_i`` holds. A write stores it at COEF_ADDR and increments COEF_ADDR[8:0].
=======  ==============  ======  ===========  ==============================================================

TP_CTRL controls the test-pattern checkers of the sample path section. A TP_CTRL write acts on the codes that arrive at ``adc_x_i`` and ``adc_y_i`` from its access cycle A on. A write that sets TP_CTRL[0] and keeps TP_CTRL[1] makes the codes of cycle A the first that count towards lock, and a write that clears TP_CTRL[0] makes the codes of cycle A - 1 the last that are checked. A write that changes TP_CTRL[1] unlocks both checkers at the codes of cycle A, and the codes of cycle A + 1 are the first that count towards lock, with the new pattern.

The coefficient memory has no reset value, so every phase of a set must be written before the set is used. The memory stores four taps per word, and the write of tap 4k + 3 stores taps 4k to 4k + 3 together, so always write the 32 taps of a phase in ascending order from tap 0. COEF_DATA reads 0.

While ENABLE is 1 or STATUS.IDLE is 0, a COEF_DATA write is refused when its set is used by the next pulse (STATUS.ACTIVE_MF_SET) or by the most recently launched pulse, because that pulse loads its taps only when its window opens. A refused write leaves COEF_ADDR unchanged. When an APPLY changes MF_SET at launch n, the old set therefore stays refused until launch n + 1. A write whose setup cycle is the cycle of launch n + 1 is still refused, and one whose setup cycle follows it is taken. The most recently launched pulse can belong to an earlier run, so after an ARM its set stays refused until the first launch of the new run.

After ENABLE is cleared, the last launched pulse can still be waiting for its window, so both sets stay refused until STATUS.IDLE is 1. A write whose setup cycle is the first cycle in which STATUS.IDLE reads 1 is taken. Once STATUS.IDLE is 1, every set is writable.

Counters
--------

Every counter is 32 bits wide, saturates at 0xFFFFFFFF and is cleared by a write. An event strobe that a unit raises in cycle c adds to its counter and sets its IRQ_STATUS bit at the end of cycle c. A counter read whose access cycle is c + 1 or later and an IRQ_STATUS read whose setup cycle is c + 1 or later include the event, and ``irq_o`` reflects it from cycle c + 1. A counter read whose access cycle is c does not include it. A counter cleared in access cycle c reads 1 afterwards.

=======  =====================  ==========================================
Address  Name                   Counts
=======  =====================  ==========================================
0x200    CNT_LATE               Late bins
0x204    CNT_SKIPPED            Bins of skipped bursts
0x208    CNT_STALE              Stale bins
0x20C    CNT_RERR_BIN           Bins invalidated by an R error
0x210    CNT_RERR               Read bursts with an error response
0x214    CNT_DROPPED            Dropped write bursts
0x218    CNT_BERR               Write bursts with an error response
0x21C    CNT_FADE               Faded bins
0x220    CNT_OVERRANGE          Overranged in-window bins
0x224    CNT_HOST_LOST          Samples lost to the host
0x228    CNT_TRACE_SKIPPED      Traces that could not start
0x22C    CNT_LAUNCH_SKIPPED     Skipped grid points
0x230    CNT_LAUNCHED           Launches
0x234    CNT_REF_LOSS           Reference losses
0x238    CNT_GLITCH             Rejected reference glitches
0x23C    CNT_DOUBLED            Doubled reference edges
0x240    CNT_MISSING            Missing reference edges
0x244    CNT_OUTSIDE            Reference edges outside the window
0x248    CNT_LOCK_GAINED        Lock declarations
0x24C    CNT_LOCK_LOST          Losses of lock
0x250    CNT_REF_RETURN         Returns of the reference after a loss
0x254    CNT_WIN_OVERLAP        Launches refused because their window would overlap
0x258    CNT_COMP_SAT           Compressor output bins with a clamped part
=======  =====================  ==========================================

APPLY and arming
----------------

Software writes the shadow configuration and then CMD.APPLY. The set is checked and, at the next launch, captured as the configuration of the pulse after that launch. The launch that captures it is the first launch at least one cycle after the APB write. APPLY_PENDING stays set until then, unless an ARM settles the APPLY first (see below), and writes to the shadow registers are refused while it is set. So an APB write can never meet an APPLY capture, and an APPLY written in the cycle of a launch is captured at the following launch.

The checks are:

#. Period: PERIOD_NS is at least 10,000 and at least ROUND_TRIP_NS.
#. Window: WIN_LENGTH is a multiple of 32 from 32 to 131,072, and the window with one bin of margin fits in the period, that is (WIN_OFFSET + 4·WIN_LENGTH + 4)·15 ≤ 16·PERIOD_NS.
#. Trace selection: TRACE_COUNT ≥ 1, TRACE_STRIDE ≥ 1 and TRACE_START + (TRACE_COUNT - 1)·TRACE_STRIDE < WIN_LENGTH.
#. Field range: GAUGE from 1 to 256, HP_K 0 or 4 to 16, OUT_MODE at most 2, AVG_LOG2 at most 4, GATE_BINS from 43 to 854.

The margin is needed because launches fall on the serializer grid. The spacing of two launches is the period less up to one serializer bin, and a window can open only at a bin slot, so a window exactly as long as the period could overlap the next one and make the capture ignore that launch. With the margin, windows of the full length stay apart for time base addends up to about 7 ppm above nominal. The reset values of the shadow set pass every check in gate mode. In chirp mode the reset window with its look-ahead and hop needs a PERIOD_NS of at least 493,684.

A set that passes is applied, APPLY_STATUS reports it and IRQ APPLIED is set. A set that fails leaves the configuration in force, APPLY_STATUS gives the failed checks and IRQ REJECTED is set. Either way APPLY_PENDING clears.

CMD.ARM runs the same checks on the shadow set. It is first checked in its setup cycle, and refused there while ENABLE is 0, while the scheduler is armed or while an earlier ARM is in progress (see `Access rules`_). An ARM that is taken is decided on its checks in cycle D, the first cycle after its access cycle A that is at least four cycles after the access cycle of the last write taken into a shadow register or LAUNCH_MODE, at least four cycles after the decision of an earlier accepted ARM, and at least five cycles after the last launch. D is A + 1 unless one of these falls just before the ARM. A shadow write or an accepted ARM that was cancelled at once delays D to A + 2 at most. A launch can delay it further, and a launch can fall just before an ARM only right after the scheduler was disarmed. The outcome is written at the end of D and reads back from D + 1.

===========  ====================================================  ====================================================
Checks       ARM                                                   Pending APPLY
===========  ====================================================  ====================================================
Pass         Accepted, APPLY_STATUS[8]. The shadow set is the      Consumed, APPLY_STATUS[0] and IRQ APPLIED
             first pulse's configuration, and the scheduler is
             armed with T0.
Fail         Refused, APPLY_STATUS[9] with the failed checks in    Rejected, APPLY_STATUS[1] with the same reason in
             [15:12], and IRQ ARM_REFUSED                          [7:4], and IRQ REJECTED
===========  ====================================================  ====================================================

A pending APPLY holds the same set as the ARM, because shadow writes are refused while it is pending, so it shares the ARM's outcome. When it is rejected, STATUS.APPLY_PENDING reads 0 from D + 1 unless CMD.APPLY is written again in D, and a shadow write whose setup cycle is D + 1 or later is then taken, so the set can be corrected. Without a pending APPLY the decision leaves APPLY_STATUS[7:0] unchanged. Only a decided ARM settles a pending APPLY. An ARM refused in its setup cycle leaves it pending, and so do CMD.DISARM and clearing ENABLE. An APPLY whose access cycle is D or later stays pending and is settled by the next launch or the next decided ARM, and an APPLY that was already pending is settled in D as above.

An accepted ARM is answered by the scheduler in D + 11. Either a STATUS read whose setup cycle is D + 11 or later shows ARMED, or the scheduler finds T0 outside its range and refuses the arm in D + 11, which APPLY_STATUS reports as a refusal with reason 0 and which raises IRQ ARM_REFUSED. The first pulse after arming is always a reinitialized pulse. An ARM is in progress from its access cycle through D + 11 when it is accepted, and through D when it is refused, unless a CMD.DISARM or an ENABLE clear ends it earlier in its access cycle. A second ARM whose setup cycle falls in that span is refused with reason 0.

APPLY_STATUS[15:8] is written by every ARM outcome: in D by the decision, in the access cycle of an ARM refused in its setup cycle for one of the reasons above, and in D + 11 by the scheduler's refusal. The scheduler's acceptance does not write it. A second ARM refused while the first is in progress is therefore reported, as refused with reason 0, when its access cycle follows D, even if the first ARM then arms the scheduler (STATUS.ARMED shows that). When its access cycle is D or earlier, the first ARM's decision is reported.

CMD.DISARM and clearing ENABLE disarm the scheduler at once. One whose access cycle is D or later leaves APPLY_STATUS and the settled APPLY as the decision left them. If its access cycle is D + 9 or earlier, the scheduler never answers an accepted ARM, so STATUS.ARMED stays 0, no IRQ ARM_REFUSED is raised and APPLY_STATUS keeps reporting the ARM as accepted, even where the scheduler would have refused T0. A CMD.DISARM or ENABLE clear can come before D only when D is later than A + 2. It then drops the ARM without a decision or an event, and a pending APPLY stays pending.

A CMD write with both ARM and DISARM set is checked as an ARM in its setup cycle. While ENABLE is 0, the scheduler is armed or an ARM is in progress, it is refused as a whole, as any refused ARM is, and the scheduler stays armed. Otherwise it disarms the scheduler, and the ARM is dropped without a decision, an event or a change of APPLY_STATUS.

Reset and drain
---------------

STATUS.IDLE is 1 when ENABLE is 0 and the capture, the pulse compressor, the state streamer and the trace packer have been idle for 512 consecutive cycles. The hold is longer than the sample path from the capture to the packer, so the bins that are still in the downconverter, the demodulator and the gauge filter when the capture goes idle reach the packer within it. A unit that turns busy again in the hold restarts it. With every unit already idle, a CTRL write that clears ENABLE in access cycle A makes STATUS.IDLE read 1 for every read whose setup cycle is A + 514 or later, and 0 for a read set up in A + 513.

IRQ IDLE is set in the cycle in which STATUS.IDLE rises after ENABLE has been 1, so it marks the end of a drain. A reset of the block alone is safe once STATUS.IDLE is 1.

STATUS.IDLE reads 1 from the first cycle after reset until ENABLE is set, whatever the units report, because reset empties the sample path and no pulse can be in flight before ENABLE. The units can report busy for a few cycles after reset, and this does not show in STATUS.IDLE. After a completed drain STATUS.IDLE stays 1 in the same way until ENABLE is set again. A CTRL write that sets ENABLE in access cycle A makes STATUS.IDLE read 0 for every read whose setup cycle is A + 2 or later.

ENABLE can be set again before a drain is over. A pulse that was launched before ENABLE was cleared and whose first bin reaches the streamer after ENABLE is set again is served as a normal pulse. The bursts that were read for it before the drain are served from the prefetch, the rest are read once after ENABLE rises, and every bin whose read arrives in time is HIT (see the state streamer section). The first pulse after the next ARM is still a reinitialized pulse.

Chirped launch and pulse compression
------------------------------------

The behaviour behind these registers is given in the chirped launch and pulse compression section. The shadow registers below are captured with the rest of the shadow set by APPLY and ARM, and they are refused while APPLY is pending, as the other shadow registers are.

=======  ==============  ======  ===========  ==============================================================
Address  Name            Type    Reset        Fields
=======  ==============  ======  ===========  ==============================================================
0x300    CHIRP_F0        RW      0x0          [31:0] signed start offset from the carrier, 2^-32 cycles per DAC sample
0x304    CHIRP_RATE      RW      0x0          [31:0] signed sweep rate, 2^-40 cycles per DAC sample squared
0x308    CHIRP_BINS      RW      64           [9:0] chirp length in bins, 16 to 512
0x30C    DAC_AMP         RW      4096         [12:0] amplitude of the DAC samples, 0 to 8,191
0x310    COMP_BINS       RW      64           [9:0] compression length C in bins, 16 to 512
0x314    COMP_SET        RW      0x0          [0] set of H coefficients
0x318    COMP_SHIFT      RW      16           [4:0] right shift S of the compressor output, 16 to 31 in chirp mode
0x340    LAUNCH_MODE     RW      0x0          [0] 0 gate, 1 chirp
0x344    DAC_LATENCY     RW      0x0          [5:0] external DAC latency in DAC samples, 0 to 63
0x348    H_ADDR          RW      0x0          [10] set, [9:0] address
0x34C    H_DATA_I        RW      0x0          [17:0] signed I part, staged for the next H_DATA_Q write
0x350    H_DATA_Q        W       n/a          [17:0] signed Q part, taken whatever ``pstrb_i`` holds. A write stores {H_DATA_I, Q} at H_ADDR and increments H_ADDR[9:0], wrapping within the set.
=======  ==============  ======  ===========  ==============================================================

LAUNCH_MODE, DAC_LATENCY and the H registers are not shadowed. In gate mode the shadow fields above are captured but only DAC_AMP is used. A write to LAUNCH_MODE is refused with PSLVERR unless ENABLE is 0 and STATUS.IDLE is 1, as they stand in the setup cycle. A write to DAC_LATENCY is refused while STATUS.ARMED is 1 or an ARM is in progress, and it loads the ARMED bit of WRITE_REFUSAL like the other latency registers. H_DATA_Q reads 0, and H_DATA_I reads back its staged value. Bits of H_DATA_I and H_DATA_Q above bit 17 are ignored, and the 18-bit values are signed.

Set rule
~~~~~~~~

Set s is busy, and STATUS.COMP_BUSY[s] reads 1, when ENABLE is 1 or STATUS.IDLE is 0 and set s is the COMP_SET of the next pulse (STATUS.ACTIVE_COMP_SET), of the most recently launched pulse, or of a pulse in flight in the compressor. A write to H_DATA_Q is refused with PSLVERR while APPLY is pending, or when the set in H_ADDR[10] is busy, as they stand in the setup cycle. A refused write stores nothing and leaves H_ADDR unchanged. A write that is taken reaches the H memory two cycles after its access cycle and is used by every pulse whose first H read comes after that. When an APPLY changes COMP_SET at launch n, the old set is busy at least until launch n + 1 and then until pulse n has made its last H read. STATUS.COMP_BUSY[s] shows when the set is free. Once STATUS.IDLE is 1 with ENABLE 0, both sets are writable. The rule is the same in gate mode.

The H memory has no reset value, so write all 1,024 coefficients of a set before a pulse uses it.

Overrange counting
~~~~~~~~~~~~~~~~~~

In chirp mode CNT_OVERRANGE and IRQ OVERRANGE count the compressor's output bins whose overrange flag is set, and the capture's look-ahead and window bins are not counted there. CNT_COMP_SAT and IRQ COMP_SAT count the output bins with a clamped part. In gate mode CNT_OVERRANGE counts the capture's in-window bins as in release 1.0 and CNT_COMP_SAT stays 0.
