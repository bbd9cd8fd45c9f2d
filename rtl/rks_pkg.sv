// Rakvere-SMT shared definitions

package rks_pkg;

  // ---------------------------------------------------------------------------
  // Build selection
  // ---------------------------------------------------------------------------
  // The build is chosen by a define in the build's file list (rtl/rks_full.f,
  // rtl/rks_mgmt.f, rtl/rks_formal.f, rtl/rks_layout.f), because a package
  // cannot take parameters.

`ifdef RKS_BUILD_FORMAL
  localparam int unsigned NUM_THREADS = 2;
  localparam bit HAS_FP = 1'b0;
  localparam int unsigned NUM_PREG_INT = 48;
  localparam int unsigned NUM_PREG_FP = 0;
  localparam int unsigned NUM_AREG_INT = 19;
  localparam int unsigned ROB_SIZE = 16;
  localparam int unsigned NUM_CKPT = 4;
  localparam int unsigned CKPT_PER_THREAD = 3;
  localparam int unsigned IQ_SIZE = 4;
  localparam int unsigned RB_DEPTH = 4;
  localparam int unsigned LQ_PER_THREAD = 4;
  localparam int unsigned SQ_PER_THREAD = 4;
  localparam int unsigned WINDOW_MIN = 8;
  localparam int unsigned WINDOW_MAX = 64;
  localparam int unsigned WINDOW_RESET = 16;
`elsif RKS_BUILD_LAYOUT
  // Layout build: every unit and FP at the smallest sizes that keep 31 renamed
  // registers per thread, so that one flow run places and routes the whole top
  localparam int unsigned NUM_THREADS = 2;
  localparam bit HAS_FP = 1'b1;
  localparam int unsigned NUM_PREG_INT = 72;
  localparam int unsigned NUM_PREG_FP = 72;
  localparam int unsigned NUM_AREG_INT = 31;
  localparam int unsigned ROB_SIZE = 16;
  localparam int unsigned NUM_CKPT = 4;
  localparam int unsigned CKPT_PER_THREAD = 3;
  localparam int unsigned IQ_SIZE = 4;
  localparam int unsigned RB_DEPTH = 4;
  localparam int unsigned LQ_PER_THREAD = 4;
  localparam int unsigned SQ_PER_THREAD = 4;
  localparam int unsigned WINDOW_MIN = 256;
  localparam int unsigned WINDOW_MAX = 65536;
  localparam int unsigned WINDOW_RESET = 8000;
`elsif RKS_BUILD_MGMT
  localparam int unsigned NUM_THREADS = 2;
  localparam bit HAS_FP = 1'b0;
  localparam int unsigned NUM_PREG_INT = 96;
  localparam int unsigned NUM_PREG_FP = 0;
  localparam int unsigned NUM_AREG_INT = 31;
  localparam int unsigned ROB_SIZE = 64;
  localparam int unsigned NUM_CKPT = 16;
  localparam int unsigned CKPT_PER_THREAD = 6;
  localparam int unsigned IQ_SIZE = 16;
  localparam int unsigned RB_DEPTH = 8;
  localparam int unsigned LQ_PER_THREAD = 16;
  localparam int unsigned SQ_PER_THREAD = 16;
  localparam int unsigned WINDOW_MIN = 256;
  localparam int unsigned WINDOW_MAX = 65536;
  localparam int unsigned WINDOW_RESET = 8000;
`else
  localparam int unsigned NUM_THREADS = 4;
  localparam bit HAS_FP = 1'b1;
  localparam int unsigned NUM_PREG_INT = 192;
  localparam int unsigned NUM_PREG_FP = 160;
  localparam int unsigned NUM_AREG_INT = 31;
  localparam int unsigned ROB_SIZE = 128;
  localparam int unsigned NUM_CKPT = 16;
  localparam int unsigned CKPT_PER_THREAD = 6;
  localparam int unsigned IQ_SIZE = 16;
  localparam int unsigned RB_DEPTH = 8;
  localparam int unsigned LQ_PER_THREAD = 16;
  localparam int unsigned SQ_PER_THREAD = 16;
  localparam int unsigned WINDOW_MIN = 256;
  localparam int unsigned WINDOW_MAX = 65536;
  localparam int unsigned WINDOW_RESET = 8000;
