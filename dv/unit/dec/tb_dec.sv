module tb_dec
  import ep_common_pkg::*;
#(
    parameter chip_time_t TimeStart = 64'h0123_4567_89ab_0000
) ();

  logic clk;
  logic rst_n;
  chip_time_t chip_time;
  logic rx_p;
  logic rx_n;
  logic blank;

  logic sync_valid;
  sync_e sync_type;
  chip_time_t sync_tag;
  logic word_valid;
  rx_word_t word;
  logic hold;
  logic receiving;
  logic end_pulse;

  // word fields for the testbench
  logic word_err_manchester;
  logic word_err_parity;
  logic word_err_bit_count;
  logic word_contiguous;
  logic word_command;
  logic [15:0] word_data;
  chip_time_t word_tag;

  // pulse counts catch pulses in back-to-back cycles
  int unsigned word_count;
  int unsigned sync_count;
  int unsigned end_count;

  // 15.625 ns, rising edges at 7.813 ns + k * 15.625 ns
  initial clk = 1'b0;
  always begin
    #7813ps clk = 1'b1;
    #7812ps clk = 1'b0;
  end

  initial chip_time = TimeStart;
  always @(posedge clk) chip_time <= chip_time + 1;

  initial begin
    rst_n = 1'b0;
    rx_p = 1'b0;
    rx_n = 1'b0;
    blank = 1'b0;
    word_count = 0;
    sync_count = 0;
    end_count = 0;
  end

  always @(posedge clk) begin
    if (word_valid) word_count <= word_count + 1;
    if (sync_valid) sync_count <= sync_count + 1;
    if (end_pulse) end_count <= end_count + 1;
  end

  assign word_err_manchester = word.err_manchester;
  assign word_err_parity = word.err_parity;
  assign word_err_bit_count = word.err_bit_count;
  assign word_contiguous = word.contiguous;
  assign word_command = word.sync == SYNC_CMD;
  assign word_data = word.data;
  assign word_tag = word.tag;

  ep_mnch_dec dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .time_i      (chip_time),
      .rx_p_i      (rx_p),
      .rx_n_i      (rx_n),
      .blank_i     (blank),
      .sync_valid_o(sync_valid),
      .sync_type_o (sync_type),
      .sync_tag_o  (sync_tag),
      .word_valid_o(word_valid),
      .word_o      (word),
      .hold_o      (hold),
      .receiving_o (receiving),
      .end_o       (end_pulse)
  );

endmodule
