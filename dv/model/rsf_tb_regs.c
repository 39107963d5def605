#include "rsf_tb_model.h"

#include "../../include/rsf_regs.h"

/* Register numbers shared with rsf_tb_pkg::reg_e */
enum {
  REG_ID,
  REG_CTRL,
  REG_CLASS_MAP,
  REG_SLOT,
  REG_CM_MASK,
  REG_DIRECT_MASK,
  REG_OM_MASK,
  REG_DIRECT_BIT,
  REG_INGRESS_CELLS,
  REG_EGRESS_CELLS,
  REG_TX_DIRECT_CELLS,
  REG_TX_CM_CELLS,
  REG_IB_FREE_ROWS,
  REG_IB_QUEUED_CELLS,
  REG_IB_RESERVE,
  REG_IB_SHIFT,
  REG_OB_XOFF_ON,
  REG_OB_XOFF_OFF,
  REG_OB_PORT_XOFF_ON,
  REG_IN_STALL_CYCLES,
  REG_IA_LANE0_MATCHES,
  REG_IA_LANE1_MATCHES,
  REG_IA_DECLINED_GRANTS,
  REG_OA_GRANTS,
  REG_OA_CONFIRMS,
  REG_OB_XOFF,
  REG_OB_QUEUED_CELLS,
  REG_OB_PLACEMENT_DROPS,
  REG_EGRESS_LOST,
  REG_EGRESS_STALL_DROPS
};

/* Drop reasons shared with rsf_tb_pkg::drop_e */
enum { DROP_HEADER, DROP_DEST, DROP_FRAMING, DROP_NO_PATH, DROP_LOST, DROP_HOP };

static unsigned modules = 8u;
static unsigned ports_per_module = 8u;

void tb_regs_config(int module_count, int ports) {
  modules = (unsigned)module_count;
  ports_per_module = (unsigned)ports;
}

/* Unit register offsets of the unit sections of the specification */
#define INGRESS_CELLS 0x00u
#define EGRESS_CELLS 0x00u
#define IB_WRITE_DROPS 0x004u
#define IB_PARITY_ERRORS 0x008u
#define IB_FREE_ROWS 0x00Cu
#define IB_QUEUED_CELLS 0x010u
#define TX_DIRECT_CELLS 0x000u
#define TX_CM_CELLS 0x004u
#define TX_ECC_DROPS 0x00Cu
#define INGRESS_HEADER_ERRORS 0x04u
#define INGRESS_DEST_ERRORS 0x08u
#define INGRESS_FRAMING_ERRORS 0x0Cu
#define INGRESS_NO_PATH 0x10u
#define EGRESS_CRC_DROPS 0x04u
#define EGRESS_MISROUTE_DROPS 0x08u
#define EGRESS_LOST 0x0Cu
#define EGRESS_REORDERED 0x10u
#define EGRESS_STALL_DROPS 0x14u

