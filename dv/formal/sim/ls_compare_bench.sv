module ls_compare_bench
  import ep_lockstep_pkg::*;
#(
    parameter int unsigned Stagger = StaggerDefault
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic [31:0] reports_o,
    output logic [31:0] equal_o,
    output logic [31:0] selftests_o
);

  core_in_t               a_in;
  core_out_t              a_out;
  core_out_t              b_out;
  logic                   enable;
  logic                   selftest_go;
  logic [CompareBitW-1:0] selftest_bit;
  logic                   selftest_real;
  logic                   pick;
  core_in_t               b_in;
  mismatch_t              mismatch;
  logic                   checked;
  logic                   selftest_done;
  core_out_t              history[Stagger];
  core_out_t              flips;

  function automatic core_out_t random_out();
    core_out_t value;
    value = core_out_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    return value;
  endfunction

  initial begin
    a_in = '0;
    a_out = '0;
    b_out = '0;
    enable = 1'b0;
    selftest_go = 1'b0;
    selftest_bit = '0;
    selftest_real = 1'b0;
    pick = 1'b0;
    history = '{default: '0};
  end

  // core B repeats core A Stagger clocks later, now and then with a few
  // flipped bits
  always @(negedge clk_i) begin
    a_in <= core_in_t'({$urandom, $urandom, $urandom, $urandom});
    for (int i = Stagger - 1; i > 0; i--) begin
      history[i] = history[i-1];
    end
    history[0] = a_out;
    a_out <= random_out();
    flips = '0;
    if ($urandom_range(15) == 0) begin
      for (int n = $urandom_range(3, 1); n > 0; n--) begin
        flips[$urandom_range(CoreOutW - 1)] = 1'b1;
      end
    end
    b_out <= history[Stagger-1] ^ flips;
    if ($urandom_range(31) == 0) begin
      enable <= !enable;
    end
    selftest_go <= ($urandom_range(63) == 0);
    selftest_bit <= CompareBitW'($urandom_range(CoreOutW + 3));
    selftest_real <= 1'($urandom_range(1));
    pick <= ($urandom_range(3) == 0);
  end

  ls_compare_formal #(
      .Stagger(Stagger)
  ) u_harness (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .a_in_i         (a_in),
      .a_out_i        (a_out),
      .b_out_i        (b_out),
      .enable_i       (enable),
      .selftest_go_i  (selftest_go),
      .selftest_bit_i (selftest_bit),
      .selftest_real_i(selftest_real),
      .pick_i         (pick),
      .b_in_o         (b_in),
      .mismatch_o     (mismatch),
      .checked_o      (checked),
      .selftest_done_o(selftest_done)
  );

  // what the run reached
  initial begin
    reports_o = '0;
    equal_o = '0;
    selftests_o = '0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (mismatch.valid && !mismatch.selftest) begin
        reports_o <= reports_o + 1;
      end
      if (checked) begin
        equal_o <= equal_o + 1;
      end
      if (mismatch.valid && mismatch.selftest) begin
        selftests_o <= selftests_o + 1;
      end
    end
  end

endmodule
