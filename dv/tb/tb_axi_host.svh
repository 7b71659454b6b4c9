  // end codes of a transfer
  localparam logic [2:0] HostOkay = 3'd0;
  localparam logic [2:0] HostNotTaken = 3'd1;
  localparam logic [2:0] HostNoResponse = 3'd2;
  localparam logic [2:0] HostUnknown = 3'd3;
  localparam logic [2:0] HostLost = 3'd4;

  typedef enum logic [1:0] {
    HOST_IDLE,
    HOST_ADDRESS,
    HOST_DELAY,
    HOST_RESPONSE
  } host_state_e;

  logic [15:0] host_timeout;
  logic host_reset_drop;

  // write channel
  logic [31:0] host_write_go;
  logic [31:0] host_write_seen;
  logic [31:0] host_write_done;
  logic [7:0] host_write_skew;
  logic host_write_data_second;
  logic [7:0] host_write_delay;
  logic [2:0] host_write_end;
  logic [1:0] host_write_resp;
  chip_time_t host_write_time;

  host_state_e host_write_state;
  int unsigned host_write_waited;
  logic host_aw_pending;
  logic host_w_pending;

  // read channel
  logic [31:0] host_read_go;
  logic [31:0] host_read_seen;
  logic [31:0] host_read_done;
  logic [7:0] host_read_delay;
  logic [2:0] host_read_end;
  logic [1:0] host_read_resp;
  logic [AxiDataW-1:0] host_read_data;

  host_state_e host_read_state;
  int unsigned host_read_waited;

  initial begin
    host_timeout = 16'd4000;
    host_reset_drop = 1'b0;
    host_write_go = '0;
    host_write_seen = '0;
    host_write_done = '0;
    host_write_skew = '0;
    host_write_data_second = 1'b0;
    host_write_delay = '0;
    host_write_end = HostOkay;
    host_write_resp = '0;
    host_write_time = '0;
    host_write_state = HOST_IDLE;
    host_write_waited = 0;
    host_aw_pending = 1'b0;
    host_w_pending = 1'b0;
    host_read_go = '0;
    host_read_seen = '0;
    host_read_done = '0;
    host_read_delay = '0;
    host_read_end = HostOkay;
    host_read_resp = '0;
    host_read_data = '0;
    host_read_state = HOST_IDLE;
    host_read_waited = 0;
  end

  // The python driver raises a transfer's valids after an edge and then
  // moves go. From the next edge on the handshakes are sampled as they stood
  // before the edge and the valids and readies are driven with nonblocking
  // assignments, as the driver would have done. The results and done are set
  // at once, so python resumes at the edge with them in place.
  always @(posedge clk) begin
    if (host_write_go != host_write_seen) begin
      host_write_seen = host_write_go;
      host_write_state = HOST_ADDRESS;
      host_write_waited = 0;
      host_aw_pending = 1'b1;
      host_w_pending = 1'b1;
    end

    case (host_write_state)
      HOST_ADDRESS: begin
        if ((host_aw_pending && ($isunknown(s_axi_awvalid) || (s_axi_awvalid && $isunknown(s_axi_awready))))
            || (host_w_pending && ($isunknown(s_axi_wvalid) || (s_axi_wvalid && $isunknown(s_axi_wready)))))
        begin
          host_write_end = HostUnknown;
          host_write_state = HOST_IDLE;
          host_write_done = host_write_done + 1;
        end else begin
          if (host_aw_pending && s_axi_awvalid && s_axi_awready) begin
            s_axi_awvalid <= 1'b0;
            host_aw_pending = 1'b0;
          end
          if (host_w_pending && s_axi_wvalid && s_axi_wready) begin
            s_axi_wvalid <= 1'b0;
            host_w_pending = 1'b0;
          end
          host_write_waited = host_write_waited + 1;

          // the valid held back by the skew rises once the skew has passed
          if (host_write_waited >= 32'(host_write_skew)) begin
            if (host_write_data_second && host_w_pending) s_axi_wvalid <= 1'b1;
            if (!host_write_data_second && host_aw_pending) s_axi_awvalid <= 1'b1;
          end

          if (host_write_waited > 32'(host_timeout)) begin
            host_write_end = HostNotTaken;
            host_write_state = HOST_IDLE;
            host_write_done = host_write_done + 1;
          end else if (!host_aw_pending && !host_w_pending) begin
            host_write_waited = 0;
            if (host_write_delay == '0) begin
              s_axi_bready <= 1'b1;
              host_write_state = HOST_RESPONSE;
            end else begin
              host_write_state = HOST_DELAY;
            end
          end
        end
      end

      HOST_DELAY: begin
        host_write_waited = host_write_waited + 1;
        if (host_write_waited == 32'(host_write_delay)) begin
          s_axi_bready <= 1'b1;
          host_write_waited = 0;
          host_write_state = HOST_RESPONSE;
        end
      end

      HOST_RESPONSE: begin
        if ($isunknown(s_axi_bvalid) || (s_axi_bvalid && $isunknown(s_axi_bresp)) || $isunknown(chip_time)) begin
          host_write_end = HostUnknown;
          host_write_state = HOST_IDLE;
          host_write_done = host_write_done + 1;
        end else if (s_axi_bvalid) begin
          s_axi_bready <= 1'b0;
          host_write_resp = s_axi_bresp;
          host_write_time = chip_time;
          host_write_end = HostOkay;
          host_write_state = HOST_IDLE;
          host_write_done = host_write_done + 1;
        end else begin
          host_write_waited = host_write_waited + 1;
          if (host_write_waited >= 32'(host_timeout)) begin
            host_write_end = HostNoResponse;
            host_write_state = HOST_IDLE;
            host_write_done = host_write_done + 1;
          end
        end
      end

      default: ;
    endcase
  end

  always @(posedge clk) begin
    if (host_read_go != host_read_seen) begin
      host_read_seen = host_read_go;
      host_read_state = HOST_ADDRESS;
      host_read_waited = 0;
    end

    case (host_read_state)
      HOST_ADDRESS: begin
        if ($isunknown(s_axi_arvalid) || (s_axi_arvalid && $isunknown(s_axi_arready))) begin
          host_read_end = HostUnknown;
          host_read_state = HOST_IDLE;
          host_read_done = host_read_done + 1;
        end else if (s_axi_arvalid && s_axi_arready) begin
          s_axi_arvalid <= 1'b0;
          host_read_waited = 0;
          if (host_read_delay == '0) begin
            s_axi_rready <= 1'b1;
            host_read_state = HOST_RESPONSE;
          end else begin
            host_read_state = HOST_DELAY;
          end
        end else begin
          host_read_waited = host_read_waited + 1;
          if (host_read_waited >= 32'(host_timeout)) begin
            host_read_end = HostNotTaken;
            host_read_state = HOST_IDLE;
            host_read_done = host_read_done + 1;
          end
        end
      end

      HOST_DELAY: begin
        host_read_waited = host_read_waited + 1;
        if (host_read_waited == 32'(host_read_delay)) begin
          s_axi_rready <= 1'b1;
          host_read_waited = 0;
          host_read_state = HOST_RESPONSE;
        end
      end

      HOST_RESPONSE: begin
        if ($isunknown(s_axi_rvalid) || (s_axi_rvalid && $isunknown(s_axi_rresp))) begin
          host_read_end = HostUnknown;
          host_read_state = HOST_IDLE;
          host_read_done = host_read_done + 1;
        end else if (s_axi_rvalid) begin
          s_axi_rready <= 1'b0;
          host_read_resp = s_axi_rresp;
          host_read_data = s_axi_rdata;
          host_read_end = HostOkay;
          host_read_state = HOST_IDLE;
          host_read_done = host_read_done + 1;
        end else begin
          host_read_waited = host_read_waited + 1;
          if (host_read_waited >= 32'(host_timeout)) begin
            host_read_end = HostNoResponse;
            host_read_state = HOST_IDLE;
            host_read_done = host_read_done + 1;
          end
        end
      end

      default: ;
    endcase
  end

  // With host_reset_drop set the valids and readies fall as reset is
  // asserted, as an AXI manager must drive them in reset, and the transfers
  // in progress end as lost.
  always @(negedge rst_n) begin
    if (host_reset_drop) begin
      s_axi_awvalid <= 1'b0;
      s_axi_wvalid <= 1'b0;
      s_axi_bready <= 1'b0;
      s_axi_arvalid <= 1'b0;
      s_axi_rready <= 1'b0;
      if (host_write_state != HOST_IDLE) begin
        host_write_end = HostLost;
        host_write_state = HOST_IDLE;
        host_write_done = host_write_done + 1;
      end
      if (host_read_state != HOST_IDLE) begin
        host_read_end = HostLost;
        host_read_state = HOST_IDLE;
        host_read_done = host_read_done + 1;
      end
    end
  end

  // handshakes of every channel with the cycle of the last one, for tests
  // that drive the port themselves
  logic [31:0] host_aw_taken;
  logic [31:0] host_w_taken;
  logic [31:0] host_ar_taken;
  logic [31:0] host_b_taken;
  logic [31:0] host_r_taken;
  chip_time_t host_aw_cycle;
  chip_time_t host_w_cycle;
  chip_time_t host_ar_cycle;
  chip_time_t host_b_cycle;
  chip_time_t host_r_cycle;
  logic [1:0] host_b_resp;
  logic [1:0] host_r_resp;
  logic [AxiDataW-1:0] host_r_data;

  initial begin
    host_b_resp = '0;
    host_r_resp = '0;
    host_r_data = '0;
    host_aw_taken = '0;
    host_w_taken = '0;
    host_ar_taken = '0;
    host_b_taken = '0;
    host_r_taken = '0;
    host_aw_cycle = '0;
    host_w_cycle = '0;
    host_ar_cycle = '0;
    host_b_cycle = '0;
    host_r_cycle = '0;
  end

  always @(posedge clk) begin
    if (s_axi_awvalid === 1'b1 && s_axi_awready === 1'b1) begin
      host_aw_cycle = chip_time;
      host_aw_taken = host_aw_taken + 1;
    end
    if (s_axi_wvalid === 1'b1 && s_axi_wready === 1'b1) begin
      host_w_cycle = chip_time;
      host_w_taken = host_w_taken + 1;
    end
    if (s_axi_arvalid === 1'b1 && s_axi_arready === 1'b1) begin
      host_ar_cycle = chip_time;
      host_ar_taken = host_ar_taken + 1;
    end
    if (s_axi_bvalid === 1'b1 && s_axi_bready === 1'b1) begin
      host_b_cycle = chip_time;
      host_b_resp = s_axi_bresp;
      host_b_taken = host_b_taken + 1;
    end
    if (s_axi_rvalid === 1'b1 && s_axi_rready === 1'b1) begin
      host_r_cycle = chip_time;
      host_r_resp = s_axi_rresp;
      host_r_data = s_axi_rdata;
      host_r_taken = host_r_taken + 1;
    end
  end
