// Transaction-level reference model of gx_noc, called over DPI by gx_noc_tb

#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gx_model.h"

#define MAX_NODES 16
#define MAX_REGIONS 16
#define MAX_IDS 256
#define MAX_LANES 64
#define PAGE_BYTES 4096
#define PAGE_BUCKETS 4096
#define MAX_EPISODES 64
#define MAX_RECENT 64
#define KEEP_LATE MAX_RECENT

enum { RESP_OKAY = 0, RESP_EXOKAY = 1, RESP_SLVERR = 2, RESP_DECERR = 3 };
enum { BURST_FIXED = 0, BURST_INCR = 1, BURST_WRAP = 2 };
enum { DIR_READ = 0, DIR_WRITE = 1 };

// Piece states at the target port
enum {
  PIECE_WAITING,    // issued by the manager, not yet presented
  PIECE_PRESENTED,  // AR or AW seen at the target port, response owed
  PIECE_DONE,       // last R beat or B taken at the target port
  PIECE_RESET_HIT,  // outstanding at the port when its reset came
  PIECE_MADE_UP,    // answered by a target reset without presentation
  PIECE_DROPPED     // lost to an initiator or mesh reset
};

typedef struct {
  int txn;
  int index;
  int target;
  int write;
  int crit;
  int source;
  int manager_id;
  int64_t addr;
  int len;
  int size;
  int burst;
  int64_t start;  // bytes of the burst carried, INCR pieces
  int64_t end;
  int manager_beat;  // first manager beat, FIXED pieces
  int beats;
  int zt;
  int zn;  // network beat size
  int state;
  int target_id;
  int next;  // in the presentation queue of its flow
  // Read data as served, or write data as seen at the port
  uint8_t *data;
  uint8_t *strb;
  uint8_t *beat_resp;
  uint8_t *beat_seen;
  int beats_seen;
  int served;
  int bresp;
  int bresp_seen;
  int committed;
  uint32_t version;
  int error_logged;
  int exokay_logged;
  int mesh_owed;
  int orphan_owed;
  int filled;  // a mesh reset has started filling its W beats
  int alias;   // as a handle: the piece its presentation stands for
  int handle;  // the handle whose presentation this piece is, or -1
  int late;    // has a response a target reset may have overtaken
  int64_t cut_time;   // handshake of a response the target reset dropped
  int64_t cut_reset;
} piece_t;

typedef struct {
  int node;
  int write;
  int id;
  int crit;
  int64_t addr;
  int len;
  int size;
  int burst;
  int lock;
  int cache;
  int prot;
  int qos;
  int target;
  int first_piece;
  int pieces;
  int port_bytes;
  int64_t accept_time;
  int next;  // in its per-ID response queue
  int beats_in;
  int beats_out;
  int done;
  int orphan;     // its manager was reset
  int mesh_hit;   // outstanding at a mesh reset
  int must_match; // write whose data this read must return
  int class_open; // a QoS write came before any piece was presented, so either class is right
  int keep;       // a read still compares against this write's data
  uint8_t *wdata;
  uint8_t *wstrb;
  uint32_t *floor;  // versions this read must see, per burst byte
  int64_t floor_base;
  int floor_bytes;
  int64_t cut_time;  // handshake of the request or a W beat the initiator reset dropped
  int64_t cut_reset;
} txn_t;

// R beat (beat >= 0) or B taken at a target port
typedef struct {
  int handle;
  int beat;
  int64_t time;
} handshake_t;

typedef struct {
  int64_t assert_time;
  int64_t release_time;  // -1 while the reset is held
} episode_t;

typedef struct page {
  int node;
  int64_t number;
  uint8_t data[PAGE_BYTES];
  uint32_t version[PAGE_BYTES];
  uint32_t floor[PAGE_BYTES];
  struct page *next;
} page_t;

// Build
static int mesh_x;
static int mesh_y;
static int num_nodes;
static int flit_bytes;
static int num_regions;
static int ret_id_share;
static int same_clock;
static int init_bytes[MAX_NODES];
static int tgt_bytes[MAX_NODES];
static int init_async[MAX_NODES];
static int tgt_async[MAX_NODES];
static int64_t mesh_period;
static int64_t init_period[MAX_NODES];
static int64_t tgt_period[MAX_NODES];

// Register mirror
static uint32_t region_base[MAX_REGIONS];
static uint32_t region_limit[MAX_REGIONS];
static uint32_t region_ctrl[MAX_REGIONS];
static uint32_t anchor_en[MAX_NODES];
static uint32_t anchor_timeout;
static uint32_t qos_thresh[MAX_NODES];
static uint32_t qos_reg[MAX_NODES];
static uint32_t irq_enable;
static uint32_t irq_status;

// Error log
static uint32_t count_decode;
static uint32_t count_sub;
static uint32_t count_proto;
static int log_events;
// An unmapped request still in the clock-crossing FIFO when its initiator port is reset is
// dropped before it is decoded, so it may or may not have been logged
static int decode_unsure_count;
static int decode_unsure_first;
static int decode_unsure_irq;
static int first_log_txn = -1;
static uint32_t log_info;
static int64_t log_addr;
static int in_mesh_reset;
static int64_t mesh_reset_time;

// Transactions and pieces
static txn_t *txns;
static int txn_count;
static int txn_capacity;
static piece_t *pieces;
static int piece_count;
static int piece_capacity;

// Per initiator port: response queues per direction and ID, W order
static int queue_head[MAX_NODES][2][MAX_IDS];
static int queue_tail[MAX_NODES][2][MAX_IDS];
static int w_order[MAX_NODES][1024];
static int w_order_head[MAX_NODES];
static int w_order_tail[MAX_NODES];
static int read_in_progress[MAX_NODES];
static int made_up_seen[MAX_NODES];
static int orphans_owed[MAX_NODES];
static int64_t reaccept_time[MAX_NODES];
static int last_wbeat_txn[MAX_NODES];
static int64_t last_wbeat_time[MAX_NODES];

// Per target: presentation queues per source, class and direction
static int flow_head[MAX_NODES][MAX_NODES][2][2];
static int flow_tail[MAX_NODES][MAX_NODES][2][2];

// Per target and direction: return-ID bindings while responses are owed
static int id_pair[MAX_NODES][2][MAX_IDS];
static int id_owed[MAX_NODES][2][MAX_IDS];
static int pair_target_id[MAX_NODES][2][MAX_NODES][2][MAX_IDS];

// Per target and pair: order in which pieces are performed
static int last_performed[MAX_NODES][2][MAX_NODES][MAX_IDS];

// Pieces of old transactions still owed at each target after a mesh reset
static int mesh_hit_owed[MAX_NODES];

// Checks that only the table tests turn on
static int check_id_limit;

// Target reset episodes
static episode_t episodes[MAX_NODES][MAX_EPISODES];
static int episode_count[MAX_NODES];

// Latest responses at each target port, as a ring
static handshake_t recent[MAX_NODES][MAX_RECENT];
static int recent_count[MAX_NODES];

// Memory of the subordinates
static page_t *page_table[PAGE_BUCKETS];
static uint32_t version_counter;

// Statistics
static int64_t stats[GX_STAT_LAST];

static char message[4096];
static int error_count;

// Messages

static int fail(const char *format, ...) {
  va_list args;
  va_start(args, format);
  vsnprintf(message, sizeof(message), format, args);
  va_end(args);
  error_count++;
  return -1;
}

const char *gx_model_message(void) { return message; }

int gx_model_errors(void) { return error_count; }

// Helpers

static int64_t align_down(int64_t value, int64_t size) { return value - (value % size); }

static int64_t min64(int64_t a, int64_t b) { return a < b ? a : b; }

static int64_t max64(int64_t a, int64_t b) { return a > b ? a : b; }

static int log2_int(int value) {
  int result = 0;
  while ((1 << result) < value) result++;
  return result;
}

static int severity(int resp) {
  if (resp == RESP_DECERR) return 2;
  if (resp == RESP_SLVERR) return 1;
  return 0;
}

static int worse(int a, int b) {
  if (severity(b) > severity(a)) return b == RESP_EXOKAY ? RESP_OKAY : b;
  return a == RESP_EXOKAY ? RESP_OKAY : a;
}

static uint32_t mix(uint32_t value) {
  value ^= value >> 16;
  value *= 0x85ebca6bu;
  value ^= value >> 13;
  value *= 0xc2b2ae35u;
  value ^= value >> 16;
  return value;
}

static uint8_t initial_byte(int node, int64_t addr) {
  return (uint8_t)mix((uint32_t)addr ^ mix((uint32_t)(addr >> 32) + 0x9e3779b9u * (node + 1)));
}

static void sat_increment(uint32_t *count) {
  if (*count < 0xFFFFu) (*count)++;
}

static int node_x(int node) { return node % mesh_x; }
static int node_y(int node) { return node / mesh_x; }

int gx_model_hops(int source, int target) {
  int dx = node_x(target) - node_x(source);
  int dy = node_y(target) - node_y(source);
  return (dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy);
}

int64_t gx_model_stat(int which) {
  if (which < 0 || which >= GX_STAT_LAST) return -1;
  return stats[which];
}

// Memory

static page_t *find_page(int node, int64_t addr, int create) {
  int64_t number = addr >> 12;
  unsigned bucket = (unsigned)(mix((uint32_t)number ^ (uint32_t)(number >> 32)) + node) % PAGE_BUCKETS;
  page_t *page;
  for (page = page_table[bucket]; page; page = page->next) {
    if (page->node == node && page->number == number) return page;
  }
  if (!create) return NULL;
  page = calloc(1, sizeof(page_t));
  page->node = node;
  page->number = number;
  for (int offset = 0; offset < PAGE_BYTES; offset++) {
    page->data[offset] = initial_byte(node, (number << 12) + offset);
  }
  page->next = page_table[bucket];
  page_table[bucket] = page;
  return page;
}

static uint8_t memory_byte(int node, int64_t addr, uint32_t *version) {
  page_t *page = find_page(node, addr, 0);
  if (!page) {
    if (version) *version = 0;
    return initial_byte(node, addr);
  }
  if (version) *version = page->version[addr & 0xFFF];
  return page->data[addr & 0xFFF];
}

static uint32_t memory_floor(int node, int64_t addr) {
  page_t *page = find_page(node, addr, 0);
  return page ? page->floor[addr & 0xFFF] : 0;
}

// Build and registers

static void reset_registers(void) {
  for (int k = 0; k < MAX_REGIONS; k++) {
    region_base[k] = 0;
    region_limit[k] = 0;
    region_ctrl[k] = 0;
  }
  for (int n = 0; n < MAX_NODES; n++) {
    anchor_en[n] = 0x1F;
    qos_thresh[n] = 15;
    qos_reg[n] = 18u << 16;
  }
  anchor_timeout = 16;
  irq_enable = 0;
  irq_status = 0;
  count_decode = 0;
  count_sub = 0;
  count_proto = 0;
  log_events = 0;
  log_info = 0;
  log_addr = 0;
  decode_unsure_count = 0;
  decode_unsure_first = 0;
  decode_unsure_irq = 0;
  first_log_txn = -1;
}

void gx_model_init(int x, int y, int flit_bits, int regions, int share, int same) {
  mesh_x = x;
  mesh_y = y;
  num_nodes = x * y;
  flit_bytes = flit_bits / 8;
  num_regions = regions;
  ret_id_share = share;
  same_clock = same;
  mesh_period = 2600;
  txn_count = 0;
  piece_count = 0;
  error_count = 0;
  version_counter = 0;
  in_mesh_reset = 0;
  memset(stats, 0, sizeof(stats));
  for (int n = 0; n < MAX_NODES; n++) {
    w_order_head[n] = 0;
    w_order_tail[n] = 0;
    read_in_progress[n] = -1;
    made_up_seen[n] = 0;
    orphans_owed[n] = 0;
    reaccept_time[n] = -1;
    last_wbeat_txn[n] = -1;
    mesh_hit_owed[n] = 0;
    episode_count[n] = 0;
    recent_count[n] = 0;
    init_period[n] = mesh_period;
    tgt_period[n] = mesh_period;
    for (int d = 0; d < 2; d++) {
      for (int id = 0; id < MAX_IDS; id++) {
        queue_head[n][d][id] = -1;
        queue_tail[n][d][id] = -1;
        id_pair[n][d][id] = -1;
        id_owed[n][d][id] = 0;
      }
    }
    for (int s = 0; s < MAX_NODES; s++) {
      for (int c = 0; c < 2; c++) {
        for (int d = 0; d < 2; d++) {
          flow_head[n][s][c][d] = -1;
          flow_tail[n][s][c][d] = -1;
        }
      }
    }
  }
  for (int n = 0; n < MAX_NODES; n++)
    for (int d = 0; d < 2; d++)
      for (int s = 0; s < MAX_NODES; s++) {
        for (int c = 0; c < 2; c++)
          for (int id = 0; id < MAX_IDS; id++) pair_target_id[n][d][s][c][id] = -1;
        for (int id = 0; id < MAX_IDS; id++) last_performed[n][d][s][id] = -1;
      }
  reset_registers();
}

