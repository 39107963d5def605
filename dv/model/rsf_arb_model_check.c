#include <stdio.h>

#include "rsf_arb_model.h"
#include "rsf_tb_model.h"

enum { DIRECT_VALID, DIRECT_CLS, DIRECT_MCAST, BULK_VALID, BULK_OM, BULK_COUNT0, BULK_COUNT1 };

static int errors;
static const char *scenario;

static void expect(int seen, int expected, const char *what) {
  if (seen == expected) return;
  printf("arb model check %s: %s is %d, expected %d\n", scenario, what, seen, expected);
  errors++;
}

static void expect_plan(int im, int direct, int bulk_om, int count0, int count1) {
  if (direct == 0 && bulk_om < 0) {
    expect(arb_model_plan(im, DIRECT_VALID), -1, "empty plan");
    return;
  }
  expect(arb_model_plan(im, DIRECT_VALID), direct, "direct_valid");
  expect(arb_model_plan(im, BULK_VALID), bulk_om >= 0, "bulk_valid");
  if (bulk_om < 0) return;
  expect(arb_model_plan(im, BULK_OM), bulk_om, "bulk_om");
  expect(arb_model_plan(im, BULK_COUNT0), count0, "bulk_count[0]");
  expect(arb_model_plan(im, BULK_COUNT1), count1, "bulk_count[1]");
}

static void run_slots(int slots) {
  while (slots-- > 0) arb_model_slot();
}

/* SCENARIOS */

/* One queue of 8 cells in threshold mode: one direct cell and a bulk of y = 7
 * for slot 5, planned in slot 2, pointers one beyond the partner. */
static void single_bulk(void) {
  scenario = "single bulk";
  arb_model_init(8, 7);
  arb_model_enqueue(0, 6, 8);

  arb_model_slot();
  expect(arb_model_pv(0, 6), 0, "PV(0,3,0) after slot 0");
  expect(arb_model_grant_ptr(3), 1, "grant pointer of OM 3");
  expect(arb_model_accept_ptr(0), 0, "accept pointer before the confirm");
  expect(arb_model_plan(0, DIRECT_VALID), -1, "plan in slot 0");

  arb_model_slot();
  expect(arb_model_accept_ptr(0), 4, "accept pointer after the confirm");

  arb_model_slot();
  expect_plan(0, 1 << 3, 3, 7, 0);

  arb_model_slot();
  expect_plan(0, 0, -1, 0, 0);
}

/* Seven cells after the fill leave six, one short of y = 7, so there is no
 * request until more cells arrive. */
static void threshold_wait(void) {
  scenario = "threshold wait";
  arb_model_init(8, 7);
  arb_model_enqueue(2, 0, 7);
  arb_model_slot();
  expect(arb_model_pv(2, 0), 6, "PV after fill");
  expect(arb_model_grant_ptr(0), 0, "grant pointer without a match");

  arb_model_enqueue(2, 0, 1);
  arb_model_slot();
  expect(arb_model_pv(2, 0), 6, "PV after second fill");

  arb_model_enqueue(2, 0, 2);
  arb_model_slot();
  expect(arb_model_pv(2, 0), 0, "PV after bulk");
  expect_plan(2, 1 << 0, -1, 0, 0);
  run_slots(2);
  expect_plan(2, 1 << 0, 0, 7, 0);
}

/* Iteration 2 for slot 5 and iteration 1 for slot 6 grant the same IM in one
 * cycle. Lane 2 reserves first and lane 1 is declined when the rest falls
 * short of y. */
static void two_lanes(int extra) {
  scenario = extra ? "two lanes, both accepted" : "two lanes, lane 1 declined";
  arb_model_init(8, 7);
  arb_model_set_mode(0, 1);
  arb_model_enqueue(0, 10, 7);
  arb_model_slot();
  expect(arb_model_pv(0, 10), 6, "PV after slot 0");

  arb_model_enqueue(0, 10, 8 + extra);
  arb_model_slot();
  expect(arb_model_pv(0, 10), extra ? 0 : 6, "PV after slot 1");
  expect(arb_model_grant_ptr(5), extra ? 1 : 0, "grant pointer of OM 5");

  arb_model_slot();
  expect(arb_model_accept_ptr(0), extra ? 6 : 0, "accept pointer of IM 0");
  expect_plan(0, 1 << 5, 5, 7, 0);

  arb_model_slot();
  if (extra)
    expect_plan(0, 1 << 5, 5, 7, 0);
  else
    expect_plan(0, 1 << 5, -1, 0, 0);
}

