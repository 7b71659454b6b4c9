module ep_rt_host_init
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    output logic     busy_o,
    output ram_req_t ram_req_o,
    input  ram_rsp_t ram_rsp_i
);

  `include "ep_assert.svh"

  localparam int unsigned StateRow = 1;

  // one state row a grant, descriptor 0 first
  logic           busy_q;
  rt_desc_index_t index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b1;
      index_q <= '0;
    end else if (busy_q && ram_rsp_i.gnt) begin
      index_q <= index_q + 1'b1;
      if (index_q == rt_desc_index_t'(NumRtDescs - 1)) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_comb begin
    ram_req_o = '0;
    ram_req_o.req = busy_q;
    ram_req_o.write = 1'b1;
    ram_req_o.addr  = ram_addr_t'(RtDescRowBase) + ram_addr_t'({index_q, 1'b0}) +
                      ram_addr_t'(StateRow);
    ram_req_o.lanes = '1;
  end

  // the pass never reads
  logic unused_rsp;
  assign unused_rsp = ^{ram_rsp_i.rvalid, ram_rsp_i.rdata};

  assign busy_o = busy_q;

  `EP_ASSERT(GntOnlyWhileBusy_A, ram_rsp_i.gnt |-> busy_q)
  `EP_ASSERT(StaysDone_A, !busy_q |=> !busy_q)
  `EP_COVER(PassDone_C, $fell(busy_q))

endmodule
