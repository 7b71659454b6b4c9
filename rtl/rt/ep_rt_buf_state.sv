`include "ep_assert.svh"

module ep_rt_buf_state
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  rt_desc_index_t                index_i,
    output logic                          current_o,
    output logic                          fresh_o,
    output logic                          applied_o,
    output word_addr_t                    pointer_o,
    output logic                          locked_o,
    input  logic                          write_i,
    input  logic                          write_current_i,
    input  logic                          write_fresh_i,
    input  logic                          write_applied_i,
    input  word_addr_t                    write_pointer_i,
    input  logic                          open_i,
    input  rt_desc_index_t                open_index_i,
    input  logic                          row_done_i,
    input  logic                          lock_apply_i,
    input  logic           [AxiDataW-1:0] lock_value_i,
    output logic                          lock_busy_o,
    output ram_req_t                      ram_req_o,
    input  logic                          ram_gnt_i
);

  logic           [     NumRtDescs-1:0] current_q;
  logic           [     NumRtDescs-1:0] current_d;
  logic           [     NumRtDescs-1:0] fresh_q;
  logic           [     NumRtDescs-1:0] fresh_d;
  logic           [     NumRtDescs-1:0] applied_q;
  logic           [     NumRtDescs-1:0] applied_d;
  word_addr_t     [     NumRtDescs-1:0] pointer_q;
  word_addr_t     [     NumRtDescs-1:0] pointer_d;
  logic           [     NumRtDescs-1:0] dirty_q;
  logic           [     NumRtDescs-1:0] dirty_d;
  logic           [     NumRtDescs-1:0] waiting_q;
  logic           [     NumRtDescs-1:0] waiting_d;
  logic           [NumSubaddresses-1:0] locked_q;
  logic           [NumSubaddresses-1:0] locked_d;

  logic                                 pick_any;
  rt_desc_index_t                       pick;
  logic                                 writing_q;
  rt_desc_index_t                       writing_index_q;
  rt_desc_state_t                       row;

  // flops of the open message's descriptor
  assign current_o = current_q[index_i];
  assign fresh_o   = fresh_q[index_i];
  assign applied_o = applied_q[index_i];
  assign pointer_o = pointer_q[index_i];
  assign locked_o  = !index_i[RtDescIndexW-1] && locked_q[index_i[RtDescIndexW-2:0]];

  always_comb begin
    current_d = current_q;
    fresh_d   = fresh_q;
    applied_d = applied_q;
    pointer_d = pointer_q;
    dirty_d   = dirty_q;
    waiting_d = waiting_q & dirty_q;
    locked_d  = locked_q;

    // row writes, lane 0 only, and the open descriptor's full row
    if (writing_q && ram_gnt_i) begin
      dirty_d[writing_index_q] = 1'b0;
    end
    if (row_done_i) begin
      dirty_d[index_i] = 1'b0;
    end

    // open descriptor
    if (write_i) begin
      current_d[index_i] = write_current_i;
      fresh_d[index_i]   = write_fresh_i;
      applied_d[index_i] = write_applied_i;
      pointer_d[index_i] = write_pointer_i;
      dirty_d[index_i]   = 1'b1;
    end

    // lock register; an unlock flips a receive subaddress whose other buffer is
    // fresh, except the open one, whose flip is decided at its end
    if (lock_apply_i) begin
      for (int s = 1; s < NumSubaddresses - 1; s++) begin
        locked_d[s] = lock_value_i[s];
        if (locked_q[s] != lock_value_i[s]) begin
          waiting_d[s] = 1'b1;
        end
        if (locked_q[s] && !lock_value_i[s] && fresh_q[s] &&
            !(open_i && (open_index_i == RtDescIndexW'(s)))) begin
          current_d[s] = !current_q[s];
          fresh_d[s]   = 1'b0;
          dirty_d[s]   = 1'b1;
          waiting_d[s] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= '0;
      fresh_q   <= '0;
      applied_q <= '0;
      pointer_q <= '0;
      dirty_q   <= '0;
      waiting_q <= '0;
      locked_q  <= '0;
    end else begin
      current_q <= current_d;
      fresh_q   <= fresh_d;
      applied_q <= applied_d;
      pointer_q <= pointer_d;
      dirty_q   <= dirty_d;
      waiting_q <= waiting_d;
      locked_q  <= locked_d;
    end
  end

  // a lock write waits for the rows of every subaddress it changed
  assign lock_busy_o = |(waiting_q & dirty_q);

  // dirty rows, lowest index first
  always_comb begin
    pick_any = 1'b0;
    pick = '0;
    for (int i = NumRtDescs - 1; i >= 0; i--) begin
      if (dirty_q[i]) begin
        pick_any = 1'b1;
        pick = RtDescIndexW'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writing_q <= 1'b0;
      writing_index_q <= '0;
    end else if (!writing_q || ram_gnt_i) begin
      writing_q <= pick_any && !(writing_q && (pick == writing_index_q));
      writing_index_q <= pick;
    end
  end

  always_comb begin
    row = '0;
    row.ring_pointer = pointer_q[writing_index_q];
    row.current = current_q[writing_index_q];
    row.fresh = fresh_q[writing_index_q];
    row.swap_applied = applied_q[writing_index_q];
    ram_req_o = '0;
    ram_req_o.req = writing_q;
    ram_req_o.write = 1'b1;
    ram_req_o.addr = RamAddrW'(RtDescRowBase) + RamAddrW'({writing_index_q, 1'b1});
    ram_req_o.wdata = RamDataW'(row);
    ram_req_o.lanes = 4'b0001;
  end

`ifndef SYNTHESIS
  logic open_current;
  assign open_current = current_q[open_index_i];

  `EP_ASSERT(LockKnown_A, lock_apply_i |-> !$isunknown(lock_value_i))
  `EP_ASSERT(WriteKnown_A, write_i |-> !$isunknown({index_i, write_current_i, write_fresh_i,
                                                    write_applied_i, write_pointer_i}))
  `EP_ASSERT(OpenNotFlipped_A, lock_apply_i && open_i && !write_i |=> $stable(open_current))
  `EP_ASSERT(WriterHolds_A, writing_q && !ram_gnt_i |=> writing_q && $stable(writing_index_q))
`endif

endmodule
