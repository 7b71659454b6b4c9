`timescale 1ns / 1ps

module tb_gate_ls_reset;

  import ep_common_pkg::*;
  import ep_lockstep_pkg::*;

  localparam int unsigned PowerUpClocks = 4;
  localparam int unsigned HoldClocks = 16;
  localparam int unsigned AfterClocks = 600;
  localparam logic [AxiDataW-1:0] Interval = 32'd8192;

  logic clk;
  logic rst_n;
  chip_time_t chip_time;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) chip_time <= chip_time + 1'b1;

  // outputs under check
  logic [1:0] core_rst_n;
  logic [1:0] core_halt_req;
  logic [1:0] core_irq;
  logic [1:0] core_state_we;
  logic [1:0] core_instr_gnt;
  logic [1:0] core_instr_rvalid;
  logic [1:0] core_instr_err;
  logic [1:0] core_data_gnt;
  logic [1:0] core_data_rvalid;
  logic [1:0] core_data_err;
  logic sys_instr_req;
  logic sys_data_req;
  logic sys_data_we;
  logic awready;
  logic wready;
  logic bvalid;
  logic arready;
  logic rvalid;

  // host port, driven by the testbench's own AXI master
  logic awvalid;
  logic [AxiAddrW-1:0] awaddr;
  logic [2:0] awprot;
  logic wvalid;
  logic [AxiDataW-1:0] wdata;
  logic [AxiDataW/8-1:0] wstrb;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic [AxiAddrW-1:0] araddr;
  logic [2:0] arprot;
  logic rready;
  logic [AxiDataW-1:0] rdata;
  logic [1:0] rresp;

  tb_ls_axi #(
      .AddrW(AxiAddrW)
  ) u_axi (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .time_i   (chip_time),
      .awvalid_o(awvalid),
      .awready_i(awready),
      .awaddr_o (awaddr),
      .awprot_o (awprot),
      .wvalid_o (wvalid),
      .wready_i (wready),
      .wdata_o  (wdata),
      .wstrb_o  (wstrb),
      .bvalid_i (bvalid),
      .bready_o (bready),
      .bresp_i  (bresp),
      .arvalid_o(arvalid),
      .arready_i(arready),
      .araddr_o (araddr),
      .arprot_o (arprot),
      .rvalid_i (rvalid),
      .rready_o (rready),
      .rdata_i  (rdata),
      .rresp_i  (rresp)
  );
  logic irq;
  logic fatal;

  ep_lockstep u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .core_rst_no        (core_rst_n),
      .core_halt_req_o    (core_halt_req),
      .core_halted_i      ('0),
      .core_alert_i       ('0),
      .core_irq_o         (core_irq),
      .core_state_addr_o  (),
      .core_state_we_o    (core_state_we),
      .core_state_wdata_o (),
      .core_state_rdata_i ('0),
      .core_instr_req_i   ('0),
      .core_instr_addr_i  ('0),
      .core_instr_gnt_o   (core_instr_gnt),
      .core_instr_rvalid_o(core_instr_rvalid),
      .core_instr_rdata_o (),
      .core_instr_err_o   (core_instr_err),
      .core_data_req_i    ('0),
      .core_data_we_i     ('0),
      .core_data_be_i     ('0),
      .core_data_addr_i   ('0),
      .core_data_wdata_i  ('0),
      .core_data_gnt_o    (core_data_gnt),
      .core_data_rvalid_o (core_data_rvalid),
      .core_data_rdata_o  (),
      .core_data_err_o    (core_data_err),
      .sys_instr_req_o    (sys_instr_req),
      .sys_instr_addr_o   (),
      .sys_instr_gnt_i    (1'b0),
      .sys_instr_rvalid_i (1'b0),
      .sys_instr_rdata_i  ('0),
      .sys_instr_err_i    (1'b0),
      .sys_data_req_o     (sys_data_req),
      .sys_data_we_o      (sys_data_we),
      .sys_data_be_o      (),
      .sys_data_addr_o    (),
      .sys_data_wdata_o   (),
      .sys_data_gnt_i     (1'b0),
      .sys_data_rvalid_i  (1'b0),
      .sys_data_rdata_i   ('0),
      .sys_data_err_i     (1'b0),
      .irq_i              (1'b0),
      .s_axi_awvalid_i    (awvalid),
      .s_axi_awready_o    (awready),
      .s_axi_awaddr_i     (awaddr),
      .s_axi_awprot_i     (awprot),
      .s_axi_wvalid_i     (wvalid),
      .s_axi_wready_o     (wready),
      .s_axi_wdata_i      (wdata),
      .s_axi_wstrb_i      (wstrb),
      .s_axi_bvalid_o     (bvalid),
      .s_axi_bready_i     (bready),
      .s_axi_bresp_o      (bresp),
      .s_axi_arvalid_i    (arvalid),
      .s_axi_arready_o    (arready),
      .s_axi_araddr_i     (araddr),
      .s_axi_arprot_i     (arprot),
      .s_axi_rvalid_o     (rvalid),
      .s_axi_rready_i     (rready),
      .s_axi_rdata_o      (rdata),
      .s_axi_rresp_o      (rresp),
      .time_i             (chip_time),
      .irq_o              (irq),
      .fatal_o            (fatal)
  );

  // rst_ni itself holds the core ports, the system requests and the AXI
  // readies low. The registered outputs follow the synchronized reset, which
  // lasts from the second clock edge after rst_ni falls to the second edge
  // after it rises.
  logic [1:0] reset_delay;
  logic core_reset;
  logic [25:0] gated_outputs;
  logic [4:0] registered_outputs;

  initial reset_delay = '1;

  always @(posedge clk) reset_delay <= {reset_delay[0], rst_n};

  assign core_reset = !reset_delay[1];

  assign gated_outputs = {
    core_rst_n,
    core_halt_req,
    core_irq,
    core_state_we,
    core_instr_gnt,
    core_instr_rvalid,
    core_instr_err,
    core_data_gnt,
    core_data_rvalid,
    core_data_err,
    sys_instr_req,
    sys_data_req,
    awready,
    wready,
    arready
  };
  assign registered_outputs = {sys_data_we, bvalid, rvalid, irq, fatal};

  // checks, sampled mid-cycle
  logic gated_checked = 1'b0;
  logic registered_checked = 1'b0;
  int unsigned errors = 0;
  int unsigned gated_cycles = 0;
  int unsigned registered_cycles = 0;

  always @(negedge rst_n) gated_checked <= 1'b1;
  always @(posedge core_reset) registered_checked <= 1'b1;

  function automatic void check(input string outputs, input logic [31:0] value, input logic idle);
    if ($isunknown(value)) begin
      errors++;
      $error("%s unknown: %b", outputs, value);
    end else if (idle && value != '0) begin
      errors++;
      $error("%s active in reset: %b", outputs, value);
    end
  endfunction

  always @(negedge clk) begin
    if (gated_checked) begin
      gated_cycles++;
      check("core, system request and AXI ready outputs", 32'(gated_outputs), !rst_n);
    end
    if (registered_checked) begin
      registered_cycles++;
      check("sys_data_we, bvalid, rvalid, irq and fatal", 32'(registered_outputs), core_reset);
    end
  end

  // one transfer through the master, where a read must return data
  task automatic transfer(input logic write, input logic [RegAddrW-1:0] offset,
                          input logic [AxiDataW-1:0] data);
    u_axi.write = write;
    u_axi.address = 32'(offset);
    u_axi.write_data = data;
    u_axi.go = u_axi.go + 1;
    @(u_axi.done);
    if (u_axi.timed_out || u_axi.response != 2'b00 || (!write && u_axi.read_data !== data)) begin
      errors++;
      $error("%s of 0x%03h: timed out %b, response %b, data %h", write ? "write" : "read", offset,
             u_axi.timed_out, u_axi.response, u_axi.read_data);
    end
  endtask

  // power up with reset released, assert it away from a clock edge, release
  // it, then one write and one read
  initial begin
    chip_time = '0;
    rst_n = 1'b1;
    repeat (PowerUpClocks) @(posedge clk);
    #2 rst_n = 1'b0;
    repeat (HoldClocks) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    transfer(1'b1, RegCkptInterval, Interval);
    transfer(1'b0, RegId, IdValue);
    repeat (AfterClocks) @(posedge clk);
    if (errors != 0 || gated_cycles == 0 || registered_cycles == 0) begin
      $fatal(1, "reset from X: %0d errors", errors);
    end
    $display("reset from X: passed, gated outputs checked in %0d cycles, registered outputs in %0d",
             gated_cycles, registered_cycles);
    $finish;
  end

endmodule
