module ls_data_formal
  import ep_lockstep_pkg::*;
#(
    parameter int unsigned Stagger = StaggerDefault
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       core_req_i,
    input  logic       core_we_i,
    input  be_t        core_be_i,
    input  addr_t      core_addr_i,
    input  data_t      core_wdata_i,
    input  logic       sys_gnt_i,
    input  logic       sys_rvalid_i,
    input  data_t      sys_rdata_i,
    input  logic       sys_err_i,
    input  region_t    regions_i     [NumRegions],
    input  logic       grant_enable_i,
    input  logic       drop_i,
    input  logic       halt_req_i,
    input  logic       checked_i,
    input  mismatch_t  mismatch_i,
    input  logic       drain_start_i,
    input  logic       drain_i,
    input  logic       flush_i,
    input  logic       pick_i,
    input  word_addr_t watch_addr_i,
    output logic       core_gnt_o,
    output logic       core_rvalid_o,
    output logic       sys_req_o,
    output logic       sys_we_o,
    output logic       quiet_o,
    output logic       drain_done_o
);

  data_t        core_rdata;
  logic         core_err;
  be_t          sys_be;
  addr_t        sys_addr;
  data_t        sys_wdata;
  logic         device_ckpt_req;
  logic         device_load;
  logic         push;
  store_entry_t push_entry;
  logic         full;
  logic         empty;
  logic         lookup;
  word_addr_t   lookup_addr;
  logic         forward_pop;
  be_t          forward_mask;
  data_t        forward_data;
  logic         drain_req;
  store_entry_t drain_entry;
  logic         drain_gnt;
  logic         drain_rvalid;
  logic         drain_err;

  ep_lockstep_data #(
      .Stagger(Stagger)
  ) u_data (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .core_req_i       (core_req_i),
      .core_we_i        (core_we_i),
      .core_be_i        (core_be_i),
      .core_addr_i      (core_addr_i),
      .core_wdata_i     (core_wdata_i),
      .core_gnt_o       (core_gnt_o),
      .core_rvalid_o    (core_rvalid_o),
      .core_rdata_o     (core_rdata),
      .core_err_o       (core_err),
      .sys_req_o        (sys_req_o),
      .sys_we_o         (sys_we_o),
      .sys_be_o         (sys_be),
      .sys_addr_o       (sys_addr),
      .sys_wdata_o      (sys_wdata),
      .sys_gnt_i        (sys_gnt_i),
      .sys_rvalid_i     (sys_rvalid_i),
      .sys_rdata_i      (sys_rdata_i),
      .sys_err_i        (sys_err_i),
      .regions_i        (regions_i),
      .grant_enable_i   (grant_enable_i),
      .drop_i           (drop_i),
      .halt_req_i       (halt_req_i),
      .checked_i        (checked_i),
      .mismatch_i       (mismatch_i),
      .quiet_o          (quiet_o),
      .device_ckpt_req_o(device_ckpt_req),
      .device_load_o    (device_load),
      .push_o           (push),
      .push_entry_o     (push_entry),
      .full_i           (full),
      .empty_i          (empty),
      .lookup_o         (lookup),
      .lookup_addr_o    (lookup_addr),
      .forward_pop_o    (forward_pop),
      .forward_mask_i   (forward_mask),
      .forward_data_i   (forward_data),
      .drain_i          (drain_i),
      .drain_req_i      (drain_req),
      .drain_entry_i    (drain_entry),
      .drain_gnt_o      (drain_gnt),
      .drain_rvalid_o   (drain_rvalid),
      .drain_err_o      (drain_err)
  );

  logic [StoreCountW-1:0] count;
  logic                   highwater;
  logic                   device_store;
  logic                   parity_error;
  logic                   drain_error;
  addr_t                  drain_error_addr;

  ep_lockstep_store u_store (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .push_i            (push),
      .push_entry_i      (push_entry),
      .lookup_i          (lookup),
      .lookup_addr_i     (lookup_addr),
      .forward_pop_i     (forward_pop),
      .forward_mask_o    (forward_mask),
      .forward_data_o    (forward_data),
      .full_o            (full),
      .empty_o           (empty),
      .count_o           (count),
      .highwater_o       (highwater),
      .device_o          (device_store),
      .parity_error_o    (parity_error),
      .drain_start_i     (drain_start_i),
      .drain_req_o       (drain_req),
      .drain_entry_o     (drain_entry),
      .drain_gnt_i       (drain_gnt),
      .drain_rvalid_i    (drain_rvalid),
      .drain_err_i       (drain_err),
      .drain_done_o      (drain_done_o),
      .drain_error_o     (drain_error),
      .drain_error_addr_o(drain_error_addr),
      .flush_i           (flush_i)
  );

  // grants at the core port
  data_req_t request;
  logic      request_device;
  logic      store_gnt;
  logic      load_gnt;

  assign request.we = core_we_i;
  assign request.be = core_be_i;
  assign request.addr = {core_addr_i[AddrW-1:2], 2'b00};
  assign request.wdata = core_wdata_i;
  assign request_device = in_device_region(request.addr, regions_i);
  assign store_gnt = core_req_i && core_we_i && core_gnt_o;
  assign load_gnt = core_req_i && !core_we_i && core_gnt_o;

  logic write_in_drain_ok;
  logic write_count_ok;
  logic watched_write_ok;
  logic watched_drained_ok;
  logic merge_seen;
  logic watched_checked;

  ls_drain_observer u_drain (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .pick_i              (pick_i),
      .store_gnt_i         (store_gnt),
      .load_gnt_i          (load_gnt),
      .word_addr_i         (core_addr_i[AddrW-1:2]),
      .be_i                (core_be_i),
      .data_i              (core_wdata_i),
      .device_i            (request_device),
      .flush_i             (flush_i),
      .drain_i             (drain_i),
      .drain_start_i       (drain_start_i),
      .drain_done_i        (drain_done_o),
      .sys_req_i           (sys_req_o),
      .sys_we_i            (sys_we_o),
      .sys_gnt_i           (sys_gnt_i),
      .sys_addr_i          (sys_addr),
      .sys_be_i            (sys_be),
      .sys_wdata_i         (sys_wdata),
      .write_in_drain_ok_o (write_in_drain_ok),
      .write_count_ok_o    (write_count_ok),
      .watched_write_ok_o  (watched_write_ok),
      .watched_drained_ok_o(watched_drained_ok),
      .merge_seen_o        (merge_seen),
      .watched_checked_o   (watched_checked)
  );

  logic load_data_ok;
  logic answer;
  data_t answer_data;
  logic forward_seen;
  logic mixed_seen;

  ls_forward_observer u_forward (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pick_i        (pick_i),
      .watch_addr_i  (watch_addr_i),
      .store_gnt_i   (store_gnt),
      .load_gnt_i    (load_gnt),
      .normal_i      (!request_device),
      .word_addr_i   (core_addr_i[AddrW-1:2]),
      .be_i          (core_be_i),
      .data_i        (core_wdata_i),
      .flush_i       (flush_i),
      .drain_start_i (drain_start_i),
      .drop_i        (drop_i),
      .sys_req_i     (sys_req_o),
      .sys_gnt_i     (sys_gnt_i),
      .sys_rvalid_i  (sys_rvalid_i),
      .sys_rdata_i   (sys_rdata_i),
      .sys_err_i     (sys_err_i),
      .core_rvalid_i (core_rvalid_o),
      .core_rdata_i  (core_rdata),
      .core_err_i    (core_err),
      .load_data_ok_o(load_data_ok),
      .answer_o      (answer),
      .answer_data_o (answer_data),
      .forward_seen_o(forward_seen),
      .mixed_seen_o  (mixed_seen)
  );

  logic grant_checked_ok;
  logic grant_empty_ok;
  logic grant_halt_ok;
  logic issue_ok;
  logic device_seen;

  ls_device_observer #(
      .Stagger(Stagger)
  ) u_device (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .device_load_i      (core_req_i && !core_we_i && request_device),
      .request_i          (request),
      .load_gnt_i         (load_gnt),
      .store_gnt_i        (store_gnt),
      .flush_i            (flush_i),
      .drain_start_i      (drain_start_i),
      .halt_req_i         (halt_req_i),
      .checked_i          (checked_i),
      .mismatch_i         (mismatch_i.valid),
      .sys_read_device_i  (sys_req_o && !sys_we_o && in_device_region(sys_addr, regions_i)),
      .sys_gnt_i          (sys_gnt_i),
      .grant_checked_ok_o (grant_checked_ok),
      .grant_empty_ok_o   (grant_empty_ok),
      .grant_halt_ok_o    (grant_halt_ok),
      .issue_ok_o         (issue_ok),
      .grant_seen_o       (device_seen)
  );

  // the checkpoint controller's side: a drain starts quiet and runs until
  // the clock of its done, or one clock more after an errored last write;
  // a flush comes only quiet, outside a drain and with grants stopped
  logic draining_q;
  logic tail_q;
  logic [3:0] sys_outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draining_q <= 1'b0;
      tail_q <= 1'b0;
      sys_outstanding_q <= '0;
    end else begin
      if (drain_start_i) begin
        draining_q <= 1'b1;
      end else if (drain_done_o) begin
        draining_q <= 1'b0;
      end
      tail_q <= draining_q && drain_done_o;
      sys_outstanding_q <= sys_outstanding_q + 4'(sys_req_o && sys_gnt_i) - 4'(sys_rvalid_i);
    end
  end

  // data path outputs used only by other units
  logic unused;
  assign unused = ^{device_ckpt_req, device_load, highwater, device_store, parity_error, drain_error,
                    drain_error_addr, count};

