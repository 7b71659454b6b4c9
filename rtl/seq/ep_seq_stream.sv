`include "ep_assert.svh"

module ep_seq_stream
  import ep_common_pkg::*;
  import ep_seq_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              begin_i,
    input  logic              stop_i,
    input  send_plan_t        plan_i,
    input  logic       [15:0] command1_i,
    input  logic       [15:0] command2_i,
    input  ram_addr_t         buffer_i,
    input  logic              started_i,
    input  logic              word_ready_i,
    input  logic              mid_parity_i,
    output logic              word_valid_o,
    output tx_word_t          word_o,
    output logic              word_first_o,
    output logic              last_parity_o,
    output logic              busy_o,
    output ram_req_t          ram_req_o,
    input  ram_rsp_t          ram_rsp_i
);

  logic live_q;
  logic live_d;
  logic running_q;
  logic running_d;
  logic [WordCountW-1:0] next_q;
  logic [WordCountW-1:0] next_d;
  logic [WordCountW-1:0] parity_q;
  logic [WordCountW-1:0] parity_d;
  logic [1:0] lane_q;
  logic [1:0] lane_d;
  ram_data_t row_q;
  ram_data_t row_d;
  logic row_valid_q;
  logic row_valid_d;
  logic read_q;
  logic read_d;
  logic read_wait_q;
  logic read_wait_d;
  ram_addr_t read_addr_q;
  ram_addr_t read_addr_d;

  logic first;
  logic more;
  logic take;
  logic [WordCountW-1:0] taken;
  logic last_word;
  logic [15:0] lane_word;

  // word selection
  assign first = begin_i || (live_q && (next_q == '0));
  assign more = live_q && running_q && (next_q < plan_i.send_total);
  assign lane_word = row_q[16*lane_q+:16];

  always_comb begin
    word_valid_o = 1'b0;
    word_o = '{sync: SYNC_CMD, data: command1_i};
    if (first) begin
      word_valid_o = 1'b1;
    end else if (plan_i.send_command2) begin
      word_valid_o = more;
      word_o = '{sync: SYNC_CMD, data: command2_i};
    end else begin
      word_valid_o = more && row_valid_q;
      word_o = '{sync: SYNC_DATA, data: lane_word};
    end
  end

  assign word_first_o = first;
  assign take = word_valid_o && word_ready_i;
  assign taken = first ? WordCountW'(1) : next_q + WordCountW'(1);
  assign last_word = (taken == plan_i.send_total);

  // the mid-parity crossing of the last word is P
  assign last_parity_o = running_q && mid_parity_i &&
      (parity_q == plan_i.send_total - WordCountW'(1));

  always_comb begin
    live_d = live_q;
    running_d = running_q;
    next_d = next_q;
    parity_d = parity_q;
    lane_d = lane_q;
    row_d = row_q;
    row_valid_d = row_valid_q;
    read_d = read_q;
    read_wait_d = read_wait_q;
    read_addr_d = read_addr_q;

    if (started_i) begin
      running_d = 1'b1;
    end
    if (running_q && mid_parity_i) begin
      parity_d = parity_q + WordCountW'(1);
    end
    if (last_parity_o) begin
      running_d = 1'b0;
    end

    // words to the encoder, with the next row read when a row's last lane is taken
    if (take) begin
      next_d = taken;
      if (!first && plan_i.send_ram) begin
        lane_d = lane_q + 2'd1;
        if ((lane_q == 2'd3) && !last_word) begin
          row_valid_d = 1'b0;
          read_d = 1'b1;
          read_addr_d = read_addr_q + RamAddrW'(1);
        end
      end
      if (last_word) begin
        live_d = 1'b0;
      end
    end

    // ram read
    if (read_q && ram_rsp_i.gnt) begin
      read_d = 1'b0;
      read_wait_d = 1'b1;
    end
    if (read_wait_q && ram_rsp_i.rvalid) begin
      read_wait_d = 1'b0;
      row_d = ram_rsp_i.rdata;
      row_valid_d = 1'b1;
    end

    if (stop_i) begin
      live_d = 1'b0;
      running_d = 1'b0;
    end

    if (begin_i) begin
      live_d = !(take && last_word);
      running_d = 1'b0;
      parity_d = '0;
      lane_d = '0;
      row_valid_d = 1'b0;
      read_d = plan_i.send_ram;
      read_addr_d = buffer_i;
      next_d = take ? taken : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      running_q <= 1'b0;
      next_q <= '0;
      parity_q <= '0;
      lane_q <= '0;
      row_q <= '0;
      row_valid_q <= 1'b0;
      read_q <= 1'b0;
      read_wait_q <= 1'b0;
      read_addr_q <= '0;
    end else begin
      live_q <= live_d;
      running_q <= running_d;
      next_q <= next_d;
      parity_q <= parity_d;
      lane_q <= lane_d;
      row_q <= row_d;
      row_valid_q <= row_valid_d;
      read_q <= read_d;
      read_wait_q <= read_wait_d;
      read_addr_q <= read_addr_d;
    end
  end

  assign busy_o = read_q || read_wait_q;

  always_comb begin
    ram_req_o = '0;
    ram_req_o.req = read_q;
    ram_req_o.addr = read_addr_q;
  end

`ifndef SYNTHESIS
  `EP_ASSERT(BeginIdle_A, begin_i |-> !live_q && !running_q && !busy_o)
  `EP_ASSERT(StartAfterFirst_A, started_i |-> !live_q || (next_q != '0))
  `EP_ASSERT(OneRead_A, read_q |-> !read_wait_q)
  `EP_ASSERT(ReadReturns_A, ram_rsp_i.rvalid |-> read_wait_q)
  `EP_ASSERT(WordStable_A, word_valid_o && !word_ready_i && !stop_i |=> word_valid_o && $stable
                           (word_o) && $stable(word_first_o))
  `EP_COVER(RowRead_C, take && plan_i.send_ram && (lane_q == 2'd3) && !last_word)
`endif

endmodule
