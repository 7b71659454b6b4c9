`timescale 1ns / 1ps

`include "ep_assert.svh"

module tb_ls_system #(
    parameter int unsigned MemoryWords = 16384,
    parameter int unsigned Latency = 8,
    parameter int unsigned Devices = 16,
    parameter int unsigned LogDepth = 1024
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [63:0] time_i,

    input  logic        instr_req_i,
    input  logic [31:0] instr_addr_i,
    output logic        instr_gnt_o,
    output logic        instr_rvalid_o,
    output logic [31:0] instr_rdata_o,
    output logic        instr_err_o,

    input  logic        data_req_i,
    input  logic        data_we_i,
    input  logic [ 3:0] data_be_i,
    input  logic [31:0] data_addr_i,
    input  logic [31:0] data_wdata_i,
    output logic        data_gnt_o,
    output logic        data_rvalid_o,
    output logic [31:0] data_rdata_o,
    output logic        data_err_o
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned ErrorSlots = 8;

  // settings that python writes before a run
  int unsigned seed;
  int unsigned instr_grant_percent;
  int unsigned instr_latency_min;
  int unsigned instr_latency_max;
  int unsigned data_grant_percent;
  int unsigned data_latency_min;
  int unsigned data_latency_max;
  logic [31:0] error_addr[ErrorSlots];
  logic [1:0] error_ports[ErrorSlots];

  // memory and devices
  logic [31:0] memory[MemoryWords];
  int unsigned device_reads[Devices];
  int unsigned device_writes[Devices];
  int unsigned device_fetches;

  // ordered log of device accesses
  logic [63:0] log_time[LogDepth];
  logic [31:0] log_addr[LogDepth];
  logic [31:0] log_data[LogDepth];
  logic [5:0] log_info[LogDepth];
  int unsigned log_count;

  // program load and memory dump, started by python
  logic [31:0] load_go;
  logic [31:0] load_done;
  logic [31:0] dump_go;
  logic [31:0] dump_done;

  initial begin
    seed = 1;
    instr_grant_percent = 100;
    instr_latency_min = 1;
    instr_latency_max = 1;
    data_grant_percent = 100;
    data_latency_min = 1;
    data_latency_max = 1;
    for (int i = 0; i < ErrorSlots; i++) begin
      error_addr[i] = '0;
      error_ports[i] = '0;
    end
    for (int i = 0; i < MemoryWords; i++) memory[i] = '0;
    load_go = '0;
    load_done = '0;
    dump_go = '0;
    dump_done = '0;
    device_fetches = 0;
    log_count = 0;
    for (int i = 0; i < Devices; i++) begin
      device_reads[i] = 0;
      device_writes[i] = 0;
    end
  end

  always @(load_go) begin
    for (int i = 0; i < MemoryWords; i++) memory[i] = '0;
    $readmemh("ls_program.hex", memory);
    for (int i = 0; i < Devices; i++) begin
      device_reads[i] = 0;
      device_writes[i] = 0;
    end
    device_fetches = 0;
    log_count = 0;
    load_done = load_done + 1;
  end

  always @(dump_go) begin
    $writememh("ls_memory.hex", memory);
    dump_done = dump_done + 1;
  end

  function automatic int unsigned word_index(input logic [31:0] addr);
    return int'({2'b00, addr[31:2]}) % MemoryWords;
  endfunction

  function automatic logic is_device(input logic [31:0] addr);
    return addr[31];
  endfunction

  function automatic int unsigned device_index(input logic [31:0] addr);
    return int'(addr[5:2]) % Devices;
  endfunction

  // a device read depends on its address and on the writes its device has seen
  function automatic logic [31:0] device_value(input logic [31:0] addr, input int unsigned writes);
    return ({addr[31:2], 2'b00} * 32'h9e37_79b1) ^ (32'(writes) * 32'h85eb_ca6b) ^ 32'h5a5a_0000;
  endfunction

  function automatic logic is_error(input logic [31:0] addr, input int port);
    for (int i = 0; i < ErrorSlots; i++) begin
      if (error_ports[i][port] && error_addr[i][31:2] == addr[31:2]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [31:0] xorshift(input logic [31:0] state);
    logic [31:0] next;
    next = state ^ (state << 13);
    next = next ^ (next >> 17);
    return next ^ (next << 5);
  endfunction

  function automatic int unsigned draw_latency(inout logic [31:0] state, input int unsigned low,
                                               input int unsigned high);
    int unsigned floor;
    int unsigned ceiling;
    floor = (low < 1) ? 1 : low;
    ceiling = (high > Latency) ? Latency : high;
    if (ceiling <= floor) return floor;
    state = xorshift(state);
    return floor + (state % (ceiling - floor + 1));
  endfunction

  // response queues, answered in order; index 0 is the fetch port, 1 the data port
  typedef struct {
    longint unsigned due;
    logic [31:0] rdata;
    logic err;
  } response_t;

  response_t queue[2][QueueDepth];
  int unsigned queued[2];
  longint unsigned last_due[2];
  logic [31:0] random_state[2];
  int unsigned grant_percent[2];
  int unsigned latency_min[2];
  int unsigned latency_max[2];
  longint unsigned clock;
  logic [1:0] allow_q;
  logic [1:0] rvalid_q;
  logic [1:0][31:0] rdata_q;
  logic [1:0] err_q;

  assign grant_percent = '{instr_grant_percent, data_grant_percent};
  assign latency_min = '{instr_latency_min, data_latency_min};
  assign latency_max = '{instr_latency_max, data_latency_max};

  assign instr_gnt_o = instr_req_i && allow_q[0];
  assign data_gnt_o = data_req_i && allow_q[1];
  assign instr_rvalid_o = rvalid_q[0];
  assign instr_rdata_o = rdata_q[0];
  assign instr_err_o = err_q[0];
  assign data_rvalid_o = rvalid_q[1];
  assign data_rdata_o = rdata_q[1];
  assign data_err_o = err_q[1];

  function automatic void enqueue(input int port, input logic [31:0] rdata, input logic err);
    response_t response;
    response.due = clock + 64'(draw_latency(random_state[port], latency_min[port], latency_max[port]));
    if (response.due <= last_due[port]) response.due = last_due[port] + 1;
    response.rdata = rdata;
    response.err = err;
    last_due[port] = response.due;
    if (queued[port] < QueueDepth) begin
      queue[port][queued[port]] = response;
      queued[port] = queued[port] + 1;
    end
  endfunction

  // the memory and devices act at the grant
  function automatic void data_access(output logic [31:0] rdata, output logic err);
    int unsigned index;
    err = is_error(data_addr_i, 1);
    rdata = '0;
    index = device_index(data_addr_i);
    if (!err && is_device(data_addr_i) && data_we_i) begin
      device_writes[index] = device_writes[index] + 1;
    end else if (!err && is_device(data_addr_i)) begin
      rdata = device_value(data_addr_i, device_writes[index]);
      device_reads[index] = device_reads[index] + 1;
    end else if (!err && data_we_i) begin
      for (int b = 0; b < 4; b++) begin
        if (data_be_i[b]) memory[word_index(data_addr_i)][8*b+:8] = data_wdata_i[8*b+:8];
      end
    end else if (!err) begin
      rdata = memory[word_index(data_addr_i)];
    end
    if (is_device(data_addr_i) && log_count < LogDepth) begin
      log_time[log_count] = time_i;
      log_addr[log_count] = data_addr_i;
      log_data[log_count] = data_we_i ? data_wdata_i : rdata;
      log_info[log_count] = {err, data_we_i, data_be_i};
      log_count = log_count + 1;
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued = '{0, 0};
      last_due = '{0, 0};
      clock = 0;
      random_state[0] = (seed == 0) ? 32'h1234_5678 : seed;
      random_state[1] = random_state[0] ^ 32'h6a09_e667;
      allow_q <= '0;
      rvalid_q <= '0;
      rdata_q <= '0;
      err_q <= '0;
    end else begin
      logic [31:0] rdata;
      logic err;

      if (instr_req_i && allow_q[0]) begin
        err = is_error(instr_addr_i, 0);
        if (is_device(instr_addr_i)) device_fetches = device_fetches + 1;
        enqueue(0, err ? '0 : memory[word_index(instr_addr_i)], err);
      end
      if (data_req_i && allow_q[1]) begin
        data_access(rdata, err);
        enqueue(1, rdata, err);
      end

      for (int port = 0; port < 2; port++) begin
        if (queued[port] != 0 && queue[port][0].due <= clock + 1) begin
          rvalid_q[port] <= 1'b1;
          rdata_q[port] <= queue[port][0].rdata;
          err_q[port] <= queue[port][0].err;
          for (int i = 0; i < QueueDepth - 1; i++) queue[port][i] = queue[port][i+1];
          queued[port] = queued[port] - 1;
        end else begin
          rvalid_q[port] <= 1'b0;
          rdata_q[port] <= '0;
          err_q[port] <= 1'b0;
        end

        // grant of the next clock
        random_state[port] = xorshift(random_state[port]);
        allow_q[port] <= (random_state[port] % 100) < grant_percent[port];
      end
      clock = clock + 1;
    end
  end

  // the block's rules as the manager of both ports
  int unsigned instr_outstanding;
  int unsigned data_outstanding;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      instr_outstanding <= 0;
      data_outstanding <= 0;
    end else begin
      instr_outstanding <= instr_outstanding + (instr_req_i && instr_gnt_o) - instr_rvalid_o;
      data_outstanding <= data_outstanding + (data_req_i && data_gnt_o) - data_rvalid_o;
    end
  end

  `EP_ASSERT(a_instr_req_held, instr_req_i && !instr_gnt_o |=> instr_req_i && $stable(instr_addr_i), clk_i,
             rst_ni)
  `EP_ASSERT(a_data_req_held,
             data_req_i && !data_gnt_o |=> data_req_i && $stable({data_we_i, data_be_i, data_addr_i, data_wdata_i}),
             clk_i, rst_ni)
  `EP_ASSERT(a_instr_outstanding, instr_outstanding <= 2, clk_i, rst_ni)
  `EP_ASSERT(a_data_outstanding, data_outstanding <= 8, clk_i, rst_ni)
  `EP_ASSERT(a_data_aligned, !data_req_i || data_addr_i[1:0] == 2'b00, clk_i, rst_ni)

endmodule
