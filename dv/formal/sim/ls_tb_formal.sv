`timescale 1ns / 1ps

module ls_tb_formal;

  logic clk;
  logic rst_n;
  int unsigned reset_left;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    reset_left = 4;
  end

  always begin
    #5 clk = 1'b1;
    #5 clk = 1'b0;
  end

  // power-up reset, then a short reset now and then in mid-traffic
  always @(posedge clk) begin
    if (reset_left != 0) begin
      reset_left <= reset_left - 1;
      rst_n <= 1'b0;
    end else if ($urandom_range(19_999) == 0) begin
      reset_left <= $urandom_range(4, 1);
      rst_n <= 1'b0;
    end else begin
      rst_n <= 1'b1;
    end
  end

  logic [31:0] compare_reports;
  logic [31:0] compare_equal;
  logic [31:0] compare_selftests;

  ls_compare_bench u_compare_bench (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .reports_o  (compare_reports),
      .equal_o    (compare_equal),
      .selftests_o(compare_selftests)
  );

  logic [31:0] data_drains;
  logic [31:0] data_merges;
  logic [31:0] data_watched;
  logic [31:0] data_forwards;
  logic [31:0] data_device_loads;
  logic [31:0] data_full;

  ls_data_bench u_data_bench (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .drains_o      (data_drains),
      .merges_o      (data_merges),
      .watched_o     (data_watched),
      .forwards_o    (data_forwards),
      .device_loads_o(data_device_loads),
      .full_o        (data_full)
  );

  logic [31:0] ckpt_commits;
  logic [31:0] ckpt_drained_commits;
  logic [31:0] ckpt_abandons;
  logic [31:0] ckpt_fatals;

  ls_ckpt_bench u_ckpt_bench (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .commits_o        (ckpt_commits),
      .drained_commits_o(ckpt_drained_commits),
      .abandons_o       (ckpt_abandons),
      .fatals_o         (ckpt_fatals)
  );

endmodule