int tb_reg(int which, int index) {
  switch (which) {
    case REG_ID: return (int)RSF_ADDR_GLOBAL(RSF_ID);
    case REG_CTRL: return (int)RSF_ADDR_GLOBAL(RSF_CTRL);
    case REG_CLASS_MAP: return (int)RSF_ADDR_GLOBAL(RSF_CLASS_MAP);
    case REG_SLOT: return (int)RSF_ADDR_GLOBAL(RSF_SLOT);
    case REG_CM_MASK: return (int)RSF_ADDR_FM(RSF_FM_CM_MASK);
    case REG_DIRECT_MASK: return (int)RSF_ADDR_FM(RSF_FM_DIRECT_OFFSET((unsigned)index / 8u));
    case REG_OM_MASK: return (int)RSF_ADDR_FM(RSF_FM_OM_MASK);
    case REG_DIRECT_BIT: return (int)RSF_FM_DIRECT_BIT((unsigned)index / 8u, (unsigned)index % 8u);
    case REG_INGRESS_CELLS:
      return (int)RSF_ADDR_INGRESS((unsigned)index / ports_per_module, (unsigned)index % ports_per_module,
                                   INGRESS_CELLS);
    case REG_EGRESS_CELLS:
      return (int)RSF_ADDR_EGRESS((unsigned)index / ports_per_module, (unsigned)index % ports_per_module,
                                  EGRESS_CELLS);
    case REG_TX_DIRECT_CELLS: return (int)RSF_ADDR_IM((unsigned)index, RSF_IM_UNIT_TX, TX_DIRECT_CELLS);
    case REG_TX_CM_CELLS: return (int)RSF_ADDR_IM((unsigned)index, RSF_IM_UNIT_TX, TX_CM_CELLS);
    case REG_IB_FREE_ROWS: return (int)RSF_ADDR_IM((unsigned)index, RSF_IM_UNIT_IB, IB_FREE_ROWS);
    case REG_IB_QUEUED_CELLS: return (int)RSF_ADDR_IM((unsigned)index, RSF_IM_UNIT_IB, IB_QUEUED_CELLS);
    case REG_IB_RESERVE: return (int)RSF_ADDR_GLOBAL(RSF_IB_RESERVE);
    case REG_IB_SHIFT: return (int)RSF_ADDR_GLOBAL(RSF_IB_SHIFT);
    case REG_OB_XOFF_ON: return (int)RSF_ADDR_GLOBAL(RSF_OB_XOFF_ON);
    case REG_OB_XOFF_OFF: return (int)RSF_ADDR_GLOBAL(RSF_OB_XOFF_OFF);
    case REG_OB_PORT_XOFF_ON: return (int)RSF_ADDR_GLOBAL(RSF_OB_PORT_XOFF_ON);
    case REG_IN_STALL_CYCLES:
      return (int)RSF_ADDR_INGRESS((unsigned)index / ports_per_module, (unsigned)index % ports_per_module,
                                   RSF_IN_STALL_CYCLES);
    case REG_IA_LANE0_MATCHES: return (int)RSF_ADDR_IM((unsigned)index, RSF_IM_UNIT_IA, RSF_IA_LANE0_MATCHES);
    case REG_IA_LANE1_MATCHES: return (int)RSF_ADDR_IM((unsigned)index, RSF_IM_UNIT_IA, RSF_IA_LANE1_MATCHES);
    case REG_IA_DECLINED_GRANTS:
      return (int)RSF_ADDR_IM((unsigned)index, RSF_IM_UNIT_IA, RSF_IA_DECLINED_GRANTS);
    case REG_OA_GRANTS: return (int)RSF_ADDR_OM((unsigned)index, RSF_OM_UNIT_OA, RSF_OA_GRANTS);
    case REG_OA_CONFIRMS: return (int)RSF_ADDR_OM((unsigned)index, RSF_OM_UNIT_OA, RSF_OA_CONFIRMS);
    case REG_OB_XOFF: return (int)RSF_ADDR_OM((unsigned)index, RSF_OM_UNIT_OB, RSF_OB_XOFF);
    case REG_OB_QUEUED_CELLS: return (int)RSF_ADDR_OM((unsigned)index, RSF_OM_UNIT_OB, RSF_OB_QUEUED_CELLS);
    case REG_OB_PLACEMENT_DROPS:
      return (int)RSF_ADDR_OM((unsigned)index, RSF_OM_UNIT_OB, RSF_OB_PLACEMENT_DROPS);
    case REG_EGRESS_LOST:
      return (int)RSF_ADDR_EGRESS((unsigned)index / ports_per_module, (unsigned)index % ports_per_module,
                                  EGRESS_LOST);
    case REG_EGRESS_STALL_DROPS:
      return (int)RSF_ADDR_EGRESS((unsigned)index / ports_per_module, (unsigned)index % ports_per_module,
                                  EGRESS_STALL_DROPS);
    default: return -1;
  }
}

