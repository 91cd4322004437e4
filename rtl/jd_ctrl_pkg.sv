// Control register map

package jd_ctrl_pkg;

  typedef logic [jd_pkg::ApbAddrWidth-1:0] reg_addr_t;
  typedef logic [jd_pkg::ApbDataWidth-1:0] reg_data_t;

  // General
  localparam reg_addr_t AddrId = 12'h000;
  localparam reg_addr_t AddrVersion = 12'h004;
  localparam reg_addr_t AddrCtrl = 12'h008;
  localparam reg_addr_t AddrCmd = 12'h00C;
  localparam reg_addr_t AddrStatus = 12'h010;
  localparam reg_addr_t AddrIrqStatus = 12'h014;
  localparam reg_addr_t AddrIrqEnable = 12'h018;
  localparam reg_addr_t AddrApplyStatus = 12'h01C;
  localparam reg_addr_t AddrPulseIndexLo = 12'h020;
  localparam reg_addr_t AddrPulseIndexHi = 12'h024;
  localparam reg_addr_t AddrWriteRefusal = 12'h028;

  // Shadow configuration
  localparam reg_addr_t AddrPeriodNs = 12'h040;
  localparam reg_addr_t AddrPeriodFrac = 12'h044;
  localparam reg_addr_t AddrRoundTripNs = 12'h048;
  localparam reg_addr_t AddrWinOffset = 12'h04C;
  localparam reg_addr_t AddrWinLength = 12'h050;
  localparam reg_addr_t AddrStateBaseLo = 12'h054;
  localparam reg_addr_t AddrStateBaseHi = 12'h058;
  localparam reg_addr_t AddrNcoInc = 12'h05C;
  localparam reg_addr_t AddrDcCfg = 12'h060;
  localparam reg_addr_t AddrFadeThresh = 12'h064;
  localparam reg_addr_t AddrGauge = 12'h068;
  localparam reg_addr_t AddrFilter = 12'h06C;
  localparam reg_addr_t AddrTraceStart = 12'h070;
  localparam reg_addr_t AddrTraceCount = 12'h074;
  localparam reg_addr_t AddrTraceStride = 12'h078;
  localparam reg_addr_t AddrGateBins = 12'h07C;
  localparam reg_addr_t AddrShadowFirst = AddrPeriodNs;
  localparam reg_addr_t AddrShadowLast = AddrGateBins;

  // Scheduler and time base
  localparam reg_addr_t AddrT0SecLo = 12'h080;
  localparam reg_addr_t AddrT0SecHi = 12'h084;
  localparam reg_addr_t AddrT0Ns = 12'h088;
  localparam reg_addr_t AddrAddendNs = 12'h0A0;
  localparam reg_addr_t AddrAddendFrac = 12'h0A4;
  localparam reg_addr_t AddrTimeSecLo = 12'h0A8;
  localparam reg_addr_t AddrTimeSecHi = 12'h0AC;
  localparam reg_addr_t AddrTimeNs = 12'h0B0;
  localparam reg_addr_t AddrTimeFrac = 12'h0B4;
  localparam reg_addr_t AddrStepSecLo = 12'h0B8;
  localparam reg_addr_t AddrStepSecHi = 12'h0BC;
  localparam reg_addr_t AddrStepNs = 12'h0C0;
  localparam reg_addr_t AddrStepFrac = 12'h0C4;
  localparam reg_addr_t AddrRefInterval = 12'h0C8;
  localparam reg_addr_t AddrPpsWidth = 12'h0CC;
  localparam reg_addr_t AddrSerLatency = 12'h0D0;
  localparam reg_addr_t AddrDesLatency = 12'h0D4;

  // PPS servo
  localparam reg_addr_t AddrServoCtrl = 12'h100;
  localparam reg_addr_t AddrDacWord = 12'h104;
  localparam reg_addr_t AddrDacDiv = 12'h108;
  localparam reg_addr_t AddrGlitchMin = 12'h10C;
  localparam reg_addr_t AddrAcceptWin = 12'h110;
  localparam reg_addr_t AddrServoKp = 12'h114;
  localparam reg_addr_t AddrServoKi = 12'h118;
  localparam reg_addr_t AddrLockThresh = 12'h11C;
  localparam reg_addr_t AddrLockCount = 12'h120;
  localparam reg_addr_t AddrLossCount = 12'h124;
  localparam reg_addr_t AddrRefTsSecLo = 12'h128;
  localparam reg_addr_t AddrRefTsSecHi = 12'h12C;
  localparam reg_addr_t AddrRefTsNs = 12'h130;
  localparam reg_addr_t AddrRefTsFrac = 12'h134;
  localparam reg_addr_t AddrPhaseErr = 12'h138;
  localparam reg_addr_t AddrDacAvg = 12'h13C;
  localparam reg_addr_t AddrServoShift = 12'h140;
  localparam reg_addr_t AddrServoFreq = 12'h144;

  // ADC capture and matched filter
  localparam reg_addr_t AddrTrimXOffset = 12'h180;
  localparam reg_addr_t AddrTrimXGain = 12'h184;
  localparam reg_addr_t AddrTrimYOffset = 12'h188;
  localparam reg_addr_t AddrTrimYGain = 12'h18C;
  localparam reg_addr_t AddrTpCtrl = 12'h190;
  localparam reg_addr_t AddrTpErrX = 12'h194;
  localparam reg_addr_t AddrTpErrY = 12'h198;
  localparam reg_addr_t AddrCoefAddr = 12'h1C0;
  localparam reg_addr_t AddrCoefData = 12'h1C4;

  // Event counters, one word each from this address
  localparam reg_addr_t AddrCounterBase = 12'h200;

  // Chirped launch and pulse compression
  localparam reg_addr_t AddrChirpF0 = 12'h300;
  localparam reg_addr_t AddrChirpRate = 12'h304;
  localparam reg_addr_t AddrChirpBins = 12'h308;
  localparam reg_addr_t AddrDacAmp = 12'h30C;
  localparam reg_addr_t AddrCompBins = 12'h310;
  localparam reg_addr_t AddrCompSet = 12'h314;
  localparam reg_addr_t AddrCompShift = 12'h318;
  localparam reg_addr_t AddrChirpShadowFirst = AddrChirpF0;
  localparam reg_addr_t AddrChirpShadowLast = AddrCompShift;
  localparam reg_addr_t AddrLaunchMode = 12'h340;
  localparam reg_addr_t AddrDacLatency = 12'h344;
  localparam reg_addr_t AddrHAddr = 12'h348;
  localparam reg_addr_t AddrHDataI = 12'h34C;
  localparam reg_addr_t AddrHDataQ = 12'h350;

  // Identification
  localparam reg_data_t IdValue = 32'h4A44_4153;
  localparam reg_data_t VersionValue = 32'h0001_0001;

  // Registers read outside the read-write table
  typedef enum logic [4:0] {
    RdId = 5'd0,
    RdVersion = 5'd1,
    RdCmd = 5'd2,
    RdStatus = 5'd3,
    RdIrqStatus = 5'd4,
    RdApplyStatus = 5'd5,
    RdPulseIndexLo = 5'd6,
    RdPulseIndexHi = 5'd7,
    RdTimeSecLo = 5'd8,
    RdTimeSecHi = 5'd9,
    RdTimeNs = 5'd10,
    RdTimeFrac = 5'd11,
    RdRefTsSecLo = 5'd12,
    RdRefTsSecHi = 5'd13,
    RdRefTsNs = 5'd14,
    RdRefTsFrac = 5'd15,
    RdPhaseErr = 5'd16,
    RdDacAvg = 5'd17,
    RdTpErrX = 5'd18,
    RdTpErrY = 5'd19,
    RdCoefAddr = 5'd20,
    RdCoefData = 5'd21,
    RdWriteRefusal = 5'd22,
    RdHAddr = 5'd23,
    RdHDataQ = 5'd24
  } fixed_reg_e;

  localparam int unsigned NumFixed = 25;

  localparam reg_addr_t FixedAddr[NumFixed] = '{
      AddrId,
      AddrVersion,
      AddrCmd,
      AddrStatus,
      AddrIrqStatus,
      AddrApplyStatus,
      AddrPulseIndexLo,
      AddrPulseIndexHi,
      AddrTimeSecLo,
      AddrTimeSecHi,
      AddrTimeNs,
      AddrTimeFrac,
      AddrRefTsSecLo,
      AddrRefTsSecHi,
      AddrRefTsNs,
      AddrRefTsFrac,
      AddrPhaseErr,
      AddrDacAvg,
      AddrTpErrX,
      AddrTpErrY,
      AddrCoefAddr,
      AddrCoefData,
      AddrWriteRefusal,
      AddrHAddr,
      AddrHDataQ
  };

  // The ones that accept writes, all others are read only
  localparam logic [NumFixed-1:0] FixedWritable = NumFixed'(
      (1 << RdCmd) | (1 << RdIrqStatus) | (1 << RdCoefAddr) | (1 << RdCoefData) | (1 << RdHAddr)
      | (1 << RdHDataQ));

  // Command bits
  localparam int unsigned CmdApply = 0;
  localparam int unsigned CmdArm = 1;
  localparam int unsigned CmdDisarm = 2;
  localparam int unsigned CmdStep = 3;
  localparam int unsigned CmdTpClear = 4;

  // Reasons of a write refused by a timing rule, as WRITE_REFUSAL holds them
  typedef struct packed {
    logic step_busy;
    logic loop_en;
    logic armed;
  } refusal_t;

  localparam int unsigned RefusalAddrLsb = 16;

  // Shadow reset values
  localparam logic [jd_pkg::PeriodNsWidth-1:0] PeriodNsReset = 24'd491_524;
  localparam jd_pkg::len_t WinLengthReset = 18'd131_072;
  localparam logic [31:0] NcoIncReset = 32'h3000_0000;
  localparam logic [8:0] GaugeReset = 9'd1;
  localparam jd_pkg::len_t TraceCountReset = 18'd131_072;
  localparam jd_pkg::len_t TraceStrideReset = 18'd1;
  localparam logic [9:0] GateBinsReset = 10'd43;
  localparam logic [jd_pkg::ChirpBinsWidth-1:0] ChirpBinsReset = 10'd64;
  localparam logic [jd_pkg::DacAmpWidth-1:0] DacAmpReset = 13'd4096;
  localparam logic [jd_pkg::CompBinsWidth-1:0] CompBinsReset = 10'd64;
  localparam logic [jd_pkg::CompShiftWidth-1:0] CompShiftReset = 5'd16;

  // Other reset values
  localparam logic [jd_pkg::AddendNsWidth-1:0] AddendNsReset = 4'd1;
  localparam logic [jd_pkg::FracWidth-1:0] AddendFracReset = 32'hE000_0000;
  localparam logic [jd_pkg::NsWidth-1:0] RefIntervalReset = 30'd1_000_000_000;
  localparam logic [15:0] PpsWidthReset = 16'd4267;
  localparam logic [jd_pkg::DacWidth-1:0] DacWordReset = 20'h8_0000;
  localparam logic [7:0] DacDivReset = 8'd4;
  localparam logic [7:0] GlitchMinReset = 8'd8;
  localparam logic [15:0] AcceptWinReset = 16'd1000;
  localparam logic [7:0] LockCountReset = 8'd8;
  localparam logic [7:0] LossCountReset = 8'd3;
  localparam logic [31:0] ServoShiftReset = 32'h0004_0000;
  localparam logic [15:0] TrimGainReset = 16'h4000;

  // Configuration limits
  localparam int unsigned MinPeriodNs = 10_000;
  localparam int unsigned MinGateBins = 43;
  localparam int unsigned MaxGateBins = 854;
  localparam int unsigned MaxGauge = 256;
  localparam int unsigned MinHpK = 4;
  localparam int unsigned MaxHpK = 16;
  localparam int unsigned MaxAvgLog2 = 4;
  localparam int unsigned MinCompShift = 16;

  // Check pipeline depth, from a settled shadow set to a registered verdict
  localparam int unsigned CheckLatency = 3;

  // Cycles the units must stay idle before STATUS.IDLE is set. The capture, streamer and packer
  // can all report idle while bins are still in the downconverter, demodulator and gauge filter
  // (about 150 cycles), so the hold must be longer than that whole path.
  localparam int unsigned IdleHoldCycles = 512;

  // Check reason bits
  typedef struct packed {
    logic range;
    logic trace;
    logic window;
    logic period;
  } reason_t;

  // Event counters
  typedef enum logic [4:0] {
    CntLate = 5'd0,
    CntSkipped = 5'd1,
    CntStale = 5'd2,
    CntRerrBin = 5'd3,
    CntRerr = 5'd4,
    CntDropped = 5'd5,
    CntBerr = 5'd6,
    CntFade = 5'd7,
    CntOverrange = 5'd8,
    CntHostLost = 5'd9,
    CntTraceSkipped = 5'd10,
    CntLaunchSkipped = 5'd11,
    CntLaunched = 5'd12,
    CntRefLoss = 5'd13,
    CntGlitch = 5'd14,
    CntDoubled = 5'd15,
    CntMissing = 5'd16,
    CntOutside = 5'd17,
    CntLockGained = 5'd18,
    CntLockLost = 5'd19,
    CntRefReturn = 5'd20,
    CntWinOverlap = 5'd21,
    CntCompSat = 5'd22
  } counter_e;

  localparam int unsigned NumCounters = 23;

  // Interrupt sources
  typedef enum logic [4:0] {
    IrqApplied = 5'd0,
    IrqRejected = 5'd1,
    IrqArmRefused = 5'd2,
    IrqStepDisarm = 5'd3,
    IrqLate = 5'd4,
    IrqSkipped = 5'd5,
    IrqStale = 5'd6,
    IrqDropped = 5'd7,
    IrqRerr = 5'd8,
    IrqBerr = 5'd9,
    IrqHostLost = 5'd10,
    IrqTraceSkipped = 5'd11,
    IrqLaunchSkipped = 5'd12,
    IrqFade = 5'd13,
    IrqOverrange = 5'd14,
    IrqRefLoss = 5'd15,
    IrqGlitch = 5'd16,
    IrqDoubled = 5'd17,
    IrqMissing = 5'd18,
    IrqOutside = 5'd19,
    IrqLockGained = 5'd20,
    IrqLockLost = 5'd21,
    IrqTpErr = 5'd22,
    IrqIdle = 5'd23,
    IrqTsNew = 5'd24,
    IrqRefReturn = 5'd25,
    IrqWinOverlap = 5'd26,
    IrqCompSat = 5'd27
  } irq_e;

  localparam int unsigned NumIrqs = 28;

  // Plain read-write registers
  typedef enum logic [5:0] {
    RwCtrl = 6'd0,
    RwIrqEnable = 6'd1,
    RwPeriodNs = 6'd2,
    RwPeriodFrac = 6'd3,
    RwRoundTripNs = 6'd4,
    RwWinOffset = 6'd5,
    RwWinLength = 6'd6,
    RwStateBaseLo = 6'd7,
    RwStateBaseHi = 6'd8,
    RwNcoInc = 6'd9,
    RwDcCfg = 6'd10,
    RwFadeThresh = 6'd11,
    RwGauge = 6'd12,
    RwFilter = 6'd13,
    RwTraceStart = 6'd14,
    RwTraceCount = 6'd15,
    RwTraceStride = 6'd16,
    RwGateBins = 6'd17,
    RwT0SecLo = 6'd18,
    RwT0SecHi = 6'd19,
    RwT0Ns = 6'd20,
    RwAddendNs = 6'd21,
    RwAddendFrac = 6'd22,
    RwStepSecLo = 6'd23,
    RwStepSecHi = 6'd24,
    RwStepNs = 6'd25,
    RwStepFrac = 6'd26,
    RwRefInterval = 6'd27,
    RwPpsWidth = 6'd28,
    RwSerLatency = 6'd29,
    RwDesLatency = 6'd30,
    RwServoCtrl = 6'd31,
    RwDacWord = 6'd32,
    RwDacDiv = 6'd33,
    RwGlitchMin = 6'd34,
    RwAcceptWin = 6'd35,
    RwServoKp = 6'd36,
    RwServoKi = 6'd37,
    RwLockThresh = 6'd38,
    RwLockCount = 6'd39,
    RwLossCount = 6'd40,
    RwTrimXOffset = 6'd41,
    RwTrimXGain = 6'd42,
    RwTrimYOffset = 6'd43,
    RwTrimYGain = 6'd44,
    RwTpCtrl = 6'd45,
    RwServoShift = 6'd46,
    RwServoFreq = 6'd47,
    RwChirpF0 = 6'd48,
    RwChirpRate = 6'd49,
    RwChirpBins = 6'd50,
    RwDacAmp = 6'd51,
    RwCompBins = 6'd52,
    RwCompSet = 6'd53,
    RwCompShift = 6'd54,
    RwLaunchMode = 6'd55,
    RwDacLatency = 6'd56,
    RwHDataI = 6'd57
  } rw_reg_e;

  localparam int unsigned NumRw = 58;

  typedef struct packed {
    reg_addr_t addr;
    reg_data_t mask;
    reg_data_t reset;
    logic shadow;
  } rw_desc_t;

  // Address, writable bits, reset value and shadow flag of each register
  localparam rw_desc_t RwTable[NumRw] = '{
      '{AddrCtrl, 32'h0000_0001, 32'h0, 1'b0},
      '{AddrIrqEnable, 32'h0FFF_FFFF, 32'h0, 1'b0},
      '{AddrPeriodNs, 32'h00FF_FFFF, 32'(PeriodNsReset), 1'b1},
      '{AddrPeriodFrac, 32'hFFFF_FFFF, 32'h0, 1'b1},
      '{AddrRoundTripNs, 32'h00FF_FFFF, 32'h0, 1'b1},
      '{AddrWinOffset, 32'h003F_FFFF, 32'h0, 1'b1},
      '{AddrWinLength, 32'h0003_FFFF, 32'(WinLengthReset), 1'b1},
      '{AddrStateBaseLo, 32'hFFFF_F000, 32'h0, 1'b1},
      '{AddrStateBaseHi, 32'h0000_00FF, 32'h0, 1'b1},
      '{AddrNcoInc, 32'hFFFF_FFFF, NcoIncReset, 1'b1},
      '{AddrDcCfg, 32'h0000_00F1, 32'h0, 1'b1},
      '{AddrFadeThresh, 32'hFFFF_FFFF, 32'h0, 1'b1},
      '{AddrGauge, 32'h0000_01FF, 32'(GaugeReset), 1'b1},
      '{AddrFilter, 32'h001F_731F, 32'h0, 1'b1},
      '{AddrTraceStart, 32'h0003_FFFF, 32'h0, 1'b1},
      '{AddrTraceCount, 32'h0003_FFFF, 32'(TraceCountReset), 1'b1},
      '{AddrTraceStride, 32'h0003_FFFF, 32'(TraceStrideReset), 1'b1},
      '{AddrGateBins, 32'h0000_03FF, 32'(GateBinsReset), 1'b1},
      '{AddrT0SecLo, 32'hFFFF_FFFF, 32'h0, 1'b0},
      '{AddrT0SecHi, 32'h0000_FFFF, 32'h0, 1'b0},
      '{AddrT0Ns, 32'h3FFF_FFFF, 32'h0, 1'b0},
      '{AddrAddendNs, 32'h0000_000F, 32'(AddendNsReset), 1'b0},
      '{AddrAddendFrac, 32'hFFFF_FFFF, AddendFracReset, 1'b0},
      '{AddrStepSecLo, 32'hFFFF_FFFF, 32'h0, 1'b0},
      '{AddrStepSecHi, 32'h0000_FFFF, 32'h0, 1'b0},
      '{AddrStepNs, 32'h7FFF_FFFF, 32'h0, 1'b0},
      '{AddrStepFrac, 32'hFFFF_FFFF, 32'h0, 1'b0},
      '{AddrRefInterval, 32'h3FFF_FFFF, 32'(RefIntervalReset), 1'b0},
      '{AddrPpsWidth, 32'h0000_FFFF, 32'(PpsWidthReset), 1'b0},
      '{AddrSerLatency, 32'h0000_00FF, 32'h0, 1'b0},
      '{AddrDesLatency, 32'h0000_00FF, 32'h0, 1'b0},
      '{AddrServoCtrl, 32'h0000_0003, 32'h0, 1'b0},
      '{AddrDacWord, 32'h000F_FFFF, 32'(DacWordReset), 1'b0},
      '{AddrDacDiv, 32'h0000_00FF, 32'(DacDivReset), 1'b0},
      '{AddrGlitchMin, 32'h0000_00FF, 32'(GlitchMinReset), 1'b0},
      '{AddrAcceptWin, 32'h0000_FFFF, 32'(AcceptWinReset), 1'b0},
      '{AddrServoKp, 32'h0000_FFFF, 32'h0, 1'b0},
      '{AddrServoKi, 32'h0000_FFFF, 32'h0, 1'b0},
      '{AddrLockThresh, 32'h0000_FFFF, 32'h0, 1'b0},
      '{AddrLockCount, 32'h0000_00FF, 32'(LockCountReset), 1'b0},
      '{AddrLossCount, 32'h0000_00FF, 32'(LossCountReset), 1'b0},
      '{AddrTrimXOffset, 32'h0000_FFFF, 32'h0, 1'b0},
      '{AddrTrimXGain, 32'h0000_FFFF, 32'(TrimGainReset), 1'b0},
      '{AddrTrimYOffset, 32'h0000_FFFF, 32'h0, 1'b0},
      '{AddrTrimYGain, 32'h0000_FFFF, 32'(TrimGainReset), 1'b0},
      '{AddrTpCtrl, 32'h0000_0003, 32'h0, 1'b0},
      '{AddrServoShift, 32'h000F_1F1F, ServoShiftReset, 1'b0},
      '{AddrServoFreq, 32'h001F_FFFF, 32'h0, 1'b0},
      '{AddrChirpF0, 32'hFFFF_FFFF, 32'h0, 1'b1},
      '{AddrChirpRate, 32'hFFFF_FFFF, 32'h0, 1'b1},
      '{AddrChirpBins, 32'h0000_03FF, 32'(ChirpBinsReset), 1'b1},
      '{AddrDacAmp, 32'h0000_1FFF, 32'(DacAmpReset), 1'b1},
      '{AddrCompBins, 32'h0000_03FF, 32'(CompBinsReset), 1'b1},
      '{AddrCompSet, 32'h0000_0001, 32'h0, 1'b1},
      '{AddrCompShift, 32'h0000_001F, 32'(CompShiftReset), 1'b1},
      '{AddrLaunchMode, 32'h0000_0001, 32'h0, 1'b0},
      '{AddrDacLatency, 32'h0000_003F, 32'h0, 1'b0},
      '{AddrHDataI, 32'h0003_FFFF, 32'h0, 1'b0}
  };

endpackage