`ifdef FORMAL

  logic powered;

  ep_formal_power u_power (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .powered_o(powered)
  );

  region_t    regions_q[NumRegions];
  word_addr_t watch_addr_q;

  always_ff @(posedge clk_i) begin
    regions_q <= regions_i;
    watch_addr_q <= watch_addr_i;
  end

  always_comb begin
    if (powered) begin
      assume (regions_i == regions_q);
      assume (watch_addr_i == watch_addr_q);
    end

    assume (drain_i == (drain_start_i || draining_q || (tail_q && drain_i)));
    if (drain_start_i) begin
      assume (!draining_q && !tail_q && quiet_o && !flush_i);
    end
    if (flush_i) begin
      assume (!drain_i && quiet_o && !grant_enable_i);
    end
    if (drop_i) begin
      assume (!grant_enable_i && !drain_i);
    end
    if (sys_rvalid_i) begin
      assume (sys_outstanding_q != '0);
    end
  end

`ifdef LS_DRAIN
  ls_write_in_drain :
  assert property (@(posedge clk_i) !rst_ni || write_in_drain_ok);
  ls_drain_count :
  assert property (@(posedge clk_i) !rst_ni || write_count_ok);
  ls_drain_watched_write :
  assert property (@(posedge clk_i) !rst_ni || watched_write_ok);
  ls_drain_watched_once :
  assert property (@(posedge clk_i) !rst_ni || watched_drained_ok);
