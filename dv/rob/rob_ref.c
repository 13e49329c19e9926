// Reorder buffer reference model, called over DPI by gx_rob_tb

#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_IDS 16
#define MAX_LIST 512
#define MAX_BURST_PACKETS 256
#define MAX_WORDS 32

enum { RESP_OKAY, RESP_EXOKAY, RESP_SLVERR, RESP_DECERR };
enum { VERDICT_REFUSE, VERDICT_EITHER, VERDICT_GRANT };
enum { ERRORS_NONE, ERRORS_SOME, ERRORS_ALL };

enum {
  STAT_RD_GRANTS,
  STAT_RD_MUST_GRANT,
  STAT_RD_MUST_REFUSE,
  STAT_RD_EITHER,
  STAT_RD_REFUSED_EXACT,
  STAT_RD_FLOOR_GRANTS,
  STAT_WR_GRANTS,
  STAT_WR_REFUSED,
  STAT_R_BEATS,
  STAT_R_ERROR_BEATS,
  STAT_R_DECERR_BEATS,
  STAT_R_BURSTS,
  STAT_B_RESPONSES,
  STAT_B_ERRORS,
  STAT_MIN_FREE_SLOTS,
  STAT_MIN_FREE_TAGS,
  STAT_GRANT_CHECKS,
  STAT_GRANT_CHECKS_QUEUED,
  STAT_PRIORITY_CHECKS,
  STAT_FAST_GRANTS,
  STAT_AFTER_FAST_CHECKS,
  STAT_LAST
};

typedef struct {
  int id;
  int crit;
  int decerr;
  int first;
  int last;
  int beats;
  int tag;
  int errors;
  int arrived;
  int returned;
  int open;
  int available;
  long long grant_cycle;
  long long arrive_cycle[16];
} read_packet_t;

typedef struct {
  int id;
  int crit;
  int decerr;
  int tag;
  int bresp;
  int arrived;
  long long grant_cycle;
} write_entry_t;

// A read grant waits here until the beats that R presents next are known
typedef struct {
  long long cycle;
  int id;
  int crit;
  int first;
  int last;
  int decerr;
  int beats;
  int tag;
  int tag_holder;
  int serial_limit;
  int free_slots;
  int free_tags;
  int reserved[2];
  int unfinished[2];
  int open_valid[2];
  int open_size[2];
  int open_packets[2][MAX_BURST_PACKETS];
  int collected;
  int beat_serial[8];
  int beat_index[8];
} grant_check_t;

#define MAX_GRANT_CHECKS 4096
static grant_check_t grant_checks[MAX_GRANT_CHECKS];
static int grant_check_count;
static long long grant_checks_dropped;

typedef struct {
  int free_slots_lo;
  int free_slots_hi;
  int free_tags_lo;
  int free_tags_hi;
  int reserved_lo[2];
  int reserved_min[2];
  int unfinished_lo[2];
  int unfinished_min[2];
} bounds_t;

// Configuration
static int slots;
static int read_tags;
static int write_tags;
static int slot_share;
static int read_tag_share;
static int write_tag_share;
static int floor_slots;
static int words;
static int queue_depth;
static uint64_t seed;
static int error_permille;

// Transactions, indexed by serial
static read_packet_t *reads;
static int read_count;
static int read_capacity;
static write_entry_t *writes;
static int write_count;
static int write_capacity;

// Per-ID lists in grant order
static int read_list[MAX_IDS][MAX_LIST];
static int read_list_size[MAX_IDS];
static int write_list[MAX_IDS][MAX_LIST];
static int write_list_size[MAX_IDS];

// Open burst of each class
static int open_valid[2];
static int open_id[2];
static int open_packets[2][MAX_BURST_PACKETS];
static int open_size[2];

// R channel
static uint32_t r_words[MAX_WORDS];
static int r_burst_active;
static int r_burst_id;
static long long r_handshakes[4];
static long long prev_burst_entry;
static long long front_since[MAX_IDS];

static long long stats[STAT_LAST];
static char message[2048];

static int fail(const char *format, ...) {
  va_list args;
  va_start(args, format);
  vsnprintf(message, sizeof message, format, args);
  va_end(args);
  return -1;
}

const char *rob_ref_message(void) { return message; }

