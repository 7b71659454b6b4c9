`timescale 1ns / 1ps

module ls_tb_first;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  always begin
    #5 clk = 1'b1;
    #5 clk = 1'b0;
  end

  logic [31:0] drains;
  logic [31:0] merges;
  logic [31:0] watched;
  logic [31:0] forwards;
  logic [31:0] device_loads;
  logic [31:0] full;

  ls_data_bench #(
      .CheckFirstVerdict(1'b1)
  ) u_data_bench (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .drains_o      (drains),
      .merges_o      (merges),
      .watched_o     (watched),
      .forwards_o    (forwards),
      .device_loads_o(device_loads),
      .full_o        (full)
  );

endmodule
