`timescale 1ps / 1ps

module tb_line_monitor #(
    // {tx_inh, tx_p, tx_n} of the block when set, {0, p, n} of a line otherwise
    parameter bit Pins = 1'b0,
    parameter int unsigned MaxEdges = 16384
) (
    input logic [2:0] view
);

  // a level is the {p, n} pair of the view, idle while inhibited or unknown
  localparam int Idle = 0;

  /* verilator lint_off UNUSEDSIGNAL */
  int level;
  logic busy;
  longint start_time;
  longint last_time;
  int edges;
  int offset[MaxEdges];
  int value[MaxEdges];
  logic overflow;
  int ends;
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    level = Idle;
    busy = 1'b0;
    start_time = 0;
    last_time = 0;
    edges = 0;
    overflow = 1'b0;
    ends = 0;
  end

  function automatic int level_of(logic [2:0] sample);
    if ($isunknown(sample) || (Pins && sample[2])) return Idle;
    return int'(sample[1:0]);
  endfunction

  // cocotb waits on ends and reads the finished transmission's edges from
  // the arrays, which stay put until the next transmission starts
  always @(view) begin
    automatic int next = level_of(view);
    if (next != level) begin
      last_time = $time;
      level = next;
      if (!busy && next != Idle) begin
        busy = 1'b1;
        start_time = $time;
        edges = 0;
        overflow = 1'b0;
      end
      if (busy) begin
        if (edges < MaxEdges) begin
          offset[edges] = int'($time - start_time);
          value[edges] = next;
          edges = edges + 1;
        end else begin
          overflow = 1'b1;
        end
        if (next == Idle) begin
          busy = 1'b0;
          ends = ends + 1;
        end
      end
    end
  end

endmodule
