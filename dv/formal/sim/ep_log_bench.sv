module ep_log_bench
  import ep_common_pkg::*;
  import ep_pkg::*;
#(
    parameter int unsigned NumSources = 5
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic [31:0] entries_o,
    output logic [31:0] drops_o,
    output logic [31:0] wraps_o,
    output logic [31:0] restarts_o
);

  chip_time_t time_now;
  logic [NumSources-1:0] event_valid;
  event_t [NumSources-1:0] events;
  log_cfg_t cfg;
  logic restart;
  logic rd_write;
  logic [LogIndexW-1:0] rd_index;
  logic clear_overflow;
  logic gnt;
  logic [NumSources-1:0] event_ready;
  logic [LogIndexW-1:0] wr_index;
  logic [LogIndexW-1:0] rd_now;
  logic req;

  initial begin
    time_now = '0;
    event_valid = '0;
    events = '0;
    cfg = '{size_log2: LogSizeW'(MinLogSizeLog2), base: 10'h150};
    restart = 1'b0;
    rd_write = 1'b0;
    rd_index = '0;
    clear_overflow = 1'b0;
  end

  // events held until taken, bursts that fill a small ring, a host that
  // reads now and then, and a rare ring restart with new settings
  logic [7:0] choice;
  logic burst;
  logic [LogIndexW-1:0] unread;

  initial begin
    choice = '0;
    burst  = 1'b0;
  end

  assign unread = (wr_index - rd_now) & LogIndexW'((1 << cfg.size_log2) - 1);

  always @(posedge clk_i) begin
    time_now <= time_now + 1'b1;
    choice   <= 8'($urandom);
    if ($urandom_range(299) == 0) begin
      burst <= !burst;
    end
    for (int i = 0; i < NumSources; i++) begin
      if (!rst_ni || (event_valid[i] && event_ready[i])) begin
        event_valid[i] <= 1'b0;
      end else if (!event_valid[i] && ($urandom_range(burst ? 3 : 60) == 0)) begin
        event_valid[i] <= 1'b1;
        events[i] <= '{
            code: event_e'(8'h01),
            index: desc_index_t'($urandom),
            bus: 1'($urandom_range(1)),
            attempt: AttemptW'($urandom),
            detail: $urandom
        };
      end
    end
    restart <= rst_ni && ($urandom_range(4999) == 0);
    if (restart) begin
      cfg.size_log2 <= LogSizeW'($urandom_range(5, MinLogSizeLog2));
      cfg.base <= 10'($urandom_range(10'h3c0, 10'h150));
    end
    rd_write <= rst_ni && !restart && (unread != '0) && ($urandom_range(burst ? 60 : 8) == 0);
    rd_index <= rd_now + LogIndexW'($urandom_range(unread));
    clear_overflow <= ($urandom_range(999) == 0);
  end

  assign gnt = req && choice[0];

  ep_log_formal #(
      .NumSources(NumSources)
  ) u_harness (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .time_i          (time_now),
      .event_valid_i   (event_valid),
      .event_i         (events),
      .cfg_i           (cfg),
      .restart_i       (restart),
      .rd_write_i      (rd_write),
      .rd_index_i      (rd_index),
      .clear_overflow_i(clear_overflow),
      .gnt_i           (gnt),
      .pick_i          (choice[7]),
      .event_ready_o   (event_ready),
      .wr_index_o      (wr_index),
      .rd_index_o      (rd_now),
      .req_o           (req)
  );

  // what the run reached
  initial begin
    entries_o = '0;
    drops_o = '0;
    wraps_o = '0;
    restarts_o = '0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (u_harness.advanced) begin
        entries_o <= entries_o + 1;
      end
      if (u_harness.advanced && (wr_index == '0)) begin
        wraps_o <= wraps_o + 1;
      end
      if (u_harness.u_log.drop) begin
        drops_o <= drops_o + 1;
      end
      if (restart && req) begin
        restarts_o <= restarts_o + 1;
      end
    end
  end

endmodule
