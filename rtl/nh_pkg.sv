// Newhaven-SMT shared types, configuration and register map
package nh_pkg;

  // Field widths, fixed by the full-size configuration
  localparam int unsigned MaxThreads = 4;
  localparam int unsigned ThreadW = 2;
  localparam int unsigned GroupWidth = 4;
  localparam int unsigned GroupCntW = 3;
  localparam int unsigned XLen = 64;
  localparam int unsigned PaddrW = 40;
  localparam int unsigned LineOffsetW = 6;
  localparam int unsigned LineW = PaddrW - LineOffsetW;
  localparam int unsigned RobIdxW = 8;
  localparam int unsigned LqIdxW = 6;
  localparam int unsigned SqIdxW = 6;
  localparam int unsigned SbIdxW = 4;
  localparam int unsigned PregW = 9;
  localparam int unsigned AregW = 5;
  localparam int unsigned MaxCkpts = 16;
  localparam int unsigned CkptW = 4;
  localparam int unsigned MaxShadows = 12;
  localparam int unsigned CauseW = 6;
  localparam int unsigned CapW = 8;
  localparam int unsigned NumIssuePorts = 7;
  localparam int unsigned NumExecPorts = 4;
  localparam int unsigned NumAddrPorts = 3;
  localparam int unsigned NumLoadPipes = 2;
  localparam int unsigned NumLoadResults = 3;
  localparam int unsigned NumFlushes = 2;
  localparam int unsigned NumResolves = 2;
  localparam int unsigned CommitWidth = 4;
  localparam int unsigned PcW = 16;

  typedef logic [ThreadW-1:0] thread_t;
  typedef logic [PaddrW-1:0] paddr_t;
  typedef logic [LineW-1:0] line_t;
  typedef logic [XLen-1:0] xdata_t;
  typedef logic [7:0] byte_mask_t;
  typedef logic [RobIdxW-1:0] rob_idx_t;
  typedef logic [LqIdxW-1:0] lq_idx_t;
  typedef logic [SqIdxW-1:0] sq_entry_t;
  // SQ position: an entry index with the lap bit of its thread's partition on
  // top. A load carries the SQ tail at its allocation with the lap, so a load
  // allocated behind a full partition differs from one that saw it empty. A
  // store carries its own entry with the lap bit clear.
  typedef logic [SqIdxW:0] sq_idx_t;
  typedef logic [SbIdxW-1:0] sb_idx_t;
  typedef logic [PregW-1:0] preg_t;
  typedef logic [AregW-1:0] areg_t;
  typedef logic [CkptW-1:0] ckpt_t;
  typedef logic [MaxCkpts-1:0] br_mask_t;
  typedef logic [MaxShadows-1:0] shadow_t;
  typedef logic [CauseW-1:0] cause_t;
  typedef logic [CapW-1:0] cap_t;
  // Instruction address bits 16:1, the part the predictor hashes
  typedef logic [PcW-1:0] pc_t;

  // Design-time sizes. Index widths above bound every field.
  typedef struct packed {
    int unsigned threads;
    int unsigned rob_entries;
    int unsigned lq_entries;
    int unsigned sq_entries;
    int unsigned sb_entries;
    int unsigned sched_half_entries;
    int unsigned int_pregs;
    int unsigned fp_pregs;
    int unsigned int_aregs;
    int unsigned fp_aregs;
    int unsigned ckpts;
    int unsigned shadows;
    int unsigned paddr_bits;
  } nh_cfg_t;

  localparam nh_cfg_t NhCfgFull = '{
      threads: 4,
      rob_entries: 192,
      lq_entries: 64,
      sq_entries: 48,
      sb_entries: 16,
      sched_half_entries: 32,
      int_pregs: 288,
      fp_pregs: 224,
      int_aregs: 32,
      fp_aregs: 32,
      ckpts: 16,
      shadows: 12,
      paddr_bits: 40
  };

  localparam nh_cfg_t NhCfgProof = '{
      threads: 2,
      rob_entries: 8,
      lq_entries: 8,
      sq_entries: 8,
      sb_entries: 8,
      sched_half_entries: 8,
      int_pregs: 24,
      fp_pregs: 24,
      int_aregs: 4,
      fp_aregs: 4,
      ckpts: 4,
      shadows: 12,
      paddr_bits: 40
  };

  // Run-time modes and policies, with their register encodings
  typedef enum logic [2:0] {
    SMT1 = 3'd1,
    SMT2 = 3'd2,
    SMT4 = 3'd4
  } smt_mode_e;

  typedef enum logic [1:0] {
    DRAIN_STRICT        = 2'd0,
    DRAIN_REGION        = 2'd1,
    DRAIN_REGION_RETAIN = 2'd2
  } drain_e;

  typedef enum logic {
    POLICY_ROUND_ROBIN = 1'b0,
    POLICY_OCCUPANCY   = 1'b1
  } sched_policy_e;

  // Memory-dependence predictor

  localparam int unsigned MdpSsitEntries = 512;
  localparam int unsigned MdpSsitIdxW = 9;
  localparam int unsigned MdpSets = 64;
  localparam int unsigned MdpSetW = 6;
  localparam int unsigned MdpIntervalW = 5;
  localparam int unsigned MdpIntervalMin = 8;
  localparam int unsigned MdpIntervalMax = 24;
  localparam int unsigned MdpCntW = 32;

  typedef logic [MdpSsitIdxW-1:0] mdp_ssit_idx_t;
  typedef logic [MdpSetW-1:0] mdp_set_t;
  typedef logic [MdpIntervalW-1:0] mdp_interval_t;
  typedef logic [MdpCntW-1:0] mdp_cnt_t;

  // Predictor controls, live from NH_COMMIT like the scheduling policy
  typedef struct packed {
    logic [MaxThreads-1:0] enable;
    mdp_interval_t interval;
  } nh_mdp_ctrl_t;

  // Move elimination controls, live from NH_COMMIT like the predictor's
  typedef enum logic [1:0] {
    MOVE_CLASS_BOTH = 2'd0,
    MOVE_CLASS_INT  = 2'd1,
    MOVE_CLASS_FP   = 2'd2
  } move_class_e;

  typedef struct packed {
    logic [MaxThreads-1:0] enable;
    move_class_e classes;
  } nh_move_ctrl_t;

  // Register values as written by software. A cap of 0 selects the mode default.
  typedef struct packed {
    smt_mode_e smt_mode;
    sched_policy_e sched_policy;
    cap_t [MaxThreads-1:0] cap_rob;
    cap_t [MaxThreads-1:0] cap_lq;
    cap_t [MaxThreads-1:0] cap_sq;
    cap_t [MaxThreads-1:0] cap_sched;
    cap_t [MaxThreads-1:0] cap_sb;
    drain_e [MaxThreads-1:0] drain;
    nh_mdp_ctrl_t mdp;
    nh_move_ctrl_t move;
  } nh_regcfg_t;

  // Live configuration driven by nh_reconfig. Caps are already clamped.
  typedef struct packed {
    smt_mode_e smt_mode;
    logic [MaxThreads-1:0] active;
    sched_policy_e sched_policy;
    cap_t [MaxThreads-1:0] cap_rob;
    cap_t [MaxThreads-1:0] cap_lq;
    cap_t [MaxThreads-1:0] cap_sq;
    cap_t [MaxThreads-1:0] cap_sched;
    cap_t [MaxThreads-1:0] cap_sb;
    drain_e [MaxThreads-1:0] drain;
    nh_mdp_ctrl_t mdp;
    nh_move_ctrl_t move;
  } nh_live_t;

  // Uop classes
  typedef enum logic [3:0] {
    OP_ALU    = 4'd0,
    OP_BRANCH = 4'd1,
    OP_MUL    = 4'd2,
    OP_DIV    = 4'd3,
    OP_LOAD   = 4'd4,
    OP_STORE  = 4'd5,
    OP_FENCE  = 4'd6,
    OP_AMO    = 4'd7,
    OP_LR     = 4'd8,
    OP_SC     = 4'd9,
    OP_FP     = 4'd10,
    OP_FPDIV  = 4'd11,
    OP_MARKER = 4'd12,
    OP_SYSTEM = 4'd13
  } op_e;

  typedef enum logic [1:0] {
    LAT_1   = 2'd0,
    LAT_3   = 2'd1,
    LAT_4   = 2'd2,
    LAT_VAR = 2'd3
  } lat_e;

  typedef enum logic [2:0] {
    PORT_INT    = 3'd0,
    PORT_BRANCH = 3'd1,
    PORT_MULDIV = 3'd2,
    PORT_FP     = 3'd3,
    PORT_LOAD   = 3'd4,
    PORT_STORE  = 3'd5,
    PORT_NONE   = 3'd6
  } port_class_e;

  // Issue port numbers
  typedef enum logic [2:0] {
    ISSUE_INT0 = 3'd0,
    ISSUE_INT1 = 3'd1,
    ISSUE_INT2 = 3'd2,
    ISSUE_FP   = 3'd3,
    ISSUE_LD0  = 3'd4,
    ISSUE_LD1  = 3'd5,
    ISSUE_ST   = 3'd6
  } issue_port_e;

  typedef enum logic {
    RC_INT = 1'b0,
    RC_FP  = 1'b1
  } rclass_e;

  typedef enum logic [1:0] {
    SIZE_B = 2'd0,
    SIZE_H = 2'd1,
    SIZE_W = 2'd2,
    SIZE_D = 2'd3
  } size_e;

  typedef struct packed {
    logic valid;
    rclass_e rclass;
    areg_t idx;
  } areg_ref_t;

  typedef struct packed {
    logic valid;
    rclass_e rclass;
    preg_t idx;
  } preg_ref_t;

  // Decoded uop from the front end. Payload and tag travel beside it.
  typedef struct packed {
    logic valid;
    op_e op;
    lat_e lat;
    port_class_e port;
    areg_ref_t src1;
    areg_ref_t src2;
    areg_ref_t dst;
    logic needs_ckpt;
    size_e size;
    logic mem_unsigned;
    logic marker_begin;
    logic is_move;
    logic fe_exc;
    cause_t fe_cause;
    pc_t pc;
  } nh_uop_t;

  // Renamed uop, from R2 to the D stage
  typedef struct packed {
    logic valid;
    thread_t thread;
    op_e op;
    lat_e lat;
    port_class_e port;
    preg_ref_t src1;
    preg_ref_t src2;
    areg_ref_t dst_areg;
    preg_ref_t dst;
    preg_t old_dst;
    size_e size;
    logic mem_unsigned;
    logic marker_begin;
    logic move;
    logic fe_exc;
    cause_t fe_cause;
    pc_t pc;
    rob_idx_t rob_idx;
    lq_idx_t lq_idx;
    sq_idx_t sq_idx;
    br_mask_t br_mask;
    logic ckpt_valid;
    ckpt_t ckpt;
  } nh_ren_uop_t;

  // Allocation at R2. The units answer with indices in the same cycle.
  typedef struct packed {
    logic valid;
    thread_t thread;
    logic [GroupWidth-1:0] uop_valid;
    logic [GroupWidth-1:0] uop_taken;
    logic [GroupWidth-1:0] is_load;
    logic [GroupWidth-1:0] is_store;
    logic [GroupWidth-1:0] to_sched;
    logic [GroupWidth-1:0] half_a_only;
    logic ckpt_valid;
    ckpt_t ckpt;
    logic [1:0] ckpt_slot;
  } nh_alloc_t;

  // Issue port contents. Payload travels beside it.
  typedef struct packed {
    logic valid;
    thread_t thread;
    op_e op;
    lat_e lat;
    rob_idx_t rob_idx;
    br_mask_t br_mask;
    logic ckpt_valid;
    ckpt_t ckpt;
    preg_ref_t src1;
    preg_ref_t src2;
    preg_ref_t dst;
    lq_idx_t lq_idx;
    sq_idx_t sq_idx;
    size_e size;
    logic mem_unsigned;
  } nh_issue_t;

  // Execution result, ports int0 to int2 and fp
  typedef struct packed {
    logic valid;
    thread_t thread;
    rob_idx_t rob_idx;
    logic exc;
    cause_t cause;
    logic br_valid;
    logic br_mispredict;
    ckpt_t ckpt;
    xdata_t br_target;
  } nh_exec_result_t;

  // Variable-latency slot request, with the destination it will write
  typedef struct packed {
    logic valid;
    preg_ref_t dst;
  } nh_slot_req_t;

  // Address result, ports ld0, ld1 and st
  typedef struct packed {
    logic valid;
    thread_t thread;
    rob_idx_t rob_idx;
    lq_idx_t lq_idx;
    sq_idx_t sq_idx;
    paddr_t paddr;
    size_e size;
    xdata_t data;
    logic exc;
    cause_t cause;
  } nh_addr_result_t;

  // Physical register write from the load paths
  typedef struct packed {
    logic valid;
    preg_ref_t dst;
    xdata_t data;
  } nh_prf_write_t;

  // Completion into the ROB from the LQ and SQ
  typedef struct packed {
    logic valid;
    thread_t thread;
    rob_idx_t rob_idx;
    logic exc;
    cause_t cause;
  } nh_complete_t;

  // Commit slot, to the commit port and to every unit. Tag travels beside it.
  typedef struct packed {
    logic valid;
    thread_t thread;
    op_e op;
    areg_ref_t dst_areg;
    preg_ref_t dst;
    preg_t old_dst;
    logic is_store;
    logic is_load;
    lq_idx_t lq_idx;
    sq_idx_t sq_idx;
    logic marker_begin;
    logic move;
  } nh_commit_t;

  typedef enum logic {
    FLUSH_BRANCH = 1'b0,
    FLUSH_THREAD = 1'b1
  } flush_kind_e;

  typedef enum logic [2:0] {
    REASON_MISPREDICT = 3'd0,
    REASON_EXCEPTION  = 3'd1,
    REASON_ORDER      = 3'd2,
    REASON_SNOOP      = 3'd3,
    REASON_RECONFIG   = 3'd4
  } flush_reason_e;

  // Thread flush request from the ROB head, one per thread
  typedef struct packed {
    logic valid;
    flush_reason_e reason;
    cause_t cause;
  } nh_flush_req_t;

  // Flush event. The tag of the oldest flushed uop travels beside it.
  typedef struct packed {
    logic valid;
    thread_t thread;
    flush_kind_e kind;
    flush_reason_e reason;
    cause_t cause;
    ckpt_t ckpt;
    rob_idx_t rob_idx;
    xdata_t target;
  } nh_flush_t;

  // Correct branch resolve, clears one mask bit everywhere
  typedef struct packed {
    logic valid;
    thread_t thread;
    ckpt_t ckpt;
  } nh_resolve_t;

  // Wakeup broadcast into the ready table
  typedef struct packed {
    logic valid;
    preg_ref_t dst;
    shadow_t shadow;
  } nh_wakeup_t;

  // Load selected on a load pipe, pipe cycle 0
  typedef struct packed {
    logic valid;
    thread_t thread;
    preg_ref_t dst;
    lq_idx_t lq_idx;
    shadow_t src_shadow;
  } nh_ld_select_t;

  // Load outcome at pipe cycle 5, true when hit or fully forwarded
  typedef struct packed {
    logic valid;
    logic ok;
  } nh_ld_outcome_t;

  // Store-to-load search, pipe cycle 3, answer in cycle 4
  typedef struct packed {
    logic valid;
    thread_t thread;
    paddr_t paddr;
    byte_mask_t mask;
    sq_idx_t sq_idx;
  } nh_fwd_req_t;

  typedef struct packed {
    logic   overlap;
    logic   full;
    logic   performed;
    xdata_t data;
  } nh_fwd_rsp_t;

  // Committed store from the SQ head into the SB
  typedef struct packed {
    logic valid;
    thread_t thread;
    paddr_t paddr;
    byte_mask_t mask;
    xdata_t data;
  } nh_sb_enq_t;

  // Store performed by the SB, for snooping and blocked loads
  typedef struct packed {
    logic valid;
    thread_t thread;
    sb_idx_t slot;
    line_t line;
  } nh_sb_perform_t;

  // Cache ports
  typedef enum logic [1:0] {
    CACHE_HIT   = 2'd0,
    CACHE_MISS  = 2'd1,
    CACHE_RETRY = 2'd2
  } cache_status_e;

  typedef struct packed {
    logic valid;
    thread_t thread;
    lq_idx_t lq_idx;
    paddr_t paddr;
    size_e size;
  } nh_ld_req_t;

  typedef struct packed {
    logic valid;
    cache_status_e status;
    xdata_t data;
  } nh_ld_rsp_t;

  typedef struct packed {
    logic valid;
    lq_idx_t lq_idx;
    xdata_t data;
  } nh_ld_fill_t;

  typedef struct packed {
    logic valid;
    thread_t thread;
    sb_idx_t slot;
    paddr_t paddr;
    byte_mask_t mask;
    xdata_t data;
  } nh_st_req_t;

  typedef struct packed {cache_status_e status;} nh_st_rsp_t;

  typedef struct packed {
    logic valid;
    sb_idx_t slot;
  } nh_st_done_t;

  typedef struct packed {
    logic  valid;
    line_t line;
  } nh_inval_t;

  typedef struct packed {
    logic valid;
    thread_t thread;
    line_t line;
  } nh_atomic_wr_t;

  // Reconfiguration handshake
  typedef struct packed {
    logic start;
    logic [MaxThreads-1:0] keep;
  } nh_rebuild_t;

  // APB register map, byte addresses
  localparam int unsigned ApbAddrW = 12;
  typedef logic [ApbAddrW-1:0] apb_addr_t;

  localparam apb_addr_t NH_SMT_MODE = 12'h000;
  localparam apb_addr_t NH_SCHED_POLICY = 12'h004;
  localparam apb_addr_t NH_COMMIT = 12'h008;
  localparam apb_addr_t NH_STATUS = 12'h00C;
  localparam apb_addr_t NH_THREAD_BASE = 12'h100;
  localparam apb_addr_t NH_THREAD_STRIDE = 12'h020;
  localparam apb_addr_t NH_CAP_ROB_OFS = 12'h000;
  localparam apb_addr_t NH_CAP_LQ_OFS = 12'h004;
  localparam apb_addr_t NH_CAP_SQ_OFS = 12'h008;
  localparam apb_addr_t NH_CAP_SCHED_OFS = 12'h00C;
  localparam apb_addr_t NH_CAP_SB_OFS = 12'h010;
  localparam apb_addr_t NH_DRAIN_OFS = 12'h014;
  localparam apb_addr_t NH_COUNTER_BASE = 12'h200;
  localparam apb_addr_t NH_COUNTER_STRIDE = 12'h010;
  localparam apb_addr_t NH_CNT_COMMIT_OFS = 12'h000;
  localparam apb_addr_t NH_CNT_SB_STALL_OFS = 12'h004;
  localparam apb_addr_t NH_MDP_CTRL = 12'h010;
  localparam apb_addr_t NH_MOVE_CTRL = 12'h014;
  localparam apb_addr_t NH_CNT_MOVE_ELIM_OFS = 12'h008;
  localparam apb_addr_t NH_MDP_COUNTER_BASE = 12'h300;
  localparam apb_addr_t NH_CNT_MDP_LOAD_WAIT_OFS = 12'h000;
  localparam apb_addr_t NH_CNT_MDP_STORE_WAIT_OFS = 12'h004;
  localparam apb_addr_t NH_CNT_MDP_TRAIN_DROP_OFS = 12'h008;

  // NH_STATUS fields
  localparam int unsigned StatusBusyBit = 0;
  localparam int unsigned StatusDoneBit = 1;
  localparam int unsigned StatusErrorBit = 2;
  localparam int unsigned StatusModeLsb = 4;

  // NH_MDP_CTRL fields
  localparam int unsigned MdpCtrlEnableLsb = 0;
  localparam int unsigned MdpCtrlIntervalLsb = 8;

  // NH_MOVE_CTRL fields
  localparam int unsigned MoveCtrlEnableLsb = 0;
  localparam int unsigned MoveCtrlClassLsb = 8;

  // Helpers on the live mode
  function automatic logic [MaxThreads-1:0] nh_active_mask(smt_mode_e mode);
    case (mode)
      SMT1: return 4'b0001;
      SMT2: return 4'b0011;
      SMT4: return 4'b1111;
      default: return 4'b0000;
    endcase
  endfunction

  // Partition size is the total shifted right by this amount
  function automatic int unsigned nh_mode_shift(smt_mode_e mode);
    case (mode)
      SMT1: return 0;
      SMT2: return 1;
      SMT4: return 2;
      default: return 0;
    endcase
  endfunction

  function automatic byte_mask_t nh_byte_mask(size_e size, logic [2:0] offset);
    byte_mask_t base;
    case (size)
      SIZE_B:  base = 8'h01;
      SIZE_H:  base = 8'h03;
      SIZE_W:  base = 8'h0F;
      SIZE_D:  base = 8'hFF;
      default: base = 8'hFF;
    endcase
    return base << offset;
  endfunction

  // True when one of this cycle's flushes kills a uop of this thread and mask
  function automatic logic nh_flush_kills(thread_t thread, br_mask_t mask,
                                          nh_flush_t [NumFlushes-1:0] flush);
    logic hit;
    hit = 1'b0;
    for (int unsigned f = 0; f < NumFlushes; f++) begin
      if (flush[f].valid && flush[f].thread == thread &&
          (flush[f].kind == FLUSH_THREAD || mask[flush[f].ckpt])) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // Mask with this cycle's correctly resolved branches of the thread cleared
  function automatic br_mask_t nh_mask_resolve(thread_t thread, br_mask_t mask,
                                               nh_resolve_t [NumResolves-1:0] resolve);
    br_mask_t result;
    result = mask;
    for (int unsigned r = 0; r < NumResolves; r++) begin
      if (resolve[r].valid && resolve[r].thread == thread) begin
        result[resolve[r].ckpt] = 1'b0;
      end
    end
    return result;
  endfunction

  // Number of set bits in a group-wide vector
  function automatic logic [GroupCntW-1:0] nh_group_count(logic [GroupWidth-1:0] bits);
    logic [GroupCntW-1:0] total;
    total = '0;
    for (int unsigned i = 0; i < GroupWidth; i++) total = total + GroupCntW'(bits[i]);
    return total;
  endfunction

  // Load data from its aligned doubleword, shifted down and extended
  function automatic xdata_t nh_align_load(xdata_t dword, logic [2:0] offset, size_e size,
                                           logic is_unsigned);
    xdata_t shifted;
    shifted = dword >> {offset, 3'b000};
    case (size)
      SIZE_B:  return is_unsigned ? {56'd0, shifted[7:0]} : {{56{shifted[7]}}, shifted[7:0]};
      SIZE_H:  return is_unsigned ? {48'd0, shifted[15:0]} : {{48{shifted[15]}}, shifted[15:0]};
      SIZE_W:  return is_unsigned ? {32'd0, shifted[31:0]} : {{32{shifted[31]}}, shifted[31:0]};
      SIZE_D:  return shifted;
      default: return shifted;
    endcase
  endfunction

  // Memory-dependence predictor tables and requests

  typedef struct packed {
    logic valid;
    mdp_set_t set;
  } mdp_ssit_entry_t;

  // Violation training from nh_lq
  typedef struct packed {
    logic valid;
    thread_t thread;
    pc_t load_pc;
    pc_t store_pc;
  } nh_mdp_train_t;

  // Predicted wait of a D-stage uop: the SQ position of the store, lap
  // included, and whether the store is in the uop's own group
  typedef struct packed {
    logic valid;
    logic group;
    sq_idx_t sq_idx;
  } nh_mdp_wait_t;

  // Interval values 1 to 7 and 25 to 31 are reserved
  function automatic logic nh_mdp_interval_legal(mdp_interval_t interval);
    return interval == '0 || (32'(interval) >= MdpIntervalMin && 32'(interval) <= MdpIntervalMax);
  endfunction

  // XOR of the PC's chunks of the partition's index width, from bit 0 up
  function automatic mdp_ssit_idx_t nh_mdp_fold(smt_mode_e mode, pc_t pc);
    case (mode)
      SMT2: return {1'b0, pc[7:0] ^ pc[15:8]};
      SMT4: return {2'b00, pc[6:0] ^ pc[13:7] ^ {5'd0, pc[15:14]}};
      SMT1: return pc[8:0] ^ {2'b00, pc[15:9]};
      default: return pc[8:0] ^ {2'b00, pc[15:9]};
    endcase
  endfunction

  // SSIT entry of a PC: the thread number on top of the fold
  function automatic mdp_ssit_idx_t nh_mdp_ssit_index(smt_mode_e mode, thread_t thread, pc_t pc);
    mdp_ssit_idx_t index;
    index = nh_mdp_fold(mode, pc);
    case (mode)
      SMT2: index[MdpSsitIdxW-1] = thread[0];
      SMT4: index[MdpSsitIdxW-1-:2] = thread;
      SMT1: ;
      default: ;
    endcase
    return index;
  endfunction

  // Thread that owns a store-set id, or an SSIT or LFST entry, in a mode
  function automatic thread_t nh_mdp_set_owner(smt_mode_e mode, mdp_set_t set);
    case (mode)
      SMT2: return thread_t'(set[MdpSetW-1]);
      SMT4: return set[MdpSetW-1-:2];
      SMT1: return '0;
      default: return '0;
    endcase
  endfunction

  function automatic thread_t nh_mdp_ssit_owner(smt_mode_e mode, mdp_ssit_idx_t index);
    case (mode)
      SMT2: return thread_t'(index[MdpSsitIdxW-1]);
      SMT4: return index[MdpSsitIdxW-1-:2];
      SMT1: return '0;
      default: return '0;
    endcase
  endfunction

  // Store-set id of a thread's round-robin pointer
  function automatic mdp_set_t nh_mdp_set_id(smt_mode_e mode, thread_t thread, mdp_set_t local_id);
    case (mode)
      SMT2: return {thread[0], local_id[MdpSetW-2:0]};
      SMT4: return {thread, local_id[MdpSetW-3:0]};
      SMT1: return local_id;
      default: return local_id;
    endcase
  endfunction

  // Store-set ids per thread, less one, as the pointer's wrap mask
  function automatic mdp_set_t nh_mdp_set_mask(smt_mode_e mode);
    case (mode)
      SMT2: return mdp_set_t'(MdpSets / 2 - 1);
      SMT4: return mdp_set_t'(MdpSets / 4 - 1);
      SMT1: return mdp_set_t'(MdpSets - 1);
      default: return mdp_set_t'(MdpSets - 1);
    endcase
  endfunction

  // True when SQ position older is older than position young in one thread.
  // Equal laps mean the same pass over the partition, so the lower entry is
  // older. Different laps mean young has wrapped, so an entry at or above it
  // is older. Neither needs the partition's base or size.
  function automatic logic nh_sq_older(sq_idx_t older, sq_idx_t young);
    if (older[SqIdxW] == young[SqIdxW]) return older[SqIdxW-1:0] < young[SqIdxW-1:0];
    return older[SqIdxW-1:0] >= young[SqIdxW-1:0];
  endfunction

endpackage
