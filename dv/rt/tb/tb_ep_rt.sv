`timescale 1ns / 1ps

`include "ep_assert.svh"

module tb_ep_rt
  import ep_common_pkg::*;
#(
    parameter int unsigned XcvrDelayPs = 50_000
);

  logic clk;
  logic rst_n;

  // clock, the two halves sum to 15.625 ns at 1 ps precision
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #0.001 rst_n = 1'b0;
  end

  always begin
    #7.813 clk = 1'b1;
    #7.812 clk = 1'b0;
  end

  // assertions on after the first reset
  tb_ep_assert_enable u_assert_enable (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // chip time base
  chip_time_t chip_time;
  chip_time_t time_start;
  logic time_load;

  initial begin
    chip_time  = '0;
    time_start = '0;
    time_load  = 1'b0;
  end

  always @(posedge clk) begin
    chip_time <= time_load ? time_start : chip_time + 1'b1;
  end

  // cocotb reads the responses, pins and events
  /* verilator lint_off UNUSEDSIGNAL */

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

  // resets that cut a host access
  `include "tb_reset_pulse.svh"

  // address straps, driven by the tests
  logic [4:0] rt_addr;
  logic rt_addr_par;

  initial begin
    rt_addr     = 5'd5;
    rt_addr_par = 1'b1;
  end

  // bus pins and events of the block
  logic [NumBuses-1:0] tx_p;
  logic [NumBuses-1:0] tx_n;
  logic [NumBuses-1:0] tx_inh;
  logic [NumBuses-1:0] rx_p;
  logic [NumBuses-1:0] rx_n;
  logic irq;
  logic sync_pulse;

  ep_rt u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tx_p_o         (tx_p),
      .tx_n_o         (tx_n),
      .tx_inh_o       (tx_inh),
      .rx_p_i         (rx_p),
      .rx_n_i         (rx_n),
      .rt_addr_i      (rt_addr),
      .rt_addr_par_i  (rt_addr_par),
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
      .irq_o          (irq),
      .sync_o         (sync_pulse)
  );

  // other senders on the lines, {p, n} per bus: the bus controller model,
  // the transmitting RT of an RT-RT transfer, and noise
  logic [1:0] bc_a;
  logic [1:0] bc_b;
  logic [1:0] peer_a;
  logic [1:0] peer_b;
  logic [1:0] junk_a;
  logic [1:0] junk_b;

  initial begin
    bc_a   = '0;
    bc_b   = '0;
    peer_a = '0;
    peer_b = '0;
    junk_a = '0;
    junk_b = '0;
  end

  // bus lines, and the pin views that the monitors decode
  logic [1:0] line_a;
  logic [1:0] line_b;
  logic [2:0] pins_a;
  logic [2:0] pins_b;

  assign line_a = ({tx_p[0], tx_n[0]} & {2{~tx_inh[0]}}) | bc_a | peer_a | junk_a;
  assign line_b = ({tx_p[1], tx_n[1]} & {2{~tx_inh[1]}}) | bc_b | peer_b | junk_b;
  assign pins_a = {tx_inh[0], tx_p[0], tx_n[0]};
  assign pins_b = {tx_inh[1], tx_p[1], tx_n[1]};

  // transmissions on the lines and at the pins, for the python monitors
  tb_line_monitor u_line_a_monitor (.view({1'b0, line_a}));
  tb_line_monitor u_line_b_monitor (.view({1'b0, line_b}));
  tb_line_monitor #(.Pins(1'b1)) u_pins_a_monitor (.view(pins_a));
  tb_line_monitor #(.Pins(1'b1)) u_pins_b_monitor (.view(pins_b));

  /* verilator lint_on UNUSEDSIGNAL */

  // transceiver delay, transport so that every edge survives
  initial begin
    rx_p = '0;
    rx_n = '0;
  end

  always @(line_a) begin
    rx_p[0] <= #(XcvrDelayPs * 1ps) line_a[1];
    rx_n[0] <= #(XcvrDelayPs * 1ps) line_a[0];
  end

  always @(line_b) begin
    rx_p[1] <= #(XcvrDelayPs * 1ps) line_b[1];
    rx_n[1] <= #(XcvrDelayPs * 1ps) line_b[0];
  end

  // the other senders as the receive pins show them, and since when
  logic [NumBuses-1:0] heard;
  realtime heard_since[NumBuses];

  initial begin
    heard = '0;
    heard_since = '{default: 0.0};
  end

  always @(bc_a or peer_a or junk_a) heard[0] <= #(XcvrDelayPs * 1ps) |(bc_a | peer_a | junk_a);
  always @(bc_b or peer_b or junk_b) heard[1] <= #(XcvrDelayPs * 1ps) |(bc_b | peer_b | junk_b);

  // pin rules of the specification, counted for cocotb as well
  logic checking;
  logic [31:0] violations;
  logic [NumBuses-1:0] tx_inh_q;
  logic [NumBuses-1:0] start_heard;

  initial begin
    checking    = 1'b0;
    violations  = '0;
    tx_inh_q    = '1;
    start_heard = '0;
  end

  always @(posedge rst_n) checking <= 1'b1;

  // An onset that reaches the receive pins less than the decoder's input
  // latency (6 clocks) before a start cannot hold it, so only activity heard
  // for longer counts against the start. Activity that has outlasted the
  // longest legal response no longer holds it: the decoder ends a response
  // 42,271 clocks after its mid-sync crossing, which is at least 76 clocks
  // after the onset.
  localparam realtime InputLatency = 6 * 15.625;
  localparam realtime ResponseLimit = (42271 + 76) * 15.625;

  for (genvar b = 0; b < NumBuses; b++) begin : g_bus
    always @(posedge heard[b]) heard_since[b] = $realtime;
    always @(negedge tx_inh[b])
      start_heard[b] = heard[b] && ($realtime - heard_since[b] >= InputLatency)
          && ($realtime - heard_since[b] < ResponseLimit);

    `EP_ASSERT(a_pins_known, !$isunknown({tx_inh[b], tx_p[b], tx_n[b]}), clk, checking)
    `EP_ASSERT(a_idle_pins, !tx_inh[b] || (!tx_p[b] && !tx_n[b]), clk, checking)
    `EP_ASSERT(a_driven_pins, tx_inh[b] || (tx_p[b] ^ tx_n[b]), clk, checking)
    `EP_ASSERT(a_start_on_quiet_line, !(tx_inh_q[b] && !tx_inh[b] && start_heard[b]), clk, checking)
  end

  `EP_ASSERT(a_one_bus_at_a_time, tx_inh[0] || tx_inh[1], clk, checking)
  `EP_ASSERT(a_inhibit_in_reset, rst_n || (tx_inh == '1), clk, checking)

  always @(posedge clk) begin
    tx_inh_q <= tx_inh;
    if (checking && ((!tx_inh[0] && !tx_inh[1]) || (!rst_n && tx_inh != '1) || |(tx_inh_q & ~tx_inh & start_heard)))
    begin
      violations <= violations + 1;
    end
  end

endmodule
