module ep_log_observer
  import ep_common_pkg::*;
  import ep_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  log_cfg_t                  cfg_i,
    input  logic                      restart_i,
    input  logic      [LogIndexW-1:0] wr_index_i,
    input  logic      [LogIndexW-1:0] rd_index_i,
    input  logic                      row_write_i,
    input  ram_addr_t                 row_addr_i,
    output logic                      slot_ok_o,
    output logic                      advanced_o,
    output logic                      rows_done_o,
    output logic      [LogIndexW-1:0] wr_before_o,
    output logic      [LogIndexW-1:0] unread_o,
    output logic      [LogIndexW-1:0] mask_o
);

  logic [LogIndexW-1:0] entry;
  logic row0_q;
  logic row1_q;
  logic restart_q;
  logic [LogIndexW-1:0] wr_q;

  // rows of the entry at the write index, row 0 first
  assign mask_o = LogIndexW'((1 << cfg_i.size_log2) - 1);
  assign entry = cfg_i.base + wr_index_i;
  assign slot_ok_o = (row_addr_i[RamAddrW-1:1] == entry);
  assign advanced_o = !restart_q && (wr_index_i != wr_q);
  assign rows_done_o = row1_q;
  assign wr_before_o = wr_q;
  assign unread_o = (wr_index_i - rd_index_i) & mask_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row0_q <= 1'b0;
      row1_q <= 1'b0;
      restart_q <= 1'b0;
      wr_q <= '0;
    end else begin
      restart_q <= restart_i;
      wr_q <= wr_index_i;
      if (restart_i || advanced_o) begin
        row0_q <= 1'b0;
        row1_q <= 1'b0;
      end
      if (!restart_i && row_write_i && slot_ok_o) begin
        if (!row_addr_i[0]) begin
          row0_q <= 1'b1;
        end else if (row0_q) begin
          row1_q <= 1'b1;
        end
      end
    end
  end

endmodule