static uint64_t mix(uint64_t value) {
  value += 0x9e3779b97f4a7c15ull;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

static uint64_t hash4(uint64_t a, uint64_t b, uint64_t c, uint64_t d) {
  return mix(mix(mix(mix(seed) ^ a) ^ b) ^ c) ^ d;
}

static int max_int(int a, int b) { return a > b ? a : b; }

static int min_int(int a, int b) { return a < b ? a : b; }

static void clear_r_history(void) {
  for (int index = 0; index < 4; index++) r_handshakes[index] = -1000000;
  prev_burst_entry = -1000000;
  for (int id = 0; id < MAX_IDS; id++) front_since[id] = -1000000;
}

// Setup and reset
// Cycle of the last fast grant, to count the checks right after one
static long long fast_grant_cycle = -2;

void rob_ref_init(int slot_count, int read_tag_count, int write_tag_count, int slot_reserve,
                  int read_tag_reserve, int write_tag_reserve, int floor, int data_words,
                  int queue, int seed_value) {
  slots = slot_count;
  read_tags = read_tag_count;
  write_tags = write_tag_count;
  slot_share = slot_reserve;
  read_tag_share = read_tag_reserve;
  write_tag_share = write_tag_reserve;
  floor_slots = floor;
  words = data_words > MAX_WORDS ? MAX_WORDS : data_words;
  queue_depth = queue;
  seed = (uint64_t)(uint32_t)seed_value;
  error_permille = 0;
  memset(stats, 0, sizeof stats);
  stats[STAT_MIN_FREE_SLOTS] = slots;
  stats[STAT_MIN_FREE_TAGS] = read_tags;
  read_count = 0;
  write_count = 0;
  memset(read_list_size, 0, sizeof read_list_size);
  memset(write_list_size, 0, sizeof write_list_size);
  memset(open_valid, 0, sizeof open_valid);
  r_burst_active = 0;
  grant_check_count = 0;
  grant_checks_dropped = 0;
  clear_r_history();
}

void rob_ref_reset(void) {
  grant_checks_dropped += grant_check_count;
  grant_check_count = 0;
  memset(read_list_size, 0, sizeof read_list_size);
  memset(write_list_size, 0, sizeof write_list_size);
  memset(open_valid, 0, sizeof open_valid);
  memset(open_size, 0, sizeof open_size);
  r_burst_active = 0;
  fast_grant_cycle = -2;
  clear_r_history();
}

void rob_ref_set_errors(int permille) { error_permille = permille; }

long long rob_ref_stat(int which) { return which >= 0 && which < STAT_LAST ? stats[which] : -1; }

// Counts with only the handshaken beats returned, and the most that up to
// queue_depth further beats, in the output queue or read in flight, could free
// Beats of each listed packet that could have left beyond those seen on R.
// An ID's later entries cannot move while an earlier one is still missing beats.
static void mark_available(void) {
  for (int id = 0; id < MAX_IDS; id++) {
    int movable = 1;
    for (int index = 0; index < read_list_size[id]; index++) {
      read_packet_t *packet = &reads[read_list[id][index]];
      int present = packet->decerr ? packet->beats : packet->arrived;
      packet->available = movable ? present - packet->returned : 0;
      if (packet->available < packet->beats - packet->returned) movable = 0;
    }
  }
}

static void compute_bounds(bounds_t *out) {
  int slack = queue_depth;
  int closed_slots = 0;
  int closed_tags = 0;
  int extra_slots = 0;
  int finish_costs[MAX_IDS * MAX_LIST];
  int finish_count = 0;
  int open_extra[2] = {0, 0};

  mark_available();
  for (int id = 0; id < MAX_IDS; id++) {
    for (int index = 0; index < read_list_size[id]; index++) {
      read_packet_t *packet = &reads[read_list[id][index]];
      int remaining = packet->beats - packet->returned;
      int available = packet->available;
      if (!packet->decerr) extra_slots += available;
      if (remaining > 0 && available == remaining) finish_costs[finish_count++] = remaining;
      if (packet->open) {
        open_extra[packet->crit] += available;
      } else {
        if (!packet->decerr) closed_slots += remaining;
        if (remaining > 0) closed_tags++;
      }
    }
  }

  // Fewest beats first gives the most tags that could have finished
  for (int i = 1; i < finish_count; i++) {
    int value = finish_costs[i];
    int j = i - 1;
    while (j >= 0 && finish_costs[j] > value) {
      finish_costs[j + 1] = finish_costs[j];
      j--;
    }
    finish_costs[j + 1] = value;
  }
  int budget = slack;
  int finishable = 0;
  for (int i = 0; i < finish_count && finish_costs[i] <= budget; i++) {
    budget -= finish_costs[i];
    finishable++;
  }

  int open_slots = 0;
  int open_tags = 0;
  for (int cls = 0; cls < 2; cls++) {
    int reserved = 0;
    int unfinished = 0;
    if (open_valid[cls]) {
      for (int index = 0; index < open_size[cls]; index++) {
        read_packet_t *packet = &reads[open_packets[cls][index]];
        reserved += packet->beats - packet->returned;
        if (packet->returned < packet->beats) unfinished++;
      }
      open_slots += max_int(floor_slots, reserved);
      open_tags += max_int(1, unfinished);
    }
    out->reserved_lo[cls] = reserved;
    out->reserved_min[cls] = reserved - min_int(slack, open_extra[cls]);
    out->unfinished_lo[cls] = unfinished;
    out->unfinished_min[cls] = max_int(0, unfinished - finishable);
  }

  out->free_slots_lo = slots - closed_slots - open_slots;
  out->free_slots_hi = out->free_slots_lo + min_int(slack, extra_slots);
  out->free_tags_lo = read_tags - closed_tags - open_tags;
  out->free_tags_hi = out->free_tags_lo + finishable;
}

static int slots_needed(int first, int last, int decerr, int beats, int reserved) {
  if (decerr) return 0;
  if (first && last) return beats;
  if (first) return floor_slots;
  return max_int(floor_slots, reserved + beats) - max_int(floor_slots, reserved);
}

static int tags_needed(int first, int decerr, int unfinished) {
  if (decerr || first) return 1;
  return unfinished >= 1 ? 1 : 0;
}

static int need_met(int need, int free_count, int crit, int share) {
  if (need == 0) return 1;
  return crit ? need <= free_count : need <= free_count - share;
}

// Initiator rules, so that a testbench fault is not blamed on the design
static int check_read_request(int id, int crit, int first, int last, int decerr, int beats_m1) {
  if (id < 0 || id >= MAX_IDS) return fail("testbench: read request ID %d out of range", id);
  if (decerr && !(first && last)) return fail("testbench: DECERR entry without first and last");
  if (!decerr && beats_m1 > 15) return fail("testbench: read packet of %d beats", beats_m1 + 1);
  if (beats_m1 < 0 || beats_m1 > 1023) return fail("testbench: beats_m1 %d out of range", beats_m1);
  int id_open = (open_valid[0] && open_id[0] == id) || (open_valid[1] && open_id[1] == id);
  if (first != !id_open) return fail("testbench: first flag %d with ID %d open %d", first, id, id_open);
  if (first && !last && open_valid[crit])
    return fail("testbench: second open burst of class %d", crit);
  if (!first && !(open_valid[crit] && open_id[crit] == id))
    return fail("testbench: continuation of ID %d without an open burst of class %d", id, crit);
  return 0;
}

// Reservation verdict for a request presented in this cycle
static int read_verdict(int crit, int first, int last, int decerr, int beats_m1) {
  bounds_t bounds;
  compute_bounds(&bounds);
  int beats = decerr ? 0 : beats_m1 + 1;
  int slot_need = slots_needed(first, last, decerr, beats, bounds.reserved_lo[crit]);
  int slot_need_min = slots_needed(first, last, decerr, beats, bounds.reserved_min[crit]);
  int tag_need = tags_needed(first, decerr, bounds.unfinished_lo[crit]);
  int tag_need_min = tags_needed(first, decerr, bounds.unfinished_min[crit]);
  if (need_met(slot_need, bounds.free_slots_lo, crit, slot_share) &&
      need_met(tag_need, bounds.free_tags_lo, crit, read_tag_share))
    return VERDICT_GRANT;
  if (!need_met(slot_need_min, bounds.free_slots_hi, crit, slot_share) ||
      !need_met(tag_need_min, bounds.free_tags_hi, crit, read_tag_share))
    return VERDICT_REFUSE;
  return VERDICT_EITHER;
}

int rob_ref_rd_probe(int id, int crit, int first, int last, int decerr, int beats_m1) {
  if (check_read_request(id, crit, first, last, decerr, beats_m1)) return -1;
  return read_verdict(crit, first, last, decerr, beats_m1);
}

void rob_ref_counts(int *free_slots_lo, int *free_slots_hi, int *free_tags_lo, int *free_tags_hi) {
  bounds_t bounds;
  compute_bounds(&bounds);
  *free_slots_lo = bounds.free_slots_lo;
  *free_slots_hi = bounds.free_slots_hi;
  *free_tags_lo = bounds.free_tags_lo;
  *free_tags_hi = bounds.free_tags_hi;
}

int rob_ref_rd_check(long long cycle, int ready, int id, int crit, int first, int last, int decerr,
                     int beats_m1) {
  if (check_read_request(id, crit, first, last, decerr, beats_m1)) return -1;
  // A fast grant of the cycle before is counted like any grant
  if (cycle == fast_grant_cycle + 1) stats[STAT_AFTER_FAST_CHECKS]++;
  int verdict = read_verdict(crit, first, last, decerr, beats_m1);
  stats[verdict == VERDICT_GRANT    ? STAT_RD_MUST_GRANT
        : verdict == VERDICT_REFUSE ? STAT_RD_MUST_REFUSE
                                    : STAT_RD_EITHER]++;
  bounds_t bounds;
  compute_bounds(&bounds);
  if (verdict == VERDICT_REFUSE && ready)
    return fail("cycle %lld: read reservation granted beyond capacity (ID %d crit %d first %d "
                "last %d decerr %d beats_m1 %d; free slots %d to %d, free tags %d to %d, open "
                "burst reserves %d beats and %d tags)",
                cycle, id, crit, first, last, decerr, beats_m1, bounds.free_slots_lo,
                bounds.free_slots_hi, bounds.free_tags_lo, bounds.free_tags_hi,
                bounds.reserved_lo[crit], bounds.unfinished_lo[crit]);
  if (verdict == VERDICT_GRANT && !ready)
    return fail("cycle %lld: read reservation refused with room (ID %d crit %d first %d last %d "
                "decerr %d beats_m1 %d; free slots %d, free tags %d, open burst reserves %d beats "
                "and %d tags)",
                cycle, id, crit, first, last, decerr, beats_m1, bounds.free_slots_lo,
                bounds.free_tags_lo, bounds.reserved_lo[crit], bounds.unfinished_lo[crit]);
  if (verdict == VERDICT_REFUSE) stats[STAT_RD_REFUSED_EXACT]++;
  return 0;
}

static int open_at_grant(const grant_check_t *check, int serial) {
  for (int cls = 0; cls < 2; cls++) {
    if (!check->open_valid[cls]) continue;
    for (int index = 0; index < check->open_size[cls]; index++)
      if (check->open_packets[cls][index] == serial) return cls;
  }
  return -1;
}

static int finish_grant_check(const grant_check_t *check) {
  int free_slots = check->free_slots;
  int free_tags = check->free_tags;
  int reserved[2] = {check->reserved[0], check->reserved[1]};
  int unfinished[2] = {check->unfinished[0], check->unfinished[1]};
  int holder_done = check->tag_holder < 0;

  for (int index = 0; index < check->collected; index++) {
    const read_packet_t *packet = &reads[check->beat_serial[index]];
    int final_beat = check->beat_index[index] == packet->beats - 1;
    int cls = open_at_grant(check, check->beat_serial[index]);
    if (cls >= 0) {
      reserved[cls]--;
      if (final_beat) unfinished[cls]--;
    } else {
      if (!packet->decerr) free_slots++;
      if (final_beat) free_tags++;
    }
    if (final_beat && check->beat_serial[index] == check->tag_holder) holder_done = 1;
  }
  for (int cls = 0; cls < 2; cls++) {
    if (!check->open_valid[cls]) continue;
    free_slots += max_int(floor_slots, check->reserved[cls]) - max_int(floor_slots, reserved[cls]);
    free_tags += max_int(1, check->unfinished[cls]) - max_int(1, unfinished[cls]);
  }

  int crit = check->crit;
  int slot_need = slots_needed(check->first, check->last, check->decerr, check->beats, reserved[crit]);
  int tag_need = tags_needed(check->first, check->decerr, unfinished[crit]);
  if (!need_met(slot_need, free_slots, crit, slot_share) ||
      !need_met(tag_need, free_tags, crit, read_tag_share))
    return fail("cycle %lld: read reservation granted beyond capacity (ID %d crit %d first %d "
                "last %d decerr %d beats %d; with the %d beats that R presented next counted as "
                "returned, %d slots and %d tags were free and %d slots and %d tags needed)",
                check->cycle, check->id, crit, check->first, check->last, check->decerr,
                check->beats, check->collected, free_slots, free_tags, slot_need, tag_need);
  if (!holder_done)
    return fail("cycle %lld: read tag %d granted to ID %d while packet %d (ID %d) still held it",
                check->cycle, check->tag, check->id, check->tag_holder,
                reads[check->tag_holder].id);
  stats[STAT_GRANT_CHECKS]++;
  if (check->tag_holder >= 0 ||
      !need_met(slots_needed(check->first, check->last, check->decerr, check->beats,
                             check->reserved[crit]),
                check->free_slots, crit, slot_share) ||
      !need_met(tags_needed(check->first, check->decerr, check->unfinished[crit]), check->free_tags,
                crit, read_tag_share))
    stats[STAT_GRANT_CHECKS_QUEUED]++;
  return 0;
}

static int start_grant_check(long long cycle, int tag, int id, int crit, int first, int last,
                             int decerr, int beats_m1) {
  if (grant_check_count >= MAX_GRANT_CHECKS) return fail("model: too many grants awaiting R");
  grant_check_t *check = &grant_checks[grant_check_count++];
  bounds_t bounds;
  compute_bounds(&bounds);
  check->cycle = cycle;
  check->id = id;
  check->crit = crit;
  check->first = first;
  check->last = last;
  check->decerr = decerr;
  check->beats = decerr ? 0 : beats_m1 + 1;
  check->tag = tag;
  check->tag_holder = -1;
  check->serial_limit = read_count;
  check->free_slots = bounds.free_slots_lo;
  check->free_tags = bounds.free_tags_lo;
  for (int cls = 0; cls < 2; cls++) {
    check->reserved[cls] = bounds.reserved_lo[cls];
    check->unfinished[cls] = bounds.unfinished_lo[cls];
    check->open_valid[cls] = open_valid[cls];
    check->open_size[cls] = open_valid[cls] ? open_size[cls] : 0;
    for (int index = 0; index < check->open_size[cls]; index++)
      check->open_packets[cls][index] = open_packets[cls][index];
  }
  check->collected = 0;
  for (int other = 0; other < MAX_IDS; other++)
    for (int index = 0; index < read_list_size[other]; index++) {
      read_packet_t *packet = &reads[read_list[other][index]];
      if (packet->tag == tag && packet->returned < packet->beats)
        check->tag_holder = read_list[other][index];
    }
  return 0;
}

// Called for every R beat after the model has accepted it
static int advance_grant_checks(long long cycle, int serial, int beat) {
  const read_packet_t *packet = &reads[serial];
  int kept = 0;
  (void)cycle;
  for (int index = 0; index < grant_check_count; index++) {
    grant_check_t *check = &grant_checks[index];
    int counts = serial < check->serial_limit &&
                 (packet->decerr ? packet->grant_cycle < check->cycle
                                 : packet->arrive_cycle[beat] < check->cycle);
    if (counts) {
      check->beat_serial[check->collected] = serial;
      check->beat_index[check->collected] = beat;
      check->collected++;
    }
    if (!counts || check->collected == queue_depth) {
      if (finish_grant_check(check)) return -1;
      continue;
    }
    if (kept != index) grant_checks[kept] = *check;
    kept++;
  }
  grant_check_count = kept;
  return 0;
}

// At the end of a test, R has presented everything it ever will
int rob_ref_finish(void) {
  for (int index = 0; index < grant_check_count; index++)
    if (finish_grant_check(&grant_checks[index])) return -1;
  grant_check_count = 0;
  return 0;
}

long long rob_ref_grant_checks_dropped(void) { return grant_checks_dropped; }

static int grow(void **array, int *capacity, int count, size_t size) {
  if (count < *capacity) return 0;
  int next = *capacity ? *capacity * 2 : 1024;
  void *grown = realloc(*array, (size_t)next * size);
  if (!grown) return fail("model: out of memory");
  *array = grown;
  *capacity = next;
  return 0;
}

// A granted tag must not belong to a packet that surely still holds it
static int check_read_tag(long long cycle, int tag) {
  if (tag < 0 || tag >= read_tags) return fail("cycle %lld: read tag %d out of range", cycle, tag);
  mark_available();
  for (int id = 0; id < MAX_IDS; id++) {
    for (int index = 0; index < read_list_size[id]; index++) {
      read_packet_t *packet = &reads[read_list[id][index]];
      int remaining = packet->beats - packet->returned;
      if (packet->tag != tag || remaining == 0) continue;
      if (packet->available < remaining || remaining > queue_depth)
        return fail("cycle %lld: read tag %d granted while ID %d still holds it (%d of %d beats "
                    "returned, %d arrived)",
                    cycle, tag, packet->id, packet->returned, packet->beats, packet->arrived);
      packet->tag = -1;
    }
  }
  return 0;
}

int rob_ref_rd_grant(long long cycle, int tag, int id, int crit, int first, int last, int decerr,
                     int beats_m1) {
  if (check_read_request(id, crit, first, last, decerr, beats_m1)) return -1;
  if (start_grant_check(cycle, tag, id, crit, first, last, decerr, beats_m1)) return -1;
  if (check_read_tag(cycle, tag)) return -1;
  if (grow((void **)&reads, &read_capacity, read_count, sizeof *reads)) return -1;
  if (read_list_size[id] >= MAX_LIST) return fail("model: read list of ID %d overflows", id);

  int serial = read_count++;
  read_packet_t *packet = &reads[serial];
  memset(packet, 0, sizeof *packet);
  packet->id = id;
  packet->crit = crit;
  packet->decerr = decerr;
  packet->first = first;
  packet->last = last;
  packet->beats = beats_m1 + 1;
  packet->tag = tag;
  packet->grant_cycle = cycle;
  packet->errors = ERRORS_NONE;
  if (!decerr && (int)(hash4(serial, 0xe1, 0, 0) % 1000) < error_permille)
    packet->errors = (hash4(serial, 0xe2, 0, 0) & 3) ? ERRORS_SOME : ERRORS_ALL;
  read_list[id][read_list_size[id]++] = serial;
  stats[STAT_RD_GRANTS]++;

  // Open bursts
  if (first && !last) {
    open_valid[crit] = 1;
    open_id[crit] = id;
    open_size[crit] = 0;
  }
  if (!first) stats[STAT_RD_FLOOR_GRANTS]++;
  if (open_valid[crit] && open_id[crit] == id) {
    if (open_size[crit] >= MAX_BURST_PACKETS) return fail("model: open burst too long");
    open_packets[crit][open_size[crit]++] = serial;
    packet->open = 1;
    if (last) {
      for (int index = 0; index < open_size[crit]; index++) reads[open_packets[crit][index]].open = 0;
      open_valid[crit] = 0;
    }
  }

  bounds_t bounds;
  compute_bounds(&bounds);
  if (bounds.free_slots_hi < stats[STAT_MIN_FREE_SLOTS])
    stats[STAT_MIN_FREE_SLOTS] = bounds.free_slots_hi;
  if (bounds.free_tags_hi < stats[STAT_MIN_FREE_TAGS]) stats[STAT_MIN_FREE_TAGS] = bounds.free_tags_hi;
  return serial;
}

// A first packet granted on the fast port, checked like any grant
int rob_ref_rd_fast_grant(long long cycle, int tag, int id, int crit, int last, int beats_m1) {
  int serial = rob_ref_rd_grant(cycle, tag, id, crit, 1, last, 0, beats_m1);
  if (serial < 0) return -1;
  fast_grant_cycle = cycle;
  stats[STAT_FAST_GRANTS]++;
  return serial;
}

// Response content
unsigned rob_ref_data_word(int serial, int beat, int word) {
  if (serial < 0 || serial >= read_count || reads[serial].decerr) return 0;
  return (unsigned)(hash4(serial, beat, word, 0xda7a) & 0xffffffffu);
}

int rob_ref_data_resp(int serial, int beat) {
  if (serial < 0 || serial >= read_count) return RESP_OKAY;
  read_packet_t *packet = &reads[serial];
  if (packet->decerr) return RESP_DECERR;
  if (packet->errors == ERRORS_ALL) return RESP_SLVERR;
  if (packet->errors == ERRORS_NONE) return RESP_OKAY;
  uint64_t draw = hash4(serial, beat, 0x5e, 0);
  if (draw % 10 >= 3) return RESP_OKAY;
  return (int)(1 + (draw >> 8) % 3);
}

int rob_ref_bresp(int serial) {
  if (serial < 0 || serial >= write_count) return RESP_OKAY;
  if (writes[serial].decerr) return RESP_DECERR;
  uint64_t draw = hash4(serial, 0xb, 0, 0);
  if ((int)(draw % 1000) >= error_permille) return RESP_OKAY;
  return (draw >> 16) & 1 ? RESP_SLVERR : RESP_DECERR;
}

int rob_ref_rsp_beat(long long cycle, int serial, int beat) {
  if (serial < 0 || serial >= read_count) return fail("testbench: beat of unknown packet %d", serial);
  read_packet_t *packet = &reads[serial];
  if (packet->decerr) return fail("testbench: beat sent for a DECERR entry");
  if (beat != packet->arrived || beat >= packet->beats)
    return fail("testbench: beat %d of packet %d sent out of order", beat, serial);
  if (cycle <= packet->grant_cycle) return fail("testbench: beat sent before its grant");
  packet->arrive_cycle[beat] = cycle;
  packet->arrived++;
  return 0;
}

// A critical burst that was surely ready before the ROB could have chosen
// the next burst must start before a bulk one. Ready means at the front of
// its ID's list with its first beat stored, allowing two cycles for each
// register between the ports and the choice.
static int check_burst_priority(long long cycle, const read_packet_t *started) {
  const long long margin = 2;
  long long start_ready = started->decerr ? started->grant_cycle : started->arrive_cycle[0];
  long long chosen_after = prev_burst_entry > start_ready ? prev_burst_entry : start_ready;
  if (started->crit) return 0;
  stats[STAT_PRIORITY_CHECKS]++;
  for (int id = 0; id < MAX_IDS; id++) {
    if (id == started->id || read_list_size[id] == 0) continue;
    const read_packet_t *waiting = &reads[read_list[id][0]];
    if (!waiting->crit || !waiting->first || waiting->returned > 0) continue;
    if (!waiting->decerr && waiting->arrived == 0) continue;
    long long ready = waiting->decerr ? waiting->grant_cycle : waiting->arrive_cycle[0];
    if (front_since[id] > ready) ready = front_since[id];
    if (waiting->grant_cycle > ready) ready = waiting->grant_cycle;
    if (ready + 2 * margin < chosen_after)
      return fail("cycle %lld: bulk burst of ID %d started on R, chosen after cycle %lld, while a "
                  "critical burst of ID %d was ready from cycle %lld",
                  cycle, started->id, chosen_after, id, ready);
  }
  return 0;
}

// R channel
void rob_ref_r_word(int index, unsigned value) {
  if (index >= 0 && index < MAX_WORDS) r_words[index] = value;
}

int rob_ref_r_beat(long long cycle, int id, int resp, int last) {
  if (r_burst_active && id != r_burst_id)
    return fail("cycle %lld: R beat of ID %d interleaved into the burst of ID %d", cycle, id,
                r_burst_id);
  if (id < 0 || id >= MAX_IDS || read_list_size[id] == 0)
    return fail("cycle %lld: R beat for ID %d, which has no read outstanding", cycle, id);

  int serial = read_list[id][0];
  read_packet_t *packet = &reads[serial];
  int beat = packet->returned;
  if (!packet->decerr && beat >= packet->arrived)
    return fail("cycle %lld: R beat %d of ID %d (tag %d) returned before it arrived", cycle, beat,
                id, packet->tag);

  for (int word = 0; word < words; word++) {
    unsigned expected = rob_ref_data_word(serial, beat, word);
    if (r_words[word] != expected)
      return fail("cycle %lld: RDATA of ID %d, packet beat %d of %d (granted in cycle %lld), "
                  "word %d is %08x, expected %08x",
                  cycle, id, beat, packet->beats, packet->grant_cycle, word, r_words[word],
                  expected);
  }
  int expected_resp = rob_ref_data_resp(serial, beat);
  if (resp != expected_resp)
    return fail("cycle %lld: RRESP of ID %d, packet beat %d of %d is %d, expected %d", cycle, id,
                beat, packet->beats, resp, expected_resp);
  int expected_last = packet->last && beat == packet->beats - 1;
  if (last != expected_last)
    return fail("cycle %lld: RLAST of ID %d, packet beat %d of %d is %d, expected %d", cycle, id,
                beat, packet->beats, last, expected_last);
  if (!r_burst_active && check_burst_priority(cycle, packet)) return -1;

  // The last beat of a burst enters the output queue after it is stored and
  // after the beat three places ahead of it has left the queue
  if (last) {
    long long entry = packet->decerr ? packet->grant_cycle + 1 : packet->arrive_cycle[beat] + 1;
    prev_burst_entry = entry > r_handshakes[2] ? entry : r_handshakes[2];
  }
  memmove(&r_handshakes[1], &r_handshakes[0], 3 * sizeof r_handshakes[0]);
  r_handshakes[0] = cycle;

  packet->returned++;
  if (advance_grant_checks(cycle, serial, beat)) return -1;
  stats[STAT_R_BEATS]++;
  if (resp != RESP_OKAY) stats[STAT_R_ERROR_BEATS]++;
  if (packet->decerr) stats[STAT_R_DECERR_BEATS]++;
  if (packet->returned == packet->beats) {
    memmove(&read_list[id][0], &read_list[id][1], (size_t)(read_list_size[id] - 1) * sizeof(int));
    read_list_size[id]--;
    front_since[id] = cycle;
  }
  r_burst_active = !last;
  r_burst_id = id;
  if (last) stats[STAT_R_BURSTS]++;
  return 0;
}

// Write tags
static int write_verdict(int crit) {
  int live = 0;
  for (int id = 0; id < MAX_IDS; id++) live += write_list_size[id];
  int free_tags = write_tags - live;
  return need_met(1, free_tags, crit, write_tag_share) ? VERDICT_GRANT : VERDICT_REFUSE;
}

int rob_ref_wr_probe(int crit) { return write_verdict(crit); }

int rob_ref_wr_check(long long cycle, int ready, int id, int crit, int decerr) {
  (void)decerr;
  if (id < 0 || id >= MAX_IDS) return fail("testbench: write request ID %d out of range", id);
  int verdict = write_verdict(crit);
  if (verdict == VERDICT_GRANT && !ready)
    return fail("cycle %lld: write tag refused with a tag free (ID %d crit %d)", cycle, id, crit);
  if (verdict == VERDICT_REFUSE && ready)
    return fail("cycle %lld: write tag granted beyond the free tags (ID %d crit %d)", cycle, id,
                crit);
  if (verdict == VERDICT_REFUSE) stats[STAT_WR_REFUSED]++;
  return 0;
}

int rob_ref_wr_grant(long long cycle, int tag, int id, int crit, int decerr) {
  if (tag < 0 || tag >= write_tags) return fail("cycle %lld: write tag %d out of range", cycle, tag);
  for (int other = 0; other < MAX_IDS; other++)
    for (int index = 0; index < write_list_size[other]; index++)
      if (writes[write_list[other][index]].tag == tag)
        return fail("cycle %lld: write tag %d granted while ID %d still holds it", cycle, tag,
                    other);
  if (grow((void **)&writes, &write_capacity, write_count, sizeof *writes)) return -1;
  if (write_list_size[id] >= MAX_LIST) return fail("model: write list of ID %d overflows", id);
  int serial = write_count++;
  write_entry_t *entry = &writes[serial];
  memset(entry, 0, sizeof *entry);
  entry->id = id;
  entry->crit = crit;
  entry->decerr = decerr;
  entry->tag = tag;
  entry->grant_cycle = cycle;
  entry->bresp = rob_ref_bresp(serial);
  write_list[id][write_list_size[id]++] = serial;
  stats[STAT_WR_GRANTS]++;
  return serial;
}

int rob_ref_rsp_write(long long cycle, int serial) {
  if (serial < 0 || serial >= write_count) return fail("testbench: unknown write %d", serial);
  write_entry_t *entry = &writes[serial];
  if (entry->decerr || entry->arrived) return fail("testbench: write response %d not owed", serial);
  if (cycle <= entry->grant_cycle) return fail("testbench: write response before its grant");
  entry->arrived = 1;
  return 0;
}

int rob_ref_b(long long cycle, int id, int resp) {
  if (id < 0 || id >= MAX_IDS || write_list_size[id] == 0)
    return fail("cycle %lld: B response for ID %d, which has no write outstanding", cycle, id);
  int serial = write_list[id][0];
  write_entry_t *entry = &writes[serial];
  if (!entry->decerr && !entry->arrived)
    return fail("cycle %lld: B response of ID %d (tag %d) before its response flit", cycle, id,
                entry->tag);
  if (entry->decerr && cycle <= entry->grant_cycle)
    return fail("cycle %lld: DECERR B response of ID %d in its grant cycle", cycle, id);
  if (resp != entry->bresp)
    return fail("cycle %lld: BRESP of ID %d (tag %d) is %d, expected %d", cycle, id, entry->tag,
                resp, entry->bresp);
  memmove(&write_list[id][0], &write_list[id][1], (size_t)(write_list_size[id] - 1) * sizeof(int));
  write_list_size[id]--;
  stats[STAT_B_RESPONSES]++;
  if (resp != RESP_OKAY) stats[STAT_B_ERRORS]++;
  return 0;
}

// Outstanding work
int rob_ref_reads_pending(void) {
  int count = 0;
  for (int id = 0; id < MAX_IDS; id++) count += read_list_size[id];
  return count;
}

int rob_ref_writes_pending(void) {
  int count = 0;
  for (int id = 0; id < MAX_IDS; id++) count += write_list_size[id];
  return count;
}

// Every granted read beat and write response has reached the ROB
int rob_ref_all_arrived(void) {
  for (int id = 0; id < MAX_IDS; id++) {
    for (int index = 0; index < read_list_size[id]; index++) {
      read_packet_t *packet = &reads[read_list[id][index]];
      if (!packet->decerr && packet->arrived < packet->beats) return 0;
    }
    for (int index = 0; index < write_list_size[id]; index++) {
      write_entry_t *entry = &writes[write_list[id][index]];
      if (!entry->decerr && !entry->arrived) return 0;
    }
  }
  return 1;
}
