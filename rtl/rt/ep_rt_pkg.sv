package ep_rt_pkg;

  import ep_common_pkg::*;

  // descriptors: index is {transmit, subaddress}
  localparam int unsigned NumSubaddresses = 32;
  localparam int unsigned NumRtDescs = 64;
  localparam int unsigned RtDescIndexW = 6;
  localparam int unsigned WordAddrW = 13;
  localparam int unsigned WordCountW = 6;
  localparam int unsigned RingSizeW = 4;
  localparam int unsigned MaxRingLog2 = 12;

  // message ram rows
  localparam int unsigned RtDescRowBase = 'h000;
  localparam int unsigned IllegalRowBase = 'h080;
  localparam int unsigned IllegalRows = 64;
  localparam int unsigned IllegalIndexW = 12;
  localparam int unsigned RtDataRowBase = 'h0c0;

  // timing registers, in clocks
  localparam int unsigned RespDelayW = 10;
  localparam int unsigned RespDelayMin = 320;
  localparam int unsigned RespDelayMax = 768;
  localparam int unsigned RespDelayReset = 384;
  localparam int unsigned RtrtTimeoutW = 13;
  localparam int unsigned RtrtTimeoutMin = 256;
  localparam int unsigned RtrtTimeoutMax = 8191;
  localparam int unsigned RtrtTimeoutReset = 3648;
  localparam int unsigned RtFailsafeClks = 43520;
  localparam int unsigned RtGapClks = 0;

  // message engine timer: its targets lie within 2^16 clocks of the arming
  // cycle; a reply's timer fires in the cycle before its sync reaches the
  // pins, the next contiguous sync is due one word and the confirmation
  // delay after the last, and an RT-RT status with S at Q is confirmed
  // DecConfirmDelay after Q
  localparam int unsigned RtTimerW = 17;
  localparam int unsigned RtReplyOffset = SyncToParityClks - MidSyncClks - 1;
  localparam int unsigned RtWatchMarginClks = 64;
  localparam int unsigned RtWatchOffset = WordClks + DecConfirmDelay + RtWatchMarginClks;
  localparam int unsigned RtStatusLimitBase = SyncToParityClks;
  localparam int unsigned RtStatusDecideBase = SyncToParityClks + DecConfirmDelay;

  // event log
  localparam int unsigned RtLogTagW = 48;
  localparam int unsigned RtLogSizeW = 4;
  localparam int unsigned RtLogIndexW = 10;
  localparam int unsigned RtMinLogSizeLog2 = 4;
  localparam int unsigned RtMaxLogSizeLog2 = 9;
  localparam int unsigned RtLogOverflowW = 16;
  localparam int unsigned RtCounterW = 32;

  // mode codes
  localparam logic [4:0] ModeDynamicBusControl = 5'd0;
  localparam logic [4:0] ModeSynchronize = 5'd1;
  localparam logic [4:0] ModeTransmitStatus = 5'd2;
  localparam logic [4:0] ModeSelfTest = 5'd3;
  localparam logic [4:0] ModeTxShutdown = 5'd4;
  localparam logic [4:0] ModeTxOverride = 5'd5;
  localparam logic [4:0] ModeInhibitTf = 5'd6;
  localparam logic [4:0] ModeOverrideTf = 5'd7;
  localparam logic [4:0] ModeResetRt = 5'd8;
  localparam logic [4:0] ModeVectorWord = 5'd16;
  localparam logic [4:0] ModeSyncData = 5'd17;
  localparam logic [4:0] ModeLastCommand = 5'd18;
  localparam logic [4:0] ModeBitWord = 5'd19;
  localparam logic [4:0] ModeSelectedShutdown = 5'd20;
  localparam logic [4:0] ModeSelectedOverride = 5'd21;

  typedef logic [RtDescIndexW-1:0] rt_desc_index_t;
  typedef logic [WordAddrW-1:0] word_addr_t;
  typedef logic [WordCountW-1:0] word_count_t;

  // descriptor configuration row, written by the host
  typedef enum logic [1:0] {
    BUF_SINGLE    = 2'd0,
    BUF_PING_PONG = 2'd1,
    BUF_CIRCULAR  = 2'd2,
    BUF_RESERVED  = 2'd3
  } buf_mode_e;

  typedef struct packed {
    logic [11:0]          reserved3;
    logic [RingSizeW-1:0] ring_size_log2;
    logic [2:0]           reserved2;
    word_addr_t           buffer1;
    logic [2:0]           reserved1;
    word_addr_t           buffer0;
    logic [10:0]          reserved0;
    logic                 swap_toggle;
    logic                 log_success;
    logic                 irq;
    buf_mode_e            mode;
  } rt_desc_cfg_t;

  // descriptor state row, the block's mirror
  typedef struct packed {
    logic [31:0] tag;
    logic [7:0]  message_count;
    logic [7:0]  wrap_count;
    logic        swap_applied;
    logic        fresh;
    logic        current;
    word_addr_t  ring_pointer;
  } rt_desc_state_t;

  // end of a message
  typedef enum logic [3:0] {
    RT_OK          = 4'd0,
    RT_ILLEGAL     = 4'd1,
    RT_DATA_ERROR  = 4'd2,
    RT_WORD_COUNT  = 4'd3,
    RT_SUPERSEDED  = 4'd4,
    RT_NO_STATUS   = 4'd5,
    RT_BAD_STATUS  = 4'd6,
    RT_BUSY        = 4'd7,
    RT_SHUTDOWN    = 4'd8,
    RT_FAILSAFE    = 4'd9,
    RT_LATE_REPLY  = 4'd10,
    RT_DISABLED    = 4'd11
  } rt_outcome_e;

  // command unit to message engine: one validated command
  typedef struct packed {
    logic        bus;
    logic [15:0] word;
    chip_time_t  tag;
    logic        broadcast;
    logic        mode;
    logic        legal;
    word_count_t words;
    logic        sender_of_broadcast;
    logic        log_success;
    logic        irq;
  } rt_cmd_t;

  // command unit table look-up
  typedef enum logic [1:0] {
    CMD_IDLE  = 2'd0,
    CMD_TABLE = 2'd1,
    CMD_DESC  = 2'd2,
    CMD_WAIT  = 2'd3
  } rt_cmd_state_e;

  // message engine phases
  typedef enum logic [2:0] {
    MSG_IDLE       = 3'd0,
    MSG_RECEIVE    = 3'd1,
    MSG_RTRT_WAIT  = 3'd2,
    MSG_RTRT_WORD  = 3'd3,
    MSG_REPLY_WAIT = 3'd4,
    MSG_TRANSMIT   = 3'd5,
    MSG_SUPERSEDED = 3'd6
  } rt_msg_phase_e;

  // message engine's exchange with the buffer manager
  typedef enum logic [1:0] {
    XFER_IDLE   = 2'd0,
    XFER_START  = 2'd1,
    XFER_ACTIVE = 2'd2,
    XFER_END    = 2'd3
  } rt_xfer_e;

  // second command of an RT-RT transfer in which this RT receives
  typedef struct packed {
    logic        bus;
    logic [15:0] word;
    chip_time_t  tag;
  } rt_second_t;

  // message engine to buffer manager, at validation
  typedef struct packed {
    logic           transmit;
    logic [4:0]     subaddress;
    word_count_t    words;
    logic           broadcast;
    logic [31:0]    tag;
  } rt_buf_start_t;

  // register configuration seen by the bus side
  typedef struct packed {
    logic                    enable;
    logic                    broadcast_enable;
    logic                    dbc_accept;
    rt_addr_t                address;
    logic                    service_request;
    logic                    busy;
    logic                    subsystem_flag;
    logic                    terminal_flag;
    logic [RespDelayW-1:0]   resp_delay;
    logic [RtrtTimeoutW-1:0] rtrt_timeout;
    logic [15:0]             vector_word;
    logic [15:0]             bit_word;
  } rt_cfg_t;

  // bus-side state seen by the host
  typedef struct packed {
    logic        message_active;
    logic [1:0]  shutdown;
    logic        tf_inhibit;
    logic [15:0] last_command;
    logic        last_command_valid;
    logic [15:0] last_status;
    logic [15:0] selected_word;
    logic [15:0] sync_data;
    chip_time_t  sync_tag;
  } rt_state_t;

  // one message end, to the log writer and counters
  typedef struct packed {
    chip_time_t   tag;
    logic [15:0]  status_sent;
    logic [15:0]  command;
    logic [15:0]  second;
    word_addr_t   data_addr;
    word_count_t  words;
    rt_outcome_e  outcome;
    logic         bus;
    logic         broadcast;
    logic         log;
    logic         irq;
  } rt_end_t;

  // log entry rows
  typedef struct packed {
    logic [15:0]          status_sent;
    logic [RtLogTagW-1:0] tag;
  } rt_log_row0_t;

  typedef struct packed {
    logic [6:0]  reserved;
    logic        broadcast;
    logic        bus;
    rt_outcome_e outcome;
    word_count_t words;
    word_addr_t  data_addr;
    logic [15:0] second;
    logic [15:0] command;
  } rt_log_row1_t;

endpackage
