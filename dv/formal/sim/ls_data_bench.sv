module ls_data_bench
  import ep_lockstep_pkg::*;
#(
    parameter int unsigned Stagger = StaggerDefault
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic [31:0] drains_o,
    output logic [31:0] merges_o,
    output logic [31:0] watched_o,
    output logic [31:0] forwards_o,
    output logic [31:0] device_loads_o,
    output logic [31:0] full_o
);

  // eight normal words and two device words, so stores meet loads and merge
  localparam logic [31:0] DeviceBase = 32'h0000_1000;
  localparam int unsigned Words = 10;

  typedef enum logic [1:0] {
    BENCH_RUN,
    BENCH_HALT,
    BENCH_DRAIN,
    BENCH_ROLLBACK
  } bench_e;

  logic       core_req;
  logic       core_we;
  be_t        core_be;
  addr_t      core_addr;
  data_t      core_wdata;
  logic       sys_gnt;
  logic       sys_rvalid;
  data_t      sys_rdata;
  logic       sys_err;
  region_t    regions[NumRegions];
  logic       grant_enable;
  logic       drop;
  logic       halt_req;
  logic       checked;
  mismatch_t  mismatch;
  logic       drain_start;
  logic       drain;
  logic       flush;
  logic       pick;
  word_addr_t watch_addr;
  logic       core_gnt;
  logic       core_rvalid;
  logic       sys_req;
  logic       sys_we;
  logic       quiet;
  logic       drain_done;

  bench_e     state;
  int         outstanding;
  int         flush_left;
  logic       tail;
  logic       taken;
  logic       done_seen;

  // what the last edge took
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding <= 0;
      taken <= 1'b0;
      done_seen <= 1'b0;
    end else begin
      outstanding <= outstanding + int'(sys_req && sys_gnt) - int'(sys_rvalid);
      taken <= core_req && core_gnt;
      done_seen <= drain_done;
    end
  end

  function automatic addr_t word_address(input int unsigned word);
    return (word < 8) ? addr_t'(32'h100 + 4 * word) : DeviceBase + addr_t'(4 * (word - 8));
  endfunction

  initial begin
    core_req = 1'b0;
    core_we = 1'b0;
    core_be = '0;
    core_addr = '0;
    core_wdata = '0;
    sys_gnt = 1'b0;
    sys_rvalid = 1'b0;
    sys_rdata = '0;
    sys_err = 1'b0;
    for (int r = 0; r < NumRegions; r++) begin
      regions[r] = '0;
    end
    regions[1].base = DeviceBase;
    regions[1].mask = 32'hffff_ff00;
    grant_enable = 1'b0;
    drop = 1'b0;
    halt_req = 1'b0;
    checked = 1'b0;
    mismatch = '0;
    drain_start = 1'b0;
    drain = 1'b0;
    flush = 1'b1;
    pick = 1'b0;
    watch_addr = word_addr_t'(word_address($urandom_range(7)) >> 2);
    state = BENCH_RUN;
    flush_left = 0;
    tail = 1'b0;
  end

  // inputs change between clock edges, as the checkpoint controller, the
  // core and the system would drive them in the phase the bench is in
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      state <= BENCH_RUN;
      grant_enable <= 1'b0;
      drop <= 1'b0;
      drain <= 1'b0;
      drain_start <= 1'b0;
      flush <= 1'b1;
      core_req <= 1'b0;
      sys_rvalid <= 1'b0;
      sys_gnt <= 1'b0;
      tail = 1'b0;
    end else begin
      // system port: grants at random, answers in order
      sys_gnt <= ($urandom_range(3) != 0);
      sys_rvalid <= (outstanding != 0) && ($urandom_range(2) != 0);
      sys_rdata <= $urandom;
      sys_err <= ($urandom_range(31) == 0);

      // core A: any request to the few words, dropped while halted
      if (!core_req || taken || ($urandom_range(3) == 0)) begin
        core_req <= (state == BENCH_RUN) && ($urandom_range(2) != 0);
        core_we <= 1'($urandom_range(1));
        core_be <= be_t'($urandom_range(15, 1));
        core_addr <= word_address($urandom_range(Words - 1)) | addr_t'($urandom_range(3));
        core_wdata <= $urandom;
      end
      halt_req <= (state != BENCH_RUN) || ($urandom_range(15) == 0);
      checked <= ($urandom_range(7) != 0);
      mismatch.valid <= ($urandom_range(99) == 0);
      pick <= ($urandom_range(3) == 0);

      drain_start <= 1'b0;
      flush <= 1'b0;
      unique case (state)
        BENCH_RUN: begin
          grant_enable <= 1'b1;
          drop <= 1'b0;
          if ($urandom_range(119) == 0) begin
            state <= BENCH_HALT;
          end else if ($urandom_range(149) == 0) begin
            state <= BENCH_ROLLBACK;
            grant_enable <= 1'b0;
            drop <= 1'b1;
          end
        end
        BENCH_HALT: begin
          core_req <= 1'b0;
          if (quiet && !core_req) begin
            state <= BENCH_DRAIN;
            drain_start <= 1'b1;
            drain <= 1'b1;
          end
        end
        BENCH_DRAIN: begin
          core_req <= 1'b0;
          if (tail) begin
            tail = 1'b0;
            drain <= 1'b0;
            state <= BENCH_RUN;
          end else if (done_seen) begin
            if ($urandom_range(1) == 0) begin
              tail = 1'b1;
            end else begin
              drain <= 1'b0;
              state <= BENCH_RUN;
            end
          end
        end
        default: begin
          core_req <= 1'b0;
          if (flush_left != 0) begin
            flush_left--;
            flush <= 1'b1;
            if (flush_left == 0) begin
              state <= BENCH_RUN;
            end
          end else if (quiet) begin
            flush_left = $urandom_range(2, 1);
            drop <= 1'b0;
          end
        end
      endcase
    end
  end

  ls_data_formal #(
      .Stagger(Stagger)
  ) u_harness (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .core_req_i    (core_req),
      .core_we_i     (core_we),
      .core_be_i     (core_be),
      .core_addr_i   (core_addr),
      .core_wdata_i  (core_wdata),
      .sys_gnt_i     (sys_gnt),
      .sys_rvalid_i  (sys_rvalid),
      .sys_rdata_i   (sys_rdata),
      .sys_err_i     (sys_err),
      .regions_i     (regions),
      .grant_enable_i(grant_enable),
      .drop_i        (drop),
      .halt_req_i    (halt_req),
      .checked_i     (checked),
      .mismatch_i    (mismatch),
      .drain_start_i (drain_start),
      .drain_i       (drain),
      .flush_i       (flush),
      .pick_i        (pick),
      .watch_addr_i  (watch_addr),
      .core_gnt_o    (core_gnt),
      .core_rvalid_o (core_rvalid),
      .sys_req_o     (sys_req),
      .sys_we_o      (sys_we),
      .quiet_o       (quiet),
      .drain_done_o  (drain_done)
  );

  // what the run reached
  initial begin
    drains_o = '0;
    merges_o = '0;
    watched_o = '0;
    forwards_o = '0;
    device_loads_o = '0;
    full_o = '0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (drain_done) begin
        drains_o <= drains_o + 1;
      end
      if (u_harness.merge_seen) begin
        merges_o <= merges_o + 1;
      end
      if (u_harness.watched_checked) begin
        watched_o <= watched_o + 1;
      end
      if (u_harness.mixed_seen) begin
        forwards_o <= forwards_o + 1;
      end
      if (u_harness.device_seen) begin
        device_loads_o <= device_loads_o + 1;
      end
      if (u_harness.u_store.full_o) begin
        full_o <= full_o + 1;
      end
    end
  end

endmodule
