module ep_host_first #(
    parameter int unsigned Width = 5,
    parameter int unsigned IndexW = 3,
    parameter type payload_t = logic
) (
    input  logic     [ Width-1:0] request_i,
    input  payload_t [ Width-1:0] payload_i,
    output logic                  any_o,
    output logic     [IndexW-1:0] index_o,
    output payload_t              payload_o
);

  // lowest index first
  always_comb begin
    any_o     = 1'b0;
    index_o   = '0;
    payload_o = '0;
    for (int i = Width - 1; i >= 0; i--) begin
      if (request_i[i]) begin
        any_o     = 1'b1;
        index_o   = IndexW'(i);
        payload_o = payload_i[i];
      end
    end
  end

endmodule