typedef struct {
  unsigned offset;
  int reason;
} port_counter_t;

static const port_counter_t ingress_counters[] = {
    {INGRESS_HEADER_ERRORS, DROP_HEADER},
    {INGRESS_DEST_ERRORS, DROP_DEST},
    {INGRESS_FRAMING_ERRORS, DROP_FRAMING},
    {INGRESS_NO_PATH, DROP_NO_PATH},
};

/* LOST and STALL_DROPS together are the end-to-end loss. CRC, misroute and
 * reorder counts only say where a loss happened. */
static const port_counter_t egress_counters[] = {
    {EGRESS_LOST, DROP_LOST},
    {EGRESS_STALL_DROPS, DROP_LOST},
    {EGRESS_CRC_DROPS, DROP_HOP},
    {EGRESS_MISROUTE_DROPS, DROP_HOP},
    {EGRESS_REORDERED, DROP_HOP},
};

/* Counters of one IM. A write drop or an ECC drop loses an accepted cell
 * before its stamp, so it is counted only here. */
static const port_counter_t im_counters[] = {
    {RSF_UNIT_OFFSET(RSF_IM_UNIT_IB, IB_WRITE_DROPS), DROP_LOST},
    {RSF_UNIT_OFFSET(RSF_IM_UNIT_TX, TX_ECC_DROPS), DROP_LOST},
    {RSF_UNIT_OFFSET(RSF_IM_UNIT_IB, IB_PARITY_ERRORS), DROP_HOP},
};

#define COUNT(table) ((int)(sizeof table / sizeof table[0]))

/* Every counter of a dropped or lost cell, with the reason it is summed under
 * and its port. Returns the address of entry index, or -1 past the last one. */
int tb_drop_counter(int index, int *reason, int *unit) {
  int ports = (int)(modules * ports_per_module);
  int ingress = ports * COUNT(ingress_counters);
  int egress = ports * COUNT(egress_counters);

  if (index < ingress) {
    const port_counter_t *c = &ingress_counters[index % COUNT(ingress_counters)];
    unsigned port = (unsigned)(index / COUNT(ingress_counters));
    *reason = c->reason;
    *unit = (int)port;
    return (int)RSF_ADDR_INGRESS(port / ports_per_module, port % ports_per_module, c->offset);
  }
  index -= ingress;
  if (index < egress) {
    const port_counter_t *c = &egress_counters[index % COUNT(egress_counters)];
    unsigned port = (unsigned)(index / COUNT(egress_counters));
    *reason = c->reason;
    *unit = (int)port;
    return (int)RSF_ADDR_EGRESS(port / ports_per_module, port % ports_per_module, c->offset);
  }
  index -= egress;
  if (index < (int)modules * COUNT(im_counters)) {
    const port_counter_t *c = &im_counters[index % COUNT(im_counters)];
    unsigned im = (unsigned)(index / COUNT(im_counters));
    *reason = c->reason;
    *unit = (int)im;
    return (int)RSF_ADDR(RSF_AREA_IM, im, c->offset);
  }
  return -1;
}

/* ERROR INJECTION */

/* Injection kinds shared with inject_e of the fault tests. Index a and b are
 * as in the target table of the interface: IM and OM, IM and CM, CM and OM,
 * or IM and RAM request. */
enum {
  INJECT_DIRECT,
  INJECT_CM_IN,
  INJECT_CM_OUT,
  INJECT_SETUP,
  INJECT_REQUEST,
  INJECT_GRANT,
  INJECT_ACCEPT,
  INJECT_CONFIRM,
  INJECT_XOFF,
  INJECT_IM_RAM,
  INJECT_OM_RAM,
  INJECT_CM_FAIL,
  INJECT_CM_SILENT,
  INJECT_STOP
};

