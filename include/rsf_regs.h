#ifndef RSF_REGS_H
#define RSF_REGS_H

/* ---------------------------------------------------------------- ADDRESS COMPOSITION */
#define RSF_AREA_GLOBAL 0x0u
#define RSF_AREA_FM 0x1u
#define RSF_AREA_CN 0x2u
#define RSF_AREA_IM 0x3u
#define RSF_AREA_OM 0x4u
#define RSF_AREA_CM 0x5u
#define RSF_AREA_MC 0x6u
#define RSF_AREA_INJ 0x7u
#define RSF_AREA_PKT 0x8u /* packet variant only */

#define RSF_ADDR(area, module, offset) \
  ((((area) & 0xFu) << 20) | (((module) & 0xFu) << 16) | ((offset) & 0xFFFFu))

/* Units inside an IM window */
#define RSF_IM_UNIT_IB 0x0u
#define RSF_IM_UNIT_IA 0x1u
#define RSF_IM_UNIT_TX 0x2u
#define RSF_IM_UNIT_PORT 0x3u

/* Units inside an OM window */
#define RSF_OM_UNIT_OB 0x0u
#define RSF_OM_UNIT_OA 0x1u
#define RSF_OM_UNIT_PORT 0x3u

#define RSF_UNIT_OFFSET(unit, offset) ((((unit) & 0xFu) << 12) | ((offset) & 0xFFFu))
#define RSF_PORT_OFFSET(lport, offset) \
  ((0x3u << 12) | (((lport) & 0x7u) << 8) | ((offset) & 0xFFu))

#define RSF_ADDR_GLOBAL(offset) RSF_ADDR(RSF_AREA_GLOBAL, 0u, (offset))
#define RSF_ADDR_FM(offset) RSF_ADDR(RSF_AREA_FM, 0u, (offset))
#define RSF_ADDR_CN(offset) RSF_ADDR(RSF_AREA_CN, 0u, (offset))
#define RSF_ADDR_IM(im, unit, offset) RSF_ADDR(RSF_AREA_IM, (im), RSF_UNIT_OFFSET((unit), (offset)))
#define RSF_ADDR_OM(om, unit, offset) RSF_ADDR(RSF_AREA_OM, (om), RSF_UNIT_OFFSET((unit), (offset)))
#define RSF_ADDR_INGRESS(im, lport, offset) \
  RSF_ADDR(RSF_AREA_IM, (im), RSF_PORT_OFFSET((lport), (offset)))
#define RSF_ADDR_EGRESS(om, lport, offset) \
  RSF_ADDR(RSF_AREA_OM, (om), RSF_PORT_OFFSET((lport), (offset)))
#define RSF_ADDR_CM(cm, offset) RSF_ADDR(RSF_AREA_CM, (cm), (offset))
#define RSF_ADDR_INJ(offset) RSF_ADDR(RSF_AREA_INJ, 0u, (offset))

/* Packet units: module p / n, unit, local port p % n */
#define RSF_PKT_UNIT_SEG 0x0u
#define RSF_PKT_UNIT_REASM 0x1u
#define RSF_ADDR_PKT(module, unit, lport, offset)                                   \
  RSF_ADDR(RSF_AREA_PKT, (module),                                                 \
           ((((unit) & 0xFu) << 12) | (((lport) & 0x7u) << 8) | ((offset) & 0xFFu)))

/* Multicast table: one 64-bit port map per group, written to every IM copy */
#define RSF_MC_WORD_LOW 0u  /* ports 31..0 */
#define RSF_MC_WORD_HIGH 1u /* ports 63..32 */
#define RSF_ADDR_MC(group, word) \
  RSF_ADDR(RSF_AREA_MC, 0u, ((((group) & 0x3FFu) << 3) | (((word) & 0x1u) << 2)))

