module ep_lockstep_slots
  import ep_lockstep_pkg::*;
#(
    parameter int unsigned StateWords = StateWordsDefault
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        clear_i,
    input  logic        write_i,
    input  state_addr_t write_index_i,
    input  data_t       write_data_i,
    input  logic        commit_i,
    input  state_addr_t restore_index_i,
    output data_t       restore_data_o,
    output logic        restore_corrected_o,
    output logic        restore_error_o,
    input  state_addr_t window_index_i,
    output data_t       window_data_o,
    output logic        valid_o
);

  // slot contents are left free: any word may read back corrected or
  // uncorrectable, so every restore outcome is open to the proof
  (* anyseq *) data_t restore_data;
  (* anyseq *) logic  restore_corrected;
  (* anyseq *) logic  restore_error;
  (* anyseq *) data_t window_data;

  assign restore_data_o = restore_data;
  assign restore_corrected_o = restore_corrected;
  assign restore_error_o = restore_error;
  assign window_data_o = window_data;

  logic valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (clear_i) begin
      valid_q <= 1'b0;
    end else if (commit_i) begin
      valid_q <= 1'b1;
    end
  end

  assign valid_o = valid_q;

  logic unused;
  assign unused = ^{write_i, write_index_i, write_data_i, restore_index_i, window_index_i};

endmodule
