module ep_host_axi
  import ep_common_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
`ifndef SYNTHESIS
    input  logic                  raw_rst_ni,
`endif
    input  logic                  s_axi_awvalid_i,
    output logic                  s_axi_awready_o,
    input  logic [  AxiAddrW-1:0] s_axi_awaddr_i,
    input  logic                  s_axi_wvalid_i,
    output logic                  s_axi_wready_o,
    input  logic [  AxiDataW-1:0] s_axi_wdata_i,
    input  logic [AxiDataW/8-1:0] s_axi_wstrb_i,
    output logic                  s_axi_bvalid_o,
    input  logic                  s_axi_bready_i,
    output logic [           1:0] s_axi_bresp_o,
    input  logic                  s_axi_arvalid_i,
    output logic                  s_axi_arready_o,
    input  logic [  AxiAddrW-1:0] s_axi_araddr_i,
    output logic                  s_axi_rvalid_o,
    input  logic                  s_axi_rready_i,
    output logic [  AxiDataW-1:0] s_axi_rdata_o,
    output logic [           1:0] s_axi_rresp_o,
    output logic                  op_write_o,
    output logic [  AxiAddrW-1:0] op_addr_o,
    output logic [  AxiDataW-1:0] op_wdata_o,
    output logic [AxiDataW/8-1:0] op_wstrb_o,
    output logic                  reg_valid_o,
    input  logic                  reg_done_i,
    input  logic                  reg_error_i,
    input  logic [  AxiDataW-1:0] reg_rdata_i,
    output logic                  ram_valid_o,
    input  logic                  ram_done_i,
    input  logic                  ram_error_i,
    input  logic [  AxiDataW-1:0] ram_rdata_i
);

  `include "ep_assert.svh"

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam int unsigned RegWindowBits = 12;

  // readies stay low during reset and in the first cycle after it
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // channel acceptance, a write ahead of a read
  logic op_valid_q;
  logic bvalid_q;
  logic rvalid_q;
  logic write_presented;
  logic take_write;
  logic take_read;

  assign write_presented = s_axi_awvalid_i && s_axi_wvalid_i;
  assign take_write = live_q && !op_valid_q && !bvalid_q && write_presented;
  assign take_read = live_q && !op_valid_q && !rvalid_q && s_axi_arvalid_i && !write_presented;

  assign s_axi_awready_o = take_write;
  assign s_axi_wready_o = take_write;
  assign s_axi_arready_o = take_read;

  // operation register
  logic                  op_write_q;
  logic [  AxiAddrW-1:0] op_addr_q;
  logic [  AxiDataW-1:0] op_wdata_q;
  logic [AxiDataW/8-1:0] op_wstrb_q;
  logic                  in_regs;
  logic                  in_ram;
  logic                  op_done;
  logic                  op_error;
  logic [  AxiDataW-1:0] op_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
      op_write_q <= 1'b0;
      op_addr_q  <= '0;
      op_wdata_q <= '0;
      op_wstrb_q <= '0;
    end else if (take_write) begin
      op_valid_q <= 1'b1;
      op_write_q <= 1'b1;
      op_addr_q  <= s_axi_awaddr_i;
      op_wdata_q <= s_axi_wdata_i;
      op_wstrb_q <= s_axi_wstrb_i;
    end else if (take_read) begin
      op_valid_q <= 1'b1;
      op_write_q <= 1'b0;
      op_addr_q  <= s_axi_araddr_i;
    end else if (op_done) begin
      op_valid_q <= 1'b0;
    end
  end

  // address decode, anything outside the two windows is refused at once
  assign in_regs     = (op_addr_q >> RegWindowBits) == '0;
  assign in_ram      = (op_addr_q & RamWindowBase) != '0;
  assign reg_valid_o = op_valid_q && in_regs;
  assign ram_valid_o = op_valid_q && in_ram;
  assign op_write_o  = op_write_q;
  assign op_addr_o   = op_addr_q;
  assign op_wdata_o  = op_wdata_q;
  assign op_wstrb_o  = op_wstrb_q;

  always_comb begin
    if (in_regs) begin
      op_done  = op_valid_q && reg_done_i;
      op_error = reg_error_i;
      op_rdata = reg_rdata_i;
    end else if (in_ram) begin
      op_done  = op_valid_q && ram_done_i;
      op_error = ram_error_i;
      op_rdata = ram_rdata_i;
    end else begin
      op_done  = op_valid_q;
      op_error = 1'b1;
      op_rdata = '0;
    end
  end

  // responses
  logic [         1:0] bresp_q;
  logic [         1:0] rresp_q;
  logic [AxiDataW-1:0] rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
      bresp_q  <= RespOkay;
    end else if (op_done && op_write_q) begin
      bvalid_q <= 1'b1;
      bresp_q  <= op_error ? RespSlverr : RespOkay;
    end else if (s_axi_bready_i) begin
      bvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= 1'b0;
      rresp_q  <= RespOkay;
      rdata_q  <= '0;
    end else if (op_done && !op_write_q) begin
      rvalid_q <= 1'b1;
      rresp_q  <= op_error ? RespSlverr : RespOkay;
      rdata_q  <= op_error ? '0 : op_rdata;
    end else if (s_axi_rready_i) begin
      rvalid_q <= 1'b0;
    end
  end

  assign s_axi_bvalid_o = bvalid_q;
  assign s_axi_bresp_o  = bresp_q;
  assign s_axi_rvalid_o = rvalid_q;
  assign s_axi_rresp_o  = rresp_q;
  assign s_axi_rdata_o  = rdata_q;

  // channel rules
`ifndef SYNTHESIS
  // the manager may drop its valids as soon as the raw reset falls, two
  // clocks before the synchronized reset reaches this unit
  logic requests_checked;
  assign requests_checked = rst_ni && raw_rst_ni;
