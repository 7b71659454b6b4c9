`timescale 1ns / 1ps

`include "ep_assert.svh"

module tb_ep_lockstep
  import ep_common_pkg::AxiAddrW;
  import ep_common_pkg::AxiDataW;
  import ep_common_pkg::chip_time_t;
  import ep_lockstep_pkg::*;
#(
    parameter int unsigned Stagger = 2,
    parameter int unsigned StateWords = 40,
    parameter int unsigned Latency = 8,
    parameter int unsigned HaltBound = 64,
    parameter int unsigned StoresAfterHaltDefault = 2
);

  localparam int unsigned FaultSlots = 4;
  localparam int unsigned EventDepth = 1024;

  logic clk;
  logic rst_n;

  // clock, 100 MHz
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // time base, never reset; time_i and every record use it
  chip_time_t chip_time;
  initial chip_time = '0;
  always @(posedge clk) chip_time <= chip_time + 1'b1;

  // reset: held from time 0 until python asks for the first one
  logic [31:0] reset_go;
  logic [31:0] reset_done;
  int unsigned reset_clocks;

  initial begin
    rst_n = 1'b1;
    reset_go = '0;
    reset_done = '0;
    reset_clocks = 8;
    #0.001 rst_n = 1'b0;
  end

  always @(reset_go) begin
    @(negedge clk);
    rst_n = 1'b0;
    repeat (reset_clocks) @(negedge clk);
    rst_n = 1'b1;
    reset_done = reset_done + 1;
  end

  tb_ep_assert_enable u_assert_enable (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // watchdog, counting from the last reset
  longint unsigned watchdog_limit;
  longint unsigned watchdog_count;

  initial begin
    watchdog_limit = 1_000_000;
    watchdog_count = 0;
  end

  always @(posedge clk) begin
    watchdog_count <= rst_n ? watchdog_count + 1 : 0;
    if (watchdog_limit != 0 && watchdog_count >= watchdog_limit) begin
      $error("watchdog: %0d clocks since the last reset", watchdog_limit);
      $finish;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */

  // core ports of the block, index 0 core A and 1 core B
  logic [1:0] core_rst_n;
  logic [1:0] core_halt_req;
  logic [1:0] core_halted;
  logic [1:0] core_alert;
  logic [1:0] core_irq;
  logic [1:0][5:0] core_state_addr;
  logic [1:0] core_state_we;
  logic [1:0][31:0] core_state_wdata;
  logic [1:0][31:0] core_state_rdata;
  logic [1:0] core_instr_req;
  logic [1:0][31:0] core_instr_addr;
  logic [1:0] core_instr_gnt;
  logic [1:0] core_instr_rvalid;
  logic [1:0][31:0] core_instr_rdata;
  logic [1:0] core_instr_err;
  logic [1:0] core_data_req;
  logic [1:0] core_data_we;
  logic [1:0][3:0] core_data_be;
  logic [1:0][31:0] core_data_addr;
  logic [1:0][31:0] core_data_wdata;
  logic [1:0] core_data_gnt;
  logic [1:0] core_data_rvalid;
  logic [1:0][31:0] core_data_rdata;
  logic [1:0] core_data_err;

  // system ports
  logic sys_instr_req;
  logic [31:0] sys_instr_addr;
  logic sys_instr_gnt;
  logic sys_instr_rvalid;
  logic [31:0] sys_instr_rdata;
  logic sys_instr_err;
  logic sys_data_req;
  logic sys_data_we;
  logic [3:0] sys_data_be;
  logic [31:0] sys_data_addr;
  logic [31:0] sys_data_wdata;
  logic sys_data_gnt;
  logic sys_data_rvalid;
  logic [31:0] sys_data_rdata;
  logic sys_data_err;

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

  logic irq_in;
  logic irq;
  logic fatal;

  initial irq_in = 1'b0;

  tb_ls_axi #(
      .AddrW(AxiAddrW)
  ) u_axi (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .time_i   (chip_time),
      .awvalid_o(s_axi_awvalid),
      .awready_i(s_axi_awready),
      .awaddr_o (s_axi_awaddr),
      .awprot_o (s_axi_awprot),
      .wvalid_o (s_axi_wvalid),
      .wready_i (s_axi_wready),
      .wdata_o  (s_axi_wdata),
      .wstrb_o  (s_axi_wstrb),
      .bvalid_i (s_axi_bvalid),
      .bready_o (s_axi_bready),
      .bresp_i  (s_axi_bresp),
      .arvalid_o(s_axi_arvalid),
      .arready_i(s_axi_arready),
      .araddr_o (s_axi_araddr),
      .arprot_o (s_axi_arprot),
      .rvalid_i (s_axi_rvalid),
      .rready_o (s_axi_rready),
      .rdata_i  (s_axi_rdata),
      .rresp_i  (s_axi_rresp)
  );

  // resets that cut a host access
  `include "tb_reset_pulse.svh"

  ep_lockstep #(
      .Stagger   (Stagger),
      .StateWords(StateWords)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .core_rst_no       (core_rst_n),
      .core_halt_req_o   (core_halt_req),
      .core_halted_i     (core_halted),
      .core_alert_i      (core_alert),
      .core_irq_o        (core_irq),
      .core_state_addr_o (core_state_addr),
      .core_state_we_o   (core_state_we),
      .core_state_wdata_o(core_state_wdata),
      .core_state_rdata_i(core_state_rdata),
      .core_instr_req_i  (core_instr_req),
      .core_instr_addr_i (core_instr_addr),
      .core_instr_gnt_o  (core_instr_gnt),
      .core_instr_rvalid_o(core_instr_rvalid),
      .core_instr_rdata_o(core_instr_rdata),
      .core_instr_err_o  (core_instr_err),
      .core_data_req_i   (core_data_req),
      .core_data_we_i    (core_data_we),
      .core_data_be_i    (core_data_be),
      .core_data_addr_i  (core_data_addr),
      .core_data_wdata_i (core_data_wdata),
      .core_data_gnt_o   (core_data_gnt),
      .core_data_rvalid_o(core_data_rvalid),
      .core_data_rdata_o (core_data_rdata),
      .core_data_err_o   (core_data_err),
      .sys_instr_req_o   (sys_instr_req),
      .sys_instr_addr_o  (sys_instr_addr),
      .sys_instr_gnt_i   (sys_instr_gnt),
      .sys_instr_rvalid_i(sys_instr_rvalid),
      .sys_instr_rdata_i (sys_instr_rdata),
      .sys_instr_err_i   (sys_instr_err),
      .sys_data_req_o    (sys_data_req),
      .sys_data_we_o     (sys_data_we),
      .sys_data_be_o     (sys_data_be),
      .sys_data_addr_o   (sys_data_addr),
      .sys_data_wdata_o  (sys_data_wdata),
      .sys_data_gnt_i    (sys_data_gnt),
      .sys_data_rvalid_i (sys_data_rvalid),
      .sys_data_rdata_i  (sys_data_rdata),
      .sys_data_err_i    (sys_data_err),
      .irq_i             (irq_in),
      .s_axi_awvalid_i   (s_axi_awvalid),
      .s_axi_awready_o   (s_axi_awready),
      .s_axi_awaddr_i    (s_axi_awaddr),
      .s_axi_awprot_i    (s_axi_awprot),
      .s_axi_wvalid_i    (s_axi_wvalid),
      .s_axi_wready_o    (s_axi_wready),
      .s_axi_wdata_i     (s_axi_wdata),
      .s_axi_wstrb_i     (s_axi_wstrb),
      .s_axi_bvalid_o    (s_axi_bvalid),
      .s_axi_bready_i    (s_axi_bready),
      .s_axi_bresp_o     (s_axi_bresp),
      .s_axi_arvalid_i   (s_axi_arvalid),
      .s_axi_arready_o   (s_axi_arready),
      .s_axi_araddr_i    (s_axi_araddr),
      .s_axi_arprot_i    (s_axi_arprot),
      .s_axi_rvalid_o    (s_axi_rvalid),
      .s_axi_rready_i    (s_axi_rready),
      .s_axi_rdata_o     (s_axi_rdata),
      .s_axi_rresp_o     (s_axi_rresp),
      .time_i            (chip_time),
      .irq_o             (irq),
      .fatal_o           (fatal)
  );

  // fault slots, armed by python and fired on a clock or a retire count
  localparam logic [2:0] FaultFlip = 3'd1;
  localparam logic [2:0] FaultOutput = 3'd2;
  localparam logic [2:0] FaultStateRead = 3'd3;
  localparam logic [2:0] FaultAlert = 3'd4;
  localparam logic [2:0] FaultNoHalt = 3'd5;

  logic [31:0] fault_go[FaultSlots];
  logic [31:0] fault_seen[FaultSlots];
  logic [2:0] fault_kind[FaultSlots];
  logic fault_core[FaultSlots];
  logic fault_by_count[FaultSlots];
  chip_time_t fault_time[FaultSlots];
  int unsigned fault_count[FaultSlots];
  logic [5:0] fault_word[FaultSlots];
  logic [4:0] fault_bit[FaultSlots];
  logic [2:0] fault_field[FaultSlots];
  logic [31:0] fault_mask[FaultSlots];

  logic fault_armed[FaultSlots];
  int unsigned fault_retires[FaultSlots];
  chip_time_t fault_fired_time[FaultSlots];
  logic [31:0] fault_fired[FaultSlots];

  logic [1:0] stores_after_halt;
  logic [1:0] retire;
  logic [1:0] at_stop;
  logic [1:0][31:0] core_pc;
  logic [39:0][31:0] core_arch[2];
  int unsigned retired_count[2];
  int unsigned halt_stores[2];
  logic [1:0] read_hit;
  logic [1:0] no_halt;
  logic [FaultSlots-1:0] fire;

  initial begin
    stores_after_halt = 2'(StoresAfterHaltDefault);
    for (int s = 0; s < FaultSlots; s++) begin
      fault_go[s] = '0;
      fault_seen[s] = '0;
      fault_kind[s] = '0;
      fault_core[s] = 1'b0;
      fault_by_count[s] = 1'b0;
      fault_time[s] = '0;
      fault_count[s] = 0;
      fault_word[s] = '0;
      fault_bit[s] = '0;
      fault_field[s] = '0;
      fault_mask[s] = '0;
      fault_armed[s] = 1'b0;
      fault_retires[s] = 0;
      fault_fired_time[s] = '0;
      fault_fired[s] = '0;
    end
    no_halt = '0;
  end

  for (genvar s = 0; s < FaultSlots; s++) begin : g_fire
    assign fire[s] = fault_armed[s] && (fault_by_count[s]
        ? (retire[fault_core[s]] && fault_retires[s] + 1 >= fault_count[s]) : chip_time == fault_time[s]);
  end

  // a state read corruption stays armed until the chosen word is read
  always @(posedge clk) begin
    for (int s = 0; s < FaultSlots; s++) begin
      if (fault_go[s] != fault_seen[s]) begin
        fault_seen[s] <= fault_go[s];
        fault_armed[s] <= 1'b1;
        fault_retires[s] <= 0;
      end else if (fault_armed[s]) begin
        if (retire[fault_core[s]]) fault_retires[s] <= fault_retires[s] + 1;
        if (fire[s] && fault_kind[s] != FaultStateRead) begin
          fault_armed[s] <= 1'b0;
          fault_fired_time[s] <= chip_time;
          fault_fired[s] <= fault_fired[s] + 1;
        end
        if (fault_kind[s] == FaultStateRead && read_hit[fault_core[s]]) begin
          fault_armed[s] <= 1'b0;
          fault_fired_time[s] <= chip_time - 1;
          fault_fired[s] <= fault_fired[s] + 1;
        end
      end
    end
  end

  // a core that never halts stays so until its next reset
  for (genvar c = 0; c < 2; c++) begin : g_no_halt
    always @(posedge clk) begin
      if (!core_rst_n[c]) no_halt[c] <= 1'b0;
      for (int s = 0; s < FaultSlots; s++) begin
        if (fire[s] && fault_kind[s] == FaultNoHalt && fault_core[s] == c) no_halt[c] <= 1'b1;
      end
    end
  end

  // the two cores
  for (genvar c = 0; c < 2; c++) begin : g_core
    logic flip;
    logic [5:0] flip_word;
    logic [4:0] flip_bit;
    logic [2:0] corrupt_field;
    logic [31:0] corrupt_mask;
    logic read_corrupt;
    logic [5:0] read_corrupt_word;
    logic [31:0] read_corrupt_mask;
    logic alert_fault;

    always_comb begin
      flip = 1'b0;
      flip_word = '0;
      flip_bit = '0;
      corrupt_field = '0;
      corrupt_mask = '0;
      read_corrupt = 1'b0;
      read_corrupt_word = '0;
      read_corrupt_mask = '0;
      alert_fault = 1'b0;
      for (int s = 0; s < FaultSlots; s++) begin
        if (fault_core[s] == c && fire[s]) begin
          if (fault_kind[s] == FaultFlip) begin
            flip = 1'b1;
            flip_word = fault_word[s];
            flip_bit = fault_bit[s];
          end
          if (fault_kind[s] == FaultOutput) begin
            corrupt_field = fault_field[s];
            corrupt_mask = fault_mask[s];
          end
          if (fault_kind[s] == FaultAlert) alert_fault = 1'b1;
        end
        if (fault_core[s] == c && fault_armed[s] && fault_kind[s] == FaultStateRead) begin
          read_corrupt = 1'b1;
          read_corrupt_word = fault_word[s];
          read_corrupt_mask = fault_mask[s];
        end
      end
    end

    tb_ls_core #(
        .HaltBound(HaltBound)
    ) u_core (
        .clk_i              (clk),
        .rst_ni             (core_rst_n[c]),
        .halt_req_i         (core_halt_req[c]),
        .halted_o           (core_halted[c]),
        .alert_o            (core_alert[c]),
        .irq_i              (core_irq[c]),
        .state_addr_i       (core_state_addr[c]),
        .state_we_i         (core_state_we[c]),
        .state_wdata_i      (core_state_wdata[c]),
        .state_rdata_o      (core_state_rdata[c]),
        .instr_req_o        (core_instr_req[c]),
        .instr_addr_o       (core_instr_addr[c]),
        .instr_gnt_i        (core_instr_gnt[c]),
        .instr_rvalid_i     (core_instr_rvalid[c]),
        .instr_rdata_i      (core_instr_rdata[c]),
        .instr_err_i        (core_instr_err[c]),
        .data_req_o         (core_data_req[c]),
        .data_we_o          (core_data_we[c]),
        .data_be_o          (core_data_be[c]),
        .data_addr_o        (core_data_addr[c]),
        .data_wdata_o       (core_data_wdata[c]),
        .data_gnt_i         (core_data_gnt[c]),
        .data_rvalid_i      (core_data_rvalid[c]),
        .data_rdata_i       (core_data_rdata[c]),
        .data_err_i         (core_data_err[c]),
        .stores_after_halt_i(stores_after_halt),
        .flip_i             (flip),
        .flip_word_i        (flip_word),
        .flip_bit_i         (flip_bit),
        .corrupt_field_i    (corrupt_field),
        .corrupt_mask_i     (corrupt_mask),
        .read_corrupt_i     (read_corrupt),
        .read_corrupt_word_i(read_corrupt_word),
        .read_corrupt_mask_i(read_corrupt_mask),
        .read_corrupt_hit_o (read_hit[c]),
        .alert_fault_i      (alert_fault),
        .no_halt_i          (no_halt[c]),
        .retire_o           (retire[c]),
        .at_stop_o          (at_stop[c]),
        .pc_o               (core_pc[c]),
        .arch_o             (core_arch[c])
    );

    initial begin
      retired_count[c] = 0;
      halt_stores[c] = 0;
    end

    always @(posedge clk) begin
      if (retire[c]) retired_count[c] <= retired_count[c] + 1;
      if (core_halt_req[c] && core_data_req[c] && core_data_we[c] && core_data_gnt[c]) begin
        halt_stores[c] <= halt_stores[c] + 1;
      end
    end
  end

  // single bits for python's edge triggers
  logic halt_req_a;
  logic core_rst_a;
  assign halt_req_a = core_halt_req[0];
  assign core_rst_a = core_rst_n[0];

  // both cores at their stop loop
  logic program_end;
  assign program_end = at_stop[0] && at_stop[1];

  // memory and devices
  tb_ls_system #(
      .Latency(Latency)
  ) u_system (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .time_i        (chip_time),
      .instr_req_i   (sys_instr_req),
      .instr_addr_i  (sys_instr_addr),
      .instr_gnt_o   (sys_instr_gnt),
      .instr_rvalid_o(sys_instr_rvalid),
      .instr_rdata_o (sys_instr_rdata),
      .instr_err_o   (sys_instr_err),
      .data_req_i    (sys_data_req),
      .data_we_i     (sys_data_we),
      .data_be_i     (sys_data_be),
      .data_addr_i   (sys_data_addr),
      .data_wdata_i  (sys_data_wdata),
      .data_gnt_o    (sys_data_gnt),
      .data_rvalid_o (sys_data_rvalid),
      .data_rdata_o  (sys_data_rdata),
      .data_err_o    (sys_data_err)
  );

  // transaction monitors of core A and of the system ports
  tb_ls_monitor u_fetch_a (
      .clk_i   (clk),
      .rst_ni  (core_rst_n[0] && rst_n),
      .time_i  (chip_time),
      .req_i   (core_instr_req[0]),
      .gnt_i   (core_instr_gnt[0]),
      .rvalid_i(core_instr_rvalid[0]),
      .err_i   (core_instr_err[0]),
      .we_i    (1'b0),
      .addr_i  (core_instr_addr[0])
  );

  tb_ls_monitor u_data_a (
      .clk_i   (clk),
      .rst_ni  (core_rst_n[0] && rst_n),
      .time_i  (chip_time),
      .req_i   (core_data_req[0]),
      .gnt_i   (core_data_gnt[0]),
      .rvalid_i(core_data_rvalid[0]),
      .err_i   (core_data_err[0]),
      .we_i    (core_data_we[0]),
      .addr_i  (core_data_addr[0])
  );

  tb_ls_monitor u_fetch_sys (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .time_i  (chip_time),
      .req_i   (sys_instr_req),
      .gnt_i   (sys_instr_gnt),
      .rvalid_i(sys_instr_rvalid),
      .err_i   (sys_instr_err),
      .we_i    (1'b0),
      .addr_i  (sys_instr_addr)
  );

  tb_ls_monitor u_data_sys (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .time_i  (chip_time),
      .req_i   (sys_data_req),
      .gnt_i   (sys_data_gnt),
      .rvalid_i(sys_data_rvalid),
      .err_i   (sys_data_err),
      .we_i    (sys_data_we),
      .addr_i  (sys_data_addr)
  );

  // edges of the core control signals, with their clock
  localparam logic [2:0] EdgeHaltReqRise = 3'd1;
  localparam logic [2:0] EdgeHaltReqFall = 3'd2;
  localparam logic [2:0] EdgeHaltedRise = 3'd3;
  localparam logic [2:0] EdgeHaltedFall = 3'd4;
  localparam logic [2:0] EdgeResetAssert = 3'd5;
  localparam logic [2:0] EdgeResetRelease = 3'd6;

  chip_time_t event_time[EventDepth];
  logic [3:0] event_kind[EventDepth];
  int unsigned event_count;
  logic [1:0] last_halt_req;
  logic [1:0] last_halted;
  logic [1:0] last_core_rst_n;

  initial begin
    event_count = 0;
    last_halt_req = '0;
    last_halted = '0;
    last_core_rst_n = '0;
  end

  function automatic void note_edge(input chip_time_t at, input logic [2:0] kind, input int core);
    event_time[event_count%EventDepth] = at;
    event_kind[event_count%EventDepth] = {1'(core), kind};
    event_count = event_count + 1;
  endfunction

  always @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (core_halt_req[c] && !last_halt_req[c]) note_edge(chip_time, EdgeHaltReqRise, c);
      if (!core_halt_req[c] && last_halt_req[c]) note_edge(chip_time, EdgeHaltReqFall, c);
      if (core_halted[c] && !last_halted[c]) note_edge(chip_time, EdgeHaltedRise, c);
      if (!core_halted[c] && last_halted[c]) note_edge(chip_time, EdgeHaltedFall, c);
      if (!core_rst_n[c] && last_core_rst_n[c]) note_edge(chip_time, EdgeResetAssert, c);
      if (core_rst_n[c] && !last_core_rst_n[c]) note_edge(chip_time, EdgeResetRelease, c);
    end
    last_halt_req = core_halt_req;
    last_halted = core_halted;
    last_core_rst_n = core_rst_n;
  end

  // replay rule: every core B input is core A's of Stagger clocks before
  core_in_t core_in[2];
  core_in_t core_a_history[Stagger];
  int unsigned replay_history;
  int unsigned replay_errors;

  for (genvar c = 0; c < 2; c++) begin : g_core_in
    assign core_in[c] = '{
            rst_n: core_rst_n[c],
            halt_req: core_halt_req[c],
            irq: core_irq[c],
            instr_gnt: core_instr_gnt[c],
            instr_rvalid: core_instr_rvalid[c],
            instr_rdata: core_instr_rdata[c],
            instr_err: core_instr_err[c],
            data_gnt: core_data_gnt[c],
            data_rvalid: core_data_rvalid[c],
            data_rdata: core_data_rdata[c],
            data_err: core_data_err[c],
            state_addr: core_state_addr[c],
            state_we: core_state_we[c],
            state_wdata: core_state_wdata[c]
        };
  end

  logic replay_last_rst_n;

  initial begin
    replay_history = 0;
    replay_errors = 0;
    replay_last_rst_n = 1'b1;
  end

  // the block's delay line restarts at a reset, so the history does too and
  // the first Stagger clocks of a reset are not compared
  always @(posedge clk) begin
    if (!rst_n && replay_last_rst_n) begin
      replay_history <= 0;
    end else begin
      if (replay_history >= Stagger && core_in[1] != core_a_history[Stagger-1]) begin
        replay_errors <= replay_errors + 1;
        $error("replay rule: core B input %h, core A input %0d clocks before %h", core_in[1], Stagger,
               core_a_history[Stagger-1]);
      end
      if (replay_history < Stagger) replay_history <= replay_history + 1;
    end
    replay_last_rst_n <= rst_n;
    core_a_history[0] <= core_in[0];
    for (int k = 1; k < Stagger; k++) core_a_history[k] <= core_a_history[k-1];
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
