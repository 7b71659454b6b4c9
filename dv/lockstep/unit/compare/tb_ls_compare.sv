module tb_ls_compare;
  import ep_lockstep_pkg::*;

  localparam int unsigned Stagger = 2;
  localparam int unsigned Clocks = 4000;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  core_out_t                   a_out = '0;
  core_out_t                   b_out = '0;
  logic                        enable = 1'b0;
  logic                        go = 1'b0;
  logic      [CompareBitW-1:0] bit_index = '0;
  logic                        real_mode = 1'b0;
  logic                        busy;
  logic                        done;
  logic                        passed;
  logic                        reported;
  group_e                      seen_group;
  logic      [CompareBitW-1:0] seen_bit;
  mismatch_t                   mismatch;
  logic                        checked;

  ep_lockstep_compare #(
      .Stagger(Stagger)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .a_out_i            (a_out),
      .b_out_i            (b_out),
      .enable_i           (enable),
      .selftest_go_i      (go),
      .selftest_bit_i     (bit_index),
      .selftest_real_i    (real_mode),
      .selftest_busy_o    (busy),
      .selftest_done_o    (done),
      .selftest_passed_o  (passed),
      .selftest_reported_o(reported),
      .selftest_group_o   (seen_group),
      .selftest_seen_o    (seen_bit),
      .mismatch_o         (mismatch),
      .checked_o          (checked)
  );

  always #5 clk = !clk;

  // stimulus history, one entry a clock
  core_out_t a_history           [Clocks];
  core_out_t fault               [Clocks];
  logic      enable_history      [Clocks];
  int        clock_count = 0;
  int        errors = 0;
  int        reports = 0;
  int        selftest_passes = 0;

  function automatic int first_bit(core_out_t bits);
    for (int i = 0; i < CoreOutW; i++) begin
      if (bits[i]) return i;
    end
    return -1;
  endfunction

  function automatic group_e group_of(int index);
    if (index < GroupDataFirst) return GROUP_FETCH;
    if (index < GroupStateFirst) return GROUP_DATA;
    if (index < GroupControlFirst) return GROUP_STATE;
    return GROUP_CONTROL;
  endfunction

  // drive a clock: core A random, core B core A's of Stagger clocks earlier
  // with the given fault
  task automatic step(input core_out_t flip, input logic en);
    core_out_t value;
    for (int w = 0; w < CoreOutW; w += 32) value[w+:32] = $urandom();
    a_out = value;
    b_out = (clock_count >= Stagger ? a_history[clock_count-Stagger] : '0) ^ flip;
    enable = en;
    a_history[clock_count] = value;
    fault[clock_count] = flip;
    enable_history[clock_count] = en;
    @(posedge clk);
    #1;
    go = 1'b0;
    clock_count++;
  endtask

  // real reports: core B's clock t shows at t + 2
  always @(posedge clk) begin
    if (rst_n && clock_count >= Stagger + 2) begin
      automatic int t = clock_count - 2;
      automatic logic compared = enable_history[t-Stagger];
      automatic core_out_t expected = compared ? fault[t] : '0;
      automatic int index = first_bit(expected);
      if (index >= 0) begin
        reports++;
        if (!(mismatch.valid && !mismatch.selftest && int'(mismatch.bit_index) == index &&
              mismatch.group == group_of(
                index
            ))) begin
          $error("clock %0d: expected report of bit %0d, got valid %b bit %0d", t, index,
                 mismatch.valid, mismatch.bit_index);
          errors++;
        end
      end else if (mismatch.valid && !mismatch.selftest) begin
        $error("clock %0d: unexpected report of bit %0d", t, mismatch.bit_index);
        errors++;
      end
      if (checked != (compared && index < 0 && !$past(dut.inject1_q))) begin
        $error("clock %0d: checked %b", t, checked);
        errors++;
      end
    end
  end

  // the comparison is closed first, so that the injection falls Stagger
  // clocks after the enable rises again
  task automatic selftest(input int index, input logic mode, input int wait_clocks,
                          input core_out_t flip, input logic expect_pass, input int expect_seen);
    automatic logic finished = 1'b0;
    automatic logic saw_selftest_report = 1'b0;
    automatic logic got_passed = 1'b0;
    automatic logic got_reported = 1'b0;
    automatic int   got_seen = 0;
    repeat (Stagger) step('0, 1'b0);
    bit_index = CompareBitW'(index);
    real_mode = mode;
    go = 1'b1;
    for (int c = 0; c < wait_clocks + Stagger + 4; c++) begin
      step((c == wait_clocks + Stagger) ? flip : '0, c >= wait_clocks);
      saw_selftest_report |= mismatch.selftest;
      if (done && !finished) begin
        finished = 1'b1;
        got_passed = passed;
        got_reported = reported;
        got_seen = int'(seen_bit);
      end
    end
    if (!finished || got_passed != expect_pass ||
        (expect_seen >= 0 && (!got_reported || got_seen != expect_seen)) ||
        (expect_seen < 0 && got_reported) || saw_selftest_report != (mode && expect_pass)) begin
      $error("self-test of bit %0d mode %b: done %b passed %b reported %b seen %0d report %b",
             index, mode, finished, got_passed, got_reported, got_seen, saw_selftest_report);
      errors++;
    end
    if (got_passed) selftest_passes++;
  endtask

  initial begin
    core_out_t flip;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // random traffic with faults on single and several bits
    for (int n = 0; n < 1500; n++) begin
      flip = '0;
      if ($urandom_range(9) == 0) flip[$urandom_range(CoreOutW-1)] = 1'b1;
      if ($urandom_range(29) == 0) flip[$urandom_range(CoreOutW-1)] = 1'b1;
      step(flip, $urandom_range(15) != 0);
    end

    // every bit alone
    for (int b = 0; b < CoreOutW; b++) begin
      flip = '0;
      flip[b] = 1'b1;
      step(flip, 1'b1);
    end
    repeat (4) step('0, 1'b1);

    // self-tests: report mode, mismatch mode, out of range, with a real
    // difference, and given up
    selftest(0, 1'b0, 0, '0, 1'b1, 0);
    selftest(136, 1'b0, 3, '0, 1'b1, 136);
    selftest(70, 1'b1, 0, '0, 1'b1, 70);
    selftest(200, 1'b0, 0, '0, 1'b0, -1);
    flip = '0;
    flip[5] = 1'b1;
    selftest(40, 1'b0, 0, flip, 1'b0, 5);
    flip = '0;
    flip[40] = 1'b1;
    selftest(40, 1'b1, 0, flip, 1'b0, -1);
    selftest(9, 1'b0, 300, '0, 1'b0, -1);
    repeat (4) step('0, 1'b1);

    $display("reports %0d, self-tests passed %0d, errors %0d", reports, selftest_passes, errors);
    if (errors != 0 || selftest_passes != 3) $fatal(1, "FAILED");
    $display("PASSED");
    $finish;
  end

endmodule
