module ls_compare_formal
  import ep_lockstep_pkg::*;
#(
    parameter int unsigned Stagger = StaggerDefault
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  core_in_t               a_in_i,
    input  core_out_t              a_out_i,
    input  core_out_t              b_out_i,
    input  logic                   enable_i,
    input  logic                   selftest_go_i,
    input  logic [CompareBitW-1:0] selftest_bit_i,
    input  logic                   selftest_real_i,
    input  logic                   pick_i,
    output core_in_t               b_in_o,
    output mismatch_t              mismatch_o,
    output logic                   checked_o,
    output logic                   selftest_done_o
);

  logic                   selftest_busy;
  logic                   selftest_passed;
  logic                   selftest_reported;
  group_e                 selftest_group;
  logic [CompareBitW-1:0] selftest_seen;

  ep_lockstep_replay #(
      .Stagger(Stagger)
  ) u_replay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (a_in_i),
      .b_o   (b_in_o)
  );

  ep_lockstep_compare #(
      .Stagger(Stagger)
  ) u_compare (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .a_out_i            (a_out_i),
      .b_out_i            (b_out_i),
      .enable_i           (enable_i),
      .selftest_go_i      (selftest_go_i),
      .selftest_bit_i     (selftest_bit_i),
      .selftest_real_i    (selftest_real_i),
      .selftest_busy_o    (selftest_busy),
      .selftest_done_o    (selftest_done_o),
      .selftest_passed_o  (selftest_passed),
      .selftest_reported_o(selftest_reported),
      .selftest_group_o   (selftest_group),
      .selftest_seen_o    (selftest_seen),
      .mismatch_o         (mismatch_o),
      .checked_o          (checked_o)
  );

  logic replay_reset_ok;
  logic replay_ok;
  logic report_ok;
  logic first_bit_ok;
  logic checked_ok;
  logic report_seen;
  logic equal_seen;

  ls_compare_observer #(
      .Stagger(Stagger)
  ) u_observer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .pick_i           (pick_i),
      .a_in_i           (a_in_i),
      .b_in_i           (b_in_o),
      .a_out_i          (a_out_i),
      .b_out_i          (b_out_i),
      .enable_i         (enable_i),
      .mismatch_i       (mismatch_o),
      .checked_i        (checked_o),
      .replay_reset_ok_o(replay_reset_ok),
      .replay_ok_o      (replay_ok),
      .report_ok_o      (report_ok),
      .first_bit_ok_o   (first_bit_ok),
      .checked_ok_o     (checked_ok),
      .report_seen_o    (report_seen),
      .equal_seen_o     (equal_seen)
  );

  // self-test outputs other than done are the host unit's concern
  logic unused;
  assign unused = ^{selftest_busy, selftest_passed, selftest_reported, selftest_group, selftest_seen};

`ifdef FORMAL

  logic powered;

  ep_formal_power u_power (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .powered_o(powered)
  );

  ls_replay_reset :
  assert property (@(posedge clk_i) !rst_ni || replay_reset_ok);
  ls_replay_delay :
  assert property (@(posedge clk_i) !rst_ni || replay_ok);
  ls_compare_report :
  assert property (@(posedge clk_i) !rst_ni || report_ok);
  ls_compare_first_bit :
  assert property (@(posedge clk_i) !rst_ni || first_bit_ok);
  ls_compare_checked :
  assert property (@(posedge clk_i) !rst_ni || checked_ok);

  // a watched clock is at most Stagger + 2 clocks old
  ls_lemma_age :
  assert property (@(posedge clk_i) !rst_ni || !u_observer.watching_q ||
      ((u_observer.age_q != '0) && (32'(u_observer.age_q) <= Stagger + CompareLatency)));

  ls_compare_report_seen :
  cover property (@(posedge clk_i) rst_ni && report_seen);
  ls_compare_equal_seen :
  cover property (@(posedge clk_i) rst_ni && equal_seen);
  ls_compare_selftest_seen :
  cover property (@(posedge clk_i) rst_ni && report_seen && mismatch_o.valid && selftest_done_o);

`else

  ls_compare_sva #(
      .Stagger(Stagger)
  ) u_sva (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .a_in_i    (a_in_i),
      .b_in_i    (b_in_o),
      .a_out_i   (a_out_i),
      .b_out_i   (b_out_i),
      .enable_i  (enable_i),
      .mismatch_i(mismatch_o),
      .checked_i (checked_o)
  );

`endif

endmodule
