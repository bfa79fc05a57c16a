// Shared sizes, port structs and internal interfaces of the Wetterhorn instruction front end.
package wh_pkg;

  // ---------------------------------------------------------------------------
  // FIXED WIDTHS
  // ---------------------------------------------------------------------------
  localparam int unsigned XLEN = 64;
  localparam int unsigned VA_W = 48;
  localparam int unsigned PA_W = 48;
  localparam int unsigned PAGE_OFF_W = 12;
  localparam int unsigned VPN_W = VA_W - PAGE_OFF_W;
  localparam int unsigned PPN_W = PA_W - PAGE_OFF_W;
  localparam int unsigned SATP_PPN_W = 44;
  localparam int unsigned ASID_W = 16;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_OFF_W = 6;

  // Blocks are at most one window plus the 2-byte extension for a transfer
  // that starts in the window's last parcel.
  localparam int unsigned MAX_FETCH_BYTES = 32;
  localparam int unsigned MAX_BLOCK_BYTES = MAX_FETCH_BYTES + 2;
  localparam int unsigned MAX_PARCELS = MAX_BLOCK_BYTES / 2;
  localparam int unsigned BLOCK_OFF_W = 6;
  localparam int unsigned MAX_DECODE_W = 6;
  localparam int unsigned MAX_DELIVER_W = 8;

  localparam int unsigned MAX_FTQ_ENTRIES = 48;
  localparam int unsigned FTQ_IDX_W = 6;

  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_ADDR_W = 48;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Opaque predictor state kept per FTQ entry. The BPU owns the layout, and
  // both widths are whole 32-bit words.
  localparam int unsigned BPU_META_W = 416;
  localparam int unsigned BPU_CKPT_W = 544;

  // Return-stack state inside a checkpoint. Only wh_ras reads the state field.
  localparam int unsigned RAS_STATE_W = 64;

  // I-cache set index of the large build, the widest
  localparam int unsigned MAX_IC_SET_W = 7;

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  typedef struct packed {
    int unsigned fetch_bytes;     // fetch window
    int unsigned decode_w;        // instructions decoded per cycle
    int unsigned deliver_w;       // micro-ops delivered per cycle
    int unsigned ic_sets;
    int unsigned ic_ways;
    int unsigned mshrs;
    int unsigned pf_mshr_cap;     // call-graph prefetch share of the MSHRs
    int unsigned uc_sets;
    int unsigned uc_ways;
    int unsigned uc_line_uops;
    int unsigned btb_sets;
    int unsigned btb_ways;
    int unsigned ubtb_entries;
    int unsigned bim_entries;
    int unsigned tage_tables;
    int unsigned tage_entries;    // per tagged table
    int unsigned tage_max_hist;
    int unsigned ittage_tables;
    int unsigned ittage_entries;  // per tagged table
    int unsigned ras_entries;
    int unsigned shadow_entries;
    int unsigned shadow_scan;
    int unsigned cgp_entries;
    int unsigned cgp_ways;
    int unsigned ftq_entries;
    int unsigned itlb_entries;
    int unsigned uopq_entries;
  } wh_cfg_t;

  localparam wh_cfg_t WH_CFG_LARGE = '{
    fetch_bytes: 32,
    decode_w: 6,
    deliver_w: 8,
    ic_sets: 128,
    ic_ways: 8,
    mshrs: 16,
    pf_mshr_cap: 8,
    uc_sets: 64,
    uc_ways: 8,
    uc_line_uops: 8,
    btb_sets: 2048,
    btb_ways: 4,
    ubtb_entries: 64,
    bim_entries: 8192,
    tage_tables: 6,
    tage_entries: 1024,
    tage_max_hist: 256,
    ittage_tables: 4,
    ittage_entries: 256,
    ras_entries: 32,
    shadow_entries: 512,
    shadow_scan: 4,
    cgp_entries: 2048,
    cgp_ways: 4,
    ftq_entries: 48,
    itlb_entries: 48,
    uopq_entries: 32
  };

  localparam wh_cfg_t WH_CFG_SMALL = '{
    fetch_bytes: 16,
    decode_w: 3,
    deliver_w: 4,
    ic_sets: 128,
    ic_ways: 4,
    mshrs: 8,
    pf_mshr_cap: 4,
    uc_sets: 32,
    uc_ways: 4,
    uc_line_uops: 8,
    btb_sets: 512,
    btb_ways: 4,
    ubtb_entries: 64,
    bim_entries: 4096,
    tage_tables: 4,
    tage_entries: 512,
    tage_max_hist: 256,
    ittage_tables: 4,
    ittage_entries: 128,
    ras_entries: 16,
    shadow_entries: 128,
    shadow_scan: 4,
    cgp_entries: 512,
    cgp_ways: 4,
    ftq_entries: 24,
    itlb_entries: 32,
    uopq_entries: 16
  };

  // The small build's file list defines WH_BUILD_SMALL.
