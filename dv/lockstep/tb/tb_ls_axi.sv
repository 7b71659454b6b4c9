`timescale 1ns / 1ps

module tb_ls_axi #(
    parameter int unsigned AddrW = 15
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [63:0] time_i,

    output logic             awvalid_o,
    input  logic             awready_i,
    output logic [AddrW-1:0] awaddr_o,
    output logic [      2:0] awprot_o,
    output logic             wvalid_o,
    input  logic             wready_i,
    output logic [     31:0] wdata_o,
    output logic [      3:0] wstrb_o,
    input  logic             bvalid_i,
    output logic             bready_o,
    input  logic [      1:0] bresp_i,
    output logic             arvalid_o,
    input  logic             arready_i,
    output logic [AddrW-1:0] araddr_o,
    output logic [      2:0] arprot_o,
    input  logic             rvalid_i,
    output logic             rready_o,
    input  logic [     31:0] rdata_i,
    input  logic [      1:0] rresp_i
);

  // python fills in a transfer and moves go, then waits for done to move
  logic [31:0] go;
  logic [31:0] seen;
  logic [31:0] done;
  logic write;
  logic [31:0] address;
  logic [31:0] write_data;
  logic [3:0] strobe;
  int unsigned count;
  int unsigned timeout;
  logic reset_drop;

  logic [1:0] response;
  logic [31:0] read_data;
  logic timed_out;
  logic lost;
  logic [63:0] done_time;

  typedef enum logic [1:0] {
    AXI_IDLE,
    AXI_WRITE,
    AXI_READ
  } axi_state_e;

  axi_state_e state;
  int unsigned waited;
  int unsigned address_taken;
  int unsigned data_taken;
  int unsigned answered;

  initial begin
    go = '0;
    seen = '0;
    done = '0;
    write = 1'b0;
    address = '0;
    write_data = '0;
    strobe = 4'hf;
    count = 1;
    timeout = 1000;
    reset_drop = 1'b0;
    response = '0;
    read_data = '0;
    timed_out = 1'b0;
    lost = 1'b0;
    done_time = '0;
    state = AXI_IDLE;
    waited = 0;
    address_taken = 0;
    data_taken = 0;
    answered = 0;
    awvalid_o = 1'b0;
    awaddr_o = '0;
    awprot_o = '0;
    wvalid_o = 1'b0;
    wdata_o = '0;
    wstrb_o = '0;
    bready_o = 1'b0;
    arvalid_o = 1'b0;
    araddr_o = '0;
    arprot_o = '0;
    rready_o = 1'b0;
  end

  // counts a response, and the last one of the transfer ends it
  function automatic logic last_answer();
    answered = answered + 1;
    waited = 0;
    if (answered != count) return 1'b0;
    done_time = time_i;
    state = AXI_IDLE;
    done = done + 1;
    return 1'b1;
  endfunction

  // The results are set at the edge, so python resumes with them in place.
  // A transfer of count accesses keeps its valids high until count of them
  // are taken, so that each access is presented back to back with the last.
  always @(posedge clk_i) begin
    case (state)
      AXI_IDLE: begin
        if (go != seen) begin
          seen = go;
          waited = 0;
          timed_out = 1'b0;
          lost = 1'b0;
          address_taken = 0;
          data_taken = 0;
          answered = 0;
          if (write) begin
            awaddr_o <= AddrW'(address);
            wdata_o <= write_data;
            wstrb_o <= strobe;
            awvalid_o <= 1'b1;
            wvalid_o <= 1'b1;
            bready_o <= 1'b1;
            state = AXI_WRITE;
          end else begin
            araddr_o <= AddrW'(address);
            arvalid_o <= 1'b1;
            rready_o <= 1'b1;
            state = AXI_READ;
          end
        end
      end

      AXI_WRITE: begin
        waited = waited + 1;
        if (awvalid_o && awready_i) begin
          address_taken = address_taken + 1;
          if (address_taken == count) awvalid_o <= 1'b0;
        end
        if (wvalid_o && wready_i) begin
          data_taken = data_taken + 1;
          if (data_taken == count) wvalid_o <= 1'b0;
        end
        if (bvalid_i && answered < address_taken && answered < data_taken) begin
          response = bresp_i;
          if (last_answer()) bready_o <= 1'b0;
        end else if (waited > timeout) begin
          awvalid_o <= 1'b0;
          wvalid_o <= 1'b0;
          bready_o <= 1'b0;
          timed_out = 1'b1;
          state = AXI_IDLE;
          done = done + 1;
        end
      end

      AXI_READ: begin
        waited = waited + 1;
        if (arvalid_o && arready_i) begin
          address_taken = address_taken + 1;
          if (address_taken == count) arvalid_o <= 1'b0;
        end
        if (rvalid_i && answered < address_taken) begin
          response = rresp_i;
          read_data = rdata_i;
          if (last_answer()) rready_o <= 1'b0;
        end else if (waited > timeout) begin
          arvalid_o <= 1'b0;
          rready_o <= 1'b0;
          timed_out = 1'b1;
          state = AXI_IDLE;
          done = done + 1;
        end
      end

      default: state = AXI_IDLE;
    endcase
  end

  // With reset_drop set the valids and readies fall as rst_ni is asserted,
  // as an AXI manager must drive them in reset, and the transfer in progress
  // ends as lost.
  always @(negedge rst_ni) begin
    if (reset_drop) begin
      awvalid_o <= 1'b0;
      wvalid_o <= 1'b0;
      bready_o <= 1'b0;
      arvalid_o <= 1'b0;
      rready_o <= 1'b0;
      if (state != AXI_IDLE) begin
        lost = 1'b1;
        state = AXI_IDLE;
        done = done + 1;
      end
    end
  end

endmodule
