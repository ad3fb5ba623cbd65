// Stand-in core: one instruction per cycle, blocking AXI accesses, no interrupts.
module gs_core
  import gs_pkg::*;
  import gs_standin_rvc_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        boot_run_i,
    input  logic [31:0] hart_id_i,

    output logic [13:0] itcm_addr_o,
    output logic [13:0] itcm_addr2_o,
    input  logic [31:0] itcm_rdata_i,
    input  logic [31:0] itcm_rdata2_i,

    output logic [13:0] dtcm_addr_o,
    output logic        dtcm_we_o,
    output logic [31:0] dtcm_wdata_o,
    output logic [3:0]  dtcm_strb_o,
    input  logic [31:0] dtcm_rdata_i,

    output logic [31:0] axi_awaddr_o,
    output logic [2:0]  axi_awsize_o,
    output logic        axi_awvalid_o,
    input  logic        axi_awready_i,
    output logic [31:0] axi_wdata_o,
    output logic [3:0]  axi_wstrb_o,
    output logic        axi_wvalid_o,
    input  logic        axi_wready_i,
    input  logic        axi_bvalid_i,
    output logic        axi_bready_o,
    output logic [31:0] axi_araddr_o,
    output logic [2:0]  axi_arsize_o,
    output logic        axi_arvalid_o,
    input  logic        axi_arready_i,
    input  logic [31:0] axi_rdata_i,
    input  logic        axi_rvalid_i,
    output logic        axi_rready_o
);
  gs_trace_if trace ();

  // ARCHITECTURAL STATE
  typedef enum logic [2:0] {
    S_RUN,
    S_WRITE,
    S_WRITE_RESP,
    S_READ,
    S_READ_DATA
  } state_e;

  logic [31:0] pc;
  logic [31:0] pc_next;
  logic        pc_we;
  logic [2:0]  state_q;
  logic [2:0]  state_d;

  gs_tmr_reg #(
      .WIDTH      (32),
      .RESET_VALUE(32'h1000_0000)
  ) u_pc (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (pc_we),
      .d_i   (pc_next),
      .q_o   (pc)
  );

  gs_tmr_reg #(
      .WIDTH      (3),
      .RESET_VALUE(3'(S_RUN))
  ) u_state (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (1'b1),
      .d_i   (state_d),
      .q_o   (state_q)
  );

  gs_standin_regfile u_regfile (.clk_i(clk_i));

  logic [31:0] mstatus_q, mtvec_q, mepc_q, mcause_q, mtval_q, mscratch_q, mie_q;
  logic [63:0] mcycle_q, minstret_q;
  logic [1:0]  priv_q;
  logic        started_q;

  // pending AXI access
  logic [31:0] acc_addr_q, acc_wdata_q;
  logic [3:0]  acc_strb_q;
  logic [2:0]  acc_size_q;
  logic [2:0]  acc_funct3_q;
  logic [4:0]  acc_rd_q;
  logic [31:0] acc_pc_q, acc_instr_q, acc_next_pc_q;
  logic        aw_done_q, w_done_q;

  // FETCH
  logic [31:0] fetch_word;
  logic [31:0] instr_raw;
  logic        compressed;
  logic [31:0] instr;

  assign itcm_addr_o  = pc[15:2];
  assign itcm_addr2_o = pc[15:2] + 14'd1;
  assign fetch_word   = pc[1] ? {itcm_rdata2_i[15:0], itcm_rdata_i[31:16]} : itcm_rdata_i;
  assign compressed   = fetch_word[1:0] != 2'b11;
  assign instr_raw    = compressed ? {16'b0, fetch_word[15:0]} : fetch_word;
  assign instr        = compressed ? expand(fetch_word[15:0]) : fetch_word;

  // DECODE
  logic [6:0]  opcode;
  logic [2:0]  funct3;
  logic [6:0]  funct7;
  logic [4:0]  rd, rs1, rs2;
  logic [31:0] rs1_value, rs2_value;
  logic [31:0] imm_i, imm_s, imm_b, imm_u, imm_j;

  assign opcode    = instr[6:0];
  assign funct3    = instr[14:12];
  assign funct7    = instr[31:25];
  assign rd        = instr[11:7];
  assign rs1       = instr[19:15];
  assign rs2       = instr[24:20];
  assign rs1_value = rs1 == 0 ? 32'b0 : u_regfile.word_q[rs1][31:0];
  assign rs2_value = rs2 == 0 ? 32'b0 : u_regfile.word_q[rs2][31:0];
  assign imm_i     = {{20{instr[31]}}, instr[31:20]};
  assign imm_s     = {{20{instr[31]}}, instr[31:25], instr[11:7]};
  assign imm_b     = {{19{instr[31]}}, instr[31], instr[7], instr[30:25], instr[11:8], 1'b0};
  assign imm_u     = {instr[31:12], 12'b0};
  assign imm_j     = {{11{instr[31]}}, instr[31], instr[19:12], instr[20], instr[30:21], 1'b0};

  // EXECUTE
  logic [31:0] seq_pc, alu_b, result, target, eff_addr, load_value, csr_read, csr_write_value;
  logic        write_rd, take_branch, illegal, is_load, is_store, is_axi, csr_known, do_trap;
  logic        is_mret, is_csr, csr_write;
  logic [31:0] trap_cause, trap_value;
  logic [3:0]  store_strb;
  logic [31:0] store_data;
  logic [63:0] product;
  logic [11:0] csr_addr;

  assign seq_pc   = pc + (compressed ? 32'd2 : 32'd4);
  assign eff_addr = rs1_value + (opcode == 7'b0100011 ? imm_s : imm_i);
  assign csr_addr = instr[31:20];
  assign is_axi   = eff_addr[31:30] != 2'b00;

  always_comb begin
    unique case (csr_addr)
      12'h300: csr_read = mstatus_q;
      12'h301: csr_read = 32'h4000_1104;
      12'h304: csr_read = mie_q;
      12'h305: csr_read = mtvec_q;
      12'h340: csr_read = mscratch_q;
      12'h341: csr_read = mepc_q;
      12'h342: csr_read = mcause_q;
      12'h343: csr_read = mtval_q;
      12'h344: csr_read = 32'b0;
      12'hB00, 12'hC00: csr_read = mcycle_q[31:0];
      12'hB80, 12'hC80: csr_read = mcycle_q[63:32];
      12'hB02, 12'hC02: csr_read = minstret_q[31:0];
      12'hB82, 12'hC82: csr_read = minstret_q[63:32];
      12'hF14: csr_read = hart_id_i;
      default: csr_read = 32'b0;
    endcase
    csr_known = csr_addr inside {12'h300, 12'h301, 12'h304, 12'h305, 12'h340, 12'h341,
                                 12'h342, 12'h343, 12'h344, 12'hB00, 12'hB80, 12'hB02,
                                 12'hB82, 12'hC00, 12'hC80, 12'hC02, 12'hC82, 12'hF14};
  end

  always_comb begin
    logic [31:0] csr_source;
    csr_source = funct3[2] ? {27'b0, rs1} : rs1_value;
    unique case (funct3[1:0])
      2'b01: csr_write_value = csr_source;
      2'b10: csr_write_value = csr_read | csr_source;
      default: csr_write_value = csr_read & ~csr_source;
    endcase
  end

  always_comb begin
    logic [31:0] word;
    logic [4:0]  shift;
    word  = dtcm_rdata_i;
    shift = {eff_addr[1:0], 3'b0};
    unique case (funct3)
      3'b000: load_value = {{24{word[shift+7]}}, 8'(word >> shift)};
      3'b001: load_value = {{16{word[shift+15]}}, 16'(word >> shift)};
      3'b100: load_value = {24'b0, 8'(word >> shift)};
      3'b101: load_value = {16'b0, 16'(word >> shift)};
      default: load_value = word;
    endcase
  end

  always_comb begin
    unique case (funct3[1:0])
      2'b00: store_strb = 4'b0001 << eff_addr[1:0];
      2'b01: store_strb = 4'b0011 << eff_addr[1:0];
      default: store_strb = 4'b1111;
    endcase
    store_data = rs2_value << {eff_addr[1:0], 3'b0};
  end

  always_comb begin
    logic signed [32:0] a_ext, b_ext;
    a_ext = {funct3 == 3'b011 ? 1'b0 : rs1_value[31], rs1_value};
    b_ext = {funct3[1] ? 1'b0 : rs2_value[31], rs2_value};
    product = 64'(a_ext * b_ext);
  end

  always_comb begin
    result      = 32'b0;
    write_rd    = 1'b0;
    take_branch = 1'b0;
    target      = seq_pc;
    illegal     = 1'b0;
    is_load     = 1'b0;
    is_store    = 1'b0;
    is_mret     = 1'b0;
    is_csr      = 1'b0;
    csr_write   = 1'b0;
    do_trap     = 1'b0;
    trap_cause  = 32'b0;
    trap_value  = 32'b0;
    alu_b       = opcode == 7'b0110011 ? rs2_value : imm_i;

    unique case (opcode)
      7'b0110111: begin result = imm_u; write_rd = 1'b1; end
      7'b0010111: begin result = pc + imm_u; write_rd = 1'b1; end
      7'b1101111: begin result = seq_pc; write_rd = 1'b1; take_branch = 1'b1; target = pc + imm_j; end
      7'b1100111: begin
        result = seq_pc; write_rd = 1'b1; take_branch = 1'b1;
        target = (rs1_value + imm_i) & ~32'b1;
      end
      7'b1100011: begin
        unique case (funct3)
          3'b000: take_branch = rs1_value == rs2_value;
          3'b001: take_branch = rs1_value != rs2_value;
          3'b100: take_branch = $signed(rs1_value) < $signed(rs2_value);
          3'b101: take_branch = $signed(rs1_value) >= $signed(rs2_value);
          3'b110: take_branch = rs1_value < rs2_value;
          3'b111: take_branch = rs1_value >= rs2_value;
          default: illegal = 1'b1;
        endcase
        if (take_branch) target = pc + imm_b;
      end
      7'b0000011: begin is_load = 1'b1; write_rd = 1'b1; result = load_value; end
      7'b0100011: is_store = 1'b1;
      7'b0010011, 7'b0110011: begin
        write_rd = 1'b1;
        if (opcode == 7'b0110011 && funct7 == 7'b0000001) begin
          unique case (funct3)
            3'b000: result = rs1_value * rs2_value;
            3'b001, 3'b010, 3'b011: result = product[63:32];
            3'b100: result = rs2_value == 0 ? 32'hFFFF_FFFF :
                (rs1_value == 32'h8000_0000 && rs2_value == 32'hFFFF_FFFF) ? rs1_value :
                32'($signed(rs1_value) / $signed(rs2_value));
            3'b101: result = rs2_value == 0 ? 32'hFFFF_FFFF : rs1_value / rs2_value;
            3'b110: result = rs2_value == 0 ? rs1_value :
                (rs1_value == 32'h8000_0000 && rs2_value == 32'hFFFF_FFFF) ? 32'b0 :
                32'($signed(rs1_value) % $signed(rs2_value));
            default: result = rs2_value == 0 ? rs1_value : rs1_value % rs2_value;
          endcase
        end else begin
          unique case (funct3)
            3'b000: result = (opcode == 7'b0110011 && funct7[5]) ? rs1_value - alu_b : rs1_value + alu_b;
            3'b001: result = rs1_value << alu_b[4:0];
            3'b010: result = {31'b0, $signed(rs1_value) < $signed(alu_b)};
            3'b011: result = {31'b0, rs1_value < alu_b};
            3'b100: result = rs1_value ^ alu_b;
            3'b101: result = funct7[5] ? 32'($signed(rs1_value) >>> alu_b[4:0]) : rs1_value >> alu_b[4:0];
            3'b110: result = rs1_value | alu_b;
            default: result = rs1_value & alu_b;
          endcase
        end
      end
      7'b0001111: ;
      7'b1110011: begin
        if (funct3 == 3'b000) begin
          unique case (instr[31:20])
            12'h000: begin do_trap = 1'b1; trap_cause = priv_q == 2'd3 ? 32'd11 : 32'd8; end
            12'h001: begin do_trap = 1'b1; trap_cause = 32'd3; trap_value = pc; end
            12'h302: begin is_mret = 1'b1; take_branch = 1'b1; target = mepc_q; end
            12'h105: ;
            default: illegal = 1'b1;
          endcase
        end else begin
          is_csr    = 1'b1;
          write_rd  = 1'b1;
          result    = csr_read;
          csr_write = funct3[1:0] == 2'b01 || rs1 != 0;
          if (!csr_known || funct3[1:0] == 2'b00) illegal = 1'b1;
        end
      end
      default: illegal = 1'b1;
    endcase

    if (instr == 32'b0) illegal = 1'b1;
    if (illegal) begin
      do_trap    = 1'b1;
      trap_cause = 32'd2;
      trap_value = instr_raw;
    end else if ((is_load || is_store) && !is_axi && eff_addr[31:16] != 16'h2000) begin
      do_trap    = 1'b1;
      trap_cause = is_load ? 32'd5 : 32'd7;
      trap_value = eff_addr;
    end
  end

  // SEQUENCE
  logic run_cycle, commit_now, axi_start;

  assign run_cycle  = state_q == 3'(S_RUN) && started_q;
  assign axi_start  = run_cycle && !do_trap && (is_load || is_store) && is_axi;
  assign commit_now = run_cycle && !do_trap && !axi_start;

  assign dtcm_addr_o  = eff_addr[15:2];
  assign dtcm_we_o    = commit_now && is_store;
  assign dtcm_wdata_o = store_data;
  assign dtcm_strb_o  = store_strb;

  always_comb begin
    state_d = state_q;
    pc_we   = 1'b0;
    pc_next = pc;
    if (run_cycle) begin
      if (do_trap) begin
        pc_we   = 1'b1;
        pc_next = {mtvec_q[31:2], 2'b00};
      end else if (axi_start) begin
        state_d = is_store ? 3'(S_WRITE) : 3'(S_READ);
      end else begin
        pc_we   = 1'b1;
        pc_next = take_branch ? target : seq_pc;
      end
    end
    unique case (state_q)
      3'(S_WRITE): if ((aw_done_q || axi_awready_i) && (w_done_q || axi_wready_i)) state_d = 3'(S_WRITE_RESP);
      3'(S_WRITE_RESP): if (axi_bvalid_i) begin state_d = 3'(S_RUN); pc_we = 1'b1; pc_next = acc_next_pc_q; end
      3'(S_READ): if (axi_arready_i) state_d = 3'(S_READ_DATA);
      3'(S_READ_DATA): if (axi_rvalid_i) begin state_d = 3'(S_RUN); pc_we = 1'b1; pc_next = acc_next_pc_q; end
      default: ;
    endcase
  end

  assign axi_awaddr_o  = acc_addr_q;
  assign axi_awsize_o  = acc_size_q;
  assign axi_awvalid_o = state_q == 3'(S_WRITE) && !aw_done_q;
  assign axi_wdata_o   = acc_wdata_q;
  assign axi_wstrb_o   = acc_strb_q;
  assign axi_wvalid_o  = state_q == 3'(S_WRITE) && !w_done_q;
  assign axi_bready_o  = state_q == 3'(S_WRITE_RESP);
  assign axi_araddr_o  = acc_addr_q;
  assign axi_arsize_o  = acc_size_q;
  assign axi_arvalid_o = state_q == 3'(S_READ);
  assign axi_rready_o  = state_q == 3'(S_READ_DATA);

  logic [31:0] axi_load_value;
  always_comb begin
    logic [4:0] shift;
    shift = {acc_addr_q[1:0], 3'b0};
    unique case (acc_funct3_q)
      3'b000: axi_load_value = {{24{axi_rdata_i[shift+7]}}, 8'(axi_rdata_i >> shift)};
      3'b001: axi_load_value = {{16{axi_rdata_i[shift+15]}}, 16'(axi_rdata_i >> shift)};
      3'b100: axi_load_value = {24'b0, 8'(axi_rdata_i >> shift)};
      3'b101: axi_load_value = {16'b0, 16'(axi_rdata_i >> shift)};
      default: axi_load_value = axi_rdata_i;
    endcase
  end

  logic device_access;
  assign device_access = acc_addr_q[31];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mstatus_q  <= 32'h0000_1800;
      mtvec_q    <= 32'b0;
      mepc_q     <= 32'b0;
      mcause_q   <= 32'b0;
      mtval_q    <= 32'b0;
      mscratch_q <= 32'b0;
      mie_q      <= 32'b0;
      mcycle_q   <= 64'b0;
      minstret_q <= 64'b0;
      priv_q     <= 2'd3;
      started_q  <= 1'b0;
      aw_done_q  <= 1'b0;
      w_done_q   <= 1'b0;
      for (int r = 0; r < 32; r++) u_regfile.word_q[r] <= '0;
    end else begin
      mcycle_q <= mcycle_q + 64'd1;
      if (boot_run_i) started_q <= 1'b1;
      if (commit_now) minstret_q <= minstret_q + 64'd1;

      if (run_cycle && do_trap) begin
        mepc_q    <= pc;
        mcause_q  <= trap_cause;
        mtval_q   <= trap_value;
        mstatus_q <= {mstatus_q[31:13], priv_q, mstatus_q[10:8], mstatus_q[3], mstatus_q[6:4], 1'b0, mstatus_q[2:0]};
        priv_q    <= 2'd3;
      end else if (commit_now) begin
        if (write_rd && rd != 0) u_regfile.word_q[rd] <= {7'b0, result};
        if (is_mret) begin
          priv_q    <= mstatus_q[12:11];
          mstatus_q <= {mstatus_q[31:13], 2'b00, mstatus_q[10:8], 1'b1, mstatus_q[6:4], mstatus_q[7], mstatus_q[2:0]};
        end
        if (is_csr && csr_write) begin
          unique case (csr_addr)
            12'h300: mstatus_q <= (csr_write_value & 32'h0000_1888) | 32'h0;
            12'h304: mie_q <= csr_write_value;
            12'h305: mtvec_q <= csr_write_value;
            12'h340: mscratch_q <= csr_write_value;
            12'h341: mepc_q <= csr_write_value & ~32'b1;
            12'h342: mcause_q <= csr_write_value;
            12'h343: mtval_q <= csr_write_value;
            12'hB00: mcycle_q[31:0] <= csr_write_value;
            12'hB80: mcycle_q[63:32] <= csr_write_value;
            default: ;
          endcase
        end
      end

      if (axi_start) begin
        acc_addr_q    <= eff_addr;
        acc_wdata_q   <= store_data;
        acc_strb_q    <= store_strb;
        acc_size_q    <= {1'b0, funct3[1:0]};
        acc_funct3_q  <= funct3;
        acc_rd_q      <= rd;
        acc_pc_q      <= pc;
        acc_instr_q   <= instr_raw;
        acc_next_pc_q <= seq_pc;
        aw_done_q     <= 1'b0;
        w_done_q      <= 1'b0;
      end
      if (axi_awvalid_o && axi_awready_i) aw_done_q <= 1'b1;
      if (axi_wvalid_o && axi_wready_i) w_done_q <= 1'b1;
      if (state_q == 3'(S_READ_DATA) && axi_rvalid_i) begin
        if (acc_rd_q != 0) u_regfile.word_q[acc_rd_q] <= {7'b0, axi_load_value};
        minstret_q <= minstret_q + 64'd1;
      end
      if (axi_start && is_store) minstret_q <= minstret_q + 64'd1;
    end
  end

  // TRACE
  logic memory_read_done, memory_write_done, device_read_issue;

  assign memory_write_done = axi_start && is_store;
  assign memory_read_done  = state_q == 3'(S_READ_DATA) && axi_rvalid_i && !device_access;
  assign device_read_issue = state_q == 3'(S_READ) && axi_arready_i && device_access;

  always_comb begin
    trace.commit         = commit_now || memory_write_done || memory_read_done || device_read_issue;
    trace.pc             = run_cycle ? pc : acc_pc_q;
    trace.instr          = run_cycle ? instr_raw : acc_instr_q;
    trace.priv           = priv_e'(priv_q);
    trace.rd_we          = commit_now ? write_rd && rd != 0 : memory_read_done && acc_rd_q != 0;
    trace.rd             = commit_now ? rd : acc_rd_q;
    trace.rd_data        = commit_now ? result : axi_load_value;
    trace.mem_we         = (commit_now && is_store) || memory_write_done;
    trace.mem_addr       = eff_addr;
    trace.mem_wdata      = rs2_value;
    trace.mem_strb       = store_strb;
    trace.dev_load       = device_read_issue;
    trace.dev_ret        = state_q == 3'(S_READ_DATA) && axi_rvalid_i && device_access;
    trace.dev_ret_rd     = acc_rd_q;
    trace.dev_ret_data   = axi_load_value;
    trace.trap           = run_cycle && do_trap;
    trace.trap_interrupt = 1'b0;
    trace.trap_cause     = trap_cause;
    trace.trap_epc       = pc;
    trace.trap_tval      = trap_value;
    trace.rollback       = 1'b0;
    trace.rollback_pc    = 32'b0;
  end
endmodule
