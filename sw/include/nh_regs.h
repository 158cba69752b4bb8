/* Newhaven-SMT register map, byte offsets on the APB3 port */
#ifndef NH_REGS_H
#define NH_REGS_H

/* Global registers */
#define NH_SMT_MODE     0x000u
#define NH_SCHED_POLICY 0x004u
#define NH_COMMIT       0x008u
#define NH_STATUS       0x00Cu
#define NH_MDP_CTRL     0x010u
#define NH_MOVE_CTRL    0x014u

/* Per-thread shadow registers */
#define NH_THREAD_BASE   0x100u
#define NH_THREAD_STRIDE 0x020u
#define NH_CAP_ROB_OFS   0x000u
#define NH_CAP_LQ_OFS    0x004u
#define NH_CAP_SQ_OFS    0x008u
#define NH_CAP_SCHED_OFS 0x00Cu
#define NH_CAP_SB_OFS    0x010u
#define NH_DRAIN_OFS     0x014u

#define NH_THREAD_REG(t, ofs) (NH_THREAD_BASE + (unsigned)(t) * NH_THREAD_STRIDE + (ofs))
#define NH_CAP_ROB(t)         NH_THREAD_REG(t, NH_CAP_ROB_OFS)
#define NH_CAP_LQ(t)          NH_THREAD_REG(t, NH_CAP_LQ_OFS)
#define NH_CAP_SQ(t)          NH_THREAD_REG(t, NH_CAP_SQ_OFS)
#define NH_CAP_SCHED(t)       NH_THREAD_REG(t, NH_CAP_SCHED_OFS)
#define NH_CAP_SB(t)          NH_THREAD_REG(t, NH_CAP_SB_OFS)
#define NH_DRAIN(t)           NH_THREAD_REG(t, NH_DRAIN_OFS)

/* Per-thread event counters, read only */
#define NH_COUNTER_BASE     0x200u
#define NH_COUNTER_STRIDE   0x010u
#define NH_CNT_COMMIT_OFS    0x000u
#define NH_CNT_SB_STALL_OFS  0x004u
#define NH_CNT_MOVE_ELIM_OFS 0x008u

#define NH_CNT_COMMIT(t)    (NH_COUNTER_BASE + (unsigned)(t) * NH_COUNTER_STRIDE + NH_CNT_COMMIT_OFS)
#define NH_CNT_SB_STALL(t)  (NH_COUNTER_BASE + (unsigned)(t) * NH_COUNTER_STRIDE + NH_CNT_SB_STALL_OFS)
#define NH_CNT_MOVE_ELIM(t) (NH_COUNTER_BASE + (unsigned)(t) * NH_COUNTER_STRIDE + NH_CNT_MOVE_ELIM_OFS)

/* Per-thread predictor counters, read only, with the same stride */
#define NH_MDP_COUNTER_BASE       0x300u
#define NH_CNT_MDP_LOAD_WAIT_OFS  0x000u
#define NH_CNT_MDP_STORE_WAIT_OFS 0x004u
#define NH_CNT_MDP_TRAIN_DROP_OFS 0x008u

#define NH_MDP_COUNTER_REG(t, ofs) (NH_MDP_COUNTER_BASE + (unsigned)(t) * NH_COUNTER_STRIDE + (ofs))
#define NH_CNT_MDP_LOAD_WAIT(t)    NH_MDP_COUNTER_REG(t, NH_CNT_MDP_LOAD_WAIT_OFS)
#define NH_CNT_MDP_STORE_WAIT(t)   NH_MDP_COUNTER_REG(t, NH_CNT_MDP_STORE_WAIT_OFS)
#define NH_CNT_MDP_TRAIN_DROP(t)   NH_MDP_COUNTER_REG(t, NH_CNT_MDP_TRAIN_DROP_OFS)

/* Planned speculative store registers. The block is built without them and
   refuses every access to them with PSLVERR. */
