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
  REG_OB_PLACEMENT_DROPS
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
