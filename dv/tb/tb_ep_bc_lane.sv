`timescale 1ns / 1ps

`include "ep_assert.svh"

module tb_ep_bc_lane
  import ep_common_pkg::*;
#(
    parameter int unsigned XcvrDelayPs = 50_000
) (
    input logic       clk,
    input logic       rst_n,
    input chip_time_t chip_time,
    input logic       sync
);

  // host port
  logic s_axi_awvalid;
  logic s_axi_awready;
  logic [AxiAddrW-1:0] s_axi_awaddr;
  logic [2:0] s_axi_awprot;
  logic s_axi_wvalid;
  logic s_axi_wready;
  logic [AxiDataW-1:0] s_axi_wdata;
  logic [AxiDataW/8-1:0] s_axi_wstrb;
  logic s_axi_bvalid;
  logic s_axi_bready;
  logic [1:0] s_axi_bresp;
  logic s_axi_arvalid;
  logic s_axi_arready;
  logic [AxiAddrW-1:0] s_axi_araddr;
  logic [2:0] s_axi_arprot;
  logic s_axi_rvalid;
  logic s_axi_rready;
  logic [AxiDataW-1:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;

  initial begin
    s_axi_awvalid = 1'b0;
    s_axi_awaddr  = '0;
    s_axi_awprot  = '0;
    s_axi_wvalid  = 1'b0;
    s_axi_wdata   = '0;
    s_axi_wstrb   = '0;
    s_axi_bready  = 1'b0;
    s_axi_arvalid = 1'b0;
    s_axi_araddr  = '0;
    s_axi_arprot  = '0;
    s_axi_rready  = 1'b0;
  end

  // handshakes and responses of the python host driver
  `include "tb_axi_host.svh"

  // bus pins of the block
  logic [NumBuses-1:0] tx_p;
  logic [NumBuses-1:0] tx_n;
  logic [NumBuses-1:0] tx_inh;
  logic [NumBuses-1:0] rx_p;
  logic [NumBuses-1:0] rx_n;

  ep_bc u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tx_p_o         (tx_p),
      .tx_n_o         (tx_n),
      .tx_inh_o       (tx_inh),
      .rx_p_i         (rx_p),
      .rx_n_i         (rx_n),
      .s_axi_awvalid_i(s_axi_awvalid),
      .s_axi_awready_o(s_axi_awready),
      .s_axi_awaddr_i (s_axi_awaddr),
      .s_axi_awprot_i (s_axi_awprot),
      .s_axi_wvalid_i (s_axi_wvalid),
      .s_axi_wready_o (s_axi_wready),
      .s_axi_wdata_i  (s_axi_wdata),
      .s_axi_wstrb_i  (s_axi_wstrb),
      .s_axi_bvalid_o (s_axi_bvalid),
      .s_axi_bready_i (s_axi_bready),
      .s_axi_bresp_o  (s_axi_bresp),
      .s_axi_arvalid_i(s_axi_arvalid),
      .s_axi_arready_o(s_axi_arready),
      .s_axi_araddr_i (s_axi_araddr),
      .s_axi_arprot_i (s_axi_arprot),
      .s_axi_rvalid_o (s_axi_rvalid),
      .s_axi_rready_i (s_axi_rready),
      .s_axi_rdata_o  (s_axi_rdata),
      .s_axi_rresp_o  (s_axi_rresp),
      .chip_time_i    (chip_time),
      .sync_i         (sync)
  );

  // remote terminal drivers, {p, n} per bus; junk carries noise and words
  // whose sync is broken, so it never counts as a response
  logic [1:0] rt_a;
  logic [1:0] rt_b;
  logic [1:0] junk_a;
  logic [1:0] junk_b;

  initial begin
    rt_a   = '0;
    rt_b   = '0;
    junk_a = '0;
    junk_b = '0;
  end

  // bus lines and the views cocotb waits on
  logic [1:0] line_a;
  logic [1:0] line_b;
  logic [2:0] pins_a;
  logic [2:0] pins_b;

  assign line_a = ({tx_p[0], tx_n[0]} & {2{~tx_inh[0]}}) | rt_a | junk_a;
  assign line_b = ({tx_p[1], tx_n[1]} & {2{~tx_inh[1]}}) | rt_b | junk_b;
  assign pins_a = {tx_inh[0], tx_p[0], tx_n[0]};
  assign pins_b = {tx_inh[1], tx_p[1], tx_n[1]};

  // transmissions on the lines and at the pins, for the python monitors
  tb_line_monitor u_line_a_monitor (.view({1'b0, line_a}));
  tb_line_monitor u_line_b_monitor (.view({1'b0, line_b}));
  tb_line_monitor #(.Pins(1'b1)) u_pins_a_monitor (.view(pins_a));
  tb_line_monitor #(.Pins(1'b1)) u_pins_b_monitor (.view(pins_b));

  // transceiver delay, transport so that every edge survives
  logic [1:0] resp_pins;

  initial begin
    rx_p      = '0;
    rx_n      = '0;
    resp_pins = '0;
  end

  always @(line_a) begin
    rx_p[0] <= #(XcvrDelayPs * 1ps) line_a[1];
    rx_n[0] <= #(XcvrDelayPs * 1ps) line_a[0];
  end

  always @(line_b) begin
    rx_p[1] <= #(XcvrDelayPs * 1ps) line_b[1];
    rx_n[1] <= #(XcvrDelayPs * 1ps) line_b[0];
  end

  always @(rt_a) resp_pins[0] <= #(XcvrDelayPs * 1ps) |rt_a;
  always @(rt_b) resp_pins[1] <= #(XcvrDelayPs * 1ps) |rt_b;

  // invariant 1 at the pins: a response is arriving once its first edge has
  // been at the pins for the decoder input latency of the interface
  // specification, kept here rather than taken from the package so that the
  // check does not follow a change of the design
  localparam int unsigned ArrivingClks = 6;

  logic checking;
  logic [NumBuses-1:0] tx_inh_prev;
  logic [NumBuses-1:0] start;
  logic [7:0] resp_age_a;
  logic [7:0] resp_age_b;
  logic arriving;
  logic [31:0] violations;

  initial begin
    checking   = 1'b0;
    violations = '0;
    resp_age_a = '0;
    resp_age_b = '0;
  end

  always @(posedge rst_n) checking <= 1'b1;

  always @(posedge clk) begin
    tx_inh_prev <= tx_inh;
    resp_age_a  <= !resp_pins[0] ? '0 : resp_age_a + 8'(resp_age_a != '1);
    resp_age_b  <= !resp_pins[1] ? '0 : resp_age_b + 8'(resp_age_b != '1);
  end

  assign start = tx_inh_prev & ~tx_inh;
  assign arriving = resp_age_a >= 8'(ArrivingClks) || resp_age_b >= 8'(ArrivingClks);

  for (genvar b = 0; b < NumBuses; b++) begin : g_bus
    `EP_ASSERT(a_pins_known, !$isunknown({tx_inh[b], tx_p[b], tx_n[b]}), clk, checking)
    `EP_ASSERT(a_idle_pins, !tx_inh[b] || (!tx_p[b] && !tx_n[b]), clk, checking)
    `EP_ASSERT(a_driven_pins, tx_inh[b] || (tx_p[b] ^ tx_n[b]), clk, checking)
    `EP_ASSERT(a_no_start_on_response, !start[b] || !arriving, clk, checking)
  end

  `EP_ASSERT(a_one_bus_at_a_time, tx_inh[0] || tx_inh[1], clk, checking)

  // counted for cocotb, which reads the tally at the end of every test
  always @(posedge clk) begin
    if (checking && ((!tx_inh[0] && !tx_inh[1]) || (start != '0 && arriving))) begin
      violations <= violations + 1;
    end
  end

endmodule
