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

int arb_model_check(void);

void tb_init(int seed, int modules, int ports_per_module);
void tb_set_traffic(int pattern, int bursty, double load, int tc_mask);
void tb_set_class_map(int class_map);
void tb_set_window(int start_slot, int end_slot);
void tb_generate(int slot);
int tb_send_cell(int src, int dest, int tc, int fault);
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
int tb_port_in(int port);
double tb_delay(int which);
void tb_clear_delay(void);

int tb_link_crc(const svBitVecVal *tag, const svBitVecVal *data);

void tb_regs_config(int module_count, int ports);
int tb_reg(int which, int index);
int tb_drop_counter(int index, int *reason, int *unit);

#ifdef __cplusplus
}
#endif

#endif
