#include "rsf_arb_model.h"

#include <string.h>

#define MAX_MODULES 8
#define MAX_CMS 7
#define CLASSES 2
#define QUEUES (MAX_MODULES * CLASSES + CLASSES)
#define LANES 2
#define RING 8
#define PLAN_FIELDS 7

typedef struct {
  int eager;
  int two_iter;
  int cm_mask;
  int direct[MAX_MODULES];  /* OM bits per IM, 1 in service */
  int om_mask;
} settings_t;

typedef struct {
  int om;                   /* -1 when none */
  int count[CLASSES];
} bulk_t;

typedef struct {
  int valid;
  int count;
} request_t;

static struct {
  int modules;
  int cms;
  unsigned slot;

  settings_t next;
  settings_t now;
  settings_t last;          /* settings of the previous slot, for iteration 2 */
  int xoff_next[MAX_MODULES];
  int xoff[MAX_MODULES];

  int pv[MAX_MODULES][QUEUES];
  int accept_ptr[MAX_MODULES];
  int grant_ptr[MAX_MODULES];

  /* per target slot, by slot number modulo RING */
  int fill_cls[RING][MAX_MODULES][MAX_MODULES];
  bulk_t bulk[RING][MAX_MODULES];

  /* accepts of the last slot, committed by their confirm */
  bulk_t accepted[LANES][MAX_MODULES];
  int om_confirmed[MAX_MODULES];  /* OM confirmed on lane 1 in the last slot */

  request_t req[LANES][MAX_MODULES][MAX_MODULES];  /* [lane][im][om] */
  int grant[LANES][MAX_MODULES];                   /* [lane][om] = im or -1 */

  int plan_valid[MAX_MODULES];
  int plan[MAX_MODULES][PLAN_FIELDS];

  int lane_commits[LANES];
  int both_lane_slots;      /* slots with a commit on each lane */
} m;

/* HELPERS */

static int popcount(int value) {
  int total = 0;
  for (; value; value &= value - 1) total++;
  return total;
}

static int min_int(int a, int b) { return a < b ? a : b; }

static int cms_in_service(const settings_t *s) {
  return popcount(s->cm_mask & ((1 << m.cms) - 1));
}

static int class_open(int om, int cls) { return !((m.xoff[om] >> cls) & 1); }

static int eligible(int im, int om) {
  int total = 0;
  for (int c = 0; c < CLASSES; c++)
    if (class_open(om, c)) total += m.pv[im][om * CLASSES + c];
  return total;
}

/* Cells a match of (im, om) would carry on the CMs with this backlog, 0 when
 * the pair may not ask. The same rule decides the request and whether the
 * accept can still be supported. */
static int bulk_size(const settings_t *s, int im, int om, int backlog) {
  int y = cms_in_service(s);
  int direct_up = (s->direct[im] >> om) & 1;

  if (y == 0 || !((s->om_mask >> om) & 1) || backlog < 1) return 0;
  if (s->eager || !direct_up) return min_int(backlog, y);
  return backlog >= y ? y : 0;
}

/* INIT AND SETTINGS */

void arb_model_init(int modules, int cms) {
  memset(&m, 0, sizeof m);
  m.modules = modules;
  m.cms = cms;

  m.next.cm_mask = (1 << cms) - 1;
  m.next.om_mask = (1 << modules) - 1;
  for (int i = 0; i < MAX_MODULES; i++) m.next.direct[i] = (1 << modules) - 1;
  m.now = m.next;
  m.last = m.next;

  for (int r = 0; r < RING; r++)
    for (int i = 0; i < MAX_MODULES; i++) {
      m.bulk[r][i].om = -1;
      for (int j = 0; j < MAX_MODULES; j++) m.fill_cls[r][i][j] = -1;
    }
  for (int l = 0; l < LANES; l++)
    for (int i = 0; i < MAX_MODULES; i++) m.accepted[l][i].om = -1;
}

void arb_model_set_mode(int eager, int two_iter) {
  m.next.eager = eager != 0;
  m.next.two_iter = two_iter != 0;
}

void arb_model_set_cm_mask(int cm_mask) { m.next.cm_mask = cm_mask; }

void arb_model_set_direct_mask(int im, int om_bits) { m.next.direct[im] = om_bits; }

void arb_model_set_om_mask(int om_bits) { m.next.om_mask = om_bits; }

void arb_model_set_xoff(int om, int class_bits) { m.xoff_next[om] = class_bits; }

/* Both reports land at the end of phase 3, after every other update of the
 * slot, so they are added at once. */
void arb_model_enqueue(int im, int queue, int cells) { m.pv[im][queue] += cells; }

void arb_model_credit(int im, int queue, int cells) { m.pv[im][queue] += cells; }

/* PHASE 0 */

static void commit_confirms(int in_lane2[]) {
  unsigned s = m.slot;
  int committed[LANES] = {0, 0};

  for (int i = 0; i < m.modules; i++) {
    bulk_t *first = &m.accepted[0][i];
    bulk_t *second = &m.accepted[1][i];

    in_lane2[i] = first->om < 0;
    if (first->om >= 0) {
      m.bulk[(s + 4) % RING][i] = *first;
      m.accept_ptr[i] = (first->om + 1) % m.modules;
      committed[0]++;
    }
    if (second->om >= 0) {
      m.bulk[(s + 3) % RING][i] = *second;
      committed[1]++;
    }
    first->om = -1;
    second->om = -1;
  }
  for (int l = 0; l < LANES; l++) m.lane_commits[l] += committed[l];
  if (committed[0] && committed[1]) m.both_lane_slots++;
}

