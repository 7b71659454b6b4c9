module ep_arb_observer
  import ep_common_pkg::*;
#(
    parameter int unsigned NumReq = 6
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  ram_addr_t                              tracked_addr_i,
    input  logic      [NumReq-1:0]                 req_i,
    input  logic      [NumReq-1:0]                 gnt_i,
    input  logic      [NumReq-1:0]                 write_i,
    input  ram_addr_t [NumReq-1:0]                 addr_i,
    input  ram_data_t [NumReq-1:0]                 wdata_i,
    input  logic      [NumReq-1:0][RamDataW/8-1:0] bytes_i,
    output logic      [NumReq-1:0]                 read_due_o,
    output logic      [       1:0]                 host_wait_o,
    output logic      [       1:0]                 block_wait_o,
    output logic                                   data_due_o,
    output ram_data_t                              data_o,
    output ram_data_t                              data_known_o
);

  localparam int unsigned Host = NumReq - 1;

  logic [NumReq-1:0] read_grant;
  logic [NumReq-1:0] read_q1;
  logic [NumReq-1:0] read_q2;
  logic block_req;
  logic block_gnt;
  logic [1:0] host_wait_q;
  logic [1:0] block_wait_q;

  // reads answered two cycles after their grant
  assign read_grant = gnt_i & ~write_i;
  assign block_req  = |req_i[Host-1:0];
  assign block_gnt  = |gnt_i[Host-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q1 <= '0;
      read_q2 <= '0;
      host_wait_q <= '0;
      block_wait_q <= '0;
    end else begin
      read_q1 <= read_grant;
      read_q2 <= read_q1;
      host_wait_q <= (req_i[Host] && !gnt_i[Host]) ? host_wait_q + ((host_wait_q != '1) ? 2'd1 : 2'd0) : '0;
      block_wait_q <= (block_req && !block_gnt) ? block_wait_q + ((block_wait_q != '1) ? 2'd1 : 2'd0) : '0;
    end
  end

  // content of the followed row, byte by byte once written; it survives
  // reset like the macro
  ram_data_t row_q;
  // nothing of the row is known at power-up
  ram_data_t known_q = '0;
  ram_data_t mask;
  logic [$clog2(NumReq)-1:0] owner;
  logic due_q1;
  logic due_q2;
  ram_data_t data_q1;
  ram_data_t data_q2;
  ram_data_t known_q1;
  ram_data_t known_q2;

  always_comb begin
    owner = '0;
    for (int i = 0; i < NumReq; i++) begin
      if (gnt_i[i]) begin
        owner = ($clog2(NumReq))'(i);
      end
    end
    for (int b = 0; b < RamDataW; b++) begin
      mask[b] = bytes_i[owner][b/8];
    end
  end

  always_ff @(posedge clk_i) begin
    if (|gnt_i && write_i[owner] && (addr_i[owner] == tracked_addr_i)) begin
      row_q   <= (row_q & ~mask) | (wdata_i[owner] & mask);
      known_q <= known_q | mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q1 <= 1'b0;
      due_q2 <= 1'b0;
    end else begin
      due_q1 <= |read_grant && (addr_i[owner] == tracked_addr_i);
      due_q2 <= due_q1;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q1  <= row_q;
    known_q1 <= known_q;
    data_q2  <= data_q1;
    known_q2 <= known_q1;
  end

  assign read_due_o = read_q2;
  assign host_wait_o = host_wait_q;
  assign block_wait_o = block_wait_q;
  assign data_due_o = due_q2;
  assign data_o = data_q2;
  assign data_known_o = known_q2;

endmodule
