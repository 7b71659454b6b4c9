`timescale 1ns / 1ps

module tb_ls_data
  import ep_lockstep_pkg::*;
#(
    parameter int unsigned Stagger = 2,
    parameter int unsigned Seed = 1,
    parameter int unsigned Clocks = 20000,
    parameter bit FastSystem = 1'b0,
    parameter int unsigned FixedLatency = 0
);

  localparam int unsigned Words = 16;
  localparam int unsigned DeviceWord = 12;
  localparam int unsigned ErrorWord = 7;
  localparam addr_t DeviceBase = addr_t'(DeviceWord * 4);
  localparam int unsigned MaxLatency = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // core side
  logic core_req = 1'b0;
  logic core_we = 1'b0;
  be_t core_be = '0;
  addr_t core_addr = '0;
  data_t core_wdata = '0;
  logic core_gnt;
  logic core_rvalid;
  data_t core_rdata;
  logic core_err;

  // system side
  logic sys_req;
  logic sys_we;
  be_t sys_be;
  addr_t sys_addr;
  data_t sys_wdata;
  logic sys_gnt = 1'b0;
  logic sys_rvalid = 1'b0;
  data_t sys_rdata = '0;
  logic sys_err = 1'b0;

  // controller side
  region_t regions[NumRegions];
  logic grant_enable = 1'b1;
  logic drop = 1'b0;
  logic halt_req = 1'b0;
  logic checked = 1'b1;
  mismatch_t mismatch = '0;
  logic drain = 1'b0;
  logic drain_start = 1'b0;
  logic flush = 1'b0;
  logic quiet;
  logic device_ckpt_req;
  logic device_load;
  logic highwater;
  logic device_store;
  logic parity_error;
  logic drain_done;
  logic drain_error;
  addr_t drain_error_addr;
  logic full;
  logic empty;
  logic [StoreCountW-1:0] count;

  // between the two units
  logic push;
  store_entry_t push_entry;
  logic lookup;
  word_addr_t lookup_addr;
  logic forward_pop;
  be_t forward_mask;
  data_t forward_data;
  logic drain_req;
  store_entry_t drain_entry;
  logic drain_gnt;
  logic drain_rvalid;
  logic drain_err;

  always_comb begin
    for (int r = 0; r < NumRegions; r++) begin
      regions[r] = '0;
    end
    regions[1].base = DeviceBase;
    regions[1].mask = 32'hffff_fffc;
  end

  ep_lockstep_data #(
      .Stagger(Stagger)
  ) u_data (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .core_req_i       (core_req),
      .core_we_i        (core_we),
      .core_be_i        (core_be),
      .core_addr_i      (core_addr),
      .core_wdata_i     (core_wdata),
      .core_gnt_o       (core_gnt),
      .core_rvalid_o    (core_rvalid),
      .core_rdata_o     (core_rdata),
      .core_err_o       (core_err),
      .sys_req_o        (sys_req),
      .sys_we_o         (sys_we),
      .sys_be_o         (sys_be),
      .sys_addr_o       (sys_addr),
      .sys_wdata_o      (sys_wdata),
      .sys_gnt_i        (sys_gnt),
      .sys_rvalid_i     (sys_rvalid),
      .sys_rdata_i      (sys_rdata),
      .sys_err_i        (sys_err),
      .regions_i        (regions),
      .grant_enable_i   (grant_enable),
      .drop_i           (drop),
      .halt_req_i       (halt_req),
      .checked_i        (checked),
      .mismatch_i       (mismatch),
      .quiet_o          (quiet),
      .device_ckpt_req_o(device_ckpt_req),
      .device_load_o    (device_load),
      .push_o           (push),
      .push_entry_o     (push_entry),
      .full_i           (full),
      .empty_i          (empty),
      .lookup_o         (lookup),
      .lookup_addr_o    (lookup_addr),
      .forward_pop_o    (forward_pop),
      .forward_mask_i   (forward_mask),
      .forward_data_i   (forward_data),
      .drain_i          (drain),
      .drain_req_i      (drain_req),
      .drain_entry_i    (drain_entry),
      .drain_gnt_o      (drain_gnt),
      .drain_rvalid_o   (drain_rvalid),
      .drain_err_o      (drain_err)
  );

  ep_lockstep_store u_store (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .push_i            (push),
      .push_entry_i      (push_entry),
      .lookup_i          (lookup),
      .lookup_addr_i     (lookup_addr),
      .forward_pop_i     (forward_pop),
      .forward_mask_o    (forward_mask),
      .forward_data_o    (forward_data),
      .full_o            (full),
      .empty_o           (empty),
      .count_o           (count),
      .highwater_o       (highwater),
      .device_o          (device_store),
      .parity_error_o    (parity_error),
      .drain_start_i     (drain_start),
      .drain_req_o       (drain_req),
      .drain_entry_o     (drain_entry),
      .drain_gnt_i       (drain_gnt),
      .drain_rvalid_i    (drain_rvalid),
      .drain_err_i       (drain_err),
      .drain_done_o      (drain_done),
      .drain_error_o     (drain_error),
      .drain_error_addr_o(drain_error_addr),
      .flush_i           (flush)
  );

  // memory and the core's own view of it
  data_t memory[Words];
  data_t view[Words];
  int unsigned device_reads;
  int unsigned device_writes;
  int unsigned errors;
  int unsigned checks;
  int unsigned clock_count;
  int unsigned cycle = 0;
  logic granted;
  logic load_issue_due = 1'b0;
  logic load_answer_due = 1'b0;
  logic store_answer_due = 1'b0;
  word_addr_t load_issue_word;
  int unsigned drain_begin;
  int unsigned drain_entries;
  logic drop_seen = 1'b0;
  int unsigned parity_wait;
  int unsigned parity_faults;
  int unsigned seed;
  int unsigned full_clocks;
  int unsigned highwater_clocks;
  logic lazy_halt;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic data_t merge_bytes(data_t old, data_t wdata, be_t be);
    data_t result;
    result = old;
    for (int b = 0; b < BeW; b++) begin
      if (be[b]) result[b*8+:8] = wdata[b*8+:8];
    end
    return result;
  endfunction

  // one write a clock, with latency + 1 - DrainOutstanding idle clocks after
  // every DrainOutstanding writes when the latency is DrainOutstanding or more
  function automatic int unsigned drain_limit(int unsigned entries);
    int unsigned latency;
    int unsigned idle;
    latency = (FixedLatency != 0) ? FixedLatency : 1;
    idle = 0;
    if (entries != 0 && latency >= DrainOutstanding) begin
      idle = (entries - 1) / DrainOutstanding * (latency + 1 - DrainOutstanding);
    end
    return entries + idle + latency + 2;
  endfunction

  task automatic fail(string what);
    errors++;
    $display("tb_ls_data: clock %0d: %s", clock_count, what);
  endtask

  // system port model: in order, grants at random, answers within MaxLatency
  typedef struct {
    logic we;
    be_t be;
    int unsigned word;
    data_t wdata;
    int unsigned ready;
  } sys_op_t;

  sys_op_t sys_queue[$];
  int unsigned drain_error_words[$];

  // core model: expected responses in order
  typedef struct {
    logic  load;
    logic  err;
    data_t rdata;
  } expect_t;

  expect_t expected[$];
  int unsigned present_clock;
  logic device_presented;

  // checkpoint and rollback sequencing
  typedef enum int {
    RUN,
    HALT,
    DRAIN,
    QUIESCE,
    PARITY
  } mode_e;

  mode_e mode = RUN;
  int unsigned drained_stores;
  int unsigned merges_seen;
  int unsigned forwards_seen;
  int unsigned device_loads_seen;
  int unsigned checkpoints;
  int unsigned rollbacks;
  data_t drain_image[Words];

  initial begin
    seed = Seed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int w = 0; w < Words; w++) begin
      memory[w] = $urandom;
      view[w]   = memory[w];
    end
    errors = 0;
    checks = 0;
    clock_count = 0;
    device_presented = 1'b0;
    parity_faults = 0;
    full_clocks = 0;
    highwater_clocks = 0;
    lazy_halt = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (clock_count = 0; clock_count < Clocks; clock_count++) begin
      @(negedge clk);

      // system inputs for this clock
      sys_gnt = sys_req && (FastSystem || $urandom_range(3) != 0);
      sys_rvalid = 1'b0;
      sys_err = 1'b0;
      sys_rdata = $urandom;
      if (sys_queue.size() != 0 && sys_queue[0].ready <= cycle) begin
        sys_op_t op;
        op = sys_queue.pop_front();
        sys_rvalid = 1'b1;
        if (op.word == ErrorWord) begin
          sys_err   = 1'b1;
          sys_rdata = 32'hbad0_0000 | op.word;
          if (op.we) drain_error_words.push_back(op.word);
        end else if (op.we) begin
          memory[op.word] = merge_bytes(memory[op.word], op.wdata, op.be);
          if (op.word == DeviceWord) device_writes++;
        end else begin
          sys_rdata = memory[op.word];
          if (op.word == DeviceWord) device_reads++;
        end
      end
      #1;

      // system side observation
      if (sys_req && sys_gnt) begin
        sys_op_t op;
        op.we = sys_we;
        op.be = sys_be;
        op.word = sys_addr[31:2];
        op.wdata = sys_wdata;
        op.ready = cycle + 1 + (FastSystem ? 0 : $urandom_range(MaxLatency - 1));
        if (FixedLatency != 0) op.ready = cycle + FixedLatency;
        if (sys_queue.size() != 0 && op.ready < sys_queue[$].ready) op.ready = sys_queue[$].ready;
        if (op.we && !drain) fail("system write outside a drain");
        if (sys_addr[1:0] != 2'b00) fail("system address not word aligned");
        sys_queue.push_back(op);
      end
      if (sys_queue.size() > (drain ? DrainOutstanding : MaxOutstanding)) begin
        fail($sformatf("%0d system requests outstanding", sys_queue.size()));
      end

      // added latencies
      if (load_issue_due && !(sys_req && !sys_we && sys_addr[31:2] == load_issue_word)) begin
        fail("load not on the system port in the clock after its grant");
      end
      if (load_answer_due && !core_rvalid) fail("load response not in the clock after the system's");
      if (store_answer_due && !core_rvalid) fail("store not answered in the clock after its grant");

      // core responses
      if (core_rvalid) begin
        if (drop && drop_seen) fail("response passed during a rollback");
        if (expected.size() == 0) begin
          fail("response with nothing outstanding");
        end else begin
          expect_t want;
          want = expected.pop_front();
          checks++;
          if (core_err !== want.err) fail($sformatf("err %0b, expected %0b", core_err, want.err));
          if (want.load && core_rdata !== want.rdata) begin
            fail($sformatf("load data %08x, expected %08x", core_rdata, want.rdata));
          end
        end
      end

      // core grant
      granted = core_req && core_gnt;
      load_issue_due = granted && !core_we;
      load_issue_word = core_addr[31:2];
      store_answer_due = granted && core_we && expected.size() == 0 && !drop;
      load_answer_due = sys_rvalid && !drain && !drop;
      if (granted) begin
        expect_t want;
        int unsigned word;
        word = core_addr[31:2];
        want.load = !core_we;
        want.err = !core_we && (word == ErrorWord);
        want.rdata = want.err ? (32'hbad0_0000 | word) : view[word];
        if (core_we) begin
          view[word] = merge_bytes(view[word], core_wdata, core_be);
        end
        if (!core_we && word == DeviceWord) begin
          device_loads_seen++;
          if (cycle - present_clock < Stagger + CompareLatency) begin
            fail("device load granted before its verdict");
          end
          if (!empty) fail("device load granted with stores buffered");
        end
        if (lookup && forward_mask != '0) forwards_seen++;
        expected.push_back(want);
      end

      drop_seen = drop;
      @(posedge clk);
      #1;

      // the core withdraws what waits at a halt or a rollback
      if (granted || halt_req || mode == QUIESCE) core_req = 1'b0;

      // a new request, at most two outstanding
      if (!core_req && mode == RUN && expected.size() < MaxOutstanding && $urandom_range(
              3
          ) != 0) begin
        int unsigned word;
        int unsigned pick;
        pick = $urandom_range(99);
        word = (pick < 5) ? DeviceWord : (pick < 8) ? ErrorWord : $urandom_range(3);
        core_req = 1'b1;
        core_we = 1'($urandom_range(1));
        core_be = be_t'($urandom_range(1, 15));
        core_addr = {word[29:0], 2'($urandom)};
        core_wdata = $urandom;
        present_clock = cycle;
      end

      // occasional mismatch report while a device load waits
      mismatch = '0;
      if (core_req && !core_we && core_addr[31:2] == DeviceWord && $urandom_range(15) == 0) begin
        mismatch.valid = 1'b1;
        present_clock  = cycle + 1;
      end
      #1;

      // controller
      drain_start = 1'b0;
      flush = 1'b0;
      if (drain_error) begin
        if (drain_error_words.size() == 0) fail("drain error not given by the system");
        else if (drain_error_addr != addr_t'(drain_error_words.pop_front() * 4)) begin
          fail("drain error address");
        end
      end
      case (mode)
        RUN: begin
          if (full) full_clocks++;
          if (highwater) highwater_clocks++;
          if ((highwater && !lazy_halt) || full || device_store || device_ckpt_req ||
              $urandom_range(
                  199
              ) == 0) begin
            halt_req = 1'b1;
            mode = HALT;
          end else if ($urandom_range(499) == 0) begin
            grant_enable = 1'b0;
            drop = 1'b1;
            mode = QUIESCE;
          end
        end
        HALT: begin
          if (!core_req && expected.size() == 0 && quiet && count != 0 && $urandom_range(
                  15
              ) == 0) begin
            u_store.entry_q[count-1].data[5] = !u_store.entry_q[count-1].data[5];
            parity_wait = 0;
            mode = PARITY;
          end else if (!core_req && expected.size() == 0 && quiet) begin
            if (parity_error) fail("parity error without a fault");
            for (int w = 0; w < Words; w++) drain_image[w] = view[w];
            drain = 1'b1;
            drain_start = 1'b1;
            drain_begin = cycle;
            drain_entries = count;
            mode = DRAIN;
          end
        end
        DRAIN: begin
          if (drain_done) begin
            if (FastSystem && cycle - drain_begin > drain_limit(drain_entries)) begin
              fail($sformatf("drain of %0d took %0d clocks", drain_entries, cycle - drain_begin));
            end
            if (!empty || count != 0) fail("buffer not empty after the drain");
            for (int w = 0; w < Words; w++) begin
              if (w != ErrorWord && memory[w] !== drain_image[w]) begin
                fail($sformatf(
                     "word %0d is %08x after the drain, expected %08x", w, memory[w], drain_image[w]
                     ));
              end
              view[w] = memory[w];
            end
            drain = 1'b0;
            halt_req = 1'b0;
            checkpoints++;
            lazy_halt = ($urandom_range(3) == 0);
            mode = RUN;
          end
        end
        QUIESCE: begin
          if (quiet && sys_queue.size() == 0) begin
            flush = 1'b1;
            expected.delete();
            for (int w = 0; w < Words; w++) view[w] = memory[w];
            drop = 1'b0;
            grant_enable = 1'b1;
            rollbacks++;
            mode = RUN;
          end
        end
        PARITY: begin
          parity_wait++;
          if (parity_error) begin
            flush = 1'b1;
            for (int w = 0; w < Words; w++) view[w] = memory[w];
            halt_req = 1'b0;
            parity_faults++;
            mode = RUN;
          end else if (parity_wait > 2) begin
            fail("injected parity fault not reported");
            flush = 1'b1;
            for (int w = 0; w < Words; w++) view[w] = memory[w];
            halt_req = 1'b0;
            mode = RUN;
          end
        end
        default: ;
      endcase
    end

    $display("tb_ls_data: Stagger %0d, %0d responses checked, %0d checkpoints, %0d rollbacks",
             Stagger, checks, checkpoints, rollbacks);
    $display("tb_ls_data: %0d device loads, %0d device reads, %0d device writes, %0d forwarded",
             device_loads_seen, device_reads, device_writes, forwards_seen);
    $display("tb_ls_data: %0d parity faults caught, %0d clocks at the mark, %0d full",
             parity_faults, highwater_clocks, full_clocks);
    if (device_reads != device_loads_seen) fail("device reads differ from device loads granted");
    if (checks < Clocks / 10 || parity_faults == 0 || checkpoints == 0 || rollbacks == 0 || device_loads_seen == 0) begin
      fail("too little traffic");
    end
    if (errors == 0) $display("tb_ls_data: 1 passed, 0 failed");
    else $display("tb_ls_data: 0 passed, 1 failed (%0d errors)", errors);
    if (errors != 0) $error("tb_ls_data failed");
    $finish;
  end

endmodule
