`include "ep_assert.svh"

module ep_lockstep
  import ep_common_pkg::*;
  import ep_lockstep_pkg::*;
#(
    parameter int unsigned Stagger    = StaggerDefault,
    parameter int unsigned StateWords = StateWordsDefault
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    output logic        [           1:0] core_rst_no,
    output logic        [           1:0] core_halt_req_o,
    input  logic        [           1:0] core_halted_i,
    input  logic        [           1:0] core_alert_i,
    output logic        [           1:0] core_irq_o,
    output state_addr_t [           1:0] core_state_addr_o,
    output logic        [           1:0] core_state_we_o,
    output data_t       [           1:0] core_state_wdata_o,
    input  data_t       [           1:0] core_state_rdata_i,
    input  logic        [           1:0] core_instr_req_i,
    input  addr_t       [           1:0] core_instr_addr_i,
    output logic        [           1:0] core_instr_gnt_o,
    output logic        [           1:0] core_instr_rvalid_o,
    output data_t       [           1:0] core_instr_rdata_o,
    output logic        [           1:0] core_instr_err_o,
    input  logic        [           1:0] core_data_req_i,
    input  logic        [           1:0] core_data_we_i,
    input  be_t         [           1:0] core_data_be_i,
    input  addr_t       [           1:0] core_data_addr_i,
    input  data_t       [           1:0] core_data_wdata_i,
    output logic        [           1:0] core_data_gnt_o,
    output logic        [           1:0] core_data_rvalid_o,
    output data_t       [           1:0] core_data_rdata_o,
    output logic        [           1:0] core_data_err_o,
    output logic                         sys_instr_req_o,
    output addr_t                        sys_instr_addr_o,
    input  logic                         sys_instr_gnt_i,
    input  logic                         sys_instr_rvalid_i,
    input  data_t                        sys_instr_rdata_i,
    input  logic                         sys_instr_err_i,
    output logic                         sys_data_req_o,
    output logic                         sys_data_we_o,
    output be_t                          sys_data_be_o,
    output addr_t                        sys_data_addr_o,
    output data_t                        sys_data_wdata_o,
    input  logic                         sys_data_gnt_i,
    input  logic                         sys_data_rvalid_i,
    input  data_t                        sys_data_rdata_i,
    input  logic                         sys_data_err_i,
    input  logic                         irq_i,
    input  logic                         s_axi_awvalid_i,
    output logic                         s_axi_awready_o,
    input  logic        [  AxiAddrW-1:0] s_axi_awaddr_i,
    input  logic        [           2:0] s_axi_awprot_i,
    input  logic                         s_axi_wvalid_i,
    output logic                         s_axi_wready_o,
    input  logic        [  AxiDataW-1:0] s_axi_wdata_i,
    input  logic        [AxiDataW/8-1:0] s_axi_wstrb_i,
    output logic                         s_axi_bvalid_o,
    input  logic                         s_axi_bready_i,
    output logic        [           1:0] s_axi_bresp_o,
    input  logic                         s_axi_arvalid_i,
    output logic                         s_axi_arready_o,
    input  logic        [  AxiAddrW-1:0] s_axi_araddr_i,
    input  logic        [           2:0] s_axi_arprot_i,
    output logic                         s_axi_rvalid_o,
    input  logic                         s_axi_rready_i,
    output logic        [  AxiDataW-1:0] s_axi_rdata_o,
    output logic        [           1:0] s_axi_rresp_o,
    input  time_t                        time_i,
    output logic                         irq_o,
    output logic                         fatal_o
);

  localparam int unsigned NumCores = 2;
  localparam int unsigned CoreA = 0;
  localparam int unsigned CoreB = 1;

  if (Stagger < 1 || Stagger > StaggerMax) begin : gen_stagger_check
    $error("Stagger must be 1 to %0d", StaggerMax);
  end
  if (StateWords < 1 || StateWords > StateWordsMax) begin : gen_state_words_check
    $error("StateWords must be 1 to %0d", StateWordsMax);
  end

  // reset
  logic rst_n;

  ep_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // host settings
  region_t                          regions           [NumRegions];
  logic                             enable;
  logic                             start;
  logic        [     IntervalW-1:0] interval;
  logic        [RollbackLimitW-1:0] max_rollbacks;
  logic        [    ResetHoldW-1:0] reset_hold;
  logic        [  HaltTimeoutW-1:0] halt_timeout;
  logic                             host_ckpt_req;
  logic                             host_ckpt_taken;
  state_addr_t                      window_index;
  data_t                            window_data;

  // self-test
  logic                             selftest_go;
  logic        [   CompareBitW-1:0] selftest_bit;
  logic                             selftest_real;
  logic                             selftest_busy;
  logic                             selftest_done;
  logic                             selftest_passed;
  logic                             selftest_reported;
  group_e                           selftest_group;
  logic        [   CompareBitW-1:0] selftest_seen;

  // checkpoint controller
  logic                             compare_enable;
  logic                             grant_enable;
  logic                             drop;
  logic                             drain;
  logic                             flush;
  phase_e                           phase;
  logic                             fatal;
  cause_e                           fatal_cause;
  logic                             slot_valid;
  logic        [          SeqW-1:0] commit_seq;
  logic                             event_valid;
  event_t                           event_data;

  // comparator
  mismatch_t                        mismatch;
  logic                             checked;

  // fetch and data paths
  logic                             fetch_quiet;
  logic                             data_quiet;
  logic                             quiet;
  logic                             device_ckpt_req;
  logic                             device_load;

  assign quiet = fetch_quiet && data_quiet;

  // store buffer
  logic                           push;
  store_entry_t                   push_entry;
  logic                           full;
  logic                           empty;
  logic         [StoreCountW-1:0] count;
  logic                           highwater;
  logic                           device_store;
  logic                           parity_error;
  logic                           lookup;
  word_addr_t                     lookup_addr;
  logic                           forward_pop;
  be_t                            forward_mask;
  data_t                          forward_data;
  logic                           drain_start;
  logic                           drain_req;
  store_entry_t                   drain_entry;
  logic                           drain_gnt;
  logic                           drain_rvalid;
  logic                           drain_err;
  logic                           drain_done;
  logic                           drain_error;
  addr_t                          drain_error_addr;

  // system port requests and host readies before the reset gate
  logic                           sys_instr_req;
  logic                           sys_data_req;
  logic                           awready;
  logic                           wready;
  logic                           arready;

  // core A's inputs, built by the units, and core B's through the replay
  core_in_t                       core_a_in;
  core_in_t                       core_b_in;
  logic                           irq_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= irq_i;
    end
  end

  assign core_a_in.irq = irq_q;

  ep_lockstep_replay #(
      .Stagger(Stagger)
  ) u_replay (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .a_i   (core_a_in),
      .b_o   (core_b_in)
  );

  // Both cores, the system requests and the host readies are forced to
  // their reset values by rst_ni itself, because the synchronized reset
  // reaches the units only two clocks after rst_ni falls.
  core_in_t  [NumCores-1:0] core_in;
  core_out_t [NumCores-1:0] core_out;

  assign core_in[CoreA]  = rst_ni ? core_a_in : '0;
  assign core_in[CoreB]  = rst_ni ? core_b_in : '0;

  assign sys_instr_req_o = sys_instr_req && rst_ni;
  assign sys_data_req_o  = sys_data_req && rst_ni;
  assign s_axi_awready_o = awready && rst_ni;
  assign s_axi_wready_o  = wready && rst_ni;
  assign s_axi_arready_o = arready && rst_ni;

  for (genvar core = 0; core < NumCores; core++) begin : gen_core
    assign core_rst_no[core]          = core_in[core].rst_n;
    assign core_halt_req_o[core]      = core_in[core].halt_req;
    assign core_irq_o[core]           = core_in[core].irq;
    assign core_state_addr_o[core]    = core_in[core].state_addr;
    assign core_state_we_o[core]      = core_in[core].state_we;
    assign core_state_wdata_o[core]   = core_in[core].state_wdata;
    assign core_instr_gnt_o[core]     = core_in[core].instr_gnt;
    assign core_instr_rvalid_o[core]  = core_in[core].instr_rvalid;
    assign core_instr_rdata_o[core]   = core_in[core].instr_rdata;
    assign core_instr_err_o[core]     = core_in[core].instr_err;
    assign core_data_gnt_o[core]      = core_in[core].data_gnt;
    assign core_data_rvalid_o[core]   = core_in[core].data_rvalid;
    assign core_data_rdata_o[core]    = core_in[core].data_rdata;
    assign core_data_err_o[core]      = core_in[core].data_err;

    assign core_out[core].alert       = core_alert_i[core];
    assign core_out[core].halted      = core_halted_i[core];
    assign core_out[core].state_rdata = core_state_rdata_i[core];
    assign core_out[core].data_req    = core_data_req_i[core];
    assign core_out[core].data_we     = core_data_we_i[core];
    assign core_out[core].data_be     = core_data_be_i[core];
    assign core_out[core].data_wdata  = core_data_wdata_i[core];
    assign core_out[core].data_addr   = core_data_addr_i[core];
    assign core_out[core].instr_req   = core_instr_req_i[core];
    assign core_out[core].instr_addr  = core_instr_addr_i[core];
  end

  // units
  ep_lockstep_ckpt #(
      .Stagger   (Stagger),
      .StateWords(StateWords)
  ) u_ckpt (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .enable_i          (enable),
      .start_i           (start),
      .interval_i        (interval),
      .max_rollbacks_i   (max_rollbacks),
      .reset_hold_i      (reset_hold),
      .halt_timeout_i    (halt_timeout),
      .host_ckpt_req_i   (host_ckpt_req),
      .host_ckpt_taken_o (host_ckpt_taken),
      .core_rst_n_o      (core_a_in.rst_n),
      .halt_req_o        (core_a_in.halt_req),
      .state_addr_o      (core_a_in.state_addr),
      .state_we_o        (core_a_in.state_we),
      .state_wdata_o     (core_a_in.state_wdata),
      .halted_i          (core_halted_i[CoreA]),
      .state_rdata_i     (core_state_rdata_i[CoreA]),
      .alert_i           (core_alert_i),
      .mismatch_i        (mismatch),
      .compare_enable_o  (compare_enable),
      .grant_enable_o    (grant_enable),
      .drop_o            (drop),
      .drain_o           (drain),
      .quiet_i           (quiet),
      .device_ckpt_req_i (device_ckpt_req),
      .device_load_i     (device_load),
      .highwater_i       (highwater),
      .device_store_i    (device_store),
      .parity_error_i    (parity_error),
      .drain_start_o     (drain_start),
      .drain_done_i      (drain_done),
      .drain_error_i     (drain_error),
      .drain_error_addr_i(drain_error_addr),
      .flush_o           (flush),
      .phase_o           (phase),
      .fatal_o           (fatal),
      .fatal_cause_o     (fatal_cause),
      .slot_valid_o      (slot_valid),
      .commit_seq_o      (commit_seq),
      .window_index_i    (window_index),
      .window_data_o     (window_data),
      .event_valid_o     (event_valid),
      .event_o           (event_data)
  );

  assign fatal_o = fatal;

  ep_lockstep_fetch u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .core_req_i    (core_instr_req_i[CoreA]),
      .core_addr_i   (core_instr_addr_i[CoreA]),
      .core_gnt_o    (core_a_in.instr_gnt),
      .core_rvalid_o (core_a_in.instr_rvalid),
      .core_rdata_o  (core_a_in.instr_rdata),
      .core_err_o    (core_a_in.instr_err),
      .sys_req_o     (sys_instr_req),
      .sys_addr_o    (sys_instr_addr_o),
      .sys_gnt_i     (sys_instr_gnt_i),
      .sys_rvalid_i  (sys_instr_rvalid_i),
      .sys_rdata_i   (sys_instr_rdata_i),
      .sys_err_i     (sys_instr_err_i),
      .regions_i     (regions),
      .grant_enable_i(grant_enable),
      .drop_i        (drop),
      .quiet_o       (fetch_quiet)
  );

  ep_lockstep_data #(
      .Stagger(Stagger)
  ) u_data (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .core_req_i       (core_data_req_i[CoreA]),
      .core_we_i        (core_data_we_i[CoreA]),
      .core_be_i        (core_data_be_i[CoreA]),
      .core_addr_i      (core_data_addr_i[CoreA]),
      .core_wdata_i     (core_data_wdata_i[CoreA]),
      .core_gnt_o       (core_a_in.data_gnt),
      .core_rvalid_o    (core_a_in.data_rvalid),
      .core_rdata_o     (core_a_in.data_rdata),
      .core_err_o       (core_a_in.data_err),
      .sys_req_o        (sys_data_req),
      .sys_we_o         (sys_data_we_o),
      .sys_be_o         (sys_data_be_o),
      .sys_addr_o       (sys_data_addr_o),
      .sys_wdata_o      (sys_data_wdata_o),
      .sys_gnt_i        (sys_data_gnt_i),
      .sys_rvalid_i     (sys_data_rvalid_i),
      .sys_rdata_i      (sys_data_rdata_i),
      .sys_err_i        (sys_data_err_i),
      .regions_i        (regions),
      .grant_enable_i   (grant_enable),
      .drop_i           (drop),
      .halt_req_i       (core_a_in.halt_req),
      .checked_i        (checked),
      .mismatch_i       (mismatch),
      .quiet_o          (data_quiet),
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
      .drain_i          (drain),
      .drain_req_i      (drain_req),
      .drain_entry_i    (drain_entry),
      .drain_gnt_o      (drain_gnt),
      .drain_rvalid_o   (drain_rvalid),
      .drain_err_o      (drain_err)
  );

  ep_lockstep_store u_store (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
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
      .drain_start_i     (drain_start),
      .drain_req_o       (drain_req),
      .drain_entry_o     (drain_entry),
      .drain_gnt_i       (drain_gnt),
      .drain_rvalid_i    (drain_rvalid),
      .drain_err_i       (drain_err),
      .drain_done_o      (drain_done),
      .drain_error_o     (drain_error),
      .drain_error_addr_o(drain_error_addr),
      .flush_i           (flush)
  );

  ep_lockstep_compare #(
      .Stagger(Stagger)
  ) u_compare (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .a_out_i            (core_out[CoreA]),
      .b_out_i            (core_out[CoreB]),
      .enable_i           (compare_enable),
      .selftest_go_i      (selftest_go),
      .selftest_bit_i     (selftest_bit),
      .selftest_real_i    (selftest_real),
      .selftest_busy_o    (selftest_busy),
      .selftest_done_o    (selftest_done),
      .selftest_passed_o  (selftest_passed),
      .selftest_reported_o(selftest_reported),
      .selftest_group_o   (selftest_group),
      .selftest_seen_o    (selftest_seen),
      .mismatch_o         (mismatch),
      .checked_o          (checked)
  );

  ep_lockstep_host #(
      .StateWords(StateWords)
  ) u_host (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
`ifndef SYNTHESIS
      .raw_rst_ni         (rst_ni),
