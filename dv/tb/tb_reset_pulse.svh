  // a reset of reset_pulse_clocks clocks from the first edge, after
  // reset_pulse_after handshakes, at which the host's read or write waits for
  // its ready; reset_pulse_release is the clock in which rst_ni rises
  typedef enum logic [1:0] {
    PULSE_IDLE,
    PULSE_COUNT,
    PULSE_WAIT,
    PULSE_LOW
  } reset_pulse_state_e;

  logic [31:0] reset_pulse_go;
  logic [31:0] reset_pulse_done;
  logic reset_pulse_write;
  int unsigned reset_pulse_after;
  int unsigned reset_pulse_clocks;
  chip_time_t reset_pulse_release;

  reset_pulse_state_e reset_pulse_state;
  logic [31:0] reset_pulse_seen;
  int unsigned reset_pulse_count;

  initial begin
    reset_pulse_go = '0;
    reset_pulse_done = '0;
    reset_pulse_write = 1'b0;
    reset_pulse_after = 0;
    reset_pulse_clocks = 2;
    reset_pulse_release = '0;
    reset_pulse_state = PULSE_IDLE;
    reset_pulse_seen = '0;
    reset_pulse_count = 0;
  end

  // Keep this a clocked process with no wait inside. Verilator 5.052 commits
  // the nonblocking assignments of a process with waits only on the events
  // it first waits for, so a pulse written with waits never reached rst_n.
  always @(posedge clk) begin
    if (reset_pulse_state == PULSE_IDLE && reset_pulse_go != reset_pulse_seen) begin
      reset_pulse_seen = reset_pulse_go;
      reset_pulse_count = 0;
      reset_pulse_state = reset_pulse_after == 0 ? PULSE_WAIT : PULSE_COUNT;
    end

    // the access to cut waits from the edge after the last handshake counted
    if (reset_pulse_state == PULSE_COUNT) begin
      if (reset_pulse_write ? (s_axi_awvalid && s_axi_awready) : (s_axi_arvalid && s_axi_arready)) begin
        reset_pulse_count = reset_pulse_count + 1;
        if (reset_pulse_count == reset_pulse_after) reset_pulse_state = PULSE_WAIT;
      end
    end else if (reset_pulse_state == PULSE_WAIT) begin
      if (reset_pulse_write ? (s_axi_awvalid && s_axi_wvalid && !s_axi_awready && !s_axi_wready)
                            : (s_axi_arvalid && !s_axi_arready)) begin
        rst_n <= 1'b0;
        reset_pulse_count = 0;
        reset_pulse_state = PULSE_LOW;
      end
    end else if (reset_pulse_state == PULSE_LOW) begin
      reset_pulse_count = reset_pulse_count + 1;
      if (reset_pulse_count >= reset_pulse_clocks) begin
        rst_n <= 1'b1;
        reset_pulse_release = chip_time + 1;
        reset_pulse_done = reset_pulse_go;
        reset_pulse_state = PULSE_IDLE;
      end
    end
  end