/* Two IMs want OM 1 every slot. The grant pointer alternates between them. */
static void round_robin(void) {
  scenario = "round robin";
  arb_model_init(8, 7);
  arb_model_enqueue(4, 2, 200);
  arb_model_enqueue(6, 2, 200);
  for (int s = 0; s < 6; s++) {
    arb_model_slot();
    expect(arb_model_grant_ptr(1), s % 2 ? 7 : 5, "grant pointer of OM 1");
    expect(arb_model_pv(4, 2), 200 - (s + 1) - 7 * ((s + 2) / 2), "PV(4,1,0)");
    expect(arb_model_pv(6, 2), 200 - (s + 1) - 7 * ((s + 1) / 2), "PV(6,1,0)");
  }
}

/* IM 3 sees grants from OM 2 and OM 6 and takes the one at or after its
 * accept pointer, which then moves. */
static void accept_pointer(void) {
  scenario = "accept pointer";
  arb_model_init(8, 7);
  arb_model_enqueue(3, 4, 30);
  arb_model_enqueue(3, 12, 30);
  arb_model_slot();
  expect(arb_model_pv(3, 4), 22, "PV(3,2,0) after slot 0");
  expect(arb_model_pv(3, 12), 29, "PV(3,6,0) after slot 0");
  arb_model_slot();
  expect(arb_model_accept_ptr(3), 3, "accept pointer after OM 2");
  expect(arb_model_pv(3, 12), 21, "PV(3,6,0) after slot 1");
  arb_model_slot();
  expect(arb_model_accept_ptr(3), 7, "accept pointer after OM 6");
}

/* Eager mode: a full count wins over the pointer order, else the largest
 * count, else the pointer breaks the tie. */
static void eager_grants(void) {
  scenario = "eager full load";
  arb_model_init(8, 7);
  arb_model_set_mode(1, 0);
  arb_model_enqueue(0, 0, 4);
  arb_model_enqueue(1, 0, 9);
  arb_model_enqueue(2, 0, 6);
  arb_model_slot();
  expect(arb_model_grant_ptr(0), 2, "grant pointer after full load");
  expect(arb_model_pv(1, 0), 1, "PV of the full IM");
  expect(arb_model_pv(0, 0), 3, "PV of IM 0");
  run_slots(2);
  expect_plan(1, 1 << 0, 0, 7, 0);

  scenario = "eager largest count";
  arb_model_init(8, 7);
  arb_model_set_mode(1, 0);
  arb_model_enqueue(0, 0, 3);
  arb_model_enqueue(1, 0, 6);
  arb_model_enqueue(2, 0, 5);
  arb_model_slot();
  expect(arb_model_grant_ptr(0), 2, "grant pointer after largest count");
  expect(arb_model_pv(1, 0), 0, "PV of the largest count");
  run_slots(2);
  expect_plan(1, 1 << 0, 0, 5, 0);

  scenario = "eager tie";
  arb_model_init(8, 7);
  arb_model_set_mode(1, 0);
  arb_model_enqueue(5, 0, 3);
  arb_model_enqueue(2, 0, 3);
  arb_model_slot();
  expect(arb_model_grant_ptr(0), 3, "grant pointer after tie");
  arb_model_slot();
  expect(arb_model_grant_ptr(0), 6, "grant pointer after second tie");
}

