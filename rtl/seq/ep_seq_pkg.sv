package ep_seq_pkg;

  import ep_common_pkg::*;

  // low chip time bits that resolve one response window
  localparam int unsigned WindowW = 16;
  localparam int unsigned WordCountW = 6;
  localparam int unsigned ConfirmW = $clog2(DecConfirmDelay);

  typedef logic [WindowW-1:0] window_time_t;

  typedef enum logic [2:0] {
    SEQ_IDLE   = 3'd0,
    SEQ_ARMED  = 3'd1,
    SEQ_ABORT  = 3'd2,
    SEQ_DROP   = 3'd3,
    SEQ_RUN    = 3'd4,
    SEQ_FINISH = 3'd5
  } seq_state_e;

  // what a response on one bus is taken for, decided at its first sync
  typedef enum logic [2:0] {
    RX_NONE    = 3'd0,
    RX_ACCEPT  = 3'd1,
    RX_LATE    = 3'd2,
    RX_WRONG   = 3'd3,
    RX_DISCARD = 3'd4
  } rx_class_e;

  typedef enum logic [1:0] {
    WIN_EXPECT = 2'd0,
    WIN_SILENT = 2'd1,
    WIN_ABSORB = 2'd2
  } window_kind_e;

  typedef enum logic [1:0] {
    CHECK_IDLE    = 2'd0,
    CHECK_WAIT    = 2'd1,
    CHECK_RECEIVE = 2'd2,
    CHECK_END     = 2'd3
  } check_phase_e;

  // the receiving rt's window that follows a response of the transmitting rt
  // no attempt was waiting for
  typedef enum logic [1:0] {
    TRAIL_IDLE   = 2'd0,
    TRAIL_SENDER = 2'd1,
    TRAIL_WINDOW = 2'd2,
    TRAIL_HEARD  = 2'd3
  } trail_state_e;

  // transfer plan, decoded once at arming
  typedef struct packed {
    logic                  send_ram;
    logic                  send_command2;
    logic [WordCountW-1:0] send_total;
  } send_plan_t;

  typedef struct packed {
    logic                  rt_rt;
    logic                  broadcast;
    logic [WordCountW-1:0] receive_words;
    logic                  status_exempt;
    rt_addr_t              rt1;
    rt_addr_t              rt2;
  } receive_plan_t;

  // one received data word for the buffer
  typedef struct packed {
    logic [4:0]  index;
    logic [15:0] tag;
    logic [15:0] data;
  } store_word_t;

endpackage