void gx_model_set_port(int node, int init_bits, int tgt_bits, int init_is_async, int tgt_is_async) {
  init_bytes[node] = init_bits / 8;
  tgt_bytes[node] = tgt_bits / 8;
  init_async[node] = init_is_async;
  tgt_async[node] = tgt_is_async;
}

void gx_model_set_periods(int64_t mesh_ps, int node, int64_t init_ps, int64_t tgt_ps) {
  mesh_period = mesh_ps;
  init_period[node] = init_ps;
  tgt_period[node] = tgt_ps;
}

static uint32_t width_code(int bytes) {
  return (uint32_t)log2_int(bytes / 8);
}

static uint32_t build_register(int offset) {
  uint32_t value = 0;
  switch (offset) {
    case 0x000:
      return 0x47584E43u;
    case 0x004:
      return 0x00000100u;
    case 0x008:
      return (uint32_t)mesh_x | ((uint32_t)mesh_y << 4) | (4u << 8) | ((uint32_t)flit_bytes * 8 << 16);
    case 0x00C:
      return (uint32_t)num_regions | ((uint32_t)ret_id_share << 8) | (16u << 16) | (8u << 24);
    case 0x010:
      return num_regions == 16 ? 0x01000080u : 0x00200020u;
    case 0x014:
      for (int n = 0; n < num_nodes; n++) value |= width_code(init_bytes[n]) << (2 * n);
      return value;
    case 0x018:
      for (int n = 0; n < num_nodes; n++) value |= width_code(tgt_bytes[n]) << (2 * n);
      return value;
    case 0x01C:
      if (same_clock) return 0;
      for (int n = 0; n < num_nodes; n++) {
        value |= (uint32_t)init_async[n] << n;
        value |= (uint32_t)tgt_async[n] << (16 + n);
      }
      return value;
    default:
      return 0;
  }
}

static uint32_t target_mask(void) { return num_nodes > 4 ? 0xFu : 0x3u; }

static uint32_t with_strobes(uint32_t old, uint32_t data, int strb, uint32_t mask) {
  uint32_t bytes = 0;
  for (int b = 0; b < 4; b++)
    if (strb & (1 << b)) bytes |= 0xFFu << (8 * b);
  return ((old & ~bytes) | (data & bytes)) & mask;
}

// Register at offset: 1 if listed for this build, with a pointer to its storage and mask
static int register_slot(int offset, uint32_t **slot, uint32_t *mask, int *kind) {
  *slot = NULL;
  *mask = 0;
  *kind = 0;  // 0 RO constant, 1 RW, 2 W1C, 3 WO clear, 4 volatile RO, 5 RWC
  if (offset <= 0x01C) {
    *kind = 0;
    return 1;
  }
  if (offset == 0x020) {
    *slot = &irq_status;
    *mask = 0x7;
    *kind = 2;
    return 1;
  }
  if (offset == 0x024) {
    *slot = &irq_enable;
    *mask = 0x7;
    *kind = 1;
    return 1;
  }
  if (offset >= 0x030 && offset <= 0x044) {
    *kind = 4;
    return 1;
  }
  if (offset == 0x048) {
    *kind = 3;
    return 1;
  }
  if (offset == 0x050) {
    *slot = &anchor_timeout;
    *mask = 0xFF;
    *kind = 1;
    return 1;
  }
  if (offset >= 0x100 && offset < 0x200) {
    int k = (offset - 0x100) / 16;
    int field = (offset - 0x100) % 16;
    if (k >= num_regions || field == 0xC) return 0;
    *kind = 1;
    if (field == 0) {
      *slot = &region_base[k];
      *mask = 0x0FFFFFFF;
    } else if (field == 4) {
      *slot = &region_limit[k];
      *mask = 0x0FFFFFFF;
    } else {
      *slot = &region_ctrl[k];
      *mask = 0x80000000u | target_mask();
    }
    return 1;
  }
  if (offset >= 0x200 && offset < 0x300) {
    int n = (offset - 0x200) / 4;
    if (n >= num_nodes) return 0;
    *slot = &anchor_en[n];
    *mask = 0x1F;
    *kind = 1;
    return 1;
  }
  if (offset >= 0x300 && offset < 0x400) {
    int n = (offset - 0x300) / 8;
    if (n >= num_nodes) return 0;
    *kind = 1;
    if ((offset & 4) == 0) {
      *slot = &qos_thresh[n];
      *mask = 0xF;
    } else {
      *slot = &qos_reg[n];
      *mask = 0x03FF07FFu;
    }
    return 1;
  }
  if (offset >= 0x400 && offset < 0x500) {
    int n = (offset - 0x400) / 8;
    if (n >= num_nodes) return 0;
    *kind = 5;
    return 1;
  }
  return 0;
}

// The initiator classifies a request when it takes it from the port's buffer, which the model
// does not see. A burst accepted before a QoS write and not yet presented anywhere may therefore
// be of either class, and its first presentation decides.
static void open_classes(int node) {
  for (int handle = 0; handle < txn_count; handle++) {
    txn_t *txn = &txns[handle];
    int waiting = txn->pieces > 0;
    if (txn->node != node || txn->done || txn->target < 0) continue;
    for (int p = txn->first_piece; p < txn->first_piece + txn->pieces; p++) {
      if (pieces[p].state != PIECE_WAITING) waiting = 0;
    }
    if (waiting) txn->class_open = 1;
  }
}

int gx_model_apb_write(int addr, int data, int strb) {
  int offset = addr & 0xFFC;
  uint32_t *slot;
  uint32_t mask;
  int kind;
  if (!register_slot(offset, &slot, &mask, &kind)) return 1;
  if (kind == 1) {
    *slot = with_strobes(*slot, (uint32_t)data, strb, mask);
    if (offset >= 0x300 && offset < 0x400) open_classes((offset - 0x300) / 8);
  } else if (kind == 2) {
    uint32_t clear = with_strobes(0, (uint32_t)data, strb, mask);
    irq_status &= ~clear;
    if (offset == 0x020 && (clear & 1)) decode_unsure_irq = 0;
  } else if (kind == 3) {
    uint32_t clear = with_strobes(0, (uint32_t)data, strb, 0x3);
    if (clear & 1) {
      log_events = 0;
      log_info = 0;
      log_addr = 0;
      decode_unsure_first = 0;
      first_log_txn = -1;
    }
    if (clear & 2) {
      decode_unsure_count = 0;
      count_decode = 0;
      count_sub = 0;
      count_proto = 0;
    }
  }
  return 0;
}

// Expected read data and the bits to compare; the return value is the expected PSLVERR
int gx_model_apb_read(int addr, int *data, int *mask) {
  int offset = addr & 0xFFC;
  uint32_t *slot;
  uint32_t field_mask;
  int kind;
  *data = 0;
  *mask = -1;
  if (!register_slot(offset, &slot, &field_mask, &kind)) return 1;
  switch (kind) {
    case 0:
      *data = (int)build_register(offset);
      break;
    case 1:
    case 2:
      *data = (int)*slot;
      if (offset == 0x020 && decode_unsure_irq) *mask = ~1;
      break;
    case 3:
      *data = 0;
      break;
    case 4:
      if (decode_unsure_first && offset <= 0x038) {
        *mask = 0;
      } else if (offset == 0x030) {
        if (log_events == 1) {
          *data = (int)log_info;
        } else {
          *data = log_events ? (int)0x80000000u : 0;
          *mask = (int)0x80000000u;
        }
      } else if (offset == 0x034 || offset == 0x038) {
        *data = (int)(offset == 0x034 ? (uint32_t)log_addr : (uint32_t)(log_addr >> 32) & 0xFF);
        if (log_events != 1) *mask = 0;
      } else if (offset == 0x03C) {
        *data = (int)count_decode;
        if (decode_unsure_count) *mask = 0;
      } else if (offset == 0x040) {
        *data = (int)count_sub;
      } else {
        *data = (int)count_proto;
      }
      break;
    default:
      *mask = 0;
      break;
  }
  return 0;
}

int gx_model_irq(void) { return (irq_status & irq_enable) != 0; }

// Responses owed at a mesh reset are dropped by their target and never reach the log
static void log_event(int kind, int node, int write, int crit, int64_t addr) {
  if (in_mesh_reset) return;
  if (kind == 1) {
    sat_increment(&count_decode);
    irq_status |= 1;
  } else if (kind == 2 || kind == 3) {
    sat_increment(&count_sub);
    irq_status |= 2;
  } else {
    sat_increment(&count_proto);
    irq_status |= 4;
  }
  log_events++;
  if (log_events == 1) {
    log_info = 0x80000000u | ((uint32_t)kind << 8) | ((uint32_t)crit << 5) |
               ((uint32_t)write << 4) | (uint32_t)node;
    log_addr = addr;
  }
}

void gx_model_stray(int node, int write) { log_event(4, node, write, 0, 0); }

// Address decode: the lowest enabled region that holds the page
static int decode(int64_t addr) {
  uint32_t page = (uint32_t)((addr >> 12) & 0x0FFFFFFF);
  for (int k = 0; k < num_regions; k++) {
    if (!(region_ctrl[k] & 0x80000000u)) continue;
    if (region_base[k] <= page && page <= region_limit[k]) return (int)(region_ctrl[k] & target_mask());
  }
  return -1;
}

int gx_model_decode(int64_t addr) { return decode(addr); }

static int is_critical(int node, int qos) {
  uint32_t rate = qos_reg[node] & 0x7FF;
  return rate != 0 && (uint32_t)qos >= (qos_thresh[node] & 0xF);
}

// Burst geometry

static int beat_bytes(const txn_t *txn) { return 1 << txn->size; }

static int64_t wrap_base(const txn_t *txn) {
  return align_down(txn->addr, (int64_t)(txn->len + 1) * beat_bytes(txn));
}

// Byte range [start, end) of manager beat j
static void manager_beat(const txn_t *txn, int j, int64_t *start, int64_t *end) {
  int64_t z = beat_bytes(txn);
  int64_t aligned = align_down(txn->addr, z);
  if (txn->burst == BURST_FIXED) {
    *start = txn->addr;
    *end = aligned + z;
  } else if (txn->burst == BURST_WRAP) {
    int64_t total = (int64_t)(txn->len + 1) * z;
    int64_t base = wrap_base(txn);
    *start = base + ((txn->addr - base) + j * z) % total;
    *end = *start + z;
  } else {
    *start = j == 0 ? txn->addr : aligned + j * z;
    *end = aligned + (j + 1) * z;
  }
}

// Manager beat that carries byte x of an INCR or WRAP burst
static int manager_beat_of(const txn_t *txn, int64_t x) {
  int64_t z = beat_bytes(txn);
  if (txn->burst == BURST_WRAP) {
    int64_t total = (int64_t)(txn->len + 1) * z;
    int64_t base = wrap_base(txn);
    int64_t offset = ((x - base) - (txn->addr - base)) % total;
    if (offset < 0) offset += total;
    return (int)(offset / z);
  }
  return (int)((x - align_down(txn->addr, z)) / z);
}

// Byte range of target beat t of a piece
static void target_beat(const piece_t *piece, int t, int64_t *start, int64_t *end) {
  int64_t zt = piece->zt;
  int64_t aligned = align_down(piece->addr, zt);
  if (piece->burst == BURST_FIXED) {
    *start = piece->addr;
    *end = aligned + zt;
  } else {
    *start = t == 0 ? piece->addr : aligned + t * zt;
    *end = min64(aligned + (t + 1) * zt, piece->end);
  }
}