`endif
      .s_axi_awvalid_i    (s_axi_awvalid_i),
      .s_axi_awready_o    (awready),
      .s_axi_awaddr_i     (s_axi_awaddr_i),
      .s_axi_awprot_i     (s_axi_awprot_i),
      .s_axi_wvalid_i     (s_axi_wvalid_i),
      .s_axi_wready_o     (wready),
      .s_axi_wdata_i      (s_axi_wdata_i),
      .s_axi_wstrb_i      (s_axi_wstrb_i),
      .s_axi_bvalid_o     (s_axi_bvalid_o),
      .s_axi_bready_i     (s_axi_bready_i),
      .s_axi_bresp_o      (s_axi_bresp_o),
      .s_axi_arvalid_i    (s_axi_arvalid_i),
      .s_axi_arready_o    (arready),
      .s_axi_araddr_i     (s_axi_araddr_i),
      .s_axi_arprot_i     (s_axi_arprot_i),
      .s_axi_rvalid_o     (s_axi_rvalid_o),
      .s_axi_rready_i     (s_axi_rready_i),
      .s_axi_rdata_o      (s_axi_rdata_o),
      .s_axi_rresp_o      (s_axi_rresp_o),
      .time_i             (time_i),
      .regions_o          (regions),
      .enable_o           (enable),
      .start_o            (start),
      .interval_o         (interval),
      .max_rollbacks_o    (max_rollbacks),
      .reset_hold_o       (reset_hold),
      .halt_timeout_o     (halt_timeout),
      .ckpt_req_o         (host_ckpt_req),
      .ckpt_taken_i       (host_ckpt_taken),
      .selftest_go_o      (selftest_go),
      .selftest_bit_o     (selftest_bit),
      .selftest_real_o    (selftest_real),
      .selftest_busy_i    (selftest_busy),
      .selftest_done_i    (selftest_done),
      .selftest_passed_i  (selftest_passed),
      .selftest_reported_i(selftest_reported),
      .selftest_group_i   (selftest_group),
      .selftest_seen_i    (selftest_seen),
      .phase_i            (phase),
      .fatal_i            (fatal),
      .fatal_cause_i      (fatal_cause),
      .slot_valid_i       (slot_valid),
      .commit_seq_i       (commit_seq),
      .quiet_i            (quiet),
      .count_i            (count),
      .window_index_o     (window_index),
      .window_data_i      (window_data),
      .event_valid_i      (event_valid),
      .event_i            (event_data),
      .irq_o              (irq_o)
  );

`ifndef SYNTHESIS
  // checks run while neither reset is asserted
  logic checks_rst_n;
  int unsigned replay_filled_q;

  assign checks_rst_n = rst_n && rst_ni;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      replay_filled_q <= 0;
    end else if (replay_filled_q < Stagger) begin
      replay_filled_q <= replay_filled_q + 1;
    end
  end

  // replay rule at the ports
  logic replay_ready;

  assign replay_ready = replay_filled_q >= Stagger;

  `define EP_LS_REPLAY(name, port) \
    `EP_ASSERT(name, replay_ready |-> port[CoreB] == $past(port[CoreA], Stagger), clk_i, \
               checks_rst_n)

  `EP_LS_REPLAY(ReplayReset_A, core_rst_no)
  `EP_LS_REPLAY(ReplayHalt_A, core_halt_req_o)
  `EP_LS_REPLAY(ReplayIrq_A, core_irq_o)
  `EP_LS_REPLAY(ReplayStateAddr_A, core_state_addr_o)
  `EP_LS_REPLAY(ReplayStateWe_A, core_state_we_o)
  `EP_LS_REPLAY(ReplayStateWdata_A, core_state_wdata_o)
  `EP_LS_REPLAY(ReplayInstrGnt_A, core_instr_gnt_o)
  `EP_LS_REPLAY(ReplayInstrRvalid_A, core_instr_rvalid_o)
  `EP_LS_REPLAY(ReplayInstrRdata_A, core_instr_rdata_o)
  `EP_LS_REPLAY(ReplayInstrErr_A, core_instr_err_o)
  `EP_LS_REPLAY(ReplayDataGnt_A, core_data_gnt_o)
  `EP_LS_REPLAY(ReplayDataRvalid_A, core_data_rvalid_o)
  `EP_LS_REPLAY(ReplayDataRdata_A, core_data_rdata_o)
  `EP_LS_REPLAY(ReplayDataErr_A, core_data_err_o)
  `undef EP_LS_REPLAY

  // reset, checked through both resets
  logic in_reset;

  assign in_reset = !rst_ni || !rst_n;

  `EP_ASSERT(ResetSysIdle_A, in_reset |-> !sys_instr_req_o && !sys_data_req_o, clk_i, 1'b1)
  `EP_ASSERT(ResetAxiIdle_A, in_reset |-> !s_axi_awready_o && !s_axi_wready_o && !s_axi_arready_o,
             clk_i, 1'b1)
  `EP_ASSERT(
      ResetCores_A,
      in_reset |-> core_rst_no == '0 && core_halt_req_o == '0 && core_instr_gnt_o == '0 && core_data_gnt_o == '0,
      clk_i, 1'b1)

  // stores reach the system only in a drain
  `EP_ASSERT(WriteOnlyInDrain_A, sys_data_req_o && sys_data_we_o |-> phase == PHASE_CKPT_DRAIN,
             clk_i, checks_rst_n)

  // device accesses reach the system only once checked
  logic device_read;
  logic device_issue_q;

  assign device_read = sys_data_req_o && !sys_data_we_o && in_device_region(
      sys_data_addr_o, regions
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      device_issue_q <= 1'b0;
    end else if (device_load) begin
      device_issue_q <= 1'b1;
    end else if (device_read && sys_data_gnt_i) begin
      device_issue_q <= 1'b0;
    end
  end

  `EP_ASSERT(DeviceLoadChecked_A, device_load |-> checked && !mismatch.valid, clk_i, checks_rst_n)
  `EP_ASSERT(DeviceReadGranted_A, device_read |-> device_issue_q, clk_i, checks_rst_n)
  `EP_ASSERT(NoDeviceFetch_A, sys_instr_req_o |-> !in_device_region(sys_instr_addr_o, regions),
             clk_i, checks_rst_n)

  // a mismatch reported in the run or checkpoint phases ends in a rollback;
  // one found in a drain waits for the commit
  logic abandon_phase;
  logic commit_phase;
  logic rollback_phase;
  logic rollback_owed_q;

  assign abandon_phase = phase inside {PHASE_RUN, PHASE_CKPT_HALT, PHASE_CKPT_READ,
                                       PHASE_CKPT_COMPARE, PHASE_CKPT_PARITY};
  assign commit_phase = phase inside {PHASE_CKPT_DRAIN, PHASE_CKPT_COMMIT};
  assign rollback_phase = phase inside {PHASE_RB_QUIESCE, PHASE_STOPPING, PHASE_FATAL};

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rollback_owed_q <= 1'b0;
    end else if (mismatch.valid && commit_phase) begin
      rollback_owed_q <= 1'b1;
    end else if (rollback_phase) begin
      rollback_owed_q <= 1'b0;
    end
  end

  `EP_ASSERT(MismatchRollsBack_A, mismatch.valid && abandon_phase |=> rollback_phase, clk_i,
             checks_rst_n)
  `EP_ASSERT(MismatchAfterCommit_A, rollback_owed_q |-> commit_phase || rollback_phase, clk_i,
             checks_rst_n)

  `EP_ASSERT_KNOWN(SysKnown_A, {sys_instr_req_o, sys_data_req_o}, clk_i, checks_rst_n)
  `EP_ASSERT_KNOWN(CoreKnown_A, {core_rst_no, core_halt_req_o, core_instr_gnt_o, core_data_gnt_o,
                                 core_instr_rvalid_o, core_data_rvalid_o}, clk_i, checks_rst_n)
  `EP_ASSERT_KNOWN(EventKnown_A, {irq_o, fatal_o}, clk_i, checks_rst_n)

  `EP_COVER(Rollback_C, phase == PHASE_RB_QUIESCE, clk_i, checks_rst_n)
  `EP_COVER(MismatchInDrain_C, mismatch.valid && phase == PHASE_CKPT_DRAIN, clk_i, checks_rst_n)
  `EP_COVER(DeviceRead_C, device_read && sys_data_gnt_i, clk_i, checks_rst_n)
  `EP_COVER(Fatal_C, fatal_o, clk_i, checks_rst_n)
`endif

endmodule
