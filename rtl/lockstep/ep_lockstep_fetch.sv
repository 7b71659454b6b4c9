`include "ep_assert.svh"

module ep_lockstep_fetch
  import ep_lockstep_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    core_req_i,
    input  addr_t   core_addr_i,
    output logic    core_gnt_o,
    output logic    core_rvalid_o,
    output data_t   core_rdata_o,
    output logic    core_err_o,
    output logic    sys_req_o,
    output addr_t   sys_addr_o,
    input  logic    sys_gnt_i,
    input  logic    sys_rvalid_i,
    input  data_t   sys_rdata_i,
    input  logic    sys_err_i,
    input  region_t regions_i     [NumRegions],
    input  logic    grant_enable_i,
    input  logic    drop_i,
    output logic    quiet_o
);

  localparam int unsigned CountW = $clog2(MaxOutstanding + 1);

  // granted fetches in order, position 0 oldest; a refused fetch is
  // answered from here, a system fetch by the system
  logic  [        CountW-1:0] count_q;
  logic  [        CountW-1:0] count_d;
  logic  [MaxOutstanding-1:0] refused_q;
  logic  [MaxOutstanding-1:0] refused_d;
  logic                       head_refused;
  logic                       answer;

  // register slice toward the system
  logic                       slice_valid_q;
  addr_t                      slice_addr_q;
  logic                       slice_free;
  logic                       slice_take;

  // grant
  logic                       request_device;

  assign request_device = in_device_region(core_addr_i, regions_i);
  assign slice_free = !slice_valid_q || sys_gnt_i;
  assign core_gnt_o = core_req_i && grant_enable_i && (count_q < CountW'(MaxOutstanding)) &&
                      (request_device || slice_free);
  assign slice_take = core_gnt_o && !request_device;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_valid_q <= 1'b0;
      slice_addr_q  <= '0;
    end else if (slice_take) begin
      slice_valid_q <= 1'b1;
      slice_addr_q  <= core_addr_i;
    end else if (sys_gnt_i) begin
      slice_valid_q <= 1'b0;
    end
  end

  assign sys_req_o     = slice_valid_q;
  assign sys_addr_o    = slice_addr_q;

  // response, passed through from the system in its own clock
  assign head_refused  = (count_q != '0) && refused_q[0];
  assign answer        = head_refused || sys_rvalid_i;
  assign core_rvalid_o = answer && !drop_i;
  assign core_err_o    = core_rvalid_o && (head_refused || sys_err_i);
  assign core_rdata_o  = (core_rvalid_o && !head_refused) ? sys_rdata_i : '0;

  // queue
  always_comb begin
    count_d   = count_q;
    refused_d = refused_q;
    if (answer) begin
      count_d   = count_q - CountW'(1);
      refused_d = refused_q >> 1;
    end
    if (core_gnt_o) begin
      for (int unsigned i = 0; i < MaxOutstanding; i++) begin
        if (CountW'(i) == count_d) begin
          refused_d[i] = request_device;
        end
      end
      count_d = count_d + CountW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      refused_q <= '0;
    end else begin
      count_q   <= count_d;
      refused_q <= refused_d;
    end
  end

  assign quiet_o = !slice_valid_q && (count_q == '0);

`ifndef SYNTHESIS
  // requests the system has granted and not yet answered
  logic [CountW-1:0] sys_outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sys_outstanding_q <= '0;
    end else begin
      sys_outstanding_q <= sys_outstanding_q + CountW'(sys_req_o && sys_gnt_i) -
                           CountW'(sys_rvalid_i);
    end
  end

  // system port
  `EP_ASSERT(SysHeld_A, sys_req_o && !sys_gnt_i |=> sys_req_o && $stable(sys_addr_o))
  `EP_ASSERT(SysGrantWithRequest_A, sys_gnt_i |-> sys_req_o)
  `EP_ASSERT(SysOutstanding_A, sys_outstanding_q + CountW'(sys_req_o) <= CountW'(MaxOutstanding))
  `EP_ASSERT(SysResponseExpected_A, sys_rvalid_i |-> sys_outstanding_q != '0)
  `EP_ASSERT(SysResponseAtSystemEntry_A, sys_rvalid_i |-> (count_q != '0) && !refused_q[0])
  `EP_ASSERT(SysNeverDevice_A, sys_req_o |-> !in_device_region(sys_addr_o, regions_i))

  // core port
  `EP_ASSERT(GrantWithRequest_A, core_gnt_o |-> core_req_i)
  `EP_ASSERT(CoreOutstanding_A, count_q <= CountW'(MaxOutstanding))
  `EP_ASSERT(ResponseOutstanding_A, core_rvalid_o |-> count_q != '0)
  `EP_ASSERT(NoGrantWhenDisabled_A, !grant_enable_i |-> !core_gnt_o)
  `EP_ASSERT(SliceCounted_A, slice_valid_q |-> count_q != '0)
  `EP_ASSERT_KNOWN(CoreControlKnown_A, {core_req_i, core_gnt_o, core_rvalid_o})
  `EP_ASSERT_KNOWN(SysControlKnown_A, {sys_req_o, sys_gnt_i, sys_rvalid_i})

  `EP_COVER(DeviceRefused_C, core_rvalid_o && head_refused)
  `EP_COVER(BackToBack_C, slice_take && slice_valid_q && sys_gnt_i)
  `EP_COVER(TwoOutstanding_C, count_q == CountW'(MaxOutstanding))
  `EP_COVER(RefusedBehindSystem_C, count_q == CountW'(MaxOutstanding) && refused_q[1])
  `EP_COVER(Dropped_C, answer && drop_i)
  `EP_COVER(SystemError_C, core_rvalid_o && sys_err_i)
`endif

endmodule
