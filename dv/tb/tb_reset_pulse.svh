  // a reset of reset_pulse_clocks clocks from the first edge, after
  // reset_pulse_after handshakes, at which the host's read or write waits for
  // its ready; reset_pulse_release is the clock in which rst_ni rises
  logic [31:0] reset_pulse_go;
  logic [31:0] reset_pulse_done;
  logic reset_pulse_write;
  int unsigned reset_pulse_after;
  int unsigned reset_pulse_clocks;
  chip_time_t reset_pulse_release;

  initial begin
    reset_pulse_go = '0;
    reset_pulse_done = '0;
    reset_pulse_write = 1'b0;
    reset_pulse_after = 0;
    reset_pulse_clocks = 2;
    reset_pulse_release = '0;
  end

  always @(reset_pulse_go) begin
    if (reset_pulse_go != reset_pulse_done) begin
      if (reset_pulse_write) begin
        repeat (reset_pulse_after) @(posedge clk iff (s_axi_awvalid && s_axi_awready));
        @(posedge clk iff (s_axi_awvalid && s_axi_wvalid && !s_axi_awready && !s_axi_wready));
      end else begin
        repeat (reset_pulse_after) @(posedge clk iff (s_axi_arvalid && s_axi_arready));
        @(posedge clk iff (s_axi_arvalid && !s_axi_arready));
      end
      rst_n <= 1'b0;
      repeat (reset_pulse_clocks) @(posedge clk);
      rst_n <= 1'b1;
      reset_pulse_release = chip_time + 1;
      reset_pulse_done = reset_pulse_go;
    end
  end