static const unsigned target_kind[] = {
    RSF_INJ_KIND_DIRECT, RSF_INJ_KIND_CM_IN, RSF_INJ_KIND_CM_OUT, RSF_INJ_KIND_SETUP,
    RSF_INJ_KIND_REQ,    RSF_INJ_KIND_GNT,   RSF_INJ_KIND_ACC,    RSF_INJ_KIND_CNF,
    RSF_INJ_KIND_XOFF,   RSF_INJ_KIND_IM_RAM, RSF_INJ_KIND_OM_RAM,
};

static struct {
  unsigned lane, phase, bit, interval;
} inject_fields = {0u, 0u, RSF_INJ_BIT_DATA_LOW, 1u};

/* Lane, phase, bit and interval of the injections that follow */
void tb_inject_fields(int lane, int phase, int bit, int interval) {
  inject_fields.lane = (unsigned)lane;
  inject_fields.phase = (unsigned)phase;
  inject_fields.bit = (unsigned)bit;
  inject_fields.interval = (unsigned)interval;
}

/* Register writes of one injection, one per step, with -1 after the last.
 * A count below zero repeats until the next write of INJ_COUNT. For the CM
 * modes a nonzero count sets CM a alone and zero clears every CM. */
int tb_inject_addr(int kind, int module, int index, int count, int step, int *data) {
  unsigned a = (unsigned)module;
  unsigned b = (unsigned)index;
  unsigned hits = count < 0 ? RSF_INJ_COUNT_REPEAT : ((unsigned)count & RSF_INJ_COUNT_MASK);

  *data = 0;
  if (kind == INJECT_CM_FAIL || kind == INJECT_CM_SILENT) {
    if (step > 0) return -1;
    *data = count != 0 ? (int)(1u << a) : 0;
    return (int)RSF_ADDR_INJ(kind == INJECT_CM_FAIL ? RSF_INJ_CM_FAIL : RSF_INJ_CM_SILENT);
  }
  if (kind == INJECT_STOP) {
    if (step > 0) return -1;
    return (int)RSF_ADDR_INJ(RSF_INJ_COUNT);
  }
  if (kind < 0 || kind >= COUNT(target_kind)) return -2;

  switch (step) {
    case 0:
      *data = (int)RSF_INJ_TARGET_VALUE(target_kind[kind], a, b, inject_fields.lane, inject_fields.phase,
                                        inject_fields.bit);
      return (int)RSF_ADDR_INJ(RSF_INJ_TARGET);
    case 1:
      *data = (int)(inject_fields.interval & 0xFFFFu);
      return (int)RSF_ADDR_INJ(RSF_INJ_INTERVAL);
    case 2:
      *data = (int)hits;
      return (int)RSF_ADDR_INJ(RSF_INJ_COUNT);
    default: return -1;
  }
}

/* ERROR COUNTERS AND FAULT MANAGER */