`ifdef WH_BUILD_SMALL
  localparam wh_cfg_t WH_CFG_BUILD = WH_CFG_SMALL;
`else
  localparam wh_cfg_t WH_CFG_BUILD = WH_CFG_LARGE;
`endif

  // ---------------------------------------------------------------------------
  // ARCHITECTURAL ENCODINGS
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_M = 2'd3
  } wh_priv_e;

  typedef enum logic [3:0] {
    SATP_BARE = 4'd0,
    SATP_SV39 = 4'd8,
    SATP_SV48 = 4'd9
  } wh_satp_mode_e;

  typedef struct packed {
    logic [3:0] mode;
    logic [ASID_W-1:0] asid;
    logic [SATP_PPN_W-1:0] ppn;
  } wh_satp_t;

  typedef enum logic [4:0] {
    EXC_NONE = 5'd0,           // only with exc_valid low
    EXC_INSTR_ACCESS = 5'd1,
    EXC_ILLEGAL = 5'd2,
    EXC_INSTR_PAGE = 5'd12
  } wh_exc_e;

  // Control-transfer kinds, using the return-address-stack hints of the ISA
  // (link registers x1 and x5).
  typedef enum logic [2:0] {
    CFI_NONE = 3'd0,
    CFI_BRANCH = 3'd1,         // conditional branch
    CFI_JUMP = 3'd2,           // JAL or C.J, no link
    CFI_CALL = 3'd3,           // JAL with a link destination
    CFI_IND = 3'd4,            // JALR, C.JR, C.JALR that is neither call nor return
    CFI_ICALL = 3'd5,          // JALR with a link destination
    CFI_RET = 3'd6,            // JALR reading a link register and not writing one
    CFI_CORET = 3'd7           // JALR reading and writing different link registers
  } wh_cfi_e;

  // ---------------------------------------------------------------------------
  // MICRO-OP FORMAT
  // ---------------------------------------------------------------------------
  // One code per base instruction. A compressed instruction carries the code
  // of its expansion.
  typedef enum logic [7:0] {
    OP_ILLEGAL = 8'd0,
    // RV64I
    OP_LUI, OP_AUIPC, OP_JAL, OP_JALR,
    OP_BEQ, OP_BNE, OP_BLT, OP_BGE, OP_BLTU, OP_BGEU,
    OP_LB, OP_LH, OP_LW, OP_LD, OP_LBU, OP_LHU, OP_LWU,
    OP_SB, OP_SH, OP_SW, OP_SD,
    OP_ADDI, OP_SLTI, OP_SLTIU, OP_XORI, OP_ORI, OP_ANDI,
    OP_SLLI, OP_SRLI, OP_SRAI,
    OP_ADD, OP_SUB, OP_SLL, OP_SLT, OP_SLTU, OP_XOR, OP_SRL, OP_SRA, OP_OR, OP_AND,
    OP_ADDIW, OP_SLLIW, OP_SRLIW, OP_SRAIW,
    OP_ADDW, OP_SUBW, OP_SLLW, OP_SRLW, OP_SRAW,
    OP_FENCE, OP_FENCE_I, OP_ECALL, OP_EBREAK,
    // Privileged
    OP_MRET, OP_SRET, OP_WFI, OP_SFENCE_VMA,
    // Zicsr
    OP_CSRRW, OP_CSRRS, OP_CSRRC, OP_CSRRWI, OP_CSRRSI, OP_CSRRCI,
    // M
    OP_MUL, OP_MULH, OP_MULHSU, OP_MULHU, OP_DIV, OP_DIVU, OP_REM, OP_REMU,
    OP_MULW, OP_DIVW, OP_DIVUW, OP_REMW, OP_REMUW,
    // A
    OP_LR_W, OP_SC_W, OP_AMOSWAP_W, OP_AMOADD_W, OP_AMOXOR_W, OP_AMOAND_W,
    OP_AMOOR_W, OP_AMOMIN_W, OP_AMOMAX_W, OP_AMOMINU_W, OP_AMOMAXU_W,
    OP_LR_D, OP_SC_D, OP_AMOSWAP_D, OP_AMOADD_D, OP_AMOXOR_D, OP_AMOAND_D,
    OP_AMOOR_D, OP_AMOMIN_D, OP_AMOMAX_D, OP_AMOMINU_D, OP_AMOMAXU_D,
    // F
    OP_FLW, OP_FSW,
    OP_FMADD_S, OP_FMSUB_S, OP_FNMSUB_S, OP_FNMADD_S,
    OP_FADD_S, OP_FSUB_S, OP_FMUL_S, OP_FDIV_S, OP_FSQRT_S,
    OP_FSGNJ_S, OP_FSGNJN_S, OP_FSGNJX_S, OP_FMIN_S, OP_FMAX_S,
    OP_FCVT_W_S, OP_FCVT_WU_S, OP_FMV_X_W, OP_FEQ_S, OP_FLT_S, OP_FLE_S, OP_FCLASS_S,
    OP_FCVT_S_W, OP_FCVT_S_WU, OP_FMV_W_X,
    OP_FCVT_L_S, OP_FCVT_LU_S, OP_FCVT_S_L, OP_FCVT_S_LU,
    // D
    OP_FLD, OP_FSD,
    OP_FMADD_D, OP_FMSUB_D, OP_FNMSUB_D, OP_FNMADD_D,
    OP_FADD_D, OP_FSUB_D, OP_FMUL_D, OP_FDIV_D, OP_FSQRT_D,
    OP_FSGNJ_D, OP_FSGNJN_D, OP_FSGNJX_D, OP_FMIN_D, OP_FMAX_D,
    OP_FCVT_S_D, OP_FCVT_D_S,
    OP_FEQ_D, OP_FLT_D, OP_FLE_D, OP_FCLASS_D,
    OP_FCVT_W_D, OP_FCVT_WU_D, OP_FCVT_D_W, OP_FCVT_D_WU,
    OP_FCVT_L_D, OP_FCVT_LU_D, OP_FMV_X_D, OP_FCVT_D_L, OP_FCVT_D_LU, OP_FMV_D_X
  } wh_op_e;

  typedef enum logic [2:0] {
    FUSE_NONE = 3'd0,
    FUSE_LUI_ADDI = 3'd1,      // rd = imm
    FUSE_AUIPC_ADDI = 3'd2,    // rd = pc + imm
    FUSE_AUIPC_JALR = 3'd3,    // rd = pc + len, jump to pc + imm
    FUSE_AUIPC_LOAD = 3'd4,    // rd = load from pc + imm
    FUSE_SLLI_ADD = 3'd5,      // rd = (rs1 << imm) + rs2
    FUSE_SLT_BRANCH = 3'd6     // rd = compare, branch on rd to target
  } wh_fuse_e;

  typedef struct packed {
    logic valid;               // read or written by the micro-op
    logic fp;                  // floating-point register file
    logic [4:0] idx;
  } wh_reg_t;

  typedef struct packed {
    logic [VA_W-1:0] pc;       // first parcel of the (first) instruction
    logic [FTQ_IDX_W:0] ftq_ptr;  // wrap bit and index of the owning block
    logic [BLOCK_OFF_W-1:0] ftq_off;  // byte offset of pc in that block
    logic [3:0] len;           // bytes covered: 2, 4, or the sum of a fused pair
    logic rvc;                 // first instruction is compressed
    logic fused;
    wh_fuse_e fuse;
    wh_op_e op;                // first instruction, or the only one
    wh_op_e op2;               // second instruction of a fused pair, else OP_ILLEGAL
    wh_reg_t rd;
    wh_reg_t rs1;
    wh_reg_t rs2;
    wh_reg_t rs3;
    logic [XLEN-1:0] imm;
    logic [2:0] rm;            // FP rounding mode field
    logic aq;
    logic rl;
    wh_cfi_e cfi;              // kind of control transfer, CFI_NONE otherwise
    logic [VA_W-1:0] target;   // encoded target of a direct transfer
    logic pred_taken;
    logic [VA_W-1:0] pred_npc; // predicted address of the next instruction
    logic exc_valid;
    wh_exc_e exc_cause;
    logic [XLEN-1:0] tval;
    logic [31:0] instr;        // raw bits of the first instruction, RVC zero-extended
  } wh_uop_t;

  // ---------------------------------------------------------------------------
  // PORT STRUCTS
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    RD_MISPREDICT = 3'd0,      // raised at execute, names the branch
    RD_TRAP = 3'd1,            // the rest are raised at commit and name the
    RD_XRET = 3'd2,            // first instruction that did not commit
    RD_FENCE_I = 3'd3,
    RD_SFENCE_VMA = 3'd4,
    RD_REFETCH = 3'd5
  } wh_redirect_cause_e;

  typedef struct packed {
    wh_redirect_cause_e cause;
    logic [FTQ_IDX_W:0] ftq_ptr;
    logic [BLOCK_OFF_W-1:0] ftq_off;
    logic [XLEN-1:0] target;
    logic taken;               // actual direction of a mispredicted branch
    wh_cfi_e cfi;              // actual kind of the redirecting instruction
    logic [3:0] len;           // its length, for the RAS return address
    wh_priv_e priv;
    wh_satp_t satp;
    logic sfence_va_valid;     // rs1 != x0
    logic [XLEN-1:0] sfence_va;
    logic sfence_asid_valid;   // rs2 != x0
    logic [ASID_W-1:0] sfence_asid;
  } wh_redirect_t;

  typedef struct packed {
    logic [FTQ_IDX_W:0] ftq_ptr;  // youngest block whose instructions have all committed
  } wh_commit_t;

  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    logic [ASID_W-1:0] asid;
    logic [3:0] mode;
    logic [SATP_PPN_W-1:0] root_ppn;
  } wh_walk_req_t;

  typedef struct packed {
    logic [PPN_W-1:0] ppn;
    logic [1:0] level;         // 0: 4 KB, 1: 2 MB, 2: 1 GB, 3: 512 GB
    logic d;
    logic a;
    logic g;
    logic u;
    logic x;
    logic w;
    logic r;
    logic page_fault;
    logic access_fault;
  } wh_walk_rsp_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } wh_axi_ar_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } wh_axi_r_t;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  typedef struct packed {
    logic psel;
    logic penable;
    logic pwrite;
    logic [APB_ADDR_W-1:0] paddr;
    logic [APB_DATA_W-1:0] pwdata;
    logic [3:0] pstrb;
    logic [2:0] pprot;
  } wh_apb_req_t;

  typedef struct packed {
    logic pready;
    logic [APB_DATA_W-1:0] prdata;
    logic pslverr;
  } wh_apb_rsp_t;

  // ---------------------------------------------------------------------------
  // INTERNAL INTERFACES
  // ---------------------------------------------------------------------------
  typedef logic [FTQ_IDX_W:0] wh_ftq_ptr_t;

  // A predicted fetch block. The next block starts at target when taken and
  // at start + len otherwise.
  typedef struct packed {
    logic [VA_W-1:0] start;
    logic [BLOCK_OFF_W-1:0] len;
    logic taken;
    logic [BLOCK_OFF_W-1:0] cfi_off;  // first parcel of the predicted-taken transfer
    wh_cfi_e cfi_kind;
    logic [VA_W-1:0] target;
    logic br_valid;            // slot 0 holds a conditional predicted not taken
    logic [BLOCK_OFF_W-1:0] br_off;
    logic hi_fault;            // target bits above VA_W do not fit the mode
  } wh_block_t;

  // Predecode summary of a block for training: the first two transfers from
  // the restart point on, and every conditional branch.
  typedef struct packed {
    logic [MAX_PARCELS-1:0] br_mask;
    logic [1:0] cfi_valid;
    logic [1:0][BLOCK_OFF_W-1:0] cfi_off;
    wh_cfi_e [1:0] cfi_kind;
    logic [1:0][VA_W-1:0] cfi_target;
    logic [1:0][3:0] cfi_len;
  } wh_pd_info_t;

  // A block as fetched. Parcel i holds bytes 2i and 2i+1 from start.
  typedef struct packed {
    wh_ftq_ptr_t ptr;
    wh_block_t block;
    logic [MAX_PARCELS-1:0][15:0] parcels;
    logic fault_valid;         // bytes from fault_off on are unusable
    wh_exc_e fault_cause;
    logic [BLOCK_OFF_W-1:0] fault_off;
  } wh_fetch_pkt_t;

  // An instruction found by the aligner, in program order.
  typedef struct packed {
    logic [VA_W-1:0] pc;
    wh_ftq_ptr_t ptr;
    logic [BLOCK_OFF_W-1:0] off;
    logic [31:0] bits;         // RVC in the low half, upper half zero
    logic rvc;
    logic spill;               // second parcel came from the next block
    logic page_cross;          // second parcel lies in the next page
    logic last_in_block;
    logic pred_taken;
    logic [VA_W-1:0] pred_npc;
    logic exc_valid;
    wh_exc_e exc_cause;
    logic [XLEN-1:0] tval;
  } wh_inst_t;

  // Flush broadcast. Everything of blocks from ptr on (age order) is dropped;
  // all drops every block and the micro-op queue.
  typedef enum logic [2:0] {
    FL_BACKEND = 3'd0,
    FL_WATCHDOG = 3'd1,
    FL_PREDECODE = 3'd2,
    FL_OVERRIDE = 3'd3,
    FL_REFETCH = 3'd4          // internal refetch at the restart point
  } wh_flush_src_e;

  typedef struct packed {
    logic valid;
    wh_flush_src_e src;
    logic all;
    wh_ftq_ptr_t ptr;          // first dropped block when all is low
    logic [BLOCK_OFF_W:0] off; // watchdog and refetch: first byte owed in ptr
  } wh_flush_t;

  // Restart of prediction after a flush, with the outcome to reapply on top
  // of the restored checkpoint.
  typedef struct packed {
    logic valid;
    wh_flush_src_e src;
    wh_ftq_ptr_t ptr;          // block k whose checkpoint is restored
    logic [BLOCK_OFF_W-1:0] off;   // offset of the redirecting instruction in k
    logic [VA_W-1:0] pc;       // where prediction resumes
    logic hi_fault;
    logic taken;
    wh_cfi_e cfi;
    logic [3:0] len;
    logic [VA_W-1:0] inst_pc;  // address of the redirecting instruction
    logic commit_time;         // trap, xret, fences, refetch: resync committed depth
  } wh_restart_t;

  // Early redirect raised by predecode for block ptr, cut after the
  // instruction at off.
  typedef struct packed {
    wh_ftq_ptr_t ptr;
    logic [BLOCK_OFF_W-1:0] off;
    logic [3:0] len;
    logic [VA_W-1:0] inst_pc;
    logic [VA_W-1:0] target;   // next fetch address
    logic taken;
    wh_cfi_e cfi;
  } wh_pd_redirect_t;

  // Training record dispatched by the FTQ for a retired block.
  typedef struct packed {
    logic [VA_W-1:0] start;
    logic [BLOCK_OFF_W-1:0] len;       // after any cut
    wh_block_t pred;                   // as predicted
    wh_pd_info_t pd;
    logic pd_valid;
    logic mispredict;                  // a redirect named this block
    logic [BLOCK_OFF_W-1:0] mis_off;
    logic mis_taken;
    wh_cfi_e mis_cfi;
    logic [3:0] mis_len;               // length of the redirecting instruction
    logic [VA_W-1:0] mis_target;
    logic [BPU_META_W-1:0] meta;
  } wh_train_t;

  // Run-ahead or prefetch request for one line.
  typedef struct packed {
    logic [VA_W-1:0] va;       // line address
    logic prefetch;            // call-graph class when set, demand class when clear
  } wh_line_req_t;

  // Translation result, registered one cycle after the lookup.
  typedef struct packed {
    logic hit;                 // translation or fault known
    logic miss;                // walk needed; look up again later
    logic [PA_W-1:0] pa;
    logic fault;
    wh_exc_e cause;
  } wh_xlate_t;

  typedef struct packed {
    logic valid;
    logic va_valid;
    logic [VA_W-1:0] va;
    logic asid_valid;
    logic [ASID_W-1:0] asid;
  } wh_sfence_t;

  // Error log events, one per cycle at the most per source.
  typedef enum logic [3:0] {
    ERR_IC_TAG_PARITY = 4'd1,
    ERR_IC_DATA_PARITY = 4'd2,
    ERR_UC_PARITY = 4'd3,
    ERR_DEMAND_BUS = 4'd4,
    ERR_PREFETCH_BUS = 4'd5,
    ERR_SHADOW_MISMATCH = 4'd6,
    ERR_WATCHDOG = 4'd7
  } wh_err_kind_e;

  typedef struct packed {
    logic valid;
    wh_err_kind_e kind;
    logic [PA_W-1:0] addr;
  } wh_err_t;

  // Event counter increments, one struct per cycle.
  typedef struct packed {
    logic block;               // block written into the FTQ
    logic [3:0] uops_ic;       // micro-ops written from the I-cache path
    logic [3:0] uops_uc;       // micro-ops written from the micro-op cache path
    logic [1:0] demand_miss;   // lines of demand misses that allocated or merged
    logic pf_issued;           // prefetch fill issued
    logic pf_used;             // first demand hit on a prefetched line
    logic [2:0] pf_dropped;    // prefetches dropped in this cycle, every stage counted
    logic mispredict;          // mispredict redirect from the backend
    logic shadow_mismatch;
    logic watchdog;
    logic cgp_issued;          // call-graph fill sent on AR
    logic cgp_used;            // first demand hit on a line a call-graph fill brought in
  } wh_perf_t;

  // Register-block settings, held in flops of the register block.
  typedef struct packed {
    logic uc_en;
    logic cgp_en;
    logic ftq_pf_en;
    logic tage_en;
    logic ittage_en;
    logic ras_en;
    logic parity_en;
    logic wd_en;
    logic [15:0] wd_limit;
    logic [3:0] uc_enter;
    logic [4:0] pf_cap;
    logic [15:0] throttle_window;
    logic [15:0] throttle_hi;
    logic [15:0] throttle_lo;
    logic [4:0] cgp_lookahead;  // walker distance in call sites
  } wh_settings_t;

  // ---------------------------------------------------------------------------
  // RETURN STACK
  // ---------------------------------------------------------------------------
  // Return-stack effect of one control transfer. A co-routine return pops and
  // then pushes.
  typedef enum logic [1:0] {
    RAS_NONE = 2'd0,
    RAS_PUSH = 2'd1,
    RAS_POP = 2'd2,
    RAS_POP_PUSH = 2'd3
  } wh_ras_op_e;

  typedef struct packed {
    wh_ras_op_e op;
    logic [VA_W-1:0] ret_addr;  // address after the call, for a push
    logic [VA_W-1:0] target;    // predicted callee, for a push
  } wh_ras_act_t;

  // Return stack ahead of one block. A pop at this point predicts top_addr
  // when top_valid is set, and nothing at all, not even the BTB's target,
  // when top_lost is set. The BPU carries the whole struct in its
  // checkpoint, with the start of the block filled in, and passes it back on
  // an override or a restart.
  typedef struct packed {
    logic top_valid;
    logic top_lost;  // the top names a call in flight whose slot was taken
    logic [VA_W-1:0] top_addr;
    logic [VA_W-1:0] start;
    logic [RAS_STATE_W-1:0] state;
  } wh_ras_ckpt_t;

  // A return-stack frame as the call-graph walker names it: the link of a
  // call (allocation number and absolute depth), as the return stack names
  // its own links. Widths are the large build's; the small build uses the
  // low bits.
  localparam int unsigned RAS_FRAME_ALLOC_W = 8;
  localparam int unsigned RAS_FRAME_DEPTH_W = 11;

  typedef struct packed {
    logic valid;
    logic [RAS_FRAME_ALLOC_W-1:0] alloc;
    logic [RAS_FRAME_DEPTH_W-1:0] depth;
  } wh_ras_frame_t;

  // Answer of the return stack's walker read port, a cycle after the request
  typedef struct packed {
    logic found;                // frame and its target held; otherwise the port answers none
    logic [VA_W-1:0] ret_addr;  // return address the frame holds
    logic [VA_W-1:0] target;    // its call's target, the entry of the function it entered
    wh_ras_frame_t below;       // frame under it, valid clear when none
  } wh_ras_frame_rsp_t;

  // Frame on top of a return-stack state. The return stack lays its state
  // out as {top allocation number, top depth, next allocation number} from
  // bit 0 up; a depth of zero is the empty stack and names no frame.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic wh_ras_frame_t ras_top_frame(input wh_cfg_t cfg,
                                                  input logic [RAS_STATE_W-1:0] state);
    int unsigned alloc_w;
    int unsigned depth_w;
    wh_ras_frame_t frame;
    alloc_w = $clog2(cfg.ras_entries) + 3;
    depth_w = $clog2(cfg.shadow_entries) + 2;
    frame = '0;
    for (int i = 0; i < RAS_FRAME_DEPTH_W; i++) begin
      if (i < depth_w) frame.depth[i] = state[alloc_w+i];
    end
    for (int i = 0; i < RAS_FRAME_ALLOC_W; i++) begin
      if (i < alloc_w) frame.alloc[i] = state[alloc_w+depth_w+i];
    end
    frame.valid = frame.depth != '0;
    return frame;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic wh_ras_op_e ras_op_of(input wh_cfi_e kind);
    case (kind)
      CFI_CALL, CFI_ICALL: return RAS_PUSH;
      CFI_RET: return RAS_POP;
      CFI_CORET: return RAS_POP_PUSH;
      default: return RAS_NONE;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // CALL-GRAPH PREFETCH
  // ---------------------------------------------------------------------------
  // A call predicted at P3, after the last override of its block.
  typedef struct packed {
    wh_ftq_ptr_t ptr;           // block that ends with the call
    logic [VA_W-1:0] site;      // address of the call instruction
    logic [VA_W-1:0] callee;    // predicted target
    logic [VA_W-1:0] ret_addr;  // address after the call
    wh_ras_frame_t caller;      // frame on top before the call's push, one level up
    logic caller_found;         // caller's return address and target held
    logic [VA_W-1:0] caller_ret;     // return address of the caller's frame
    logic [VA_W-1:0] caller_target;  // entry of the function that makes the call
    wh_ras_frame_t caller_below;     // frame under the caller, valid clear when none
  } wh_call_pred_t;

  // Up to two lines of one aligned 128-byte pair, taken whole by the I-cache's
  // call-graph port. Line b of the pair has VA[6] = b.
  typedef struct packed {
    logic [VA_W-1:LINE_OFF_W+1] pair;
    logic [1:0] lines;
  } wh_line_pair_req_t;

  // What the I-cache's call-graph port takes in a cycle: up to two pairs in
  // one 4 KB page. When both hold lines their VA[7] differ, so that each line
  // meets its own probe bank (VA[7:6]).
  typedef struct packed {
    wh_line_pair_req_t second;  // lines 0 when unused
    wh_line_pair_req_t first;
  } wh_cgp_req_t;

  // Prefetch-class events of the I-cache, for the throttle.
  typedef struct packed {
    logic issued;               // call-graph fill sent on AR
    logic used;                 // first demand hit on a line it brought in
    logic unused;               // such a line evicted or invalidated before any hit
  } wh_cgp_events_t;

  // ---------------------------------------------------------------------------
  // MICRO-OP CACHE INCLUSION
  // ---------------------------------------------------------------------------
  // An I-cache line lost its valid bit (eviction at a fill's first beat, or
  // parity). FENCE.I is not reported here; it reaches the micro-op cache
  // directly.
  typedef struct packed {
    logic valid;
    logic [MAX_IC_SET_W-1:0] set;  // I-cache set, VA[12:6] of the line
  } wh_ic_inval_t;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  // True when pointer a is older than b (wrap bit flips on each lap).
  function automatic logic ftq_older(wh_ftq_ptr_t a, wh_ftq_ptr_t b);
    logic same_lap;
    same_lap = a[FTQ_IDX_W] == b[FTQ_IDX_W];
    return same_lap ? (a[FTQ_IDX_W-1:0] < b[FTQ_IDX_W-1:0])
                    : (a[FTQ_IDX_W-1:0] > b[FTQ_IDX_W-1:0]);
  endfunction

endpackage
