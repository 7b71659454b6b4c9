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

  `include "ep_assert.svh"

  localparam int unsigned NumSlots = 2;

  slot_code_t code_q[NumSlots][StateWords];
  logic committed_q;
  logic valid_q;

  // write port
  logic [SlotCheckW-1:0] write_check;
  data_t unused_write_data;
  logic unused_write_corrected;
  logic unused_write_error;

  ep_lockstep_secded u_encode (
      .data_i         (write_data_i),
      .check_i        ('0),
      .check_o        (write_check),
      .data_o         (unused_write_data),
      .corrected_o    (unused_write_corrected),
      .uncorrectable_o(unused_write_error)
  );

  // the free slot is always the one not committed, also while none is valid
  always_ff @(posedge clk_i) begin
    if (write_i && (int'(write_index_i) < StateWords)) begin
      code_q[!committed_q][write_index_i] <= {write_check, write_data_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= 1'b0;
      valid_q <= 1'b0;
    end else if (clear_i) begin
      valid_q <= 1'b0;
    end else if (commit_i) begin
      committed_q <= !committed_q;
      valid_q <= 1'b1;
    end
  end

  assign valid_o = valid_q;

  // restore port
  slot_code_t restore_code;
  logic [SlotCheckW-1:0] unused_restore_check;

  assign restore_code = (int'(restore_index_i) < StateWords) ? code_q[committed_q][restore_index_i] : '0;

  ep_lockstep_secded u_restore (
      .data_i         (restore_code[DataW-1:0]),
      .check_i        (restore_code[SlotCodeW-1:DataW]),
      .check_o        (unused_restore_check),
      .data_o         (restore_data_o),
      .corrected_o    (restore_corrected_o),
      .uncorrectable_o(restore_error_o)
  );

  // host window
  slot_code_t window_code;
  data_t window_data;
  data_t window_data_q;
  logic [SlotCheckW-1:0] unused_window_check;
  logic unused_window_corrected;
  logic unused_window_error;

  assign window_code = (int'(window_index_i) < StateWords) ? code_q[committed_q][window_index_i] : '0;

  ep_lockstep_secded u_window (
      .data_i         (window_code[DataW-1:0]),
      .check_i        (window_code[SlotCodeW-1:DataW]),
      .check_o        (unused_window_check),
      .data_o         (window_data),
      .corrected_o    (unused_window_corrected),
      .uncorrectable_o(unused_window_error)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_data_q <= '0;
    end else begin
      window_data_q <= valid_q ? window_data : '0;
    end
  end

  assign window_data_o = window_data_q;

`ifndef SYNTHESIS
  `EP_ASSERT(CommitAlone_A, !(commit_i && (clear_i || write_i)))
  `EP_ASSERT(WriteInRange_A, write_i |-> int'(write_index_i) < StateWords)
  `EP_ASSERT(RestoreVerdict_A, valid_q |-> !(restore_corrected_o && restore_error_o))
  `EP_ASSERT_KNOWN(ControlKnown_A, {clear_i, write_i, commit_i, committed_q, valid_q})
  `EP_COVER(RestoreCorrected_C, valid_q && restore_corrected_o)
  `EP_COVER(RestoreError_C, valid_q && restore_error_o)
`endif

endmodule
