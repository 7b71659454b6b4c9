module tb_ls_fetch;
  import ep_lockstep_pkg::*;

  localparam int unsigned Requests = 3000;
  localparam logic [31:0] DeviceBase = 32'h4000_0000;

  logic    clk = 1'b0;
  logic    rst_n = 1'b0;
  logic    core_req = 1'b0;
  addr_t   core_addr = '0;
  logic    core_gnt;
  logic    core_rvalid;
  data_t   core_rdata;
  logic    core_err;
  logic    sys_req;
  addr_t   sys_addr;
  logic    sys_gnt;
  logic    sys_rvalid = 1'b0;
  data_t   sys_rdata = '0;
  logic    sys_err = 1'b0;
  region_t regions             [NumRegions];
  logic    grant_enable = 1'b1;
  logic    drop = 1'b0;
  logic    quiet;

  ep_lockstep_fetch dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .core_req_i    (core_req),
      .core_addr_i   (core_addr),
      .core_gnt_o    (core_gnt),
      .core_rvalid_o (core_rvalid),
      .core_rdata_o  (core_rdata),
      .core_err_o    (core_err),
      .sys_req_o     (sys_req),
      .sys_addr_o    (sys_addr),
      .sys_gnt_i     (sys_gnt),
      .sys_rvalid_i  (sys_rvalid),
      .sys_rdata_i   (sys_rdata),
      .sys_err_i     (sys_err),
      .regions_i     (regions),
      .grant_enable_i(grant_enable),
      .drop_i        (drop),
      .quiet_o       (quiet)
  );

  always #5 clk = !clk;

  function automatic data_t word_at(addr_t addr);
    return addr ^ 32'h5a5a_0f0f;
  endfunction

  function automatic logic error_at(addr_t addr);
    return addr[7:2] == 6'h3f;
  endfunction

  // system: grants at random, answers in order after a random delay
  int    sys_busy_for = 0;
  addr_t sys_queue[$];
  int    sys_delay[$];
  logic  sys_gnt_draw = 1'b0;

  assign sys_gnt = sys_req && sys_gnt_draw;

  always @(posedge clk) begin
    if (sys_req && sys_gnt) begin
      sys_queue.push_back(sys_addr);
      sys_delay.push_back($urandom_range(3));
    end
    foreach (sys_delay[i]) if (sys_delay[i] > 0) sys_delay[i]--;
  end

  always @(negedge clk) begin
    sys_gnt_draw <= $urandom_range(3) != 0;
    sys_rvalid <= 1'b0;
    sys_rdata  <= 'x;
    sys_err    <= 1'bx;
    if (sys_queue.size() > 0 && sys_delay[0] == 0) begin
      sys_rvalid <= 1'b1;
      sys_rdata  <= word_at(sys_queue[0]);
      sys_err    <= error_at(sys_queue[0]);
      void'(sys_queue.pop_front());
      void'(sys_delay.pop_front());
    end
  end

  // core: at most two outstanding, request held until its grant
  addr_t expected[$];
  int    outstanding = 0;
  int    issued = 0;
  int    answered = 0;
  int    refused = 0;
  int    dropped = 0;
  int    errors = 0;
  int    grant_clock = -10;
  int    clock_count = 0;

  function automatic logic is_device(addr_t addr);
    return addr[31:28] == DeviceBase[31:28];
  endfunction

  always @(posedge clk) begin
    clock_count++;
    if (rst_n) begin
      // a fetch reaches the system the clock after an empty slice takes it
      if (clock_count == grant_clock + 1 && !is_device(expected[$]) && !sys_req) begin
        $error("granted fetch not on the system port");
        errors++;
      end
      if (core_rvalid) begin
        if (expected.size() == 0) begin
          $error("response with nothing outstanding");
          errors++;
        end else begin
          automatic addr_t addr = expected.pop_front();
          automatic logic  device = is_device(addr);
          if (device ? (!core_err || core_rdata != '0) : (core_rdata != word_at(
                  addr
              ) || core_err != error_at(
                  addr
              ))) begin
            $error("fetch %h answered %h err %b", addr, core_rdata, core_err);
            errors++;
          end
          refused += device;
          answered++;
        end
      end else if (drop && dut.answer) begin
        void'(expected.pop_front());
        dropped++;
      end
      if (core_req && core_gnt) begin
        expected.push_back(core_addr);
        grant_clock = clock_count;
        issued++;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (core_req && !core_gnt) begin
        // held
      end else if (core_req && core_gnt) begin
        core_req <= 1'b0;
      end
      if (!(core_req && !core_gnt) && issued < Requests &&
          expected.size() + (core_req && core_gnt) < MaxOutstanding && $urandom_range(
              2
          ) != 0) begin
        core_req <= 1'b1;
        core_addr <= $urandom_range(
            7
        ) == 0 ? DeviceBase | ($urandom() & 32'hfc) : ($urandom() & 32'h0fff_fffc);
      end
      grant_enable <= $urandom_range(15) != 0;
      drop <= (issued > Requests / 2) && (issued < Requests / 2 + 40);
    end
  end

  initial begin
    regions[0] = '{base: DeviceBase, mask: 32'hf000_0000};
    for (int r = 1; r < NumRegions; r++) regions[r] = '{base: '0, mask: '0};
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    wait (issued == Requests);
    repeat (20) @(posedge clk);
    if (!quiet || expected.size() != 0) begin
      $error("not quiet at the end");
      errors++;
    end
    $display("fetches %0d, answered %0d, refused %0d, dropped %0d, errors %0d", issued, answered,
             refused, dropped, errors);
    if (errors != 0 || answered + dropped != issued || refused == 0 || dropped == 0)
      $fatal(1, "FAILED");
    $display("PASSED");
    $finish;
  end

endmodule
