// Register map seen by the control-processor model

`include "ebc_regs.svh"

localparam bit [15:0] RegNodeId = 16'(EBC_NODE_ID);
localparam bit [15:0] RegIngestCfg = 16'(EBC_INGEST_CFG);
localparam bit [15:0] RegRelock = 16'(EBC_RELOCK);
localparam bit [15:0] RegStatus = 16'(EBC_STATUS);
localparam bit [15:0] RegIrqMask = 16'(EBC_IRQ_MASK);
localparam bit [15:0] RegLock = 16'(EBC_LOCK);
localparam bit [15:0] RegTimeLo = 16'(EBC_TIME_LO);
localparam bit [15:0] RegTimeHi = 16'(EBC_TIME_HI);

localparam bit [15:0] RegCntFilled = 16'(EBC_CNT_FILLED);
localparam bit [15:0] RegCntStale = 16'(EBC_CNT_STALE);
localparam bit [15:0] RegCntOutOfWindow = 16'(EBC_CNT_OUT_OF_WINDOW);

localparam bit [15:0] RegArmTargets = 16'(EBC_ARM_TARGETS);
localparam bit [15:0] RegArmCountLo = 16'(EBC_ARM_COUNT_LO);
localparam bit [15:0] RegArmCountHi = 16'(EBC_ARM_COUNT_HI);
localparam bit [15:0] RegArmCmd = 16'(EBC_ARM_CMD);
localparam bit [15:0] RegArmResult = 16'(EBC_ARM_RESULT);
localparam bit [15:0] RegArmPending = 16'(EBC_ARM_PENDING);
localparam bit [15:0] RegArmDraining = 16'(EBC_ARM_DRAINING);
localparam bit [15:0] RegActiveBanks = 16'(EBC_ACTIVE_BANKS);

localparam bit [15:0] RegTblSel = 16'(EBC_TBL_SEL);
localparam bit [15:0] RegTblIndex = 16'(EBC_TBL_INDEX);
localparam bit [15:0] RegTblData = 16'(EBC_TBL_DATA);

// Indexed registers, whose header macros take arguments
localparam bit [15:0] RegStreamCntBase = 16'h0140;
localparam bit [15:0] StreamCntStride = 16'h0020;
localparam bit [15:0] CntClamp = 16'h0000;
localparam bit [15:0] CntJump = 16'h0004;
localparam bit [15:0] CntFftOverflow = 16'h0008;
localparam bit [15:0] CntRequantSat = 16'h000C;
localparam bit [15:0] CntOutDrop = 16'h0010;

localparam bit [15:0] RegStreamBase = 16'h1000;
localparam bit [15:0] StreamStride = 16'h0200;
localparam bit [15:0] StreamStatus = 16'h0000;
localparam bit [15:0] StreamBank0 = 16'h0100;
localparam bit [15:0] BankStride = 16'h0080;
localparam bit [15:0] BankCtrl = 16'h0000;
localparam bit [15:0] BankEpoch = 16'h0004;
localparam bit [15:0] BankFftScale = 16'h0008;
localparam bit [15:0] BankDelayDiff = 16'h0010;
localparam bit [15:0] BankPhaseDiff = 16'h0030;

localparam bit [31:0] StreamIdleMask = EBC_STREAM_STATUS_RUNNING_MASK |
    EBC_STREAM_STATUS_START_PENDING_MASK | EBC_STREAM_STATUS_STOP_PENDING_MASK |
    EBC_STREAM_STATUS_ARM_PENDING_MASK | EBC_STREAM_STATUS_ARM_DRAINING_MASK;

localparam int unsigned StartGrid = 8192;
localparam int unsigned StartLead = 1024;

// Margin kept from every timing rule, because the time base is only estimated
localparam int unsigned ArmMargin = 256;
