// ============================================================================
// frc_regs_header_dpi.c : register header values for the header test
// ============================================================================

#include "frc_regs.h"

typedef struct {
  const char *name;
  unsigned long long value;
} frc_define_t;

// One entry per object-like FRC_ macro of the header, made by run.sh
static const frc_define_t frc_defines[] = {
#include "frc_regs_table.inc"
};

int frc_hdr_count(void);
const char *frc_hdr_name(int index);
long long frc_hdr_value(int index);
int frc_hdr_stat(int index);
int frc_hdr_irq_bit(int irq);

int frc_hdr_count(void) {
  return (int)(sizeof frc_defines / sizeof frc_defines[0]);
}

const char *frc_hdr_name(int index) {
  return frc_defines[index].name;
}

long long frc_hdr_value(int index) {
  return (long long)frc_defines[index].value;
}

// Function-like macros
int frc_hdr_stat(int index) {
  return (int)FRC_REG_STAT(index);
}

int frc_hdr_irq_bit(int irq) {
  return (int)FRC_IRQ_BIT(irq);
}
