module ls_compare_observer
  import ep_lockstep_pkg::*;
#(
    parameter int unsigned Stagger = StaggerDefault
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      pick_i,
    input  core_in_t  a_in_i,
    input  core_in_t  b_in_i,
    input  core_out_t a_out_i,
    input  core_out_t b_out_i,
    input  logic      enable_i,
    input  mismatch_t mismatch_i,
    input  logic      checked_i,
    output logic      replay_reset_ok_o,
    output logic      replay_ok_o,
    output logic      report_ok_o,
    output logic      first_bit_ok_o,
    output logic      checked_ok_o,
    output logic      report_seen_o,
    output logic      equal_seen_o
);

  localparam int unsigned AgeW = $clog2(Stagger + CompareLatency + 2);
  localparam int unsigned ReportAge = Stagger + CompareLatency;

  function automatic int unsigned lowest_index(input core_out_t bits);
    int unsigned index;
    index = CoreOutW;
    for (int i = CoreOutW - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = i;
      end
    end
    return index;
  endfunction

  function automatic group_e group_of(input int unsigned index);
    if (index < GroupDataFirst) begin
      return GROUP_FETCH;
    end
    if (index < GroupStateFirst) begin
      return GROUP_DATA;
    end
    if (index < GroupControlFirst) begin
      return GROUP_STATE;
    end
    return GROUP_CONTROL;
  endfunction

  // clocks since reset, up to the stagger
  logic [AgeW-1:0] filled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
    end else if (filled_q < AgeW'(Stagger)) begin
      filled_q <= filled_q + 1'b1;
    end
  end

  assign replay_reset_ok_o = (filled_q >= AgeW'(Stagger)) || (b_in_i == '0);

  // one chosen clock: core A's inputs and outputs then, core B's Stagger later
  logic            watching_q;
  logic [AgeW-1:0] age_q;
  core_in_t        a_in_q;
  core_out_t       a_out_q;
  logic            enable_q;
  core_out_t       diff_q;
  logic            take;
  logic            replay_check;
  logic            report_check;

  assign take = pick_i && !watching_q;
  assign replay_check = watching_q && (age_q == AgeW'(Stagger));
  assign report_check = watching_q && (age_q == AgeW'(ReportAge));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q <= 1'b0;
      age_q <= '0;
      a_in_q <= '0;
      a_out_q <= '0;
      enable_q <= 1'b0;
      diff_q <= '0;
    end else begin
      if (take) begin
        watching_q <= 1'b1;
        age_q <= AgeW'(1);
        a_in_q <= a_in_i;
        a_out_q <= a_out_i;
        enable_q <= enable_i;
      end else if (report_check) begin
        watching_q <= 1'b0;
      end else if (watching_q) begin
        age_q <= age_q + 1'b1;
      end
      if (replay_check) begin
        diff_q <= enable_q ? (a_out_q ^ b_out_i) : '0;
      end
    end
  end

  int unsigned first;

  assign first = lowest_index(diff_q);
  assign replay_ok_o = !replay_check || (b_in_i == a_in_q);
  assign report_ok_o = !report_check || ((mismatch_i.valid && !mismatch_i.selftest) == (diff_q != '0));
  assign first_bit_ok_o = !report_check || (diff_q == '0) ||
      ((int'(mismatch_i.bit_index) == first) && (mismatch_i.group == group_of(first)));
  assign checked_ok_o = !report_check || !checked_i || (enable_q && (diff_q == '0));

  // cases the proof must reach
  assign report_seen_o = report_check && (diff_q != '0);
  assign equal_seen_o = report_check && checked_i;

endmodule
