module ep_sched
  import ep_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  chip_time_t             time_i,
  input  logic                   sync_i,
  input  sched_cfg_t             cfg_i,
  input  timing_t                timing_i,
  input  policy_table_t          policies_i,
  output frame_t                 frame_o,
  output logic [MinorIndexW-1:0] minor_index_o,
  input  logic                   push_valid_i,
  input  desc_index_t            push_index_i,
  output logic                   push_ready_o,
  input  logic                   flush_i,
  output logic [AperCountW-1:0]  aper_count_o,
  output logic                   offer_valid_o,
  output offer_t                 offer_o,
  input  logic                   offer_ready_i,
  output logic                   withdraw_o,
  output logic                   withdraw_requeue_o,
  input  logic                   retry_busy_i,
  input  logic                   started_i,
  input  logic                   withdrawn_i,
  input  logic [GapW-1:0]        gap_left_i,
  input  logic                   hold_i,
  output ram_req_t               ram_req_o,
  input  ram_rsp_t               ram_rsp_i,
  output logic                   event_valid_o,
  output event_t                 event_o,
  input  logic                   event_ready_i
);
endmodule