// Piece and target beat that carry byte x of manager beat j
static int locate(const txn_t *txn, int j, int64_t x, int *beat) {
  int first = txn->first_piece;
  if (txn->burst == BURST_FIXED) {
    const piece_t *piece;
    if (pieces[first].burst == BURST_FIXED) {
      *beat = j % 16;
      return first + j / 16;
    }
    piece = &pieces[first + j];
    *beat = (int)((align_down(x, piece->zt) - align_down(piece->addr, piece->zt)) / piece->zt);
    return first + j;
  }
  for (int p = first; p < first + txn->pieces; p++) {
    if (pieces[p].start <= x && x < pieces[p].end) {
      *beat = (int)((align_down(x, pieces[p].zt) - align_down(pieces[p].addr, pieces[p].zt)) / pieces[p].zt);
      return p;
    }
  }
  *beat = -1;
  return -1;
}

// Manager beat whose byte x travels in target beat t of a piece
static int manager_beat_for(const piece_t *piece, int t, int64_t x) {
  const txn_t *txn = &txns[piece->txn];
  if (txn->burst == BURST_FIXED) {
    if (piece->burst == BURST_FIXED) return piece->manager_beat + t;
    return piece->manager_beat;
  }
  return manager_beat_of(txn, x);
}

// Splitting into pieces

static int new_piece(txn_t *txn) {
  piece_t *piece;
  if (piece_count == piece_capacity) {
    piece_capacity = piece_capacity ? 2 * piece_capacity : 4096;
    pieces = realloc(pieces, (size_t)piece_capacity * sizeof(piece_t));
  }
  piece = &pieces[piece_count];
  memset(piece, 0, sizeof(*piece));
  piece->txn = (int)(txn - txns);
  piece->index = txn->pieces;
  piece->target = txn->target;
  piece->write = txn->write;
  piece->crit = txn->crit;
  piece->source = txn->node;
  piece->manager_id = txn->id;
  piece->state = PIECE_WAITING;
  piece->target_id = -1;
  piece->next = -1;
  piece->bresp = -1;
  piece->alias = piece_count;
  piece->handle = -1;
  txn->pieces++;
  return piece_count++;
}

static void finish_piece(piece_t *piece) {
  piece->beats = piece->len + 1;
  piece->data = calloc((size_t)piece->beats * MAX_LANES, 1);
  piece->strb = calloc((size_t)piece->beats * MAX_LANES, 1);
  piece->beat_resp = calloc((size_t)piece->beats, 1);
  piece->beat_seen = calloc((size_t)piece->beats, 1);
}

// Port beat size of an INCR piece. A wide asynchronous target port takes modifiable writes of
// flit-width network beats in its own beat size.
static int incr_port_beat(const txn_t *txn, int zn) {
  int port = tgt_bytes[txn->target];
  if (port > flit_bytes && zn == flit_bytes && txn->write && (txn->cache & 2) && tgt_async[txn->target]) {
    return port;
  }
  return zn < port ? zn : port;
}

// An INCR piece covers whole network beats from its start, so its port beats run to the end of
// the network beat that holds its last byte
static void add_incr_piece(txn_t *txn, int64_t start, int64_t end, int zn, int manager_beat) {
  int handle = new_piece(txn);
  piece_t *piece = &pieces[handle];
  int zt = incr_port_beat(txn, zn);
  int64_t covered = align_down(end + zn - 1, zn);
  piece->addr = start;
  piece->start = start;
  piece->end = end;
  piece->zn = zn;
  piece->zt = zt;
  piece->size = log2_int(zt);
  piece->burst = BURST_INCR;
  piece->len = (int)((covered - align_down(start, zt) + zt - 1) / zt) - 1;
  piece->manager_beat = manager_beat;
  finish_piece(piece);
}

static void add_segment(txn_t *txn, int64_t start, int64_t end, int zn) {
  int64_t span = 16 * (int64_t)zn;
  for (int64_t base = align_down(start, zn); base < end; base += span) {
    add_incr_piece(txn, max64(start, base), min64(end, base + span), zn, 0);
  }
}

// A manager port narrower than the flit packs a modifiable INCR or WRAP burst into flit-width
// beats when the packed form is a legal burst
static int packs(const txn_t *txn) {
  int64_t window = (int64_t)(txn->len + 1) * beat_bytes(txn);
  if (init_bytes[txn->node] >= flit_bytes || !(txn->cache & 2)) return 0;
  if (txn->burst == BURST_INCR) return 1;
  return txn->burst == BURST_WRAP && (window <= flit_bytes || txn->addr % flit_bytes == 0);
}

static void split(txn_t *txn) {
  int z = beat_bytes(txn);
  int zn = z < flit_bytes ? z : flit_bytes;
  int port = tgt_bytes[txn->target];
  int beats = txn->len + 1;
  if (packs(txn)) zn = flit_bytes;
  txn->first_piece = piece_count;
  txn->pieces = 0;
  if (txn->burst == BURST_FIXED) {
    if (z <= flit_bytes && z <= port) {
      for (int first = 0; first < beats; first += 16) {
        int handle = new_piece(txn);
        piece_t *piece = &pieces[handle];
        piece->addr = txn->addr;
        piece->start = txn->addr;
        piece->end = align_down(txn->addr, z) + z;
        piece->zt = z;
        piece->zn = z;
        piece->size = txn->size;
        piece->burst = BURST_FIXED;
        piece->len = (beats - first > 16 ? 16 : beats - first) - 1;
        piece->manager_beat = first;
        finish_piece(piece);
      }
    } else {
      for (int j = 0; j < beats; j++) {
        add_incr_piece(txn, txn->addr, align_down(txn->addr, z) + z, zn, j);
      }
    }
  } else if (txn->burst == BURST_WRAP) {
    int64_t base = wrap_base(txn);
    if (zn == flit_bytes && (int64_t)beats * z <= flit_bytes) {
      // Wraps inside one flit: one beat at the start of the window
      add_incr_piece(txn, base, base + (int64_t)beats * z, zn, 0);
    } else {
      add_segment(txn, txn->addr, base + (int64_t)beats * z, zn);
      if (txn->addr != base) add_segment(txn, base, txn->addr, zn);
    }
  } else {
    add_segment(txn, txn->addr, align_down(txn->addr, z) + (int64_t)beats * z, zn);
  }
  for (int p = txn->first_piece; p < txn->first_piece + txn->pieces; p++) {
    piece_t *piece = &pieces[p];
    int *tail = &flow_tail[piece->target][piece->source][piece->crit][piece->write];
    if (*tail < 0 || flow_head[piece->target][piece->source][piece->crit][piece->write] < 0) {
      flow_head[piece->target][piece->source][piece->crit][piece->write] = p;
    } else {
      pieces[*tail].next = p;
    }
    *tail = p;
  }
}

// Initiator port

static int new_txn(void) {
  if (txn_count == txn_capacity) {
    txn_capacity = txn_capacity ? 2 * txn_capacity : 4096;
    txns = realloc(txns, (size_t)txn_capacity * sizeof(txn_t));
  }
  memset(&txns[txn_count], 0, sizeof(txn_t));
  return txn_count++;
}

static void queue_push(int node, int dir, int id, int handle) {
  txns[handle].next = -1;
  if (queue_tail[node][dir][id] < 0) {
    queue_head[node][dir][id] = handle;
  } else {
    txns[queue_tail[node][dir][id]].next = handle;
  }
  queue_tail[node][dir][id] = handle;
}

static void queue_pop(int node, int dir, int id) {
  int handle = queue_head[node][dir][id];
  queue_head[node][dir][id] = txns[handle].next;
  if (queue_head[node][dir][id] < 0) queue_tail[node][dir][id] = -1;
}

int gx_model_req(int node, int write, int id, int64_t addr, int len, int size, int burst, int lock,
                 int cache, int prot, int qos, int64_t time) {
  int handle = new_txn();
  txn_t *txn = &txns[handle];
  int beats = len + 1;
  txn->node = node;
  txn->write = write;
  txn->id = id;
  txn->addr = addr;
  txn->len = len;
  txn->size = size;
  txn->burst = burst;
  txn->lock = lock;
  txn->cache = cache;
  txn->prot = prot;
  txn->qos = qos;
  txn->port_bytes = init_bytes[node];
  txn->accept_time = time;
  txn->must_match = -1;
  txn->crit = is_critical(node, qos);
  txn->target = decode(addr);
  if (in_mesh_reset && time > mesh_reset_time + 3 * mesh_period + 3 * init_period[node]) {
    return fail("node %d: %s accepted while the mesh is in reset", node, write ? "AW" : "AR");
  }
  if (orphans_owed[node] > 0) {
    return fail("node %d: %s accepted after the port reset while %d of its old pieces are still owed at targets", node,
                write ? "AW" : "AR", orphans_owed[node]);
  }
  // Taken while the reset clears the mesh and crosses into the port's clock, so answered with
  // SLVERR like the rest
  if (in_mesh_reset) {
    txn->mesh_hit = 1;
    txn->target = -1;
    stats[GX_STAT_MESH_HIT]++;
  }
  for (int d = 0; d < 2 && !in_mesh_reset; d++)
    for (int other = 0; other < MAX_IDS; other++)
      if (queue_head[node][d][other] >= 0 && txns[queue_head[node][d][other]].mesh_hit) {
        return fail("node %d: %s accepted before the completions owed since the mesh reset were taken", node,
                    write ? "AW" : "AR");
      }
  if (reaccept_time[node] < 0) reaccept_time[node] = time;
  if ((1 << size) > txn->port_bytes) {
    return fail("node %d: AxSIZE %d wider than the %d-byte port", node, size, txn->port_bytes);
  }
  if (write) {
    txn->wdata = calloc((size_t)beats * MAX_LANES, 1);
    txn->wstrb = calloc((size_t)beats * MAX_LANES, 1);
    if (w_order_tail[node] - w_order_head[node] >= 1024) return fail("node %d: W order overflow", node);
    w_order[node][w_order_tail[node]++ % 1024] = handle;
    stats[GX_STAT_WRITES]++;
  } else {
    stats[GX_STAT_READS]++;
  }
  if (txn->target < 0) {
    if (!txn->mesh_hit) {
      // A WRAP that wraps inside one flit reaches the initiator packed into one beat at the
      // start of its window, so that is the address it logs
      int64_t logged = addr;
      if (packs(txn) && txn->burst == BURST_WRAP && (int64_t)beats * beat_bytes(txn) <= flit_bytes) logged = wrap_base(txn);
      log_event(1, node, write, txn->crit, logged);
      if (log_events == 1) first_log_txn = handle;
      stats[GX_STAT_UNMAPPED]++;
    }
  } else {
    split(txn);
    stats[GX_STAT_PIECES] += txn->pieces;
    if (!write) {
      // Versions that this read must see, from writes answered before it
      int64_t z = beat_bytes(txn);
      int64_t low = txn->burst == BURST_WRAP ? wrap_base(txn) : txn->addr;
      int64_t high = txn->burst == BURST_FIXED ? align_down(addr, z) + z
                     : txn->burst == BURST_WRAP ? low + (int64_t)beats * z
                                                : align_down(addr, z) + (int64_t)beats * z;
      txn->floor_base = low;
      txn->floor_bytes = (int)(high - low);
      txn->floor = malloc((size_t)txn->floor_bytes * sizeof(uint32_t));
      for (int b = 0; b < txn->floor_bytes; b++) txn->floor[b] = memory_floor(txn->target, low + b);
    }
  }
  queue_push(node, write, id, handle);
  return handle;
}

int gx_model_txn_done(int handle) { return txns[handle].done; }

void gx_model_must_match(int read, int write) {
  txns[read].must_match = write;
  txns[write].keep++;
}

static void lanes_from_words(const uint32_t *words, uint8_t *bytes) {
  for (int lane = 0; lane < MAX_LANES; lane++) bytes[lane] = (uint8_t)(words[lane / 4] >> (8 * (lane % 4)));
}

static void strobes_from_words(const uint32_t *words, uint8_t *strobes) {
  for (int lane = 0; lane < MAX_LANES; lane++) strobes[lane] = (uint8_t)((words[lane / 32] >> (lane % 32)) & 1);
}

