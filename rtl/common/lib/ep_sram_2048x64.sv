`include "ep_assert.svh"

module ep_sram_2048x64
  import ep_common_pkg::*;
(
    input  logic      clk_i,
    input  logic      req_i,
    input  logic      write_i,
    input  ram_addr_t addr_i,
    input  ram_data_t wdata_i,
    input  ram_data_t wmask_i,
    output ram_data_t rdata_o
);

  // SYNTHESIS selects the kit macro, anything else the simulation model
`ifdef SYNTHESIS

  RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
      .A_CLK      (clk_i),
      .A_MEN      (req_i),
      .A_WEN      (req_i & write_i),
      .A_REN      (req_i & ~write_i),
      .A_ADDR     (addr_i),
      .A_DIN      (wdata_i),
      .A_BM       (wmask_i),
      .A_DLY      (1'b1),
      .A_DOUT     (rdata_o),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0)
  );

`else

  // contents are left unknown and survive reset, as in the macro
  ram_data_t memory_q[RamRows];
  ram_data_t rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (write_i) begin
        memory_q[addr_i] <= (memory_q[addr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end else begin
        rdata_q <= memory_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

`endif

  // checks
  `EP_ASSERT(RequestKnown_A, req_i |-> !$isunknown({write_i, addr_i}), clk_i, 1'b1)
  `EP_ASSERT(WriteMaskKnown_A, req_i && write_i |-> !$isunknown(wmask_i), clk_i, 1'b1)

endmodule
