module ep_lockstep_host_log
  import ep_lockstep_pkg::*;
#(
    parameter int unsigned OverflowW = 16
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  time_t                  time_i,
    input  logic                   event_valid_i,
    input  event_t                 event_i,
    input  logic                   selftest_valid_i,
    input  event_t                 selftest_i,
    input  logic                   rd_write_i,
    input  logic   [  LogIndexW:0] rd_index_i,
    input  logic                   clear_overflow_i,
    output logic   [  LogIndexW:0] wr_index_o,
    output logic   [  LogIndexW:0] rd_index_o,
    output logic   [OverflowW-1:0] overflow_o,
    output logic                   written_o,
    output logic                   dropped_o,
    input  logic   [LogIndexW-1:0] read_entry_i,
    input  logic   [          1:0] read_word_i,
    output data_t                  read_data_o
);

  `include "ep_assert.svh"

  localparam int unsigned CountW = LogIndexW + 1;
  localparam int unsigned EntryWords = 4;
  localparam logic [OverflowW-1:0] OverflowMax = '1;

  // word 2 of an entry, lowest field first
  typedef struct packed {
    logic                   pass;
    logic                   no_slot;
    logic                   abandoned;
    logic                   device_repeat;
    logic [CompareBitW-1:0] bit_index;
    group_e                 group;
    cause_e                 cause;
    event_e                 kind;
  } info_t;

  typedef struct packed {
    time_t       time_tag;
    info_t       info;
    logic [31:0] value;
  } entry_t;

  function automatic entry_t make_entry(event_t source, time_t stamp);
    entry_t entry;
    entry.time_tag           = stamp;
    entry.info.pass          = source.pass;
    entry.info.no_slot       = source.no_slot;
    entry.info.abandoned     = source.abandoned;
    entry.info.device_repeat = source.device_repeat;
    entry.info.bit_index     = source.bit_index;
    entry.info.group         = source.group;
    entry.info.cause         = source.cause;
    entry.info.kind          = source.kind;
    entry.value              = source.value;
    return entry;
  endfunction

  // room check against the read index before any write of it in this clock
  logic [CountW-1:0] wr_q;
  logic [CountW-1:0] rd_q;
  logic [CountW-1:0] fill;
  logic              first_take;
  logic              second_take;
  logic [       1:0] taken;
  logic [       1:0] dropped;

  assign fill = wr_q - rd_q;
  assign first_take = event_valid_i && (fill < CountW'(LogDepth));
  assign second_take = selftest_valid_i &&
                       (fill < CountW'(event_valid_i ? LogDepth - 1 : LogDepth));
  assign taken = 2'(first_take) + 2'(second_take);
  assign dropped = 2'(event_valid_i && !first_take) + 2'(selftest_valid_i && !second_take);

  // indices
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
      rd_q <= '0;
    end else begin
      wr_q <= wr_q + CountW'(taken);
      if (rd_write_i) begin
        rd_q <= rd_index_i;
      end
    end
  end

  // entries; when both arrive in one clock the checkpoint event goes first
  entry_t                 entry_q      [LogDepth];
  entry_t                 first_entry;
  entry_t                 second_entry;
  logic   [LogIndexW-1:0] first_slot;
  logic   [LogIndexW-1:0] second_slot;

  assign first_entry  = make_entry(event_i, time_i);
  assign second_entry = make_entry(selftest_i, time_i);
  assign first_slot   = wr_q[LogIndexW-1:0];
  assign second_slot  = wr_q[LogIndexW-1:0] + LogIndexW'(first_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < LogDepth; e++) begin
        entry_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < LogDepth; e++) begin
        if (first_take && (first_slot == LogIndexW'(e))) begin
          entry_q[e] <= first_entry;
        end else if (second_take && (second_slot == LogIndexW'(e))) begin
          entry_q[e] <= second_entry;
        end
      end
    end
  end

  // dropped entries, saturating; the clear wins over a drop in its clock
  logic [OverflowW-1:0] overflow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= '0;
    end else if (clear_overflow_i) begin
      overflow_q <= '0;
    end else if (dropped != '0) begin
      if (overflow_q > (OverflowMax - OverflowW'(dropped))) begin
        overflow_q <= OverflowMax;
      end else begin
        overflow_q <= overflow_q + OverflowW'(dropped);
      end
    end
  end

  // host read port
  logic [EntryWords-1:0][31:0] read_words;

  assign read_words = {
    entry_q[read_entry_i].value,
    32'(entry_q[read_entry_i].info),
    entry_q[read_entry_i].time_tag[63:32],
    entry_q[read_entry_i].time_tag[31:0]
  };
  assign read_data_o = read_words[read_word_i];

  assign wr_index_o = wr_q;
  assign rd_index_o = rd_q;
  assign overflow_o = overflow_q;
  assign written_o = taken != '0;
  assign dropped_o = dropped != '0;

  // assertions
  `EP_ASSERT(NoPassRead_A, taken != '0 |=> CountW'(wr_q - $past(rd_q)) <= CountW'(LogDepth))
  `EP_ASSERT(FirstBeforeSecond_A, second_take && event_valid_i |-> first_take)
  `EP_ASSERT(OverflowNoWrap_A, !clear_overflow_i |=> overflow_q >= $past(overflow_q))
  `EP_ASSERT_KNOWN(ValidKnown_A, {event_valid_i, selftest_valid_i, rd_write_i, clear_overflow_i})
  `EP_ASSERT_KNOWN(ReadKnown_A, read_data_o)
  `EP_COVER(BothWritten_C, taken == 2'd2)
  `EP_COVER(OneOfTwoDropped_C, event_valid_i && selftest_valid_i && first_take && !second_take)
  `EP_COVER(ReadMeetsAppend_C, rd_write_i && (taken != '0))
  `EP_COVER(OverflowSaturated_C, overflow_q == OverflowMax && dropped != '0)

endmodule