int gx_model_wbeat(int node, const uint32_t *data, const uint32_t *strb, int last, int64_t time) {
  txn_t *txn;
  int handle;
  int beat;
  uint8_t bytes[MAX_LANES];
  uint8_t strobes[MAX_LANES];
  int64_t start;
  int64_t end;
  if (w_order_head[node] == w_order_tail[node]) {
    return fail("node %d: W beat accepted with no accepted AW owing beats", node);
  }
  handle = w_order[node][w_order_head[node] % 1024];
  txn = &txns[handle];
  beat = txn->beats_in;
  if (last != (beat == txn->len)) {
    return fail("node %d: testbench WLAST %d on beat %d of a %d-beat burst", node, last, beat, txn->len + 1);
  }
  lanes_from_words(data, bytes);
  strobes_from_words(strb, strobes);
  manager_beat(txn, beat, &start, &end);
  for (int64_t x = start; x < end; x++) {
    int lane = (int)(x % txn->port_bytes);
    txn->wdata[beat * MAX_LANES + lane] = bytes[lane];
    txn->wstrb[beat * MAX_LANES + lane] = strobes[lane];
  }
  txn->beats_in++;
  last_wbeat_txn[node] = handle;
  last_wbeat_time[node] = time;
  stats[GX_STAT_WBEATS]++;
  if (txn->beats_in == txn->len + 1) w_order_head[node]++;
  return 0;
}

// Time from the mesh reset input falling until a target port has stopped presenting. The mesh
// is cleared up to three mesh edges after the input falls, and the port side learns of it through
// its synchronizer: five port edges at a mesh-clock port, three port edges and a mesh cycle at an
// asynchronous one.
static int64_t mesh_reset_reach(int node) {
  return 3 * mesh_period + 3 * tgt_period[node] + (tgt_async[node] ? mesh_period : 2 * tgt_period[node]);
}

// Target reset episodes: could a piece of this burst have been answered by a reset?
static int reset_window(const piece_t *piece) {
  const txn_t *txn = &txns[piece->txn];
  int node = piece->target;
  int64_t window = 4 * mesh_period + 3 * tgt_period[node];
  for (int e = 0; e < episode_count[node]; e++) {
    const episode_t *episode = &episodes[node][e];
    if (episode->release_time < 0 || txn->accept_time < episode->release_time + window) return 1;
  }
  return 0;
}

static int reset_eligible(const piece_t *piece) { return piece->state == PIECE_WAITING && reset_window(piece); }

// A port beat taken shortly before a target reset carries its rank among the responses taken
// then, from 2 up, and counts as received only below the cut-off rank keep
static int beat_kept(const piece_t *piece, int beat, int keep) {
  int seen = piece->beat_seen[beat];
  return seen == 1 || (seen >= 2 && seen - 2 < keep);
}

// RRESP of the network beat that holds byte x: the worst of the port beats of the piece that
// fall in it, including port beats past the burst's last byte. A beat cut by a target reset
// adds SLVERR for its missing port beats. Returns -1 while a port beat is still owed.
static int network_beat_resp(const piece_t *piece, int beat, int64_t x, int keep) {
  int64_t low;
  int64_t high;
  int64_t aligned;
  int resp = RESP_OKAY;
  int cut = piece->state == PIECE_RESET_HIT || piece->state == PIECE_MADE_UP || piece->late;
  if (piece->burst == BURST_FIXED) {
    return beat_kept(piece, beat, keep) ? piece->beat_resp[beat] : cut ? RESP_SLVERR : -1;
  }
  low = align_down(x, piece->zn);
  high = low + piece->zn;
  aligned = align_down(piece->addr, piece->zt);
  for (int t = 0; t < piece->beats; t++) {
    int64_t start = t == 0 ? piece->addr : aligned + (int64_t)t * piece->zt;
    int64_t end = aligned + (int64_t)(t + 1) * piece->zt;
    if (end <= low || start >= high) continue;
    if (beat_kept(piece, t, keep)) {
      resp = worse(resp, piece->beat_resp[t]);
    } else if (cut) {
      resp = worse(resp, RESP_SLVERR);
    } else {
      return -1;
    }
  }
  return resp;
}

// Expected bytes and RRESP of manager beat j; returns -1 when the data is not there yet
static int expected_read_beat(txn_t *txn, int j, int keep, uint8_t *bytes, uint8_t *valid, int *resp, char *why,
                              size_t why_size) {
  int64_t start;
  int64_t end;
  int port = txn->port_bytes;
  memset(valid, 0, MAX_LANES);
  manager_beat(txn, j, &start, &end);
  *resp = RESP_OKAY;
  if (txn->target < 0) {
    for (int64_t x = start; x < end; x++) {
      bytes[x % port] = 0;
      valid[x % port] = 1;
    }
    *resp = RESP_DECERR;
    return 0;
  }
  for (int64_t x = start; x < end; x++) {
    int beat;
    int handle = locate(txn, j, x, &beat);
    piece_t *piece;
    int lane = (int)(x % port);
    if (handle < 0) {
      snprintf(why, why_size, "byte 0x%llx of beat %d is in no piece", (long long)x, j);
      return -1;
    }
    piece = &pieces[handle];
    valid[lane] = 1;
    if (beat_kept(piece, beat, keep)) {
      int beat_resp = network_beat_resp(piece, beat, x, keep);
      if (beat_resp < 0) {
        snprintf(why, why_size, "piece %d (addr 0x%llx) has a port beat of the network beat of byte 0x%llx owed",
                 piece->index, (long long)piece->addr, (long long)x);
        return -1;
      }
      bytes[lane] = piece->data[beat * MAX_LANES + x % tgt_bytes[piece->target]];
      *resp = worse(*resp, beat_resp);
    } else if (piece->state == PIECE_RESET_HIT || piece->state == PIECE_MADE_UP || piece->beat_seen[beat]) {
      bytes[lane] = 0;
      *resp = worse(*resp, network_beat_resp(piece, beat, x, keep));
    } else if (piece->state == PIECE_WAITING && reset_eligible(piece)) {
      piece->state = PIECE_MADE_UP;
      stats[GX_STAT_MADE_UP]++;
      bytes[lane] = 0;
      *resp = worse(*resp, RESP_SLVERR);
    } else {
      snprintf(why, why_size, "piece %d (addr 0x%llx) beat %d not yet received at target %d", piece->index,
               (long long)piece->addr, beat, piece->target);
      return -1;
    }
  }
  return 0;
}

static void txn_text(const txn_t *txn, char *text, size_t size) {
  static const char *names[] = {"FIXED", "INCR", "WRAP", "?"};
  snprintf(text, size, "%s node %d id 0x%02x addr 0x%010llx len %d size %d %s target %d%s", txn->write ? "write" : "read",
           txn->node, txn->id, (long long)txn->addr, txn->len, txn->size, names[txn->burst & 3], txn->target,
           txn->crit ? " critical" : "");
}

static int same_aw(const piece_t *a, const piece_t *b) {
  return a->txn == b->txn && a->addr == b->addr && a->len == b->len && a->size == b->size && a->burst == b->burst;
}

// Moves the presentation bound to piece from onto piece to, which holds none
static void move_binding(int from_index, int to_index) {
  piece_t *from = &pieces[from_index];
  piece_t *to = &pieces[to_index];
  piece_t moved = *to;
  to->state = from->state;
  to->target_id = from->target_id;
  to->data = from->data;
  to->strb = from->strb;
  to->beat_resp = from->beat_resp;
  to->beat_seen = from->beat_seen;
  to->beats_seen = from->beats_seen;
  to->served = from->served;
  to->version = from->version;
  to->error_logged = from->error_logged;
  to->exokay_logged = from->exokay_logged;
  to->mesh_owed = from->mesh_owed;
  to->orphan_owed = from->orphan_owed;
  to->late = from->late;
  to->handle = from->handle;
  pieces[to->handle].alias = to_index;
  from->data = moved.data;
  from->strb = moved.strb;
  from->beat_resp = moved.beat_resp;
  from->beat_seen = moved.beat_seen;
  memset(from->beat_seen, 0, (size_t)from->beats);
  from->beats_seen = 0;
  from->served = 0;
  from->version = moved.version;
  from->error_logged = 0;
  from->exokay_logged = 0;
  from->mesh_owed = 0;
  from->orphan_owed = 0;
  from->late = 0;
  from->target_id = -1;
  from->handle = -1;
  from->state = PIECE_WAITING;
}

static int bound_shared(const piece_t *piece) {
  return (piece->state == PIECE_PRESENTED || piece->state == PIECE_DONE) && piece->handle >= 0;
}

// Pieces of one FIXED burst can share an AR, and a target reset may answer an earlier one while a
// later one is presented. Each AR went to the oldest waiting piece, so a made-up beat on a piece
// bound to an AR moves that presentation on to the next piece with the same AR. A presentation
// already bound there moves on too, and so on to the first waiting piece.
static void move_shared_ar(txn_t *txn, int j, const uint8_t *seen, int resp) {
  int64_t start;
  int64_t end;
  int beat;
  int p;
  int chain[64];
  int length;
  if (txn->burst != BURST_FIXED || resp != RESP_SLVERR) return;
  manager_beat(txn, j, &start, &end);
  for (int64_t x = start; x < end; x++)
    if (seen[x % txn->port_bytes] != 0) return;
  p = locate(txn, j, start, &beat);
  if (p < 0 || pieces[p].burst == BURST_FIXED || !bound_shared(&pieces[p]) || !reset_window(&pieces[p])) return;

  // A beat that the subordinate itself returned with zero data and SLVERR stays where it is
  {
    int own = 1;
    for (int64_t x = start; x < end && own; x++) {
      int t;
      int q = locate(txn, j, x, &t);
      own = q == p && pieces[p].beat_seen[t] && pieces[p].beat_resp[t] == RESP_SLVERR &&
            pieces[p].data[t * MAX_LANES + x % tgt_bytes[pieces[p].target]] == 0;
    }
    if (own) return;
  }

  // A port beat that a target reset may have overtaken explains the made-up beat as well, and
  // then the presentation stays where it is
  for (int64_t x = start; x < end; x++) {
    int t;
    if (locate(txn, j, x, &t) == p && pieces[p].beat_seen[t] >= 2) return;
  }

  chain[0] = p;
  length = 1;
  for (int q = p + 1; q < txn->first_piece + txn->pieces && length < 64; q++) {
    if (!same_aw(&pieces[p], &pieces[q])) continue;
    if (pieces[q].state == PIECE_WAITING) {
      chain[length++] = q;
      break;
    }
    if (!bound_shared(&pieces[q])) continue;
    chain[length++] = q;
  }
  if (length < 2 || pieces[chain[length - 1]].state != PIECE_WAITING) return;
  for (int k = length - 2; k >= 0; k--) move_binding(chain[k], chain[k + 1]);
  pieces[p].state = PIECE_MADE_UP;
  stats[GX_STAT_MADE_UP]++;
}

static int txn_late(const txn_t *txn) {
  for (int p = txn->first_piece; txn->target >= 0 && p < txn->first_piece + txn->pieces; p++)
    if (pieces[p].late) return 1;
  return 0;
}

// Where a target reset dropped a response of the transaction, when and how long before the reset
static void reset_note(const txn_t *txn, char *text, size_t size) {
  text[0] = 0;
  for (int p = txn->first_piece; txn->target >= 0 && p < txn->first_piece + txn->pieces; p++) {
    const piece_t *piece = &pieces[p];
    if (piece->cut_reset == 0) continue;
    snprintf(text, size, "; target %d took %s of piece %d at %lld ps, %lld ps before its reset at %lld ps",
             piece->target, piece->write ? "the B" : "an R beat", piece->index, (long long)piece->cut_time,
             (long long)(piece->cut_reset - piece->cut_time), (long long)piece->cut_reset);
    return;
  }
}

static int read_beat_differs(const txn_t *txn, const uint8_t *seen, int resp, const uint8_t *expected,
                             const uint8_t *valid, int expected_resp) {
  if (resp != expected_resp) return 1;
  for (int lane = 0; lane < txn->port_bytes; lane++)
    if (valid[lane] && seen[lane] != expected[lane]) return 1;
  return 0;
}

// Does the beat fit once the responses taken last before a target reset are counted as lost?
static int late_read_fits(txn_t *txn, int j, const uint8_t *seen, int resp) {
  uint8_t expected[MAX_LANES];
  uint8_t valid[MAX_LANES];
  int expected_resp;
  char why[256];
  if (!txn_late(txn)) return 0;
  for (int keep = 0; keep < KEEP_LATE; keep++) {
    if (expected_read_beat(txn, j, keep, expected, valid, &expected_resp, why, sizeof(why)) < 0) continue;
    if (!read_beat_differs(txn, seen, resp, expected, valid, expected_resp)) return 1;
  }
  return 0;
}

