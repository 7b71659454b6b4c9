`include "ep_assert.svh"

module ep_lockstep_compare
  import ep_lockstep_pkg::*;
#(
    parameter int unsigned Stagger = StaggerDefault
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  core_out_t                   a_out_i,
    input  core_out_t                   b_out_i,
    input  logic                        enable_i,
    input  logic                        selftest_go_i,
    input  logic      [CompareBitW-1:0] selftest_bit_i,
    input  logic                        selftest_real_i,
    output logic                        selftest_busy_o,
    output logic                        selftest_done_o,
    output logic                        selftest_passed_o,
    output logic                        selftest_reported_o,
    output group_e                      selftest_group_o,
    output logic      [CompareBitW-1:0] selftest_seen_o,
    output mismatch_t                   mismatch_o,
    output logic                        checked_o
);

  localparam int unsigned SearchW = 1 << CompareBitW;
  localparam int unsigned WaitW = 8;

  typedef enum logic [1:0] {
    SELFTEST_IDLE,
    SELFTEST_WAIT,
    SELFTEST_PENDING
  } selftest_state_e;

  // lowest set bit, found by a tree of two-way choices eight levels deep
  function automatic logic [CompareBitW-1:0] lowest_bit(input core_out_t bits);
    logic [SearchW-1:0] found;
    logic [SearchW-1:0][CompareBitW-1:0] index;
    found = SearchW'(bits);
    index = '0;
    for (int unsigned level = 0; level < CompareBitW; level++) begin
      for (int unsigned node = 0; node < (SearchW >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : index[2*node+1] | CompareBitW'(1 << level);
        found[node] = found[2*node] | found[2*node+1];
      end
    end
    return index[0];
  endfunction

  // the control group needs no flag of its own, being the last
  function automatic group_e lowest_group(input logic [GroupControlFirst-1:0] bits);
    if (|bits[GroupDataFirst-1:0]) begin
      return GROUP_FETCH;
    end
    if (|bits[GroupStateFirst-1:GroupDataFirst]) begin
      return GROUP_DATA;
    end
    if (|bits[GroupControlFirst-1:GroupStateFirst]) begin
      return GROUP_STATE;
    end
    return GROUP_CONTROL;
  endfunction

  // core A and the enable, lined up with core B
  core_out_t [Stagger-1:0] a_delay_q;
  logic      [Stagger-1:0] enable_delay_q;
  core_out_t               a_aligned;
  logic                    enable_aligned;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_delay_q      <= '0;
      enable_delay_q <= '0;
    end else begin
      a_delay_q[0]      <= a_out_i;
      enable_delay_q[0] <= enable_i;
      for (int unsigned i = 1; i < Stagger; i++) begin
        a_delay_q[i]      <= a_delay_q[i-1];
        enable_delay_q[i] <= enable_delay_q[i-1];
      end
    end
  end

  assign a_aligned      = a_delay_q[Stagger-1];
  assign enable_aligned = enable_delay_q[Stagger-1];

  // self-test sequencing
  selftest_state_e                   state_q;
  selftest_state_e                   state_d;
  logic            [      WaitW-1:0] wait_q;
  logic            [      WaitW-1:0] wait_d;
  logic            [CompareBitW-1:0] bit_q;
  logic                              real_q;
  logic                              inject;
  logic                              expire;
  logic                              expired_q;
  logic                              inject1_q;
  logic                              inject2_q;

  assign inject = (state_q == SELFTEST_WAIT) && enable_aligned;
  assign expire = (state_q == SELFTEST_WAIT) && !enable_aligned && (wait_q == '1);

  always_comb begin
    state_d = state_q;
    wait_d  = wait_q;
    unique case (state_q)
      SELFTEST_IDLE: begin
        if (selftest_go_i) begin
          state_d = SELFTEST_WAIT;
          wait_d  = '0;
        end
      end
      SELFTEST_WAIT: begin
        if (inject || expire) begin
          state_d = SELFTEST_PENDING;
        end else begin
          wait_d = wait_q + WaitW'(1);
        end
      end
      SELFTEST_PENDING: begin
        if (selftest_done_o) begin
          state_d = SELFTEST_IDLE;
        end
      end
      default: state_d = SELFTEST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= SELFTEST_IDLE;
      wait_q    <= '0;
      bit_q     <= '0;
      real_q    <= 1'b0;
      expired_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      wait_q    <= wait_d;
      expired_q <= expire;
      if (state_q == SELFTEST_IDLE && selftest_go_i) begin
        bit_q  <= selftest_bit_i;
        real_q <= selftest_real_i;
      end
    end
  end

  // an index past the last compared bit inverts nothing
  core_out_t inject_mask;
  core_out_t b_compared;

  assign inject_mask = core_out_t'(inject) << bit_q;
  assign b_compared  = b_out_i ^ inject_mask;

  // stage 1: difference vector
  core_out_t diff_q;
  logic      enable1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_q    <= '0;
      enable1_q <= 1'b0;
      inject1_q <= 1'b0;
    end else begin
      diff_q    <= enable_aligned ? a_aligned ^ b_compared : '0;
      enable1_q <= enable_aligned;
      inject1_q <= inject;
    end
  end

  // stage 2: first bit and group of the real and of the seen difference
  core_out_t                   injected;
  core_out_t                   real_diff;
  logic                        real_any;
  logic                        exact;
  mismatch_t                   mismatch_d;
  mismatch_t                   mismatch_q;
  logic                        checked_q;
  logic                        passed_q;
  logic                        reported_q;
  group_e                      seen_group_q;
  logic      [CompareBitW-1:0] seen_bit_q;

  assign injected  = core_out_t'(inject1_q) << bit_q;
  assign real_diff = diff_q ^ injected;
  assign real_any  = |real_diff;
  assign exact     = inject1_q && !real_any && (injected != '0);

  always_comb begin
    mismatch_d = '0;
    if (real_any) begin
      mismatch_d.valid     = 1'b1;
      mismatch_d.group     = lowest_group(real_diff[GroupControlFirst-1:0]);
      mismatch_d.bit_index = lowest_bit(real_diff);
    end else if (exact && real_q) begin
      mismatch_d.valid     = 1'b1;
      mismatch_d.selftest  = 1'b1;
      mismatch_d.group     = lowest_group(diff_q[GroupControlFirst-1:0]);
      mismatch_d.bit_index = bit_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatch_q   <= '0;
      checked_q    <= 1'b0;
      inject2_q    <= 1'b0;
      passed_q     <= 1'b0;
      reported_q   <= 1'b0;
      seen_group_q <= GROUP_FETCH;
      seen_bit_q   <= '0;
    end else begin
      mismatch_q <= mismatch_d;
      checked_q  <= enable1_q && !inject1_q && !real_any;
      inject2_q  <= inject1_q;
      passed_q   <= exact;
      reported_q <= inject1_q && (diff_q != '0);
      if (inject1_q && diff_q != '0) begin
        seen_group_q <= lowest_group(diff_q[GroupControlFirst-1:0]);
        seen_bit_q   <= lowest_bit(diff_q);
      end else begin
        seen_group_q <= GROUP_FETCH;
        seen_bit_q   <= '0;
      end
    end
  end

  assign mismatch_o          = mismatch_q;
  assign checked_o           = checked_q;
  assign selftest_busy_o     = state_q != SELFTEST_IDLE;
  assign selftest_done_o     = inject2_q || expired_q;
  assign selftest_passed_o   = inject2_q && passed_q;
  assign selftest_reported_o = reported_q;
  assign selftest_group_o    = seen_group_q;
  assign selftest_seen_o     = seen_bit_q;

`ifndef SYNTHESIS
  // reference: the uninjected difference two clocks back, searched bit by bit
  core_out_t shadow1_q;
  core_out_t shadow2_q;
  int shadow_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow1_q <= '0;
      shadow2_q <= '0;
    end else begin
      shadow1_q <= enable_aligned ? a_aligned ^ b_out_i : '0;
      shadow2_q <= shadow1_q;
    end
  end

  always_comb begin
    shadow_first = CoreOutW;
    for (int i = CoreOutW - 1; i >= 0; i--) begin
      if (shadow2_q[i]) begin
        shadow_first = i;
      end
    end
  end

  group_e reported_group;

  always_comb begin
    if (int'(mismatch_o.bit_index) < GroupDataFirst) begin
      reported_group = GROUP_FETCH;
    end else if (int'(mismatch_o.bit_index) < GroupStateFirst) begin
      reported_group = GROUP_DATA;
    end else if (int'(mismatch_o.bit_index) < GroupControlFirst) begin
      reported_group = GROUP_STATE;
    end else begin
      reported_group = GROUP_CONTROL;
    end
  end

  `EP_ASSERT(RealReport_A, (shadow2_q != '0) == (mismatch_o.valid && !mismatch_o.selftest))
  `EP_ASSERT(
      FirstBit_A,
      mismatch_o.valid && !mismatch_o.selftest |-> int'(mismatch_o.bit_index) == shadow_first)
  `EP_ASSERT(Group_A, mismatch_o.valid |-> mismatch_o.group == reported_group)
  `EP_ASSERT(CheckedEqual_A, checked_o |-> shadow2_q == '0 && !mismatch_o.valid)
  `EP_ASSERT(SelftestReportOnlyInMismatchMode_A,
             mismatch_o.selftest |-> mismatch_o.valid && selftest_passed_o && real_q)
  `EP_ASSERT(InjectWhenEnabled_A, inject |-> enable_aligned && state_q == SELFTEST_WAIT)
  `EP_ASSERT(DoneWhileBusy_A, selftest_done_o |-> selftest_busy_o)
  `EP_ASSERT(DonePulse_A, selftest_done_o |=> !selftest_done_o)
  `EP_ASSERT(PassedWithDone_A, selftest_passed_o |-> selftest_done_o && selftest_reported_o)
  `EP_ASSERT(SettingsHeld_A, selftest_busy_o |=> $stable(bit_q) && $stable(real_q))
  `EP_ASSERT(ResultTwoAfterInjection_A, inject |-> ##2 selftest_done_o)
  `EP_ASSERT_KNOWN(ControlKnown_A, {mismatch_o.valid, checked_o, selftest_busy_o, selftest_done_o})
  `EP_COVER(MismatchFetch_C, mismatch_o.valid && mismatch_o.group == GROUP_FETCH)
  `EP_COVER(MismatchData_C, mismatch_o.valid && mismatch_o.group == GROUP_DATA)
  `EP_COVER(MismatchState_C, mismatch_o.valid && mismatch_o.group == GROUP_STATE)
  `EP_COVER(MismatchControl_C, mismatch_o.valid && mismatch_o.group == GROUP_CONTROL)
  `EP_COVER(SelftestReportPass_C, selftest_passed_o && !real_q)
  `EP_COVER(SelftestMismatchPass_C, mismatch_o.selftest)
  `EP_COVER(SelftestFailed_C, selftest_done_o && !selftest_passed_o)
  `EP_COVER(SelftestExpired_C, expired_q)
`endif

endmodule
