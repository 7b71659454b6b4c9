package ep_rt_reg_pkg;

  localparam logic [11:0] RtRegId = 12'h000;
  localparam logic [11:0] RtRegVersion = 12'h004;
  localparam logic [11:0] RtRegCtrl = 12'h008;
  localparam logic [11:0] RtRegStatus = 12'h00c;
  localparam logic [11:0] RtRegStraps = 12'h010;
  localparam logic [11:0] RtRegStatusBits = 12'h014;
  localparam logic [11:0] RtRegRespDelay = 12'h018;
  localparam logic [11:0] RtRegRtrtTimeout = 12'h01c;
  localparam logic [11:0] RtRegVector = 12'h020;
  localparam logic [11:0] RtRegBitWord = 12'h024;
  localparam logic [11:0] RtRegSyncData = 12'h028;
  localparam logic [11:0] RtRegSyncTagLo = 12'h02c;
  localparam logic [11:0] RtRegSyncTagHi = 12'h030;
  localparam logic [11:0] RtRegLastCommand = 12'h034;
  localparam logic [11:0] RtRegLastStatus = 12'h038;
  localparam logic [11:0] RtRegSelectedWord = 12'h03c;
  localparam logic [11:0] RtRegLock = 12'h040;
  localparam logic [11:0] RtRegLogBase = 12'h044;
  localparam logic [11:0] RtRegLogSize = 12'h048;
  localparam logic [11:0] RtRegLogWrIndex = 12'h04c;
  localparam logic [11:0] RtRegLogRdIndex = 12'h050;
  localparam logic [11:0] RtRegLogOverflow = 12'h054;
  localparam logic [11:0] RtRegIrqStatus = 12'h058;
  localparam logic [11:0] RtRegIrqMask = 12'h05c;
  localparam logic [11:0] RtRegCntValid = 12'h060;
  localparam logic [11:0] RtRegCntError = 12'h064;
  localparam logic [11:0] RtRegCntIllegal = 12'h068;
  localparam logic [11:0] RtRegCntSuperseded = 12'h06c;
  localparam logic [11:0] RtRegCommand = 12'h070;

  localparam logic [31:0] RtIdValue = 32'h4550_5254;
  localparam logic [31:0] RtVersionValue = 32'h0000_0100;

  // ctrl
  localparam int unsigned RtCtrlEnableBit = 0;
  localparam int unsigned RtCtrlBroadcastBit = 1;
  localparam int unsigned RtCtrlDbcAcceptBit = 2;

  // status
  localparam int unsigned RtStatusInitBusyBit = 0;
  localparam int unsigned RtStatusEnabledBit = 1;
  localparam int unsigned RtStatusMessageBit = 2;
  localparam int unsigned RtStatusShutdownABit = 3;
  localparam int unsigned RtStatusShutdownBBit = 4;
  localparam int unsigned RtStatusTfInhibitBit = 5;

  // straps
  localparam int unsigned RtStrapsLiveLsb = 0;
  localparam int unsigned RtStrapsLiveParityBit = 5;
  localparam int unsigned RtStrapsParityOkBit = 6;
  localparam int unsigned RtStrapsLatchedLsb = 8;
  localparam int unsigned RtStrapsLatchedValidBit = 16;

  // status bits
  localparam int unsigned RtBitsTerminalFlagBit = 0;
  localparam int unsigned RtBitsSubsystemFlagBit = 1;
  localparam int unsigned RtBitsBusyBit = 2;
  localparam int unsigned RtBitsServiceRequestBit = 3;

  // interrupt causes
  localparam int unsigned RtIrqLogBit = 0;
  localparam int unsigned RtIrqOverflowBit = 1;
  localparam int unsigned RtIrqFailsafeBit = 2;
  localparam int unsigned RtIrqResetRtBit = 3;
  localparam int unsigned RtIrqCauses = 4;

  // command
  localparam int unsigned RtCommandClearCountersBit = 0;

  // reset values
  localparam logic [13:4] RtLogBaseReset = 10'h3c0;
  localparam logic [3:0] RtLogSizeReset = 4'd4;

endpackage
