// Worst-case network latency of critical packet flows, computed as the architecture document's
// section "Latency bound" derives it, and the margins that the testbench measured against it

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gx_bound.h"

#define BOUND_NODES 16
#define BOUND_FLOWS 64
#define BOUND_PACKET_FLOWS (2 * BOUND_FLOWS)
#define BOUND_LINKS (BOUND_NODES * BOUND_NODES + 2 * BOUND_NODES)
#define BOUND_LIMIT 65535
#define BOUND_ROUNDS 10000
#define CRIT_WRITE_TRACKERS 16
#define BULK_BURST_BEATS 16
#define BUCKET_DEPTH_MIN 18

// Target pipeline figures. Change them with the target: cycles from RLAST or BVALID to the
// response packet's timestamp, cycles from a write tail's ejection to its AW, the bulk ARs that
// can be ahead of a critical AR at the port, and W beats buffered between staging and port.
#define RESPONSE_BUILD_CYCLES 4
#define WRITE_ISSUE_CYCLES 4
#define AR_AHEAD 2
#define W_BUFFER_BEATS 3

typedef struct {
  int initiator;
  int target;
  int write;
  int beats_min;
  int beats_max;
} bound_flow_t;

typedef struct {
  int declared;
  int port_bits;
  int ar_wait;
  int aw_wait;
  int w_wait;
  int read_time;
  int write_time;
} bound_target_t;

// Terms of one target, from the last round of the solver
typedef struct {
  int64_t response_bound;
  int reads_alive;
  double read_beats;
  double read_wait;
  int writes_staged;
  double write_beats;
  double write_time;
  int writes_alive;
} bound_terms_t;

static int bound_mesh_x;
static int bound_mesh_y;
static int bound_flit_bits;
static int bound_link_stages;
static int bound_ret_id_share;
static int bound_read_queue;
static int bound_write_stage;
static int bound_response_share;
static double bound_rho[BOUND_NODES];
static int bound_sigma[BOUND_NODES];
static bound_target_t bound_targets[BOUND_NODES];
static bound_flow_t bound_flows[BOUND_FLOWS];
static int bound_num_flows;
static int bound_solved;
static char bound_message[512];
static char bound_text[256];

// Per packet flow: 2 * flow for the request, 2 * flow + 1 for its response
static int64_t bound[BOUND_PACKET_FLOWS];
static int64_t bound_packets[BOUND_PACKET_FLOWS];
static int64_t bound_worst_latency[BOUND_PACKET_FLOWS];
static int64_t bound_worst_margin[BOUND_PACKET_FLOWS];
static int bound_component[BOUND_PACKET_FLOWS];

// Per target and initiator, from the last round of the solver
static bound_terms_t bound_terms[BOUND_NODES];
static double bound_delta[BOUND_NODES];
static double bound_burst[BOUND_NODES];

static const char *bound_packet_names[4] = {"read request", "write request", "read response", "write response"};

void gx_bound_init(int x, int y, int flits, int stages, int ret_id_share, int crit_read_queue, int write_stage_crit,
                   int crit_response_slots) {
  bound_mesh_x = x;
  bound_mesh_y = y;
  bound_flit_bits = flits;
  bound_link_stages = stages;
  bound_ret_id_share = ret_id_share;
  bound_read_queue = crit_read_queue;
  bound_write_stage = write_stage_crit;
  bound_response_share = crit_response_slots;
  bound_num_flows = 0;
  bound_solved = 0;
  bound_message[0] = 0;
  memset(bound_targets, 0, sizeof(bound_targets));
  memset(bound_terms, 0, sizeof(bound_terms));
  for (int node = 0; node < BOUND_NODES; node++) {
    bound_rho[node] = 0;
    bound_sigma[node] = BUCKET_DEPTH_MIN;
  }
}

// Register fields as written, clamped as the interface document states
void gx_bound_set_regulator(int node, int rate, int depth) {
  bound_rho[node] = (rate > 1024 ? 1024 : rate) / 1024.0;
  bound_sigma[node] = depth < BUCKET_DEPTH_MIN ? BUCKET_DEPTH_MIN : depth;
  bound_solved = 0;
}

