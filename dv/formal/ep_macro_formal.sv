module RM_IHPSG13_1P_2048x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [10:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [10:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);

  // one row is kept, the harness names it; every other row reads as junk
  logic [63:0] row_q;
  logic [63:0] dout_q;
  logic tracked;

  assign tracked = (A_ADDR == ep_arb_formal.tracked_addr_i);

  always_ff @(posedge A_CLK) begin
    if (A_MEN && A_WEN && tracked) begin
      row_q <= (row_q & ~A_BM) | (A_DIN & A_BM);
    end
    if (A_MEN && A_REN) begin
      dout_q <= tracked ? row_q : ep_arb_formal.junk_i;
    end
  end

  assign A_DOUT = dout_q;

  logic unused;
  assign unused = ^{A_DLY, A_BIST_CLK, A_BIST_EN, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR,
                    A_BIST_DIN, A_BIST_BM};

endmodule