`endif

  // ---------------------------------------------------------------------------
  // Sizes common to every build
  // ---------------------------------------------------------------------------
  localparam int unsigned XLEN = 64;
  localparam int unsigned RENAME_WIDTH = 4;
  localparam int unsigned COMMIT_WIDTH = 4;
  localparam int unsigned WALK_WIDTH = 4;
  localparam int unsigned NUM_AREG_FP = 32;
  localparam int unsigned RESERVE_REGS = 4;
  localparam int unsigned PREPICK_DEPTH = 8;
  localparam int unsigned NUM_SHADOW = 8;
  localparam int unsigned QUEUE_CAP_RESET = 10;
  localparam int unsigned QUEUE_RESERVE = (IQ_SIZE >= 4 * NUM_THREADS) ? 2 : 1;  // per thread and queue
  localparam int unsigned QUEUE_RESERVE_SHORT = IQ_SIZE / 4;  // per queue, after a cut by its room
  localparam int unsigned SHORT_HOLD = 16;  // cycles the larger reserve lasts after a cut
  localparam int unsigned STARVE_LIMIT = 16;
  localparam int unsigned PROGRESS_BOUND = 4 * STARVE_LIMIT + IQ_SIZE;  // rename wait past a window
  localparam int unsigned MUL_LATENCY = 3;
  localparam int unsigned FP0_LATENCY = 4;
  localparam int unsigned FP1_LATENCY = 2;
  localparam int unsigned FPDIV_LATENCY = 20;
  localparam int unsigned LOAD_LATENCY = 4;
  localparam int unsigned DIV_LATENCY = 66;  // EX start to result, every divide
  localparam int unsigned TH_O_RESET = 184;  // 72 percent in 1/256 units
  localparam int unsigned TH_IH_RESET = 154;  // 60 percent in 1/256 units

  // Issue queues and ports
  localparam int unsigned NUM_IQ = HAS_FP ? 4 : 3;
  localparam int unsigned NUM_IQ_INT_RD = 6;
  localparam int unsigned NUM_IQ_FP_RD = 4;
  localparam int unsigned NUM_INT_WR = HAS_FP ? 5 : 4;
  localparam int unsigned NUM_FP_WR = 3;
  localparam int unsigned NUM_ALU = 3;
  localparam int unsigned NUM_PORTS = HAS_FP ? 7 : 5;  // indexed by port_e
  // Most read-port refusals of one load, store or FP part: its first, and one
  // for the refused part of every other port that goes first
  localparam int unsigned RR_REFUSE_MAX = NUM_PORTS - NUM_ALU;
  localparam int unsigned NUM_WAKE = 4;  // ALU0, ALU1, ALU2, load speculative
  localparam int unsigned NUM_LATE_WAKE = HAS_FP ? 3 : 1;  // load fill, FP0, FP1
  localparam int unsigned NUM_WB_TRACE = NUM_INT_WR + (HAS_FP ? NUM_FP_WR : 0);

  // ---------------------------------------------------------------------------
  // Derived widths
  // ---------------------------------------------------------------------------
  localparam int unsigned TID_W = (NUM_THREADS > 1) ? $clog2(NUM_THREADS) : 1;
  localparam int unsigned TCNT_W = $clog2(NUM_THREADS + 1);
  localparam int unsigned NUM_PREG_MAX = (NUM_PREG_INT > NUM_PREG_FP) ? NUM_PREG_INT : NUM_PREG_FP;
  localparam int unsigned PREG_W = $clog2(NUM_PREG_MAX);
  localparam int unsigned PREG_CNT_W = $clog2(NUM_PREG_MAX + 1);
  localparam int unsigned AREG_W = 5;
  localparam int unsigned ROB_ID_W = $clog2(ROB_SIZE);
  localparam int unsigned ROB_CNT_W = $clog2(ROB_SIZE + 1);
  localparam int unsigned CKPT_ID_W = $clog2(NUM_CKPT);
  localparam int unsigned IQ_IDX_W = $clog2(IQ_SIZE);
  localparam int unsigned IQ_CNT_W = $clog2(IQ_SIZE + 1);
  localparam int unsigned LQ_IDX_W = $clog2(LQ_PER_THREAD);
  localparam int unsigned SQ_IDX_W = $clog2(SQ_PER_THREAD);
  localparam int unsigned LQ_CNT_W = $clog2(LQ_PER_THREAD + 1);
  localparam int unsigned SQ_CNT_W = $clog2(SQ_PER_THREAD + 1);
  localparam int unsigned RB_CNT_W = $clog2(RB_DEPTH + 1);
  localparam int unsigned GRP_CNT_W = $clog2(RENAME_WIDTH + 1);
  localparam int unsigned SHADOW_ID_W = $clog2(NUM_SHADOW);
  localparam int unsigned WINDOW_W = $clog2(WINDOW_MAX + 1);
  localparam int unsigned POOL_INT = NUM_PREG_INT - NUM_THREADS * NUM_AREG_INT;
  localparam int unsigned ACC_W = $clog2(POOL_INT * WINDOW_MAX + 1);
  localparam int unsigned ICOUNT_W = $clog2(NUM_IQ * IQ_SIZE + 2 * RENAME_WIDTH + 1);

  // ---------------------------------------------------------------------------
  // Scalar types
  // ---------------------------------------------------------------------------
  typedef logic [TID_W-1:0] tid_t;
  typedef logic [XLEN-1:0] xlen_t;
  typedef logic [PREG_W-1:0] preg_t;
  typedef logic [AREG_W-1:0] areg_idx_t;
  typedef logic [ROB_ID_W-1:0] robid_t;
  typedef logic [CKPT_ID_W-1:0] ckpt_id_t;
  typedef logic [LQ_IDX_W-1:0] lq_idx_t;
  typedef logic [SQ_IDX_W-1:0] sq_idx_t;
  typedef logic [NUM_SHADOW-1:0] ldvec_t;
  typedef logic [NUM_THREADS-1:0] tmask_t;

  // ---------------------------------------------------------------------------
  // Enumerations
  // ---------------------------------------------------------------------------
  typedef enum logic {
    RC_INT = 1'b0,
    RC_FP  = 1'b1
  } reg_class_e;

  // Micro-op class, which decides the queue and the execution unit
  typedef enum logic [3:0] {
    UC_ALU     = 4'd0,   // integer ALU, LUI, AUIPC
    UC_BRANCH  = 4'd1,   // conditional branch
    UC_JAL     = 4'd2,
    UC_JALR    = 4'd3,
    UC_MUL     = 4'd4,
    UC_DIV     = 4'd5,
    UC_LOAD    = 4'd6,   // integer and FP loads
    UC_STORE   = 4'd7,   // integer and FP stores
    UC_AMO     = 4'd8,   // LR, SC and AMOs
    UC_CSR     = 4'd9,
    UC_SYSTEM  = 4'd10,  // ECALL, EBREAK, MRET, WFI, FENCE, FENCE.I
    UC_FP_FMA  = 4'd11,  // FP port 0
    UC_FP_MISC = 4'd12,  // FP port 1, short latency
    UC_FP_DIV  = 4'd13,  // FP port 1, divide and square root
    UC_NOP     = 4'd14
  } uop_class_e;

  typedef enum logic [4:0] {
    ALU_ADD   = 5'd0,
    ALU_SUB   = 5'd1,
    ALU_SLL   = 5'd2,
    ALU_SLT   = 5'd3,
    ALU_SLTU  = 5'd4,
    ALU_XOR   = 5'd5,
    ALU_SRL   = 5'd6,
    ALU_SRA   = 5'd7,
    ALU_OR    = 5'd8,
    ALU_AND   = 5'd9,
    ALU_LUI   = 5'd10,
    ALU_AUIPC = 5'd11
  } alu_op_e;

  typedef enum logic [4:0] {
    BR_EQ  = 5'd0,
    BR_NE  = 5'd1,
    BR_LT  = 5'd4,
    BR_GE  = 5'd5,
    BR_LTU = 5'd6,
    BR_GEU = 5'd7
  } br_op_e;

  typedef enum logic [4:0] {
    MUL_MUL    = 5'd0,
    MUL_MULH   = 5'd1,
    MUL_MULHSU = 5'd2,
    MUL_MULHU  = 5'd3
  } mul_op_e;

  typedef enum logic [4:0] {
    DIV_DIV  = 5'd0,
    DIV_DIVU = 5'd1,
    DIV_REM  = 5'd2,
    DIV_REMU = 5'd3
  } div_op_e;

  typedef enum logic [4:0] {
    AMO_LR   = 5'd0,
    AMO_SC   = 5'd1,
    AMO_SWAP = 5'd2,
    AMO_ADD  = 5'd3,
    AMO_XOR  = 5'd4,
    AMO_AND  = 5'd5,
    AMO_OR   = 5'd6,
    AMO_MIN  = 5'd7,
    AMO_MAX  = 5'd8,
    AMO_MINU = 5'd9,
    AMO_MAXU = 5'd10
  } amo_op_e;

  typedef enum logic [4:0] {
    CSR_RW = 5'd1,
    CSR_RS = 5'd2,
    CSR_RC = 5'd3
  } csr_op_e;

  typedef enum logic [4:0] {
    SYS_ECALL   = 5'd0,
    SYS_EBREAK  = 5'd1,
    SYS_MRET    = 5'd2,
    SYS_WFI     = 5'd3,
    SYS_FENCE   = 5'd4,
    SYS_FENCE_I = 5'd5
  } sys_op_e;

  typedef enum logic [4:0] {
    FP_ADD     = 5'd0,
    FP_SUB     = 5'd1,
    FP_MUL     = 5'd2,
    FP_MADD    = 5'd3,
    FP_MSUB    = 5'd4,
    FP_NMSUB   = 5'd5,
    FP_NMADD   = 5'd6,
    FP_DIV     = 5'd7,
    FP_SQRT    = 5'd8,
    FP_SGNJ    = 5'd9,
    FP_SGNJN   = 5'd10,
    FP_SGNJX   = 5'd11,
    FP_MIN     = 5'd12,
    FP_MAX     = 5'd13,
    FP_EQ      = 5'd14,
    FP_LT      = 5'd15,
    FP_LE      = 5'd16,
    FP_CLASS   = 5'd17,
    FP_MV_X_F  = 5'd18,
    FP_MV_F_X  = 5'd19,
    FP_CVT_F_F = 5'd20,
    FP_CVT_X_F = 5'd21,
    FP_CVT_F_X = 5'd22
  } fp_op_e;

  typedef enum logic [1:0] {
    MEM_B = 2'd0,
    MEM_H = 2'd1,
    MEM_W = 2'd2,
    MEM_D = 2'd3
  } mem_size_e;

  // Exception causes (mcause codes of the privileged architecture)
  typedef enum logic [4:0] {
    EXC_INSN_MISALIGNED  = 5'd0,
    EXC_INSN_ACCESS      = 5'd1,
    EXC_ILLEGAL_INSN     = 5'd2,
    EXC_BREAKPOINT       = 5'd3,
    EXC_LOAD_MISALIGNED  = 5'd4,
    EXC_LOAD_ACCESS      = 5'd5,
    EXC_STORE_MISALIGNED = 5'd6,
    EXC_STORE_ACCESS     = 5'd7,
    EXC_ECALL_M          = 5'd11
  } exc_cause_e;

  // Interrupt causes, taken in the order external, software, timer
  typedef enum logic [4:0] {
    IRQ_SOFTWARE_M = 5'd3,
    IRQ_TIMER_M    = 5'd7,
    IRQ_EXTERNAL_M = 5'd11
  } irq_cause_e;

  typedef enum logic [2:0] {
    RDR_MISPREDICT = 3'd0,
    RDR_TRAP       = 3'd1,
    RDR_TRAP_RET   = 3'd2,
    RDR_FENCE_I    = 3'd3,
    RDR_REFETCH    = 3'd4   // memory-order violation of a load
  } redirect_cause_e;

  // Issue queue and execution port of a uop, chosen at RN0 and applied at DS
  typedef enum logic [2:0] {
    PORT_ALU0  = 3'd0,
    PORT_ALU1  = 3'd1,
    PORT_ALU2  = 3'd2,
    PORT_LOAD  = 3'd3,
    PORT_STORE = 3'd4,
    PORT_FP0   = 3'd5,
    PORT_FP1   = 3'd6
  } port_e;

  typedef enum logic [1:0] {
    IQ_INT0 = 2'd0,
    IQ_INT1 = 2'd1,
    IQ_MEM  = 2'd2,
    IQ_FP   = 2'd3
  } iq_e;

  // Where the uop may go, precomputed when the rename buffer is written
  typedef enum logic [2:0] {
    STEER_ALU0 = 3'd0,  // branch, jump, CSR, system
    STEER_ALU2 = 3'd1,  // multiply, divide
    STEER_ANY  = 3'd2,  // plain ALU op: ALU0, ALU1 or ALU2 by occupancy
    STEER_MEM  = 3'd3,  // load, store, AMO
    STEER_FP0  = 3'd4,
    STEER_FP1  = 3'd5,
    STEER_NONE = 3'd6   // completes at DS, needs no queue entry
  } steer_e;

  // Machine-mode CSR addresses implemented per thread
  typedef enum logic [11:0] {
    CSR_FFLAGS   = 12'h001,
    CSR_FRM      = 12'h002,
    CSR_FCSR     = 12'h003,
    CSR_MSTATUS  = 12'h300,
    CSR_MISA     = 12'h301,
    CSR_MIE      = 12'h304,
    CSR_MTVEC    = 12'h305,
    CSR_MSCRATCH = 12'h340,
    CSR_MEPC     = 12'h341,
    CSR_MCAUSE   = 12'h342,
    CSR_MTVAL    = 12'h343,
    CSR_MIP      = 12'h344,
    CSR_MCYCLE   = 12'hB00,
    CSR_MINSTRET = 12'hB02,
    CSR_CYCLE    = 12'hC00,
    CSR_INSTRET  = 12'hC02,
    CSR_MHARTID  = 12'hF14
  } csr_addr_e;

  // ---------------------------------------------------------------------------
  // Architectural register specifier
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;
    reg_class_e rclass;
    areg_idx_t  idx;
  } areg_t;

  // Physical register specifier. An integer source that names x0 reads as
  // valid = 0 and is a zero operand.
  typedef struct packed {
    logic       valid;
    reg_class_e rclass;
    preg_t      preg;
  } pr_t;

  // ---------------------------------------------------------------------------
  // Decode slot
  // ---------------------------------------------------------------------------
  // op is read through the enum of the class (alu_op_e, br_op_e, ...).
  // imm holds the sign-extended immediate. For CSR uops imm[11:0] is the CSR
  // address and imm[16:12] the zimm of the immediate forms.
  typedef struct packed {
    tid_t        tid;
    xlen_t       pc;
    logic        rvc;        // 16-bit instruction
    logic [31:0] insn;       // instruction bits, for mtval
    uop_class_e  uclass;
    logic [4:0]  op;
    logic        word;       // W-form integer op, or double-precision FP
    mem_size_e   size;
    logic        usign;      // unsigned load or conversion
    logic [2:0]  rm;         // FP rounding-mode field of the instruction
    areg_t       src1;
    areg_t       src2;
    areg_t       src3;
    areg_t       dst;
    logic        imm_valid;  // second operand is imm
    logic [31:0] imm;
    xlen_t       pred_npc;
    logic        exc_valid;
    exc_cause_e  exc_cause;
    logic        serialize;
    logic        ckpt_req;
  } dec_uop_t;

  // Resources a buffered uop needs, computed when the rename buffer is written
  typedef struct packed {
    logic   valid;
    logic   int_dst;
    logic   fp_dst;
    steer_e steer;
    logic   load;
    logic   store;
    logic   ckpt;
    logic   serialize;
  } rb_need_t;

  // ---------------------------------------------------------------------------
  // RN0 pick, from rks_disp to rks_rename and the units that count it
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                     valid;
    tid_t                     tid;
    logic [GRP_CNT_W-1:0]     count;     // uops admitted from the head
    logic [GRP_CNT_W-1:0]     int_regs;  // integer registers promised
    logic [GRP_CNT_W-1:0]     fp_regs;   // FP registers promised
    port_e [RENAME_WIDTH-1:0] port;      // port of each admitted uop
  } pick_t;

  // ---------------------------------------------------------------------------
  // Renamed uop, RN1 to DS
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic        valid;
    tid_t        tid;
    robid_t      robid;
    xlen_t       pc;
    logic        rvc;
    logic [31:0] insn;
    uop_class_e  uclass;
    logic [4:0]  op;
    logic        word;
    mem_size_e   size;
    logic        usign;
    logic [2:0]  rm;
    port_e       port;
    pr_t         psrc1;
    pr_t         psrc2;
    pr_t         psrc3;
    logic [2:0]  src_in_group;  // source produced by an older uop of the group
    pr_t         pdst;
    preg_t       pdst_old;
    areg_t       adst;
    logic        imm_valid;
    logic [31:0] imm;
    xlen_t       pred_npc;
    logic        exc_valid;
    exc_cause_e  exc_cause;
    logic        serialize;
    logic        ckpt_valid;    // branch holds a checkpoint
    ckpt_id_t    ckpt_id;
    logic        ckpt_none;     // branch that wanted one and got none: walk
    lq_idx_t     lq_idx;        // LQ tail before the uop: a load's own entry
    sq_idx_t     sq_idx;        // SQ tail before the uop: a store's own entry
    logic        sq_any;        // an older store of the thread is in the SQ
  } rn_uop_t;

  // RN1 summary for the units that advance tails and counters
  typedef struct packed {
    logic                 valid;
    tid_t                 tid;
    logic [GRP_CNT_W-1:0] count;
    logic [GRP_CNT_W-1:0] loads;
    logic [GRP_CNT_W-1:0] stores;
  } rn1_sum_t;

  // ---------------------------------------------------------------------------
  // Free list pop and push
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;
    reg_class_e rclass;
    preg_t      preg;
  } preg_push_t;

  // Register allocated at RN1, for occupancy and checkpoint vectors
  typedef struct packed {
    logic       valid;
    tid_t       tid;
    reg_class_e rclass;
    preg_t      preg;
  } preg_alloc_t;

  // ---------------------------------------------------------------------------
  // Checkpoints
  // ---------------------------------------------------------------------------
  typedef preg_t [NUM_AREG_INT-1:0] int_map_t;  // entry i maps x(i+1)
  typedef preg_t [NUM_AREG_FP-1:0] fp_map_t;

  typedef struct packed {
    logic                            valid;
    tid_t                            tid;
    int_map_t                        int_map;
    fp_map_t                         fp_map;
    robid_t                          rob_tail;  // first entry after the branch
    lq_idx_t                         lq_tail;
    sq_idx_t                         sq_tail;
    robid_t                          robid;     // the branch
    logic [$clog2(RENAME_WIDTH)-1:0] slot;      // position of the branch in its group
  } ckpt_take_t;

  // Restore, driven in the cycle after the mispredict resolves
  typedef struct packed {
    logic                                  valid;
    tid_t                                  tid;
    ckpt_id_t                              id;
    int_map_t                              int_map;
    fp_map_t                               fp_map;
    logic [NUM_PREG_INT-1:0]               int_free;   // allocated since the branch
    logic [PREG_CNT_W-1:0]                 int_count;
    logic [(HAS_FP ? NUM_PREG_FP : 1)-1:0] fp_free;
    logic [PREG_CNT_W-1:0]                 fp_count;
    robid_t                                rob_tail;
    lq_idx_t                               lq_tail;
    sq_idx_t                               sq_tail;
  } restore_t;

  // ---------------------------------------------------------------------------
  // Branch resolution, registered at the end of EX in ALU0
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic     valid;
    tid_t     tid;
    robid_t   robid;
    logic     mispredict;
    xlen_t    target;      // correct next PC
    logic     ckpt_valid;
    ckpt_id_t ckpt_id;
    lq_idx_t  lq_tail;     // LQ and SQ tails after the branch, for a walk
    sq_idx_t  sq_tail;
  } br_res_t;

  // ---------------------------------------------------------------------------
  // Squash broadcast
  // ---------------------------------------------------------------------------
  // Kills every uop of tid whose ROB id lies in [first, stop) circularly within
  // the thread's partition, or every uop of tid when all is set. stop is the
  // thread's head when the record is formed, and wrap is first > stop, so each
  // holder of a uop needs two 7-bit compares and a mux.
  typedef enum logic [1:0] {
    SQ_RESTORE = 2'd0,    // mispredict with a checkpoint
    SQ_WALK    = 2'd1,    // mispredict without a checkpoint
    SQ_TRAP    = 2'd2     // exception, interrupt, mret, fence.i, refetch
  } squash_kind_e;

  typedef struct packed {
    logic         valid;
    squash_kind_e kind;
    tid_t         tid;
    logic         all;
    robid_t       first;
    robid_t       stop;
    logic         wrap;
  } squash_t;

  // ROB partition of each thread
  typedef struct packed {
    robid_t base;
    robid_t mask;
  } part_t;

  // ---------------------------------------------------------------------------
  // Commit and walk
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;
    tid_t       tid;
    robid_t     robid;
    xlen_t      pc;
    logic       dst_valid;
    reg_class_e rclass;
    areg_idx_t  areg;
    preg_t      preg;
    preg_t      preg_old;
    logic       load;
    logic       store;
    logic       serialize;
    logic       trap;
    logic [5:0] cause;      // bit 5 set for an interrupt
  } commit_t;

  // Walk slot: restore a map entry to the old register and free the new one.
  // A trap walk frees only; the map comes from the committed map.
  typedef struct packed {
    logic       valid;
    tid_t       tid;
    logic       map_write;
    reg_class_e rclass;
    areg_idx_t  areg;
    preg_t      preg;
    preg_t      preg_old;
  } walk_t;

  // Committed map copy into the speculative map, at a trap
  typedef struct packed {
    logic     valid;
    tid_t     tid;
    int_map_t int_map;
    fp_map_t  fp_map;
  } map_copy_t;

  // ---------------------------------------------------------------------------
  // Issue, execute and write back
  // ---------------------------------------------------------------------------
  // Register-file read port given to a source at select
  typedef struct packed {
    logic       valid;  // read through a port, else bypass, x0 or unused
    logic [2:0] idx;    // integer or FP read port, by the source's class
  } rd_port_t;

  // Payload of an issue-queue entry, carried from select to EX
  typedef struct packed {
    logic           valid;
    tid_t           tid;
    robid_t         robid;
    port_e          port;
    uop_class_e     uclass;
    logic [4:0]     op;
    logic           word;
    mem_size_e      size;
    logic           usign;
    logic [2:0]     rm;
    pr_t            psrc1;
    pr_t            psrc2;
    pr_t            psrc3;
    pr_t            pdst;
    logic           imm_valid;
    logic [31:0]    imm;
    xlen_t          pc;
    logic           rvc;
    xlen_t          pred_npc;
    logic           ckpt_valid;
    ckpt_id_t       ckpt_id;
    lq_idx_t        lq_idx;
    sq_idx_t        sq_idx;
    logic           sq_any;
    logic           store_data;  // store data part (else address part)
    ldvec_t         ldvec;       // load shadow slots the uop depends on
    rd_port_t [2:0] rd;          // read port of each source, given at select
  } issue_t;

  // Operands at the EX inputs, after the bypass select
  typedef struct packed {
    xlen_t a;
    xlen_t b;
    xlen_t c;
  } operands_t;

  // Register-file write
  typedef struct packed {
    logic       valid;
    reg_class_e rclass;
    preg_t      preg;
    xlen_t      data;
  } wb_t;

  // Wakeup broadcast of a destination tag
  typedef struct packed {
    logic       valid;
    reg_class_e rclass;
    preg_t      preg;
    ldvec_t     ldvec;
  } wakeup_t;

  // Source readiness read from the scoreboard at DS
  typedef struct packed {
    logic   ready;
    ldvec_t ldvec;
  } src_rdy_t;

  // Shadow slot handed to a load when its speculative wakeup is broadcast
  typedef struct packed {
    logic                   valid;
    logic [SHADOW_ID_W-1:0] slot;
    tid_t                   tid;
    robid_t                 robid;
    lq_idx_t                lq_idx;
  } shadow_alloc_t;

  typedef struct packed {
    logic                   valid;
    logic [SHADOW_ID_W-1:0] slot;
  } shadow_free_t;

  // Load named by the LSU for a memory-order violation, mapped to its ROB id
  typedef struct packed {
    logic   valid;
    tid_t   tid;
    robid_t robid;
  } refetch_t;

  // Completion report to the ROB
  typedef struct packed {
    logic       valid;
    tid_t       tid;
    robid_t     robid;
    logic       exc_valid;
    exc_cause_e exc_cause;
    xlen_t      tval;
    logic [4:0] fflags;
  } complete_t;

  // ---------------------------------------------------------------------------
  // CSR access from ALU0 into the thread CSR file
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic        valid;
    tid_t        tid;
    logic [11:0] addr;
    csr_op_e     op;
    xlen_t       operand;
    logic        write;    // CSRRS/CSRRC with a zero source do not write
  } csr_req_t;

  typedef struct packed {
    logic  illegal;
    xlen_t rdata;
  } csr_rsp_t;

  // FP state of a thread, from the CSR flops
  typedef struct packed {
    logic       off;  // mstatus.FS is off
    logic [2:0] frm;
  } fp_csr_t;

  // ---------------------------------------------------------------------------
  // Top-level interface structs
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic            valid;
    xlen_t           pc;
    redirect_cause_e cause;
  } redirect_t;

  typedef struct packed {
    logic    valid;
    tid_t    tid;
    lq_idx_t lq_tail;   // first LQ entry dropped
    logic    lq_none;   // no LQ entry is dropped
    sq_idx_t sq_tail;   // first SQ entry dropped; released stores never are
    logic    sq_none;
  } lsu_squash_t;

  typedef struct packed {
    tid_t        tid;
    robid_t      robid;
    lq_idx_t     lq_idx;
    sq_idx_t     sq_idx;       // youngest older store
    logic        sq_any;       // an older store exists
    xlen_t       base;
    logic [31:0] imm;
    mem_size_e   size;
    logic        usign;
    logic        amo;
    amo_op_e     amo_op;
    xlen_t       amo_operand;
    pr_t         pdst;
  } load_req_t;

  typedef enum logic [1:0] {
    LD_HIT  = 2'd0,
    LD_MISS = 2'd1,
    LD_FILL = 2'd2
  } load_kind_e;

  typedef struct packed {
    tid_t       tid;
    lq_idx_t    lq_idx;
    load_kind_e kind;
    xlen_t      data;
    logic       exc_valid;
    exc_cause_e exc_cause;
    xlen_t      tval;
  } load_rsp_t;

  // Memory-order violation: a younger load of the thread returned stale data
  typedef struct packed {
    tid_t    tid;
    lq_idx_t lq_idx;    // the younger load to refetch
  } load_viol_t;

  typedef struct packed {
    logic        data_part;
    tid_t        tid;
    robid_t      robid;
    sq_idx_t     sq_idx;
    xlen_t       base;       // address part
    logic [31:0] imm;
    mem_size_e   size;
    xlen_t       data;       // data part
  } store_req_t;

  typedef struct packed {
    tid_t       tid;
    sq_idx_t    sq_idx;
    logic       exc_valid;
    exc_cause_e exc_cause;
    xlen_t      tval;
  } store_rsp_t;

  typedef struct packed {
    tid_t       tid;
    robid_t     robid;
    fp_op_e     op;
    logic       dbl;
    logic [2:0] rm;     // resolved rounding mode
    logic       usign;
    logic       word;
    xlen_t      a;
    xlen_t      b;
    xlen_t      c;
    pr_t        pdst;
  } fp_req_t;

  typedef struct packed {
    xlen_t      data;
    logic [4:0] fflags;
  } fp_rsp_t;

  typedef struct packed {
    tid_t       tid;
    robid_t     robid;
    xlen_t      pc;
    logic       dst_valid;
    reg_class_e rclass;
    areg_idx_t  areg;
    preg_t      preg;
    logic       store;
    logic       trap;
    logic [5:0] cause;
  } commit_trace_t;

  // ---------------------------------------------------------------------------
  // Configuration and status between rks_regs and the units
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                            susp_en;
    logic                            icount_en;
    tmask_t                          thread_en;
    logic [WINDOW_W-1:0]             window;
    logic [7:0]                      th_o;
    logic [7:0]                      th_ih;
    logic [NUM_IQ-1:0][IQ_CNT_W-1:0] queue_cap;
  } cfg_t;

  // ---------------------------------------------------------------------------
  // Operand source chosen in RR by rks_prf
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    OPND_ZERO = 2'd0,  // no source, x0 or unused
    OPND_RF   = 2'd1,  // register-file read port
    OPND_BYP1 = 2'd2,  // result in a WB flop during EX
    OPND_BYP2 = 2'd3   // written in the RR cycle, from rks_prf's copy
  } opnd_src_e;

  typedef struct packed {
    opnd_src_e src;
    reg_class_e rclass;
    logic [2:0] idx;  // read port, WB flop or write port
  } opnd_sel_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Number of threads in a mask
  function automatic logic [TCNT_W-1:0] thread_count(tmask_t mask);
    logic [TCNT_W-1:0] count;
    count = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      count = count + TCNT_W'(mask[t]);
    end
    return count;
  endfunction

  // Age of a ROB id within its thread's partition, counted from the head
  function automatic robid_t rob_age(robid_t robid, robid_t head, robid_t mask);
    return (robid - head) & mask;
  endfunction

  // True when the squash kills the uop (tid, robid). The kind does not matter
  // for the kill itself.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic squash_hit(squash_t sq, tid_t tid, robid_t robid);
    logic above_first;
    logic below_stop;
    above_first = robid >= sq.first;
    below_stop  = robid < sq.stop;
    return sq.valid && (sq.tid == tid) &&
        (sq.all || (sq.wrap ? (above_first || below_stop) : (above_first && below_stop)));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // FP instruction: an FP class or any FP register. Registers are tested by
  // class alone, because rename clears their valid bits in a build without FP.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fp_insn(rn_uop_t uop);
    return (uop.uclass == UC_FP_FMA) || (uop.uclass == UC_FP_MISC) ||
        (uop.uclass == UC_FP_DIV) || (uop.psrc1.rclass == RC_FP) ||
        (uop.psrc2.rclass == RC_FP) || (uop.psrc3.rclass == RC_FP) ||
        (uop.pdst.rclass == RC_FP);
  endfunction

  // FP operation that reads a rounding mode
  function automatic logic fp_rounds(fp_op_e op);
    unique case (op)
      FP_ADD, FP_SUB, FP_MUL, FP_MADD, FP_MSUB, FP_NMSUB, FP_NMADD, FP_DIV, FP_SQRT, FP_CVT_F_F,
      FP_CVT_X_F, FP_CVT_F_X:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // FP instruction that raises illegal instruction at DS: FS off, or a
  // reserved static or dynamic rounding mode
  function automatic logic fp_illegal(rn_uop_t uop, fp_csr_t csr);
    logic fp_class;
    logic rm_bad;
    fp_class = (uop.uclass == UC_FP_FMA) || (uop.uclass == UC_FP_MISC) || (uop.uclass == UC_FP_DIV);
    rm_bad = (uop.rm == 3'd5) || (uop.rm == 3'd6) || ((uop.rm == 3'd7) && (csr.frm > 3'd4));
    return fp_insn(uop) && (csr.off || (fp_class && fp_rounds(fp_op_e'(uop.op)) && rm_bad));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Rounding mode sent to an FP port: the field, or frm for the dynamic mode
  function automatic logic [2:0] fp_rm(logic [2:0] field, logic [2:0] frm);
    return (field == 3'd7) ? frm : field;
  endfunction

  // Squash record of a mispredict or trap, formed in the cycle before it is
  // broadcast
  function automatic squash_t squash_make(squash_kind_e kind, tid_t tid, logic all, robid_t first,
                                          robid_t head);
    squash_t sq;
    sq.valid = 1'b1;
    sq.kind  = kind;
    sq.tid   = tid;
    sq.all   = all;
    sq.first = first;
    sq.stop  = head;
    sq.wrap  = first > head;
    return sq;
  endfunction

endpackage