#define NH_SPEC_CTRL            0x018u
#define NH_SPEC_COUNTER_BASE    0x400u
#define NH_CNT_SPEC_SEND_OFS    0x000u
#define NH_CNT_SPEC_KILL_OFS    0x004u
#define NH_CNT_SPEC_RELEASE_OFS 0x008u

#define NH_SPEC_COUNTER_REG(t, ofs) (NH_SPEC_COUNTER_BASE + (unsigned)(t) * NH_COUNTER_STRIDE + (ofs))
#define NH_CNT_SPEC_SEND(t)         NH_SPEC_COUNTER_REG(t, NH_CNT_SPEC_SEND_OFS)
#define NH_CNT_SPEC_KILL(t)         NH_SPEC_COUNTER_REG(t, NH_CNT_SPEC_KILL_OFS)
#define NH_CNT_SPEC_RELEASE(t)      NH_SPEC_COUNTER_REG(t, NH_CNT_SPEC_RELEASE_OFS)

/* Field masks */
#define NH_SMT_MODE_MASK     0x7u
#define NH_SCHED_POLICY_MASK 0x1u
#define NH_COMMIT_GO         0x1u
#define NH_CAP_MASK          0xFFu
#define NH_DRAIN_MASK        0x3u

#define NH_STATUS_BUSY       (1u << 0)
#define NH_STATUS_DONE       (1u << 1)
#define NH_STATUS_ERROR      (1u << 2)
#define NH_STATUS_MODE_SHIFT 4u
#define NH_STATUS_MODE_MASK  (0x7u << NH_STATUS_MODE_SHIFT)

/* NH_MDP_CTRL fields. Intervals 1 to 7 and 25 to 31 are refused. */
#define NH_MDP_ENABLE_MASK     0xFu
#define NH_MDP_ENABLE(t)       (1u << (unsigned)(t))
#define NH_MDP_INTERVAL_SHIFT  8u
#define NH_MDP_INTERVAL_MASK   (0x1Fu << NH_MDP_INTERVAL_SHIFT)
#define NH_MDP_INTERVAL(n)     (((unsigned)(n) << NH_MDP_INTERVAL_SHIFT) & NH_MDP_INTERVAL_MASK)
#define NH_MDP_INTERVAL_NEVER  0u
#define NH_MDP_INTERVAL_MIN    8u
#define NH_MDP_INTERVAL_MAX    24u

/* NH_MOVE_CTRL fields. Class 3 is refused. */
#define NH_MOVE_ENABLE_MASK 0xFu
#define NH_MOVE_ENABLE(t)   (1u << (unsigned)(t))
#define NH_MOVE_CLASS_SHIFT 8u
#define NH_MOVE_CLASS_MASK  (0x3u << NH_MOVE_CLASS_SHIFT)
#define NH_MOVE_CLASS(c)    (((unsigned)(c) << NH_MOVE_CLASS_SHIFT) & NH_MOVE_CLASS_MASK)

/* NH_SPEC_CTRL fields, planned */
#define NH_SPEC_ENABLE_MASK 0xFu
#define NH_SPEC_ENABLE(t)   (1u << (unsigned)(t))

/* NH_MOVE_CTRL class values */
#define MOVE_CLASS_BOTH 0u
#define MOVE_CLASS_INT  1u
#define MOVE_CLASS_FP   2u

/* NH_SMT_MODE values */
#define SMT1 1u
#define SMT2 2u
#define SMT4 4u

/* NH_DRAIN(t) values */
#define STRICT        0u
#define REGION        1u
#define REGION_RETAIN 2u

#define DRAIN_STRICT        STRICT
#define DRAIN_REGION        REGION
#define DRAIN_REGION_RETAIN REGION_RETAIN

/* NH_SCHED_POLICY values */
#define ROUND_ROBIN 0u
#define OCCUPANCY   1u

#define POLICY_ROUND_ROBIN ROUND_ROBIN
#define POLICY_OCCUPANCY   OCCUPANCY

/* A cap of 0 selects the mode default */
#define NH_CAP_DEFAULT 0u

#endif /* NH_REGS_H */
