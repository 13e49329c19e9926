// DPI entry points of the critical latency bound
#ifndef GX_BOUND_H
#define GX_BOUND_H

#include <stdint.h>

// Inputs, with the target capacities of the build
void gx_bound_init(int x, int y, int flit_bits, int link_stages, int ret_id_share, int crit_read_queue,
                   int write_stage_crit, int crit_response_slots);
void gx_bound_set_regulator(int node, int rate, int depth);
void gx_bound_set_target(int node, int port_bits, int ar_wait, int aw_wait, int w_wait, int read_time,
                         int write_time);
int gx_bound_add_flow(int initiator, int target, int write, int beats_min, int beats_max);

// Bound per packet flow, msg as in the head (0 read request .. 3 write response)
int gx_bound_solve(void);
const char *gx_bound_message(void);
int gx_bound_of(int source, int destination, int msg);

// Target terms of the last solve, for sizing
int gx_bound_reads_alive(int node);
int gx_bound_write_beats(int node);
int gx_bound_writes_alive(int node);
int gx_bound_read_beats(int node);
int gx_bound_read_wait(int node);
int gx_bound_write_time(int node);

// Measured packets and the report
int gx_bound_record(int source, int destination, int msg, int latency);
int gx_bound_flows(void);
const char *gx_bound_flow_text(int flow);
const char *gx_bound_target_text(int node);
const char *gx_bound_summary(void);

#endif