`endif

`ifdef LS_FORWARD
  ls_forward_youngest :
  assert property (@(posedge clk_i) !rst_ni || load_data_ok);
`endif

`ifdef LS_DEVICE
  ls_device_checked :
  assert property (@(posedge clk_i) !rst_ni || grant_checked_ok);
  ls_device_empty :
  assert property (@(posedge clk_i) !rst_ni || grant_empty_ok);
  ls_device_not_halted :
  assert property (@(posedge clk_i) !rst_ni || grant_halt_ok);
  ls_device_issue :
  assert property (@(posedge clk_i) !rst_ni || issue_ok);
`endif

  // inductive strengthening: the controller model, the observers and the
  // units' own registers agree; register names are those of the RTL
  logic store_active;
  logic store_done;
  logic [StoreCountW-1:0] store_count;

  assign store_active = u_store.drain_active_q;
  assign store_done = u_store.drain_done_q;
  assign store_count = u_store.count_q;

  ls_lemma_store_flags :
  assert property (@(posedge clk_i) !rst_ni ||
      ((store_count <= StoreCountW'(StoreDepth)) && (u_store.empty_q == (store_count == '0)) &&
       (u_store.full_q == (store_count == StoreCountW'(StoreDepth)))));
  ls_lemma_drain_phase :
  assert property (@(posedge clk_i) !rst_ni ||
      ((draining_q == (store_active || store_done)) && !(store_active && store_done) &&
       (!tail_q || !draining_q)));
  ls_lemma_buffered :
  assert property (@(posedge clk_i) !rst_ni ||
      (((store_count != '0) == (u_device.buffered_q || store_active)) &&
       !(u_device.buffered_q && store_active)));
  ls_lemma_outstanding :
  assert property (@(posedge clk_i) !rst_ni ||
      ((u_data.sys_outstanding_q == sys_outstanding_q) && (u_forward.sys_outstanding_q == sys_outstanding_q) &&
       (32'(sys_outstanding_q) <= DrainOutstanding)));
  ls_lemma_hold :
  assert property (@(posedge clk_i) !rst_ni ||
      ((u_data.hold_active_q == u_device.presented_q) &&
       (!u_device.presented_q ||
        ((u_data.hold_request_q == u_device.request_q) && (u_device.age_q != '0) &&
         (32'(u_data.hold_age_q) == ((32'(u_device.age_q) > Stagger + CompareLatency) ?
                                     Stagger + CompareLatency : 32'(u_device.age_q)))))));
  ls_lemma_issued :
  assert property (@(posedge clk_i) !rst_ni ||
      (u_device.issued_q == (u_data.slice_valid_q && !u_data.slice_q.we &&
                             in_device_region(u_data.slice_q.addr, regions_i))));
  logic [1:0] pending_loads;

  assign pending_loads = 2'((u_data.pending_count_q != '0) && u_data.pending_load_q[0]) +
      2'((u_data.pending_count_q == 2'd2) && u_data.pending_load_q[1]);

  ls_lemma_in_flight :
  assert property (@(posedge clk_i) !rst_ni ||
      ((u_data.pending_count_q <= 2'd2) &&
       (draining_q ?
        ((u_data.pending_count_q == '0) && (!u_data.slice_valid_q || u_data.slice_q.we) &&
         (store_active ?
          (32'(u_store.drain_outstanding_q) == 32'(sys_outstanding_q) + 32'(u_data.slice_valid_q)) &&
          (32'(u_store.drain_outstanding_q) <= DrainOutstanding) && (u_store.drain_index_q <= store_count) :
          (sys_outstanding_q == '0) && !u_data.slice_valid_q)) :
        ((32'(pending_loads) == 32'(sys_outstanding_q) + 32'(u_data.slice_valid_q)) &&
         (!u_data.slice_valid_q || !u_data.slice_q.we)))));
  ls_lemma_slice_write :
  assert property (@(posedge clk_i) !rst_ni || !(u_data.slice_valid_q && u_data.slice_q.we) ||
      draining_q);

`ifdef LS_DRAIN

  // codes of the drain observer's watch state
  localparam logic [1:0] WatchBuffered = 2'd1;
  localparam logic [1:0] WatchDraining = 2'd2;

  store_entry_t youngest_entry;
  store_entry_t watched_entry;
  store_entry_t slice_entry;
  logic [StoreCountW-1:0] written;
  logic [StoreCountW-1:0] watched_index;

  assign written = u_drain.written_q;
  assign watched_index = u_drain.index_q;
  assign youngest_entry = u_store.entry_q[StoreIndexW'(store_count - 1'b1)];
  assign watched_entry = u_store.entry_q[StoreIndexW'(watched_index)];
  assign slice_entry = u_store.entry_q[StoreIndexW'(written)];

  ls_lemma_drain_count :
  assert property (@(posedge clk_i) !rst_ni ||
      ((draining_q || (store_count == u_drain.count_q)) &&
       (!draining_q || (u_drain.count_q == '0)) &&
       (!store_active || ((store_count == u_drain.total_q) &&
                          (32'(u_store.drain_index_q) == 32'(written) + 32'(u_data.slice_valid_q)))) &&
       (!store_done || (written == u_drain.total_q))));
  ls_lemma_youngest :
  assert property (@(posedge clk_i) !rst_ni || draining_q || (store_count == '0) ||
      ((u_store.open_q == u_drain.open_q) && (youngest_entry.word_addr == u_drain.youngest_addr_q) &&
       (youngest_entry.device == u_drain.youngest_device_q)));
  ls_lemma_slice_entry :
  assert property (@(posedge clk_i) !rst_ni || !(store_active && u_data.slice_valid_q) ||
      ((u_data.slice_q.addr == {slice_entry.word_addr, 2'b00}) && (u_data.slice_q.be == slice_entry.be) &&
       (u_data.slice_q.wdata == slice_entry.data)));
  ls_lemma_watched :
  assert property (@(posedge clk_i) !rst_ni ||
      (!(u_drain.watch_q == WatchBuffered) || (!draining_q && !u_drain.written_out_q && (watched_index < store_count))) &&
      (!(u_drain.watch_q == WatchDraining) ||
       (draining_q && (watched_index < u_drain.total_q) &&
        (u_drain.written_out_q == (written > watched_index)))) &&
      (!((u_drain.watch_q == WatchBuffered) ||
         ((u_drain.watch_q == WatchDraining) && !u_drain.written_out_q)) ||
       ((watched_entry.word_addr == u_drain.addr_q) && ((watched_entry.be & u_drain.live_q) == u_drain.live_q) &&
        (!u_drain.opened_q || (watched_entry.be == u_drain.entry_be_q)) &&
        ((watched_entry.data & u_drain.live_mask) == (u_drain.data_q & u_drain.live_mask)))));
`endif

  ls_drain_merge_seen :
  cover property (@(posedge clk_i) rst_ni && merge_seen);
  ls_drain_watched_seen :
  cover property (@(posedge clk_i) rst_ni && watched_checked);
  ls_forward_seen :
  cover property (@(posedge clk_i) rst_ni && mixed_seen);
  ls_device_seen :
  cover property (@(posedge clk_i) rst_ni && device_seen);

`else

  ls_data_sva u_sva (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .sys_req_i           (sys_req_o),
      .sys_we_i            (sys_we_o),
      .sys_gnt_i           (sys_gnt_i),
      .sys_err_i           (sys_err_i),
      .drain_i             (drain_i),
      .drain_start_i       (drain_start_i),
      .drain_done_i        (drain_done_o),
      .buffered_i          (u_drain.count_q),
      .watched_write_ok_i  (watched_write_ok),
      .watched_drained_ok_i(watched_drained_ok),
      .answer_i            (answer),
      .answer_data_i       (answer_data),
      .core_rvalid_i       (core_rvalid_o),
      .core_rdata_i        (core_rdata),
      .core_err_i          (core_err),
      .device_gnt_i        (device_seen),
      .halt_req_i          (halt_req_i),
      .checked_i           (checked_i),
      .mismatch_i          (mismatch_i.valid),
      .grant_checked_ok_i  (grant_checked_ok),
      .grant_empty_ok_i    (grant_empty_ok),
      .issue_ok_i          (issue_ok)
  );

`endif

endmodule
