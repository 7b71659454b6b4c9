module ep_host_end
  import ep_common_pkg::*;
  import ep_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        end_valid_i,
    input  end_report_t end_i,
    output logic        end_ready_o,
    output desc_index_t pp_index_o,
    input  pp_state_t   pp_state_i,
    output logic        pp_write_o,
    output logic        pp_current_o,
    output logic        pp_applied_o,
    output ram_req_t    ram_req_o,
    input  ram_rsp_t    ram_rsp_i,
    output logic        event_valid_o,
    output event_t      event_o,
    input  logic        event_ready_i,
    output logic        completed_o,
    output logic        failed_o,
    output logic        skipped_o
);

  `include "ep_assert.svh"

  typedef enum logic [1:0] {
    END_IDLE,
    END_READ,
    END_WAIT,
    END_WRITE
  } end_state_e;

  end_state_e   state_q;
  end_report_t  report_q;
  logic         current_q;
  logic         applied_q;
  logic         log_pending_q;
  desc_result_t result_q;
  logic         accept;
  logic         log_needed;
  desc_result_t old_result;
  desc_result_t new_result;

  assign end_ready_o  = (state_q == END_IDLE) && !log_pending_q;
  assign accept       = end_valid_i && end_ready_o;
  assign log_needed   = (end_i.outcome != OUT_OK) || end_i.log_success;

  // ping-pong flops, written at acceptance
  assign pp_index_o   = end_i.index;
  assign pp_write_o   = accept && end_i.buffer_valid;
  assign pp_current_o = end_i.current_buffer;
  assign pp_applied_o = end_i.swap_applied;

  // counters
  assign completed_o  = accept && (end_i.outcome == OUT_OK);
  assign skipped_o    = accept && (end_i.outcome == OUT_SKIPPED);
  assign failed_o     = accept && (end_i.outcome != OUT_OK) && (end_i.outcome != OUT_SKIPPED);

  // result row
  assign old_result   = desc_result_t'(ram_rsp_i.rdata[$bits(desc_result_t)-1:0]);

  always_comb begin
    new_result                = '0;
    new_result.status1        = report_q.status1;
    new_result.status2        = report_q.status2;
    new_result.response_time  = report_q.response_time;
    new_result.outcome        = report_q.outcome;
    new_result.attempts       = report_q.attempts;
    new_result.bus            = report_q.bus;
    new_result.current_buffer = current_q;
    new_result.swap_applied   = applied_q;
    new_result.end_count      = old_result.end_count + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= END_IDLE;
      report_q  <= '0;
      current_q <= 1'b0;
      applied_q <= 1'b0;
      result_q  <= '0;
    end else begin
      unique case (state_q)
        END_IDLE: begin
          if (accept) begin
            report_q  <= end_i;
            current_q <= end_i.buffer_valid ? end_i.current_buffer : pp_state_i.current_buffer;
            applied_q <= end_i.buffer_valid ? end_i.swap_applied : pp_state_i.swap_applied;
            state_q   <= END_READ;
          end
        end
        END_READ: begin
          if (ram_rsp_i.gnt) begin
            state_q <= END_WAIT;
          end
        end
        END_WAIT: begin
          if (ram_rsp_i.rvalid) begin
            result_q <= new_result;
            state_q  <= END_WRITE;
          end
        end
        END_WRITE: begin
          if (ram_rsp_i.gnt) begin
            state_q <= END_IDLE;
          end
        end
        default: state_q <= END_IDLE;
      endcase
    end
  end

  always_comb begin
    ram_req_o       = '0;
    ram_req_o.req   = (state_q == END_READ) || (state_q == END_WRITE);
    ram_req_o.write = (state_q == END_WRITE);
    ram_req_o.addr  = ram_addr_t'(DescRowBase) + ram_addr_t'({report_q.index, 1'b1});
    ram_req_o.wdata = ram_data_t'(result_q);
    ram_req_o.lanes = '1;
  end

  // end summary event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_pending_q <= 1'b0;
    end else if (accept) begin
      log_pending_q <= log_needed;
    end else if (event_ready_i) begin
      log_pending_q <= 1'b0;
    end
  end

  always_comb begin
    event_o         = '0;
    event_o.index   = report_q.index;
    event_o.bus     = report_q.bus;
    event_o.attempt = (report_q.attempts == '0) ? '0 : AttemptW'(report_q.attempts - 1'b1);
    event_o.detail  = {report_q.status1, 8'h00, report_q.attempts, report_q.outcome};
    if (report_q.outcome == OUT_OK) begin
      event_o.code = EV_END_COMPLETED;
    end else if (report_q.outcome == OUT_SKIPPED) begin
      event_o.code = EV_END_SKIPPED;
    end else begin
      event_o.code = EV_END_FAILED;
    end
  end

  assign event_valid_o = log_pending_q;

  // fields that only matter at acceptance
  logic unused_fields;
  assign unused_fields = ^{pp_state_i.swap_toggle, report_q.aperiodic, report_q.log_success,
                           report_q.buffer_valid, report_q.current_buffer, report_q.swap_applied,
                           old_result.status1, old_result.status2, old_result.response_time,
                           old_result.outcome, old_result.attempts, old_result.bus,
                           old_result.current_buffer, old_result.swap_applied};

  // assertions
  `EP_ASSERT(EndHeld_A, end_valid_i && !end_ready_o |=> end_valid_i && $stable(end_i))
  `EP_ASSERT_KNOWN(EndValidKnown_A, end_valid_i)
  `EP_ASSERT(EndKnown_A, end_valid_i |-> !$isunknown(end_i))
  `EP_ASSERT(EndAttempts_A, end_valid_i |-> end_i.attempts <= 4'd8)
  `EP_ASSERT(RvalidExpected_A, ram_rsp_i.rvalid |-> state_q == END_WAIT)
  `EP_ASSERT(ReqHeld_A, ram_req_o.req && !ram_rsp_i.gnt |=> ram_req_o.req && $stable(ram_req_o))
  `EP_ASSERT(GntExpected_A, ram_rsp_i.gnt |-> ram_req_o.req)
  `EP_ASSERT(EventHeld_A, event_valid_o && !event_ready_i |=> event_valid_o && $stable(event_o))
  `EP_COVER(EndWithLog_C, accept && log_needed)
  `EP_COVER(EndWithoutLog_C, accept && !log_needed)

endmodule
