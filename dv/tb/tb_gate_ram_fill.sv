// the macro powers up with arbitrary contents and tests read rows before they
// write them, so the kit's model is filled with random words at time 0
module tb_gate_ram_fill;

  initial begin
    foreach (SRAM_1P_behavioral_bm_bist.memory[row]) begin
      SRAM_1P_behavioral_bm_bist.memory[row] = {$urandom, $urandom};
    end
  end

endmodule

bind SRAM_1P_behavioral_bm_bist tb_gate_ram_fill u_fill ();