void gx_bound_set_target(int node, int port_bits, int ar_wait, int aw_wait, int w_wait, int read_time,
                         int write_time) {
  bound_target_t *target = &bound_targets[node];
  target->declared = 1;
  target->port_bits = port_bits;
  target->ar_wait = ar_wait;
  target->aw_wait = aw_wait;
  target->w_wait = w_wait;
  target->read_time = read_time;
  target->write_time = write_time;
  bound_solved = 0;
}

int gx_bound_add_flow(int initiator, int target, int write, int beats_min, int beats_max) {
  if (bound_num_flows == BOUND_FLOWS) return -1;
  bound_flows[bound_num_flows] = (bound_flow_t){initiator, target, write, beats_min, beats_max};
  bound_packets[2 * bound_num_flows] = bound_packets[2 * bound_num_flows + 1] = 0;
  bound_worst_latency[2 * bound_num_flows] = bound_worst_latency[2 * bound_num_flows + 1] = 0;
  bound_solved = 0;
  return bound_num_flows++;
}

const char *gx_bound_message(void) { return bound_message; }

static int bound_hops(int a, int b) { return abs(a % bound_mesh_x - b % bound_mesh_x) + abs(a / bound_mesh_x - b / bound_mesh_x); }

static int bound_source_of(int packet) {
  const bound_flow_t *flow = &bound_flows[packet / 2];
  return packet % 2 ? flow->target : flow->initiator;
}

static int bound_destination_of(int packet) {
  const bound_flow_t *flow = &bound_flows[packet / 2];
  return packet % 2 ? flow->initiator : flow->target;
}

static int bound_flits_of(int packet) {
  const bound_flow_t *flow = &bound_flows[packet / 2];
  int data = packet % 2 ? !flow->write : flow->write;
  return 1 + (data ? flow->beats_max : 0);
}

static const char *bound_name_of(int packet) { return bound_packet_names[2 * (packet % 2) + bound_flows[packet / 2].write]; }

// Links of the XY route: the injection link, the mesh links and the ejection link
static int bound_route_links(int packet, int *links) {
  int node = bound_source_of(packet);
  int destination = bound_destination_of(packet);
  int count = 0;
  links[count++] = BOUND_NODES * BOUND_NODES + node;
  while (node != destination) {
    int next;
    if (node % bound_mesh_x != destination % bound_mesh_x) {
      next = node % bound_mesh_x < destination % bound_mesh_x ? node + 1 : node - 1;
    } else {
      next = node / bound_mesh_x < destination / bound_mesh_x ? node + bound_mesh_x : node - bound_mesh_x;
    }
    links[count++] = node * BOUND_NODES + next;
    node = next;
  }
  links[count++] = BOUND_NODES * BOUND_NODES + BOUND_NODES + destination;
  return count;
}

static int bound_find(int packet) {
  while (bound_component[packet] != packet) packet = bound_component[packet] = bound_component[bound_component[packet]];
  return packet;
}

// Packet flows that share a link, followed transitively, form one component
static void bound_build_components(void) {
  int owner[BOUND_LINKS];
  int links[2 * BOUND_NODES + 2];
  for (int link = 0; link < BOUND_LINKS; link++) owner[link] = -1;
  for (int packet = 0; packet < 2 * bound_num_flows; packet++) bound_component[packet] = packet;
  for (int packet = 0; packet < 2 * bound_num_flows; packet++) {
    int count = bound_route_links(packet, links);
    for (int index = 0; index < count; index++) {
      int link = links[index];
      if (owner[link] < 0) owner[link] = packet;
      else bound_component[bound_find(packet)] = bound_find(owner[link]);
    }
  }
}

static int bound_port_beats(int node) {
  int ratio = bound_flit_bits / bound_targets[node].port_bits;
  return ratio < 1 ? 1 : ratio;
}

static int64_t bound_zero_load(int packet) { return 2 * bound_hops(bound_source_of(packet), bound_destination_of(packet)) + bound_flits_of(packet) + 1; }

// Largest charge of one read and one write piece of an initiator, taken before their timestamps
static double bound_pending_of(int node) {
  int read = 0;
  int write = 0;
  for (int f = 0; f < bound_num_flows; f++) {
    const bound_flow_t *flow = &bound_flows[f];
    if (flow->initiator != node) continue;
    if (flow->write && flow->beats_max + 2 > write) write = flow->beats_max + 2;
    if (!flow->write && flow->beats_max + 2 > read) read = flow->beats_max + 2;
  }
  return read + write;
}