static void fill(void) {
  unsigned target = (m.slot + 5) % RING;

  for (int i = 0; i < m.modules; i++) {
    m.bulk[target][i].om = -1;
    for (int j = 0; j < m.modules; j++) {
      m.fill_cls[target][i][j] = -1;
      if (!((m.now.direct[i] >> j) & 1)) continue;
      for (int c = 0; c < CLASSES; c++) {
        int q = j * CLASSES + c;
        if (class_open(j, c) && m.pv[i][q] > 0) {
          m.pv[i][q]--;
          m.fill_cls[target][i][j] = c;
          break;
        }
      }
    }
  }
}

static void make_requests(const int in_lane2[]) {
  for (int i = 0; i < m.modules; i++)
    for (int j = 0; j < m.modules; j++) {
      int backlog = eligible(i, j);
      int first = bulk_size(&m.now, i, j, backlog);
      int second = m.last.two_iter && in_lane2[i] ? bulk_size(&m.last, i, j, backlog) : 0;

      m.req[0][i][j].valid = first > 0;
      m.req[0][i][j].count = first;
      m.req[1][i][j].valid = second > 0;
      m.req[1][i][j].count = second;
    }
}

/* PHASE 1 */

static int grant_pick(int om, int lane, int eager, int y) {
  int best = -1;
  int best_count = -1;

  for (int k = 0; k < m.modules; k++) {
    int i = (m.grant_ptr[om] + k) % m.modules;
    const request_t *r = &m.req[lane][i][om];
    if (!r->valid) continue;
    if (!eager || r->count >= y) return i;
    if (r->count > best_count) {
      best = i;
      best_count = r->count;
    }
  }
  return best;
}

static void make_grants(void) {
  int all_xoff = (1 << CLASSES) - 1;

  for (int j = 0; j < m.modules; j++) {
    int open = m.xoff[j] != all_xoff;

    m.grant[0][j] = -1;
    m.grant[1][j] = -1;
    if (open && ((m.now.om_mask >> j) & 1))
      m.grant[0][j] = grant_pick(j, 0, m.now.eager, cms_in_service(&m.now));
    if (open && m.last.two_iter && !m.om_confirmed[j] && ((m.last.om_mask >> j) & 1))
      m.grant[1][j] = grant_pick(j, 1, m.last.eager, cms_in_service(&m.last));
  }
}

static void hand_out_plan(void) {
  unsigned target = (m.slot + 3) % RING;

  for (int i = 0; i < m.modules; i++) {
    int *p = m.plan[i];
    const bulk_t *b = &m.bulk[target][i];

    memset(p, 0, sizeof m.plan[i]);
    for (int j = 0; j < m.modules; j++) {
      int cls = m.fill_cls[target][i][j];
      if (cls < 0) continue;
      p[0] |= 1 << j;
      p[1] |= cls << j;
    }
    if (b->om >= 0) {
      p[3] = 1;
      p[4] = b->om;
      p[5] = b->count[0];
      p[6] = b->count[1];
    }
    m.plan_valid[i] = p[0] != 0 || p[3] != 0;
  }
}

/* PHASE 2 */

static int accept_pick(int im, int lane, const settings_t *s) {
  for (int k = 0; k < m.modules; k++) {
    int j = (m.accept_ptr[im] + k) % m.modules;
    if (m.grant[lane][j] != im) continue;
    if (bulk_size(s, im, j, eligible(im, j)) > 0) return j;
  }
  return -1;
}

static void reserve(int im, int om, const settings_t *s, bulk_t *out) {
  int cells = bulk_size(s, im, om, eligible(im, om));

  out->om = om;
  for (int c = 0; c < CLASSES; c++) {
    int q = om * CLASSES + c;
    int take = class_open(om, c) ? min_int(m.pv[im][q], cells) : 0;
    out->count[c] = take;
    m.pv[im][q] -= take;
    cells -= take;
  }
}

static void make_accepts(void) {
  for (int i = 0; i < m.modules; i++) {
    int second = accept_pick(i, 1, &m.last);
    if (second >= 0) reserve(i, second, &m.last, &m.accepted[1][i]);

    int first = accept_pick(i, 0, &m.now);
    if (first >= 0) reserve(i, first, &m.now, &m.accepted[0][i]);
  }
}

/* PHASE 3 */

static void make_confirms(void) {
  for (int j = 0; j < m.modules; j++) {
    int i = m.grant[0][j];
    m.om_confirmed[j] = i >= 0 && m.accepted[0][i].om == j;
    if (m.om_confirmed[j]) m.grant_ptr[j] = (i + 1) % m.modules;
  }
}

/* SLOT */

void arb_model_slot(void) {
  int in_lane2[MAX_MODULES];

  m.last = m.now;
  m.now = m.next;
  memcpy(m.xoff, m.xoff_next, sizeof m.xoff);

  commit_confirms(in_lane2);
  fill();
  make_requests(in_lane2);

  make_grants();
  hand_out_plan();

  make_accepts();

  make_confirms();

  m.slot++;
}

/* RESULTS */

int arb_model_plan(int im, int field) {
  if (im < 0 || im >= m.modules || field < 0 || field >= PLAN_FIELDS) return -1;
  return m.plan_valid[im] ? m.plan[im][field] : -1;
}

int arb_model_pv(int im, int queue) { return m.pv[im][queue]; }

int arb_model_accept_ptr(int im) { return m.accept_ptr[im]; }

int arb_model_grant_ptr(int om) { return m.grant_ptr[om]; }

int arb_model_lane_commits(int lane) { return lane >= 0 && lane < LANES ? m.lane_commits[lane] : -1; }

int arb_model_both_lane_slots(void) { return m.both_lane_slots; }
