module ep_rt_host_ramport
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       op_valid_i,
    input  logic                       op_write_i,
    input  logic      [  RamAddrW+2:0] op_offset_i,
    input  logic      [  AxiDataW-1:0] op_wdata_i,
    input  logic      [AxiDataW/8-1:0] op_wstrb_i,
    output logic                       op_done_o,
    output logic                       op_error_o,
    output logic      [  AxiDataW-1:0] op_rdata_o,
    output logic                       ram_req_o,
    output logic                       ram_write_o,
    output ram_addr_t                  ram_addr_o,
    output ram_data_t                  ram_wdata_o,
    output logic      [RamDataW/8-1:0] ram_bytes_o,
    input  logic                       ram_gnt_i,
    input  logic                       ram_rvalid_i,
    input  ram_data_t                  ram_rdata_i
);

  `include "ep_assert.svh"

  localparam int unsigned ByteW = RamAddrW + 3;
  localparam int unsigned WordBytes = AxiDataW / 8;
  localparam logic [ByteW-1:0] DescBytesEnd = ByteW'(8 * IllegalRowBase);
  localparam int unsigned StateRowBit = 3;
  localparam int unsigned UpperWordBit = 2;

  // state rows belong to the block
  logic refused;
  logic upper_word;

  assign upper_word = op_offset_i[UpperWordBit];
  assign refused = op_write_i && (op_offset_i < DescBytesEnd) && op_offset_i[StateRowBit];

  // one access per operation
  logic issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= 1'b0;
    end else if (ram_rvalid_i) begin
      issued_q <= 1'b0;
    end else if (ram_req_o && ram_gnt_i && !op_write_i) begin
      issued_q <= 1'b1;
    end
  end

  assign ram_req_o   = op_valid_i && !issued_q && !refused;
  assign ram_write_o = op_write_i;
  assign ram_addr_o  = op_offset_i[ByteW-1:3];
  assign ram_wdata_o = {op_wdata_i, op_wdata_i};
  assign ram_bytes_o = upper_word ? {op_wstrb_i, WordBytes'(0)} : {WordBytes'(0), op_wstrb_i};

  assign op_done_o   = op_valid_i && (refused || (op_write_i ? ram_gnt_i : ram_rvalid_i));
  assign op_error_o  = refused;
  assign op_rdata_o  = upper_word ? ram_rdata_i[RamDataW-1:AxiDataW] : ram_rdata_i[AxiDataW-1:0];

  `EP_ASSERT(RvalidExpected_A, ram_rvalid_i |-> issued_q && op_valid_i && !op_write_i)
  `EP_ASSERT(GntExpected_A, ram_gnt_i |-> ram_req_o)
  `EP_ASSERT(
      NoStateRowWrite_A,
      ram_req_o && ram_write_o && ram_addr_o < ram_addr_t'(IllegalRowBase) |-> !ram_addr_o[0])
  `EP_COVER(Refused_C, op_valid_i && refused)

endmodule
