module ep_log_formal
  import ep_common_pkg::*;
  import ep_pkg::*;
#(
    parameter int unsigned NumSources = 5
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  chip_time_t                  time_i,
    input  logic       [NumSources-1:0] event_valid_i,
    input  event_t     [NumSources-1:0] event_i,
    input  log_cfg_t                    cfg_i,
    input  logic                        restart_i,
    input  logic                        rd_write_i,
    input  logic       [ LogIndexW-1:0] rd_index_i,
    input  logic                        clear_overflow_i,
    input  logic                        pick_i,
    input  logic                        gnt_i,
    output logic       [NumSources-1:0] event_ready_o,
    output logic       [ LogIndexW-1:0] wr_index_o,
    output logic       [ LogIndexW-1:0] rd_index_o,
    output logic                        req_o
);

  logic [LogOverflowW-1:0] overflow;
  logic late;
  logic overrun;
  ram_req_t ram_req;
  ram_rsp_t ram_rsp;

  assign ram_rsp = '{gnt: gnt_i, rvalid: 1'b0, rdata: '0};
  assign req_o   = ram_req.req;

  ep_host_log #(
      .NumSources(NumSources)
  ) u_log (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .time_i          (time_i),
      .event_valid_i   (event_valid_i),
      .event_i         (event_i),
      .event_ready_o   (event_ready_o),
      .cfg_i           (cfg_i),
      .restart_i       (restart_i),
      .rd_write_i      (rd_write_i),
      .rd_index_i      (rd_index_i),
      .clear_overflow_i(clear_overflow_i),
      .wr_index_o      (wr_index_o),
      .rd_index_o      (rd_index_o),
      .overflow_o      (overflow),
      .late_o          (late),
      .overrun_o       (overrun),
      .ram_req_o       (ram_req),
      .ram_rsp_i       (ram_rsp)
  );

  logic row_write;
  logic slot_ok;
  logic advanced;
  logic rows_done;
  logic [LogIndexW-1:0] wr_before;
  logic [LogIndexW-1:0] unread;
  logic [LogIndexW-1:0] mask;

  assign row_write = ram_req.req && ram_req.write && gnt_i;

  ep_log_observer u_observer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_i),
      .restart_i  (restart_i),
      .wr_index_i (wr_index_o),
      .rd_index_i (rd_index_o),
      .row_write_i(row_write),
      .row_addr_i (ram_req.addr),
      .slot_ok_o  (slot_ok),
      .advanced_o (advanced),
      .rows_done_o(rows_done),
      .wr_before_o(wr_before),
      .unread_o   (unread),
      .mask_o     (mask)
  );

  // events followed through the queue in front of the writer
  localparam int unsigned Depth = 4;

  logic accept;
  event_t accepted;
  logic [$clog2(Depth):0] queued;
  logic event_tracking;
  logic [$clog2(Depth)-1:0] event_ahead;
  event_t tracked_event;
  chip_time_t tracked_tag;
  logic drop_counted;
  logic event_at_head;
  ram_data_t row_expected;

  always_comb begin
    accept   = 1'b0;
    accepted = '0;
    for (int i = 0; i < NumSources; i++) begin
      if (event_valid_i[i] && event_ready_o[i]) begin
        accept   = 1'b1;
        accepted = event_i[i];
      end
    end
  end

  ep_log_event_observer #(
      .Depth(Depth)
  ) u_event_observer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .accept_i        (accept),
      .event_i         (accepted),
      .time_i          (time_i),
      .pop_i           (u_log.pop),
      .drop_i          (u_log.drop),
      .clear_overflow_i(clear_overflow_i),
      .overflow_i      (overflow),
      .pick_i          (pick_i),
      .count_o         (queued),
      .tracking_o      (event_tracking),
      .ahead_o         (event_ahead),
      .event_o         (tracked_event),
      .tag_o           (tracked_tag),
      .drop_counted_o  (drop_counted)
  );

  assign event_at_head = event_tracking && (event_ahead == '0);
  assign row_expected = ram_req.addr[0] ?
      {tracked_event.detail, 12'h000, tracked_event.attempt, tracked_event.bus,
       tracked_event.index, tracked_event.code} : tracked_tag;

`ifdef FORMAL

  ep_formal_power u_power (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .powered_o()
  );

  // the ring is set up only through a restart, the host consumes only
  // entries that were written, and the arbiter grants only a request
  log_cfg_t cfg_q;
  logic restart_q;

  always_ff @(posedge clk_i) begin
    cfg_q <= cfg_i;
    restart_q <= restart_i;
  end

  always_comb begin
    assume ((cfg_i.size_log2 >= LogSizeW'(MinLogSizeLog2)) &&
            (cfg_i.size_log2 <= LogSizeW'(MaxLogSizeLog2)));
    if (rst_ni) begin
      assume ((cfg_i == cfg_q) || restart_q);
      assume (!gnt_i || ram_req.req);
      assume (!rd_write_i || (((rd_index_i & mask) - rd_index_o) & mask) <= unread);
    end
  end

  // the write index moves only after both rows of its entry are written
  log_rows_before_index :
  assert property (@(posedge clk_i)
      !(rst_ni && advanced) || (rows_done && (wr_index_o == ((wr_before + 1'b1) & mask))));

  // rows go only to the entry at the write index, which never runs onto
  // the read index, so no unread entry is overwritten
  log_row_slot :
  assert property (@(posedge clk_i) !(rst_ni && row_write) || slot_ok);
  log_no_overrun :
  assert property (@(posedge clk_i) !(rst_ni && advanced) || (wr_index_o != rd_index_o));

  // every accepted event leaves the queue in order, either as the two rows
  // of its entry with its own tag and fields or as a drop that is counted
  log_event_kept :
  assert property (@(posedge clk_i)
      !(rst_ni && event_tracking) || (32'(event_ahead) < 32'(queued)));
`ifdef LOG_EVENTS
  log_event_rows :
  assert property (@(posedge clk_i)
      !(rst_ni && event_at_head && row_write) || (ram_req.wdata == row_expected));
`endif  log_drop_counted :
  assert property (@(posedge clk_i) !rst_ni || drop_counted);

  log_advance_seen :
  cover property (@(posedge clk_i) rst_ni && advanced);
  log_restart_seen :
  cover property (@(posedge clk_i) rst_ni && restart_i && u_observer.row0_q);

  // inductive strengthening on the writer's own state; the codes follow the
  // order of its state enum
  localparam logic [1:0] StateCheck = 2'd0;
  localparam logic [1:0] StateTag = 2'd1;
  localparam logic [1:0] StateCode = 2'd2;

  logic [1:0] state;
  assign state = u_log.state_q;

  log_writer_rows :
  assert property (@(posedge clk_i)
      !rst_ni || ((state != 2'd3) &&
                  ((state != StateTag) || (!u_observer.row0_q && !u_observer.row1_q)) &&
                  ((state != StateCode) || (u_observer.row0_q && !u_observer.row1_q)) &&
                  ((state != StateCheck) || ((u_observer.row0_q == u_observer.row1_q) &&
                                             (u_observer.row1_q == advanced))) &&
                  (u_observer.row1_q || advanced || u_observer.restart_q ||
                   (wr_index_o == wr_before))));
  log_writer_queue :
  assert property (@(posedge clk_i)
      !rst_ni || ((queued == u_log.count_q) && (32'(queued) <= Depth) &&
                  ((state == StateCheck) || (queued != '0))));
  log_writer_ring :
  assert property (@(posedge clk_i)
      !rst_ni || (((wr_index_o & ~mask) == '0) && ((rd_index_o & ~mask) == '0) &&
                  ((state == StateCheck) || (unread != mask))));

`else

  ep_log_sva u_sva (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .restart_i       (restart_i),
      .wr_index_i      (wr_index_o),
      .rd_index_i      (rd_index_o),
      .mask_i          (mask),
      .row_write_i     (row_write),
      .slot_ok_i       (slot_ok),
      .rows_done_i     (rows_done),
      .accept_i        (accept),
      .event_i         (accepted),
      .time_i          (time_i),
      .queued_i        (queued),
      .pop_i           (u_log.pop),
      .drop_i          (u_log.drop),
      .row_addr_i      (ram_req.addr),
      .row_data_i      (ram_req.wdata),
      .clear_overflow_i(clear_overflow_i),
      .overflow_i      (overflow)
  );

`endif

endmodule
