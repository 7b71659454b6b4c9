package ep_pkg;

  import ep_common_pkg::*;

  // field widths
  localparam int unsigned TimeoutW = 12;
  localparam int unsigned RespTimeW = 12;
  localparam int unsigned DurationW = 20;
  localparam int unsigned FitW = 26;
  localparam int unsigned DescIndexW = 8;
  localparam int unsigned NumDescs = 256;
  localparam int unsigned NumPolicies = 8;
  localparam int unsigned PolicyIndexW = 3;
  localparam int unsigned RetryCountW = 3;
  localparam int unsigned AttemptW = 3;
  localparam int unsigned MinorIndexW = 6;
  localparam int unsigned MinorCountW = 7;
  localparam int unsigned ListLengthW = 9;
  localparam int unsigned AperDepth = 16;
  localparam int unsigned AperCountW = 5;
  localparam int unsigned HealthCountW = 16;
  localparam int unsigned StreakW = 8;
  localparam int unsigned ThresholdW = 8;
  localparam int unsigned EndCountW = 8;
  localparam int unsigned LogSizeW = 4;
  localparam int unsigned LogIndexW = 10;
  localparam int unsigned LogOverflowW = 16;
  localparam int unsigned CounterW = 32;

  // limits
  localparam int unsigned MinGap = 128;
  localparam int unsigned MinFailsafe = 43520;
  localparam int unsigned MinLogSizeLog2 = 4;
  localparam int unsigned MaxLogSizeLog2 = 9;

  // message ram rows
  localparam int unsigned DescRowBase = 'h000;
  localparam int unsigned HealthRowBase = 'h200;
  localparam int unsigned MinorTableRowBase = 'h280;
  localparam int unsigned DataRowBase = 'h2a0;

  typedef logic [DescIndexW-1:0] desc_index_t;

  typedef enum logic [2:0] {
    XFER_BC_RT    = 3'd0,
    XFER_RT_BC    = 3'd1,
    XFER_RT_RT    = 3'd2,
    XFER_MODE     = 3'd3,
    XFER_MODE_RX  = 3'd4,
    XFER_MODE_TX  = 3'd5,
    XFER_INVALID  = 3'd7
  } xfer_e;

  // descriptor configuration row
  typedef struct packed {
    logic        swap_toggle;
    logic        log_success;
    logic        tag_words;
    logic        ping_pong;
    logic        rt_rt;
    logic        forced_bus;
    logic        preferred_bus;
    logic [PolicyIndexW-1:0] policy;
    ram_addr_t   buffer1;
    ram_addr_t   buffer0;
    logic [15:0] command2;
    logic [15:0] command1;
  } desc_cfg_t;

  typedef enum logic [3:0] {
    OUT_OK          = 4'd0,
    OUT_NO_RESPONSE = 4'd1,
    OUT_FORMAT      = 4'd2,
    OUT_MSG_ERROR   = 4'd3,
    OUT_BUSY        = 4'd4,
    OUT_TX_FAULT    = 4'd5,
    OUT_DESC_ERROR  = 4'd6,
    OUT_SKIPPED     = 4'd7,
    OUT_NEVER_FITS  = 4'd8,
    OUT_FIT_TIMEOUT = 4'd9
  } outcome_e;

  // descriptor result row
  typedef struct packed {
    logic [EndCountW-1:0] end_count;
    logic                 swap_applied;
    logic                 current_buffer;
    logic                 bus;
    logic [3:0]           attempts;
    outcome_e             outcome;
    logic [RespTimeW-1:0] response_time;
    logic [15:0]          status2;
    logic [15:0]          status1;
  } desc_result_t;

  typedef struct packed {
    logic [3:0]             triggers;
    logic                   alternate_first;
    logic [RetryCountW-1:0] retries;
  } policy_t;

  localparam int unsigned TrigNoResponse = 0;
  localparam int unsigned TrigFormat = 1;
  localparam int unsigned TrigMsgError = 2;
  localparam int unsigned TrigBusy = 3;

  typedef struct packed {
    logic [FailsafeW-1:0] failsafe;
    logic [RespTimeW-1:0] resp_max;
    logic [RespTimeW-1:0] resp_min;
    logic [TimeoutW-1:0]  timeout;
    logic [GapW-1:0]      gap;
  } timing_t;

  // message handed from the scheduler to the retry engine
  typedef enum logic [1:0] {
    OFFER_RUN  = 2'd0,
    OFFER_SKIP = 2'd1,
    OFFER_FAIL = 2'd2
  } offer_e;

  typedef struct packed {
    offer_e      kind;
    outcome_e    fail_outcome;
    logic        aperiodic;
    desc_index_t index;
    desc_cfg_t   cfg;
    policy_t     policy;
    timing_t     timing;
    target_t     target;
  } offer_t;

  // one attempt handed from the retry engine to the sequencer
  typedef struct packed {
    xfer_e       xfer;
    logic        broadcast;
    logic [15:0] command1;
    logic [15:0] command2;
    logic [5:0]  words;
    ram_addr_t   buffer;
    logic        tag_words;
    logic        bus;
    desc_index_t index;
    logic [AttemptW-1:0] attempt;
    timing_t     timing;
    target_t     target;
  } attempt_t;

  typedef struct packed {
    outcome_e             outcome;
    logic                 fault_second;
    logic                 first_good;
    logic                 second_good;
    logic [15:0]          status1;
    logic [15:0]          status2;
    logic [RespTimeW-1:0] response_time;
  } attempt_result_t;

  // end of a message, to the host
  typedef struct packed {
    desc_index_t index;
    outcome_e    outcome;
    logic        aperiodic;
    logic [3:0]  attempts;
    logic        bus;
    logic [15:0] status1;
    logic [15:0] status2;
    logic [RespTimeW-1:0] response_time;
    logic        log_success;
    logic        buffer_valid;
    logic        current_buffer;
    logic        swap_applied;
  } end_report_t;

  // ping-pong state of one descriptor
  typedef struct packed {
    logic swap_toggle;
    logic swap_applied;
    logic current_buffer;
  } pp_state_t;

  // event log
  typedef enum logic [7:0] {
    EV_END_COMPLETED  = 8'h01,
    EV_END_FAILED     = 8'h02,
    EV_END_SKIPPED    = 8'h03,
    EV_ATTEMPT_FAILED = 8'h04,
    EV_LATE_START     = 8'h10,
    EV_FRAME_OVERRUN  = 8'h11,
    EV_OUT_OF_ORDER   = 8'h12,
    EV_WRONG_BUS      = 8'h20,
    EV_LATE_RESPONSE  = 8'h21,
    EV_UNEXPECTED     = 8'h22,
    EV_FAILSAFE_TRIP  = 8'h23,
    EV_DEMOTED        = 8'h30,
    EV_RESTORED       = 8'h31
  } event_e;

  typedef struct packed {
    event_e              code;
    desc_index_t         index;
    logic                bus;
    logic [AttemptW-1:0] attempt;
    logic [31:0]         detail;
  } event_t;

  // health
  typedef struct packed {
    rt_addr_t rt;
    logic     bus;
    logic     good;
  } health_event_t;

  typedef struct packed {
    logic [30:0]             reserved;
    logic                    demoted;
    logic [StreakW-1:0]      good_streak;
    logic [StreakW-1:0]      consecutive;
    logic [HealthCountW-1:0] failures;
  } health_row0_t;

  // register configuration shared by the units
  typedef struct packed {
    logic                   enable;
    logic                   aper_enable;
    chip_time_t             start_time;
    offset_t                minor_period;
    logic [MinorCountW-1:0] minor_count;
  } sched_cfg_t;

  typedef struct packed {
    logic [ThresholdW-1:0] restore_m;
    logic [ThresholdW-1:0] demote_n;
  } health_cfg_t;

  typedef struct packed {
    logic [LogSizeW-1:0]  size_log2;
    logic [13:4]          base;
  } log_cfg_t;

  typedef policy_t [NumPolicies-1:0] policy_table_t;

endpackage