// Pieces of one initiator and direction at one target whose timestamps fall in a window
typedef struct {
  int any;
  int beats_min;
  int beats_max;
  double request;
  double response;
} bound_group_t;

static bound_group_t bound_group(int initiator, int node, int write) {
  bound_group_t group = {0, 0, 0, 0, 0};
  for (int f = 0; f < bound_num_flows; f++) {
    const bound_flow_t *flow = &bound_flows[f];
    if (flow->initiator != initiator || flow->target != node || flow->write != write) continue;
    if (!group.any || flow->beats_min < group.beats_min) group.beats_min = flow->beats_min;
    if (flow->beats_max > group.beats_max) group.beats_max = flow->beats_max;
    if (bound[2 * f] > group.request) group.request = (double)bound[2 * f];
    if (bound[2 * f + 1] > group.response) group.response = (double)bound[2 * f + 1];
    group.any = 1;
  }
  return group;
}

// Charge of initiator i in a window, plus the piece that took its tokens before it
static double bound_window_flits(int initiator, double window) { return bound_sigma[initiator] + bound_rho[initiator] * window; }

// Pieces alive and the most beats they hold at a target, with the windows from the previous round.
// A read is in the critical read queue from ejection to its AR handshake and holds response
// staging until its response leaves. A write holds critical staging until its last W beat and a
// tracker until its response is built.
static void bound_target_terms(int node, bound_terms_t *terms) {
  const bound_target_t *target = &bound_targets[node];
  const bound_terms_t previous = *terms;
  int64_t response = 0;
  int reads = 0;
  int writes = 0;

  for (int f = 0; f < bound_num_flows; f++) {
    if (bound_flows[f].target != node) continue;
    if (bound[2 * f + 1] > response) response = bound[2 * f + 1];
    if (bound_flows[f].write) writes = 1;
    else reads = 1;
  }
  terms->response_bound = response;
  terms->reads_alive = 0;
  terms->read_beats = 0;
  terms->writes_staged = 0;
  terms->write_beats = 0;
  terms->writes_alive = 0;

  for (int i = 0; i < BOUND_NODES; i++) {
    bound_group_t read = bound_group(i, node, 0);
    bound_group_t write = bound_group(i, node, 1);
    if (read.any) {
      double queue = bound_window_flits(i, read.request + previous.read_wait);
      double staging = bound_window_flits(i, read.request + previous.read_wait + target->read_time +
                                                RESPONSE_BUILD_CYCLES + read.response);
      terms->reads_alive += (int)floor(queue / (read.beats_min + 2)) + 1;
      terms->read_beats += staging * read.beats_max / (read.beats_max + 2) + read.beats_max;
    }
    if (write.any) {
      double staging = bound_window_flits(i, write.request + previous.write_time);
      double tracker = bound_window_flits(i, write.request + previous.write_time + target->write_time +
                                                RESPONSE_BUILD_CYCLES);
      terms->writes_staged += (int)floor(staging / (write.beats_min + 2)) + 1;
      terms->write_beats += staging * write.beats_max / (write.beats_max + 2) + write.beats_max;
      terms->writes_alive += (int)floor(tracker / (write.beats_min + 2)) + 1;
    }
  }

  // Ejection to the AR handshake: the reads ahead and the bulk ARs at the port, then the staging
  // rounds
  terms->read_wait = 0;
  if (reads) {
    double rounds = ceil(floor(terms->read_beats) / bound_response_share) - 1;
    terms->read_wait = (double)(terms->reads_alive + AR_AHEAD) * (target->ar_wait + 1) +
                       (rounds > 0 ? rounds : 0) * (target->read_time + RESPONSE_BUILD_CYCLES + (double)response);
  }

  // Ejection to the last W beat: one bulk AW and burst, then every staged critical write in order,
  // its own included. With more writes alive than trackers, each further round waits for a BRESP
  // and one AW.
  terms->write_time = 0;
  if (writes) {
    double rounds = ceil((double)terms->writes_alive / CRIT_WRITE_TRACKERS) - 1;
    terms->write_time = WRITE_ISSUE_CYCLES + (double)(terms->writes_staged + 1) * (target->aw_wait + 1) +
                        (BULK_BURST_BEATS + W_BUFFER_BEATS + floor(terms->write_beats)) * bound_port_beats(node) *
                            (target->w_wait + 1) +
                        (rounds > 0 ? rounds : 0) * (target->write_time + target->aw_wait + 2);
  }
  if (terms->read_wait < previous.read_wait) terms->read_wait = previous.read_wait;
  if (terms->write_time < previous.write_time) terms->write_time = previous.write_time;
}

