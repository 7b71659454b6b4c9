module ls_device_observer
  import ep_lockstep_pkg::*;
#(
    parameter int unsigned Stagger = StaggerDefault
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      device_load_i,
    input  data_req_t request_i,
    input  logic      load_gnt_i,
    input  logic      store_gnt_i,
    input  logic      flush_i,
    input  logic      drain_start_i,
    input  logic      halt_req_i,
    input  logic      checked_i,
    input  logic      mismatch_i,
    input  logic      sys_read_device_i,
    input  logic      sys_gnt_i,
    output logic      grant_checked_ok_o,
    output logic      grant_empty_ok_o,
    output logic      grant_halt_ok_o,
    output logic      issue_ok_o,
    output logic      grant_seen_o
);

  localparam int unsigned VerdictAge = Stagger + CompareLatency;
  localparam int unsigned AgeW = $clog2(VerdictAge + 2);

  // stores granted since the buffer was last emptied
  logic buffered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffered_q <= 1'b0;
    end else if (flush_i || drain_start_i) begin
      buffered_q <= 1'b0;
    end else if (store_gnt_i) begin
      buffered_q <= 1'b1;
    end
  end

  // the device load presented unchanged since its first clock; an equal
  // verdict from the first clock's copy on covers the same request
  logic            presented_q;
  data_req_t       request_q;
  logic [AgeW-1:0] age_q;
  logic            same;
  logic [AgeW-1:0] age;
  logic            device_gnt;

  assign same = presented_q && (request_i == request_q);
  assign age = same ? age_q : '0;
  assign device_gnt = device_load_i && load_gnt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      presented_q <= 1'b0;
      request_q <= '0;
      age_q <= '0;
    end else begin
      presented_q <= device_load_i && !device_gnt && !mismatch_i;
      request_q <= request_i;
      if (age < AgeW'(VerdictAge + 1)) begin
        age_q <= age + 1'b1;
      end else begin
        age_q <= age;
      end
    end
  end

  assign grant_checked_ok_o = !device_gnt || ((age >= AgeW'(VerdictAge)) && checked_i && !mismatch_i);
  assign grant_empty_ok_o = !device_gnt || !buffered_q;
  assign grant_halt_ok_o = !device_gnt || !halt_req_i;

  // a device read on the system port belongs to a granted device load
  logic issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= 1'b0;
    end else if (device_gnt) begin
      issued_q <= 1'b1;
    end else if (sys_read_device_i && sys_gnt_i) begin
      issued_q <= 1'b0;
    end
  end

  assign issue_ok_o = !sys_read_device_i || issued_q;
  assign grant_seen_o = device_gnt;

endmodule
