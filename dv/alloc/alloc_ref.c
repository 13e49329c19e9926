// Reference model of the router allocator and its link schedulers

#include <string.h>

// Some simulators build DPI sources as C++
#ifdef __cplusplus
extern "C" {
#endif

#define PORTS 5
#define VCS 4
#define BULK_VCS 2
#define PORT_LOCAL 4
#define NONE (-1)

enum { KEY_SPEC, KEY_NONSPEC, KEY_ANCHORED, KEY_CRIT };

enum {
  COUNT_GRANTS,
  COUNT_VC_ALLOCS,
  COUNT_KEY_SPEC,
  COUNT_KEY_NONSPEC,
  COUNT_KEY_ANCHORED,
  COUNT_KEY_CRIT,
  COUNT_ANCHOR_SET,
  COUNT_RELEASE_TAIL,
  COUNT_RELEASE_TIMEOUT,
  COUNT_RELEASE_DISABLE,
  COUNT_UP_ANCHOR,
  COUNT_ERRORS,
  COUNT_LAST
};

typedef struct {
  int input_ptr[PORTS][2];
  int va_ptr[PORTS][VCS];
  int crit_ptr[PORTS];
  int last_vc[PORTS];
  int anchor[PORTS];
  int last_anchor[PORTS];
  int stall[PORTS];
  int blocked[PORTS][VCS];
  int up_anchor[PORTS][VCS];
  int head_sent[PORTS][VCS];
} ref_state_t;

static ref_state_t now;
static ref_state_t next;
static long long counts[COUNT_LAST];
static long long pending[COUNT_LAST];

// Bit helpers for the packed [port][vc] vectors
static int bit(unsigned mask, int port, int vc) { return (mask >> (port * VCS + vc)) & 1; }

static int field3(unsigned long long word, int index) { return (int)((word >> (3 * index)) & 7); }

static int is_crit(int vc) { return (vc & 1) == 0; }

static int bulk_index(int vc) { return vc >> 1; }

// First eligible index after ptr, searching upwards with wrap
static int round_robin(int ptr, int size, const int *eligible) {
  for (int step = 1; step <= size; step++) {
    int index = (ptr + step) % size;
    if (eligible[index]) return index;
  }
  return NONE;
}

void alloc_ref_reset(void) {
  memset(&now, 0, sizeof now);
  for (int p = 0; p < PORTS; p++) {
    now.input_ptr[p][0] = 1;
    now.input_ptr[p][1] = 1;
    for (int v = 0; v < VCS; v++) now.va_ptr[p][v] = PORTS - 1;
    now.crit_ptr[p] = 1;
    now.last_vc[p] = VCS - 1;
    now.anchor[p] = NONE;
    now.last_anchor[p] = 3;
  }
  next = now;
  memset(pending, 0, sizeof pending);
}

// Anchor in force at port p in this cycle: the registered one, or else the candidate that
// registered state alone makes, the one after LastAnchor if both qualify. -1 for none.
int alloc_ref_in_force(int p, unsigned down_anchor_req, unsigned anchor_en, unsigned vc_owned) {
  int eligible[BULK_VCS];
  if (now.anchor[p] != NONE) return now.anchor[p];
  for (int b = 0; b < BULK_VCS; b++) {
    int v = 2 * b + 1;
    int downstream = p == PORT_LOCAL || ((down_anchor_req >> (p * BULK_VCS + b)) & 1);
    eligible[b] = ((anchor_en >> p) & 1) && bit(vc_owned, p, v) && now.head_sent[p][v] &&
                  !now.blocked[p][v] && downstream;
  }
  int chosen = round_robin(bulk_index(now.last_anchor[p]), BULK_VCS, eligible);
  return chosen == NONE ? NONE : 2 * chosen + 1;
}

// Expected outputs of one cycle. The next state is kept until commit.
// Returns 0, or 1 when the inputs break an invariant the model relies on.
int alloc_ref_eval(unsigned in_valid, unsigned in_head, unsigned in_tail, unsigned in_active,
                   unsigned in_tail_held, unsigned long long in_route, unsigned credit_avail,
                   unsigned vc_free, unsigned vc_owned, unsigned long long vc_owner,
                   unsigned down_anchor_req, unsigned anchor_en, unsigned anchor_timeout,
                   unsigned *vc_alloc_grant, unsigned *sw_grant_valid, unsigned *sw_grant_vc,
                   unsigned *out_vc_alloc, unsigned long long *out_vc_alloc_in, unsigned *out_grant_valid,
                   unsigned *out_grant_vc, unsigned *out_grant_in, unsigned *out_grant_head,
                   unsigned *out_grant_tail, unsigned *up_anchor_req) {
  int route[PORTS][VCS];
  int nonspec[PORTS][VCS];
  int spec[PORTS][VCS];
  int key[PORTS][VCS];
  int va_winner[PORTS][VCS];
  int pick[PORTS];
  int cand[PORTS][VCS];
  int grant_vc[PORTS];
  int grant_key[PORTS];
  int in_force[PORTS];
  int error = 0;

  next = now;
  memset(pending, 0, sizeof pending);
  *vc_alloc_grant = 0;
  *sw_grant_valid = 0;
  *sw_grant_vc = 0;
  *out_vc_alloc = 0;
  *out_vc_alloc_in = 0;
  *out_grant_valid = 0;
  *out_grant_vc = 0;
  *out_grant_in = 0;
  *out_grant_head = 0;
  *out_grant_tail = 0;
  *up_anchor_req = 0;

  for (int p = 0; p < PORTS; p++) in_force[p] = alloc_ref_in_force(p, down_anchor_req, anchor_en, vc_owned);

  // Requests and keys
  for (int i = 0; i < PORTS; i++) {
    for (int v = 0; v < VCS; v++) {
      int p = field3(in_route, i * VCS + v);
      route[i][v] = p;
      nonspec[i][v] = 0;
      spec[i][v] = 0;
      key[i][v] = NONE;
      if (!bit(in_valid, i, v) || p >= PORTS) continue;
      if (bit(in_active, i, v)) {
        nonspec[i][v] = bit(credit_avail, p, v);
      } else {
        spec[i][v] = bit(in_head, i, v) && bit(vc_free, p, v);
      }
      if (!nonspec[i][v] && !spec[i][v]) continue;
      if (is_crit(v))
        key[i][v] = KEY_CRIT;
      else if (in_force[p] == v && bit(in_active, i, v))
        key[i][v] = KEY_ANCHORED;
      else if (nonspec[i][v])
        key[i][v] = KEY_NONSPEC;
      else
        key[i][v] = KEY_SPEC;
    }
  }

  // VC allocation, one arbiter per output VC over the input ports
  for (int p = 0; p < PORTS; p++) {
    for (int v = 0; v < VCS; v++) {
      int eligible[PORTS];
      for (int i = 0; i < PORTS; i++) eligible[i] = spec[i][v] && route[i][v] == p;
      int winner = round_robin(now.va_ptr[p][v], PORTS, eligible);
      va_winner[p][v] = winner;
      if (winner == NONE) continue;
      next.va_ptr[p][v] = winner;
      *vc_alloc_grant |= 1u << (winner * VCS + v);
      *out_vc_alloc |= 1u << (p * VCS + v);
      *out_vc_alloc_in |= (unsigned long long)winner << (3 * (p * VCS + v));
      pending[COUNT_VC_ALLOCS]++;
    }
  }

  // Input stage, highest key first and round robin among equal keys
  for (int i = 0; i < PORTS; i++) {
    int best = NONE;
    int eligible[VCS];
    for (int v = 0; v < VCS; v++)
      if (key[i][v] > best) best = key[i][v];
    // One pointer per class over its two VCs, index 1 being VC 2 or VC 3
    int bulk = best != KEY_CRIT;
    int pair[2];
    for (int v = 0; v < VCS; v++) eligible[v] = best != NONE && key[i][v] == best;
    pair[0] = eligible[bulk];
    pair[1] = eligible[2 + bulk];
    int index = best == NONE ? NONE : round_robin(now.input_ptr[i][bulk], 2, pair);
    // A non-speculative bulk body flit of the VC granted last keeps the input. Anchored
    // requests have no such exception and go by round robin.
    if (bulk && best == KEY_NONSPEC && pair[now.input_ptr[i][1]] &&
        !bit(in_head, i, 2 * now.input_ptr[i][1] + 1))
      index = now.input_ptr[i][1];
    pick[i] = index == NONE ? NONE : 2 * index + bulk;
  }

  // Output stage candidates, at most one per output VC
  for (int p = 0; p < PORTS; p++)
    for (int v = 0; v < VCS; v++) cand[p][v] = NONE;
  for (int i = 0; i < PORTS; i++) {
    int v = pick[i];
    if (v == NONE) continue;
    int p = route[i][v];
    if (spec[i][v] && va_winner[p][v] != i) continue;
    if (cand[p][v] != NONE) error = 1;
    cand[p][v] = i;
  }

  // Link schedulers
  for (int p = 0; p < PORTS; p++) {
    int crit_eligible[2] = {cand[p][0] != NONE, cand[p][2] != NONE};
    int any_eligible[VCS];
    int chosen = NONE;
    int crit_index = round_robin(now.crit_ptr[p], 2, crit_eligible);

    for (int v = 0; v < VCS; v++) any_eligible[v] = cand[p][v] != NONE;
    if (crit_index != NONE) {
      chosen = 2 * crit_index;
      next.crit_ptr[p] = crit_index;
    } else if (in_force[p] != NONE && cand[p][in_force[p]] != NONE) {
      chosen = in_force[p];
    } else {
      // Body flits of packets in progress before new heads
      int body_eligible[VCS];
      int any_body = 0;
      for (int v = 0; v < VCS; v++) {
        body_eligible[v] = cand[p][v] != NONE && !bit(in_head, cand[p][v], v);
        any_body |= body_eligible[v];
      }
      chosen = round_robin(now.last_vc[p], VCS, any_body ? body_eligible : any_eligible);
      if (chosen != NONE) next.last_vc[p] = chosen;
    }
    grant_vc[p] = chosen;
    grant_key[p] = NONE;
    if (chosen == NONE) continue;

    int i = cand[p][chosen];
    grant_key[p] = key[i][chosen];
    next.input_ptr[i][chosen & 1] = chosen >> 1;
    *sw_grant_valid |= 1u << i;
    *sw_grant_vc |= (unsigned)chosen << (2 * i);
    *out_grant_valid |= 1u << p;
    *out_grant_vc |= (unsigned)chosen << (2 * p);
    *out_grant_in |= (unsigned)i << (3 * p);
    *out_grant_head |= (unsigned)bit(in_head, i, chosen) << p;
    *out_grant_tail |= (unsigned)bit(in_tail, i, chosen) << p;
    pending[COUNT_GRANTS]++;
    pending[COUNT_KEY_SPEC + grant_key[p]]++;

    // Head and tail tracking of the owning packet
    if (bit(in_tail, i, chosen)) {
      next.head_sent[p][chosen] = 0;
      next.blocked[p][chosen] = 0;
    } else if (bit(in_head, i, chosen)) {
      next.head_sent[p][chosen] = 1;
    }
  }

  // Anchor state
  for (int p = 0; p < PORTS; p++) {
    int enabled = (anchor_en >> p) & 1;
    int anchored = now.anchor[p];

    if (anchored == NONE) {
      int eligible[BULK_VCS];
      for (int b = 0; b < BULK_VCS; b++) {
        int v = 2 * b + 1;
        int candidate_is_tail = cand[p][v] != NONE && bit(in_tail, cand[p][v], v);
        int downstream = p == PORT_LOCAL || ((down_anchor_req >> (p * BULK_VCS + b)) & 1);
        // On the last hop also a head granted in this cycle
        int head_now = p == PORT_LOCAL && grant_vc[p] == v && bit(in_head, cand[p][v], v);
        eligible[b] = enabled && !now.blocked[p][v] && !candidate_is_tail &&
                      ((bit(vc_owned, p, v) && now.head_sent[p][v] && downstream) || head_now);
      }
      int chosen = round_robin(bulk_index(now.last_anchor[p]), BULK_VCS, eligible);
      if (chosen != NONE) {
        next.anchor[p] = 2 * chosen + 1;
        next.last_anchor[p] = 2 * chosen + 1;
        next.stall[p] = 0;
        pending[COUNT_ANCHOR_SET]++;
      }
    } else {
      int owner = field3(vc_owner, p * VCS + anchored);
      int flit = owner < PORTS && bit(in_valid, owner, anchored);
      int stalled = !flit || !bit(credit_avail, p, anchored);
      int limit = anchor_timeout == 0 ? 1 : (int)anchor_timeout;
      int count = stalled ? now.stall[p] + 1 : 0;
      int tail_sent = grant_vc[p] == anchored && bit(in_tail, cand[p][anchored], anchored);
      int timed_out = stalled && count >= limit;

      if (count > 255) count = 255;
      next.stall[p] = count;
      if (timed_out) next.blocked[p][anchored] = 1;
      if (tail_sent || timed_out || !enabled) {
        next.anchor[p] = NONE;
        next.stall[p] = 0;
        if (tail_sent)
          pending[COUNT_RELEASE_TAIL]++;
        else if (timed_out)
          pending[COUNT_RELEASE_TIMEOUT]++;
        else
          pending[COUNT_RELEASE_DISABLE]++;
      }
    }

    // Upstream request, registered
    for (int b = 0; b < BULK_VCS; b++) {
      int v = 2 * b + 1;
      // The input VC that takes the output VC in this cycle, if it is allocated now
      int owner = va_winner[p][v] != NONE ? va_winner[p][v] : field3(vc_owner, p * VCS + v);
      int held = owner < PORTS && bit(in_tail_held, owner, v);
      next.up_anchor[p][v] = next.anchor[p] == v && !held;
    }
  }

  // Upstream requests go out on the input port that owns the output VC
  for (int p = 0; p < PORTS; p++) {
    for (int b = 0; b < BULK_VCS; b++) {
      int v = 2 * b + 1;
      if (!now.up_anchor[p][v]) continue;
      int owner = field3(vc_owner, p * VCS + v);
      if (owner >= PORTS) {
        error = 1;
        continue;
      }
      *up_anchor_req |= 1u << (owner * BULK_VCS + b);
      pending[COUNT_UP_ANCHOR]++;
    }
  }

  if (error) pending[COUNT_ERRORS]++;
  return error;
}

void alloc_ref_commit(void) {
  now = next;
  for (int c = 0; c < COUNT_LAST; c++) counts[c] += pending[c];
  memset(pending, 0, sizeof pending);
}

// Anchored VC of a port as it stands this cycle, or -1
int alloc_ref_anchor(int port) { return port >= 0 && port < PORTS ? now.anchor[port] : NONE; }

long long alloc_ref_count(int which) { return which >= 0 && which < COUNT_LAST ? counts[which] : 0; }

#ifdef __cplusplus
}
#endif