// Longest time from a charge to the ejection of its response tail, per initiator
static void bound_windows(void) {
  for (int node = 0; node < BOUND_NODES; node++) bound_delta[node] = 0;
  for (int f = 0; f < bound_num_flows; f++) {
    const bound_flow_t *flow = &bound_flows[f];
    const bound_target_t *target = &bound_targets[flow->target];
    const bound_terms_t *terms = &bound_terms[flow->target];
    double time = (double)bound[2 * f] + bound[2 * f + 1] + RESPONSE_BUILD_CYCLES;
    time += flow->write ? terms->write_time + target->write_time : terms->read_wait + target->read_time;
    if (time > bound_delta[flow->initiator]) bound_delta[flow->initiator] = time;
  }
}

// Cost of one transaction of a flow with `beats` beats to a packet flow on the request or the
// response VC, split into the part its request side brings (near) and its response (far)
static void bound_costs(const bound_flow_t *flow, int beats, int response_vc, double *near, double *far) {
  int hold = 2 + 2 * bound_link_stages;
  int loop = 4 + 2 * bound_link_stages;
  int gap = 2 + bound_link_stages;
  int request_flits = flow->write ? 1 + beats : 1;
  int response_flits = flow->write ? 1 : 1 + beats;
  double reallocation = (double)gap * bound_hops(flow->initiator, flow->target) + 2.0 * loop;
  if (response_vc) {
    *near = (double)hold * request_flits;
    *far = (double)hold * response_flits + reallocation;
    return;
  }
  *near = (double)hold * request_flits + reallocation;
  *far = (double)hold * response_flits;
}

static int bound_flow_in(int f, int root) { return bound_find(2 * f) == root || bound_find(2 * f + 1) == root; }

// The bound of one packet flow from the current terms; -1 when the weighted rate reaches 1
static double bound_next(int packet, double *rate_out) {
  int root = bound_find(packet);
  int response_vc = packet % 2;
  double load = 0;
  double rate = 0;

  for (int i = 0; i < BOUND_NODES; i++) {
    double near_weight = 0;
    double far_weight = 0;
    double window = 0;
    int any = 0;
    for (int f = 0; f < bound_num_flows; f++) {
      const bound_flow_t *flow = &bound_flows[f];
      int ends[2] = {flow->beats_min, flow->beats_max};
      if (flow->initiator != i || !bound_flow_in(f, root)) continue;
      any = 1;
      for (int end = 0; end < 2; end++) {
        double near;
        double far;
        bound_costs(flow, ends[end], response_vc, &near, &far);
        if (near / (ends[end] + 2) > near_weight) near_weight = near / (ends[end] + 2);
        if (far / (ends[end] + 2) > far_weight) far_weight = far / (ends[end] + 2);
      }
      if ((double)bound[2 * f] > window) window = (double)bound[2 * f];
    }
    if (!any) continue;
    load += near_weight * (bound_burst[i] + bound_rho[i] * window);
    load += far_weight * (bound_burst[i] + bound_rho[i] * bound_delta[i]);
    rate += (near_weight + far_weight) * bound_rho[i];
  }
  *rate_out = rate;
  if (rate >= 1) return -1;
  return ceil(((double)bound_zero_load(packet) + bound_hops(bound_source_of(packet), bound_destination_of(packet)) + 2 + load) / (1 - rate));
}

// Capacity conditions. Every term only grows from round to round, so a condition that fails in
// any round also fails at the fixed point.
static int bound_capacity_check(void) {
  for (int node = 0; node < BOUND_NODES; node++) {
    const bound_terms_t *terms = &bound_terms[node];
    int readers = 0;
    int writers = 0;
    int initiators;
    for (int i = 0; i < BOUND_NODES; i++) {
      readers += bound_group(i, node, 0).any;
      writers += bound_group(i, node, 1).any;
    }
    initiators = readers > writers ? readers : writers;
    if (initiators > bound_ret_id_share) {
      snprintf(bound_message, sizeof(bound_message),
               "target %d: %d critical initiators in one direction, above the %d entries of a critical return-ID table", node, initiators,
               bound_ret_id_share);
      return -1;
    }
    if (terms->reads_alive > bound_read_queue) {
      snprintf(bound_message, sizeof(bound_message), "target %d: up to %d critical reads alive, above the %d entries of its queue",
               node, terms->reads_alive, bound_read_queue);
      return -1;
    }
    if ((int)floor(terms->write_beats) > bound_write_stage) {
      snprintf(bound_message, sizeof(bound_message),
               "target %d: up to %d beats of critical writes staged, above the %d slots of its critical write staging", node,
               (int)floor(terms->write_beats), bound_write_stage);
      return -1;
    }
  }
  return 0;
}

