/* ============================================================================
 * frc_tb_dpi.c : register offsets from the C header, and test exit
 * ============================================================================
 */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "frc_regs.h"

#if defined(__cplusplus) && VM_COVERAGE
#include "verilated.h"
#include "verilated_cov.h"
#endif

#ifdef __cplusplus
extern "C" {
#endif

/* Register offsets */
#define FRC_TB_REG(NAME) {"FRC_REG_" #NAME, FRC_REG_##NAME},

static const struct {
  const char  *name;
  unsigned int offset;
} frc_tb_regs[] = {
  FRC_TB_REG(ID)
  FRC_TB_REG(CTRL)
  FRC_TB_REG(STATUS)
  FRC_TB_REG(IRQ_RAW)
  FRC_TB_REG(IRQ_ENABLE)
  FRC_TB_REG(IRQ_STATUS)
  FRC_TB_REG(STAT_CLEAR)
  FRC_TB_REG(PIC_SIZE)
  FRC_TB_REG(NUM_BUF)
  FRC_TB_REG(FB_BASE)
  FRC_TB_REG(FB_STRIDE)
  FRC_TB_REG(QTR_BASE)
  FRC_TB_REG(QTR_STRIDE)
  FRC_TB_REG(FIELD_BASE)
  FRC_TB_REG(SEQ_LATENCY)
  FRC_TB_REG(SEQ_CTRL)
  FRC_TB_REG(CUT_THRESH)
  FRC_TB_REG(H_TOTAL)
  FRC_TB_REG(H_SYNC)
  FRC_TB_REG(V_TOTAL)
  FRC_TB_REG(V_SYNC)
  FRC_TB_REG(SYNC_POL)
  FRC_TB_REG(RESCUE)
  FRC_TB_REG(MEM_QOS)
  FRC_TB_REG(MEM_LIMIT)
  /* Registers of the estimators, cadence and lock. One the header lacks
     is missing here too, so the header check reports it. */
#ifdef FRC_REG_SERVO_CTRL
  FRC_TB_REG(SERVO_CTRL)
#endif
#ifdef FRC_REG_SERVO_GAIN
  FRC_TB_REG(SERVO_GAIN)
#endif
#ifdef FRC_REG_SERVO_OFFSET
  FRC_TB_REG(SERVO_OFFSET)
#endif
#ifdef FRC_REG_LOCK_THRESH
  FRC_TB_REG(LOCK_THRESH)
#endif
#ifdef FRC_REG_VRR_LIMITS
  FRC_TB_REG(VRR_LIMITS)
#endif
#ifdef FRC_REG_SEARCH
  FRC_TB_REG(SEARCH)
#endif
#ifdef FRC_REG_COARSE_CTRL
  FRC_TB_REG(COARSE_CTRL)
#endif
#ifdef FRC_REG_COARSE_SEED
  FRC_TB_REG(COARSE_SEED)
#endif
#ifdef FRC_REG_REFINE_CTRL
  FRC_TB_REG(REFINE_CTRL)
#endif
#ifdef FRC_REG_OCC_CTRL
  FRC_TB_REG(OCC_CTRL)
#endif
#ifdef FRC_REG_FADE_CTRL
  FRC_TB_REG(FADE_CTRL)
#endif
#ifdef FRC_REG_CAD_CTRL
  FRC_TB_REG(CAD_CTRL)
#endif
#ifdef FRC_REG_CAD_THRESH
  FRC_TB_REG(CAD_THRESH)
#endif
#ifdef FRC_REG_COARSE_PENALTY
  FRC_TB_REG(COARSE_PENALTY)
#endif
#ifdef FRC_REG_GLOBAL_VEC
  FRC_TB_REG(GLOBAL_VEC)
#endif
#ifdef FRC_REG_CAD_STATUS
  FRC_TB_REG(CAD_STATUS)
#endif
#ifdef FRC_REG_LOCK_STATUS
  FRC_TB_REG(LOCK_STATUS)
#endif
#ifdef FRC_REG_LOCK_ERROR
  FRC_TB_REG(LOCK_ERROR)
#endif
#ifdef FRC_REG_FRAME_UNREL
  FRC_TB_REG(FRAME_UNREL)
#endif
#ifdef FRC_REG_FRAME_PREV
  FRC_TB_REG(FRAME_PREV)
#endif
#ifdef FRC_REG_FRAME_NEXT
  FRC_TB_REG(FRAME_NEXT)
#endif
#ifdef FRC_REG_FRAME_FADE
  FRC_TB_REG(FRAME_FADE)
#endif
  FRC_TB_REG(DESC_SEQ)
  FRC_TB_REG(DESC_FLAGS)
  FRC_TB_REG(DESC_FRAMES)
  FRC_TB_REG(DESC_S_LO)
  FRC_TB_REG(DESC_S_HI)
  FRC_TB_REG(DESC_E_LO)
  FRC_TB_REG(DESC_E_HI)
  FRC_TB_REG(DESC_T_LO)
  FRC_TB_REG(DESC_T_HI)
  FRC_TB_REG(DESC_TA_LO)
  FRC_TB_REG(DESC_TA_HI)
  FRC_TB_REG(DESC_TB_LO)
  FRC_TB_REG(DESC_TB_HI)
  FRC_TB_REG(DESC_NUM_LO)
  FRC_TB_REG(DESC_NUM_HI)
  FRC_TB_REG(DESC_DEN_LO)
  FRC_TB_REG(DESC_DEN_HI)
  FRC_TB_REG(STAT_BASE)
};

#define FRC_TB_NUM_REGS ((int)(sizeof(frc_tb_regs) / sizeof(frc_tb_regs[0])))

/* Offset of a register named FRC_REG_<NAME> or <NAME>, -1 if unknown */
int frc_tb_reg_addr(const char *name) {
  for (int i = 0; i < FRC_TB_NUM_REGS; i++) {
    if (strcmp(frc_tb_regs[i].name, name) == 0 ||
        strcmp(frc_tb_regs[i].name + strlen("FRC_REG_"), name) == 0)
      return (int)frc_tb_regs[i].offset;
  }
  return -1;
}

int frc_tb_reg_count(void) { return FRC_TB_NUM_REGS; }

const char *frc_tb_reg_name(int index) {
  if (index < 0 || index >= FRC_TB_NUM_REGS) return "";
  return frc_tb_regs[index].name;
}

/* Ends the simulation with an exit code after the summary line */
void frc_tb_exit(int code) {
#if defined(__cplusplus) && VM_COVERAGE
  /* Write the coverage data here, because exit() skips the write that the
   * generated main() makes after $finish. */
  if (VerilatedContext *context = Verilated::threadContextp())
    context->coveragep()->write();
#endif
  fflush(stdout);
  fflush(stderr);
  exit(code);
}

#ifdef __cplusplus
}
#endif