/* y follows the CM mask of the slot of the fill. */
static void threshold_moves(void) {
  scenario = "threshold moves";
  arb_model_init(8, 7);
  arb_model_set_cm_mask(0x0f);
  arb_model_enqueue(7, 14, 5);
  arb_model_slot();
  expect(arb_model_pv(7, 14), 0, "PV with y = 4");
  run_slots(2);
  expect_plan(7, 1 << 7, 7, 4, 0);

  arb_model_set_cm_mask(0x7f);
  arb_model_enqueue(7, 14, 5);
  arb_model_slot();
  expect(arb_model_pv(7, 14), 4, "PV with y = 7");

  arb_model_set_cm_mask(0x00);
  arb_model_enqueue(7, 14, 20);
  arb_model_slot();
  expect(arb_model_pv(7, 14), 23, "PV with y = 0");
}

/* A direct link out of service: no fill on it, and the pair asks with any
 * backlog for min(PV, y) in threshold mode. */
static void direct_down(void) {
  scenario = "direct down";
  arb_model_init(8, 7);
  arb_model_set_direct_mask(1, 0xff & ~(1 << 2));
  arb_model_enqueue(1, 4, 2);
  arb_model_enqueue(1, 6, 2);
  arb_model_slot();
  expect(arb_model_pv(1, 4), 0, "PV toward OM 2");
  expect(arb_model_pv(1, 6), 1, "PV toward OM 3");
  run_slots(2);
  expect_plan(1, 1 << 3, 2, 2, 0);
}

/* xoff of class 0 moves the fill and the reservation to class 1, and an OM
 * with both classes off gets nothing. */
static void xoff_classes(void) {
  scenario = "xoff class 0";
  arb_model_init(8, 7);
  arb_model_set_xoff(4, 1);
  arb_model_enqueue(0, 8, 10);
  arb_model_enqueue(0, 9, 9);
  arb_model_slot();
  expect(arb_model_pv(0, 8), 10, "class 0 untouched");
  expect(arb_model_pv(0, 9), 1, "class 1 after fill and bulk");
  run_slots(2);
  expect(arb_model_plan(0, DIRECT_CLS), 1 << 4, "direct class");
  expect_plan(0, 1 << 4, 4, 0, 7);

  scenario = "xoff both classes";
  arb_model_init(8, 7);
  arb_model_set_xoff(4, 3);
  arb_model_enqueue(0, 8, 10);
  arb_model_slot();
  expect(arb_model_pv(0, 8), 10, "PV under full xoff");
  expect(arb_model_grant_ptr(4), 0, "grant pointer under full xoff");

  scenario = "class 0 first";
  arb_model_init(8, 7);
  arb_model_enqueue(0, 8, 3);
  arb_model_enqueue(0, 9, 6);
  arb_model_slot();
  expect(arb_model_pv(0, 8), 0, "class 0 reserved first");
  expect(arb_model_pv(0, 9), 1, "class 1 takes the rest");
  run_slots(2);
  expect(arb_model_plan(0, DIRECT_CLS), 0, "direct class");
  expect_plan(0, 1 << 4, 4, 2, 5);
}

/* Credit from a cut read plan goes back to PV and is asked for again. */
static void credit_back(void) {
  scenario = "credit";
  arb_model_init(8, 7);
  arb_model_enqueue(0, 2, 4);
  arb_model_slot();
  arb_model_credit(0, 2, 5);
  expect(arb_model_pv(0, 2), 8, "PV after credit");
  arb_model_slot();
  expect(arb_model_pv(0, 2), 0, "PV after the second bulk");
}

/* Iteration 2 off: an IM left unmatched waits for the next slot. */
static void one_iteration(void) {
  scenario = "one iteration";
  arb_model_init(8, 7);
  arb_model_enqueue(0, 0, 7);
  arb_model_slot();
  arb_model_enqueue(0, 0, 8);
  arb_model_slot();
  expect(arb_model_pv(0, 0), 6, "PV after slot 1");
  run_slots(1);
  expect_plan(0, 1, -1, 0, 0);
  run_slots(1);
  expect_plan(0, 1, 0, 7, 0);
}

int arb_model_check(void) {
  errors = 0;
  single_bulk();
  threshold_wait();
  two_lanes(0);
  two_lanes(1);
  round_robin();
  accept_pointer();
  eager_grants();
  threshold_moves();
  direct_down();
  xoff_classes();
  credit_back();
  one_iteration();
  printf("arb model check: %d errors\n", errors);
  return errors;
}
