`include "ep_assert.svh"

module ep_health
  import ep_common_pkg::*;
  import ep_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  chip_time_t                               time_i,
    input  health_cfg_t                              cfg_i,
    input  logic                                     event_valid_i,
    input  health_event_t                            event_i,
    output logic                                     event_ready_o,
    output logic                                     busy_o,
    output logic          [NumBuses-1:0][NumRts-1:0] demoted_o,
    input  logic                                     host_req_i,
    input  logic                                     host_restore_i,
    input  rt_addr_t                                 host_rt_i,
    input  logic                                     host_bus_i,
    output logic                                     host_ack_o,
    output logic          [         3:0][      31:0] snapshot_o,
    output logic                                     clear_busy_o,
    output ram_req_t                                 ram_req_o,
    input  ram_rsp_t                                 ram_rsp_i,
    output logic                                     log_valid_o,
    output event_t                                   log_o,
    input  logic                                     log_ready_i
);

  localparam int unsigned TableRows = 128;
  localparam int unsigned ClearRowW = 7;
`ifndef SYNTHESIS
  localparam int unsigned ClearLimit = 256;
`endif
  localparam logic [ClearRowW-1:0] ClearLast = ClearRowW'(TableRows - 1);
  localparam logic [HealthCountW-1:0] FailuresMax = '1;
  localparam logic [StreakW-1:0] StreakMax = '1;
  localparam int unsigned LogBusBit = 8;
  localparam int unsigned RtSlots = 2 ** $bits(rt_addr_t);

  typedef enum logic [2:0] {
    H_CLEAR,
    H_IDLE,
    H_READ,
    H_WAIT,
    H_UPDATE,
    H_WRITE_COUNTS,
    H_WRITE_TIME,
    H_FINISH
  } state_e;

  typedef enum logic [1:0] {
    OP_EVENT,
    OP_SNAPSHOT,
    OP_RESTORE
  } op_e;

  state_e state_q;
  state_e state_d;
  op_e op_q;
  rt_addr_t rt_q;
  logic bus_q;
  logic good_q;
  logic [ClearRowW-1:0] clear_row_q;
  logic read_row_q;
  logic received_q;
  health_row0_t counts_q;
  health_row0_t counts_next_q;
  chip_time_t time_q;
  logic change_q;
  logic [NumBuses-1:0][NumRts-1:0] demoted_q;
  logic [3:0][31:0] snapshot_q;
  logic log_valid_q;
  event_t log_q;
  logic host_older_q;

  // arbitration in arrival order, an event wins a tie
  logic host_pending;
  logic take_event;
  logic take_host;
  logic finish_ready;

  // a request in service stays asserted until its acknowledge and must not age against events
  assign host_pending = host_req_i && ((state_q == H_IDLE) || (state_q == H_CLEAR) ||
                                       (op_q == OP_EVENT));
  assign take_event = (state_q == H_IDLE) && event_valid_i && !(host_pending && host_older_q);
  assign take_host = (state_q == H_IDLE) && host_pending && !take_event;
  assign finish_ready = !(change_q && log_valid_q);

  assign event_ready_o = take_event;
  assign host_ack_o = (state_q == H_FINISH) && finish_ready && (op_q != OP_EVENT);
  assign busy_o = event_valid_i || ((op_q == OP_EVENT) && (state_q != H_IDLE) &&
      (state_q != H_CLEAR));
  assign clear_busy_o = state_q == H_CLEAR;
  assign demoted_o = demoted_q;
  assign snapshot_o = snapshot_q;
  assign log_valid_o = log_valid_q;
  assign log_o = log_q;

  // rt 31 reads a zero pad bit
  function automatic logic demoted_at(input logic [NumBuses-1:0][NumRts-1:0] table_i,
                                      input logic bus, input rt_addr_t rt);
    logic [RtSlots-1:0] row;
    row = RtSlots'(table_i[bus]);
    return row[rt];
  endfunction

  // counts after one event
  health_row0_t counts_next;
  logic [StreakW-1:0] consecutive_inc;
  logic [StreakW-1:0] streak_inc;
  logic demoted_now;

  assign demoted_now = demoted_at(demoted_q, bus_q, rt_q);
  assign consecutive_inc = (counts_q.consecutive == StreakMax) ? StreakMax :
      counts_q.consecutive + 1'b1;
  assign streak_inc = (counts_q.good_streak == StreakMax) ? StreakMax : counts_q.good_streak + 1'b1;

  always_comb begin
    counts_next = counts_q;
    counts_next.reserved = '0;
    counts_next.demoted = demoted_now;
    if (good_q) begin
      counts_next.consecutive = '0;
      counts_next.good_streak = streak_inc;
      if (demoted_now && (streak_inc >= cfg_i.restore_m)) begin
        counts_next.demoted = 1'b0;
        counts_next.good_streak = '0;
      end
    end else begin
      counts_next.failures = (counts_q.failures == FailuresMax) ? FailuresMax :
          counts_q.failures + 1'b1;
      counts_next.consecutive = consecutive_inc;
      counts_next.good_streak = '0;
      if ((cfg_i.demote_n != '0) && (consecutive_inc >= cfg_i.demote_n)) begin
        counts_next.demoted = 1'b1;
      end
    end
  end

  // ram port
  ram_addr_t entry_row;

  assign entry_row = ram_addr_t'(HealthRowBase) | ram_addr_t'({rt_q, bus_q, 1'b0});

  always_comb begin
    ram_req_o = '0;
    ram_req_o.lanes = '1;
    unique case (state_q)
      H_CLEAR: begin
        ram_req_o.req   = 1'b1;
        ram_req_o.write = 1'b1;
        ram_req_o.addr  = ram_addr_t'(HealthRowBase) | ram_addr_t'(clear_row_q);
      end
      H_READ: begin
        ram_req_o.req  = 1'b1;
        ram_req_o.addr = entry_row | ram_addr_t'(read_row_q);
      end
      H_WRITE_COUNTS: begin
        ram_req_o.req   = 1'b1;
        ram_req_o.write = 1'b1;
        ram_req_o.addr  = entry_row;
        ram_req_o.wdata = (op_q == OP_RESTORE) ? '0 : ram_data_t'(counts_next_q);
      end
      H_WRITE_TIME: begin
        ram_req_o.req   = 1'b1;
        ram_req_o.write = 1'b1;
        ram_req_o.addr  = entry_row | ram_addr_t'(1);
        ram_req_o.wdata = time_q;
      end
      default: ;
    endcase
  end

  // state
  logic read_done;

  assign read_done = ram_rsp_i.rvalid && ((op_q == OP_EVENT) || received_q);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      H_CLEAR: if (ram_rsp_i.gnt && (clear_row_q == ClearLast)) state_d = H_IDLE;
      H_IDLE: begin
        if (take_event) state_d = H_READ;
        else if (take_host) state_d = host_restore_i ? H_WRITE_COUNTS : H_READ;
      end
      H_READ: if (ram_rsp_i.gnt && ((op_q == OP_EVENT) || read_row_q)) state_d = H_WAIT;
      H_WAIT: begin
        if (read_done) state_d = (op_q == OP_EVENT) ? H_UPDATE : H_FINISH;
      end
      H_UPDATE: state_d = H_WRITE_COUNTS;
      H_WRITE_COUNTS: begin
        if (ram_rsp_i.gnt) state_d = ((op_q == OP_EVENT) && good_q) ? H_WRITE_TIME : H_FINISH;
      end
      H_WRITE_TIME: if (ram_rsp_i.gnt) state_d = H_FINISH;
      H_FINISH: if (finish_ready) state_d = H_IDLE;
      default: state_d = H_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= H_CLEAR;
      clear_row_q <= '0;
    end else begin
      state_q <= state_d;
      if ((state_q == H_CLEAR) && ram_rsp_i.gnt) begin
        clear_row_q <= clear_row_q + 1'b1;
      end
    end
  end

  // request and entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= OP_EVENT;
      rt_q <= '0;
      bus_q <= 1'b0;
      good_q <= 1'b0;
      read_row_q <= 1'b0;
      received_q <= 1'b0;
      counts_q <= '0;
      counts_next_q <= '0;
      time_q <= '0;
      change_q <= 1'b0;
      demoted_q <= '0;
      snapshot_q <= '0;
    end else begin
      if (take_event) begin
        op_q <= OP_EVENT;
        rt_q <= event_i.rt;
        bus_q <= event_i.bus;
        good_q <= event_i.good;
        read_row_q <= 1'b0;
        received_q <= 1'b0;
        change_q <= 1'b0;
      end else if (take_host) begin
        op_q <= host_restore_i ? OP_RESTORE : OP_SNAPSHOT;
        rt_q <= host_rt_i;
        bus_q <= host_bus_i;
        good_q <= 1'b0;
        read_row_q <= 1'b0;
        received_q <= 1'b0;
        change_q <= host_restore_i && demoted_at(demoted_q, host_bus_i, host_rt_i);
      end

      if ((state_q == H_READ) && ram_rsp_i.gnt) begin
        read_row_q <= 1'b1;
      end

      // both rows of a snapshot are latched in one cycle
      if (ram_rsp_i.rvalid) begin
        received_q <= 1'b1;
        if (!received_q) begin
          counts_q <= health_row0_t'(ram_rsp_i.rdata);
        end
        if (received_q && (op_q == OP_SNAPSHOT)) begin
          snapshot_q <= {ram_rsp_i.rdata, ram_data_t'(counts_q)};
        end
      end

      if (state_q == H_UPDATE) begin
        counts_next_q <= counts_next;
        time_q <= time_i;
        change_q <= counts_next.demoted != demoted_now;
      end

      if ((state_q == H_WRITE_COUNTS) && ram_rsp_i.gnt && (rt_q != rt_addr_t'(BroadcastRt))) begin
        demoted_q[bus_q][rt_q] <= (op_q == OP_EVENT) && counts_next_q.demoted;
      end
    end
  end

  // host request order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_older_q <= 1'b0;
    end else begin
      host_older_q <= host_pending && !take_host && (host_older_q || !event_valid_i || take_event);
    end
  end

  // demoted and restored log
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
      log_q <= '0;
    end else if ((state_q == H_FINISH) && finish_ready && change_q) begin
      log_valid_q <= 1'b1;
      log_q <= '0;
      log_q.code <= ((op_q == OP_EVENT) && counts_next_q.demoted) ? EV_DEMOTED : EV_RESTORED;
      log_q.bus <= bus_q;
      log_q.detail <= '0;
      log_q.detail[LogBusBit] <= bus_q;
      log_q.detail[$bits(rt_addr_t)-1:0] <= rt_q;
    end else if (log_ready_i) begin
      log_valid_q <= 1'b0;
    end
  end

  // assertions
`ifndef SYNTHESIS
  logic [8:0] clear_cycles_q;
  logic [1:0] reads_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_cycles_q <= '0;
      reads_open_q   <= '0;
    end else begin
      if (clear_busy_o) begin
        clear_cycles_q <= clear_cycles_q + 1'b1;
      end
      reads_open_q <= reads_open_q + 2'((ram_req_o.req && !ram_req_o.write && ram_rsp_i.gnt))
          - 2'(ram_rsp_i.rvalid);
    end
  end
