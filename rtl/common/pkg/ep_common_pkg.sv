package ep_common_pkg;

  // bus timing in clocks
  localparam int unsigned HalfBitClks = 32;
  localparam int unsigned BitClks = 64;
  localparam int unsigned WordBits = 20;
  localparam int unsigned WordClks = 1280;
  localparam int unsigned MidSyncClks = 96;
  localparam int unsigned MidParityClks = 1248;
  localparam int unsigned SyncToParityClks = 1152;

  localparam int unsigned NumBuses = 2;
  localparam int unsigned NumRts = 31;
  localparam int unsigned BroadcastRt = 31;
  localparam int unsigned MaxDataWords = 32;

  // field widths
  localparam int unsigned TimeW = 64;
  localparam int unsigned OffsetW = 24;
  localparam int unsigned FrameSeqW = 2;
  localparam int unsigned GapW = 12;
  localparam int unsigned FailsafeW = 17;

  // fixed latencies shared between units
  localparam int unsigned RamReadLatency = 2;
  localparam int unsigned DecInputLatency = 6;
  localparam int unsigned DecConfirmDelay = 82;
  localparam int unsigned DecEndDelay = 2;
  localparam int unsigned DecBlankClks = 64;

  // message ram, one macro of 2048 rows by 64 bits
  localparam int unsigned RamRows = 2048;
  localparam int unsigned RamAddrW = 11;
  localparam int unsigned RamDataW = 64;
  localparam int unsigned RamLanes = 4;

  // host bus
  localparam int unsigned AxiAddrW = 15;
  localparam int unsigned AxiDataW = 32;
  localparam logic [AxiAddrW-1:0] RamWindowBase = 15'h4000;

  typedef logic [RamAddrW-1:0] ram_addr_t;
  typedef logic [RamDataW-1:0] ram_data_t;
  typedef logic [TimeW-1:0] chip_time_t;
  typedef logic [OffsetW-1:0] offset_t;
  typedef logic [4:0] rt_addr_t;

  // line and word types
  typedef enum logic {
    SYNC_DATA = 1'b0,
    SYNC_CMD  = 1'b1
  } sync_e;

  // filtered bus level inside a decoder
  typedef enum logic [1:0] {
    LINE_IDLE = 2'b00,
    LINE_LOW  = 2'b01,
    LINE_HIGH = 2'b10,
    LINE_BAD  = 2'b11
  } line_e;

  typedef struct packed {
    sync_e       sync;
    logic [15:0] data;
  } tx_word_t;

  typedef struct packed {
    logic        err_manchester;
    logic        err_parity;
    logic        err_bit_count;
    logic        contiguous;
    sync_e       sync;
    logic [15:0] data;
    chip_time_t  tag;
  } rx_word_t;

  // command and status word fields
  typedef struct packed {
    rt_addr_t   rt;
    logic       transmit;
    logic [4:0] subaddress;
    logic [4:0] count;
  } command_t;

  typedef struct packed {
    rt_addr_t   rt;
    logic       message_error;
    logic       instrumentation;
    logic       service_request;
    logic [2:0] reserved;
    logic       broadcast_received;
    logic       busy;
    logic       subsystem_flag;
    logic       dynamic_bus_control;
    logic       terminal_flag;
  } status_t;

  // start target of an encoder: asap, or a frame and offset
  typedef struct packed {
    logic                 asap;
    logic [FrameSeqW-1:0] frame;
    offset_t              offset;
  } target_t;

  // frame time base seen by the encoders
  typedef struct packed {
    logic                 tick;
    logic                 running;
    logic [FrameSeqW-1:0] frame;
    offset_t              now;
  } frame_t;

  // ram port of a block requester
  typedef struct packed {
    logic                req;
    logic                write;
    ram_addr_t           addr;
    ram_data_t           wdata;
    logic [RamLanes-1:0] lanes;
  } ram_req_t;

  typedef struct packed {
    logic      gnt;
    logic      rvalid;
    ram_data_t rdata;
  } ram_rsp_t;

endpackage
