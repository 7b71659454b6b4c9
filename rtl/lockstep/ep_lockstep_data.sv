`include "ep_assert.svh"

module ep_lockstep_data
  import ep_lockstep_pkg::*;
#(
    parameter int unsigned Stagger = StaggerDefault
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         core_req_i,
    input  logic         core_we_i,
    input  be_t          core_be_i,
    input  addr_t        core_addr_i,
    input  data_t        core_wdata_i,
    output logic         core_gnt_o,
    output logic         core_rvalid_o,
    output data_t        core_rdata_o,
    output logic         core_err_o,
    output logic         sys_req_o,
    output logic         sys_we_o,
    output be_t          sys_be_o,
    output addr_t        sys_addr_o,
    output data_t        sys_wdata_o,
    input  logic         sys_gnt_i,
    input  logic         sys_rvalid_i,
    input  data_t        sys_rdata_i,
    input  logic         sys_err_i,
    input  region_t      regions_i        [NumRegions],
    input  logic         grant_enable_i,
    input  logic         drop_i,
    input  logic         halt_req_i,
    input  logic         checked_i,
    input  mismatch_t    mismatch_i,
    output logic         quiet_o,
    output logic         device_ckpt_req_o,
    output logic         device_load_o,
    output logic         push_o,
    output store_entry_t push_entry_o,
    input  logic         full_i,
    input  logic         empty_i,
    output logic         lookup_o,
    output word_addr_t   lookup_addr_o,
    output logic         forward_pop_o,
    input  be_t          forward_mask_i,
    input  data_t        forward_data_i,
    input  logic         drain_i,
    input  logic         drain_req_i,
    input  store_entry_t drain_entry_i,
    output logic         drain_gnt_o,
    output logic         drain_rvalid_o,
    output logic         drain_err_o
);

  localparam int unsigned ByteW = 8;
  localparam int unsigned HoldClocks = Stagger + CompareLatency;
  localparam int unsigned HoldAgeW = $clog2(HoldClocks + 1);
  localparam int unsigned PendingW = $clog2(MaxOutstanding + 1);
  localparam int unsigned SysCountW = $clog2(DrainOutstanding + 1);

  // request decode
  data_req_t request;
  logic      request_device;
  logic      store;
  logic      normal_load;
  logic      device_load;

  assign request.we     = core_we_i;
  assign request.be     = core_be_i;
  assign request.addr   = {core_addr_i[AddrW-1:2], 2'b00};
  assign request.wdata  = core_wdata_i;

  assign request_device = in_device_region(request.addr, regions_i);
  assign store          = core_req_i && core_we_i;
  assign normal_load    = core_req_i && !core_we_i && !request_device;
  assign device_load    = core_req_i && !core_we_i && request_device;

  // response queue state
  logic [      PendingW-1:0] pending_count_q;
  logic [MaxOutstanding-1:0] pending_load_q;
  logic [MaxOutstanding-1:0] pending_forward_q;
  logic                      head_store;
  logic                      head_load_answer;
  logic                      pending_pop;
  logic                      pending_room;

  assign head_store = (pending_count_q != '0) && !pending_load_q[0];
  assign head_load_answer = (pending_count_q != '0) && pending_load_q[0] && sys_rvalid_i && !drain_i;
  assign pending_pop = head_store || head_load_answer;
  assign pending_room = (pending_count_q < PendingW'(MaxOutstanding)) || pending_pop;

  // device load hold
  data_req_t                hold_request_q;
  logic                     hold_active_q;
  logic      [HoldAgeW-1:0] hold_age_q;
  logic                     hold_same;
  logic                     hold_ready;

  assign hold_same = hold_active_q && (request == hold_request_q);
  assign hold_ready = hold_same && (hold_age_q >= HoldAgeW'(HoldClocks)) && checked_i &&
                      !mismatch_i.valid && !halt_req_i && empty_i;

  // grants
  logic slice_valid_q;
  logic slice_free;
  logic core_enable;
  logic store_gnt;
  logic normal_load_gnt;
  logic device_load_gnt;
  logic load_gnt;

  assign slice_free      = !slice_valid_q || sys_gnt_i;
  assign core_enable     = grant_enable_i && !drain_i && pending_room;
  assign store_gnt       = store && core_enable && !full_i;
  assign normal_load_gnt = normal_load && core_enable && slice_free;
  assign device_load_gnt = device_load && core_enable && slice_free && hold_ready;
  assign load_gnt        = normal_load_gnt || device_load_gnt;
  assign core_gnt_o      = store_gnt || load_gnt;
  assign drain_gnt_o     = drain_i && drain_req_i && slice_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_active_q  <= 1'b0;
      hold_age_q     <= '0;
      hold_request_q <= '0;
    end else if (device_load && !device_load_gnt && !mismatch_i.valid) begin
      hold_active_q <= 1'b1;
      if (!hold_same) begin
        hold_request_q <= request;
        hold_age_q     <= HoldAgeW'(1);
      end else if (hold_age_q < HoldAgeW'(HoldClocks)) begin
        hold_age_q <= hold_age_q + HoldAgeW'(1);
      end
    end else begin
      hold_active_q <= 1'b0;
    end
  end

  assign device_ckpt_req_o      = device_load && !empty_i;
  assign device_load_o          = device_load_gnt;

  // store buffer side
  assign push_o                 = store_gnt;
  assign push_entry_o.parity    = 1'b0;
  assign push_entry_o.device    = request_device;
  assign push_entry_o.be        = core_be_i;
  assign push_entry_o.word_addr = core_addr_i[AddrW-1:2];
  assign push_entry_o.data      = core_wdata_i;
  assign lookup_o               = normal_load_gnt;
  assign lookup_addr_o          = core_addr_i[AddrW-1:2];

  // system slice
  data_req_t slice_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_valid_q <= 1'b0;
      slice_q       <= '0;
    end else if (drain_gnt_o) begin
      slice_valid_q <= 1'b1;
      slice_q.we    <= 1'b1;
      slice_q.be    <= drain_entry_i.be;
      slice_q.addr  <= {drain_entry_i.word_addr, 2'b00};
      slice_q.wdata <= drain_entry_i.data;
    end else if (load_gnt) begin
      slice_valid_q <= 1'b1;
      slice_q.we    <= 1'b0;
      slice_q.be    <= core_be_i;
      slice_q.addr  <= request.addr;
      slice_q.wdata <= '0;
    end else if (sys_gnt_i) begin
      slice_valid_q <= 1'b0;
    end
  end

  assign sys_req_o   = slice_valid_q;
  assign sys_we_o    = slice_q.we;
  assign sys_be_o    = slice_q.be;
  assign sys_addr_o  = slice_q.addr;
  assign sys_wdata_o = slice_q.wdata;

  // system transactions in flight
  logic [SysCountW-1:0] sys_outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sys_outstanding_q <= '0;
    end else if ((sys_req_o && sys_gnt_i) && !sys_rvalid_i) begin
      sys_outstanding_q <= sys_outstanding_q + SysCountW'(1);
    end else if (!(sys_req_o && sys_gnt_i) && sys_rvalid_i) begin
      sys_outstanding_q <= sys_outstanding_q - SysCountW'(1);
    end
  end

  assign drain_rvalid_o = drain_i && sys_rvalid_i;
  assign drain_err_o    = drain_i && sys_rvalid_i && sys_err_i;

  // response queue
  // A store granted with nothing pending is answered straight from its
  // grant, so it never enters the queue.
  logic                      pending_push;
  logic [      PendingW-1:0] pending_count_d;
  logic [MaxOutstanding-1:0] pending_load_d;
  logic [MaxOutstanding-1:0] pending_forward_d;
  logic                      store_bypass;

  assign store_bypass = store_gnt && (pending_count_q == '0);
  assign pending_push = load_gnt || (store_gnt && !store_bypass);

  always_comb begin
    pending_count_d   = pending_count_q;
    pending_load_d    = pending_load_q;
    pending_forward_d = pending_forward_q;
    if (pending_pop) begin
      pending_load_d    = pending_load_q >> 1;
      pending_forward_d = pending_forward_q >> 1;
      pending_count_d   = pending_count_q - PendingW'(1);
    end
    if (pending_push) begin
      pending_load_d[pending_count_d[0]]    = load_gnt;
      pending_forward_d[pending_count_d[0]] = normal_load_gnt;
      pending_count_d                       = pending_count_d + PendingW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_count_q   <= '0;
      pending_load_q    <= '0;
      pending_forward_q <= '0;
    end else begin
      pending_count_q   <= pending_count_d;
      pending_load_q    <= pending_load_d;
      pending_forward_q <= pending_forward_d;
    end
  end

  // load merge
  data_t merged_data;

  always_comb begin
    merged_data = sys_rdata_i;
    for (int b = 0; b < BeW; b++) begin
      if (pending_forward_q[0] && !sys_err_i && forward_mask_i[b]) begin
        merged_data[b*ByteW+:ByteW] = forward_data_i[b*ByteW+:ByteW];
      end
    end
  end

  assign forward_pop_o = head_load_answer && pending_forward_q[0];

  // core response
  logic  respond;
  logic  rvalid_q;
  data_t rdata_q;
  logic  err_q;

  assign respond = pending_pop || store_bypass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= 1'b0;
      rdata_q  <= '0;
      err_q    <= 1'b0;
    end else begin
      rvalid_q <= respond && !drop_i;
      err_q    <= respond && !drop_i && head_load_answer && sys_err_i;
      rdata_q  <= (respond && !drop_i && head_load_answer) ? merged_data : '0;
    end
  end

  assign core_rvalid_o = rvalid_q;
  assign core_rdata_o  = rdata_q;
  assign core_err_o    = err_q;

  assign quiet_o = !slice_valid_q && (sys_outstanding_q == '0) && (pending_count_q == '0);

  // byte offsets, the report's details and the buffer's own flags are not needed here
  logic unused_inputs;
  assign unused_inputs = ^{core_addr_i[1:0], mismatch_i.selftest, mismatch_i.group,
                           mismatch_i.bit_index, drain_entry_i.parity, drain_entry_i.device};

`ifndef SYNTHESIS
  localparam int unsigned HistoryDepth = HoldClocks;

  // request history for the device load check, newest first
  data_req_t history_q       [HistoryDepth];
  logic      history_req_q   [HistoryDepth];
  logic      history_steady;
  logic      slice_device;
  logic      slice_checked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < HistoryDepth; k++) begin
        history_q[k]     <= '0;
        history_req_q[k] <= 1'b0;
      end
    end else begin
      history_q[0]     <= request;
      history_req_q[0] <= core_req_i;
      for (int k = 1; k < HistoryDepth; k++) begin
        history_q[k]     <= history_q[k-1];
        history_req_q[k] <= history_req_q[k-1];
      end
    end
  end

  // the request now has been presented unchanged since a clock whose copy
  // checked_i reports on
  always_comb begin
    history_steady = 1'b1;
    for (int k = 0; k < HoldClocks; k++) begin
      history_steady &= history_req_q[k] && (history_q[k] == request);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_checked_q <= 1'b0;
    end else if (load_gnt) begin
      slice_checked_q <= core_req_i && history_steady && checked_i && !mismatch_i.valid;
    end
  end

  assign slice_device = in_device_region(sys_addr_o, regions_i);

  // shadow of the core port order, oldest first
  logic [MaxOutstanding:0] order_load_q;
  logic [MaxOutstanding:0] order_load_d;
  logic [      PendingW:0] order_count_q;
  logic [      PendingW:0] order_count_d;
  logic                    order_head_valid;
  logic                    order_head_load;

  always_comb begin
    order_load_d  = order_load_q;
    order_count_d = order_count_q;
    if (core_req_i && core_gnt_o) begin
      order_load_d[order_count_d[PendingW-1:0]] = !core_we_i;
      order_count_d                             = order_count_d + 1'b1;
    end
    order_head_valid = order_count_d != '0;
    order_head_load  = order_load_d[0];
    if (respond) begin
      order_load_d  = order_load_d >> 1;
      order_count_d = order_count_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_load_q  <= '0;
      order_count_q <= '0;
    end else begin
      order_load_q  <= order_load_d;
      order_count_q <= order_count_d;
    end
  end

  // system port
  `EP_ASSERT(SysHeld_A, sys_req_o && !sys_gnt_i |=> sys_req_o && $stable
                        ({sys_we_o, sys_be_o, sys_addr_o, sys_wdata_o}))
  `EP_ASSERT(
      SysOutstanding_A,
      sys_outstanding_q + SysCountW'(sys_req_o) <= SysCountW'(drain_i ? DrainOutstanding : MaxOutstanding))
  `EP_ASSERT(SysResponseExpected_A, sys_rvalid_i |-> sys_outstanding_q != '0)
  `EP_ASSERT(SysWriteInDrain_A, sys_req_o && sys_we_o |-> drain_i)
  `EP_ASSERT(DeviceLoadChecked_A, sys_req_o && !sys_we_o && slice_device |-> slice_checked_q)
  `EP_ASSERT(
      DeviceLoadGrant_A,
      device_load_o |-> history_steady && checked_i && !mismatch_i.valid && !halt_req_i && empty_i)

  // core port and store buffer
  `EP_ASSERT(ResponseExpected_A, respond |-> order_head_valid)
  `EP_ASSERT(LoadAnsweredInOrder_A, respond && order_head_load |-> sys_rvalid_i && !drain_i)
  `EP_ASSERT(StoreAnsweredInOrder_A, respond && !order_head_load |-> !sys_rvalid_i || drain_i)
  `EP_ASSERT(LoadNotLeftWaiting_A, sys_rvalid_i && !drain_i |-> respond)
  `EP_ASSERT(CoreOutstanding_A, order_count_q <= (PendingW + 1)'(MaxOutstanding))
  `EP_ASSERT(LoadResponseExpected_A,
             sys_rvalid_i && !drain_i |-> (pending_count_q != '0) && pending_load_q[0])
  `EP_ASSERT(IdleResponseZero_A, !core_rvalid_o |-> (core_rdata_o == '0) && !core_err_o)
  `EP_ASSERT(NoPushWhenFull_A, push_o |-> !full_i)
  `EP_ASSERT(NoCoreGrantInDrain_A, drain_i |-> !core_gnt_o)
  `EP_ASSERT(OneSliceSource_A, !(drain_gnt_o && load_gnt))
  `EP_ASSERT(DrainOnlyInDrain_A, drain_gnt_o |-> drain_i)
  `EP_ASSERT(DrainStartsQuiet_A, $rose(drain_i) |-> pending_count_q == '0)
  `EP_ASSERT_KNOWN(CoreControlKnown_A, {core_req_i, core_gnt_o, core_rvalid_o})
  `EP_ASSERT_KNOWN(SysControlKnown_A, {sys_req_o, sys_gnt_i, sys_rvalid_i})

  `EP_COVER(DeviceLoadGranted_C, device_load_o)
  `EP_COVER(DeviceLoadBehindStores_C, device_ckpt_req_o)
  `EP_COVER(DeviceLoadWithdrawn_C, hold_active_q && !core_req_i)
  `EP_COVER(StoreBehindLoad_C, store_gnt && !store_bypass)
  `EP_COVER(LoadForwarded_C, forward_pop_o && (forward_mask_i != '0))
  `EP_COVER(ErrorResponse_C, head_load_answer && sys_err_i)
  `EP_COVER(Dropped_C, respond && drop_i)
  `EP_COVER(BackToBackLoads_C, load_gnt && sys_req_o && sys_gnt_i)
`endif

endmodule
