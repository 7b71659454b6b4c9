module ep_aper_formal
  import ep_common_pkg::*;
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

  logic [AperPlaceW-1:0] count_model;
  logic [AperCountW-1:0] queued_model;
  logic [AperPlaceW-1:0] owed_model;
  logic [AperPlaceW-1:0] ahead;
  logic flushed_clear_q;
  logic flushed_full_q;
  logic offered_run_q;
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
      .head_kind_i   (head_kind),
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
  assign owed_model = count_model - AperPlaceW'(queued_model);

  // a flush with no skip end owed from an earlier one, a flush of a full
  // queue, and whether the head was offered to run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushed_clear_q <= 1'b0;
      flushed_full_q  <= 1'b0;
      offered_run_q   <= 1'b0;
    end else begin
      if (head_take_i) begin
        offered_run_q <= (head_kind == OFFER_RUN);
      end
      flushed_clear_q <= flush_i && (owed_model == '0);
      flushed_full_q  <= flush_i && (queued_model == AperCountW'(AperDepth));
    end
  end

`ifdef FORMAL

  ep_formal_power u_power (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .powered_o()
  );

  always_comb begin
    if (rst_ni) begin
      assume (!head_take_i || (head_go_o && !offered_o && !flight_o));
      assume (!head_fly_i || (offered_o && offered_run_q));
      assume (!head_pop_i || offered_o || flight_o);
      assume (!head_return_i || flight_o);
      assume (32'(head_fly_i) + 32'(head_pop_i) + 32'(head_return_i) <= 1);
      assume (!capture_valid_i || head_fetch_o);
    end
  end

  // queue size; flushed entries that owe their skip end hold a place but
  // are no longer counted as queued
  aper_count_bound :
  assert property (@(posedge clk_i)
      !rst_ni || ((count_model <= AperPlaceW'(AperPlaces)) &&
                  (count <= AperCountW'(AperDepth)) &&
                  (AperPlaceW'(count) <= count_model)));
  aper_status_count :
  assert property (@(posedge clk_i) !rst_ni || (count == queued_model));
  aper_no_pop_empty :
  assert property (@(posedge clk_i) !(rst_ni && head_pop_i) || (count_model != '0));
  // a push is taken in the cycle after a flush when no skip end was owed
  // before it (interface specification, aperiodic messages)
  aper_flush_frees :
  assert property (@(posedge clk_i) !(rst_ni && flushed_clear_q) || push_ready_o);
`ifdef APER_FULL
  // a push is refused only when 16 entries are queued, or when the queued
  // entries and the owed skip ends fill all 32 places
  aper_full_refused :
  assert property (@(posedge clk_i)
      !rst_ni || (push_ready_o == ((queued_model < AperCountW'(AperDepth)) &&
                                   (count_model < AperPlaceW'(AperPlaces)))));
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
  aper_refill_seen :
  cover property (@(posedge clk_i) rst_ni && flushed_full_q && push_valid_i && push_ready_o);
  aper_order_seen :
  cover property (@(posedge clk_i) rst_ni && at_head && head_pop_i && (ahead == '0)
      && (count_model > AperPlaceW'(1)));
  aper_flush_seen :
  cover property (@(posedge clk_i) rst_ni && at_head && head_take_i && tracked_flushed);

  // inductive strengthening on the queue's own state
  logic [AperPlacePtrW-1:0] tracked_slot;
  logic tracked_owed;
  assign tracked_slot = u_aper.head_ptr_q + ahead[AperPlacePtrW-1:0];
  assign tracked_owed = u_aper.kept_q ? ((ahead != '0) && (ahead <= u_aper.owed_q)) :
      (ahead < u_aper.owed_q);

  aper_head_state :
  assert property (@(posedge clk_i)
      !rst_ni || ((offered_o == (u_aper.head_state_q == HEAD_OFFERED)) &&
                  (flight_o == (u_aper.head_state_q == HEAD_FLIGHT)) &&
                  ((u_aper.head_state_q == HEAD_EMPTY) || (count_model != '0)) &&
                  (owed_model == u_aper.owed_q) &&
                  (queued_model == u_aper.queued_q)));
  aper_kept_head :
  assert property (@(posedge clk_i)
      !(rst_ni && u_aper.kept_q) || ((u_aper.owed_q != '0) && (u_aper.queued_q != '0) &&
                                     (u_aper.head_state_q inside {HEAD_READY, HEAD_OFFERED, HEAD_FLIGHT})));

  aper_failed_head :
  assert property (@(posedge clk_i)
      !(rst_ni && u_aper.failed_q) || (!head_flushed && (u_aper.queued_q != '0) &&
                                       ((u_aper.head_state_q == HEAD_READY) ||
                                        ((u_aper.head_state_q == HEAD_OFFERED) && !offered_run_q))));

  aper_tracked_slot :
  assert property (@(posedge clk_i)
      !(rst_ni && tracking_o) || ((u_aper.entries_q[tracked_slot] == tracked_index) &&
                                  (tracked_owed == tracked_flushed)));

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