int gx_model_rbeat(int node, int id, const uint32_t *data, int resp, int last) {
  int handle;
  txn_t *txn;
  int beat;
  uint8_t seen[MAX_LANES];
  uint8_t expected[MAX_LANES];
  uint8_t valid[MAX_LANES];
  int expected_resp;
  char why[256];
  char text[256];
  int made_up_ok = 0;
  int normal_ok = 1;
  if (id < 0 || id >= MAX_IDS || queue_head[node][DIR_READ][id] < 0) {
    return fail("node %d: R beat with ID 0x%02x, which has no read outstanding", node, id);
  }
  handle = queue_head[node][DIR_READ][id];
  txn = &txns[handle];
  txn_text(txn, text, sizeof(text));
  if (read_in_progress[node] >= 0 && read_in_progress[node] != handle) {
    char other[256];
    txn_text(&txns[read_in_progress[node]], other, sizeof(other));
    return fail("node %d: R beat of [%s] interleaved into [%s]", node, text, other);
  }
  beat = txn->beats_out;
  if (last != (beat == txn->len)) {
    return fail("node %d: RLAST %d on beat %d of [%s]", node, last, beat, text);
  }
  lanes_from_words(data, seen);

  // A mesh reset lets every later beat of an old read be made up
  if (txn->mesh_hit) {
    int64_t start;
    int64_t end;
    manager_beat(txn, beat, &start, &end);
    made_up_ok = resp == RESP_SLVERR;
    for (int64_t x = start; x < end; x++)
      if (seen[x % txn->port_bytes] != 0) made_up_ok = 0;
    if (made_up_seen[node]) normal_ok = 0;
  }
  if (!(txn->mesh_hit && made_up_ok)) {
    if (!normal_ok) return fail("node %d: normal R beat %d of [%s] after a made-up one", node, beat, text);
    move_shared_ar(txn, beat, seen, resp);
    if (expected_read_beat(txn, beat, KEEP_LATE, expected, valid, &expected_resp, why, sizeof(why)) < 0) {
      return fail("node %d: R beat %d of [%s] too early: %s", node, beat, text, why);
    }
    if (read_beat_differs(txn, seen, resp, expected, valid, expected_resp) && !late_read_fits(txn, beat, seen, resp)) {
      char note[256];
      reset_note(txn, note, sizeof(note));
      if (resp != expected_resp) {
        return fail("node %d: RRESP %d on beat %d of [%s], expected %d%s", node, resp, beat, text, expected_resp,
                    note);
      }
      for (int lane = 0; lane < txn->port_bytes; lane++) {
        if (valid[lane] && seen[lane] != expected[lane]) {
          return fail("node %d: RDATA lane %d of beat %d of [%s] is 0x%02x, expected 0x%02x (RRESP %d)%s", node, lane,
                      beat, text, seen[lane], expected[lane], resp, note);
        }
      }
    }
    if (txn->must_match >= 0) {
      txn_t *write = &txns[txn->must_match];
      int64_t start;
      int64_t end;
      manager_beat(txn, beat, &start, &end);
      for (int64_t x = start; x < end; x++) {
        int wbeat = write->burst == BURST_FIXED ? write->len : manager_beat_of(write, x);
        int64_t wstart;
        int64_t wend;
        if (wbeat < 0 || wbeat > write->len) continue;
        manager_beat(write, wbeat, &wstart, &wend);
        if (x < wstart || x >= wend) continue;
        if (!write->wstrb[wbeat * MAX_LANES + x % write->port_bytes]) continue;
        if (seen[x % txn->port_bytes] != write->wdata[wbeat * MAX_LANES + x % write->port_bytes]) {
          return fail("node %d: read [%s] returns 0x%02x at 0x%llx, not the last same-ID write's 0x%02x", node, text,
                      seen[x % txn->port_bytes], (long long)x,
                      write->wdata[wbeat * MAX_LANES + x % write->port_bytes]);
        }
      }
    }
  } else {
    made_up_seen[node] = 1;
    stats[GX_STAT_MADE_UP]++;
  }
  if (resp == RESP_EXOKAY) return fail("node %d: EXOKAY on [%s]", node, text);
  stats[GX_STAT_RBEATS]++;
  txn->beats_out++;
  read_in_progress[node] = last ? -1 : handle;
  if (last) {
    txn->done = 1;
    if (txn->must_match >= 0) txns[txn->must_match].keep--;
    queue_pop(node, DIR_READ, id);
    free(txn->floor);
    txn->floor = NULL;
  }
  return 0;
}

static int expected_bresp(txn_t *txn, int keep, int *resp, char *why, size_t why_size) {
  *resp = RESP_OKAY;
  if (txn->target < 0) {
    *resp = RESP_DECERR;
    return 0;
  }
  for (int p = txn->first_piece; p < txn->first_piece + txn->pieces; p++) {
    piece_t *piece = &pieces[p];
    if (piece->bresp_seen == 1 || (piece->bresp_seen >= 2 && piece->bresp_seen - 2 < keep)) {
      *resp = worse(*resp, piece->bresp);
    } else if (piece->state == PIECE_RESET_HIT || piece->state == PIECE_MADE_UP || piece->bresp_seen) {
      *resp = worse(*resp, RESP_SLVERR);
    } else if (piece->state == PIECE_WAITING && reset_eligible(piece)) {
      piece->state = PIECE_MADE_UP;
      stats[GX_STAT_MADE_UP]++;
      *resp = worse(*resp, RESP_SLVERR);
    } else {
      snprintf(why, why_size, "piece %d (addr 0x%llx) has no BRESP from target %d", piece->index,
               (long long)piece->addr, piece->target);
      return -1;
    }
  }
  return 0;
}

// Raise the visibility floor of every byte the write performed
static void raise_floors(txn_t *txn) {
  for (int p = txn->first_piece; p < txn->first_piece + txn->pieces; p++) {
    piece_t *piece = &pieces[p];
    if (!piece->committed) continue;
    for (int t = 0; t < piece->beats; t++) {
      int64_t start;
      int64_t end;
      target_beat(piece, t, &start, &end);
      for (int64_t x = start; x < end; x++) {
        page_t *page;
        if (!piece->strb[t * MAX_LANES + x % tgt_bytes[piece->target]]) continue;
        page = find_page(piece->target, x, 1);
        if (page->floor[x & 0xFFF] < piece->version) page->floor[x & 0xFFF] = piece->version;
      }
    }
  }
}

static int late_bresp_fits(txn_t *txn, int resp) {
  int expected;
  char why[256];
  if (!txn_late(txn)) return 0;
  for (int keep = 0; keep < KEEP_LATE; keep++)
    if (expected_bresp(txn, keep, &expected, why, sizeof(why)) == 0 && expected == resp) return 1;
  return 0;
}

int gx_model_bresp(int node, int id, int resp) {
  int handle;
  txn_t *txn;
  int expected;
  char why[256];
  char text[256];
  if (id < 0 || id >= MAX_IDS || queue_head[node][DIR_WRITE][id] < 0) {
    return fail("node %d: B with ID 0x%02x, which has no write outstanding", node, id);
  }
  handle = queue_head[node][DIR_WRITE][id];
  txn = &txns[handle];
  txn_text(txn, text, sizeof(text));
  if (txn->beats_in != txn->len + 1) {
    return fail("node %d: B for [%s] after %d of %d W beats", node, text, txn->beats_in, txn->len + 1);
  }
  if (resp == RESP_EXOKAY) return fail("node %d: EXOKAY on [%s]", node, text);
  if (!(txn->mesh_hit && resp == RESP_SLVERR)) {
    if (expected_bresp(txn, KEEP_LATE, &expected, why, sizeof(why)) < 0) {
      return fail("node %d: B of [%s] too early: %s", node, text, why);
    }
    if (resp != expected && !late_bresp_fits(txn, resp)) {
      char note[256];
      reset_note(txn, note, sizeof(note));
      return fail("node %d: BRESP %d for [%s], expected %d%s", node, resp, text, expected, note);
    }
  }
  raise_floors(txn);
  txn->done = 1;
  stats[GX_STAT_BRESPS]++;
  queue_pop(node, DIR_WRITE, id);
  return 0;
}

// Target port

static const char *piece_state_name(int state) {
  static const char *names[] = {"waiting", "presented", "done", "reset-hit", "made-up", "dropped"};
  return names[state];
}

static void piece_text(const piece_t *piece, char *text, size_t size) {
  snprintf(text, size, "piece %d of %s from node %d id 0x%02x: addr 0x%010llx len %d size %d %s cache %d prot %d qos %d",
           piece->index, piece->write ? "write" : "read", piece->source, piece->manager_id, (long long)piece->addr,
           piece->len, piece->size, piece->burst == BURST_FIXED ? "FIXED" : "INCR", txns[piece->txn].cache,
           txns[piece->txn].prot, txns[piece->txn].qos);
}

#define MAX_PORT_IDS 16

// An ID stays in flight until its last response leaves the reorder buffer, which the model cannot
// see. An ID with a piece not yet answered at its target is surely still in flight.
static int id_answer_owed(int node, int write, int id, int before) {
  for (int h = queue_head[node][write][id]; h >= 0 && h < before; h = txns[h].next) {
    if (txns[h].orphan || txns[h].mesh_hit || txns[h].target < 0) continue;
    for (int p = txns[h].first_piece; p < txns[h].first_piece + txns[h].pieces; p++)
      if (pieces[p].state == PIECE_WAITING || pieces[p].state == PIECE_PRESENTED) return 1;
  }
  return 0;
}

// IDs other than the transaction's own that are surely in flight with a transaction accepted
// before it, or -1 when an earlier transaction of its own ID is outstanding, since then it brings
// no new ID
static int ids_before(int node, int write, int handle) {
  int count = 0;
  int own = txns[handle].id;
  if (queue_head[node][write][own] != handle) return -1;
  for (int id = 0; id < MAX_IDS; id++)
    if (id != own && id_answer_owed(node, write, id, handle)) count++;
  return count;
}

static int may_skip(const piece_t *piece) {
  const txn_t *txn = &txns[piece->txn];
  return txn->orphan || txn->mesh_hit || reset_eligible(piece);
}

// The next waiting piece of each source's flow that matches a presentation, and how many
// sources had one. With open_only, only bursts whose class is still open count. A burst whose
// class is open may turn out to be of the other class, so it holds back no other.
static int find_waiting(int node, int crit, int write, int64_t addr, int len, int size, int burst, int cache,
                        int prot, int qos, int open_only, int *count) {
  int found = -1;
  *count = 0;
  for (int source = 0; source < num_nodes; source++) {
    for (int p = flow_head[node][source][crit][write]; p >= 0; p = pieces[p].next) {
      piece_t *piece = &pieces[p];
      txn_t *txn = &txns[piece->txn];
      if (piece->state != PIECE_WAITING) continue;
      if (piece->addr == addr && piece->len == len && piece->size == size && piece->burst == burst &&
          txn->cache == cache && txn->prot == prot && txn->qos == qos && (!open_only || txn->class_open)) {
        found = p;
        (*count)++;
        break;
      }
      if (!may_skip(piece) && !txn->class_open) break;
    }
  }
  return found;
}

static void flow_unlink(int p) {
  piece_t *piece = &pieces[p];
  int *head = &flow_head[piece->target][piece->source][piece->crit][piece->write];
  int *tail = &flow_tail[piece->target][piece->source][piece->crit][piece->write];
  int before = -1;
  for (int q = *head; q >= 0; before = q, q = pieces[q].next) {
    if (q != p) continue;
    if (before < 0) *head = piece->next;
    else pieces[before].next = piece->next;
    if (*tail == p) *tail = before;
    break;
  }
  piece->next = -1;
}

// Pieces of one source stay in acceptance order, which is the order of their handles
static void flow_insert(int p) {
  piece_t *piece = &pieces[p];
  int *head = &flow_head[piece->target][piece->source][piece->crit][piece->write];
  int *tail = &flow_tail[piece->target][piece->source][piece->crit][piece->write];
  int before = -1;
  int q = *head;
  while (q >= 0 && q < p) {
    before = q;
    q = pieces[q].next;
  }
  piece->next = q;
  if (before < 0) *head = p;
  else pieces[before].next = p;
  if (q < 0) *tail = p;
}

static void flip_class(int handle) {
  txn_t *txn = &txns[handle];
  for (int p = txn->first_piece; p < txn->first_piece + txn->pieces; p++) {
    flow_unlink(p);
    pieces[p].crit = !txn->crit;
    flow_insert(p);
  }
  txn->crit = !txn->crit;
  stats[GX_STAT_CLASS_CHANGED]++;
}

