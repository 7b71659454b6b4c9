module ls_drain_observer
  import ep_lockstep_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       pick_i,
    input  logic       store_gnt_i,
    input  logic       load_gnt_i,
    input  word_addr_t word_addr_i,
    input  be_t        be_i,
    input  data_t      data_i,
    input  logic       device_i,
    input  logic       flush_i,
    input  logic       drain_i,
    input  logic       drain_start_i,
    input  logic       drain_done_i,
    input  logic       sys_req_i,
    input  logic       sys_we_i,
    input  logic       sys_gnt_i,
    input  addr_t      sys_addr_i,
    input  be_t        sys_be_i,
    input  data_t      sys_wdata_i,
    output logic       write_in_drain_ok_o,
    output logic       write_count_ok_o,
    output logic       watched_write_ok_o,
    output logic       watched_drained_ok_o,
    output logic       merge_seen_o,
    output logic       watched_checked_o
);

  localparam int unsigned ByteW = 8;

  function automatic data_t byte_mask(input be_t be);
    data_t mask;
    for (int b = 0; b < BeW; b++) begin
      mask[b*ByteW+:ByteW] = {ByteW{be[b]}};
    end
    return mask;
  endfunction

  // the buffer as the rules build it: entry count, youngest entry, open flag
  logic [StoreCountW-1:0] count_q;
  word_addr_t             youngest_addr_q;
  logic                   youngest_device_q;
  logic                   open_q;
  logic                   merge;

  assign merge = store_gnt_i && open_q && (count_q != '0) && !youngest_device_q && !device_i &&
      (word_addr_i == youngest_addr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      youngest_addr_q <= '0;
      youngest_device_q <= 1'b0;
      open_q <= 1'b0;
    end else if (flush_i || drain_start_i) begin
      count_q <= '0;
      open_q  <= 1'b0;
    end else if (store_gnt_i) begin
      open_q <= 1'b1;
      if (!merge) begin
        count_q <= count_q + 1'b1;
        youngest_addr_q <= word_addr_i;
        youngest_device_q <= device_i;
      end
    end else if (load_gnt_i) begin
      open_q <= 1'b0;
    end
  end

  // writes of the drain in progress
  logic [StoreCountW-1:0] total_q;
  logic [StoreCountW-1:0] written_q;
  logic                   write;

  assign write = sys_req_i && sys_we_i && sys_gnt_i;
  assign write_in_drain_ok_o = !(sys_req_i && sys_we_i) || drain_i;
  assign write_count_ok_o = (!write || (written_q < total_q)) && (!drain_done_i || (written_q == total_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q <= '0;
      written_q <= '0;
    end else if (drain_start_i) begin
      total_q <= count_q;
      written_q <= '0;
    end else if (write) begin
      written_q <= written_q + 1'b1;
    end
  end

  // one watched store: its entry, the bytes no later merge overwrote, and
  // every byte of the entry when it opened the entry
  typedef enum logic [1:0] {
    WATCH_NONE,
    WATCH_BUFFERED,
    WATCH_DRAINING
  } watch_e;

  watch_e                 watch_q;
  logic [StoreCountW-1:0] index_q;
  word_addr_t             addr_q;
  data_t                  data_q;
  be_t                    live_q;
  be_t                    entry_be_q;
  logic                   opened_q;
  logic                   written_out_q;
  logic                   take;
  logic                   merged_into;
  logic                   watched_write;

  assign take = pick_i && store_gnt_i && (watch_q == WATCH_NONE);
  assign merged_into = merge && (watch_q == WATCH_BUFFERED) && (index_q == count_q - 1'b1);
  assign watched_write = write && (watch_q == WATCH_DRAINING) && (written_q == index_q);

  data_t live_mask;

  assign live_mask = byte_mask(live_q);
  assign watched_write_ok_o = !watched_write ||
      ((sys_addr_i == {addr_q, 2'b00}) && ((sys_be_i & live_q) == live_q) &&
       (!opened_q || (sys_be_i == entry_be_q)) &&
       ((sys_wdata_i & live_mask) == (data_q & live_mask)));
  assign watched_drained_ok_o = !((watch_q == WATCH_DRAINING) && drain_done_i) || written_out_q ||
      watched_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q <= WATCH_NONE;
      index_q <= '0;
      addr_q <= '0;
      data_q <= '0;
      live_q <= '0;
      entry_be_q <= '0;
      opened_q <= 1'b0;
      written_out_q <= 1'b0;
    end else begin
      if (take) begin
        watch_q <= WATCH_BUFFERED;
        index_q <= merge ? count_q - 1'b1 : count_q;
        addr_q <= word_addr_i;
        data_q <= data_i;
        live_q <= be_i;
        entry_be_q <= be_i;
        opened_q <= !merge;
        written_out_q <= 1'b0;
      end else if (merged_into) begin
        live_q <= live_q & ~be_i;
        entry_be_q <= entry_be_q | be_i;
      end
      if (watch_q == WATCH_BUFFERED) begin
        if (flush_i) begin
          watch_q <= WATCH_NONE;
        end else if (drain_start_i) begin
          watch_q <= WATCH_DRAINING;
        end
      end
      if (watched_write) begin
        written_out_q <= 1'b1;
      end
      if ((watch_q == WATCH_DRAINING) && drain_done_i) begin
        watch_q <= WATCH_NONE;
      end
    end
  end

  // cases the proof must reach
  assign merge_seen_o = merged_into;
  assign watched_checked_o = watched_write && (live_q != entry_be_q);

endmodule
