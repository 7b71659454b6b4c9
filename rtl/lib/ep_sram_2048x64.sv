module ep_sram_2048x64
  import ep_pkg::*;
(
  input  logic      clk_i,
  input  logic      req_i,
  input  logic      write_i,
  input  ram_addr_t addr_i,
  input  ram_data_t wdata_i,
  input  ram_data_t wmask_i,
  output ram_data_t rdata_o
);
endmodule