/* ---------------------------------------------------------------- GLOBAL (AREA 0) */
#define RSF_ID 0x000u
#define RSF_BUILD 0x004u
#define RSF_CTRL 0x010u
#define RSF_CLASS_MAP 0x014u
#define RSF_IB_RESERVE 0x018u
#define RSF_IB_SHIFT 0x01Cu
#define RSF_OB_XOFF_ON 0x020u
#define RSF_OB_XOFF_OFF 0x024u
#define RSF_OB_PORT_XOFF_ON 0x028u
#define RSF_STALL_SLOTS 0x02Cu
#define RSF_SLOT 0x030u
#define RSF_IRQ_STATUS 0x040u
#define RSF_IRQ_ENABLE 0x044u

#define RSF_ID_VALUE 0x52534601u

#define RSF_BUILD_MODULES(value) ((value) & 0xFu)
#define RSF_BUILD_PORTS_PER_MODULE(value) (((value) >> 4) & 0xFu)
#define RSF_BUILD_CMS(value) (((value) >> 8) & 0xFu)
#define RSF_BUILD_CELLS(value) ((((value) >> 16) & 0xFFFu) * 16u)

#define RSF_CTRL_EAGER (1u << 0)
#define RSF_CTRL_TWO_ITER (1u << 1)

#define RSF_THRESHOLD_MASK 0xFFFu
#define RSF_IB_SHIFT_MASK 0xFu
#define RSF_STALL_SLOTS_MASK 0xFFFFu
#define RSF_SLOT_MASK 0xFFFFu

/* Interrupt causes, in IRQ_STATUS and IRQ_ENABLE */
#define RSF_IRQ_LINK_TRIP (1u << 0)
#define RSF_IRQ_FATAL (1u << 1)
#define RSF_IRQ_CAPTURE (1u << 2)
#define RSF_IRQ_LINK_ERROR (1u << 3)
#define RSF_IRQ_ECC_CORRECTED (1u << 4)
#define RSF_IRQ_ECC_UNCORRECTABLE (1u << 5)
#define RSF_IRQ_MESSAGE (1u << 6)
#define RSF_IRQ_RESTART_DONE (1u << 7)
#define RSF_IRQ_ALL 0xFFu

/* ---------------------------------------------------------------- FAULT MANAGER (AREA 1) */
#define RSF_FM_CM_MASK 0x000u
#define RSF_FM_DIRECT_MASK_LO 0x004u /* direct links of IM 0..3, bit im*8+om */
#define RSF_FM_DIRECT_MASK_HI 0x008u /* direct links of IM 4..7, bit (im-4)*8+om */
#define RSF_FM_OM_MASK 0x00Cu
#define RSF_FM_CM_ACTIVE 0x010u
#define RSF_FM_DIRECT_ACTIVE_LO 0x014u
#define RSF_FM_DIRECT_ACTIVE_HI 0x018u
#define RSF_FM_OM_ACTIVE 0x01Cu
#define RSF_FM_ERR_WINDOW 0x020u
#define RSF_FM_ERR_THRESHOLD 0x024u
#define RSF_FM_CM_TRIPPED 0x028u
#define RSF_FM_DIRECT_TRIPPED_LO 0x02Cu
#define RSF_FM_DIRECT_TRIPPED_HI 0x030u
#define RSF_FM_FIRST_ERROR 0x034u
#define RSF_FM_LOG_COUNT 0x038u
#define RSF_FM_LOG(entry) (0x040u + 4u * ((entry) & 0x7u))
#define RSF_FM_LOG_ENTRIES 8u
#define RSF_FM_EVENTS(kind) (0x060u + 4u * ((kind) & 0x7u)) /* kind as RSF_ERR_KIND_*, 0..4 */
#define RSF_FM_RESTART_CM 0x080u /* write 1 starts a restart of that CM, read: restarting */
#define RSF_FM_RESTART_IM 0x084u /* write 1 starts a restart of that IM, read: restarting */
#define RSF_FM_RESTART_OM 0x088u /* write 1 starts a restart of that OM, read: restarting */
#define RSF_FM_MODULE_RESET 0x08Cu /* modules held in their own reset */
#define RSF_FM_IM_EPOCH 0x090u
#define RSF_FM_IM_ACTIVE 0x094u

