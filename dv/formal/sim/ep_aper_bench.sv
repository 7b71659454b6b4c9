module ep_aper_bench
  import ep_common_pkg::*;
  import ep_pkg::*;
  import ep_sched_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic [31:0] pushes_o,
    output logic [31:0] full_o,
    output logic [31:0] skips_o,
    output logic [31:0] returns_o,
    output logic [31:0] wraps_o
);

  logic push_valid;
  desc_index_t push_index;
  logic flush;
  logic aper_enable;
  logic enable;
  logic running;
  logic tick;
  logic [MinorCountW-1:0] minor_count;
  offset_t minor_period;
  offset_t now;
  logic [GapW-1:0] gap_left;
  logic limit_known;
  offset_t limit;
  logic capture_valid;
  snapshot_t capture;
  logic head_take;
  logic head_fly;
  logic head_pop;
  logic head_return;
  logic pick;
  logic push_ready;
  logic head_fetch;
  logic head_go;
  logic offered;
  logic flight;
  logic tracking;

  initial begin
    push_index = '0;
    flush = 1'b0;
    aper_enable = 1'b1;
    enable = 1'b0;
    running = 1'b0;
    tick = 1'b0;
    minor_count = 7'd4;
    minor_period = OffsetW'(4000);
    now = '0;
    gap_left = '0;
    limit_known = 1'b0;
    limit = '0;
    capture = '0;
    pick = 1'b0;
  end

  // host pushes in bursts, so the queue fills and drains
  logic burst;
  logic push_wish;

  initial begin
    burst = 1'b0;
    push_wish = 1'b0;
  end

  // the host refuses a push to a full queue, and every push in reset
  assign push_valid = push_wish && push_ready && rst_ni;

  always @(posedge clk_i) begin
    if ($urandom_range(199) == 0) begin
      burst <= !burst;
    end
    push_wish <= ($urandom_range(burst ? 1 : 7) == 0);
    push_index <= desc_index_t'($urandom);
    flush <= ($urandom_range(399) == 0);
    pick <= ($urandom_range(3) == 0);

    // frame state and the fit check inputs
    if ($urandom_range(999) == 0) begin
      enable <= ($urandom_range(3) != 0);
      aper_enable <= ($urandom_range(7) != 0);
    end
    running <= enable && (running || ($urandom_range(99) == 0));
    tick <= running && ($urandom_range(499) == 0);
    now <= tick ? '0 : now + 1'b1;
    gap_left <= GapW'($urandom_range(200));
    limit_known <= ($urandom_range(7) != 0);
    limit <= now + OffsetW'($urandom_range(2000));
    capture.timing.gap <= GapW'($urandom_range(300, MinGap));
    capture.timing.timeout <= TimeoutW'($urandom_range(200));
    capture.cfg.command1 <= 16'($urandom);
    capture.policy.retries <= RetryCountW'($urandom_range(2));
  end

  // scheduler side of the head handshake, from a random choice each cycle
  logic [4:0] choice;

  initial choice = '0;

  always @(posedge clk_i) begin
    choice <= 5'($urandom);
  end

  assign capture_valid = head_fetch && (choice[1:0] == 2'd0);
  assign head_take = head_go && !offered && !flight && choice[0];
  // an offer to run flies when accepted, any other offer ends at once
  logic offered_run;

  initial offered_run = 1'b0;

  always @(posedge clk_i) begin
    if (head_take) begin
      offered_run <= (u_harness.head_kind == OFFER_RUN);
    end
  end

  assign head_pop = (offered && ((choice == 5'd0) || (!offered_run && (choice inside {[5'd3 : 5'd12]})))) ||
      (flight && (choice inside {5'd1, 5'd2}));
  assign head_fly = offered && offered_run && (choice inside {[5'd3 : 5'd12]});
  assign head_return = flight && (choice == 5'd3);

  ep_aper_formal u_harness (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_valid_i   (push_valid),
      .push_index_i   (push_index),
      .flush_i        (flush),
      .aper_enable_i  (aper_enable),
      .enable_i       (enable),
      .running_i      (running),
      .tick_i         (tick),
      .minor_count_i  (minor_count),
      .minor_period_i (minor_period),
      .now_i          (now),
      .gap_left_i     (gap_left),
      .limit_known_i  (limit_known),
      .limit_i        (limit),
      .capture_valid_i(capture_valid),
      .capture_i      (capture),
      .head_take_i    (head_take),
      .head_fly_i     (head_fly),
      .head_pop_i     (head_pop),
      .head_return_i  (head_return),
      .pick_i         (pick),
      .push_ready_o   (push_ready),
      .head_fetch_o   (head_fetch),
      .head_go_o      (head_go),
      .offered_o      (offered),
      .flight_o       (flight),
      .tracking_o     (tracking)
  );

  // what the run reached
  initial begin
    pushes_o = '0;
    full_o = '0;
    skips_o = '0;
    returns_o = '0;
    wraps_o = '0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (push_valid && push_ready) begin
        pushes_o <= pushes_o + 1;
      end
      if (push_wish && !push_ready) begin
        full_o <= full_o + 1;
      end
      if (head_take && (u_harness.head_kind == OFFER_SKIP)) begin
        skips_o <= skips_o + 1;
      end
      if (head_return) begin
        returns_o <= returns_o + 1;
      end
      if (head_pop && (u_harness.u_aper.head_ptr_q == '1)) begin
        wraps_o <= wraps_o + 1;
      end
    end
  end

endmodule
