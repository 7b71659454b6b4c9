`timescale 1ns / 1ps

module tb_formal;

  logic clk;
  logic rst_n;
  logic [63:0] cycle;
  int unsigned reset_left;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    cycle = '0;
    reset_left = 8;
  end

  always begin
    #7.813 clk = 1'b1;
    #7.812 clk = 1'b0;
  end

  // power-up reset, then a short reset now and then in mid-traffic
  always @(posedge clk) begin
    cycle <= cycle + 1'b1;
    if (reset_left != 0) begin
      reset_left <= reset_left - 1;
      rst_n <= 1'b0;
    end else if ($urandom_range(49_999) == 0) begin
      reset_left <= $urandom_range(6, 1);
      rst_n <= 1'b0;
    end else begin
      rst_n <= 1'b1;
    end
  end

  logic [31:0] enc_starts;
  logic [31:0] enc_trips;
  logic [31:0] enc_aborts;
  logic [31:0] enc_held;
  logic [31:0] enc_tick_starts;

  ep_enc_bench u_enc_bench (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .starts_o(enc_starts),
      .trips_o (enc_trips),
      .aborts_o(enc_aborts),
      .held_o(enc_held),
      .tick_starts_o(enc_tick_starts)
  );

  logic [31:0] aper_pushes;
  logic [31:0] aper_full;
  logic [31:0] aper_skips;
  logic [31:0] aper_returns;
  logic [31:0] aper_wraps;

  ep_aper_bench u_aper_bench (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .pushes_o (aper_pushes),
      .full_o   (aper_full),
      .skips_o  (aper_skips),
      .returns_o(aper_returns),
      .wraps_o  (aper_wraps)
  );

  logic [31:0] arb_host_waits;
  logic [31:0] arb_tracked_reads;

  ep_arb_bench u_arb_bench (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .host_waits_o   (arb_host_waits),
      .tracked_reads_o(arb_tracked_reads)
  );

  logic [31:0] retry_ends;
  logic [31:0] retry_last;
  logic [31:0] retry_requeues;
  logic [31:0] retry_aborts;

  ep_retry_bench u_retry_bench (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .ends_o    (retry_ends),
      .retries_o (retry_last),
      .requeues_o(retry_requeues),
      .aborts_o  (retry_aborts)
  );

  logic [31:0] log_entries;
  logic [31:0] log_drops;
  logic [31:0] log_wraps;
  logic [31:0] log_restarts;

  ep_log_bench u_log_bench (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .entries_o (log_entries),
      .drops_o   (log_drops),
      .wraps_o   (log_wraps),
      .restarts_o(log_restarts)
  );

  logic [31:0] buf_messages;
  logic [31:0] buf_commit_flips;
  logic [31:0] buf_lock_flips;
  logic [31:0] buf_swaps;
  logic [31:0] buf_lock_waits;

  rt_buf_bench u_buf_bench (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .messages_o    (buf_messages),
      .commit_flips_o(buf_commit_flips),
      .lock_flips_o  (buf_lock_flips),
      .swaps_o       (buf_swaps),
      .lock_waits_o  (buf_lock_waits)
  );

  logic [31:0] msg_records;
  logic [31:0] msg_stops;
  logic [31:0] msg_drops;
  logic [31:0] msg_shutdown_ends;
  logic [31:0] msg_replies;

  rt_msg_bench u_msg_bench (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .records_o      (msg_records),
      .stops_o        (msg_stops),
      .drops_o        (msg_drops),
      .shutdown_ends_o(msg_shutdown_ends),
      .replies_o      (msg_replies)
  );

endmodule
