// Machine and user CSRs, PMP registers, trap state and the interrupt sample.
module gs_csr (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input gs_pkg::word_t                        hart_id_i,
    input logic           [gs_pkg::NUM_IRQ-1:0] irq_i,
          gs_timer_if.csr                       timer,
          gs_pmp_if.csr                         pmp,

    // Bus error from the load-store unit
    input  logic          bus_error_irq_i,
    input  gs_pkg::word_t bus_error_addr_i,
    output logic          bus_error_ack_o,

    // Access by the instruction in W
    input  logic            [11:0] access_addr_i,
    input  gs_pkg::csr_op_e        access_op_i,
    input  gs_pkg::word_t          access_operand_i,
    input  logic                   access_write_i,    // the access writes
    input  logic                   access_commit_i,   // it commits at this edge
    output gs_pkg::word_t          read_data_o,

    // Access leaving M, judged by the state that holds after this edge
    input  logic            [11:0] next_addr_i,
    input  gs_pkg::csr_op_e        next_op_i,
    input  gs_pkg::word_t          next_operand_i,
    input  logic                   next_write_i,
    output logic                   next_illegal_o,
    output logic                   next_side_effect_o,  // PMP write
    output logic                   next_refetch_o,      // data privilege changes

    // Commit, traps and rollback
    input logic                    retire_i,
    input logic                    mret_i,
    input logic                    trap_i,
    input logic                    trap_interrupt_i,  // valid for any trap, like the code
    input logic              [5:0] trap_code_i,
    input gs_pkg::word_t           trap_epc_i,        // in the cycle after the trap
    input gs_pkg::word_t           trap_tval_i,
    input logic                    rollback_i,
    input gs_pkg::snapshot_t       target_i,
    input logic                    quiesced_i,

    output gs_pkg::priv_e           priv_o,
    output gs_pkg::word_t           mepc_o,
    output gs_pkg::word_t           trap_vector_o,     // handler for trap_code_i
    output logic                    restore_irq_o,     // trap owed under the target's enables
    output logic              [5:0] restore_code_o,
    output gs_pkg::word_t           restore_vector_o,  // handler for restore_code_o
    output gs_pkg::snapshot_t       state_o,           // pc field unused
    output logic                    irq_valid_o,
    output logic              [5:0] irq_code_o,
    output logic                    wake_o,
    output logic                    pmp_pending_o,
    output logic                    pmp_apply_o,
    output logic                    tmr_err_o
);
  import gs_pkg::*;

  // ---------------------------------------------------------------------------
  // ADDRESSES AND FIELDS
  // ---------------------------------------------------------------------------
  localparam logic [11:0] CSR_MSTATUS = 12'h300;
  localparam logic [11:0] CSR_MISA = 12'h301;
  localparam logic [11:0] CSR_MIE = 12'h304;
  localparam logic [11:0] CSR_MTVEC = 12'h305;
  localparam logic [11:0] CSR_MCOUNTEREN = 12'h306;
  localparam logic [11:0] CSR_MSTATUSH = 12'h310;
  localparam logic [11:0] CSR_MSCRATCH = 12'h340;
  localparam logic [11:0] CSR_MEPC = 12'h341;
  localparam logic [11:0] CSR_MCAUSE = 12'h342;
  localparam logic [11:0] CSR_MTVAL = 12'h343;
  localparam logic [11:0] CSR_MIP = 12'h344;
  localparam logic [11:0] CSR_PMPCFG0 = 12'h3A0;
  localparam logic [11:0] CSR_PMPADDR0 = 12'h3B0;
  localparam logic [11:0] CSR_MCYCLE = 12'hB00;
  localparam logic [11:0] CSR_MINSTRET = 12'hB02;
  localparam logic [11:0] CSR_MCYCLEH = 12'hB80;
  localparam logic [11:0] CSR_MINSTRETH = 12'hB82;
  localparam logic [11:0] CSR_CYCLE = 12'hC00;
  localparam logic [11:0] CSR_TIME = 12'hC01;
  localparam logic [11:0] CSR_INSTRET = 12'hC02;
  localparam logic [11:0] CSR_CYCLEH = 12'hC80;
  localparam logic [11:0] CSR_TIMEH = 12'hC81;
  localparam logic [11:0] CSR_INSTRETH = 12'hC82;
  localparam logic [11:0] CSR_MVENDORID = 12'hF11;
  localparam logic [11:0] CSR_MARCHID = 12'hF12;
  localparam logic [11:0] CSR_MIMPID = 12'hF13;
  localparam logic [11:0] CSR_MHARTID = 12'hF14;
  localparam logic [11:0] CSR_MCONFIGPTR = 12'hF15;

  // RV32 with I, M, C and U
  localparam word_t MISA_VALUE = 32'h4010_1104;

  localparam int unsigned MSTATUS_MIE = 3;
  localparam int unsigned MSTATUS_MPIE = 7;
  localparam int unsigned MSTATUS_MPP = 11;
  localparam int unsigned MSTATUS_MPRV = 17;
  localparam int unsigned MIE_MTIE = 7;
  localparam int unsigned MIE_MEIE = 11;
  localparam int unsigned MBUSERR_EN = 0;
  localparam int unsigned MBUSERR_PENDING = 1;
  localparam int unsigned CAUSE_CODE_W = 6;
  localparam int unsigned NUM_PMPCFG = NUM_PMP / 4;

  // Restorable trap state, one voted register
  typedef struct packed {
    priv_e      priv;
    logic       mie;
    logic       mpie;
    priv_e      mpp;
    logic       mprv;
    word_t      mtvec;
    word_t      mscratch;
    word_t      mepc;
    word_t      mcause;
    word_t      mtval;
    logic       mtie;
    logic       meie;
    logic [2:0] mcounteren;
    word_t      mxie;
    logic       mbuserr_en;
  } trap_state_t;

  typedef struct packed {
    logic                    valid;
    logic [CAUSE_CODE_W-1:0] code;
    logic                    wake;   // a source is pending and enabled, whatever MIE says
  } irq_sample_t;

  typedef struct packed {
    logic [NUM_IRQ-1:0] lines;
    logic               timer;
  } irq_input_t;

  // What W decided in a cycle. It is applied to the registers in the next
  // cycle, so the late commit, trap and rollback decisions load a few flops
  // instead of selecting every state bit.
  typedef struct packed {
    logic                    rollback;
    logic                    trap;
    logic                    trap_interrupt;
    logic [CAUSE_CODE_W-1:0] trap_code;
    word_t                   trap_tval;
    logic                    mret;
    logic                    csr_write;
    logic [11:0]             csr_addr;
    word_t                   write_value;
    logic                    retire;
  } event_t;

  typedef struct packed {
    priv_e fetch;
    priv_e data;   // mstatus.MPRV applied
  } check_priv_t;

  // Rollback target, loaded every cycle
  typedef struct packed {
    word_t       pc;
    trap_state_t state;
    logic [63:0] minstret;
  } restore_t;

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  // state_q holds the values before the last event and state the values
  // after it, which every reader takes. minstret and the PMP registers
  // follow the same rule in their own modules.
  trap_state_t                    state_q;
  trap_state_t                    state;
  logic        [       63:0]      mcycle;
  logic        [       63:0]      minstret;
  logic                           buserr_pending_q;
  logic                           buserr_pending_d;
  word_t                          buserr_addr_q;
  word_t                          buserr_addr_d;
  logic        [NUM_PMP-1:0][7:0] pmp_cfg;
  word_t       [NUM_PMP-1:0]      pmp_addr;
  irq_sample_t                    irq_q;
  irq_sample_t                    irq_d;
  irq_input_t                     sources_q;
  irq_input_t                     sources_d;
  event_t                         event_q;
  event_t                         event_d;
  restore_t                       restore_q;
  restore_t                       restore_d;
  check_priv_t                    check_priv_q;
  check_priv_t                    check_priv_d;
  logic        [        8:0]      err;

  gs_tmr_reg #(
      .WIDTH      ($bits(trap_state_t)),
      .RESET_VALUE({PRIV_M, {($bits(trap_state_t) - 2) {1'b0}}})
  ) u_state_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (state),
      .q_o   (state_q),
      .err_o (err[0])
  );

  gs_tmr_reg #(
      .WIDTH(1 + XLEN)
  ) u_buserr_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   ({buserr_pending_d, buserr_addr_d}),
      .q_o   ({buserr_pending_q, buserr_addr_q}),
      .err_o (err[2])
  );

  gs_tmr_reg #(
      .WIDTH($bits(irq_sample_t))
  ) u_irq_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (irq_d),
      .q_o   (irq_q),
      .err_o (err[3])
  );

  gs_tmr_reg #(
      .WIDTH($bits(irq_input_t))
  ) u_sources_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (sources_d),
      .q_o   (sources_q),
      .err_o (err[8])
  );

  gs_tmr_reg #(
      .WIDTH($bits(event_t))
  ) u_event_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (event_d),
      .q_o   (event_q),
      .err_o (err[4])
  );

  gs_tmr_reg #(
      .WIDTH($bits(restore_t))
  ) u_restore_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (restore_d),
      .q_o   (restore_q),
      .err_o (err[5])
  );

  assign tmr_err_o = |err;

  // ---------------------------------------------------------------------------
  // READ
  // ---------------------------------------------------------------------------
  word_t mstatus_value;
  word_t mie_value;
  word_t mip_value;
  logic  external_pending;
  word_t read_local;
  word_t read_ports;
  word_t read_value;

  assign external_pending = |(irq_i & state.mxie);

  always_comb begin
    mstatus_value                 = '0;
    mstatus_value[MSTATUS_MIE]    = state.mie;
    mstatus_value[MSTATUS_MPIE]   = state.mpie;
    mstatus_value[MSTATUS_MPP+:2] = state.mpp;
    mstatus_value[MSTATUS_MPRV]   = state.mprv;

    mie_value                     = '0;
    mie_value[MIE_MTIE]           = state.mtie;
    mie_value[MIE_MEIE]           = state.meie;

    mip_value                     = '0;
    mip_value[MIE_MTIE]           = timer.timer_irq;
    mip_value[MIE_MEIE]           = external_pending;
  end

  always_comb begin
    read_local = '0;
    casez (access_addr_i)
      CSR_MSTATUS: read_local = mstatus_value;
      CSR_MISA: read_local = MISA_VALUE;
      CSR_MIE: read_local = mie_value;
      CSR_MTVEC: read_local = state.mtvec;
      CSR_MCOUNTEREN: read_local = {29'd0, state.mcounteren};
      CSR_MSTATUSH: read_local = '0;
      CSR_MSCRATCH: read_local = state.mscratch;
      CSR_MEPC: read_local = state.mepc;
      CSR_MCAUSE: read_local = state.mcause;
      CSR_MTVAL: read_local = state.mtval;
      12'h3A?: begin
        if (access_addr_i[3:0] < 4'(NUM_PMPCFG)) read_local = pmp_cfg[access_addr_i[1:0]*4+:4];
      end
      12'h3B?: read_local = pmp_addr[access_addr_i[3:0]];
      CSR_MXIE: read_local = state.mxie;
      CSR_MBUSERR: read_local = {30'd0, buserr_pending_q, state.mbuserr_en};
      CSR_MBUSERRADDR: read_local = buserr_addr_q;
      CSR_MCYCLE: read_local = mcycle[31:0];
      CSR_MINSTRET: read_local = minstret[31:0];
      CSR_MCYCLEH: read_local = mcycle[63:32];
      CSR_MINSTRETH: read_local = minstret[63:32];
      CSR_CYCLE: read_local = mcycle[31:0];
      CSR_INSTRET: read_local = minstret[31:0];
      CSR_CYCLEH: read_local = mcycle[63:32];
      CSR_INSTRETH: read_local = minstret[63:32];
      CSR_MVENDORID, CSR_MARCHID, CSR_MIMPID, CSR_MCONFIGPTR: read_local = '0;
      CSR_MHARTID: read_local = hart_id_i;
      default: read_local = '0;
    endcase
  end

  // irq_i and the timer unit's ports arrive late in the cycle, so their
  // reads are merged after the select of the local registers.
  always_comb begin
    read_ports = '0;
    case (access_addr_i)
      CSR_MIP:   read_ports = mip_value;
      CSR_MXIP:  read_ports = irq_i;
      CSR_TIME:  read_ports = timer.mtime[31:0];
      CSR_TIMEH: read_ports = timer.mtime[63:32];
      default:   read_ports = '0;
    endcase
  end

  assign read_value  = read_local | read_ports;
  assign read_data_o = read_value;

  // ---------------------------------------------------------------------------
  // WRITE VALUE
  // ---------------------------------------------------------------------------
  word_t write_value;
  logic  csr_write;
  logic  is_pmp;

  assign csr_write = access_commit_i && access_write_i;

  always_comb begin
    case (access_op_i)
      CSR_RS:  write_value = read_value | access_operand_i;
      CSR_RC:  write_value = read_value & ~access_operand_i;
      default: write_value = access_operand_i;
    endcase
  end

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic pmp_address(input logic [11:0] address);
    return (address[11:4] == CSR_PMPCFG0[11:4] && !address[2])
        || (address[11:4] == CSR_PMPADDR0[11:4]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign is_pmp = pmp_address(access_addr_i);

  function automatic priv_e legal_mpp(input logic [1:0] value);
    return (value == 2'b11) ? PRIV_M : PRIV_U;
  endfunction

  // ---------------------------------------------------------------------------
  // ACCESS LEAVING M
  // ---------------------------------------------------------------------------
  // The access is judged a cycle ahead, against the state after this edge.
  // A trap, mret or rollback at this edge flushes it, so only the CSR write
  // committing now can change what it sees.
  typedef struct packed {
    logic       known;
    logic       machine;  // no access from U mode
    logic [2:0] counter;  // mcounteren bit that gates a U-mode read
  } csr_class_t;

  // Bits 9:8 give the lowest privilege
  function automatic csr_class_t classify(input logic [11:0] address);
    csr_class_t result;
    result.known   = 1'b1;
    result.machine = (address[9:8] != 2'b00);
    result.counter = '0;
    casez (address)
      CSR_MSTATUS, CSR_MISA, CSR_MIE, CSR_MTVEC, CSR_MCOUNTEREN, CSR_MSTATUSH, CSR_MSCRATCH,
          CSR_MEPC, CSR_MCAUSE, CSR_MTVAL, CSR_MIP, 12'h3B?, CSR_MXIE, CSR_MBUSERR, CSR_MXIP,
          CSR_MBUSERRADDR, CSR_MCYCLE, CSR_MINSTRET, CSR_MCYCLEH, CSR_MINSTRETH, CSR_MVENDORID,
          CSR_MARCHID, CSR_MIMPID, CSR_MCONFIGPTR, CSR_MHARTID:
      ;
      12'h3A?: result.known = (address[3:0] < 4'(NUM_PMPCFG));
      CSR_CYCLE, CSR_CYCLEH: result.counter = 3'b001;
      CSR_TIME, CSR_TIMEH: result.counter = 3'b010;
      CSR_INSTRET, CSR_INSTRETH: result.counter = 3'b100;
      default: begin
        // Unimplemented performance counters and events read zero, and the
        // user views of counters 3 to 31 are never enabled in mcounteren
        if ((address[11:5] == 7'b1011_000 || address[11:5] == 7'b1011_100
             || address[11:5] == 7'b0011_001) && address[4:0] >= 5'd3) begin
          result.known = 1'b1;
        end else if ((address[11:5] == 7'b1100_000 || address[11:5] == 7'b1100_100)
                     && address[4:0] >= 5'd3) begin
          result.machine = 1'b1;
        end else begin
          result.known = 1'b0;
        end
      end
    endcase
    return result;
  endfunction

  csr_class_t       next_class;
  logic       [2:0] next_counteren;
  word_t            next_mstatus;
  word_t            next_mstatus_write;
  priv_e            next_data_priv_now;
  priv_e            next_data_priv_new;

  assign next_class = classify(next_addr_i);
  assign next_counteren = (csr_write && access_addr_i == CSR_MCOUNTEREN) ? write_value[2:0]
      : state.mcounteren;

  always_comb begin
    next_mstatus = mstatus_value;
    if (csr_write && access_addr_i == CSR_MSTATUS) begin
      next_mstatus[MSTATUS_MIE]    = write_value[MSTATUS_MIE];
      next_mstatus[MSTATUS_MPIE]   = write_value[MSTATUS_MPIE];
      next_mstatus[MSTATUS_MPP+:2] = legal_mpp(write_value[MSTATUS_MPP+:2]);
      next_mstatus[MSTATUS_MPRV]   = write_value[MSTATUS_MPRV];
    end
  end

  // Bits 11:10 == 3 mark read-only
  assign next_illegal_o = !next_class.known
      || (state.priv == PRIV_U && (next_class.machine || |(next_class.counter & ~next_counteren)))
      || (next_write_i && next_addr_i[11:10] == 2'b11);
  assign next_side_effect_o = pmp_address(next_addr_i) && next_write_i;

  // A change of the effective data privilege refetches, so that no younger
  // load or store has been checked with the old one. The check takes
  // mstatus alone, which keeps irq_i (read through mip and mxip) out of it.
  always_comb begin
    case (next_op_i)
      CSR_RS:  next_mstatus_write = next_mstatus | next_operand_i;
      CSR_RC:  next_mstatus_write = next_mstatus & ~next_operand_i;
      default: next_mstatus_write = next_operand_i;
    endcase
  end

  assign next_data_priv_now = (state.priv == PRIV_M && next_mstatus[MSTATUS_MPRV]) ? legal_mpp(
      next_mstatus[MSTATUS_MPP+:2]
  ) : state.priv;
  assign next_data_priv_new = (state.priv == PRIV_M && next_mstatus_write[MSTATUS_MPRV])
      ? legal_mpp(
      next_mstatus_write[MSTATUS_MPP+:2]
  ) : state.priv;
  assign next_refetch_o = next_write_i && (next_addr_i == CSR_MSTATUS)
      && (next_data_priv_new != next_data_priv_now);

  // ---------------------------------------------------------------------------
  // EVENT OF THIS CYCLE
  // ---------------------------------------------------------------------------
  trap_state_t target_state;
  /* verilator lint_off UNUSEDSIGNAL */
  irq_sample_t restore_sample;  // a rollback kills any wfi, so the wake bit is unused
  /* verilator lint_on UNUSEDSIGNAL */
  word_t       vector_base;
  word_t       restore_base;

  always_comb begin
    target_state            = '0;
    target_state.priv       = target_i.priv;
    target_state.mie        = target_i.mstatus_mie;
    target_state.mpie       = target_i.mstatus_mpie;
    target_state.mpp        = target_i.mstatus_mpp;
    target_state.mprv       = target_i.mstatus_mprv;
    target_state.mtvec      = target_i.mtvec;
    target_state.mscratch   = target_i.mscratch;
    target_state.mepc       = target_i.mepc;
    target_state.mcause     = target_i.mcause;
    target_state.mtval      = target_i.mtval;
    target_state.mtie       = target_i.mie[MIE_MTIE];
    target_state.meie       = target_i.mie[MIE_MEIE];
    target_state.mcounteren = target_i.mcounteren;
    target_state.mxie       = target_i.mxie;
    target_state.mbuserr_en = target_i.mbuserr_en;
  end

  always_comb begin
    restore_d          = '0;
    restore_d.pc       = target_i.pc;
    restore_d.state    = target_state;
    restore_d.minstret = target_i.minstret;
  end

  always_comb begin
    event_d                = '0;
    event_d.rollback       = rollback_i;
    event_d.trap           = trap_i;
    event_d.trap_interrupt = trap_interrupt_i;
    event_d.trap_code      = trap_code_i;
    event_d.trap_tval      = trap_tval_i;
    event_d.mret           = mret_i;
    event_d.csr_write      = csr_write;
    event_d.csr_addr       = access_addr_i;
    event_d.write_value    = write_value;
    event_d.retire         = retire_i;

    // Only an interrupt can trap at a rollback
    if (rollback_i) begin
      event_d.trap_interrupt = 1'b1;
      event_d.trap_code      = restore_sample.code;
      event_d.trap_tval      = '0;
    end
  end

  // Interrupts use the vector table when mtvec is vectored
  assign vector_base = {state.mtvec[31:2], 2'b00};
  assign trap_vector_o = (trap_interrupt_i && state.mtvec[0])
      ? vector_base + {24'd0, trap_code_i, 2'b00} : vector_base;

  // A trap at a rollback enters through the restored mtvec
  assign restore_base = {target_i.mtvec[31:2], 2'b00};
  assign restore_vector_o = target_i.mtvec[0] ? restore_base + {24'd0, restore_sample.code, 2'b00}
      : restore_base;

  // ---------------------------------------------------------------------------
  // STATE AFTER THE LAST EVENT
  // ---------------------------------------------------------------------------
  trap_state_t base;
  word_t       applied_write;

  assign applied_write = event_q.write_value;

  always_comb begin
    base  = event_q.rollback ? restore_q.state : state_q;
    state = base;

    // CSR instruction
    if (event_q.csr_write) begin
      case (event_q.csr_addr)
        CSR_MSTATUS: begin
          state.mie  = applied_write[MSTATUS_MIE];
          state.mpie = applied_write[MSTATUS_MPIE];
          state.mpp  = legal_mpp(applied_write[MSTATUS_MPP+:2]);
          state.mprv = applied_write[MSTATUS_MPRV];
        end
        CSR_MIE: begin
          state.mtie = applied_write[MIE_MTIE];
          state.meie = applied_write[MIE_MEIE];
        end
        CSR_MTVEC:      state.mtvec = applied_write & ~word_t'(2);
        CSR_MCOUNTEREN: state.mcounteren = applied_write[2:0];
        CSR_MSCRATCH:   state.mscratch = applied_write;
        CSR_MEPC:       state.mepc = applied_write & ~word_t'(1);
        CSR_MCAUSE:     state.mcause = applied_write;
        CSR_MTVAL:      state.mtval = applied_write;
        CSR_MXIE:       state.mxie = applied_write;
        CSR_MBUSERR:    state.mbuserr_en = applied_write[MBUSERR_EN];
        default:        ;
      endcase
    end

    // MRET
    if (event_q.mret) begin
      state.priv = state_q.mpp;
      state.mie  = state_q.mpie;
      state.mpie = 1'b1;
      state.mpp  = PRIV_U;
      if (state_q.mpp != PRIV_M) state.mprv = 1'b0;
    end

    // Trap entry, on top of a restored state when both fall together
    if (event_q.trap) begin
      state.mepc = event_q.rollback ? restore_q.pc : trap_epc_i;
      state.mcause = {
        event_q.trap_interrupt, {(XLEN - 1 - CAUSE_CODE_W) {1'b0}}, event_q.trap_code
      };
      state.mtval = event_q.trap_tval;
      state.mpie = base.mie;
      state.mie = 1'b0;
      state.mpp = base.priv;
      state.priv = PRIV_M;
    end
  end

  // COUNTERS
  logic [1:0] cycle_write;
  logic [1:0] instret_write;

  assign cycle_write[0]   = csr_write && access_addr_i == CSR_MCYCLE;
  assign cycle_write[1]   = csr_write && access_addr_i == CSR_MCYCLEH;
  assign instret_write[0] = event_q.csr_write && event_q.csr_addr == CSR_MINSTRET;
  assign instret_write[1] = event_q.csr_write && event_q.csr_addr == CSR_MINSTRETH;

  gs_csr_counters u_counters (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cycle_write_i  (cycle_write),
      .cycle_data_i   (write_value),
      .retire_i       (event_q.retire),
      .restore_i      (event_q.rollback),
      .restore_value_i(restore_q.minstret),
      .instret_write_i(instret_write),
      .instret_data_i (applied_write),
      .mcycle_o       (mcycle),
      .minstret_o     (minstret),
      .tmr_err_o      (err[1])
  );

  // BUS ERROR
  // The load-store unit holds its request until acknowledged. Only the
  // first address is kept while the pending bit is set.
  logic buserr_clear;

  assign bus_error_ack_o = bus_error_irq_i;
  assign buserr_clear    = csr_write && (access_addr_i == CSR_MBUSERR)
      && (access_op_i != CSR_RC) && access_operand_i[MBUSERR_PENDING];

  always_comb begin
    buserr_pending_d = buserr_pending_q && !buserr_clear;
    buserr_addr_d    = buserr_addr_q;
    if (bus_error_irq_i && !buserr_pending_q) begin
      buserr_pending_d = 1'b1;
      buserr_addr_d    = bus_error_addr_i;
    end
  end

  // ---------------------------------------------------------------------------
  // PMP
  // ---------------------------------------------------------------------------
  gs_pmp_regs u_pmp_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (csr_write && is_pmp),
      .write_addr_i(access_addr_i[4:0]),
      .write_data_i(write_value),
      .rollback_i  (rollback_i),
      .quiesced_i  (quiesced_i),
      .cfg_o       (pmp_cfg),
      .addr_o      (pmp_addr),
      .pending_o   (pmp_pending_o),
      .apply_o     (pmp_apply_o),
      .tmr_err_o   (err[6])
  );

  assign pmp.cfg        = pmp_cfg;
  assign pmp.addr       = pmp_addr;
  assign pmp.fetch_priv = check_priv_q.fetch;
  assign pmp.data_priv  = check_priv_q.data;

  // CHECKER PRIVILEGE
  // The PMP checkers of both memory ports need the privilege early in the
  // cycle, so it is formed for the state after this edge, as the state
  // update below will form it, and kept in a register of its own.
  always_comb begin
    priv_e next_priv;
    priv_e next_mpp;
    logic  next_mprv;

    next_priv = state.priv;
    next_mpp  = state.mpp;
    next_mprv = state.mprv;
    if (csr_write && access_addr_i == CSR_MSTATUS) begin
      next_mpp  = legal_mpp(write_value[MSTATUS_MPP+:2]);
      next_mprv = write_value[MSTATUS_MPRV];
    end
    if (mret_i) begin
      next_priv = state.mpp;
      next_mpp  = PRIV_U;
      if (state.mpp != PRIV_M) next_mprv = 1'b0;
    end
    if (rollback_i) begin
      next_priv = target_state.priv;
      next_mpp  = target_state.mpp;
      next_mprv = target_state.mprv;
    end
    if (trap_i) begin
      next_mpp  = next_priv;
      next_priv = PRIV_M;
    end

    check_priv_d.fetch = next_priv;
    check_priv_d.data  = (next_priv == PRIV_M && next_mprv) ? next_mpp : next_priv;
  end

  gs_tmr_reg #(
      .WIDTH      ($bits(check_priv_t)),
      .RESET_VALUE({PRIV_M, PRIV_M})
  ) u_check_priv_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (check_priv_d),
      .q_o   (check_priv_q),
      .err_o (err[7])
  );

  // ---------------------------------------------------------------------------
  // INTERRUPTS
  // ---------------------------------------------------------------------------
  // The sample uses the enables that hold after this edge, so an interrupt
  // is never taken after the instruction that disables it has committed.
  // It is formed once for the state as it stays and once for the rollback
  // target, and the rollback picks between the two finished samples.
  typedef struct packed {
    logic  meie;
    logic  mtie;
    logic  mbuserr_en;
    word_t mxie;
    logic  global_enable;
  } irq_enables_t;

  function automatic irq_sample_t irq_sample(input irq_enables_t enables,
                                             input logic [NUM_IRQ-1:0] lines,
                                             input logic timer_pending, input logic bus_error);
    irq_sample_t               sample;
    logic        [NUM_IRQ-1:0] masked;
    masked = enables.meie ? (lines & enables.mxie) : '0;
    sample = '0;
    if (enables.mtie && timer_pending) begin
      sample.valid = 1'b1;
      sample.code  = CAUSE_CODE_W'(IRQ_CAUSE_TIMER);
    end
    if (enables.mbuserr_en && bus_error) begin
      sample.valid = 1'b1;
      sample.code  = CAUSE_CODE_W'(IRQ_CAUSE_BUS_ERROR);
    end
    for (int line = NUM_IRQ - 1; line >= 0; line--) begin
      if (masked[line]) begin
        sample.valid = 1'b1;
        sample.code  = CAUSE_CODE_W'(IRQ_CAUSE_LINE0 + line);
      end
    end
    sample.wake = sample.valid;
    if (!enables.global_enable) sample.valid = 1'b0;
    return sample;
  endfunction

  irq_enables_t stay_enables;
  irq_enables_t target_enables;
  irq_sample_t  stay_sample;
  irq_sample_t  target_sample;

  // A CSR write or mret commits only without a rollback
  always_comb begin
    logic  next_mie;
    priv_e next_priv;

    stay_enables.meie       = state.meie;
    stay_enables.mtie       = state.mtie;
    stay_enables.mbuserr_en = state.mbuserr_en;
    stay_enables.mxie       = state.mxie;
    next_mie                = state.mie;
    next_priv               = state.priv;
    if (csr_write && access_addr_i == CSR_MIE) begin
      stay_enables.meie = write_value[MIE_MEIE];
      stay_enables.mtie = write_value[MIE_MTIE];
    end
    if (csr_write && access_addr_i == CSR_MBUSERR) begin
      stay_enables.mbuserr_en = write_value[MBUSERR_EN];
    end
    if (csr_write && access_addr_i == CSR_MXIE) stay_enables.mxie = write_value;
    if (csr_write && access_addr_i == CSR_MSTATUS) next_mie = write_value[MSTATUS_MIE];
    if (mret_i) begin
      next_priv = state.mpp;
      next_mie  = state.mpie;
    end
    stay_enables.global_enable   = (next_priv == PRIV_U) || next_mie;

    target_enables.meie          = target_state.meie;
    target_enables.mtie          = target_state.mtie;
    target_enables.mbuserr_en    = target_state.mbuserr_en;
    target_enables.mxie          = target_state.mxie;
    target_enables.global_enable = (target_state.priv == PRIV_U) || target_state.mie;
  end

  assign stay_sample   = irq_sample(stay_enables, irq_i, timer.timer_irq, buserr_pending_d);
  assign target_sample = irq_sample(target_enables, irq_i, timer.timer_irq, buserr_pending_d);

  // A trap leaves M mode with MIE clear, whichever state it lands on
  always_comb begin
    irq_d = rollback_i ? target_sample : stay_sample;
    if (trap_i) irq_d.valid = 1'b0;
  end

  assign irq_valid_o = irq_q.valid;
  assign irq_code_o = irq_q.code;

  // WFI wakes from the sample, a cycle after the source rises, to keep irq_i
  // out of the commit decision. The wake bit is set whenever valid is, so W
  // can commit a waiting wfi in the cycle of the trap.
  assign wake_o = irq_q.wake;

  // TRAP AT A ROLLBACK
  // The sample above was formed with the enables that a rollback in this
  // cycle replaces. The raw sources are therefore kept beside it, and the
  // target's enables are applied to them here, so a trap at a rollback obeys
  // the restored state at the usual distance. The bus error pending bit is
  // never restored, so its register already holds the value sampled.
  assign sources_d.lines = irq_i;
  assign sources_d.timer = timer.timer_irq;

  assign restore_sample = irq_sample(
      target_enables, sources_q.lines, sources_q.timer, buserr_pending_q
  );
  assign restore_irq_o = restore_sample.valid;
  assign restore_code_o = restore_sample.code;

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign priv_o = state.priv;
  assign mepc_o = state.mepc;

  always_comb begin
    state_o              = '0;
    state_o.priv         = state.priv;
    state_o.mstatus_mie  = state.mie;
    state_o.mstatus_mpie = state.mpie;
    state_o.mstatus_mpp  = state.mpp;
    state_o.mstatus_mprv = state.mprv;
    state_o.mtvec        = state.mtvec;
    state_o.mscratch     = state.mscratch;
    state_o.mepc         = state.mepc;
    state_o.mcause       = state.mcause;
    state_o.mtval        = state.mtval;
    state_o.mie          = mie_value;
    state_o.mcounteren   = state.mcounteren;
    state_o.minstret     = minstret;
    state_o.mxie         = state.mxie;
    state_o.mbuserr_en   = state.mbuserr_en;
  end

endmodule