int gx_model_tgt_req(int node, int write, int id, int64_t addr, int len, int size, int burst, int lock, int cache,
                     int prot, int qos, int64_t time) {
  int crit;
  int found = -1;
  int found_count = 0;
  char text[512];
  if (id < 0 || id >= 2 * ret_id_share) {
    return fail("target %d: %s ID 0x%02x outside 0..%d", node, write ? "AW" : "AR", id, 2 * ret_id_share - 1);
  }
  crit = id >= ret_id_share;
  found = find_waiting(node, crit, write, addr, len, size, burst, cache, prot, qos, 0, &found_count);
  if (found_count == 0) {
    int other_count;
    int other = find_waiting(node, !crit, write, addr, len, size, burst, cache, prot, qos, 1, &other_count);
    if (other_count == 1) {
      flip_class(pieces[other].txn);
      found = find_waiting(node, crit, write, addr, len, size, burst, cache, prot, qos, 0, &found_count);
    }
  }
  if (found_count == 0) {
    int shown = 0;
    for (int source = 0; source < num_nodes; source++) {
      for (int p = flow_head[node][source][!crit][write]; p >= 0; p = pieces[p].next) {
        piece_t *piece = &pieces[p];
        txn_t *txn = &txns[piece->txn];
        if (piece->state == PIECE_WAITING && piece->addr == addr && piece->len == len && piece->size == size &&
            piece->burst == burst && txn->cache == cache && txn->prot == prot && txn->qos == qos) {
          piece_text(piece, text, sizeof(text));
          return fail("target %d: %s presented with ID %d, which is in the %s half", node, text, id,
                      crit ? "critical" : "bulk");
        }
      }
    }
    for (int p = 0; p < piece_count; p++) {
      piece_t *piece = &pieces[p];
      txn_t *txn = &txns[piece->txn];
      if (piece->target == node && piece->write == write && piece->state == PIECE_DROPPED && txn->cut_reset &&
          txn->cut_time == txn->accept_time && piece->addr == addr && piece->len == len && piece->size == size &&
          piece->burst == burst && txn->cache == cache && txn->prot == prot && txn->qos == qos) {
        piece_text(piece, text, sizeof(text));
        return fail("target %d: %s presented, though initiator %d took it at %lld ps, %lld ps before its reset at "
                    "%lld ps",
                    node, text, txn->node, (long long)txn->accept_time, (long long)(txn->cut_reset - txn->accept_time),
                    (long long)txn->cut_reset);
      }
    }
    size_t used = 0;
    text[0] = 0;
    for (int source = 0; source < num_nodes && shown < 3; source++) {
      int p = flow_head[node][source][crit][write];
      while (p >= 0 && pieces[p].state != PIECE_WAITING) p = pieces[p].next;
      if (p >= 0) {
        char one[256];
        piece_text(&pieces[p], one, sizeof(one));
        used += (size_t)snprintf(text + used, sizeof(text) - used, "; next from node %d is %s", source, one);
        if (used >= sizeof(text)) break;
        shown++;
      }
    }
    return fail("target %d: unexpected %s id 0x%02x addr 0x%010llx len %d size %d burst %d cache %d prot %d qos %d%s",
                node, write ? "AW" : "AR", id, (long long)addr, len, size, burst, cache, prot, qos, text);
  }
  if (found_count > 1) {
    return fail("target %d: %s addr 0x%010llx matches pieces of %d sources (testbench attributes not unique)", node,
                write ? "AW" : "AR", (long long)addr, found_count);
  }

  // Pieces passed over were dropped or answered by a reset
  {
    piece_t *piece = &pieces[found];
    for (int p = flow_head[node][piece->source][crit][write]; p != found; p = pieces[p].next) {
      if (pieces[p].state != PIECE_WAITING || txns[pieces[p].txn].class_open) continue;
      if (txns[pieces[p].txn].orphan || txns[pieces[p].txn].mesh_hit) {
        pieces[p].state = PIECE_DROPPED;
        stats[GX_STAT_DROPPED]++;
      } else {
        pieces[p].state = PIECE_MADE_UP;
        stats[GX_STAT_MADE_UP]++;
      }
    }
    while (flow_head[node][piece->source][crit][write] >= 0 &&
           pieces[flow_head[node][piece->source][crit][write]].state != PIECE_WAITING &&
           flow_head[node][piece->source][crit][write] != found) {
      flow_head[node][piece->source][crit][write] = pieces[flow_head[node][piece->source][crit][write]].next;
    }
  }

  {
    piece_t *piece = &pieces[found];
    int source = piece->source;
    int manager_id = piece->manager_id;
    int bound = pair_target_id[node][write][source][crit][manager_id];
    piece_text(piece, text, sizeof(text));
    txn_t *txn = &txns[piece->txn];
    txn->class_open = 0;
    piece->state = PIECE_PRESENTED;
    piece->target_id = id;
    piece->alias = found;
    piece->handle = found;
    if (in_mesh_reset && time > mesh_reset_time + mesh_reset_reach(node)) {
      return fail("target %d: %s presented while the mesh is in reset", node, text);
    }
    if (txn->mesh_hit && !in_mesh_reset && time > mesh_reset_time + mesh_reset_reach(node)) {
      return fail("target %d: %s presented after the mesh reset that lost it", node, text);
    }
    if (!txn->mesh_hit && mesh_hit_owed[node] > 0) {
      return fail("target %d: %s presented while %d responses owed since the mesh reset are outstanding", node, text,
                  mesh_hit_owed[node]);
    }
    if (txn->orphan) {
      if (reaccept_time[source] >= 0 && time > reaccept_time[source]) {
        return fail("target %d: %s of a reset initiator presented after that port took new requests", node, text);
      }
      orphans_owed[source]++;
      piece->orphan_owed = 1;
    }
    if (lock) return fail("target %d: AxLOCK set on %s", node, text);
    if (check_id_limit && piece->index == 0 && ids_before(source, write, piece->txn) >= MAX_PORT_IDS) {
      return fail("target %d: %s presented while %d other IDs accepted before it are in flight at its port", node,
                  text, ids_before(source, write, piece->txn));
    }
    if (bound >= 0 && bound != id) {
      return fail("target %d: %s uses ID %d while its pair (node %d, id 0x%02x) has responses owed on ID %d", node,
                  text, id, source, manager_id, bound);
    }
    if (bound < 0 && id_owed[node][write][id] > 0) {
      int owner = id_pair[node][write][id];
      return fail("target %d: %s takes ID %d, which pair (node %d, id 0x%02x) still holds", node, text, id,
                  owner / MAX_IDS, owner % MAX_IDS);
    }
    pair_target_id[node][write][source][crit][manager_id] = id;
    id_pair[node][write][id] = source * MAX_IDS + manager_id;
    id_owed[node][write][id]++;
    stats[GX_STAT_TGT_PIECES]++;
  }
  return found;
}

static void release_id(piece_t *piece) {
  int node = piece->target;
  int id = piece->target_id;
  if (piece->mesh_owed) {
    piece->mesh_owed = 0;
    mesh_hit_owed[node]--;
  }
  if (piece->orphan_owed) {
    piece->orphan_owed = 0;
    orphans_owed[piece->source]--;
  }
  if (id < 0 || id_owed[node][piece->write][id] == 0) return;
  if (--id_owed[node][piece->write][id] == 0) {
    id_pair[node][piece->write][id] = -1;
    pair_target_id[node][piece->write][piece->source][piece->crit][piece->manager_id] = -1;
  }
}

// Does W beat t of a piece carry these bytes and strobes?
static int beat_matches(const piece_t *piece, int t, const uint8_t *bytes, const uint8_t *strobes) {
  const txn_t *txn = &txns[piece->txn];
  int lenient = txn->orphan || txn->mesh_hit;
  int64_t start;
  int64_t end;
  int64_t window;
  target_beat(piece, t, &start, &end);
  window = align_down(start, tgt_bytes[piece->target]);
  for (int lane = 0; lane < tgt_bytes[piece->target]; lane++) {
    int64_t x = window + lane;
    int j;
    int mlane;
    int want_strb;
    if (x < start || x >= end) continue;
    j = manager_beat_for(piece, t, x);
    mlane = (int)(x % txn->port_bytes);
    want_strb = j < txn->beats_in ? txn->wstrb[j * MAX_LANES + mlane] : 0;
    if (strobes[lane] != want_strb && !(lenient && !strobes[lane])) return 0;
    if (strobes[lane] && bytes[lane] != txn->wdata[j * MAX_LANES + mlane]) return 0;
  }
  return 1;
}

// Do the W beats before beat t, as the bound piece took them, and this beat fit the piece?
static int beats_match(const piece_t *piece, const piece_t *bound, int t, const uint8_t *bytes,
                       const uint8_t *strobes) {
  for (int u = 0; u < t; u++) {
    if (!beat_matches(piece, u, &bound->data[u * MAX_LANES], &bound->strb[u * MAX_LANES])) return 0;
  }
  return beat_matches(piece, t, bytes, strobes);
}

// Pieces of one burst with the same AW are told apart by their W data. A beat with sparse strobes
// can fit several of them, so every beat is checked: when beat t does not fit the bound piece, the
// handle moves to the oldest waiting piece that the beats so far and this one fit, the pieces passed
// over count as answered by a reset, and any later presentation of the same AW still waiting for
// its W data moves along in order.
static void choose_by_data(int handle, int t, const uint8_t *bytes, const uint8_t *strobes) {
  int first = pieces[handle].alias;
  piece_t *head = &pieces[first];
  int node = head->target;
  int crit = head->crit;
  int write = head->write;
  int chosen = -1;
  int bound[64];
  int bound_count = 0;
  int pool[64];
  int pool_count = 0;
  int saved_id[64];
  int saved_orphan[64];
  int saved_mesh[64];
  if (beat_matches(head, t, bytes, strobes) || !(txns[head->txn].orphan || txns[head->txn].mesh_hit ||
                                                 reset_window(head))) {
    return;
  }

  // Oldest match, passing only pieces a reset may have answered
  for (int p = head->next; p >= 0; p = pieces[p].next) {
    piece_t *piece = &pieces[p];
    int open = piece->state == PIECE_PRESENTED && piece->beats_seen == 0 && piece->handle >= 0;
    if (piece->state != PIECE_WAITING && !open) {
      if (piece->state == PIECE_PRESENTED) break;
      continue;
    }
    if (same_aw(piece, head) && beats_match(piece, head, t, bytes, strobes)) {
      chosen = p;
      break;
    }
    if (!may_skip(piece) && !(open && reset_window(piece))) break;
  }
  if (chosen < 0) return;

  // Presentations of this AW still waiting for W data, oldest first, and the pieces they move to
  for (int p = first; p >= 0 && bound_count < 64; p = pieces[p].next) {
    piece_t *piece = &pieces[p];
    if (piece->state == PIECE_PRESENTED && (piece->beats_seen == 0 || p == first) && piece->handle >= 0 &&
        same_aw(piece, head)) {
      bound[bound_count] = piece->handle;
      saved_id[bound_count] = piece->target_id;
      saved_orphan[bound_count] = piece->orphan_owed;
      saved_mesh[bound_count] = piece->mesh_owed;
      bound_count++;
    }
  }
  for (int p = chosen; p >= 0 && pool_count < bound_count; p = pieces[p].next) {
    piece_t *piece = &pieces[p];
    if (same_aw(piece, head) && (piece->state == PIECE_WAITING || (piece->state == PIECE_PRESENTED &&
                                                                   piece->beats_seen == 0 && piece->handle >= 0))) {
      pool[pool_count++] = p;
    }
  }
  if (pool_count < bound_count) return;

  // The beats taken so far go with the first presentation
  if (t > 0) {
    memcpy(pieces[pool[0]].data, head->data, (size_t)t * MAX_LANES);
    memcpy(pieces[pool[0]].strb, head->strb, (size_t)t * MAX_LANES);
  }

  // Rebind, then retire the pieces passed over
  for (int k = 0; k < bound_count; k++) {
    piece_t *piece = &pieces[pieces[bound[k]].alias];
    piece->state = PIECE_WAITING;
    piece->handle = -1;
    piece->target_id = -1;
    piece->orphan_owed = 0;
    piece->mesh_owed = 0;
    piece->beats_seen = 0;
  }
  for (int k = 0; k < bound_count; k++) {
    piece_t *piece = &pieces[pool[k]];
    piece->state = PIECE_PRESENTED;
    piece->handle = bound[k];
    piece->target_id = saved_id[k];
    piece->orphan_owed = saved_orphan[k];
    piece->mesh_owed = saved_mesh[k];
    piece->beats_seen = k == 0 ? t : 0;
    pieces[bound[k]].alias = pool[k];
  }
  for (int p = first; p >= 0 && p != chosen; p = pieces[p].next) {
    if (pieces[p].state != PIECE_WAITING) continue;
    pieces[p].state = txns[pieces[p].txn].orphan || txns[pieces[p].txn].mesh_hit ? PIECE_DROPPED : PIECE_MADE_UP;
    stats[pieces[p].state == PIECE_DROPPED ? GX_STAT_DROPPED : GX_STAT_MADE_UP]++;
  }
  while (flow_head[node][head->source][crit][write] >= 0 &&
         pieces[flow_head[node][head->source][crit][write]].state != PIECE_WAITING &&
         pieces[flow_head[node][head->source][crit][write]].state != PIECE_PRESENTED) {
    flow_head[node][head->source][crit][write] = pieces[flow_head[node][head->source][crit][write]].next;
  }
}