/* Register numbers shared with fault_reg_e of the fault tests */
enum {
  FR_INJ_DONE,
  FR_INJ_COUNT,
  FR_CN_INJECTED,           /* index: message kind, 0 request to 4 xoff */
  FR_CN_INJECT_REMAINING,
  FR_CM_FORWARDED,          /* index: CM */
  FR_CM_SETUP_PARITY_DROPS,
  FR_CM_COLLISION_DROPS,
  FR_CM_NO_SETUP_DROPS,
  FR_CM_CHECK_FAILS,
  FR_CM_SETUP_PARITY_ERRORS,
  FR_CM_LINK_ERRORS,        /* index: CM * 16 + input IM */
  FR_OB_WRONG_OM_DROPS,     /* index: OM */
  FR_OB_PLACEMENT_DROPS,
  FR_OB_ECC_CORRECTED,
  FR_OB_ECC_DROPS,
  FR_OB_PARITY_ERRORS,
  FR_OB_XOFF,
  FR_OB_MCAST_LOST,
  FR_OB_CRC_DROPS,          /* index: OM * 16 + input link */
  FR_OB_LINK_ERRORS,
  FR_IB_WRITE_DROPS,        /* index: IM */
  FR_IB_PARITY_ERRORS,
  FR_IB_STATUS,
  FR_IB_QUEUED_CELLS,
  FR_TX_ECC_CORRECTED,
  FR_TX_ECC_DROPS,
  FR_IA_MSG_PARITY_ERRORS,  /* index: IM */
  FR_OA_MSG_PARITY_ERRORS,  /* index: OM */
  FR_EG_CRC_DROPS,          /* index: port */
  FR_EG_MISROUTE_DROPS,
  FR_EG_LOST,
  FR_EG_REORDERED,
  FR_EG_STALL_DROPS,
  FR_CM_MASK,
  FR_CM_ACTIVE,
  FR_CM_TRIPPED,
  FR_DIRECT_MASK,           /* index: IM, the word holding its links */
  FR_DIRECT_ACTIVE,
  FR_DIRECT_TRIPPED,
  FR_DIRECT_BIT,            /* index: IM * 8 + OM */
  FR_OM_MASK,
  FR_OM_ACTIVE,
  FR_ERR_WINDOW,
  FR_ERR_THRESHOLD,
  FR_FIRST_ERROR,
  FR_LOG_COUNT,
  FR_LOG,                   /* index: entry */
  FR_EVENTS,                /* index: event kind */
  FR_RESTART_CM,
  FR_IRQ_STATUS,
  FR_IRQ_ENABLE,
  FR_SLOT,
  FR_OB_XOFF_ON,
  FR_OB_XOFF_OFF,
  FR_OB_PORT_XOFF_ON,
  FR_RESTART_IM,
  FR_RESTART_OM,
  FR_MODULE_RESET,
  FR_IM_EPOCH,
  FR_IM_ACTIVE,
  FR_IB_OM_DROPS,           /* index: IM */
  FR_IB_MC_NO_PATH,
  FR_IN_NO_PATH,            /* index: port */
  FR_IN_CELLS,
  FR_OB_FREE_ROWS           /* index: OM */
};

