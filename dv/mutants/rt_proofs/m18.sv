module rt_mutant_18_proof
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input chip_time_t                time_i,
    input rt_cfg_t                   cfg_i,
    input logic       [NumBuses-1:0] supersede_i,
    input logic                      cmd_valid_i,
    input rt_cmd_t                   cmd_i,
    input logic                      second_valid_i,
    input rt_second_t                second_i,
    input logic       [NumBuses-1:0] dec_sync_valid_i,
    input chip_time_t [NumBuses-1:0] dec_sync_tag_i,
    input logic       [NumBuses-1:0] dec_word_valid_i,
    input rx_word_t   [NumBuses-1:0] dec_word_i,
    input logic       [NumBuses-1:0] dec_hold_i,
    input logic       [NumBuses-1:0] dec_receiving_i,
    input logic       [NumBuses-1:0] enc_ready_i,
    input logic       [NumBuses-1:0] enc_started_i,
    input logic       [NumBuses-1:0] enc_mid_parity_i,
    input logic       [NumBuses-1:0] enc_active_i,
    input logic       [NumBuses-1:0] enc_end_i,
    input logic       [NumBuses-1:0] enc_failsafe_i,
    input logic                      buf_start_done_i,
    input word_addr_t                buf_start_addr_i,
    input logic                      buf_tx_valid_i,
    input logic       [        15:0] buf_tx_data_i,
    input logic                      buf_end_done_i,
    input logic                      end_ready_i
);

  rt_state_t state_o;
  logic [NumBuses-1:0] dec_blank_o;
  logic [NumBuses-1:0] enc_valid_o;
  tx_word_t enc_word_o;
  logic enc_first_o;
  logic [NumBuses-1:0] enc_abort_o;
  logic [NumBuses-1:0] enc_stop_o;
  logic [NumBuses-1:0] enc_hold_o;
  logic buf_start_valid_o;
  rt_buf_start_t buf_start_o;
  logic buf_rx_valid_o;
  logic [15:0] buf_rx_data_o;
  logic buf_tx_ready_o;
  logic buf_end_valid_o;
  logic buf_end_commit_o;
  logic end_valid_o;
  rt_end_t end_o;
  logic failsafe_o;
  logic reset_rt_o;
  logic sync_o;
  logic powered;

  ep_formal_power u_power (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .powered_o(powered)
  );

  ep_rt_msg_gate u_gate (.*);

  // a command validated since reset
  logic validated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      validated_q <= 1'b0;
    end else if (cmd_valid_i) begin
      validated_q <= 1'b1;
    end
  end

  // idle until the first validated command
  always_comb begin
    if (powered && !validated_q) begin
      assert (!state_o.message_active);
    end
  end

endmodule