// Check W beat t of a piece against the manager's bytes, and keep it for the commit
// After a mesh reset a W beat at the target carries whole flits of the manager's bytes or the
// port's zero-strobe fill, and once the fill has started every later beat of the piece is fill
static int check_fill(piece_t *piece, int t, int64_t start, int64_t end, int64_t window, const uint8_t *strobes,
                      const char *text) {
  txn_t *txn = &txns[piece->txn];
  int port = tgt_bytes[piece->target];
  int chunk = port < flit_bytes ? port : flit_bytes;
  int fill = 0;
  for (int first = 0; first < port; first += chunk) {
    int wanted = 0;
    int matched = 0;
    for (int lane = first; lane < first + chunk; lane++) {
      int64_t x = window + lane;
      int j;
      if (x < start || x >= end) continue;
      j = manager_beat_for(piece, t, x);
      if (j >= txn->beats_in || !txn->wstrb[j * MAX_LANES + x % txn->port_bytes]) continue;
      wanted++;
      if (strobes[lane]) matched++;
    }
    if (matched != 0 && matched != wanted) {
      return fail("target %d: W beat %d of %s after a mesh reset has %d of the %d manager strobes of lanes %d to %d",
                  piece->target, t, text, matched, wanted, first, first + chunk - 1);
    }
    if (matched != 0 && piece->filled) {
      return fail("target %d: W beat %d of %s carries manager bytes after a zero-strobe fill beat", piece->target, t,
                  text);
    }
    if (wanted != 0 && matched == 0) fill = 1;
  }
  if (fill) piece->filled = 1;
  return 0;
}

int gx_model_tgt_wbeat(int handle, const uint32_t *data, const uint32_t *strb, int last) {
  piece_t *piece;
  txn_t *txn;
  int port;
  int t;
  int lenient;
  uint8_t bytes[MAX_LANES];
  uint8_t strobes[MAX_LANES];
  int64_t start;
  int64_t end;
  int64_t window;
  char text[256];
  lanes_from_words(data, bytes);
  strobes_from_words(strb, strobes);
  piece = &pieces[pieces[handle].alias];
  if (piece->state == PIECE_PRESENTED && piece->beats_seen < piece->beats) {
    choose_by_data(handle, piece->beats_seen, bytes, strobes);
  }

  piece = &pieces[pieces[handle].alias];
  txn = &txns[piece->txn];
  port = tgt_bytes[piece->target];
  t = piece->beats_seen;
  lenient = txn->orphan || txn->mesh_hit;
  piece_text(piece, text, sizeof(text));
  if (piece->state != PIECE_PRESENTED) {
    return fail("target %d: W beat for %s, which is %s", piece->target, text, piece_state_name(piece->state));
  }
  if (t >= piece->beats) return fail("target %d: extra W beat for %s", piece->target, text);
  if (last != (t == piece->len)) return fail("target %d: WLAST %d on beat %d of %s", piece->target, last, t, text);
  target_beat(piece, t, &start, &end);
  window = align_down(start, port);
  if (txn->mesh_hit && !txn->orphan && check_fill(piece, t, start, end, window, strobes, text) < 0) return -1;
  for (int lane = 0; lane < port; lane++) {
    int64_t x = window + lane;
    int inside = x >= start && x < end;
    if (!inside) {
      if (strobes[lane]) {
        return fail("target %d: WSTRB lane %d set outside beat %d [0x%llx, 0x%llx) of %s", piece->target, lane, t,
                    (long long)start, (long long)end, text);
      }
      continue;
    }
    {
      int j = manager_beat_for(piece, t, x);
      int mlane = (int)(x % txn->port_bytes);
      int have = j < txn->beats_in;
      int want_strb = have ? txn->wstrb[j * MAX_LANES + mlane] : 0;
      if (!have && !lenient) {
        return fail("target %d: W beat %d of %s carries byte 0x%llx before the manager sent it", piece->target, t,
                    text, (long long)x);
      }
      if (strobes[lane] != want_strb && !(lenient && !strobes[lane])) {
        char note[160] = "";
        if (txn->cut_reset && txn->cut_time != txn->accept_time && j == txn->beats_in) {
          snprintf(note, sizeof(note), ", that beat taken at %lld ps, %lld ps before the reset at %lld ps",
                   (long long)txn->cut_time, (long long)(txn->cut_reset - txn->cut_time), (long long)txn->cut_reset);
        }
        return fail("target %d: WSTRB lane %d of beat %d of %s is %d, expected %d (byte 0x%llx of manager beat %d, "
                    "%d of %d beats taken at the initiator%s%s)",
                    piece->target, lane, t, text, strobes[lane], want_strb, (long long)x, j, txn->beats_in,
                    txn->len + 1, txn->orphan ? ", initiator reset since" : txn->mesh_hit ? ", mesh reset since" : "",
                    note);
      }
      if (strobes[lane] && bytes[lane] != txn->wdata[j * MAX_LANES + mlane]) {
        return fail("target %d: WDATA lane %d of beat %d of %s is 0x%02x, expected 0x%02x", piece->target, lane, t,
                    text, bytes[lane], txn->wdata[j * MAX_LANES + mlane]);
      }
      piece->data[t * MAX_LANES + lane] = bytes[lane];
      piece->strb[t * MAX_LANES + lane] = strobes[lane];
    }
  }
  piece->beats_seen++;
  stats[GX_STAT_TGT_WBEATS]++;
  return 0;
}

static int check_performed_order(piece_t *piece) {
  int *last = &last_performed[piece->target][piece->write][piece->source][piece->manager_id];
  if (*last > (int)(piece - pieces)) {
    char text[256];
    piece_text(piece, text, sizeof(text));
    return fail("target %d: %s performed after a later piece of the same manager ID", piece->target, text);
  }
  *last = (int)(piece - pieces);
  return 0;
}

// The subordinate performs a write piece and will answer resp
int gx_model_tgt_commit(int handle, int resp) {
  piece_t *piece = &pieces[pieces[handle].alias];
  char text[256];
  piece_text(piece, text, sizeof(text));
  if (piece->state != PIECE_PRESENTED || piece->beats_seen != piece->beats) {
    return fail("target %d: commit of %s in state %s with %d of %d W beats", piece->target, text,
                piece_state_name(piece->state), piece->beats_seen, piece->beats);
  }
  if (check_performed_order(piece) < 0) return -1;
  if (resp == RESP_SLVERR || resp == RESP_DECERR) return 0;
  piece->version = ++version_counter;
  piece->committed = 1;
  for (int t = 0; t < piece->beats; t++) {
    int64_t start;
    int64_t end;
    target_beat(piece, t, &start, &end);
    for (int64_t x = start; x < end; x++) {
      int lane = (int)(x % tgt_bytes[piece->target]);
      page_t *page;
      if (!piece->strb[t * MAX_LANES + lane]) continue;
      page = find_page(piece->target, x, 1);
      page->data[x & 0xFFF] = piece->data[t * MAX_LANES + lane];
      page->version[x & 0xFFF] = piece->version;
    }
  }
  return 0;
}

static void note_response(int node, int handle, int beat, int64_t time) {
  handshake_t *entry = &recent[node][recent_count[node] % MAX_RECENT];
  entry->handle = handle;
  entry->beat = beat;
  entry->time = time;
  recent_count[node]++;
}

int gx_model_tgt_bresp(int handle, int resp, int64_t time) {
  piece_t *piece = &pieces[pieces[handle].alias];
  char text[256];
  piece_text(piece, text, sizeof(text));
  if (piece->state != PIECE_PRESENTED) {
    return fail("target %d: B accepted for %s in state %s", piece->target, text, piece_state_name(piece->state));
  }
  note_response(piece->target, handle, -1, time);
  piece->bresp = resp;
  piece->bresp_seen = 1;
  piece->state = PIECE_DONE;
  release_id(piece);
  if (resp == RESP_SLVERR || resp == RESP_DECERR) {
    if (!txns[piece->txn].mesh_hit) log_event(resp == RESP_SLVERR ? 2 : 3, piece->target, 1, piece->crit, piece->addr);
  } else if (resp == RESP_EXOKAY) {
    if (!txns[piece->txn].mesh_hit) log_event(5, piece->target, 1, piece->crit, piece->addr);
    stats[GX_STAT_EXOKAY_WRITES]++;
  }
  stats[GX_STAT_TGT_BRESPS]++;
  return 0;
}

// The subordinate starts a read piece: its data is taken from memory now
int gx_model_tgt_serve(int handle) {
  piece_t *piece = &pieces[pieces[handle].alias];
  txn_t *txn = &txns[piece->txn];
  int port = tgt_bytes[piece->target];
  char text[256];
  piece_text(piece, text, sizeof(text));
  if (piece->state != PIECE_PRESENTED || piece->served) {
    return fail("target %d: serve of %s in state %s", piece->target, text, piece_state_name(piece->state));
  }
  if (check_performed_order(piece) < 0) return -1;
  piece->served = 1;
  for (int t = 0; t < piece->beats; t++) {
    int64_t start;
    int64_t end;
    target_beat(piece, t, &start, &end);
    for (int64_t x = start; x < end; x++) {
      uint32_t version;
      uint8_t value = memory_byte(piece->target, x, &version);
      piece->data[t * MAX_LANES + x % port] = value;
      if (txn->floor && !txn->orphan && !txn->mesh_hit) {
        int64_t offset = x - txn->floor_base;
        if (offset >= 0 && offset < txn->floor_bytes && version < txn->floor[offset]) {
          return fail("target %d: %s reads byte 0x%llx at version %u, older than write %u answered before the read",
                      piece->target, text, (long long)x, version, txn->floor[offset]);
        }
      }
    }
  }
  return 0;
}

void gx_model_tgt_rdata(int handle, int beat, uint32_t *data) {
  piece_t *piece = &pieces[pieces[handle].alias];
  for (int w = 0; w < MAX_LANES / 4; w++) data[w] = 0;
  for (int lane = 0; lane < tgt_bytes[piece->target]; lane++) {
    data[lane / 4] |= (uint32_t)piece->data[beat * MAX_LANES + lane] << (8 * (lane % 4));
  }
}

// Address of target beat t, for the subordinate's error windows
int64_t gx_model_tgt_beat_addr(int handle, int beat) {
  int64_t start;
  int64_t end;
  target_beat(&pieces[pieces[handle].alias], beat, &start, &end);
  return start;
}

int gx_model_tgt_rbeat(int handle, int beat, int resp, int last, int64_t time) {
  piece_t *piece = &pieces[pieces[handle].alias];
  char text[256];
  piece_text(piece, text, sizeof(text));
  if (piece->state != PIECE_PRESENTED || !piece->served) {
    return fail("target %d: R beat accepted for %s in state %s", piece->target, text, piece_state_name(piece->state));
  }
  if (beat != piece->beats_seen || beat >= piece->beats) {
    return fail("target %d: R beat %d of %s out of order", piece->target, beat, text);
  }
  if (last != (beat == piece->len)) {
    return fail("target %d: testbench RLAST %d on beat %d of %s", piece->target, last, beat, text);
  }
  note_response(piece->target, handle, beat, time);
  piece->beat_resp[beat] = (uint8_t)resp;
  piece->beat_seen[beat] = 1;
  piece->beats_seen++;
  if ((resp == RESP_SLVERR || resp == RESP_DECERR) && !piece->error_logged) {
    piece->error_logged = 1;
    if (!txns[piece->txn].mesh_hit) log_event(resp == RESP_SLVERR ? 2 : 3, piece->target, 0, piece->crit, piece->addr);
  }
  if (resp == RESP_EXOKAY && !piece->exokay_logged) {
    piece->exokay_logged = 1;
    if (!txns[piece->txn].mesh_hit) log_event(5, piece->target, 0, piece->crit, piece->addr);
  }
  stats[GX_STAT_TGT_RBEATS]++;
  if (piece->beats_seen == piece->beats) {
    if (piece->exokay_logged) stats[GX_STAT_EXOKAY_READS]++;
    if (piece->exokay_logged && piece->error_logged) stats[GX_STAT_EXOKAY_WITH_ERROR]++;
    piece->state = PIECE_DONE;
    release_id(piece);
  }
  return 0;
}

