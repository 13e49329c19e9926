// Largest regulator rate with a latency bound, and the target capacities a critical load needs

#include <stdio.h>
#include <stdlib.h>

#include "gx_bound.h"

#define RATE_LIMIT 64
#define UNLIMITED 1000000

typedef struct {
  const char *name;
  int mesh;
  int flit_bits;
  const int *target_bits;
  const int *critical;
  int critical_count;
  const int *ports;
  int port_count;
} build_t;

// Port widths and the bound run's critical initiators and DDR-port targets
static const int large_target_bits[16] = {64, 128, 256, 512, 256, 256, 256, 256, 256, 256, 256, 256, 512, 256, 256, 256};
static const int large_critical[] = {0, 12, 1, 13};
static const int large_ports[] = {5, 7, 8, 10};
static const int small_target_bits[4] = {256, 512, 128, 64};
static const int small_critical[] = {2, 3};
static const int small_ports[] = {0, 1, 2, 3};

static const build_t builds[2] = {
    {"large", 4, 256, large_target_bits, large_critical, 4, large_ports, 4},
    {"small", 2, 128, small_target_bits, small_critical, 2, small_ports, 4},
};

static int ret_id_share;
static int read_queue;
static int write_stage;
static int response_share;

// The bound run's traffic pattern with the example's subordinate figures
static int admits(const build_t *build, int initiators, int rate, int depth, int beats_min, int beats_max, int queue,
                  int stage) {
  gx_bound_init(build->mesh, build->mesh, build->flit_bits, 0, ret_id_share, queue, stage, response_share);
  for (int node = 0; node < build->mesh * build->mesh; node++) gx_bound_set_target(node, build->target_bits[node], 3, 3, 3, 200, 120);
  for (int k = 0; k < initiators; k++) {
    gx_bound_set_regulator(build->critical[k], rate, depth);
    for (int t = 0; t < build->port_count; t++) {
      gx_bound_add_flow(build->critical[k], build->ports[t], 0, beats_min, beats_max);
      gx_bound_add_flow(build->critical[k], build->ports[t], 1, beats_min, beats_max);
    }
  }
  return gx_bound_solve() == 0;
}

// Largest critical reads alive and write beats staged at any DDR-port target, capacities unlimited
static int needs(const build_t *build, int initiators, int rate, int depth, int beats_min, int beats_max, int quiet) {
  int reads = 0;
  int beats = 0;
  int writes = 0;
  int staged = 0;
  if (!admits(build, initiators, rate, depth, beats_min, beats_max, UNLIMITED, UNLIMITED)) {
    if (!quiet) {
      printf("%s build, %d initiators at RATE %d, DEPTH %d, %d to %d beats: no bound with an unlimited read queue and write staging (%s)\n",
             build->name, initiators, rate, depth, beats_min, beats_max, gx_bound_message());
    }
    return 0;
  }
  for (int t = 0; t < build->port_count; t++) {
    if (gx_bound_reads_alive(build->ports[t]) > reads) reads = gx_bound_reads_alive(build->ports[t]);
    if (gx_bound_write_beats(build->ports[t]) > beats) beats = gx_bound_write_beats(build->ports[t]);
    if (gx_bound_writes_alive(build->ports[t]) > writes) writes = gx_bound_writes_alive(build->ports[t]);
    if (gx_bound_read_beats(build->ports[t]) > staged) staged = gx_bound_read_beats(build->ports[t]);
  }
  printf("%s build, %d initiators at RATE %d, DEPTH %d, %d to %d beats: needs a critical read queue of %d, %d beats of critical "
         "write staging, %d critical writes alive, %d read beats alive in the response staging\n",
         build->name, initiators, rate, depth, beats_min, beats_max, reads, beats, writes, staged);
  return 1;
}

int main(int argc, char **argv) {
  static const int beats[3][2] = {{1, 4}, {3, 4}, {4, 4}};
  const build_t *build = &builds[0];

  if (argc != 6 || (atoi(argv[1]) != 0 && atoi(argv[1]) != 1)) {
    fprintf(stderr, "usage: %s BUILD(0 large, 1 small) RET_ID_SHARE CRIT_READ_QUEUE WR_STAGE_CRIT CRIT_RESPONSE_SLOTS\n", argv[0]);
    return 2;
  }
  build = &builds[atoi(argv[1])];
  ret_id_share = atoi(argv[2]);
  read_queue = atoi(argv[3]);
  write_stage = atoi(argv[4]);
  response_share = atoi(argv[5]);

  // Capacities the required load needs, and where it has no bound, those of the largest rate that has one
  for (int initiators = 1; initiators <= build->critical_count; initiators++) {
    if (needs(build, initiators, 16, 18, 1, 4, 0)) continue;
    for (int rate = 15; rate >= 1; rate--) {
      if (needs(build, initiators, rate, 18, 1, 4, 1)) break;
    }
  }

  printf("%s build, return-ID share %d, critical read queue %d, critical write staging %d, critical response share %d: "
         "largest RATE in 1/1024 flit a cycle with a bound (up to %d), DEPTH 18\n",
         build->name, ret_id_share, read_queue, write_stage, response_share, RATE_LIMIT);
  for (int initiators = 1; initiators <= build->critical_count; initiators++) {
    for (int shape = 0; shape < 3; shape++) {
      int largest = 0;
      int gaps = 0;
      for (int rate = 1; rate <= RATE_LIMIT; rate++) {
        if (admits(build, initiators, rate, 18, beats[shape][0], beats[shape][1], read_queue, write_stage)) {
          if (largest != rate - 1) gaps = 1;
          largest = rate;
        }
      }
      admits(build, initiators, largest < RATE_LIMIT ? largest + 1 : RATE_LIMIT, 18, beats[shape][0], beats[shape][1], read_queue,
             write_stage);
      printf("%d initiators, %d to %d beats: %s%s", initiators, beats[shape][0], beats[shape][1], largest ? "" : "none",
             gaps ? " (not every smaller rate has a bound)" : "");
      if (largest) printf("%d", largest);
      printf(", %s: %s\n", largest < RATE_LIMIT ? "first refused" : "at the limit", gx_bound_message());
    }
  }
  return 0;
}
