module ep_aper_formal
  import ep_pkg::*;
  import ep_sched_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          push_valid_i,
    input  desc_index_t                   push_index_i,
    input  logic                          flush_i,
    input  logic                          aper_enable_i,
    input  logic                          enable_i,
    input  logic                          running_i,
    input  logic                          tick_i,
    input  logic        [MinorCountW-1:0] minor_count_i,
    input  offset_t                       minor_period_i,
    input  offset_t                       now_i,
    input  logic        [       GapW-1:0] gap_left_i,
    input  logic                          limit_known_i,
    input  offset_t                       limit_i,
    input  logic                          capture_valid_i,
    input  snapshot_t                     capture_i,
    input  logic                          head_take_i,
    input  logic                          head_fly_i,
    input  logic                          head_pop_i,
    input  logic                          head_return_i,
    input  logic                          pick_i,
    output logic                          push_ready_o,
    output logic                          head_fetch_o,
    output logic                          head_go_o,
    output logic                          offered_o,
    output logic                          flight_o,
    output logic                          tracking_o
);

  logic [AperCountW-1:0] count;
  desc_index_t head_index;
  offer_e head_kind;
  outcome_e head_outcome;
  snapshot_t head_snap;
  logic head_flushed;
  logic head_fits;
  logic head_pending;

  logic [AperCountW-1:0] count_model;
  logic [AperCountW-1:0] queued_model;
  logic [AperCountW-1:0] ahead;
  desc_index_t tracked_index;
  logic tracked_flushed;
  logic at_head;

  ep_sched_aper u_aper (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_valid_i   (push_valid_i),
      .push_index_i   (push_index_i),
      .push_ready_o   (push_ready_o),
      .flush_i        (flush_i),
      .count_o        (count),
      .aper_enable_i  (aper_enable_i),
      .enable_i       (enable_i),
      .running_i      (running_i),
      .tick_i         (tick_i),
      .minor_count_i  (minor_count_i),
      .minor_period_i (minor_period_i),
      .now_i          (now_i),
      .gap_left_i     (gap_left_i),
      .limit_known_i  (limit_known_i),
      .limit_i        (limit_i),
      .head_fetch_o   (head_fetch_o),
      .head_index_o   (head_index),
      .capture_valid_i(capture_valid_i),
      .capture_i      (capture_i),
      .head_go_o      (head_go_o),
      .head_kind_o    (head_kind),
      .head_outcome_o (head_outcome),
      .head_snap_o    (head_snap),
      .head_flushed_o (head_flushed),
      .head_fits_o    (head_fits),
      .head_pending_o (head_pending),
      .head_take_i    (head_take_i),
      .head_fly_i     (head_fly_i),
      .head_pop_i     (head_pop_i),
      .head_return_i  (head_return_i)
  );

  ep_aper_observer u_observer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_valid_i  (push_valid_i),
      .push_ready_i  (push_ready_o),
      .push_index_i  (push_index_i),
      .flush_i       (flush_i),
      .head_take_i   (head_take_i),
      .head_fly_i    (head_fly_i),
      .head_pop_i    (head_pop_i),
      .head_return_i (head_return_i),
      .head_flushed_i(head_flushed),
      .pick_i        (pick_i),
      .offered_o     (offered_o),
      .flight_o      (flight_o),
      .count_o       (count_model),
      .queued_o      (queued_model),
      .tracking_o    (tracking_o),
      .ahead_o       (ahead),
      .index_o       (tracked_index),
      .flushed_o     (tracked_flushed)
  );

  assign at_head = tracking_o && (ahead == '0);

`ifdef FORMAL

  ep_formal_power u_power (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .powered_o()
  );

  always_comb begin
    if (rst_ni) begin
      assume (!head_take_i || (head_go_o && !offered_o && !flight_o));
      assume (!head_fly_i || offered_o);
      assume (!head_pop_i || offered_o || flight_o);
      assume (!head_return_i || flight_o);
      assume (32'(head_fly_i) + 32'(head_pop_i) + 32'(head_return_i) <= 1);
      assume (!capture_valid_i || head_fetch_o);
    end
  end

  // queue size; flushed entries waiting for their skip still hold a slot
  // but are no longer counted as queued
  aper_count_bound :
  assert property (@(posedge clk_i)
      !rst_ni || ((count_model <= AperCountW'(AperDepth)) && (count <= count_model)));
  aper_status_count :
  assert property (@(posedge clk_i) !rst_ni || (count == queued_model));
  aper_no_pop_empty :
  assert property (@(posedge clk_i) !(rst_ni && head_pop_i) || (count_model != '0));
`ifdef APER_FULL
  // a push is refused only when all 16 places are taken, flushed entries
  // that wait for their skip included (interface specification, aperiodic messages)
  aper_full_refused :
  assert property (@(posedge clk_i)
      !rst_ni || (push_ready_o == (count_model < AperCountW'(AperDepth))));
`endif

  // the followed entry stays queued, comes to the head in push order with
  // its own index, and is skipped exactly when a flush came after its push
  // while it was not accepted
  aper_entry_kept :
  assert property (@(posedge clk_i) !(rst_ni && tracking_o) || (ahead < count_model));
  aper_entry_order :
  assert property (@(posedge clk_i) !(rst_ni && at_head) || (head_index == tracked_index));
  aper_entry_flush :
  assert property (@(posedge clk_i)
      !(rst_ni && at_head) || ((head_flushed == tracked_flushed) &&
                               (!head_take_i || ((head_kind == OFFER_SKIP) == tracked_flushed))));

  aper_full_seen :
  cover property (@(posedge clk_i) rst_ni && !push_ready_o);
  aper_order_seen :
  cover property (@(posedge clk_i) rst_ni && at_head && head_pop_i && (ahead == '0)
      && (count_model > AperCountW'(1)));
  aper_flush_seen :
  cover property (@(posedge clk_i) rst_ni && at_head && head_take_i && tracked_flushed);

  // inductive strengthening on the queue's own state
  logic [$clog2(AperDepth)-1:0] tracked_slot;
  assign tracked_slot = u_aper.head_ptr_q + ahead[$clog2(AperDepth)-1:0];

  aper_wrap_seen :
  cover property (@(posedge clk_i)
      rst_ni && tracking_o && (u_aper.head_ptr_q != '0) && (tracked_slot < u_aper.head_ptr_q));

  aper_head_state :
  assert property (@(posedge clk_i)
      !rst_ni || ((offered_o == (u_aper.head_state_q == HEAD_OFFERED)) &&
                  (flight_o == (u_aper.head_state_q == HEAD_FLIGHT)) &&
                  ((u_aper.head_state_q == HEAD_EMPTY) || (count_model != '0)) &&
                  (count_model == u_aper.count_q)));
  logic outside_clear;
  logic [$clog2(AperDepth)-1:0] distance;

  always_comb begin
    outside_clear = 1'b1;
    for (int unsigned slot = 0; slot < AperDepth; slot++) begin
      distance = ($clog2(AperDepth))'(slot) - u_aper.head_ptr_q;
      if ((AperCountW'(distance) >= u_aper.count_q) && u_aper.flushed_q[slot]) begin
        outside_clear = 1'b0;
      end
    end
  end

  aper_flushed_inside :
  assert property (@(posedge clk_i) !rst_ni || outside_clear);

  aper_tracked_slot :
  assert property (@(posedge clk_i)
      !(rst_ni && tracking_o) || ((u_aper.entries_q[tracked_slot] == tracked_index) &&
                                  (u_aper.flushed_q[tracked_slot] == tracked_flushed)));

`else

  ep_aper_sva u_sva (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_valid_i  (push_valid_i),
      .push_ready_i  (push_ready_o),
      .push_index_i  (push_index_i),
      .flush_i       (flush_i),
      .count_i       (count),
      .occupancy_i   (count_model),
      .queued_i      (queued_model),
      .head_index_i  (head_index),
      .head_kind_i   (head_kind),
      .head_flushed_i(head_flushed),
      .head_take_i   (head_take_i),
      .head_pop_i    (head_pop_i),
      .flight_i      (flight_o)
  );

`endif

endmodule
