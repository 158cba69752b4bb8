/* Prints the register header's values for comparison with nh_pkg */
#include <stdio.h>
#include "nh_regs.h"

#define SHOW(name) printf("%s %x\n", #name, (unsigned)(name))

int main(void)
{
    SHOW(NH_SMT_MODE);
    SHOW(NH_SCHED_POLICY);
    SHOW(NH_COMMIT);
    SHOW(NH_STATUS);
    SHOW(NH_MDP_CTRL);
    SHOW(NH_MDP_ENABLE(0));
    SHOW(NH_MDP_INTERVAL(24));
    SHOW(NH_MOVE_CTRL);
    SHOW(NH_MOVE_ENABLE(0));
    SHOW(NH_MOVE_CLASS(MOVE_CLASS_FP));
    SHOW(MOVE_CLASS_BOTH);
    SHOW(MOVE_CLASS_INT);
    SHOW(MOVE_CLASS_FP);
    SHOW(SMT1);
    SHOW(SMT2);
    SHOW(SMT4);
    SHOW(DRAIN_STRICT);
    SHOW(DRAIN_REGION);
    SHOW(DRAIN_REGION_RETAIN);
    SHOW(ROUND_ROBIN);
    SHOW(OCCUPANCY);
    for (unsigned t = 0; t < 4; t++) {
        printf("NH_CAP_ROB(%u) %x\n", t, (unsigned)NH_CAP_ROB(t));
        printf("NH_CAP_LQ(%u) %x\n", t, (unsigned)NH_CAP_LQ(t));
        printf("NH_CAP_SQ(%u) %x\n", t, (unsigned)NH_CAP_SQ(t));
        printf("NH_CAP_SCHED(%u) %x\n", t, (unsigned)NH_CAP_SCHED(t));
        printf("NH_CAP_SB(%u) %x\n", t, (unsigned)NH_CAP_SB(t));
        printf("NH_DRAIN(%u) %x\n", t, (unsigned)NH_DRAIN(t));
        printf("NH_CNT_COMMIT(%u) %x\n", t, (unsigned)NH_CNT_COMMIT(t));
        printf("NH_CNT_SB_STALL(%u) %x\n", t, (unsigned)NH_CNT_SB_STALL(t));
        printf("NH_CNT_MOVE_ELIM(%u) %x\n", t, (unsigned)NH_CNT_MOVE_ELIM(t));
        printf("NH_CNT_MDP_LOAD_WAIT(%u) %x\n", t, (unsigned)NH_CNT_MDP_LOAD_WAIT(t));
        printf("NH_CNT_MDP_STORE_WAIT(%u) %x\n", t, (unsigned)NH_CNT_MDP_STORE_WAIT(t));
        printf("NH_CNT_MDP_TRAIN_DROP(%u) %x\n", t, (unsigned)NH_CNT_MDP_TRAIN_DROP(t));
    }
    return 0;
}
