// Shared widths, memory map, encodings and pipeline packets of the subsystem.
package gs_pkg;

  // ---------------------------------------------------------------------------
  // WIDTHS
  // ---------------------------------------------------------------------------
  localparam int unsigned XLEN = 32;
  localparam int unsigned CHECK_W = 7;
  localparam int unsigned CODE_W = XLEN + CHECK_W;  // 39-bit SEC-DED word
  localparam int unsigned NUM_REGS = 32;
  localparam int unsigned REG_ADDR_W = 5;
  localparam int unsigned CSR_ADDR_W = 12;
  localparam int unsigned NUM_IRQ = 32;
  localparam int unsigned NUM_PMP = 16;
  localparam int unsigned NUM_TT = 8;
  localparam int unsigned SEQ_W = 4;  // interval sequence number
  localparam int unsigned SB_DEPTH = 16;
  localparam int unsigned BP_META_W = 8;  // front-end private, carried down the pipe

  typedef logic [XLEN-1:0] word_t;

  // PMP CONFIGURATION FIELDS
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
  typedef logic [CODE_W-1:0] code_t;
  typedef logic [REG_ADDR_W-1:0] reg_addr_t;
  typedef logic [SEQ_W-1:0] seq_t;

  // ---------------------------------------------------------------------------
  // MEMORY MAP
  // ---------------------------------------------------------------------------
  localparam logic [31:0] ITCM_BASE = 32'h1000_0000;
  localparam logic [31:0] ITCM_MASK = 32'hFFFF_0000;
  localparam logic [31:0] DTCM_BASE = 32'h2000_0000;
  localparam logic [31:0] DTCM_MASK = 32'hFFFF_0000;
  localparam logic [31:0] LDEV_BASE = 32'h0300_0000;
  localparam logic [31:0] LDEV_MASK = 32'hFFFF_0000;
  localparam logic [31:0] AXIMEM_BASE = 32'h4000_0000;
  localparam logic [31:0] AXIMEM_MASK = 32'hC000_0000;
  localparam logic [31:0] AXIDEV_BASE = 32'h8000_0000;
  localparam logic [31:0] AXIDEV_MASK = 32'h8000_0000;

  localparam logic [31:0] RESET_PC = ITCM_BASE;

  localparam int unsigned TCM_WORDS = 16384;
  localparam int unsigned TCM_ADDR_W = 14;  // word address
  localparam int unsigned TCM_BANKS = 8;
  localparam int unsigned TCM_BANK_WORDS = 2048;
  localparam int unsigned TCM_BANK_ADDR_W = 11;

  typedef logic [TCM_ADDR_W-1:0] tcm_addr_t;

  typedef enum logic [2:0] {
    REGION_NONE   = 3'd0,
    REGION_ITCM   = 3'd1,
    REGION_DTCM   = 3'd2,
    REGION_LDEV   = 3'd3,
    REGION_AXIMEM = 3'd4,
    REGION_AXIDEV = 3'd5
  } region_e;

  function automatic region_e addr_region(input logic [31:0] addr);
    if ((addr & ITCM_MASK) == ITCM_BASE) return REGION_ITCM;
    if ((addr & DTCM_MASK) == DTCM_BASE) return REGION_DTCM;
    if ((addr & LDEV_MASK) == LDEV_BASE) return REGION_LDEV;
    if ((addr & AXIMEM_MASK) == AXIMEM_BASE) return REGION_AXIMEM;
    if ((addr & AXIDEV_MASK) == AXIDEV_BASE) return REGION_AXIDEV;
    return REGION_NONE;
  endfunction

  // Device regions are strongly ordered and never speculative
  function automatic logic region_is_device(input region_e region);
    return (region == REGION_LDEV) || (region == REGION_AXIDEV);
  endfunction

  // ---------------------------------------------------------------------------
  // SEC-DED CODE
  // ---------------------------------------------------------------------------
  // Odd-weight (Hsiao) columns: every weight-3 pattern of the seven check
  // bits in numeric order, then weight 5, then weight 7. Data bit i uses
  // column i, check bit j uses the unit column 1 << j. The (39,32) word code
  // uses the first 32 columns, the journal code the first 38.
  function automatic logic [CHECK_W-1:0] secded_column(input int unsigned index);
    int unsigned found;
    found = 0;
    for (int weight = 3; weight <= 7; weight += 2) begin
      for (int value = 1; value < (1 << CHECK_W); value++) begin
        if ($countones(value[CHECK_W-1:0]) == weight) begin
          if (found == index) return value[CHECK_W-1:0];
          found++;
        end
      end
    end
    return '0;
  endfunction

  // Codeword layout: {check[6:0], data[DATA_W-1:0]}
  localparam int unsigned JOURNAL_DATA_W = REG_ADDR_W + XLEN + 1;  // {end, reg, value}
  localparam int unsigned JOURNAL_CODE_W = JOURNAL_DATA_W + CHECK_W;

  // Zero data encodes to an all-zero codeword with this code
  localparam code_t ZERO_CODEWORD = '0;

  // ---------------------------------------------------------------------------
  // PRIVILEGE, EXCEPTIONS, INTERRUPTS
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PRIV_U = 2'b00,
    PRIV_M = 2'b11
  } priv_e;

  typedef enum logic [4:0] {
    EXC_INSTR_MISALIGNED = 5'd0,
    EXC_INSTR_ACCESS     = 5'd1,
    EXC_ILLEGAL          = 5'd2,
    EXC_BREAKPOINT       = 5'd3,
    EXC_LOAD_MISALIGNED  = 5'd4,
    EXC_LOAD_ACCESS      = 5'd5,
    EXC_STORE_MISALIGNED = 5'd6,
    EXC_STORE_ACCESS     = 5'd7,
    EXC_ECALL_U          = 5'd8,
    EXC_ECALL_M          = 5'd11
  } exc_cause_e;

  // Interrupt causes: machine timer 7, external line n at 16 + n
  localparam int unsigned IRQ_CAUSE_TIMER = 7;
  localparam int unsigned IRQ_CAUSE_LINE0 = 16;
  // Bus error interrupt for an AXI error on an access that already committed,
  // below every external line and above the timer
  localparam int unsigned IRQ_CAUSE_BUS_ERROR = 48;

  // Custom machine CSRs for the 32 external lines and the bus error
  localparam logic [11:0] CSR_MXIE = 12'h7C0;        // per-line enables
  localparam logic [11:0] CSR_MBUSERR = 12'h7C1;     // bit 0 enable, bit 1 pending (write 1 clears)
  localparam logic [11:0] CSR_MXIP = 12'hFC0;        // per-line levels, read-only
  localparam logic [11:0] CSR_MBUSERRADDR = 12'hFC1; // address of the failed access, read-only

  typedef struct packed {
    logic       valid;
    exc_cause_e cause;
    word_t      tval;
  } exc_t;

  // ---------------------------------------------------------------------------
  // DECODED CONTROL
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    ALU_ADD,
    ALU_SUB,
    ALU_SLL,
    ALU_SLT,
    ALU_SLTU,
    ALU_XOR,
    ALU_SRL,
    ALU_SRA,
    ALU_OR,
    ALU_AND,
    ALU_PASS_B
  } alu_op_e;

  typedef enum logic [1:0] {
    OPA_RS1,
    OPA_PC,
    OPA_ZERO
  } opa_sel_e;

  typedef enum logic [0:0] {
    OPB_RS2,
    OPB_IMM
  } opb_sel_e;

  typedef enum logic [2:0] {
    BR_NONE,
    BR_EQ,
    BR_NE,
    BR_LT,
    BR_GE,
    BR_LTU,
    BR_GEU
  } branch_e;

  typedef enum logic [1:0] {
    MEM_BYTE = 2'd0,
    MEM_HALF = 2'd1,
    MEM_WORD = 2'd2
  } mem_size_e;

  typedef enum logic [1:0] {
    MUL_MUL,
    MUL_MULH,
    MUL_MULHSU,
    MUL_MULHU
  } mul_op_e;

  typedef enum logic [1:0] {
    DIV_DIV,
    DIV_DIVU,
    DIV_REM,
    DIV_REMU
  } div_op_e;

  typedef enum logic [1:0] {
    CSR_RW = 2'd1,
    CSR_RS = 2'd2,
    CSR_RC = 2'd3
  } csr_op_e;

  // Where the destination value comes from
  typedef enum logic [2:0] {
    RES_ALU,
    RES_LINK,
    RES_LOAD,
    RES_MUL,
    RES_DIV,
    RES_CSR
  } result_src_e;

  typedef struct packed {
    logic        illegal;
    alu_op_e     alu_op;
    opa_sel_e    opa_sel;
    opb_sel_e    opb_sel;
    branch_e     branch;
    logic        jal;
    logic        jalr;
    logic        load;
    logic        store;
    mem_size_e   mem_size;
    logic        mem_unsigned;
    logic        mul;
    mul_op_e     mul_op;
    logic        div;
    div_op_e     div_op;
    logic        csr;
    csr_op_e     csr_op;
    logic        csr_imm;  // source is the 5-bit zimm in the rs1 field
    logic        ecall;
    logic        ebreak;
    logic        mret;
    logic        wfi;
    logic        fence;
    logic        fence_i;
    result_src_e result_src;
    logic        rd_we;
    reg_addr_t   rd;
    reg_addr_t   rs1;
    reg_addr_t   rs2;
    logic        rs1_used;
    logic        rs2_used;
    word_t       imm;
  } ctrl_t;

  // Branch predictor entry kinds
  typedef enum logic [1:0] {
    BP_BRANCH,
    BP_JUMP,
    BP_CALL,
    BP_RETURN
  } bp_kind_e;

  // ---------------------------------------------------------------------------
  // PIPELINE PACKETS
  // ---------------------------------------------------------------------------
  // F3 to D
  typedef struct packed {
    word_t                 pc;
    word_t                 instr;        // expanded to 32 bits
    logic                  compressed;
    logic [15:0]           parcel;       // original 16-bit parcel of a compressed instruction
    logic                  pred_taken;
    word_t                 pred_target;
    logic [BP_META_W-1:0]  bp_meta;
    exc_t                  exc;          // fetch access fault
    logic                  itcm_fatal;   // fetched word had an uncorrectable error
  } fetch_pkt_t;

  // D to X
  typedef struct packed {
    word_t                pc;
    word_t                instr;
    logic                 compressed;
    ctrl_t                ctrl;
    word_t                rs1_val;
    word_t                rs2_val;
    logic                 pred_taken;
    word_t                pred_target;
    logic [BP_META_W-1:0] bp_meta;
    exc_t                 exc;
    logic                 itcm_fatal;
    logic                 rf_uncorr;    // an operand read had an uncorrectable error
    logic                 rs1_bypass;   // rs1 is a DTCM load, taken in X from the M-to-W register
    logic                 rs2_bypass;
    logic [15:0]          parcel;       // original parcel of a compressed instruction, for the trace
    word_t                sequential_pc;          // pc + 2 or pc + 4
    word_t                pc_target;              // pc + imm of a branch or jal
    logic                 pc_target_predicted;    // pc_target == pred_target
    logic                 pc_target_sequential;   // pc_target == sequential_pc
    logic                 prediction_sequential;  // pred_target == sequential_pc
  } issue_pkt_t;

  // X to M and M to W
  typedef struct packed {
    word_t       pc;
    word_t       npc;          // architectural next PC (branch outcome resolved)
    word_t       instr;
    logic        compressed;
    ctrl_t       ctrl;
    word_t       result;       // ALU or link value; load, mul, div filled in later
    word_t       rs1_val;      // CSR source
    word_t       store_data;
    word_t       mem_addr;
    region_e     mem_region;
    exc_t        exc;
    logic        itcm_fatal;
    logic        rf_uncorr;
    logic        dtcm_uncorr;  // load data had an uncorrectable error (M onward)
    logic [15:0] parcel;       // original parcel of a compressed instruction, for the trace
  } exec_pkt_t;

  // Value in flight for forwarding into D
  typedef struct packed {
    logic      valid;  // stage holds a live instruction that writes rd
    reg_addr_t rd;
    logic      ready;  // value below is final this cycle
    word_t     value;
  } fwd_t;

  // ---------------------------------------------------------------------------
  // RESTORABLE STATE
  // ---------------------------------------------------------------------------
  // Captured at every interval close, restored by a rollback. PMP registers
  // are not here: a side-effecting CSR write takes effect only once its
  // interval has committed, so it never needs undoing.
  typedef struct packed {
    word_t       pc;
    priv_e       priv;
    logic        mstatus_mie;
    logic        mstatus_mpie;
    priv_e       mstatus_mpp;
    logic        mstatus_mprv;
    word_t       mtvec;
    word_t       mscratch;
    word_t       mepc;
    word_t       mcause;
    word_t       mtval;
    word_t       mie;
    logic [2:0]  mcounteren;
    logic [63:0] minstret;
    word_t       mxie;
    logic        mbuserr_en;
  } snapshot_t;

  // ---------------------------------------------------------------------------
  // PIPELINE STAGES AND UNITS
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    STAGE_F1,
    STAGE_F2,
    STAGE_F3,
    STAGE_D,
    STAGE_X,
    STAGE_M,
    STAGE_W,
    STAGE_SYS
  } stage_e;
  localparam int unsigned NUM_STAGES = 8;
  typedef logic [NUM_STAGES-1:0] stage_flags_t;

  typedef enum logic [3:0] {
    UNIT_FRONTEND,
    UNIT_DECODE,
    UNIT_EXECUTE,
    UNIT_LSU,
    UNIT_CSR,
    UNIT_CHECKPOINT,
    UNIT_SCRUBBER,
    UNIT_TIMEBASE,
    UNIT_SAFETY
  } unit_e;
  localparam int unsigned NUM_UNITS = 9;
  typedef logic [NUM_UNITS-1:0] unit_flags_t;

  // Error classes seen by the safety manager
  typedef enum logic [1:0] {
    ERR_CORRECTED  = 2'd0,
    ERR_ROLLED_BACK = 2'd1,
    ERR_FATAL      = 2'd2,
    ERR_BUS        = 2'd3   // bus error response on a committed access
  } err_class_e;

  typedef struct packed {
    logic       valid;
    err_class_e err_class;
    unit_e      unit;
    word_t      addr;
  } err_event_t;

  // Reports a unit can raise in one cycle, each counted on its own
  localparam int unsigned EVENT_SLOTS = 3;
  typedef err_event_t [EVENT_SLOTS-1:0] unit_events_t;

  // ---------------------------------------------------------------------------
  // LOCAL DEVICES (timebase, offsets in the 0x0300_0000 region)
  // ---------------------------------------------------------------------------
  localparam logic [15:0] TB_TIME_LO        = 16'h0000;
  localparam logic [15:0] TB_TIME_HI        = 16'h0004;
  localparam logic [15:0] TB_STEP_LO        = 16'h0008;
  localparam logic [15:0] TB_STEP_HI        = 16'h000C;
  localparam logic [15:0] TB_STEP_CTRL      = 16'h0010;
  localparam logic [15:0] TB_PPS_COUNT      = 16'h0014;
  localparam logic [15:0] TB_PPS_CAPTURE_LO = 16'h0018;
  localparam logic [15:0] TB_PPS_CAPTURE_HI = 16'h001C;
  localparam logic [15:0] TB_MTIME_LO       = 16'h0020;
  localparam logic [15:0] TB_MTIME_HI       = 16'h0024;
  localparam logic [15:0] TB_MTIMECMP_LO    = 16'h0028;
  localparam logic [15:0] TB_MTIMECMP_HI    = 16'h002C;
  localparam logic [15:0] TB_TT_LEVEL       = 16'h0030;
  localparam logic [15:0] TB_TT_FILL        = 16'h0034;
  localparam logic [15:0] TB_TT_FLAGS       = 16'h0038;
  localparam logic [15:0] TB_TT_TIME_LO     = 16'h0040;
  localparam logic [15:0] TB_TT_TIME_HI     = 16'h0044;
  localparam logic [15:0] TB_TT_PUSH        = 16'h0060;  // channel c at + 4c
  localparam int unsigned TT_DEPTH = 4;

  // ---------------------------------------------------------------------------
  // SAFETY MANAGER (APB offsets)
  // ---------------------------------------------------------------------------
  localparam logic [19:0] SM_ID          = 20'h0_0000;
  localparam logic [19:0] SM_STATUS      = 20'h0_0004;
  localparam logic [19:0] SM_COMMAND     = 20'h0_0008;
  localparam logic [19:0] SM_FATAL_CAUSE = 20'h0_000C;
  localparam logic [19:0] SM_DRAIN_LIMIT = 20'h0_0010;
  localparam logic [19:0] SM_WDT_OPEN    = 20'h0_0020;
  localparam logic [19:0] SM_WDT_CLOSE   = 20'h0_0024;
  localparam logic [19:0] SM_WDT_CTRL    = 20'h0_0028;
  localparam logic [19:0] SM_WDT_KICK    = 20'h0_002C;
  localparam logic [19:0] SM_WDT_COUNT   = 20'h0_0030;
  localparam logic [19:0] SM_LOG_COUNT   = 20'h0_0040;
  localparam logic [19:0] SM_LOG_LOST    = 20'h0_0044;
  localparam logic [19:0] SM_LOG_POP     = 20'h0_0048;
  localparam logic [19:0] SM_LOG_INFO    = 20'h0_0050;
  localparam logic [19:0] SM_LOG_ADDR    = 20'h0_0054;
  localparam logic [19:0] SM_LOG_STAMP_LO = 20'h0_0058;
  localparam logic [19:0] SM_LOG_STAMP_HI = 20'h0_005C;
  localparam logic [19:0] SM_COUNTERS    = 20'h0_0100;  // unit u, class k at + 16u + 4k
  localparam logic [19:0] SM_ITCM_WINDOW = 20'h4_0000;  // 64 KiB each
  localparam logic [19:0] SM_DTCM_WINDOW = 20'h5_0000;

  localparam logic [31:0] SM_ID_VALUE     = 32'h4753_0100;
  localparam logic [15:0] SM_COMMAND_KEY  = 16'hA5C3;
  localparam logic [1:0]  SM_CMD_RUN      = 2'd1;
  localparam logic [1:0]  SM_CMD_RESET    = 2'd2;
  localparam logic [31:0] SM_WDT_KEY      = 32'h4B1C_0DE5;
  localparam int unsigned SM_LOG_DEPTH    = 16;
  localparam int unsigned SM_COUNTER_W    = 16;
  localparam logic [31:0] SM_DRAIN_LIMIT_RESET = 32'd4096;

  // ---------------------------------------------------------------------------
  // AXI
  // ---------------------------------------------------------------------------
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 32;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  // Cache attributes: normal non-cacheable bufferable memory, device non-bufferable
  localparam logic [3:0] AXI_CACHE_MEMORY = 4'b0011;
  localparam logic [3:0] AXI_CACHE_DEVICE = 4'b0000;

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  localparam int unsigned APB_ADDR_W = 20;
  localparam int unsigned APB_DATA_W = 32;

endpackage