`endif

  `EP_ASSERT(a_event_hold, event_valid_i && !event_ready_o |=> event_valid_i && $stable(event_i))
  `EP_ASSERT(a_host_hold, host_req_i && !host_ack_o |=> host_req_i && $stable
                          ({host_restore_i, host_rt_i, host_bus_i}))
  `EP_ASSERT(a_log_hold, log_valid_o && !log_ready_i |=> log_valid_o && $stable(log_o))
  `EP_ASSERT(a_ram_hold, ram_req_o.req && !ram_rsp_i.gnt |=> ram_req_o.req && $stable(ram_req_o))
  `EP_ASSERT(a_one_request, !(take_event && take_host))
  `EP_ASSERT(a_serial_event, event_ready_o |-> state_q == H_IDLE)
  `EP_ASSERT(a_serial_ack, host_ack_o |-> (op_q != OP_EVENT) && host_req_i)
  `EP_ASSERT(a_event_rt, event_valid_i |-> event_i.rt != rt_addr_t'(BroadcastRt))
  `EP_ASSERT(a_clear_quiet, clear_busy_o |-> !event_ready_o && !host_ack_o && !log_valid_o)
  `EP_ASSERT(a_clear_bound, clear_busy_o |-> clear_cycles_q < 9'(ClearLimit))
  `EP_ASSERT(a_read_expected, ram_rsp_i.rvalid |-> reads_open_q != '0)
  `EP_ASSERT(a_busy_event,
             (state_q != H_IDLE) && (state_q != H_CLEAR) && (op_q == OP_EVENT) |-> busy_o)
  `EP_ASSERT_KNOWN(a_event_ready_known, event_ready_o)
  `EP_ASSERT_KNOWN(a_ack_known, host_ack_o)
  `EP_ASSERT_KNOWN(a_ram_req_known, ram_req_o.req)
  `EP_ASSERT_KNOWN(a_log_known, log_valid_o)
  `EP_ASSERT_KNOWN(a_demoted_known, demoted_o)
  `EP_COVER(c_demote, log_valid_o && log_ready_i && (log_o.code == EV_DEMOTED))
  `EP_COVER(c_restore, log_valid_o && log_ready_i && (log_o.code == EV_RESTORED))
  `EP_COVER(c_host_first, (state_q == H_IDLE) && event_valid_i && take_host)
  `EP_COVER(c_log_stall, (state_q == H_FINISH) && !finish_ready)

endmodule
