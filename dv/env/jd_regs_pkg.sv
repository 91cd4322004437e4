// Register map seen by the testbench

package jd_regs_pkg;

  // General
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegCmd = 12'h00C;
  localparam logic [11:0] RegStatus = 12'h010;
  localparam logic [11:0] RegIrqStatus = 12'h014;
  localparam logic [11:0] RegIrqEnable = 12'h018;
  localparam logic [11:0] RegApplyStatus = 12'h01C;
  localparam logic [11:0] RegPulseIndexLo = 12'h020;
  localparam logic [11:0] RegPulseIndexHi = 12'h024;
  localparam logic [11:0] RegWriteRefusal = 12'h028;

  // Shadow configuration
  localparam logic [11:0] RegPeriodNs = 12'h040;
  localparam logic [11:0] RegPeriodFrac = 12'h044;
  localparam logic [11:0] RegRoundTripNs = 12'h048;
  localparam logic [11:0] RegWinOffset = 12'h04C;
  localparam logic [11:0] RegWinLength = 12'h050;
  localparam logic [11:0] RegStateBaseLo = 12'h054;
  localparam logic [11:0] RegStateBaseHi = 12'h058;
  localparam logic [11:0] RegNcoInc = 12'h05C;
  localparam logic [11:0] RegDcCfg = 12'h060;
  localparam logic [11:0] RegFadeThresh = 12'h064;
  localparam logic [11:0] RegGauge = 12'h068;
  localparam logic [11:0] RegFilter = 12'h06C;
  localparam logic [11:0] RegTraceStart = 12'h070;
  localparam logic [11:0] RegTraceCount = 12'h074;
  localparam logic [11:0] RegTraceStride = 12'h078;
  localparam logic [11:0] RegGateBins = 12'h07C;

  // Scheduler and time base
  localparam logic [11:0] RegT0SecLo = 12'h080;
  localparam logic [11:0] RegT0SecHi = 12'h084;
  localparam logic [11:0] RegT0Ns = 12'h088;
  localparam logic [11:0] RegAddendNs = 12'h0A0;
  localparam logic [11:0] RegAddendFrac = 12'h0A4;
  localparam logic [11:0] RegTimeSecLo = 12'h0A8;
  localparam logic [11:0] RegTimeSecHi = 12'h0AC;
  localparam logic [11:0] RegTimeNs = 12'h0B0;
  localparam logic [11:0] RegTimeFrac = 12'h0B4;
  localparam logic [11:0] RegStepSecLo = 12'h0B8;
  localparam logic [11:0] RegStepSecHi = 12'h0BC;
  localparam logic [11:0] RegStepNs = 12'h0C0;
  localparam logic [11:0] RegStepFrac = 12'h0C4;
  localparam logic [11:0] RegRefInterval = 12'h0C8;
  localparam logic [11:0] RegPpsWidth = 12'h0CC;
  localparam logic [11:0] RegSerLatency = 12'h0D0;
  localparam logic [11:0] RegDesLatency = 12'h0D4;

  // Servo
  localparam logic [11:0] RegServoCtrl = 12'h100;
  localparam logic [11:0] RegDacWord = 12'h104;
  localparam logic [11:0] RegDacDiv = 12'h108;

  // Capture and matched filter
  localparam logic [11:0] RegTrimXOffset = 12'h180;
  localparam logic [11:0] RegTrimXGain = 12'h184;
  localparam logic [11:0] RegTrimYOffset = 12'h188;
  localparam logic [11:0] RegTrimYGain = 12'h18C;
  localparam logic [11:0] RegTpCtrl = 12'h190;
  localparam logic [11:0] RegTpErrX = 12'h194;
  localparam logic [11:0] RegTpErrY = 12'h198;
  localparam logic [11:0] RegCoefAddr = 12'h1C0;
  localparam logic [11:0] RegCoefData = 12'h1C4;

  // Counters
  localparam logic [11:0] RegCntLate = 12'h200;
  localparam logic [11:0] RegCntSkipped = 12'h204;
  localparam logic [11:0] RegCntStale = 12'h208;
  localparam logic [11:0] RegCntRerrBin = 12'h20C;
  localparam logic [11:0] RegCntRerr = 12'h210;
  localparam logic [11:0] RegCntDropped = 12'h214;
  localparam logic [11:0] RegCntBerr = 12'h218;
  localparam logic [11:0] RegCntFade = 12'h21C;
  localparam logic [11:0] RegCntOverrange = 12'h220;
  localparam logic [11:0] RegCntHostLost = 12'h224;
  localparam logic [11:0] RegCntTraceSkipped = 12'h228;
  localparam logic [11:0] RegCntLaunchSkipped = 12'h22C;
  localparam logic [11:0] RegCntLaunched = 12'h230;
  localparam logic [11:0] RegCntRefLoss = 12'h234;
  localparam logic [11:0] RegCntGlitch = 12'h238;
  localparam logic [11:0] RegCntDoubled = 12'h23C;
  localparam logic [11:0] RegCntMissing = 12'h240;
  localparam logic [11:0] RegCntOutside = 12'h244;
  localparam logic [11:0] RegCntLockGained = 12'h248;
  localparam logic [11:0] RegCntLockLost = 12'h24C;
  localparam logic [11:0] RegCntRefReturn = 12'h250;
  localparam logic [11:0] RegCntWinOverlap = 12'h254;
  localparam logic [11:0] RegCntCompSat = 12'h258;

  // Chirped launch and pulse compression
  localparam logic [11:0] RegChirpF0 = 12'h300;
  localparam logic [11:0] RegChirpRate = 12'h304;
  localparam logic [11:0] RegChirpBins = 12'h308;
  localparam logic [11:0] RegDacAmp = 12'h30C;
  localparam logic [11:0] RegCompBins = 12'h310;
  localparam logic [11:0] RegCompSet = 12'h314;
  localparam logic [11:0] RegCompShift = 12'h318;
  localparam logic [11:0] RegLaunchMode = 12'h340;
  localparam logic [11:0] RegDacLatency = 12'h344;
  localparam logic [11:0] RegHAddr = 12'h348;
  localparam logic [11:0] RegHDataI = 12'h34C;
  localparam logic [11:0] RegHDataQ = 12'h350;

  // Command bits
  localparam int unsigned CmdApply = 0;
  localparam int unsigned CmdArm = 1;
  localparam int unsigned CmdDisarm = 2;
  localparam int unsigned CmdStep = 3;
  localparam int unsigned CmdTpClear = 4;

  // Status bits
  localparam int unsigned StatusIdle = 0;
  localparam int unsigned StatusEnable = 1;
  localparam int unsigned StatusArmed = 2;
  localparam int unsigned StatusApplyPending = 3;
  localparam int unsigned StatusLaunchMode = 12;
  localparam int unsigned StatusActiveCompSet = 13;
  localparam int unsigned StatusCompBusy = 14;

  // Interrupt bits
  localparam int unsigned IrqApplied = 0;
  localparam int unsigned IrqRejected = 1;
  localparam int unsigned IrqArmRefused = 2;
  localparam int unsigned IrqStepDisarm = 3;
  localparam int unsigned IrqLate = 4;
  localparam int unsigned IrqSkipped = 5;
  localparam int unsigned IrqStale = 6;
  localparam int unsigned IrqDropped = 7;
  localparam int unsigned IrqRerr = 8;
  localparam int unsigned IrqBerr = 9;
  localparam int unsigned IrqHostLost = 10;
  localparam int unsigned IrqTraceSkipped = 11;
  localparam int unsigned IrqLaunchSkipped = 12;
  localparam int unsigned IrqFade = 13;
  localparam int unsigned IrqOverrange = 14;
  localparam int unsigned IrqTpErr = 22;
  localparam int unsigned IrqIdle = 23;
  localparam int unsigned IrqWinOverlap = 26;
  localparam int unsigned IrqCompSat = 27;
  localparam logic [31:0] IrqMask = 32'h0FFF_FFFF;

  localparam logic [31:0] IdValue = 32'h4A44_4153;

endpackage