int gx_bound_solve(void) {
  double next[BOUND_PACKET_FLOWS];
  int changed = 1;
  int round;

  bound_solved = 0;
  for (int f = 0; f < bound_num_flows; f++) {
    const bound_flow_t *flow = &bound_flows[f];
    if (!bound_targets[flow->target].declared) {
      snprintf(bound_message, sizeof(bound_message), "flow %d: target %d has no stated figures", f, flow->target);
      return -1;
    }
    if (bound_rho[flow->initiator] <= 0) {
      snprintf(bound_message, sizeof(bound_message), "flow %d: initiator %d has a zero rate", f, flow->initiator);
      return -1;
    }
    if (flow->beats_min < 1 || flow->beats_max < flow->beats_min || flow->beats_max > 16) {
      snprintf(bound_message, sizeof(bound_message), "flow %d: beats %d to %d", f, flow->beats_min, flow->beats_max);
      return -1;
    }
  }
  bound_build_components();
  for (int node = 0; node < BOUND_NODES; node++) {
    bound_delta[node] = 0;
    bound_burst[node] = bound_sigma[node] + bound_pending_of(node);
    memset(&bound_terms[node], 0, sizeof(bound_terms[node]));
  }
  for (int packet = 0; packet < 2 * bound_num_flows; packet++) {
    int64_t h = bound_hops(bound_source_of(packet), bound_destination_of(packet));
    bound[packet] = bound_zero_load(packet) + h + 2;
  }

  for (round = 0; changed && round < BOUND_ROUNDS; round++) {
    changed = 0;
    for (int node = 0; node < BOUND_NODES; node++) {
      bound_terms_t before = bound_terms[node];
      if (!bound_targets[node].declared) continue;
      bound_target_terms(node, &bound_terms[node]);
      if (bound_terms[node].read_wait != before.read_wait || bound_terms[node].write_time != before.write_time) changed = 1;
    }
    if (bound_capacity_check() != 0) return -1;
    bound_windows();

    for (int packet = 0; packet < 2 * bound_num_flows; packet++) {
      double rate;
      next[packet] = bound_next(packet, &rate);
      if (next[packet] < 0) {
        snprintf(bound_message, sizeof(bound_message), "%s flow %d: weighted critical rate %.3f reaches 1, no bound",
                 bound_name_of(packet), packet / 2, rate);
        return -1;
      }
      if (next[packet] > BOUND_LIMIT) {
        snprintf(bound_message, sizeof(bound_message), "%s flow %d: bound passes %d cycles", bound_name_of(packet), packet / 2,
                 BOUND_LIMIT);
        return -1;
      }
    }
    for (int packet = 0; packet < 2 * bound_num_flows; packet++) {
      if ((int64_t)next[packet] > bound[packet]) {
        bound[packet] = (int64_t)next[packet];
        changed = 1;
      }
    }
  }
  if (changed) {
    snprintf(bound_message, sizeof(bound_message), "no fixed point after %d rounds", round);
    return -1;
  }
  for (int packet = 0; packet < 2 * bound_num_flows; packet++) bound_worst_margin[packet] = bound[packet];
  snprintf(bound_message, sizeof(bound_message), "%d flows settled after %d rounds", bound_num_flows, round);
  bound_solved = 1;
  return 0;
}

int gx_bound_reads_alive(int node) { return bound_terms[node].reads_alive; }
int gx_bound_write_beats(int node) { return (int)floor(bound_terms[node].write_beats); }
int gx_bound_writes_alive(int node) { return bound_terms[node].writes_alive; }
int gx_bound_read_beats(int node) { return (int)floor(bound_terms[node].read_beats); }
int gx_bound_read_wait(int node) { return (int)bound_terms[node].read_wait; }
int gx_bound_write_time(int node) { return (int)bound_terms[node].write_time; }

