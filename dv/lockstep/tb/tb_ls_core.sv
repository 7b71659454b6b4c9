`timescale 1ns / 1ps

module tb_ls_core #(
    parameter logic [31:0] ResetVector = 32'h0000_0000,
    parameter int unsigned HaltBound = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // block side
    input  logic        halt_req_i,
    output logic        halted_o,
    output logic        alert_o,
    input  logic        irq_i,
    input  logic [ 5:0] state_addr_i,
    input  logic        state_we_i,
    input  logic [31:0] state_wdata_i,
    output logic [31:0] state_rdata_o,
    output logic        instr_req_o,
    output logic [31:0] instr_addr_o,
    input  logic        instr_gnt_i,
    input  logic        instr_rvalid_i,
    input  logic [31:0] instr_rdata_i,
    input  logic        instr_err_i,
    output logic        data_req_o,
    output logic        data_we_o,
    output logic [ 3:0] data_be_o,
    output logic [31:0] data_addr_o,
    output logic [31:0] data_wdata_o,
    input  logic        data_gnt_i,
    input  logic        data_rvalid_i,
    input  logic [31:0] data_rdata_i,
    input  logic        data_err_i,

    // testbench settings and fault hooks
    input  logic [ 1:0] stores_after_halt_i,
    input  logic        flip_i,
    input  logic [ 5:0] flip_word_i,
    input  logic [ 4:0] flip_bit_i,
    input  logic [ 2:0] corrupt_field_i,
    input  logic [31:0] corrupt_mask_i,
    input  logic        read_corrupt_i,
    input  logic [ 5:0] read_corrupt_word_i,
    input  logic [31:0] read_corrupt_mask_i,
    output logic        read_corrupt_hit_o,
    input  logic        alert_fault_i,
    input  logic        no_halt_i,
    output logic        retire_o,
    output logic        at_stop_o,
    output logic [31:0] pc_o,
    output logic [39:0][31:0] arch_o
);

  localparam int unsigned ArchWords = 40;
  localparam int unsigned PcWord = 32;
  localparam int unsigned CsrFirst = 33;
  localparam logic [11:0] CsrBase = 12'h7c0;
  localparam int unsigned FetchErrorWord = 38;
  localparam int unsigned DataErrorWord = 39;

  // corruptible output fields
  localparam logic [2:0] FieldInstrAddr = 3'd1;
  localparam logic [2:0] FieldDataAddr = 3'd2;
  localparam logic [2:0] FieldDataWdata = 3'd3;
  localparam logic [2:0] FieldDataBe = 3'd4;
  localparam logic [2:0] FieldStateRdata = 3'd5;

  typedef enum logic [2:0] {
    CORE_BOOT,
    CORE_RUN,
    CORE_DATA_REQ,
    CORE_DATA_RESP,
    CORE_HALTED
  } core_state_e;

  typedef struct packed {
    logic [31:0] addr;
    logic [31:0] word;
    logic        err;
    logic        filled;
    logic [1:0]  epoch;
  } fetch_entry_t;

  // architectural state: word 0 is x0, 1 to 31 the registers, 32 the pc,
  // 33 to 39 the csrs 0x7c0 to 0x7c6
  logic [ArchWords-1:0][31:0] arch_q;

  core_state_e state_q;
  logic halted_q;
  logic alert_q;
  logic [31:0] rdata_q;
  logic read_hit_q;
  logic retire_q;
  logic at_stop_q;

  // fetch side: one presented request and a queue of two granted entries
  logic ireq_q;
  logic [31:0] iaddr_q;
  logic [1:0] iepoch_q;
  logic [31:0] fetch_pc_q;
  logic [1:0] epoch_q;
  fetch_entry_t [1:0] queue_q;
  logic [1:0] count_q;

  // data side
  logic dreq_q;
  logic dwe_q;
  logic [3:0] dbe_q;
  logic [31:0] daddr_q;
  logic [31:0] dwdata_q;
  logic [2:0] load_funct_q;
  logic [4:0] load_rd_q;
  logic [1:0] load_offset_q;
  logic [1:0] stores_after_q;

  // back-to-back mode, set by the testbench before the cores leave reset: up
  // to 2 data requests outstanding, stores retiring at their grant and loads
  // at their response
  logic back_to_back;
  logic [1:0] pending_q;
  logic [1:0] pending_load_q;

  // with loads_behind_loads as well, loads also retire at their grant and
  // write their register at the response, so a load or store may follow an
  // outstanding load that it does not depend on
  typedef struct packed {
    logic [2:0] funct;
    logic [4:0] rd;
    logic [1:0] offset;
  } load_slot_t;

  logic loads_behind_loads;
  load_slot_t [1:0] load_slot_q;

  initial loads_behind_loads = 1'b0;
  initial back_to_back = 1'b0;

  function automatic logic [31:0] alu(input logic [2:0] funct, input logic alt, input logic [31:0] a,
                                      input logic [31:0] b);
    case (funct)
      3'b000: return alt ? a - b : a + b;
      3'b001: return a << b[4:0];
      3'b010: return {31'b0, $signed(a) < $signed(b)};
      3'b011: return {31'b0, a < b};
      3'b100: return a ^ b;
      3'b101: return alt ? 32'($signed(a) >>> b[4:0]) : a >> b[4:0];
      3'b110: return a | b;
      default: return a & b;
    endcase
  endfunction

  function automatic logic taken(input logic [2:0] funct, input logic [31:0] a, input logic [31:0] b);
    case (funct)
      3'b000: return a == b;
      3'b001: return a != b;
      3'b100: return $signed(a) < $signed(b);
      3'b101: return $signed(a) >= $signed(b);
      3'b110: return a < b;
      3'b111: return a >= b;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [31:0] load_value(input logic [2:0] funct, input logic [1:0] offset,
                                             input logic [31:0] word);
    logic [31:0] shifted;
    shifted = word >> (8 * offset);
    case (funct)
      3'b000: return {{24{shifted[7]}}, shifted[7:0]};
      3'b001: return {{16{shifted[15]}}, shifted[15:0]};
      3'b100: return {24'b0, shifted[7:0]};
      3'b101: return {16'b0, shifted[15:0]};
      default: return word;
    endcase
  endfunction

  function automatic logic is_store(input logic [31:0] instr);
    return instr[6:0] == 7'b0100011;
  endfunction

  function automatic logic is_memory(input logic [6:0] opcode);
    return opcode == 7'b0100011 || opcode == 7'b0000011;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin : step
    logic [ArchWords-1:0][31:0] arch;
    fetch_entry_t [1:0] queue;
    logic [1:0] count;
    logic [1:0] epoch;
    logic [31:0] fetch_pc;
    logic hold;
    logic redirect;
    logic [31:0] target;
    logic issued_store;
    logic [31:0] instr;
    logic [31:0] pc;
    logic [31:0] rs1;
    logic [31:0] rs2;
    logic [31:0] imm_i;
    logic [31:0] imm_s;
    logic [31:0] imm_b;
    logic [31:0] imm_j;
    logic [31:0] address;
    logic [31:0] csr_old;
    logic [31:0] csr_operand;
    logic [5:0] csr_word;
    logic retired;
    logic stop_loop;
    logic data_retired;
    logic data_busy;
    logic [1:0] pending;
    logic [1:0] pending_load;
    logic [1:0] stores_after;
    load_slot_t [1:0] load_slot;
    logic load_hazard;

    if (!rst_ni) begin
      arch_q <= '0;
      arch_q[PcWord] <= ResetVector;
      state_q <= CORE_BOOT;
      halted_q <= 1'b0;
      alert_q <= 1'b0;
      rdata_q <= '0;
      read_hit_q <= 1'b0;
      retire_q <= 1'b0;
      at_stop_q <= 1'b0;
      ireq_q <= 1'b0;
      iaddr_q <= '0;
      iepoch_q <= '0;
      fetch_pc_q <= ResetVector;
      epoch_q <= '0;
      queue_q <= '0;
      count_q <= '0;
      dreq_q <= 1'b0;
      dwe_q <= 1'b0;
      dbe_q <= '0;
      daddr_q <= '0;
      dwdata_q <= '0;
      load_funct_q <= '0;
      load_rd_q <= '0;
      load_offset_q <= '0;
      stores_after_q <= '0;
      pending_q <= '0;
      pending_load_q <= '0;
      load_slot_q <= '0;
    end else begin
      arch = arch_q;
      queue = queue_q;
      count = count_q;
      epoch = epoch_q;
      fetch_pc = fetch_pc_q;
      hold = halt_req_i && !no_halt_i;
      redirect = 1'b0;
      target = '0;
      issued_store = 1'b0;
      retired = 1'b0;
      stop_loop = 1'b0;
      pc = arch[PcWord];

      // fetch response fills the oldest open entry, then a grant appends
      if (instr_rvalid_i) begin
        if (count != 0 && !queue[0].filled) begin
          queue[0].filled = 1'b1;
          queue[0].word = instr_rdata_i;
          queue[0].err = instr_err_i;
        end else if (count == 2 && !queue[1].filled) begin
          queue[1].filled = 1'b1;
          queue[1].word = instr_rdata_i;
          queue[1].err = instr_err_i;
        end
      end
      if (ireq_q && instr_gnt_i) begin
        queue[count] = '{addr: iaddr_q, word: '0, err: 1'b0, filled: 1'b0, epoch: iepoch_q};
        count = count + 1;
      end

      // responses to fetches before a redirect are dropped
      for (int k = 0; k < 2; k++) begin
        if (count != 0 && queue[0].filled && queue[0].epoch != epoch) begin
          queue[0] = queue[1];
          queue[1] = '0;
          count = count - 1;
        end
      end

      // back-to-back data port: the response, then the grant or withdrawal
      data_retired = 1'b0;
      data_busy = 1'b0;
      pending = pending_q;
      pending_load = pending_load_q;
      stores_after = stores_after_q;
      load_slot = load_slot_q;
      if (back_to_back && state_q == CORE_RUN) begin
        if (data_rvalid_i && pending != 0) begin
          if (pending_load[0] && loads_behind_loads) begin
            if (data_err_i) arch[DataErrorWord] = arch[DataErrorWord] + 1;
            else arch[load_slot[0].rd] = load_value(load_slot[0].funct, load_slot[0].offset, data_rdata_i);
          end else if (pending_load[0]) begin
            if (data_err_i) arch[DataErrorWord] = arch[DataErrorWord] + 1;
            else arch[load_rd_q] = load_value(load_funct_q, load_offset_q, data_rdata_i);
            arch[PcWord] = arch[PcWord] + 4;
            queue[0] = queue[1];
            queue[1] = '0;
            count = count - 1;
            data_retired = 1'b1;
          end else if (data_err_i) begin
            arch[DataErrorWord] = arch[DataErrorWord] + 1;
          end
          pending_load = {1'b0, pending_load[1]};
          load_slot = {load_slot_t'('0), load_slot[1]};
          pending = pending - 1;
        end

        if (dreq_q && data_gnt_i) begin
          pending_load[pending[0]] = !dwe_q;
          load_slot[pending[0]] = '{funct: load_funct_q, rd: load_rd_q, offset: load_offset_q};
          pending = pending + 1;
          dreq_q <= 1'b0;
          if (dwe_q || loads_behind_loads) begin
            arch[PcWord] = arch[PcWord] + 4;
            queue[0] = queue[1];
            queue[1] = '0;
            count = count - 1;
            data_retired = 1'b1;
            if (hold && dwe_q) stores_after = stores_after + 1;
          end
        end else if (dreq_q && hold) begin
          dreq_q <= 1'b0;
          stores_after = 2'd3;
        end else if (dreq_q) begin
          data_busy = 1'b1;
        end
        if (pending_load != 0 && !loads_behind_loads) data_busy = 1'b1;

        pending_q <= pending;
        pending_load_q <= pending_load;
        load_slot_q <= load_slot;
        stores_after_q <= stores_after;
      end
      pc = arch[PcWord];

      // execute
      instr = queue[0].word;
      rs1 = arch[instr[19:15]];
      rs2 = arch[instr[24:20]];
      imm_i = {{20{instr[31]}}, instr[31:20]};
      imm_s = {{20{instr[31]}}, instr[31:25], instr[11:7]};
      imm_b = {{19{instr[31]}}, instr[31], instr[7], instr[30:25], instr[11:8], 1'b0};
      imm_j = {{11{instr[31]}}, instr[31], instr[19:12], instr[20], instr[30:21], 1'b0};
      csr_word = 6'(CsrFirst) + 6'(instr[22:20]);

      // only a memory access that uses no register of an outstanding load
      // may pass it, because the load writes its register at the response
      load_hazard = 1'b0;
      if (back_to_back && loads_behind_loads && pending_load != 0) begin
        if (!is_memory(instr[6:0])) load_hazard = 1'b1;
        for (int k = 0; k < 2; k++) begin
          if (pending_load[k] && load_slot[k].rd != 0 && (load_slot[k].rd == instr[19:15]
              || load_slot[k].rd == (is_store(instr) ? instr[24:20] : instr[11:7]))) begin
            load_hazard = 1'b1;
          end
        end
      end

      case (state_q)
        CORE_BOOT: begin
          if (hold) begin
            halted_q <= 1'b1;
            state_q <= CORE_HALTED;
          end else begin
            state_q <= CORE_RUN;
          end
        end

        CORE_RUN: begin
          if (count != 0 && queue[0].filled && queue[0].addr != pc) begin
            redirect = 1'b1;
            target = pc;
          end else if (count != 0 && queue[0].filled && (!back_to_back || (!data_busy && !load_hazard
                       && (!data_retired || is_memory(instr[6:0])) && (!is_memory(instr[6:0]) || pending < 2)))
                       && (!hold || (is_store(instr) && !queue[0].err
                       && (back_to_back ? stores_after : stores_after_q) < stores_after_halt_i))) begin
            retired = 1'b1;
            if (queue[0].err) begin
              arch[FetchErrorWord] = queue[0].addr;
              arch[PcWord] = pc + 4;
            end else begin
              case (instr[6:0])
                7'b0110111: begin
                  arch[instr[11:7]] = {instr[31:12], 12'b0};
                  arch[PcWord] = pc + 4;
                end
                7'b0010111: begin
                  arch[instr[11:7]] = pc + {instr[31:12], 12'b0};
                  arch[PcWord] = pc + 4;
                end
                7'b1101111: begin
                  arch[instr[11:7]] = pc + 4;
                  redirect = 1'b1;
                  target = pc + imm_j;
                  stop_loop = imm_j == '0;
                end
                7'b1100111: begin
                  arch[instr[11:7]] = pc + 4;
                  redirect = 1'b1;
                  target = (rs1 + imm_i) & ~32'd1;
                end
                7'b1100011: begin
                  if (taken(instr[14:12], rs1, rs2)) begin
                    redirect = 1'b1;
                    target = pc + imm_b;
                  end else begin
                    arch[PcWord] = pc + 4;
                  end
                end
                7'b0000011, 7'b0100011: begin
                  retired = 1'b0;
                  address = rs1 + (instr[5] ? imm_s : imm_i);
                  dreq_q <= 1'b1;
                  dwe_q <= instr[5];
                  daddr_q <= {address[31:2], 2'b00};
                  case (instr[13:12])
                    2'b00: dbe_q <= 4'b0001 << address[1:0];
                    2'b01: dbe_q <= 4'b0011 << address[1:0];
                    default: dbe_q <= 4'b1111;
                  endcase
                  dwdata_q <= rs2 << (8 * address[1:0]);
                  load_funct_q <= instr[14:12];
                  load_rd_q <= instr[11:7];
                  load_offset_q <= address[1:0];
                  if (!back_to_back) state_q <= CORE_DATA_REQ;
                  issued_store = instr[5];
                end
                7'b0010011: begin
                  arch[instr[11:7]] = alu(instr[14:12], instr[14:12] == 3'b101 && instr[30], rs1, imm_i);
                  arch[PcWord] = pc + 4;
                end
                7'b0110011: begin
                  arch[instr[11:7]] = alu(instr[14:12], instr[30], rs1, rs2);
                  arch[PcWord] = pc + 4;
                end
                7'b1110011: begin
                  // csrs 0x7c0 to 0x7c6 are state words 33 to 39, others read 0
                  csr_old = '0;
                  if (instr[31:23] == CsrBase[11:3] && instr[22:20] != 3'b111) csr_old = arch[csr_word];
                  csr_operand = instr[14] ? {27'b0, instr[19:15]} : rs1;
                  if (instr[31:23] == CsrBase[11:3] && instr[22:20] != 3'b111) begin
                    case (instr[13:12])
                      2'b01: arch[csr_word] = csr_operand;
                      2'b10: arch[csr_word] = csr_old | csr_operand;
                      2'b11: arch[csr_word] = csr_old & ~csr_operand;
                      default: ;
                    endcase
                  end
                  if (instr[13:12] != 2'b00) arch[instr[11:7]] = csr_old;
                  arch[PcWord] = pc + 4;
                end
                default: arch[PcWord] = pc + 4;
              endcase
              if (redirect) arch[PcWord] = target;
            end
            if (!issued_store && instr[6:0] != 7'b0000011) begin
              queue[0] = queue[1];
              queue[1] = '0;
              count = count - 1;
            end
            if (hold && !back_to_back) stores_after_q <= stores_after_q + 1;
          end else if (hold && (count == 0 || (queue[0].filled && (count == 1 || queue[1].filled)))
                       && !(ireq_q && instr_gnt_i) && !(back_to_back && (data_busy || pending != 0
                       || data_retired))) begin
            // halt: every granted fetch has answered, buffered words are refetched later
            halted_q <= 1'b1;
            state_q <= CORE_HALTED;
            count = '0;
            queue = '0;
            epoch = epoch + 1;
          end
        end

        CORE_DATA_REQ: begin
          if (data_gnt_i) begin
            dreq_q <= 1'b0;
            state_q <= CORE_DATA_RESP;
          end else if (hold) begin
            // withdrawn at the halt request, executed again after the resume
            dreq_q <= 1'b0;
            stores_after_q <= 2'd3;
            state_q <= CORE_RUN;
          end
        end

        CORE_DATA_RESP: begin
          if (data_rvalid_i) begin
            retired = 1'b1;
            if (data_err_i) begin
              arch[DataErrorWord] = arch[DataErrorWord] + 1;
            end else if (!dwe_q) begin
              arch[load_rd_q] = load_value(load_funct_q, load_offset_q, data_rdata_i);
            end
            arch[PcWord] = pc + 4;
            queue[0] = queue[1];
            queue[1] = '0;
            count = count - 1;
            state_q <= CORE_RUN;
          end
        end

        CORE_HALTED: begin
          if (state_we_i && state_addr_i != 0 && state_addr_i < 6'(ArchWords)) begin
            arch[state_addr_i] = state_wdata_i;
          end
          if (!halt_req_i) begin
            halted_q <= 1'b0;
            stores_after_q <= '0;
            state_q <= CORE_RUN;
            fetch_pc = arch[PcWord];
          end
        end

        default: state_q <= CORE_BOOT;
      endcase

      if (redirect) begin
        epoch = epoch + 1;
        fetch_pc = target;
      end

      // fetch request: kept until its grant, withdrawn at a halt request
      if (ireq_q && !instr_gnt_i) begin
        if (hold) ireq_q <= 1'b0;
      end else if ((state_q == CORE_RUN || state_q == CORE_DATA_REQ || state_q == CORE_DATA_RESP)
                   && !hold && count < 2) begin
        ireq_q <= 1'b1;
        iaddr_q <= fetch_pc;
        iepoch_q <= epoch;
        fetch_pc = fetch_pc + 4;
      end else begin
        ireq_q <= 1'b0;
      end

      // state port reads, only while halted
      if (state_q == CORE_HALTED && halted_q && state_addr_i < 6'(ArchWords)) begin
        rdata_q <= arch_q[state_addr_i] ^ ((read_corrupt_i && state_addr_i == read_corrupt_word_i)
                                          ? read_corrupt_mask_i : '0);
        read_hit_q <= read_corrupt_i && state_addr_i == read_corrupt_word_i;
      end else begin
        rdata_q <= '0;
        read_hit_q <= 1'b0;
      end

      // injected register flip, after the clock's own update
      if (flip_i && flip_word_i != 0 && flip_word_i < 6'(ArchWords)) begin
        arch[flip_word_i][flip_bit_i] = ~arch[flip_word_i][flip_bit_i];
      end
      arch[0] = '0;

      if (retired || data_retired) at_stop_q <= stop_loop;
      retire_q <= retired || data_retired;
      alert_q <= alert_fault_i;
      arch_q <= arch;
      queue_q <= queue;
      count_q <= count;
      epoch_q <= epoch;
      fetch_pc_q <= fetch_pc;
    end
  end

  // outputs, with the one-clock corruption of a field
  assign halted_o = halted_q;
  assign alert_o = alert_q;
  assign instr_req_o = ireq_q;
  assign instr_addr_o = iaddr_q ^ (corrupt_field_i == FieldInstrAddr ? corrupt_mask_i : '0);
  assign data_req_o = dreq_q;
  assign data_we_o = dwe_q;
  assign data_addr_o = daddr_q ^ (corrupt_field_i == FieldDataAddr ? corrupt_mask_i : '0);
  assign data_wdata_o = dwdata_q ^ (corrupt_field_i == FieldDataWdata ? corrupt_mask_i : '0);
  assign data_be_o = dbe_q ^ (corrupt_field_i == FieldDataBe ? corrupt_mask_i[3:0] : '0);
  assign state_rdata_o = rdata_q ^ (corrupt_field_i == FieldStateRdata ? corrupt_mask_i : '0);
  assign read_corrupt_hit_o = read_hit_q;
  assign retire_o = retire_q;
  assign at_stop_o = at_stop_q;
  assign pc_o = arch_q[PcWord];
  assign arch_o = arch_q;

  // the halt bound that the core states
  int unsigned halt_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) halt_wait <= 0;
    else if (!halt_req_i || halted_q || no_halt_i) halt_wait <= 0;
    else halt_wait <= halt_wait + 1;
  end

  a_halt_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halt_wait <= HaltBound)
  else $error("core %m did not halt within %0d clocks", HaltBound);

  // ungranted data requests, counted across core resets: a store waiting
  // with the halt request low, and requests withdrawn at a halt request
  int unsigned store_waits;
  int unsigned withdrawn_stores;
  int unsigned withdrawn_loads;

  initial begin
    store_waits = 0;
    withdrawn_stores = 0;
    withdrawn_loads = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni && dreq_q && !data_gnt_i) begin
      if (!halt_req_i && dwe_q) store_waits <= store_waits + 1;
      if (halt_req_i && !no_halt_i && dwe_q) withdrawn_stores <= withdrawn_stores + 1;
      if (halt_req_i && !no_halt_i && !dwe_q) withdrawn_loads <= withdrawn_loads + 1;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_irq;
  assign unused_irq = irq_i;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