int tb_fault_reg(int which, int index) {
  unsigned u = (unsigned)index;
  unsigned module = u / ports_per_module;
  unsigned lport = u % ports_per_module;
  switch (which) {
    case FR_INJ_DONE: return (int)RSF_ADDR_INJ(RSF_INJ_DONE);
    case FR_INJ_COUNT: return (int)RSF_ADDR_INJ(RSF_INJ_COUNT);
    case FR_CN_INJECTED: return u <= 4u ? (int)RSF_ADDR_CN(RSF_CN_INJECTED_REQ + 4u * u) : -1;
    case FR_CN_INJECT_REMAINING: return (int)RSF_ADDR_CN(RSF_CN_INJECT_REMAINING);
    case FR_CM_FORWARDED: return (int)RSF_ADDR_CM(u, RSF_CM_CELLS_FORWARDED);
    case FR_CM_SETUP_PARITY_DROPS: return (int)RSF_ADDR_CM(u, RSF_CM_SETUP_PARITY_DROPS);
    case FR_CM_COLLISION_DROPS: return (int)RSF_ADDR_CM(u, RSF_CM_COLLISION_DROPS);
    case FR_CM_NO_SETUP_DROPS: return (int)RSF_ADDR_CM(u, RSF_CM_NO_SETUP_DROPS);
    case FR_CM_CHECK_FAILS: return (int)RSF_ADDR_CM(u, RSF_CM_CHECK_FAILS);
    case FR_CM_SETUP_PARITY_ERRORS: return (int)RSF_ADDR_CM(u, RSF_CM_SETUP_PARITY_ERRORS);
    case FR_CM_LINK_ERRORS: return (int)RSF_ADDR_CM(u / 16u, RSF_CM_LINK_ERRORS(u % 16u));
    case FR_OB_WRONG_OM_DROPS: return (int)RSF_ADDR_OM(u, RSF_OM_UNIT_OB, RSF_OB_WRONG_OM_DROPS);
    case FR_OB_PLACEMENT_DROPS: return (int)RSF_ADDR_OM(u, RSF_OM_UNIT_OB, RSF_OB_PLACEMENT_DROPS);
    case FR_OB_ECC_CORRECTED: return (int)RSF_ADDR_OM(u, RSF_OM_UNIT_OB, RSF_OB_ECC_CORRECTED);
    case FR_OB_ECC_DROPS: return (int)RSF_ADDR_OM(u, RSF_OM_UNIT_OB, RSF_OB_ECC_DROPS);
    case FR_OB_PARITY_ERRORS: return (int)RSF_ADDR_OM(u, RSF_OM_UNIT_OB, RSF_OB_PARITY_ERRORS);
    case FR_OB_XOFF: return (int)RSF_ADDR_OM(u, RSF_OM_UNIT_OB, RSF_OB_XOFF);
    case FR_OB_MCAST_LOST: return (int)RSF_ADDR_OM(u, RSF_OM_UNIT_OB, RSF_OB_MCAST_LOST);
    case FR_OB_CRC_DROPS: return (int)RSF_ADDR_OM(u / 16u, RSF_OM_UNIT_OB, RSF_OB_CRC_DROPS(u % 16u));
    case FR_OB_LINK_ERRORS: return (int)RSF_ADDR_OM(u / 16u, RSF_OM_UNIT_OB, RSF_OB_LINK_ERRORS(u % 16u));
    case FR_IB_WRITE_DROPS: return (int)RSF_ADDR_IM(u, RSF_IM_UNIT_IB, RSF_IB_WRITE_DROPS);
    case FR_IB_PARITY_ERRORS: return (int)RSF_ADDR_IM(u, RSF_IM_UNIT_IB, RSF_IB_PARITY_ERRORS);
    case FR_IB_STATUS: return (int)RSF_ADDR_IM(u, RSF_IM_UNIT_IB, RSF_IB_STATUS);
    case FR_IB_QUEUED_CELLS: return (int)RSF_ADDR_IM(u, RSF_IM_UNIT_IB, RSF_IB_QUEUED_CELLS);
    case FR_TX_ECC_CORRECTED: return (int)RSF_ADDR_IM(u, RSF_IM_UNIT_TX, RSF_TX_ECC_CORRECTED);
    case FR_TX_ECC_DROPS: return (int)RSF_ADDR_IM(u, RSF_IM_UNIT_TX, RSF_TX_ECC_DROPS);
    case FR_IA_MSG_PARITY_ERRORS: return (int)RSF_ADDR_IM(u, RSF_IM_UNIT_IA, RSF_IA_MSG_PARITY_ERRORS);
    case FR_OA_MSG_PARITY_ERRORS: return (int)RSF_ADDR_OM(u, RSF_OM_UNIT_OA, RSF_OA_MSG_PARITY_ERRORS);
    case FR_EG_CRC_DROPS: return (int)RSF_ADDR_EGRESS(module, lport, RSF_EG_CRC_DROPS);
    case FR_EG_MISROUTE_DROPS: return (int)RSF_ADDR_EGRESS(module, lport, RSF_EG_MISROUTE_DROPS);
    case FR_EG_LOST: return (int)RSF_ADDR_EGRESS(module, lport, RSF_EG_LOST);
    case FR_EG_REORDERED: return (int)RSF_ADDR_EGRESS(module, lport, RSF_EG_REORDERED);
    case FR_EG_STALL_DROPS: return (int)RSF_ADDR_EGRESS(module, lport, RSF_EG_STALL_DROPS);
    case FR_CM_MASK: return (int)RSF_ADDR_FM(RSF_FM_CM_MASK);
    case FR_CM_ACTIVE: return (int)RSF_ADDR_FM(RSF_FM_CM_ACTIVE);
    case FR_CM_TRIPPED: return (int)RSF_ADDR_FM(RSF_FM_CM_TRIPPED);
    case FR_DIRECT_MASK: return (int)RSF_ADDR_FM(u < 4u ? RSF_FM_DIRECT_MASK_LO : RSF_FM_DIRECT_MASK_HI);
    case FR_DIRECT_ACTIVE: return (int)RSF_ADDR_FM(u < 4u ? RSF_FM_DIRECT_ACTIVE_LO : RSF_FM_DIRECT_ACTIVE_HI);
    case FR_DIRECT_TRIPPED:
      return (int)RSF_ADDR_FM(u < 4u ? RSF_FM_DIRECT_TRIPPED_LO : RSF_FM_DIRECT_TRIPPED_HI);
    case FR_DIRECT_BIT: return (int)RSF_FM_DIRECT_BIT(u / 8u, u % 8u);
    case FR_OM_MASK: return (int)RSF_ADDR_FM(RSF_FM_OM_MASK);
    case FR_OM_ACTIVE: return (int)RSF_ADDR_FM(RSF_FM_OM_ACTIVE);
    case FR_ERR_WINDOW: return (int)RSF_ADDR_FM(RSF_FM_ERR_WINDOW);
    case FR_ERR_THRESHOLD: return (int)RSF_ADDR_FM(RSF_FM_ERR_THRESHOLD);
    case FR_FIRST_ERROR: return (int)RSF_ADDR_FM(RSF_FM_FIRST_ERROR);
    case FR_LOG_COUNT: return (int)RSF_ADDR_FM(RSF_FM_LOG_COUNT);
    case FR_LOG: return (int)RSF_ADDR_FM(RSF_FM_LOG(u));
    case FR_EVENTS: return (int)RSF_ADDR_FM(RSF_FM_EVENTS(u));
    case FR_RESTART_CM: return (int)RSF_ADDR_FM(RSF_FM_RESTART_CM);
    case FR_IRQ_STATUS: return (int)RSF_ADDR_GLOBAL(RSF_IRQ_STATUS);
    case FR_IRQ_ENABLE: return (int)RSF_ADDR_GLOBAL(RSF_IRQ_ENABLE);
    case FR_SLOT: return (int)RSF_ADDR_GLOBAL(RSF_SLOT);
    case FR_OB_XOFF_ON: return (int)RSF_ADDR_GLOBAL(RSF_OB_XOFF_ON);
    case FR_OB_XOFF_OFF: return (int)RSF_ADDR_GLOBAL(RSF_OB_XOFF_OFF);
    case FR_OB_PORT_XOFF_ON: return (int)RSF_ADDR_GLOBAL(RSF_OB_PORT_XOFF_ON);
    case FR_RESTART_IM: return (int)RSF_ADDR_FM(RSF_FM_RESTART_IM);
    case FR_RESTART_OM: return (int)RSF_ADDR_FM(RSF_FM_RESTART_OM);
    case FR_MODULE_RESET: return (int)RSF_ADDR_FM(RSF_FM_MODULE_RESET);
    case FR_IM_EPOCH: return (int)RSF_ADDR_FM(RSF_FM_IM_EPOCH);
    case FR_IM_ACTIVE: return (int)RSF_ADDR_FM(RSF_FM_IM_ACTIVE);
    case FR_IB_OM_DROPS: return (int)RSF_ADDR_IM(u, RSF_IM_UNIT_IB, RSF_IB_OM_DROPS);
    case FR_IB_MC_NO_PATH: return (int)RSF_ADDR_IM(u, RSF_IM_UNIT_IB, RSF_IB_MC_NO_PATH);
    case FR_IN_NO_PATH: return (int)RSF_ADDR_INGRESS(module, lport, RSF_IN_NO_PATH);
    case FR_IN_CELLS: return (int)RSF_ADDR_INGRESS(module, lport, RSF_IN_CELLS);
    case FR_OB_FREE_ROWS: return (int)RSF_ADDR_OM(u, RSF_OM_UNIT_OB, RSF_OB_FREE_ROWS);
    default: return -1;
  }
}
