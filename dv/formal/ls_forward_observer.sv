module ls_forward_observer
  import ep_lockstep_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       pick_i,
    input  word_addr_t watch_addr_i,
    input  logic       store_gnt_i,
    input  logic       load_gnt_i,
    input  logic       normal_i,
    input  word_addr_t word_addr_i,
    input  be_t        be_i,
    input  data_t      data_i,
    input  logic       flush_i,
    input  logic       drain_start_i,
    input  logic       drop_i,
    input  logic       sys_req_i,
    input  logic       sys_gnt_i,
    input  logic       sys_rvalid_i,
    input  data_t      sys_rdata_i,
    input  logic       sys_err_i,
    input  logic       core_rvalid_i,
    input  data_t      core_rdata_i,
    input  logic       core_err_i,
    output logic       load_data_ok_o,
    output logic       answer_o,
    output data_t      answer_data_o,
    output logic       forward_seen_o,
    output logic       mixed_seen_o
);

  localparam int unsigned ByteW = 8;

  // youngest buffered byte of the watched word
  be_t   held_q;
  data_t held_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      held_data_q <= '0;
    end else if (flush_i || drain_start_i) begin
      held_q <= '0;
    end else if (store_gnt_i && (word_addr_i == watch_addr_i)) begin
      held_q <= held_q | be_i;
      for (int b = 0; b < BeW; b++) begin
        if (be_i[b]) begin
          held_data_q[b*ByteW+:ByteW] <= data_i[b*ByteW+:ByteW];
        end
      end
    end
  end

  // system requests in flight
  logic [3:0] sys_outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sys_outstanding_q <= '0;
    end else begin
      sys_outstanding_q <= sys_outstanding_q + 4'(sys_req_i && sys_gnt_i) - 4'(sys_rvalid_i);
    end
  end

  // one watched load: granted, presented to the system, issued, answered
  typedef enum logic [2:0] {
    LOAD_NONE,
    LOAD_SLICE,
    LOAD_ISSUED,
    LOAD_ANSWER
  } load_e;

  load_e      load_q;
  be_t        mask_q;
  data_t      forward_q;
  logic [3:0] ahead_q;
  data_t      expected_q;
  logic       err_q;
  logic       kept_q;
  logic       answered;

  data_t      merged;

  assign answered = (load_q == LOAD_ISSUED) && sys_rvalid_i && (ahead_q == '0);

  always_comb begin
    merged = sys_rdata_i;
    for (int b = 0; b < BeW; b++) begin
      if (mask_q[b] && !sys_err_i) begin
        merged[b*ByteW+:ByteW] = forward_q[b*ByteW+:ByteW];
      end
    end
  end

  assign answer_o = answered && !drop_i;
  assign answer_data_o = merged;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= LOAD_NONE;
      mask_q <= '0;
      forward_q <= '0;
      ahead_q <= '0;
      expected_q <= '0;
      err_q <= 1'b0;
      kept_q <= 1'b0;
    end else begin
      unique case (load_q)
        LOAD_NONE: begin
          if (pick_i && load_gnt_i && normal_i && (word_addr_i == watch_addr_i)) begin
            load_q <= LOAD_SLICE;
            mask_q <= held_q;
            forward_q <= held_data_q;
          end
        end
        LOAD_SLICE: begin
          if (sys_req_i && sys_gnt_i) begin
            load_q  <= LOAD_ISSUED;
            ahead_q <= sys_outstanding_q - 4'(sys_rvalid_i);
          end
        end
        LOAD_ISSUED: begin
          if (answered) begin
            load_q <= LOAD_ANSWER;
            err_q <= sys_err_i;
            kept_q <= !drop_i;
            expected_q <= merged;
          end else if (sys_rvalid_i) begin
            ahead_q <= ahead_q - 1'b1;
          end
        end
        default: begin
          load_q <= LOAD_NONE;
        end
      endcase
    end
  end

  assign load_data_ok_o = !((load_q == LOAD_ANSWER) && kept_q) ||
      (core_rvalid_i && (core_rdata_i == expected_q) && (core_err_i == err_q));

  // cases the proof must reach
  assign forward_seen_o = (load_q == LOAD_ANSWER) && kept_q && (mask_q != '0) && !err_q;
  assign mixed_seen_o = forward_seen_o && (mask_q != '1);

endmodule
