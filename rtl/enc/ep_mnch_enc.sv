module ep_mnch_enc
  import ep_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                out_rst_ni,
  input  frame_t              frame_i,
  input  timing_t             timing_i,
  input  logic                word_valid_i,
  input  tx_word_t            word_i,
  input  logic                word_first_i,
  input  target_t             target_i,
  output logic                word_ready_o,
  input  logic                abort_i,
  input  logic                hold_i,
  input  logic                gap_restart_i,
  input  logic                gap_restart_rx_i,
  output logic                gap_expired_o,
  output logic [GapW-1:0]     gap_left_o,
  output logic                started_o,
  output logic                mid_parity_o,
  output logic                active_o,
  output logic                end_o,
  output logic                failsafe_trip_o,
  output logic                tx_p_o,
  output logic                tx_n_o,
  output logic                tx_inh_o
);
endmodule
