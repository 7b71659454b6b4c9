`include "ep_assert.svh"

module ep_rt_msg_status
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      validate_i,
    input  rt_cmd_t                   validate_cmd_i,
    input  logic                      error_i,
    input  logic                      effect_i,
    input  rt_cmd_t                   effect_cmd_i,
    input  logic       [        15:0] effect_data_i,
    input  logic                      sent_i,
    input  logic       [        15:0] sent_word_i,
    output logic                      message_error_o,
    output logic                      broadcast_received_o,
    output logic       [NumBuses-1:0] shutdown_o,
    output logic                      tf_inhibit_o,
    output logic       [        15:0] last_command_o,
    output logic                      last_command_valid_o,
    output logic       [        15:0] last_status_o,
    output logic       [        15:0] selected_word_o,
    output logic       [        15:0] sync_data_o,
    output chip_time_t                sync_tag_o,
    output logic                      sync_o,
    output logic                      reset_rt_o
);

  logic message_error_q;
  logic message_error_d;
  logic broadcast_received_q;
  logic broadcast_received_d;
  logic [NumBuses-1:0] shutdown_q;
  logic [NumBuses-1:0] shutdown_d;
  logic tf_inhibit_q;
  logic tf_inhibit_d;
  logic [15:0] last_command_q;
  logic [15:0] last_command_d;
  logic last_command_valid_q;
  logic last_command_valid_d;
  logic [15:0] last_status_q;
  logic [15:0] last_status_d;
  logic [15:0] selected_word_q;
  logic [15:0] selected_word_d;
  logic [15:0] sync_data_q;
  logic [15:0] sync_data_d;
  chip_time_t sync_tag_q;
  chip_time_t sync_tag_d;
  logic sync_q;
  logic sync_d;
  logic reset_rt_q;
  logic reset_rt_d;

  command_t effect_field;
  command_t validate_field;
  logic retained;

  assign effect_field = command_t'(effect_cmd_i.word);
  assign validate_field = command_t'(validate_cmd_i.word);
  assign retained = validate_cmd_i.mode && ((validate_field.count == ModeTransmitStatus) ||
                                            (validate_field.count == ModeLastCommand));

  // the end of one message comes before the validation of the next
  always_comb begin
    message_error_d = message_error_q;
    broadcast_received_d = broadcast_received_q;
    shutdown_d = shutdown_q;
    tf_inhibit_d = tf_inhibit_q;
    last_command_d = last_command_q;
    last_command_valid_d = last_command_valid_q;
    last_status_d = last_status_q;
    selected_word_d = selected_word_q;
    sync_data_d = sync_data_q;
    sync_tag_d = sync_tag_q;
    sync_d = 1'b0;
    reset_rt_d = 1'b0;

    if (sent_i) begin
      last_status_d = sent_word_i;
    end

    if (error_i) begin
      message_error_d = 1'b1;
    end

    // mode codes at their valid end
    if (effect_i) begin
      unique case (effect_field.count)
        ModeSynchronize: begin
          sync_d = 1'b1;
          sync_tag_d = effect_cmd_i.tag;
        end
        ModeSyncData: begin
          sync_d = 1'b1;
          sync_tag_d = effect_cmd_i.tag;
          sync_data_d = effect_data_i;
        end
        ModeTxShutdown: begin
          shutdown_d[!effect_cmd_i.bus] = 1'b1;
        end
        ModeTxOverride: begin
          shutdown_d[!effect_cmd_i.bus] = 1'b0;
        end
        ModeInhibitTf: begin
          tf_inhibit_d = 1'b1;
        end
        ModeOverrideTf: begin
          tf_inhibit_d = 1'b0;
        end
        ModeResetRt: begin
          message_error_d = 1'b0;
          broadcast_received_d = 1'b0;
          shutdown_d = '0;
          tf_inhibit_d = 1'b0;
          reset_rt_d = 1'b1;
        end
        ModeSelectedShutdown, ModeSelectedOverride: begin
          selected_word_d = effect_data_i;
        end
        default: begin
        end
      endcase
    end

    // an illegal form of mode code 2 or 18 clears ME and BCR like any other
    // command, but is not kept as the last command
    if (validate_i) begin
      if (!retained) begin
        last_command_d = validate_cmd_i.word;
        last_command_valid_d = 1'b1;
      end
      if (!retained || !validate_cmd_i.legal) begin
        message_error_d = 1'b0;
        broadcast_received_d = 1'b0;
      end
      if (validate_cmd_i.broadcast) begin
        broadcast_received_d = 1'b1;
      end
      if (!validate_cmd_i.legal) begin
        message_error_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      message_error_q <= 1'b0;
      broadcast_received_q <= 1'b0;
      shutdown_q <= '0;
      tf_inhibit_q <= 1'b0;
      last_command_q <= '0;
      last_command_valid_q <= 1'b0;
      last_status_q <= '0;
      selected_word_q <= '0;
      sync_data_q <= '0;
      sync_tag_q <= '0;
      sync_q <= 1'b0;
      reset_rt_q <= 1'b0;
    end else begin
      message_error_q <= message_error_d;
      broadcast_received_q <= broadcast_received_d;
      shutdown_q <= shutdown_d;
      tf_inhibit_q <= tf_inhibit_d;
      last_command_q <= last_command_d;
      last_command_valid_q <= last_command_valid_d;
      last_status_q <= last_status_d;
      selected_word_q <= selected_word_d;
      sync_data_q <= sync_data_d;
      sync_tag_q <= sync_tag_d;
      sync_q <= sync_d;
      reset_rt_q <= reset_rt_d;
    end
  end

  assign message_error_o = message_error_q;
  assign broadcast_received_o = broadcast_received_q;
  assign shutdown_o = shutdown_q;
  assign tf_inhibit_o = tf_inhibit_q;
  assign last_command_o = last_command_q;
  assign last_command_valid_o = last_command_valid_q;
  assign last_status_o = last_status_q;
  assign selected_word_o = selected_word_q;
  assign sync_data_o = sync_data_q;
  assign sync_tag_o = sync_tag_q;
  assign sync_o = sync_q;
  assign reset_rt_o = reset_rt_q;

  // only the command word of a mode code matters here
  logic unused_cmd;
  assign unused_cmd = ^{effect_cmd_i.broadcast, effect_cmd_i.mode, effect_cmd_i.legal,
                        effect_cmd_i.words, effect_cmd_i.sender_of_broadcast,
                        effect_cmd_i.log_success, effect_cmd_i.irq, validate_cmd_i.bus,
                        validate_cmd_i.tag, validate_cmd_i.words,
                        validate_cmd_i.sender_of_broadcast, validate_cmd_i.log_success,
                        validate_cmd_i.irq, effect_field.rt, effect_field.transmit,
                        effect_field.subaddress, validate_field.rt, validate_field.transmit,
                        validate_field.subaddress};

`ifndef SYNTHESIS
  `EP_ASSERT(EffectIsMode_A, effect_i |-> effect_cmd_i.mode && effect_cmd_i.legal)
  `EP_ASSERT(EffectNotError_A, !(effect_i && error_i))
  `EP_ASSERT_KNOWN(ControlKnown_A, {validate_i, error_i, effect_i, sent_i})
  `EP_COVER(ShutdownBoth_C, &shutdown_q)
  `EP_COVER(ResetRt_C, reset_rt_q)
  `EP_COVER(EndAndValidate_C, error_i && validate_i)
`endif

endmodule
