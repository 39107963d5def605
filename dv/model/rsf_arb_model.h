#ifndef RSF_ARB_MODEL_H
#define RSF_ARB_MODEL_H

/* Slot-accurate model of the input arbiters, output arbiters and control
 * network. The testbench calls the setters with what the RTL sees for slot S,
 * then arb_model_slot() once per slot at phase 0, then reads the results. */

#ifdef __cplusplus
extern "C" {
#endif

/* Clears counters and pointers, as rst_ni does. */
void arb_model_init(int modules, int cms);

/* Settings in force from phase 0 of the next slot. */
void arb_model_set_mode(int eager, int two_iter);
void arb_model_set_cm_mask(int cm_mask);
void arb_model_set_direct_mask(int im, int om_bits);
void arb_model_set_om_mask(int om_bits);
void arb_model_set_xoff(int om, int class_bits);

/* Input buffer reports of phase 3 of the slot before the next one. */
void arb_model_enqueue(int im, int queue, int cells);
void arb_model_credit(int im, int queue, int cells);

/* Runs phases 0 to 3 of the next slot. */
void arb_model_slot(void);

/* Plan handed out in phase 1 of the slot just run, for three slots later.
 * field: 0 direct_valid bits, 1 direct_cls bits, 2 direct_mcast bits,
 * 3 bulk_valid, 4 bulk_om, 5 bulk_count class 0, 6 bulk_count class 1.
 * Returns -1 when no plan was handed out. */
int arb_model_plan(int im, int field);

/* Counters and pointers after the slot just run. */
int arb_model_pv(int im, int queue);
int arb_model_accept_ptr(int im);
int arb_model_grant_ptr(int om);

/* Commits per lane, and slots with commits on both lanes, since init. */
int arb_model_lane_commits(int lane);
int arb_model_both_lane_slots(void);

#ifdef __cplusplus
}
#endif

#endif
