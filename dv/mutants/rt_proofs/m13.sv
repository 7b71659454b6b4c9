module rt_mutant_13_proof
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input rt_cfg_t                  cfg_i,
    input logic      [NumBuses-1:0] dec_word_valid_i,
    input rx_word_t  [NumBuses-1:0] dec_word_i,
    input logic                     gnt_i,
    input ram_data_t                rdata_i
);

  // a decoder delivers one word in 1,280 clocks at most, far fewer than this
  localparam int unsigned WordSpacing = 64;
  localparam int unsigned GrantWait = 4;

  logic [NumBuses-1:0] gold_supersede;
  logic gold_cmd_valid;
  rt_cmd_t gold_cmd;
  logic gold_second_valid;
  rt_second_t gold_second;
  ram_req_t gold_ram_req;
  logic [NumBuses-1:0] gate_supersede;
  logic gate_cmd_valid;
  rt_cmd_t gate_cmd;
  logic gate_second_valid;
  rt_second_t gate_second;
  ram_req_t gate_ram_req;
  ram_rsp_t ram_rsp;
  logic powered;

  ep_formal_power u_power (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .powered_o(powered)
  );

  ep_rt_cmd_gold u_gold (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .dec_word_valid_i(dec_word_valid_i),
      .dec_word_i      (dec_word_i),
      .supersede_o     (gold_supersede),
      .cmd_valid_o     (gold_cmd_valid),
      .cmd_o           (gold_cmd),
      .second_valid_o  (gold_second_valid),
      .second_o        (gold_second),
      .ram_req_o       (gold_ram_req),
      .ram_rsp_i       (ram_rsp)
  );

  ep_rt_cmd_gate u_gate (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .dec_word_valid_i(dec_word_valid_i),
      .dec_word_i      (dec_word_i),
      .supersede_o     (gate_supersede),
      .cmd_valid_o     (gate_cmd_valid),
      .cmd_o           (gate_cmd),
      .second_valid_o  (gate_second_valid),
      .second_o        (gate_second),
      .ram_req_o       (gate_ram_req),
      .ram_rsp_i       (ram_rsp)
  );

  // arbiter: grant only a request, read data two clocks after the grant, and
  // a block request waits for one host access at most
  logic [1:0] granted_q;
  logic [$clog2(GrantWait + 1)-1:0] waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= '0;
      waited_q  <= '0;
    end else begin
      granted_q <= {granted_q[0], ram_rsp.gnt};
      waited_q  <= (gold_ram_req.req && !ram_rsp.gnt) ? waited_q + 1'b1 : '0;
    end
  end

  assign ram_rsp.gnt = gnt_i && gold_ram_req.req;
  assign ram_rsp.rvalid = granted_q[1];
  assign ram_rsp.rdata = rdata_i;

  always_comb begin
    if (powered && gold_ram_req.req && (waited_q == GrantWait - 1)) begin
      assume (gnt_i);
    end
  end

  // decoders: words on one bus far apart
  logic [NumBuses-1:0][$clog2(WordSpacing + 1)-1:0] since_q;

  for (genvar bus = 0; bus < NumBuses; bus++) begin : g_bus
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        since_q[bus] <= '0;
      end else if (dec_word_valid_i[bus]) begin
        since_q[bus] <= '0;
      end else if (since_q[bus] != WordSpacing) begin
        since_q[bus] <= since_q[bus] + 1'b1;
      end
    end

    always_comb begin
      if (powered && dec_word_valid_i[bus]) begin
        assume (since_q[bus] == WordSpacing);
      end
    end
  end

  // equal outputs, the command where it is valid
  always_comb begin
    if (powered) begin
      assert ({gold_supersede, gold_cmd_valid, gold_second_valid, gold_second, gold_ram_req} ==
              {gate_supersede, gate_cmd_valid, gate_second_valid, gate_second, gate_ram_req});
      assert (!gold_cmd_valid || (gold_cmd == gate_cmd));
    end
  end

endmodule
