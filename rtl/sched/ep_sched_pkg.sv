package ep_sched_pkg;

  import ep_common_pkg::*;
  import ep_pkg::*;

  // frame epochs, wider than the frame sequence so a walker that lags
  // several frames behind still tells old lists from the next one
  localparam int unsigned EpochW = 4;
  localparam int unsigned EpochCount = 2 ** EpochW;
  localparam int unsigned ListPtrW = 12;
  localparam int unsigned ListWordW = 32;
  localparam int unsigned FitLeadMin = 8;
  // an end record without bus activity passes the retry engine only this far
  // ahead of the next fixed start, so the entry it may displace is accepted again in time
  localparam int unsigned EndRoom = 64;
  localparam int unsigned SpanW = DurationW;

  // aperiodic queue storage: the queued entries and, ahead of them, the
  // flushed entries that still owe their skip end
  localparam int unsigned AperPlaces = 2 * AperDepth;
  localparam int unsigned AperPlacePtrW = $clog2(AperPlaces);
  localparam int unsigned AperPlaceW = $clog2(AperPlaces + 1);

  typedef logic [EpochW-1:0] epoch_t;
  typedef logic [ListPtrW-1:0] list_ptr_t;

  // where a captured entry stands against the running frames
  typedef enum logic [1:0] {
    ENTRY_STALE   = 2'd0,
    ENTRY_CURRENT = 2'd1,
    ENTRY_AHEAD   = 2'd2,
    ENTRY_DROP    = 2'd3
  } entry_class_e;

  typedef enum logic [2:0] {
    WALK_IDLE  = 3'd0,
    WALK_TABLE = 3'd1,
    WALK_ENTRY = 3'd2,
    WALK_DESC  = 3'd3,
    WALK_END   = 3'd4
  } walk_state_e;

  typedef enum logic [1:0] {
    FETCH_IDLE = 2'd0,
    FETCH_REQ  = 2'd1,
    FETCH_WAIT = 2'd2
  } fetch_state_e;

  typedef enum logic [1:0] {
    READ_TABLE      = 2'd0,
    READ_LIST       = 2'd1,
    READ_ENTRY_DESC = 2'd2,
    READ_HEAD_DESC  = 2'd3
  } read_kind_e;

  typedef enum logic [2:0] {
    HEAD_EMPTY   = 3'd0,
    HEAD_FETCH   = 3'd1,
    HEAD_SPAN    = 3'd2,
    HEAD_READY   = 3'd3,
    HEAD_OFFERED = 3'd4,
    HEAD_FLIGHT  = 3'd5
  } head_state_e;

  // minor-frame table entry
  typedef struct packed {
    logic [6:0]             reserved_high;
    logic [ListLengthW-1:0] count;
    logic [1:0]             reserved_mid;
    list_ptr_t              list;
    logic [1:0]             reserved_low;
  } minor_entry_t;

  // schedule list entry
  typedef struct packed {
    desc_index_t index;
    offset_t     offset;
  } list_entry_t;

  // descriptor, policy and timing taken in one capture cycle
  typedef struct packed {
    desc_cfg_t cfg;
    policy_t   policy;
    timing_t   timing;
  } snapshot_t;

  // scheduled entry held by the lookahead
  typedef struct packed {
    desc_index_t index;
    offset_t     offset;
    logic        out_of_order;
    epoch_t      epoch;
    snapshot_t   snap;
  } sched_entry_t;

  function automatic entry_class_e entry_class(epoch_t epoch, epoch_t current, logic running,
                                               logic enable);
    if (epoch == current + EpochW'(1)) begin
      return enable ? ENTRY_AHEAD : ENTRY_DROP;
    end
    if ((epoch == current) && running) begin
      return ENTRY_CURRENT;
    end
    return ENTRY_STALE;
  endfunction

  function automatic logic [MinorIndexW-1:0] next_minor(logic [MinorIndexW-1:0] minor,
                                                        logic [MinorCountW-1:0] count);
    logic [MinorCountW-1:0] following;
    following = MinorCountW'(minor) + MinorCountW'(1);
    return (following >= count) ? '0 : following[MinorIndexW-1:0];
  endfunction

endpackage
