package ep_reg_pkg;

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00c;
  localparam logic [11:0] RegCommand = 12'h010;
  localparam logic [11:0] RegStartTimeLo = 12'h014;
  localparam logic [11:0] RegStartTimeHi = 12'h018;
  localparam logic [11:0] RegMinorPeriod = 12'h01c;
  localparam logic [11:0] RegMinorCount = 12'h020;
  localparam logic [11:0] RegGap = 12'h024;
  localparam logic [11:0] RegTimeout = 12'h028;
  localparam logic [11:0] RegRespWindow = 12'h02c;
  localparam logic [11:0] RegFailsafe = 12'h030;
  localparam logic [11:0] RegHealthCfg = 12'h034;
  localparam logic [11:0] RegLogBase = 12'h038;
  localparam logic [11:0] RegLogSize = 12'h03c;
  localparam logic [11:0] RegLogWrIndex = 12'h040;
  localparam logic [11:0] RegLogRdIndex = 12'h044;
  localparam logic [11:0] RegLogOverflow = 12'h048;
  localparam logic [11:0] RegFrameStatus = 12'h04c;
  localparam logic [11:0] RegCntCompleted = 12'h050;
  localparam logic [11:0] RegCntFailed = 12'h054;
  localparam logic [11:0] RegCntSkipped = 12'h058;
  localparam logic [11:0] RegCntLate = 12'h05c;
  localparam logic [11:0] RegCntOverrun = 12'h060;
  localparam logic [11:0] RegAperPush = 12'h080;
  localparam logic [11:0] RegAperStatus = 12'h084;
  localparam logic [11:0] RegCommitLo = 12'h090;
  localparam logic [11:0] RegCommitHi = 12'h094;
  localparam logic [11:0] RegCommitIndex = 12'h098;
  localparam logic [11:0] RegHealthSelect = 12'h0a0;
  localparam logic [11:0] RegHealthSnap0 = 12'h0a4;
  localparam logic [11:0] RegHealthSnap1 = 12'h0a8;
  localparam logic [11:0] RegHealthSnap2 = 12'h0ac;
  localparam logic [11:0] RegHealthSnap3 = 12'h0b0;
  localparam logic [11:0] RegHealthRestore = 12'h0b4;
  localparam logic [11:0] RegDemotedA = 12'h0b8;
  localparam logic [11:0] RegDemotedB = 12'h0bc;
  localparam logic [11:0] RegPolicyBase = 12'h100;

  localparam logic [31:0] IdValue = 32'h4550_4243;
  localparam logic [31:0] VersionValue = 32'h0000_0101;

  // ctrl
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlAperEnableBit = 1;

  // status
  localparam int unsigned StatusClearBusyBit = 0;
  localparam int unsigned StatusRunningBit = 1;
  localparam int unsigned StatusMessageBit = 2;
  localparam int unsigned StatusCommitBusyBit = 3;

  // command
  localparam int unsigned CommandFlushBit = 0;
  localparam int unsigned CommandClearCountersBit = 1;

  // reset values
  localparam logic [23:0] MinorPeriodReset = 24'd64000;
  localparam logic [6:0] MinorCountReset = 7'd1;
  localparam logic [11:0] GapReset = 12'd128;
  localparam logic [11:0] TimeoutReset = 12'd896;
  localparam logic [11:0] RespMinReset = 12'd256;
  localparam logic [11:0] RespMaxReset = 12'd768;
  localparam logic [16:0] FailsafeReset = 17'd46080;
  localparam logic [7:0] DemoteNReset = 8'd3;
  localparam logic [7:0] RestoreMReset = 8'd4;
  localparam logic [13:4] LogBaseReset = 10'h3c0;
  localparam logic [3:0] LogSizeReset = 4'd4;

endpackage
