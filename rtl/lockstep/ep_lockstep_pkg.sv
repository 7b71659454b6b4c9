package ep_lockstep_pkg;

  // core ports
  localparam int unsigned AddrW = 32;
  localparam int unsigned DataW = 32;
  localparam int unsigned BeW = DataW / 8;
  localparam int unsigned WordAddrW = AddrW - 2;
  localparam int unsigned MaxOutstanding = 2;
  localparam int unsigned StoresAfterHalt = 2;

  // block parameters, defaults and limits
  localparam int unsigned StaggerDefault = 2;
  localparam int unsigned StaggerMax = 4;
  localparam int unsigned StateWordsDefault = 40;
  localparam int unsigned StateWordsMax = 48;
  localparam int unsigned StateAddrW = 6;
  localparam int unsigned StoreDepth = 32;
  localparam int unsigned StoreIndexW = 5;
  localparam int unsigned StoreCountW = 6;
  localparam int unsigned NumRegions = 4;
  localparam int unsigned LogDepth = 16;
  localparam int unsigned LogIndexW = 4;
  localparam int unsigned TimeW = 64;
  localparam int unsigned SlotCheckW = 7;
  localparam int unsigned SlotCodeW = DataW + SlotCheckW;

  // comparator latency, from core B driving a value to the report
  localparam int unsigned CompareLatency = 2;

  // high-water mark: the buffer's count is registered once before the
  // checkpoint controller sees it and once more as the halt request, so two
  // stores can still be granted before core A sees the halt, and the core may
  // issue StoresAfterHalt more after it
  localparam int unsigned HaltPathClocks = 2;
  localparam int unsigned StoreHighWater = StoreDepth - HaltPathClocks - StoresAfterHalt - 1;

  // register defaults and floors
  localparam int unsigned IntervalW = 24;
  localparam int unsigned IntervalFloor = 256;
  localparam logic [IntervalW-1:0] IntervalReset = 24'd4096;
  localparam int unsigned RollbackLimitW = 8;
  localparam logic [RollbackLimitW-1:0] RollbackLimitReset = 8'd3;
  localparam int unsigned ResetHoldW = 8;
  localparam logic [ResetHoldW-1:0] ResetHoldReset = 8'd4;
  localparam int unsigned HaltTimeoutW = 16;
  localparam logic [HaltTimeoutW-1:0] HaltTimeoutReset = 16'd1024;
  localparam logic [HaltTimeoutW-1:0] HaltTimeoutFloor = 16'd16;
  localparam int unsigned CounterW = 32;
  localparam int unsigned SeqW = 32;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [DataW-1:0] data_t;
  typedef logic [BeW-1:0] be_t;
  typedef logic [WordAddrW-1:0] word_addr_t;
  typedef logic [StateAddrW-1:0] state_addr_t;
  typedef logic [TimeW-1:0] time_t;
  typedef logic [SlotCodeW-1:0] slot_code_t;

  // everything the block drives into one core; core B gets core A's vector
  // Stagger clocks later
  typedef struct packed {
    logic        rst_n;
    logic        halt_req;
    logic        irq;
    logic        instr_gnt;
    logic        instr_rvalid;
    data_t       instr_rdata;
    logic        instr_err;
    logic        data_gnt;
    logic        data_rvalid;
    data_t       data_rdata;
    logic        data_err;
    state_addr_t state_addr;
    logic        state_we;
    data_t       state_wdata;
  } core_in_t;

  // everything a core drives, in comparison order: bit 0 is instr_addr[0]
  // and bit 136 is alert
  typedef struct packed {
    logic  alert;
    logic  halted;
    data_t state_rdata;
    logic  data_req;
    logic  data_we;
    be_t   data_be;
    data_t data_wdata;
    addr_t data_addr;
    logic  instr_req;
    addr_t instr_addr;
  } core_out_t;

  localparam int unsigned CoreOutW = $bits(core_out_t);
  localparam int unsigned CompareBitW = 8;

  // compared groups and their first bits
  typedef enum logic [1:0] {
    GROUP_FETCH   = 2'd0,
    GROUP_DATA    = 2'd1,
    GROUP_STATE   = 2'd2,
    GROUP_CONTROL = 2'd3
  } group_e;

  localparam int unsigned NumGroups = 4;
  localparam int unsigned GroupDataFirst = 33;
  localparam int unsigned GroupStateFirst = 103;
  localparam int unsigned GroupControlFirst = 135;

  typedef struct packed {
    logic                   valid;
    logic                   selftest;
    group_e                 group;
    logic [CompareBitW-1:0] bit_index;
  } mismatch_t;

  // requests on a core or system port
  typedef struct packed {
    addr_t addr;
  } fetch_req_t;

  typedef struct packed {
    logic  we;
    be_t   be;
    addr_t addr;
    data_t wdata;
  } data_req_t;

  // device regions
  typedef struct packed {
    addr_t base;
    addr_t mask;
  } region_t;

  // store buffer entry; parity is even over every other field
  typedef struct packed {
    logic       parity;
    logic       device;
    be_t        be;
    word_addr_t word_addr;
    data_t      data;
  } store_entry_t;

  // block phase, as STATUS shows it
  typedef enum logic [3:0] {
    PHASE_DISABLED     = 4'd0,
    PHASE_RUN          = 4'd1,
    PHASE_CKPT_HALT    = 4'd2,
    PHASE_CKPT_READ    = 4'd3,
    PHASE_CKPT_COMPARE = 4'd4,
    PHASE_CKPT_PARITY  = 4'd5,
    PHASE_CKPT_DRAIN   = 4'd6,
    PHASE_CKPT_COMMIT  = 4'd7,
    PHASE_RB_QUIESCE   = 4'd8,
    PHASE_RB_RESET     = 4'd9,
    PHASE_RB_HALT      = 4'd10,
    PHASE_RB_RESTORE   = 4'd11,
    PHASE_RB_RELEASE   = 4'd12,
    PHASE_STOPPING     = 4'd13,
    PHASE_FATAL        = 4'd14
  } phase_e;

  // rollback and fatal causes
  typedef enum logic [3:0] {
    CAUSE_NONE          = 4'd0,
    CAUSE_MISMATCH      = 4'd1,
    CAUSE_ALERT_A       = 4'd2,
    CAUSE_ALERT_B       = 4'd3,
    CAUSE_HALT_TIMEOUT  = 4'd4,
    CAUSE_PARITY        = 4'd5,
    CAUSE_SELFTEST      = 4'd6,
    CAUSE_ROLLBACK_LIMIT = 4'd7,
    CAUSE_SLOT_ERROR    = 4'd8
  } cause_e;

  // event log entry kinds
  typedef enum logic [3:0] {
    EVENT_NONE        = 4'd0,
    EVENT_CHECKPOINT  = 4'd1,
    EVENT_ROLLBACK    = 4'd2,
    EVENT_FATAL       = 4'd3,
    EVENT_DRAIN_ERROR = 4'd4,
    EVENT_SELFTEST    = 4'd5,
    EVENT_SLOT_FIXED  = 4'd6
  } event_e;

  // one event from the checkpoint controller to the host unit
  typedef struct packed {
    event_e                 kind;
    cause_e                 cause;
    group_e                 group;
    logic [CompareBitW-1:0] bit_index;
    logic                   device_repeat;
    logic                   abandoned;
    logic                   no_slot;
    logic                   pass;
    logic [31:0]            value;
  } event_t;

  // register map, byte offsets
  localparam int unsigned RegAddrW = 12;
  localparam logic [RegAddrW-1:0] RegId = 12'h000;
  localparam logic [RegAddrW-1:0] RegVersion = 12'h004;
  localparam logic [RegAddrW-1:0] RegControl = 12'h008;
  localparam logic [RegAddrW-1:0] RegCommand = 12'h00c;
  localparam logic [RegAddrW-1:0] RegStatus = 12'h010;
  localparam logic [RegAddrW-1:0] RegCkptInterval = 12'h014;
  localparam logic [RegAddrW-1:0] RegMaxRollbacks = 12'h018;
  localparam logic [RegAddrW-1:0] RegResetHold = 12'h01c;
  localparam logic [RegAddrW-1:0] RegHaltTimeout = 12'h020;
  localparam logic [RegAddrW-1:0] RegSelftest = 12'h024;
  localparam logic [RegAddrW-1:0] RegSelftestStatus = 12'h028;
  localparam logic [RegAddrW-1:0] RegIrqStatus = 12'h02c;
  localparam logic [RegAddrW-1:0] RegIrqMask = 12'h030;
  localparam logic [RegAddrW-1:0] RegLastMismatch = 12'h034;
  localparam logic [RegAddrW-1:0] RegCommitSeq = 12'h038;
  localparam logic [RegAddrW-1:0] RegLogWrIndex = 12'h03c;
  localparam logic [RegAddrW-1:0] RegLogRdIndex = 12'h040;
  localparam logic [RegAddrW-1:0] RegLogOverflow = 12'h044;
  localparam logic [RegAddrW-1:0] RegRegionFirst = 12'h080;
  localparam logic [RegAddrW-1:0] RegCounterFirst = 12'h0c0;
  localparam logic [RegAddrW-1:0] RegLogFirst = 12'h100;
  localparam logic [RegAddrW-1:0] RegSlotFirst = 12'h200;

  localparam logic [31:0] IdValue = 32'h4550_4c53;
  localparam logic [31:0] VersionValue = 32'h0000_0100;

  // control and command bits
  localparam int unsigned ControlEnableBit = 0;
  localparam int unsigned CommandCheckpointBit = 0;
  localparam int unsigned CommandClearBit = 1;

  // counters, in register order from RegCounterFirst
  typedef enum logic [3:0] {
    COUNT_CHECKPOINTS     = 4'd0,
    COUNT_ROLLBACKS       = 4'd1,
    COUNT_MISMATCH_FETCH  = 4'd2,
    COUNT_MISMATCH_DATA   = 4'd3,
    COUNT_MISMATCH_STATE  = 4'd4,
    COUNT_MISMATCH_CONTROL = 4'd5,
    COUNT_ALERTS          = 4'd6,
    COUNT_HALT_TIMEOUTS   = 4'd7,
    COUNT_SLOT_CORRECTED  = 4'd8,
    COUNT_SLOT_UNCORRECTABLE = 4'd9,
    COUNT_PARITY_ERRORS   = 4'd10,
    COUNT_DRAIN_ERRORS    = 4'd11,
    COUNT_SELFTESTS       = 4'd12
  } counter_e;

  localparam int unsigned NumCounters = 13;

  // interrupt causes
  localparam int unsigned IrqCheckpointBit = 0;
  localparam int unsigned IrqRollbackBit = 1;
  localparam int unsigned IrqFatalBit = 2;
  localparam int unsigned IrqDrainErrorBit = 3;
  localparam int unsigned IrqSlotFixedBit = 4;
  localparam int unsigned IrqLogBit = 5;
  localparam int unsigned IrqOverflowBit = 6;
  localparam int unsigned IrqSelftestBit = 7;
  localparam int unsigned NumIrqCauses = 8;

  // an address in any enabled device region
  function automatic logic in_device_region(input addr_t addr, input region_t regions[NumRegions]);
    logic hit;
    hit = 1'b0;
    for (int unsigned r = 0; r < NumRegions; r++) begin
      hit |= (regions[r].mask != '0) &&
             ((addr & regions[r].mask) == (regions[r].base & regions[r].mask));
    end
    return hit;
  endfunction

  // most drain writes outstanding on the system data port
  // The checkpoint and rollback bounds hold while the system answers within
  // this many clocks of its grant.
  localparam int unsigned DrainOutstanding = 8;

endpackage