#define RSF_FM_MODULE_RESET_CM(cm) (1u << ((cm) & 0x7u))
#define RSF_FM_MODULE_RESET_IM(im) (1u << (8u + ((im) & 0x7u)))
#define RSF_FM_MODULE_RESET_OM(om) (1u << (16u + ((om) & 0x7u)))
#define RSF_FM_IM_EPOCH_OF(value, im) (((value) >> (4u * ((im) & 0x7u))) & 0xFu)

#define RSF_FM_DIRECT_OFFSET(im) ((im) < 4u ? RSF_FM_DIRECT_MASK_LO : RSF_FM_DIRECT_MASK_HI)
#define RSF_FM_DIRECT_BIT(im, om) (1u << ((((im) & 0x3u) << 3) | ((om) & 0x7u)))

/* FIRST_ERROR and LOG entries */
#define RSF_ERR_KIND(value) ((value) & 0xFu)
#define RSF_ERR_LINK(value) (((value) >> 4) & 0xFu)
#define RSF_ERR_MODULE(value) (((value) >> 8) & 0x7u)
#define RSF_ERR_UNIT(value) (((value) >> 11) & 0x3u)
#define RSF_ERR_VALID (1u << 15)
#define RSF_ERR_SLOT(value) (((value) >> 16) & 0xFFFFu)

#define RSF_ERR_UNIT_IM 0u
#define RSF_ERR_UNIT_OM 1u
#define RSF_ERR_UNIT_CM 2u

#define RSF_ERR_KIND_LINK 0u
#define RSF_ERR_KIND_ECC_CORRECTED 1u
#define RSF_ERR_KIND_ECC_UNCORRECTABLE 2u
#define RSF_ERR_KIND_FATAL 3u
#define RSF_ERR_KIND_MESSAGE 4u

/* ---------------------------------------------------------------- INPUT BUFFER (IM UNIT 0) */
#define RSF_IB_CELLS_WRITTEN 0x000u
#define RSF_IB_WRITE_DROPS 0x004u
#define RSF_IB_PARITY_ERRORS 0x008u
#define RSF_IB_FREE_ROWS 0x00Cu
#define RSF_IB_QUEUED_CELLS 0x010u
#define RSF_IB_STATUS 0x014u
#define RSF_IB_STATUS_FROZEN (1u << 0)
#define RSF_IB_MC_NO_PATH 0x018u /* multicast copies removed, OM or direct link out of service */
#define RSF_IB_OM_DROPS 0x01Cu   /* cells discarded toward an OM out of service */
#define RSF_IB_PKT_DISCARDS 0x020u /* broken packets freed, packet variant only */

/* ---------------------------------------------------------------- TRANSFER (IM UNIT 2) */
#define RSF_TX_DIRECT_CELLS 0x000u
#define RSF_TX_CM_CELLS 0x004u
#define RSF_TX_ECC_CORRECTED 0x008u
#define RSF_TX_ECC_DROPS 0x00Cu
#define RSF_TX_SYNC_MARKERS 0x010u

/* ---------------------------------------------------------------- INPUT ARBITER (IM UNIT 1) */
#define RSF_IA_LANE0_MATCHES 0x000u
#define RSF_IA_LANE1_MATCHES 0x004u
#define RSF_IA_DECLINED_GRANTS 0x008u
#define RSF_IA_MSG_PARITY_ERRORS 0x00Cu
#define RSF_IA_ACCEPT_PTR 0x010u
#define RSF_IA_PV(queue) (0x100u + 4u * (queue)) /* queue 0..17 */

/* ---------------------------------------------------------------- INGRESS PORT (IM UNIT 3) */
/* Counters: 32 bit, saturating, cleared by a write of any value */
#define RSF_IN_CELLS 0x00u
#define RSF_IN_HEADER_ERRORS 0x04u
#define RSF_IN_DEST_ERRORS 0x08u
#define RSF_IN_FRAMING_ERRORS 0x0Cu
#define RSF_IN_NO_PATH 0x10u
#define RSF_IN_STALL_CYCLES 0x14u