// Resets

// A handshake is dropped when its port reset falls before the next falling edge of the port
// clock. We leave a picosecond open either side of that edge, for the rounding of odd periods.
static int handshake_cut(int64_t lead, int64_t period) { return lead >= 0 && 2 * lead < period - 1; }

// R beats and B taken up to two port cycles and six mesh cycles before a target reset may reach
// the target after it and be answered like ones not yet received. Those taken before the next
// falling edge of the port clock surely are.
static void overtake_responses(int node, int64_t time) {
  int64_t window = 2 * tgt_period[node] + 6 * mesh_period;
  int first = recent_count[node];
  while (first > 0 && recent_count[node] - first < MAX_RECENT &&
         time - recent[node][(first - 1) % MAX_RECENT].time <= window)
    first--;
  for (int k = first; k < recent_count[node]; k++) {
    const handshake_t *entry = &recent[node][k % MAX_RECENT];
    piece_t *piece = &pieces[pieces[entry->handle].alias];
    if (txns[piece->txn].done || !piece->beat_seen) continue;
    if (handshake_cut(time - entry->time, tgt_period[node])) {
      if (entry->beat >= 0) {
        piece->beat_seen[entry->beat] = 0;
        piece->beats_seen--;
      } else {
        piece->bresp_seen = 0;
      }
      if (piece->state == PIECE_DONE) {
        piece->state = PIECE_RESET_HIT;
        stats[GX_STAT_RESET_HIT]++;
      }
      piece->cut_time = entry->time;
      piece->cut_reset = time;
    } else if (entry->beat >= 0) {
      piece->beat_seen[entry->beat] = (uint8_t)(2 + k - first);
      piece->late = 1;
    } else {
      piece->bresp_seen = 2 + k - first;
      piece->late = 1;
    }
  }
  recent_count[node] = 0;
}

void gx_model_tgt_reset(int node, int64_t time) {
  if (episode_count[node] < MAX_EPISODES) {
    episodes[node][episode_count[node]].assert_time = time;
    episodes[node][episode_count[node]].release_time = -1;
    episode_count[node]++;
  }
  for (int p = 0; p < piece_count; p++) {
    piece_t *piece = &pieces[p];
    if (piece->target != node || piece->state != PIECE_PRESENTED) continue;
    release_id(piece);
    piece->state = PIECE_RESET_HIT;
    stats[GX_STAT_RESET_HIT]++;
  }
  overtake_responses(node, time);
  for (int d = 0; d < 2; d++)
    for (int id = 0; id < MAX_IDS; id++) {
      id_owed[node][d][id] = 0;
      id_pair[node][d][id] = -1;
    }
  for (int d = 0; d < 2; d++)
    for (int s = 0; s < MAX_NODES; s++)
      for (int c = 0; c < 2; c++)
        for (int id = 0; id < MAX_IDS; id++) pair_target_id[node][d][s][c][id] = -1;
}

void gx_model_tgt_release(int node, int64_t time) {
  if (episode_count[node] > 0) episodes[node][episode_count[node] - 1].release_time = time;
}

// Requests and the W beat taken at the last rising edge of the port clock are dropped when the
// reset falls before the next falling edge
static void drop_cut_requests(int node, int64_t time) {
  for (int d = 0; d < 2; d++)
    for (int id = 0; id < MAX_IDS; id++)
      for (int h = queue_head[node][d][id]; h >= 0; h = txns[h].next) {
        txn_t *txn = &txns[h];
        if (!handshake_cut(time - txn->accept_time, init_period[node])) continue;
        txn->cut_time = txn->accept_time;
        txn->cut_reset = time;
        for (int p = txn->first_piece; txn->target >= 0 && p < txn->first_piece + txn->pieces; p++) {
          if (pieces[p].state != PIECE_WAITING) continue;
          pieces[p].state = PIECE_DROPPED;
          stats[GX_STAT_DROPPED]++;
        }
      }
  if (last_wbeat_txn[node] >= 0 && handshake_cut(time - last_wbeat_time[node], init_period[node])) {
    txn_t *txn = &txns[last_wbeat_txn[node]];
    if (!txn->cut_reset) {
      txn->beats_in--;
      txn->cut_time = last_wbeat_time[node];
      txn->cut_reset = time;
    }
  }
  last_wbeat_txn[node] = -1;
}

void gx_model_init_reset(int node, int64_t time) {
  // An asynchronous port loses a cut handshake with its crossing, or the initiator may still take it
  if (time >= 0 && !init_async[node]) drop_cut_requests(node, time);
  last_wbeat_txn[node] = -1;
  reaccept_time[node] = -1;
  for (int p = 0; p < piece_count; p++) {
    piece_t *piece = &pieces[p];
    if (piece->source != node || piece->state != PIECE_PRESENTED || txns[piece->txn].done) continue;
    if (!piece->orphan_owed) {
      piece->orphan_owed = 1;
      orphans_owed[node]++;
    }
  }
  for (int d = 0; d < 2; d++) {
    for (int id = 0; id < MAX_IDS; id++) {
      for (int h = queue_head[node][d][id]; h >= 0; h = txns[h].next) {
        // An unmapped request still in the input buffer or the crossing is dropped unlogged
        if (txns[h].target < 0 && !txns[h].mesh_hit) {
          decode_unsure_count = 1;
          decode_unsure_irq = 1;
          if (h == first_log_txn) decode_unsure_first = 1;
        }
        txns[h].orphan = 1;
        txns[h].done = 1;
        stats[GX_STAT_ORPHANED]++;
      }
      queue_head[node][d][id] = -1;
      queue_tail[node][d][id] = -1;
    }
  }
  w_order_head[node] = w_order_tail[node];
  read_in_progress[node] = -1;
}

void gx_model_mesh_reset(int asserted, int64_t time) {
  in_mesh_reset = asserted;
  if (!asserted) return;
  mesh_reset_time = time;
  reset_registers();
  for (int p = 0; p < piece_count; p++) {
    piece_t *piece = &pieces[p];
    if (piece->state != PIECE_PRESENTED || piece->mesh_owed) continue;
    piece->mesh_owed = 1;
    mesh_hit_owed[piece->target]++;
  }
  for (int node = 0; node < num_nodes; node++) {
    made_up_seen[node] = 0;
    for (int d = 0; d < 2; d++)
      for (int id = 0; id < MAX_IDS; id++)
        for (int h = queue_head[node][d][id]; h >= 0; h = txns[h].next) {
          if (!txns[h].mesh_hit) stats[GX_STAT_MESH_HIT]++;
          txns[h].mesh_hit = 1;
        }
  }
}

// Outstanding work

int gx_model_outstanding(int node) {
  int count = 0;
  for (int d = 0; d < 2; d++)
    for (int id = 0; id < MAX_IDS; id++)
      for (int h = queue_head[node][d][id]; h >= 0; h = txns[h].next) count++;
  return count;
}

int gx_model_owed(int node) {
  int count = 0;
  for (int d = 0; d < 2; d++)
    for (int id = 0; id < MAX_IDS; id++) count += id_owed[node][d][id];
  return count;
}

void gx_model_check_id_limit(int on) { check_id_limit = on; }

// Pieces of a transaction seen at their target port
int gx_model_presented(int handle) {
  int count = 0;
  for (int p = txns[handle].first_piece; txns[handle].target >= 0 && p < txns[handle].first_piece + txns[handle].pieces;
       p++)
    if (pieces[p].state != PIECE_WAITING) count++;
  return count;
}

// W beats of a write seen at its target ports, and the beats of its pieces in all
int gx_model_tgt_wbeats_seen(int handle, int *total) {
  int seen = 0;
  *total = 0;
  for (int p = txns[handle].first_piece; txns[handle].target >= 0 && p < txns[handle].first_piece + txns[handle].pieces;
       p++) {
    seen += pieces[p].beats_seen;
    *total += pieces[p].beats;
  }
  return seen;
}

// IDs of one direction in flight at an initiator port
int gx_model_ids_out(int node, int write) {
  int count = 0;
  for (int id = 0; id < MAX_IDS; id++)
    if (queue_head[node][write][id] >= 0) count++;
  return count;
}

// Return IDs of one direction and class with responses owed at a target port
int gx_model_tgt_ids(int node, int write, int crit) {
  int count = 0;
  for (int entry = 0; entry < ret_id_share; entry++)
    if (id_owed[node][write][crit * ret_id_share + entry] > 0) count++;
  return count;
}

// Transactions still outstanding, with the state of their pieces
void gx_model_dump(int node, int limit) {
  int shown = 0;
  char text[256];
  for (int h = 0; h < txn_count && shown < limit; h++) {
    txn_t *txn = &txns[h];
    if (txn->done || (node >= 0 && txn->node != node)) continue;
    txn_text(txn, text, sizeof(text));
    printf("outstanding: [%s], %d of %d beats%s\n", text, txn->write ? txn->beats_in : txn->beats_out, txn->len + 1,
           txn->mesh_hit ? ", hit by the mesh reset" : "");
    for (int p = txn->first_piece; txn->target >= 0 && p < txn->first_piece + txn->pieces; p++) {
      piece_text(&pieces[p], text, sizeof(text));
      printf("  %s: %s, target ID %d, %d of %d beats, B %s\n", text, piece_state_name(pieces[p].state),
             pieces[p].target_id, pieces[p].beats_seen, pieces[p].beats, pieces[p].bresp_seen ? "seen" : "not seen");
    }
    shown++;
  }
  fflush(stdout);
}

// Every transaction answered and every piece accounted for
int gx_model_final_check(void) {
  char text[256];
  for (int h = 0; h < txn_count; h++) {
    txn_t *txn = &txns[h];
    if (!txn->done) {
      txn_text(txn, text, sizeof(text));
      return fail("never answered: [%s], %d of %d beats", text, txn->write ? txn->beats_in : txn->beats_out,
                  txn->len + 1);
    }
  }
  for (int p = 0; p < piece_count; p++) {
    piece_t *piece = &pieces[p];
    txn_t *txn = &txns[piece->txn];
    int optional = txn->orphan || txn->mesh_hit;
    if (piece->state == PIECE_PRESENTED && !optional) {
      piece_text(piece, text, sizeof(text));
      return fail("target %d: %s still owes its response", piece->target, text);
    }
    if (piece->state == PIECE_WAITING && !optional) {
      piece_text(piece, text, sizeof(text));
      return fail("target %d: %s never presented and never answered", piece->target, text);
    }
  }
  return 0;
}

// Release the buffers of finished transactions and pieces
void gx_model_collect(void) {
  for (int h = 0; h < txn_count; h++) {
    txn_t *txn = &txns[h];
    if (!txn->done || txn->keep > 0 || !txn->wdata) continue;
    if (txn->orphan || txn->mesh_hit) continue;
    free(txn->wdata);
    free(txn->wstrb);
    txn->wdata = NULL;
    txn->wstrb = NULL;
  }
  for (int p = 0; p < piece_count; p++) {
    piece_t *piece = &pieces[p];
    if (!piece->data) continue;
    if (!txns[piece->txn].done) continue;
    if (piece->state == PIECE_PRESENTED || piece->state == PIECE_WAITING) continue;
    free(piece->data);
    free(piece->strb);
    free(piece->beat_resp);
    free(piece->beat_seen);
    piece->data = NULL;
    piece->strb = NULL;
    piece->beat_resp = NULL;
    piece->beat_seen = NULL;
  }
}

// The critical latency bound shares this file's DPI build
#include "gx_bound.c"

// So does the scan of value dumps for the four-state test
#include "gx_tb_xscan.c"
