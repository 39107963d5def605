#include "rsf_pkt_model.h"

#include "../../include/rsf_regs.h"

/* Packet units sit in area 8: unit 0 the segmenter, unit 1 the reassembly of each port */
#define PKT_AREA 0x8u
#define PKT_UNIT_SEGMENTER 0x0u
#define PKT_UNIT_REASSEMBLY 0x1u
#define PKT_RA_TIMEOUT_OFFSET 0x40u
#define PKT_RA_PARTIAL_MAX_OFFSET 0x44u
#define PKT_RA_STATUS_OFFSET 0x28u

/* Register numbers shared with reg_e of the packet testbench package */
enum {
  PKT_REG_ID,
  PKT_REG_CLASS_MAP,
  PKT_REG_SLOT,
  PKT_REG_MC_LOW,       /* index: group */
  PKT_REG_MC_HIGH,      /* index: group */
  PKT_REG_INJ_TARGET,
  PKT_REG_INJ_INTERVAL,
  PKT_REG_INJ_COUNT,
  PKT_REG_INJ_DONE,
  PKT_REG_INJ_IM_DOUBLE, /* value of INJ_TARGET for a double-bit row error in IM index */
  PKT_REG_RA_TIMEOUT,    /* index: port */
  PKT_REG_RA_PARTIAL_MAX,
  PKT_REG_RA_STATUS,
  PKT_REG_STALL_SLOTS,
  PKT_REG_TX_ECC_DROPS,  /* index: IM */
  PKT_REG_TX_SYNC_MARKERS, /* index: IM */
  PKT_REG_IB_PKT_DISCARDS, /* index: IM */
  PKT_REG_IB_QUEUED_CELLS, /* index: IM */
  PKT_REG_IB_OM_DROPS,     /* index: IM */
  PKT_REG_IN_NO_PATH,      /* index: port */
  PKT_REG_OB_CRC_DROPS,    /* index: OM * 16 + input link */
  PKT_REG_CM_MASK,
  PKT_REG_CM_ACTIVE,
  PKT_REG_CM_TRIPPED,
  PKT_REG_DIRECT_MASK,     /* index: IM, the register that holds its links */
  PKT_REG_ERR_THRESHOLD,
  PKT_REG_RESTART_CM,
  PKT_REG_RESTART_IM,
  PKT_REG_MODULE_RESET,
  PKT_REG_IM_ACTIVE,
  PKT_REG_INJ_CM_FAIL
};

static int ports_per_module = 8;

void pkt_regs_config(int ports) { ports_per_module = ports; }

static int packet_unit(int port, unsigned unit, unsigned offset) {
  unsigned module = (unsigned)port / (unsigned)ports_per_module;
  unsigned local = (unsigned)port % (unsigned)ports_per_module;
  return (int)RSF_ADDR(PKT_AREA, module, (unit << 12) | (local << 8) | (offset & 0xffu));
}

int pkt_reg(int which, int index) {
  switch (which) {
    case PKT_REG_ID: return (int)RSF_ADDR_GLOBAL(RSF_ID);
    case PKT_REG_CLASS_MAP: return (int)RSF_ADDR_GLOBAL(RSF_CLASS_MAP);
    case PKT_REG_SLOT: return (int)RSF_ADDR_GLOBAL(RSF_SLOT);
    case PKT_REG_MC_LOW: return (int)RSF_ADDR_MC((unsigned)index, 0u);
    case PKT_REG_MC_HIGH: return (int)RSF_ADDR_MC((unsigned)index, 1u);
    case PKT_REG_INJ_TARGET: return (int)RSF_ADDR_INJ(RSF_INJ_TARGET);
    case PKT_REG_INJ_INTERVAL: return (int)RSF_ADDR_INJ(RSF_INJ_INTERVAL);
    case PKT_REG_INJ_COUNT: return (int)RSF_ADDR_INJ(RSF_INJ_COUNT);
    case PKT_REG_INJ_DONE: return (int)RSF_ADDR_INJ(RSF_INJ_DONE);
    case PKT_REG_INJ_IM_DOUBLE:
      return (int)RSF_INJ_TARGET_VALUE(RSF_INJ_KIND_IM_RAM, (unsigned)index, RSF_INJ_RAM_ROW_DOUBLE, 0u, 0u, 0u);
    case PKT_REG_RA_TIMEOUT: return packet_unit(index, PKT_UNIT_REASSEMBLY, PKT_RA_TIMEOUT_OFFSET);
    case PKT_REG_RA_PARTIAL_MAX: return packet_unit(index, PKT_UNIT_REASSEMBLY, PKT_RA_PARTIAL_MAX_OFFSET);
    case PKT_REG_RA_STATUS: return packet_unit(index, PKT_UNIT_REASSEMBLY, PKT_RA_STATUS_OFFSET);
    case PKT_REG_STALL_SLOTS: return (int)RSF_ADDR_GLOBAL(RSF_STALL_SLOTS);
    case PKT_REG_TX_ECC_DROPS: return (int)RSF_ADDR_IM((unsigned)index, RSF_IM_UNIT_TX, RSF_TX_ECC_DROPS);
    case PKT_REG_TX_SYNC_MARKERS: return (int)RSF_ADDR_IM((unsigned)index, RSF_IM_UNIT_TX, RSF_TX_SYNC_MARKERS);
    case PKT_REG_IB_PKT_DISCARDS: return (int)RSF_ADDR_IM((unsigned)index, RSF_IM_UNIT_IB, RSF_IB_PKT_DISCARDS);
    case PKT_REG_IB_QUEUED_CELLS: return (int)RSF_ADDR_IM((unsigned)index, RSF_IM_UNIT_IB, RSF_IB_QUEUED_CELLS);
    case PKT_REG_IB_OM_DROPS: return (int)RSF_ADDR_IM((unsigned)index, RSF_IM_UNIT_IB, RSF_IB_OM_DROPS);
    case PKT_REG_IN_NO_PATH:
      return (int)RSF_ADDR_INGRESS((unsigned)index / (unsigned)ports_per_module,
                                   (unsigned)index % (unsigned)ports_per_module, RSF_IN_NO_PATH);
    case PKT_REG_OB_CRC_DROPS:
      return (int)RSF_ADDR_OM((unsigned)index >> 4, RSF_OM_UNIT_OB, RSF_OB_CRC_DROPS((unsigned)index & 0xfu));
    case PKT_REG_CM_MASK: return (int)RSF_ADDR_FM(RSF_FM_CM_MASK);
    case PKT_REG_CM_ACTIVE: return (int)RSF_ADDR_FM(RSF_FM_CM_ACTIVE);
    case PKT_REG_CM_TRIPPED: return (int)RSF_ADDR_FM(RSF_FM_CM_TRIPPED);
    case PKT_REG_DIRECT_MASK: return (int)RSF_ADDR_FM(RSF_FM_DIRECT_OFFSET((unsigned)index));
    case PKT_REG_ERR_THRESHOLD: return (int)RSF_ADDR_FM(RSF_FM_ERR_THRESHOLD);
    case PKT_REG_RESTART_CM: return (int)RSF_ADDR_FM(RSF_FM_RESTART_CM);
    case PKT_REG_RESTART_IM: return (int)RSF_ADDR_FM(RSF_FM_RESTART_IM);
    case PKT_REG_MODULE_RESET: return (int)RSF_ADDR_FM(RSF_FM_MODULE_RESET);
    case PKT_REG_IM_ACTIVE: return (int)RSF_ADDR_FM(RSF_FM_IM_ACTIVE);
    case PKT_REG_INJ_CM_FAIL: return (int)RSF_ADDR_INJ(RSF_INJ_CM_FAIL);
    default: return -1;
  }
}