static int bound_packet_flow(int source, int destination, int msg) {
  int response = msg >= 2;
  int write = msg == 1 || msg == 3;
  int initiator = response ? destination : source;
  int target = response ? source : destination;
  for (int f = 0; f < bound_num_flows; f++) {
    if (bound_flows[f].initiator == initiator && bound_flows[f].target == target && bound_flows[f].write == write) return 2 * f + response;
  }
  return -1;
}

int gx_bound_of(int source, int destination, int msg) {
  int packet = bound_packet_flow(source, destination, msg);
  if (!bound_solved || packet < 0) return -1;
  return (int)bound[packet];
}

// The margin of this packet, negative when it is over the bound; INT32_MIN for an unknown flow and
// INT32_MAX when the setting has no bound, in which case the latency is still recorded
int gx_bound_record(int source, int destination, int msg, int latency) {
  int packet = bound_packet_flow(source, destination, msg);
  int64_t margin;
  if (packet < 0) return INT32_MIN;
  bound_packets[packet]++;
  if (latency > bound_worst_latency[packet]) bound_worst_latency[packet] = latency;
  if (!bound_solved) return INT32_MAX;
  margin = bound[packet] - latency;
  if (margin < bound_worst_margin[packet]) bound_worst_margin[packet] = margin;
  return (int)margin;
}

int gx_bound_flows(void) { return 2 * bound_num_flows; }

const char *gx_bound_flow_text(int packet) {
  double ratio = bound_worst_latency[packet] ? (double)bound[packet] / bound_worst_latency[packet] : 0;
  if (!bound_solved) {
    snprintf(bound_text, sizeof(bound_text), "%-14s %2d -> %2d: %7lld packets, no bound, worst %5lld", bound_name_of(packet),
             bound_source_of(packet), bound_destination_of(packet), (long long)bound_packets[packet],
             (long long)bound_worst_latency[packet]);
    return bound_text;
  }
  snprintf(bound_text, sizeof(bound_text), "%-14s %2d -> %2d: %7lld packets, bound %5lld, worst %5lld, ratio %6.1f",
           bound_name_of(packet), bound_source_of(packet), bound_destination_of(packet), (long long)bound_packets[packet],
           (long long)bound[packet], (long long)bound_worst_latency[packet], ratio);
  return bound_text;
}

// Terms of one target for the log
const char *gx_bound_target_text(int node) {
  const bound_terms_t *terms = &bound_terms[node];
  snprintf(bound_text, sizeof(bound_text),
           "target %2d: reads alive %d of %d, Q_r %.0f, write beats staged %d of %d, T_w %.0f, writes alive %d of %d", node,
           terms->reads_alive, bound_read_queue, terms->read_wait, (int)floor(terms->write_beats), bound_write_stage,
           terms->write_time, terms->writes_alive, CRIT_WRITE_TRACKERS);
  return bound_text;
}

// Flows measured, the largest latency and the smallest ratio of bound to latency
const char *gx_bound_summary(void) {
  int measured = 0;
  int64_t worst = 0;
  double smallest = 0;
  int smallest_packet = -1;
  for (int packet = 0; packet < 2 * bound_num_flows; packet++) {
    double ratio;
    if (!bound_packets[packet]) continue;
    measured++;
    if (bound_worst_latency[packet] > worst) worst = bound_worst_latency[packet];
    ratio = (double)bound[packet] / bound_worst_latency[packet];
    if (smallest_packet < 0 || ratio < smallest) {
      smallest = ratio;
      smallest_packet = packet;
    }
  }
  if (smallest_packet < 0) {
    snprintf(bound_text, sizeof(bound_text), "0 of %d packet flows measured", 2 * bound_num_flows);
    return bound_text;
  }
  if (!bound_solved) {
    snprintf(bound_text, sizeof(bound_text), "%d of %d packet flows measured, worst latency %lld cycles, no bound to compare with",
             measured, 2 * bound_num_flows, (long long)worst);
    return bound_text;
  }
  snprintf(bound_text, sizeof(bound_text),
           "%d of %d packet flows measured, worst latency %lld cycles, smallest ratio of bound to worst %.1f (%s %d -> %d)",
           measured, 2 * bound_num_flows, (long long)worst, smallest, bound_name_of(smallest_packet),
           bound_source_of(smallest_packet), bound_destination_of(smallest_packet));
  return bound_text;
}
