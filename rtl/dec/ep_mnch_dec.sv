module ep_mnch_dec
  import ep_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  input  chip_time_t time_i,
  input  logic       rx_p_i,
  input  logic       rx_n_i,
  input  logic       blank_i,
  output logic       sync_valid_o,
  output sync_e      sync_type_o,
  output chip_time_t sync_tag_o,
  output logic       word_valid_o,
  output rx_word_t   word_o,
  output logic       hold_o,
  output logic       receiving_o,
  output logic       end_o
);
endmodule
