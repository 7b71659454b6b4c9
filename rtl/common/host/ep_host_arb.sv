module ep_host_arb
  import ep_common_pkg::*;
#(
    parameter int unsigned NumBlock = 5
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  ram_req_t  [  NumBlock-1:0] block_req_i,
    output ram_rsp_t  [  NumBlock-1:0] block_rsp_o,
    input  logic                       host_req_i,
    input  logic                       host_write_i,
    input  ram_addr_t                  host_addr_i,
    input  ram_data_t                  host_wdata_i,
    input  logic      [RamDataW/8-1:0] host_bytes_i,
    output logic                       host_gnt_o,
    output logic                       host_rvalid_o,
    output ram_data_t                  host_rdata_o
);

  `include "ep_assert.svh"

  localparam int unsigned NumBytes = RamDataW / 8;
  localparam int unsigned LaneBytes = NumBytes / RamLanes;
  localparam int unsigned OwnerW = $clog2(NumBlock + 1);
  localparam logic [OwnerW-1:0] HostOwner = OwnerW'(NumBlock);

  // the output register below gives the shared read latency
  if (RamReadLatency != 2) begin : g_latency_check
    $error("ep_host_arb supports RamReadLatency of 2 only");
  end

  // block class, lowest index first
  logic                    block_any;
  logic     [  OwnerW-1:0] block_winner;
  logic                    grant_host;
  logic                    grant_block;
  logic                    host_turn_q;
  logic     [NumBlock-1:0] block_wants;
  ram_req_t                block_sel;

  always_comb begin
    for (int i = 0; i < NumBlock; i++) begin
      block_wants[i] = block_req_i[i].req;
    end
  end

  ep_host_first #(
      .Width    (NumBlock),
      .IndexW   (OwnerW),
      .payload_t(ram_req_t)
  ) u_first (
      .request_i(block_wants),
      .payload_i(block_req_i),
      .any_o    (block_any),
      .index_o  (block_winner),
      .payload_o(block_sel)
  );

  // host and block class take turns when both wait
  assign grant_host  = host_req_i && (!block_any || host_turn_q);
  assign grant_block = block_any && !grant_host;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_turn_q <= 1'b1;
    end else if (host_req_i && block_any) begin
      host_turn_q <= !grant_host;
    end
  end

  // sram port
  logic                     sram_req;
  logic                     sram_write;
  ram_addr_t                sram_addr;
  ram_data_t                sram_wdata;
  logic      [NumBytes-1:0] sram_bytes;
  ram_data_t                sram_wmask;
  ram_data_t                sram_rdata;

  logic                     unused_sel;
  assign unused_sel = block_sel.req;

  always_comb begin
    sram_req = grant_host || grant_block;
    if (grant_host) begin
      sram_write = host_write_i;
      sram_addr  = host_addr_i;
      sram_wdata = host_wdata_i;
      sram_bytes = host_bytes_i;
    end else begin
      sram_write = block_sel.write;
      sram_addr  = block_sel.addr;
      sram_wdata = block_sel.wdata;
      for (int b = 0; b < NumBytes; b++) begin
        sram_bytes[b] = block_sel.lanes[b/LaneBytes];
      end
    end
    for (int i = 0; i < RamDataW; i++) begin
      sram_wmask[i] = sram_bytes[i/8];
    end
  end

  ep_sram_2048x64 u_sram (
      .clk_i  (clk_i),
      .req_i  (sram_req),
      .write_i(sram_write),
      .addr_i (sram_addr),
      .wdata_i(sram_wdata),
      .wmask_i(sram_wmask),
      .rdata_o(sram_rdata)
  );

  // read return
  logic                   read_q1;
  logic                   read_q2;
  logic      [OwnerW-1:0] owner_q1;
  logic      [OwnerW-1:0] owner_q2;
  ram_data_t              rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q1  <= 1'b0;
      read_q2  <= 1'b0;
      owner_q1 <= '0;
      owner_q2 <= '0;
    end else begin
      read_q1  <= sram_req && !sram_write;
      read_q2  <= read_q1;
      owner_q1 <= grant_host ? HostOwner : block_winner;
      owner_q2 <= owner_q1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q1) begin
      rdata_q <= sram_rdata;
    end
  end

  always_comb begin
    for (int i = 0; i < NumBlock; i++) begin
      block_rsp_o[i].gnt    = grant_block && (block_winner == OwnerW'(i));
      block_rsp_o[i].rvalid = read_q2 && (owner_q2 == OwnerW'(i));
      block_rsp_o[i].rdata  = rdata_q;
    end
  end

  assign host_gnt_o    = grant_host;
  assign host_rvalid_o = read_q2 && (owner_q2 == HostOwner);
  assign host_rdata_o  = rdata_q;

  // assertions
`ifndef SYNTHESIS
  logic [NumBlock:0] grants;
  logic [NumBlock:0] requests;

  always_comb begin
    for (int i = 0; i < NumBlock; i++) begin
      grants[i] = block_rsp_o[i].gnt;
    end
    grants[NumBlock] = host_gnt_o;
  end

  assign requests = {host_req_i, block_wants};

  `EP_ASSERT(OneGrant_A, $onehot0(grants))
  `EP_ASSERT(GrantToRequester_A, (grants & ~requests) == '0)
  `EP_ASSERT(NoIdleCycle_A, |requests == |grants)
  `EP_ASSERT(HostWaitBound_A,
             host_req_i && !host_gnt_o ##1 host_req_i && !host_gnt_o |=> host_gnt_o)
  `EP_ASSERT_KNOWN(GrantsKnown_A, grants)
  `EP_COVER(HostMeetsBlock_C, host_req_i && block_any)

  `EP_ASSERT(HostReqHeld_A, host_req_i && !host_gnt_o |=> host_req_i && $stable
                            ({host_write_i, host_addr_i, host_wdata_i, host_bytes_i}))
`endif

endmodule