/* Counters by register offset / 4: PKT_PORT_* of the segmenter and PKT_RA_* of reassembly */
int pkt_segmenter_counter(int port, int which) { return packet_unit(port, PKT_UNIT_SEGMENTER, 4u * (unsigned)which); }

int pkt_reassembly_counter(int port, int which) { return packet_unit(port, PKT_UNIT_REASSEMBLY, 4u * (unsigned)which); }

/* Fault-manager and output-buffer registers of the parity test, shared with fault_reg_e of
 * the packet tests */
enum {
  PKT_FR_OM_POINTER,        /* value of INJ_TARGET for a pointer parity flip in OM index */
  PKT_FR_OB_PARITY_ERRORS,  /* index: OM */
  PKT_FR_OB_XOFF,           /* index: OM */
  PKT_FR_FIRST_ERROR,
  PKT_FR_LOG_COUNT,
  PKT_FR_LOG,               /* index: entry */
  PKT_FR_EVENTS,            /* index: kind */
  PKT_FR_IRQ_STATUS,
  PKT_FR_RESTART_OM,
  PKT_FR_OM_ACTIVE
};

int pkt_fault_reg(int which, int index) {
  unsigned i = (unsigned)index;
  switch (which) {
    case PKT_FR_OM_POINTER: return (int)RSF_INJ_TARGET_VALUE(RSF_INJ_KIND_OM_RAM, i, RSF_INJ_RAM_POINTER, 0u, 0u, 0u);
    case PKT_FR_OB_PARITY_ERRORS: return (int)RSF_ADDR_OM(i, RSF_OM_UNIT_OB, RSF_OB_PARITY_ERRORS);
    case PKT_FR_OB_XOFF: return (int)RSF_ADDR_OM(i, RSF_OM_UNIT_OB, RSF_OB_XOFF);
    case PKT_FR_FIRST_ERROR: return (int)RSF_ADDR_FM(RSF_FM_FIRST_ERROR);
    case PKT_FR_LOG_COUNT: return (int)RSF_ADDR_FM(RSF_FM_LOG_COUNT);
    case PKT_FR_LOG: return (int)RSF_ADDR_FM(RSF_FM_LOG(i));
    case PKT_FR_EVENTS: return (int)RSF_ADDR_FM(RSF_FM_EVENTS(i));
    case PKT_FR_IRQ_STATUS: return (int)RSF_ADDR_GLOBAL(RSF_IRQ_STATUS);
    case PKT_FR_RESTART_OM: return (int)RSF_ADDR_FM(RSF_FM_RESTART_OM);
    case PKT_FR_OM_ACTIVE: return (int)RSF_ADDR_FM(RSF_FM_OM_ACTIVE);
    default: return -1;
  }
}

/* Output buffer register of one OM by its offset in the buffer's part of the OM window */
int pkt_om_buffer_reg(int om, int offset) { return (int)RSF_ADDR_OM((unsigned)om, RSF_OM_UNIT_OB, (unsigned)offset); }
