module ep_arb_formal
  import ep_common_pkg::*;
#(
    parameter int unsigned NumBlock = 5
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  ram_req_t  [  NumBlock-1:0] block_req_i,
    input  logic                       host_req_i,
    input  logic                       host_write_i,
    input  ram_addr_t                  host_addr_i,
    input  ram_data_t                  host_wdata_i,
    input  logic      [RamDataW/8-1:0] host_bytes_i,
    input  ram_addr_t                  tracked_addr_i,
    input  ram_data_t                  junk_i,
    output logic      [  NumBlock-1:0] block_gnt_o,
    output logic                       host_gnt_o
);

  localparam int unsigned NumReq = NumBlock + 1;
  localparam int unsigned LaneBytes = RamDataW / 8 / RamLanes;

  ram_rsp_t [NumBlock-1:0] block_rsp;
  logic host_rvalid;
  ram_data_t host_rdata;

  ep_host_arb #(
      .NumBlock(NumBlock)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .block_req_i  (block_req_i),
      .block_rsp_o  (block_rsp),
      .host_req_i   (host_req_i),
      .host_write_i (host_write_i),
      .host_addr_i  (host_addr_i),
      .host_wdata_i (host_wdata_i),
      .host_bytes_i (host_bytes_i),
      .host_gnt_o   (host_gnt_o),
      .host_rvalid_o(host_rvalid),
      .host_rdata_o (host_rdata)
  );

  // block requesters and the host side by side, host last
  logic [NumReq-1:0] req;
  logic [NumReq-1:0] gnt;
  logic [NumReq-1:0] write;
  ram_addr_t [NumReq-1:0] addr;
  ram_data_t [NumReq-1:0] wdata;
  logic [NumReq-1:0][RamDataW/8-1:0] bytes;
  logic [NumReq-1:0] rvalid;
  ram_data_t [NumReq-1:0] rdata;

  always_comb begin
    for (int i = 0; i < NumBlock; i++) begin
      req[i]   = block_req_i[i].req;
      gnt[i]   = block_rsp[i].gnt;
      write[i] = block_req_i[i].write;
      addr[i]  = block_req_i[i].addr;
      wdata[i] = block_req_i[i].wdata;
      for (int b = 0; b < RamDataW / 8; b++) begin
        bytes[i][b] = block_req_i[i].lanes[b/LaneBytes];
      end
      rvalid[i] = block_rsp[i].rvalid;
      rdata[i] = block_rsp[i].rdata;
      block_gnt_o[i] = block_rsp[i].gnt;
    end
    req[NumBlock] = host_req_i;
    gnt[NumBlock] = host_gnt_o;
    write[NumBlock] = host_write_i;
    addr[NumBlock] = host_addr_i;
    wdata[NumBlock] = host_wdata_i;
    bytes[NumBlock] = host_bytes_i;
    rvalid[NumBlock] = host_rvalid;
    rdata[NumBlock] = host_rdata;
  end

  logic [NumReq-1:0] read_due;
  logic [1:0] host_wait;
  logic [1:0] block_wait;
  logic data_due;
  ram_data_t data;
  ram_data_t data_known;
  logic data_match;

  ep_arb_observer #(
      .NumReq(NumReq)
  ) u_observer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tracked_addr_i(tracked_addr_i),
      .req_i         (req),
      .gnt_i         (gnt),
      .write_i       (write),
      .addr_i        (addr),
      .wdata_i       (wdata),
      .bytes_i       (bytes),
      .read_due_o    (read_due),
      .host_wait_o   (host_wait),
      .block_wait_o  (block_wait),
      .data_due_o    (data_due),
      .data_o        (data),
      .data_known_o  (data_known)
  );

  // every requester that reads the followed row gets its known bytes
  always_comb begin
    data_match = 1'b1;
    for (int i = 0; i < NumReq; i++) begin
      if (rvalid[i] && ((rdata[i] & data_known) != (data & data_known))) begin
        data_match = 1'b0;
      end
    end
  end

`ifdef FORMAL

  logic powered;

  ep_formal_power u_power (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .powered_o(powered)
  );

  // the followed row is chosen once
  ram_addr_t tracked_q;

  always_ff @(posedge clk_i) begin
    tracked_q <= tracked_addr_i;
  end

  always_comb begin
    if (powered) begin
      assume (tracked_addr_i == tracked_q);
    end
  end

  // exclusive ownership
  arb_one_grant :
  assert property (@(posedge clk_i) (gnt & (gnt - 1'b1)) == '0);
  arb_grant_to_requester :
  assert property (@(posedge clk_i) (gnt & ~req) == '0);

  // progress within a bound
  arb_no_idle :
  assert property (@(posedge clk_i) !(|req) || (|gnt));
  arb_host_wait :
  assert property (@(posedge clk_i) !rst_ni || (host_wait <= 2'd2));
  arb_block_wait :
  assert property (@(posedge clk_i) !rst_ni || (block_wait <= 2'd2));

  // nothing lost or duplicated on the way back
  arb_read_return :
  assert property (@(posedge clk_i) !rst_ni || (rvalid == read_due));
  arb_read_data :
  assert property (@(posedge clk_i) !(rst_ni && data_due) || data_match);

  arb_host_waits_seen :
  cover property (@(posedge clk_i) rst_ni && (host_wait == 2'd1) && host_gnt_o);
  arb_data_seen :
  cover property (@(posedge clk_i) rst_ni && data_due && rvalid[NumBlock] && (data_known == '1));

  // inductive strengthening on the arbiter's read path and the kept row
  arb_row_shadow :
  assert property (@(posedge clk_i)
      ((u_arb.u_sram.u_macro.row_q ^ u_observer.row_q) & u_observer.known_q) == '0);
  arb_read_stage :
  assert property (@(posedge clk_i)
      !rst_ni || ((u_arb.read_q1 == (|u_observer.read_q1)) &&
                  (!u_observer.due_q1 ||
                   (((u_arb.u_sram.u_macro.dout_q ^ u_observer.data_q1) & u_observer.known_q1) == '0))));

`else

  ep_arb_sva #(
      .NumReq(NumReq)
  ) u_sva (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (req),
      .gnt_i       (gnt),
      .write_i     (write),
      .rvalid_i    (rvalid),
      .data_due_i  (data_due),
      .data_match_i(data_match)
  );

`endif

endmodule