`endif

  `EP_ASSERT(AwHeld_A, s_axi_awvalid_i && !s_axi_awready_o |=> s_axi_awvalid_i && $stable
                       (s_axi_awaddr_i), clk_i, requests_checked)
  `EP_ASSERT(WHeld_A, s_axi_wvalid_i && !s_axi_wready_o |=> s_axi_wvalid_i && $stable
                      ({s_axi_wdata_i, s_axi_wstrb_i}), clk_i, requests_checked)
  `EP_ASSERT(ArHeld_A, s_axi_arvalid_i && !s_axi_arready_o |=> s_axi_arvalid_i && $stable
                       (s_axi_araddr_i), clk_i, requests_checked)
  `EP_ASSERT(BHeld_A, s_axi_bvalid_o && !s_axi_bready_i |=> s_axi_bvalid_o && $stable(s_axi_bresp_o
                                                                                         ))
  `EP_ASSERT(RHeld_A, s_axi_rvalid_o && !s_axi_rready_i |=> s_axi_rvalid_o && $stable
                      ({s_axi_rresp_o, s_axi_rdata_o}))
  `EP_ASSERT(OneOperation_A, !(take_write && take_read))
  `EP_ASSERT(WriteBeforeRead_A,
             write_presented && live_q && !op_valid_q && !bvalid_q |-> take_write)
  `EP_ASSERT_KNOWN(ReadyKnown_A, {s_axi_awready_o, s_axi_wready_o, s_axi_arready_o})
  `EP_ASSERT_KNOWN(ValidKnown_A, {s_axi_bvalid_o, s_axi_rvalid_o})
  `EP_ASSERT_KNOWN(InputValidKnown_A, {s_axi_awvalid_i, s_axi_wvalid_i, s_axi_arvalid_i})
  `EP_COVER(BothPresented_C, write_presented && s_axi_arvalid_i && take_write)
  `EP_COVER(BackToBack_C, s_axi_bvalid_o && take_read)

endmodule
