// Largest regulator rate that has a latency bound in the bound run's traffic pattern

#include <stdio.h>

#include "gx_bound.h"

#define RATE_LIMIT 64

static const int critical_pool[] = {2, 15, 9, 4};
static const int ddr_ports[] = {5, 7, 8, 10};

// Same figures as the bound run of the large build
static int admits(int initiators, int rate, int beats_min, int beats_max) {
  gx_bound_init(4, 4, 256, 0);
  for (int node = 0; node < 16; node++) gx_bound_set_target(node, 256, 3, 3, 3, 200, 120);
  for (int k = 0; k < initiators; k++) {
    gx_bound_set_regulator(critical_pool[k], rate, 18);
    for (int t = 0; t < 4; t++) {
      gx_bound_add_flow(critical_pool[k], ddr_ports[t], 0, beats_min, beats_max);
      gx_bound_add_flow(critical_pool[k], ddr_ports[t], 1, beats_min, beats_max);
    }
  }
  return gx_bound_solve() == 0;
}

int main(void) {
  static const int beats[3][2] = {{1, 4}, {3, 4}, {4, 4}};
  printf("critical initiators, beats, largest RATE in 1/1024 flit per cycle with a bound (up to %d)\n", RATE_LIMIT);
  for (int initiators = 1; initiators <= 4; initiators++) {
    for (int shape = 0; shape < 3; shape++) {
      int largest = 0;
      int gaps = 0;
      for (int rate = 1; rate <= RATE_LIMIT; rate++) {
        if (admits(initiators, rate, beats[shape][0], beats[shape][1])) {
          if (largest != rate - 1) gaps = 1;
          largest = rate;
        }
      }
      admits(initiators, largest ? largest + 1 : 1, beats[shape][0], beats[shape][1]);
      printf("%d initiators, %d to %d beats: %s%s", initiators, beats[shape][0], beats[shape][1], largest ? "" : "none",
             gaps ? " (not every smaller rate has a bound)" : "");
      if (largest) printf("%d", largest);
      printf(", first refused: %s\n", gx_bound_message());
    }
  }
  return 0;
}
