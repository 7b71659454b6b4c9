`include "ep_assert.svh"

module ep_seq_store
  import ep_common_pkg::*;
  import ep_seq_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  ram_addr_t   buffer_i,
    input  logic        tag_words_i,
    input  logic        store_valid_i,
    input  store_word_t store_i,
    output logic        busy_o,
    output ram_req_t    ram_req_o,
    input  logic        ram_gnt_i
);

  ram_req_t req_q;
  ram_req_t req_d;

  // word k goes to lane k % 4, or with its tag to lane pair k % 2
  always_comb begin
    req_d = req_q;
    if (ram_gnt_i) begin
      req_d.req = 1'b0;
    end
    if (store_valid_i) begin
      req_d.req   = 1'b1;
      req_d.write = 1'b1;
      if (tag_words_i) begin
        req_d.addr  = buffer_i + RamAddrW'(store_i.index[4:1]);
        req_d.wdata = {2{store_i.tag, store_i.data}};
        req_d.lanes = store_i.index[0] ? 4'b1100 : 4'b0011;
      end else begin
        req_d.addr  = buffer_i + RamAddrW'(store_i.index[4:2]);
        req_d.wdata = {4{store_i.data}};
        req_d.lanes = 4'b0001 << store_i.index[1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else begin
      req_q <= req_d;
    end
  end

  assign ram_req_o = req_q;
  assign busy_o = req_q.req;

`ifndef SYNTHESIS
  `EP_ASSERT(OneWrite_A, store_valid_i |-> !req_q.req)
`endif

endmodule
