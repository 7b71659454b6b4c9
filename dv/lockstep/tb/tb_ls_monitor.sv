`timescale 1ns / 1ps

module tb_ls_monitor #(
    parameter int unsigned Depth = 4096
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [63:0] time_i,
    input logic req_i,
    input logic gnt_i,
    input logic rvalid_i,
    input logic err_i,
    input logic we_i,
    input logic [31:0] addr_i
);

  localparam logic [63:0] Never = '1;

  // one record a granted request, indexed by its order modulo Depth
  logic [63:0] record_first[Depth];
  logic [63:0] record_grant[Depth];
  logic [63:0] record_response[Depth];
  logic [31:0] record_addr[Depth];
  logic [1:0] record_info[Depth];
  int unsigned count;
  int unsigned answered;

  // grants per clock
  int unsigned grants;
  int unsigned back_to_back;
  int unsigned run;
  int unsigned longest_run;

  int unsigned pending[$];
  logic presenting;
  logic [63:0] first;

  initial begin
    count = 0;
    answered = 0;
    grants = 0;
    back_to_back = 0;
    run = 0;
    longest_run = 0;
    presenting = 1'b0;
    first = '0;
  end

  // responses still owed at a reset are never answered, so they are dropped
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending.delete();
      presenting = 1'b0;
      run = 0;
    end else begin
      if (rvalid_i && pending.size() != 0) begin
        record_response[pending[0]] = time_i;
        record_info[pending[0]][1] = err_i;
        void'(pending.pop_front());
        answered = answered + 1;
      end

      if (req_i && !presenting) begin
        presenting = 1'b1;
        first = time_i;
      end

      if (req_i && gnt_i) begin
        record_first[count%Depth] = first;
        record_grant[count%Depth] = time_i;
        record_response[count%Depth] = Never;
        record_addr[count%Depth] = addr_i;
        record_info[count%Depth] = {1'b0, we_i};
        pending.push_back(count % Depth);
        count = count + 1;
        grants = grants + 1;
        if (run != 0) back_to_back = back_to_back + 1;
        run = run + 1;
        if (run > longest_run) longest_run = run;
        presenting = 1'b0;
      end else begin
        run = 0;
      end

      if (!req_i) presenting = 1'b0;
    end
  end

endmodule