/* ---------------------------------------------------------------- OUTPUT BUFFER (OM UNIT 0) */
#define RSF_OB_CELLS_WRITTEN 0x00u
#define RSF_OB_WRONG_OM_DROPS 0x04u
#define RSF_OB_PLACEMENT_DROPS 0x08u
#define RSF_OB_ECC_CORRECTED 0x0Cu
#define RSF_OB_ECC_DROPS 0x10u
#define RSF_OB_PARITY_ERRORS 0x14u
#define RSF_OB_FREE_ROWS 0x18u
#define RSF_OB_QUEUED_CELLS 0x1Cu
#define RSF_OB_XOFF 0x20u
#define RSF_OB_ROWS_ACCOUNTED 0x24u
#define RSF_OB_TX_CELLS 0x28u
#define RSF_OB_MCAST_CELLS 0x2Cu
#define RSF_OB_MCAST_COPIES 0x30u
#define RSF_OB_MCAST_LOST 0x34u
#define RSF_OB_MCAST_REORDERED 0x38u
#define RSF_OB_MCAST_RESYNCS 0x3Cu
#define RSF_OB_CRC_DROPS(link) (0x40u + 4u * (link))
#define RSF_OB_LINK_ERRORS(link) (0x80u + 4u * (link))
#define RSF_OB_XOFF_CLASS(value) ((value) & 0x3u)
#define RSF_OB_XOFF_FROZEN (1u << 8)
#define RSF_OB_XOFF_RESERVE (1u << 9)

/* ---------------------------------------------------------------- OUTPUT ARBITER (OM UNIT 1) */
#define RSF_OA_GRANTS 0x000u
#define RSF_OA_CONFIRMS 0x004u
#define RSF_OA_MSG_PARITY_ERRORS 0x008u
#define RSF_OA_GRANT_PTR 0x00Cu

/* ---------------------------------------------------------------- EGRESS PORT (OM UNIT 3) */
#define RSF_EG_CELLS 0x00u
#define RSF_EG_CRC_DROPS 0x04u
#define RSF_EG_MISROUTE_DROPS 0x08u
#define RSF_EG_LOST 0x0Cu
#define RSF_EG_REORDERED 0x10u
#define RSF_EG_STALL_DROPS 0x14u
#define RSF_EG_STALLS 0x18u
#define RSF_EG_STATUS 0x1Cu
#define RSF_EG_STATUS_STALLED (1u << 0)

/* ---------------------------------------------------------------- CONTROL NETWORK (AREA 2) */
#define RSF_CN_INJECTED_REQ 0x000u
#define RSF_CN_INJECTED_GNT 0x004u
#define RSF_CN_INJECTED_ACC 0x008u
#define RSF_CN_INJECTED_CNF 0x00Cu
#define RSF_CN_INJECTED_XOFF 0x010u
#define RSF_CN_INJECT_REMAINING 0x014u /* 1 while a message injection waits for its message */

/* ---------------------------------------------------------------- CENTRAL MODULE (AREA 5) */
#define RSF_CM_CELLS_FORWARDED 0x00u
#define RSF_CM_SETUP_PARITY_DROPS 0x04u
#define RSF_CM_COLLISION_DROPS 0x08u
#define RSF_CM_NO_SETUP_DROPS 0x0Cu
#define RSF_CM_CHECK_FAILS 0x10u
#define RSF_CM_FORWARDED_MASKED 0x14u
#define RSF_CM_STATUS 0x18u
#define RSF_CM_SETUP_PARITY_ERRORS 0x1Cu
#define RSF_CM_STATUS_IN_SERVICE (1u << 0)
#define RSF_CM_LINK_ERRORS(im) (0x20u + 4u * (im))

/* ---------------------------------------------------------------- MULTICAST TABLE (AREA 6) */
#define RSF_MC_GROUPS 1024u
#define RSF_MC_CLEAR_CYCLES 1024u /* an access while the table clears waits, then completes */

/* ---------------------------------------------------------------- ERROR INJECTION (AREA 7) */
#define RSF_INJ_TARGET 0x000u
#define RSF_INJ_INTERVAL 0x004u
#define RSF_INJ_COUNT 0x008u
#define RSF_INJ_DONE 0x00Cu
#define RSF_INJ_CM_FAIL 0x010u
#define RSF_INJ_CM_SILENT 0x014u

