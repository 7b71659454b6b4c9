module ep_arb_bench
  import ep_common_pkg::*;
#(
    parameter int unsigned NumBlock = 5
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic [31:0] host_waits_o,
    output logic [31:0] tracked_reads_o
);

  localparam int unsigned Rows = 8;

  ram_req_t [NumBlock-1:0] block_req;
  logic host_req;
  logic host_write;
  ram_addr_t host_addr;
  ram_data_t host_wdata;
  logic [RamDataW/8-1:0] host_bytes;
  ram_addr_t tracked_addr;
  logic [NumBlock-1:0] block_gnt;
  logic host_gnt;

  // a few rows, so that reads often follow writes of the followed row
  function automatic ram_req_t random_request();
    ram_req_t request;
    request.req   = 1'b1;
    request.write = 1'($urandom_range(1));
    request.addr  = ram_addr_t'($urandom_range(Rows - 1));
    request.wdata = {$urandom, $urandom};
    request.lanes = RamLanes'($urandom);
    return request;
  endfunction

  initial begin
    block_req = '0;
    host_req = 1'b0;
    host_write = 1'b0;
    host_addr = '0;
    host_wdata = '0;
    host_bytes = '0;
    tracked_addr = ram_addr_t'($urandom_range(Rows - 1));
  end

  // each request is held until its grant; no requester asks while in reset
  ram_req_t host_next;

  always @(posedge clk_i) begin
    for (int i = 0; i < NumBlock; i++) begin
      if (!rst_ni) begin
        block_req[i].req <= 1'b0;
      end else if ((!block_req[i].req || block_gnt[i]) && ($urandom_range(3 + 2 * i) == 0)) begin
        block_req[i] <= random_request();
      end else if (block_gnt[i]) begin
        block_req[i].req <= 1'b0;
      end
    end

    host_next = random_request();
    if (!rst_ni) begin
      host_req <= 1'b0;
    end else if ((!host_req || host_gnt) && ($urandom_range(2) == 0)) begin
      host_req   <= 1'b1;
      host_write <= host_next.write;
      host_addr  <= host_next.addr;
      host_wdata <= host_next.wdata;
      host_bytes <= 8'($urandom);
    end else if (host_gnt) begin
      host_req <= 1'b0;
    end
  end

  ep_arb_formal #(
      .NumBlock(NumBlock)
  ) u_harness (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .block_req_i   (block_req),
      .host_req_i    (host_req),
      .host_write_i  (host_write),
      .host_addr_i   (host_addr),
      .host_wdata_i  (host_wdata),
      .host_bytes_i  (host_bytes),
      .tracked_addr_i(tracked_addr),
      .junk_i        ('0),
      .block_gnt_o   (block_gnt),
      .host_gnt_o    (host_gnt)
  );

  // what the run reached
  initial begin
    host_waits_o = '0;
    tracked_reads_o = '0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (host_req && !host_gnt) begin
        host_waits_o <= host_waits_o + 1;
      end
      if (u_harness.data_due && (u_harness.data_known == '1)) begin
        tracked_reads_o <= tracked_reads_o + 1;
      end
    end
  end

endmodule
