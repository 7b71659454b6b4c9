`timescale 1ns / 1ps

module tb_gate_rt_reset;

  import ep_common_pkg::*;
  import ep_rt_reg_pkg::*;

  localparam int unsigned PowerUpClocks = 4;
  localparam int unsigned HoldClocks = 16;
  localparam int unsigned AfterClocks = 600;
  localparam logic [AxiDataW-1:0] RespDelay = 32'd400;

  logic clk;
  logic rst_n;
  chip_time_t chip_time;

  initial begin
    clk = 1'b0;
    forever begin
      #7.813 clk = 1'b1;
      #7.812 clk = 1'b0;
    end
  end

  always @(posedge clk) chip_time <= chip_time + 1'b1;

  // host requests, one write and one read, presented from power-up on
  logic awvalid;
  logic wvalid;
  logic arvalid;

  // outputs under check
  logic [NumBuses-1:0] tx_p;
  logic [NumBuses-1:0] tx_n;
  logic [NumBuses-1:0] tx_inh;
  logic awready;
  logic wready;
  logic bvalid;
  logic arready;
  logic rvalid;
  logic [1:0] bresp;
  logic [1:0] rresp;
  logic [AxiDataW-1:0] rdata;
  logic irq;
  logic sync_pulse;

  ep_rt u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tx_p_o         (tx_p),
      .tx_n_o         (tx_n),
      .tx_inh_o       (tx_inh),
      .rx_p_i         ('0),
      .rx_n_i         ('0),
      .rt_addr_i      (5'd5),
      .rt_addr_par_i  (1'b1),
      .s_axi_awvalid_i(awvalid),
      .s_axi_awready_o(awready),
      .s_axi_awaddr_i (AxiAddrW'(RtRegRespDelay)),
      .s_axi_awprot_i ('0),
      .s_axi_wvalid_i (wvalid),
      .s_axi_wready_o (wready),
      .s_axi_wdata_i  (RespDelay),
      .s_axi_wstrb_i  ('1),
      .s_axi_bvalid_o (bvalid),
      .s_axi_bready_i (1'b1),
      .s_axi_bresp_o  (bresp),
      .s_axi_arvalid_i(arvalid),
      .s_axi_arready_o(arready),
      .s_axi_araddr_i (AxiAddrW'(RtRegId)),
      .s_axi_arprot_i ('0),
      .s_axi_rvalid_o (rvalid),
      .s_axi_rready_i (1'b1),
      .s_axi_rdata_o  (rdata),
      .s_axi_rresp_o  (rresp),
      .chip_time_i    (chip_time),
      .irq_o          (irq),
      .sync_o         (sync_pulse)
  );

  // the core is in reset from the second clock edge after rst_ni falls to
  // the second edge after it rises
  logic [1:0] reset_delay;
  logic core_reset;

  initial reset_delay = '1;

  always @(posedge clk) reset_delay <= {reset_delay[0], rst_n};

  assign core_reset = !reset_delay[1];

  // checks, sampled mid-cycle: bus pins from the fall of rst_ni, the rest
  // from the core reset on
  logic pins_checked;
  logic core_checked;
  int unsigned errors;
  int unsigned pin_cycles;
  int unsigned core_cycles;
  logic [6:0] core_outputs;

  initial begin
    pins_checked = 1'b0;
    core_checked = 1'b0;
    errors = 0;
    pin_cycles = 0;
    core_cycles = 0;
  end

  always @(negedge rst_n) pins_checked <= 1'b1;
  always @(posedge core_reset) core_checked <= 1'b1;

  assign core_outputs = {awready, wready, bvalid, arready, rvalid, irq, sync_pulse};

  always @(negedge clk) begin
    if (pins_checked) begin
      pin_cycles++;
      if ($isunknown({tx_inh, tx_p, tx_n})) begin
        errors++;
        $error("bus pins unknown: tx_inh %b tx_p %b tx_n %b", tx_inh, tx_p, tx_n);
      end else if ((!rst_n || core_reset) && (tx_inh != '1 || tx_p != '0 || tx_n != '0)) begin
        errors++;
        $error("bus pins not idle in reset: tx_inh %b tx_p %b tx_n %b", tx_inh, tx_p, tx_n);
      end
    end
    if (core_checked) begin
      core_cycles++;
      if ($isunknown(core_outputs)) begin
        errors++;
        $error("outputs unknown: awready wready bvalid arready rvalid irq sync %b", core_outputs);
      end else if (core_reset && core_outputs != '0) begin
        errors++;
        $error("outputs active in reset: awready wready bvalid arready rvalid irq sync %b",
               core_outputs);
      end
    end
  end

  // a valid drops at the edge after the one that took it, since readies are
  // sampled mid-cycle for the coming edge
  logic aw_taken;
  logic w_taken;
  logic ar_taken;
  int unsigned writes_done;
  int unsigned reads_done;

  initial begin
    awvalid = 1'b1;
    wvalid = 1'b1;
    arvalid = 1'b1;
    aw_taken = 1'b0;
    w_taken = 1'b0;
    ar_taken = 1'b0;
    writes_done = 0;
    reads_done = 0;
  end

  always @(negedge clk) begin
    awvalid  <= awvalid && !aw_taken;
    wvalid   <= wvalid && !w_taken;
    arvalid  <= arvalid && !ar_taken;
    aw_taken <= awvalid && awready === 1'b1;
    w_taken  <= wvalid && wready === 1'b1;
    ar_taken <= arvalid && arready === 1'b1;
    if (bvalid === 1'b1) begin
      writes_done++;
      if (bresp !== 2'b00) begin
        errors++;
        $error("write response %b", bresp);
      end
    end
    if (rvalid === 1'b1) begin
      reads_done++;
      if (rresp !== 2'b00 || rdata !== RtIdValue) begin
        errors++;
        $error("read response %b data %h", rresp, rdata);
      end
    end
  end

  // power up with reset released, assert it away from a clock edge, release it
  initial begin
    chip_time = '0;
    rst_n = 1'b1;
    repeat (PowerUpClocks) @(posedge clk);
    #2 rst_n = 1'b0;
    repeat (HoldClocks) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (AfterClocks) @(posedge clk);
    #1;
    if (writes_done != 1 || reads_done != 1) begin
      errors++;
      $error("%0d write and %0d read responses after reset, 1 each expected", writes_done,
             reads_done);
    end
    if (errors != 0 || pin_cycles == 0 || core_cycles == 0) begin
      $fatal(1, "reset from X: %0d errors", errors);
    end
    $display("reset from X: passed, bus pins checked in %0d cycles, other outputs in %0d",
             pin_cycles, core_cycles);
    $finish;
  end

endmodule