/* INJ_TARGET fields */
#define RSF_INJ_KIND_NONE 0u
#define RSF_INJ_KIND_DIRECT 1u  /* a: IM, b: OM */
#define RSF_INJ_KIND_CM_IN 2u   /* a: IM, b: CM */
#define RSF_INJ_KIND_CM_OUT 3u  /* a: CM, b: OM */
#define RSF_INJ_KIND_SETUP 4u   /* a: IM, b: CM */
#define RSF_INJ_KIND_REQ 5u     /* a: IM, b: OM, lane */
#define RSF_INJ_KIND_GNT 6u
#define RSF_INJ_KIND_ACC 7u
#define RSF_INJ_KIND_CNF 8u
#define RSF_INJ_KIND_XOFF 9u    /* a: receiving IM, b: sending OM */
#define RSF_INJ_KIND_IM_RAM 10u /* a: IM, b: RSF_INJ_RAM_* */
#define RSF_INJ_KIND_OM_RAM 11u /* a: OM, b: RSF_INJ_RAM_* */

#define RSF_INJ_RAM_ROW_SINGLE 0u
#define RSF_INJ_RAM_ROW_DOUBLE 1u
#define RSF_INJ_RAM_POINTER 2u

#define RSF_INJ_BIT_DATA_LOW 0u  /* data bit 0 */
#define RSF_INJ_BIT_SIDE_LOW 1u  /* side bit 0 */
#define RSF_INJ_BIT_KIND 2u      /* kind bit 0 */
#define RSF_INJ_BIT_DATA_HIGH 3u /* data bit 255 */

#define RSF_INJ_TARGET_VALUE(kind, a, b, lane, phase, bit)                           \
  (((kind) & 0xFu) | (((a) & 0x7u) << 4) | (((b) & 0x7u) << 8) | (((lane) & 0x1u) << 12) | \
   (((phase) & 0x3u) << 16) | (((bit) & 0x3u) << 20))

#define RSF_INJ_COUNT_REPEAT (1u << 31) /* inject until INJ_COUNT is written again */
#define RSF_INJ_COUNT_MASK 0xFFFFu

/* ---------------------------------------------------------------- PACKET SEGMENTER (AREA 8, UNIT 0) */
#define RSF_SEG_PACKETS 0x00u
#define RSF_SEG_HEADER_DROPS 0x04u
#define RSF_SEG_FRAMING_DROPS 0x08u
#define RSF_SEG_SHORT_DROPS 0x0Cu
#define RSF_SEG_LONG_DROPS 0x10u
#define RSF_SEG_ABORT_CELLS 0x14u
#define RSF_SEG_RESTART_DISCARDS 0x18u /* packets cut by an IM restart, kept through it */

/* ---------------------------------------------------------------- PACKET REASSEMBLY (AREA 8, UNIT 1) */
#define RSF_RA_PACKETS 0x00u
#define RSF_RA_MISSING_DISCARDS 0x04u
#define RSF_RA_DUPLICATE_DISCARDS 0x08u
#define RSF_RA_INDEX_DISCARDS 0x0Cu
#define RSF_RA_ERROR_DISCARDS 0x10u
#define RSF_RA_TIMEOUT_DISCARDS 0x14u /* once per packet, late cells not counted */
#define RSF_RA_PARTIAL_DISCARDS 0x18u
#define RSF_RA_ABORTED 0x1Cu
#define RSF_RA_STALL_DISCARDS 0x20u
#define RSF_RA_STALLS 0x24u
#define RSF_RA_STATUS 0x28u
#define RSF_RA_STATUS_STALLED (1u << 0)
#define RSF_RA_STATUS_PARTIAL_SHIFT 16u
#define RSF_RA_STATUS_PARTIAL_MASK 0xFFFu
#define RSF_RA_LOST 0x30u
#define RSF_RA_REORDERED 0x34u
#define RSF_RA_TIMEOUT 0x40u /* units of 16 slots, 0 off, reset 1,024 */
#define RSF_RA_TIMEOUT_MASK 0xFFFFu
#define RSF_RA_PARTIAL_MAX 0x44u /* cells, reset 2kM */
#define RSF_RA_PARTIAL_MAX_MASK 0xFFFu

#endif
