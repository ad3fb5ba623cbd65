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
    output logic                   illegal_o,
    output logic                   side_effect_o,     // PMP write
    output logic                   refetch_o,         // data privilege changes

    // Commit, traps and rollback
    input logic                    retire_i,
    input logic                    mret_i,
    input logic                    trap_i,
    input logic                    trap_interrupt_i,
    input logic              [5:0] trap_code_i,
    input gs_pkg::word_t           trap_epc_i,
    input gs_pkg::word_t           trap_tval_i,
    input logic                    rollback_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input gs_pkg::snapshot_t       target_i,          // pc is restored by the caller
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    quiesced_i,

    output gs_pkg::priv_e           priv_o,
    output gs_pkg::word_t           mepc_o,
    output gs_pkg::word_t           trap_vector_o,  // handler for trap_code_i
    output gs_pkg::snapshot_t       state_o,        // pc field unused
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

  typedef enum logic [1:0] {
    PMP_OFF   = 2'd0,
    PMP_TOR   = 2'd1,
    PMP_NA4   = 2'd2,
    PMP_NAPOT = 2'd3
  } pmp_mode_e;

  typedef struct packed {
    logic       lock;
    logic [1:0] reserved;
    pmp_mode_e  mode;
    logic       exec;
    logic       write;
    logic       read;
  } pmp_cfg_t;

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

  // PMP write that waits for its own interval to commit
  typedef struct packed {
    logic                       valid;
    logic                       is_cfg;
    logic [$clog2(NUM_PMP)-1:0] index;
    word_t                      data;
  } pmp_pending_t;

  typedef struct packed {
    logic                    valid;
    logic [CAUSE_CODE_W-1:0] code;
    logic                    wake;   // a source is pending and enabled, whatever MIE says
  } irq_sample_t;

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  trap_state_t                state_q;
  trap_state_t                state_d;
  logic         [       63:0] mcycle_q;
  logic         [       63:0] mcycle_d;
  logic         [       63:0] minstret_q;
  logic         [       63:0] minstret_d;
  logic                       buserr_pending_q;
  logic                       buserr_pending_d;
  word_t                      buserr_addr_q;
  word_t                      buserr_addr_d;
  pmp_cfg_t     [NUM_PMP-1:0] pmp_cfg_q;
  pmp_cfg_t     [NUM_PMP-1:0] pmp_cfg_d;
  word_t        [NUM_PMP-1:0] pmp_addr_q;
  word_t        [NUM_PMP-1:0] pmp_addr_d;
  pmp_pending_t               pending_q;
  pmp_pending_t               pending_d;
  irq_sample_t                irq_q;
  irq_sample_t                irq_d;
  logic         [        7:0] err;

  gs_tmr_reg #(
      .WIDTH      ($bits(trap_state_t)),
      .RESET_VALUE({PRIV_M, {($bits(trap_state_t) - 2) {1'b0}}})
  ) u_state_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (state_d),
      .q_o   (state_q),
      .err_o (err[0])
  );

  gs_tmr_reg #(
      .WIDTH(64)
  ) u_mcycle_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (mcycle_d),
      .q_o   (mcycle_q),
      .err_o (err[1])
  );

  gs_tmr_reg #(
      .WIDTH(64)
  ) u_minstret_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (minstret_d),
      .q_o   (minstret_q),
      .err_o (err[2])
  );

  gs_tmr_reg #(
      .WIDTH(1 + XLEN)
  ) u_buserr_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   ({buserr_pending_d, buserr_addr_d}),
      .q_o   ({buserr_pending_q, buserr_addr_q}),
      .err_o (err[3])
  );

  gs_tmr_reg #(
      .WIDTH($bits(pmp_cfg_q))
  ) u_pmp_cfg_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (pmp_cfg_d),
      .q_o   (pmp_cfg_q),
      .err_o (err[4])
  );

  gs_tmr_reg #(
      .WIDTH($bits(pmp_addr_q))
  ) u_pmp_addr_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (pmp_addr_d),
      .q_o   (pmp_addr_q),
      .err_o (err[5])
  );

  gs_tmr_reg #(
      .WIDTH($bits(pmp_pending_t))
  ) u_pending_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (pending_d),
      .q_o   (pending_q),
      .err_o (err[6])
  );

  gs_tmr_reg #(
      .WIDTH($bits(irq_sample_t))
  ) u_irq_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (irq_d),
      .q_o   (irq_q),
      .err_o (err[7])
  );

  assign tmr_err_o = |err;

  // ---------------------------------------------------------------------------
  // READ
  // ---------------------------------------------------------------------------
  word_t mstatus_value;
  word_t mie_value;
  word_t mip_value;
  logic  external_pending;
  word_t read_value;
  logic  known;
  logic  counter_gate;  // user counter enabled by mcounteren

  assign external_pending = |(irq_i & state_q.mxie);

  always_comb begin
    mstatus_value                 = '0;
    mstatus_value[MSTATUS_MIE]    = state_q.mie;
    mstatus_value[MSTATUS_MPIE]   = state_q.mpie;
    mstatus_value[MSTATUS_MPP+:2] = state_q.mpp;
    mstatus_value[MSTATUS_MPRV]   = state_q.mprv;

    mie_value                     = '0;
    mie_value[MIE_MTIE]           = state_q.mtie;
    mie_value[MIE_MEIE]           = state_q.meie;

    mip_value                     = '0;
    mip_value[MIE_MTIE]           = timer.timer_irq;
    mip_value[MIE_MEIE]           = external_pending;
  end

  always_comb begin
    read_value   = '0;
    known        = 1'b1;
    counter_gate = 1'b1;
    casez (access_addr_i)
      CSR_MSTATUS: read_value = mstatus_value;
      CSR_MISA: read_value = MISA_VALUE;
      CSR_MIE: read_value = mie_value;
      CSR_MTVEC: read_value = state_q.mtvec;
      CSR_MCOUNTEREN: read_value = {29'd0, state_q.mcounteren};
      CSR_MSTATUSH: read_value = '0;
      CSR_MSCRATCH: read_value = state_q.mscratch;
      CSR_MEPC: read_value = state_q.mepc;
      CSR_MCAUSE: read_value = state_q.mcause;
      CSR_MTVAL: read_value = state_q.mtval;
      CSR_MIP: read_value = mip_value;
      12'h3A?: begin
        if (access_addr_i[3:0] < 4'(NUM_PMPCFG)) begin
          read_value = pmp_cfg_q[access_addr_i[1:0]*4+:4];
        end else begin
          known = 1'b0;
        end
      end
      12'h3B?: read_value = pmp_addr_q[access_addr_i[3:0]];
      CSR_MXIE: read_value = state_q.mxie;
      CSR_MBUSERR: read_value = {30'd0, buserr_pending_q, state_q.mbuserr_en};
      CSR_MXIP: read_value = irq_i;
      CSR_MBUSERRADDR: read_value = buserr_addr_q;
      CSR_MCYCLE: read_value = mcycle_q[31:0];
      CSR_MINSTRET: read_value = minstret_q[31:0];
      CSR_MCYCLEH: read_value = mcycle_q[63:32];
      CSR_MINSTRETH: read_value = minstret_q[63:32];
      CSR_CYCLE: begin
        read_value   = mcycle_q[31:0];
        counter_gate = state_q.mcounteren[0];
      end
      CSR_TIME: begin
        read_value   = timer.mtime[31:0];
        counter_gate = state_q.mcounteren[1];
      end
      CSR_INSTRET: begin
        read_value   = minstret_q[31:0];
        counter_gate = state_q.mcounteren[2];
      end
      CSR_CYCLEH: begin
        read_value   = mcycle_q[63:32];
        counter_gate = state_q.mcounteren[0];
      end
      CSR_TIMEH: begin
        read_value   = timer.mtime[63:32];
        counter_gate = state_q.mcounteren[1];
      end
      CSR_INSTRETH: begin
        read_value   = minstret_q[63:32];
        counter_gate = state_q.mcounteren[2];
      end
      CSR_MVENDORID, CSR_MARCHID, CSR_MIMPID, CSR_MCONFIGPTR: read_value = '0;
      CSR_MHARTID: read_value = hart_id_i;
      default: begin
        // Unimplemented performance counters and events read zero, and the
        // user views of counters 3 to 31 are never enabled in mcounteren
        if ((access_addr_i[11:5] == 7'b1011_000 || access_addr_i[11:5] == 7'b1011_100
             || access_addr_i[11:5] == 7'b0011_001) && access_addr_i[4:0] >= 5'd3) begin
          read_value = '0;
        end else if ((access_addr_i[11:5] == 7'b1100_000 || access_addr_i[11:5] == 7'b1100_100)
                     && access_addr_i[4:0] >= 5'd3) begin
          read_value   = '0;
          counter_gate = 1'b0;
        end else begin
          known = 1'b0;
        end
      end
    endcase
  end

  assign read_data_o = read_value;

  // Bits 9:8 give the lowest privilege and bits 11:10 == 3 mark read-only
  always_comb begin
    illegal_o = !known;
    if (state_q.priv == PRIV_U && (access_addr_i[9:8] != 2'b00 || !counter_gate)) begin
      illegal_o = 1'b1;
    end
    if (access_write_i && access_addr_i[11:10] == 2'b11) illegal_o = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // WRITE VALUE
  // ---------------------------------------------------------------------------
  word_t write_value;
  word_t mstatus_write;  // write value of an access to mstatus
  logic  is_pmp;
  priv_e data_priv_now;
  priv_e data_priv_new;

  always_comb begin
    case (access_op_i)
      CSR_RS:  write_value = read_value | access_operand_i;
      CSR_RC:  write_value = read_value & ~access_operand_i;
      default: write_value = access_operand_i;
    endcase
  end

  // The refetch check takes mstatus alone, not the shared read mux, which
  // keeps irq_i (read through mip and mxip) off the W redirect
  always_comb begin
    case (access_op_i)
      CSR_RS:  mstatus_write = mstatus_value | access_operand_i;
      CSR_RC:  mstatus_write = mstatus_value & ~access_operand_i;
      default: mstatus_write = access_operand_i;
    endcase
  end

  assign is_pmp        = (access_addr_i[11:4] == CSR_PMPCFG0[11:4] && !access_addr_i[2])
                         || (access_addr_i[11:4] == CSR_PMPADDR0[11:4]);
  assign side_effect_o = is_pmp && access_write_i;

  // A change of the effective data privilege refetches, so that no younger
  // load or store has been checked with the old one
  function automatic priv_e legal_mpp(input logic [1:0] value);
    return (value == 2'b11) ? PRIV_M : PRIV_U;
  endfunction

  assign data_priv_now = (state_q.priv == PRIV_M && state_q.mprv) ? state_q.mpp : state_q.priv;
  assign data_priv_new = (state_q.priv == PRIV_M && mstatus_write[MSTATUS_MPRV]) ? legal_mpp(
      mstatus_write[MSTATUS_MPP+:2]
  ) : state_q.priv;
  assign refetch_o = access_write_i && (access_addr_i == CSR_MSTATUS)
      && (data_priv_new != data_priv_now);

  // ---------------------------------------------------------------------------
  // NEXT STATE
  // ---------------------------------------------------------------------------
  logic        csr_write;
  trap_state_t base;
  word_t       vector_base;

  assign csr_write = access_commit_i && access_write_i;
  assign vector_base = {(rollback_i ? target_i.mtvec[31:2] : state_q.mtvec[31:2]), 2'b00};

  // Interrupts use the vector table when mtvec is vectored
  assign trap_vector_o = (trap_interrupt_i && (rollback_i ? target_i.mtvec[0] : state_q.mtvec[0]))
      ? vector_base + {24'd0, trap_code_i, 2'b00} : vector_base;

  always_comb begin
    base = state_q;
    if (rollback_i) begin
      base.priv       = target_i.priv;
      base.mie        = target_i.mstatus_mie;
      base.mpie       = target_i.mstatus_mpie;
      base.mpp        = target_i.mstatus_mpp;
      base.mprv       = target_i.mstatus_mprv;
      base.mtvec      = target_i.mtvec;
      base.mscratch   = target_i.mscratch;
      base.mepc       = target_i.mepc;
      base.mcause     = target_i.mcause;
      base.mtval      = target_i.mtval;
      base.mtie       = target_i.mie[MIE_MTIE];
      base.meie       = target_i.mie[MIE_MEIE];
      base.mcounteren = target_i.mcounteren;
      base.mxie       = target_i.mxie;
      base.mbuserr_en = target_i.mbuserr_en;
    end

    state_d = base;

    // CSR instruction
    if (csr_write) begin
      case (access_addr_i)
        CSR_MSTATUS: begin
          state_d.mie  = write_value[MSTATUS_MIE];
          state_d.mpie = write_value[MSTATUS_MPIE];
          state_d.mpp  = legal_mpp(write_value[MSTATUS_MPP+:2]);
          state_d.mprv = write_value[MSTATUS_MPRV];
        end
        CSR_MIE: begin
          state_d.mtie = write_value[MIE_MTIE];
          state_d.meie = write_value[MIE_MEIE];
        end
        CSR_MTVEC:      state_d.mtvec = write_value & ~word_t'(2);
        CSR_MCOUNTEREN: state_d.mcounteren = write_value[2:0];
        CSR_MSCRATCH:   state_d.mscratch = write_value;
        CSR_MEPC:       state_d.mepc = write_value & ~word_t'(1);
        CSR_MCAUSE:     state_d.mcause = write_value;
        CSR_MTVAL:      state_d.mtval = write_value;
        CSR_MXIE:       state_d.mxie = write_value;
        CSR_MBUSERR:    state_d.mbuserr_en = write_value[MBUSERR_EN];
        default:        ;
      endcase
    end

    // MRET
    if (mret_i) begin
      state_d.priv = state_q.mpp;
      state_d.mie  = state_q.mpie;
      state_d.mpie = 1'b1;
      state_d.mpp  = PRIV_U;
      if (state_q.mpp != PRIV_M) state_d.mprv = 1'b0;
    end

    // Trap entry, on top of a restored state when both fall together
    if (trap_i) begin
      state_d.mepc   = trap_epc_i;
      state_d.mcause = {trap_interrupt_i, {(XLEN - 1 - CAUSE_CODE_W) {1'b0}}, trap_code_i};
      state_d.mtval  = trap_tval_i;
      state_d.mpie   = base.mie;
      state_d.mie    = 1'b0;
      state_d.mpp    = base.priv;
      state_d.priv   = PRIV_M;
    end
  end

  // COUNTERS
  // A write to either half of a counter takes the place of the whole 64-bit
  // increment in that cycle, so the other half keeps its value, as Spike does.
  // mcycle is never restored, minstret is.
  // The increment is formed from the register alone and the late retire
  // signal only selects it, so retire does not ride the carry chain.
  logic [63:0] minstret_next;

  assign minstret_next = minstret_q + 64'd1;

  always_comb begin
    mcycle_d = mcycle_q + 64'd1;
    if (csr_write && access_addr_i == CSR_MCYCLE) mcycle_d = {mcycle_q[63:32], write_value};
    if (csr_write && access_addr_i == CSR_MCYCLEH) mcycle_d = {write_value, mcycle_q[31:0]};

    minstret_d = minstret_q;
    if (retire_i) minstret_d = minstret_next;
    if (rollback_i) minstret_d = target_i.minstret;
    if (csr_write && access_addr_i == CSR_MINSTRET) minstret_d = {minstret_q[63:32], write_value};
    if (csr_write && access_addr_i == CSR_MINSTRETH) minstret_d = {write_value, minstret_q[31:0]};
  end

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
  // The write is held from its commit until quiesced shows that its own
  // interval has committed. A rollback before then drops it.
  assign pmp_pending_o = pending_q.valid;
  assign pmp_apply_o   = pending_q.valid && quiesced_i && !rollback_i;

  always_comb begin
    pending_d = pending_q;
    if (rollback_i || pmp_apply_o) pending_d.valid = 1'b0;
    if (csr_write && side_effect_o) begin
      pending_d.valid  = 1'b1;
      pending_d.is_cfg = !access_addr_i[4];
      pending_d.index  = access_addr_i[3:0];
      pending_d.data   = write_value;
    end
  end

  always_comb begin
    pmp_cfg_d  = pmp_cfg_q;
    pmp_addr_d = pmp_addr_q;
    for (int k = 0; k < 4; k++) begin
      int unsigned entry;
      pmp_cfg_t    value;
      entry          = 32'(pending_q.index[1:0]) * 4 + k;
      value          = pending_q.data[k*8+:8];
      value.reserved = '0;
      if (!value.read) value.write = 1'b0;  // R=0 W=1 is reserved
      if (pmp_apply_o && pending_q.is_cfg && !pmp_cfg_q[entry].lock) pmp_cfg_d[entry] = value;
    end
    for (int i = 0; i < NUM_PMP; i++) begin
      logic next_locks_tor;
      next_locks_tor = (i + 1 < NUM_PMP) && pmp_cfg_q[(i+1)%NUM_PMP].lock
          && (pmp_cfg_q[(i+1)%NUM_PMP].mode == PMP_TOR);
      if (pmp_apply_o && !pending_q.is_cfg && 32'(pending_q.index) == i && !pmp_cfg_q[i].lock
          && !next_locks_tor) begin
        pmp_addr_d[i] = pending_q.data;
      end
    end
  end

  assign pmp.cfg        = pmp_cfg_q;
  assign pmp.addr       = pmp_addr_q;
  assign pmp.fetch_priv = state_q.priv;
  assign pmp.data_priv  = data_priv_now;

  // ---------------------------------------------------------------------------
  // INTERRUPTS
  // ---------------------------------------------------------------------------
  // The sample uses the enables that hold after this edge, so an interrupt
  // is never taken after the instruction that disables it has committed.
  logic [NUM_IRQ-1:0] lines_next;
  logic               global_next;

  assign lines_next  = state_d.meie ? (irq_i & state_d.mxie) : '0;
  assign global_next = (state_d.priv == PRIV_U) || state_d.mie;

  always_comb begin
    irq_d = '0;
    if (state_d.mtie && timer.timer_irq) begin
      irq_d.valid = 1'b1;
      irq_d.code  = CAUSE_CODE_W'(IRQ_CAUSE_TIMER);
    end
    if (state_d.mbuserr_en && buserr_pending_d) begin
      irq_d.valid = 1'b1;
      irq_d.code  = CAUSE_CODE_W'(IRQ_CAUSE_BUS_ERROR);
    end
    for (int line = NUM_IRQ - 1; line >= 0; line--) begin
      if (lines_next[line]) begin
        irq_d.valid = 1'b1;
        irq_d.code  = CAUSE_CODE_W'(IRQ_CAUSE_LINE0 + line);
      end
    end
    irq_d.wake = irq_d.valid;
    if (!global_next) irq_d.valid = 1'b0;
  end

  assign irq_valid_o = irq_q.valid;
  assign irq_code_o = irq_q.code;

  // WFI wakes from the sample, a cycle after the source rises, to keep irq_i
  // out of the commit decision. The wake bit is set whenever valid is, so W
  // can commit a waiting wfi in the cycle of the trap.
  assign wake_o = irq_q.wake;

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign priv_o = state_q.priv;
  assign mepc_o = state_q.mepc;

  always_comb begin
    state_o              = '0;
    state_o.priv         = state_q.priv;
    state_o.mstatus_mie  = state_q.mie;
    state_o.mstatus_mpie = state_q.mpie;
    state_o.mstatus_mpp  = state_q.mpp;
    state_o.mstatus_mprv = state_q.mprv;
    state_o.mtvec        = state_q.mtvec;
    state_o.mscratch     = state_q.mscratch;
    state_o.mepc         = state_q.mepc;
    state_o.mcause       = state_q.mcause;
    state_o.mtval        = state_q.mtval;
    state_o.mie          = mie_value;
    state_o.mcounteren   = state_q.mcounteren;
    state_o.minstret     = minstret_q;
    state_o.mxie         = state_q.mxie;
    state_o.mbuserr_en   = state_q.mbuserr_en;
  end

endmodule
