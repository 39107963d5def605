#ifndef RSF_TB_MODEL_H
#define RSF_TB_MODEL_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Faults a test can put on a cell at ingress. */
enum {
  TB_FAULT_NONE,
  TB_FAULT_VERSION,
  TB_FAULT_RESERVED,
  TB_FAULT_RESERVED_HIGH,
  TB_FAULT_CHECK,
  TB_FAULT_DEST,
  TB_FAULT_EARLY_LAST,
  TB_FAULT_NO_LAST,
  TB_FAULT_SWALLOWED,  /* good cell eaten by the framing recovery of the cell before it */
  TB_FAULTS
};

enum {
  TB_GENERATED,
  TB_ACCEPTED,
  TB_DELIVERED,
  TB_LOST,
  TB_EXPECTED_DROPS,
  TB_WINDOW_OFFERED,
  TB_WINDOW_DELIVERED,
  TB_DELAY_CELLS
};

enum { TB_DELAY_MEAN, TB_DELAY_SHADOW_MEAN, TB_DELAY_MIN, TB_DELAY_MAX };

/* Multicast counts of tb_mc_count */
enum {
  TB_MC_CELLS,
  TB_MC_COPIES_EXPECTED,
  TB_MC_COPIES_DELIVERED,
  TB_MC_COPIES_LOST,
  TB_MC_COPIES_REMOVED,   /* toward an OM whose direct link left service after the lookup */
  TB_MC_NO_PATH_CELLS,    /* empty map after the paths out of service were removed */
  TB_MC_CELLS_PENDING,
  TB_MC_OM_COPIES_REMOVED, /* removed copies by OM, as the input buffer counts them */
  TB_MC_OM_CELLS           /* accepted cells times the OMs of their map, as the OMs write them */
};

int arb_model_check(void);

void tb_init(int seed, int modules, int ports_per_module);
void tb_set_traffic(int pattern, int bursty, double load, int tc_mask);
void tb_set_class_map(int class_map);
void tb_set_window(int start_slot, int end_slot);
void tb_set_recovery(int start_slot, int length, int count);
int tb_recovery_offered(int window);
int tb_recovery_delivered(int window, int allowance, int ideal);
void tb_generate(int slot);
int tb_send_cell(int src, int dest, int tc, int fault);
int tb_send_mcast(int src, int group, int tc);

void tb_mc_set_traffic(double fraction, int group_first, int group_count);
void tb_mc_set_map(int group, int low, int high);
void tb_mc_random_map(int group, int fanout, int om);
int tb_mc_map_word(int group, int word);
void tb_mc_set_direct(int im, int om, int up);
void tb_mc_set_om(int om, int up);
void tb_mc_hold_group(int group);
int tb_mc_front_group(int port);
int tb_mc_group_pending(int group);
int tb_mc_line_cells(int group);
int tb_mc_count(int which);
int tb_mc_pending(int id, int word);
int tb_mc_looked_up(int id, int word);
int tb_cell_in_flight(int id);
int tb_random(int n);

int tb_line_backlog(int port);
int tb_source_beats(int port);
int tb_source_beat(int port, int beat, svBitVecVal *data, svBit *last);
void tb_source_done(int port, long long cycle);
void tb_flush_lines(void);

void tb_sink_cell(int port, const svBitVecVal *data, int tuser, long long first_cycle);
int tb_close_flows(void);
void tb_restart(void);

int tb_errors(void);
int tb_count(int which);
int tb_fault_sent(int fault);
int tb_port_out(int port);
int tb_port_lost(int port);
int tb_port_in(int port);
double tb_delay(int which);
void tb_clear_delay(void);

double tb_class_busy_model(int modules, int ports, int y, int xoff_on, int xoff_off, double rate0, double rate1,
                           int class1_queue, int ib_cells, int ib_reserve, int ib_shift, int warm, int slots,
                           int seed);

int tb_link_crc(const svBitVecVal *tag, const svBitVecVal *data);

/* Registers of tb_fx_reg; index is a port, an IM, an OM, a CM, OM * 16 + link
 * or a log entry, as the name says. */
enum {
  TB_REG_MC_LOW,
  TB_REG_MC_HIGH,
  TB_REG_EG_LOST,
  TB_REG_EG_REORDERED,
  TB_REG_EG_CRC_DROPS,
  TB_REG_OB_FREE_ROWS,
  TB_REG_OB_QUEUED_CELLS,
  TB_REG_OB_XOFF,
  TB_REG_OB_ECC_CORRECTED,
  TB_REG_OB_ECC_DROPS,
  TB_REG_OB_PARITY_ERRORS,
  TB_REG_OB_CRC_DROPS,
  TB_REG_OB_LINK_ERRORS,
  TB_REG_TX_ECC_CORRECTED,
  TB_REG_TX_ECC_DROPS,
  TB_REG_IB_PARITY_ERRORS,
  TB_REG_IB_STATUS,
  TB_REG_IA_MSG_PARITY,
  TB_REG_OA_MSG_PARITY,
  TB_REG_CM_FORWARDED,
  TB_REG_IRQ_STATUS,
  TB_REG_IRQ_ENABLE,
  TB_REG_CM_ACTIVE,
  TB_REG_CM_TRIPPED,
  TB_REG_DIRECT_TRIPPED,
  TB_REG_ERR_WINDOW,
  TB_REG_ERR_THRESHOLD,
  TB_REG_FIRST_ERROR,
  TB_REG_LOG_COUNT,
  TB_REG_LOG,
  TB_REG_CM_MASK,
  TB_REG_DIRECT_ACTIVE, /* index IM */
  TB_REG_IB_MC_NO_PATH,
  TB_REG_OB_ROWS_ACCOUNTED,
  TB_REG_OB_MCAST_CELLS,
  TB_REG_OB_MCAST_COPIES,
  TB_REG_OB_MCAST_LOST,
  TB_REG_OB_MCAST_REORDERED,
  TB_REG_OB_MCAST_RESYNCS,
  TB_REG_EG_STALLS,
  TB_REG_EG_STALL_DROPS,
  TB_REG_STALL_SLOTS
};

int tb_fx_reg(int which, int index);

/* Error injection kinds of tb_inject_addr */
enum {
  TB_INJ_CM_LINK,      /* module CM, index input IM: beats on that CM input */
  TB_INJ_DIRECT_LINK,  /* module IM, index OM */
  TB_INJ_CM_SETUP,     /* module CM, index input IM */
  TB_INJ_MSG,          /* module IM * 8 + OM, index message kind 1 to 5 */
  TB_INJ_IM_ECC1,      /* module IM: one bit of the next bank row written */
  TB_INJ_IM_ECC2,      /* module IM: two bits of the next bank row written */
  TB_INJ_OM_ECC1,
  TB_INJ_OM_ECC2,
  TB_INJ_IM_POINTER,
  TB_INJ_OM_POINTER,
  TB_INJ_KINDS
};

void tb_fx_cm_cell(int id, int cm);
void tb_fx_fail_cm(int cm);
int tb_fx_loss(int inside);
int tb_inject_addr(int kind, int module, int index, int count, int step, int *data);

void tb_regs_config(int module_count, int ports);
int tb_reg(int which, int index);
int tb_drop_counter(int index, int *reason, int *unit);
void tb_inject_fields(int lane, int phase, int bit, int interval);
int tb_fault_reg(int which, int index);

#ifdef __cplusplus
}
#endif

#endif
