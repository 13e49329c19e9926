// DPI entry points of the gx_noc reference model
#ifndef GX_MODEL_H
#define GX_MODEL_H

#include <stdint.h>

enum {
  GX_STAT_READS,
  GX_STAT_WRITES,
  GX_STAT_UNMAPPED,
  GX_STAT_PIECES,
  GX_STAT_WBEATS,
  GX_STAT_RBEATS,
  GX_STAT_BRESPS,
  GX_STAT_TGT_PIECES,
  GX_STAT_TGT_WBEATS,
  GX_STAT_TGT_RBEATS,
  GX_STAT_TGT_BRESPS,
  GX_STAT_MADE_UP,
  GX_STAT_RESET_HIT,
  GX_STAT_DROPPED,
  GX_STAT_ORPHANED,
  GX_STAT_MESH_HIT,
  GX_STAT_EXOKAY_READS,
  GX_STAT_EXOKAY_WRITES,
  GX_STAT_EXOKAY_WITH_ERROR,
  GX_STAT_CLASS_CHANGED,
  GX_STAT_LAST
};

// Build, registers and messages
void gx_model_init(int x, int y, int flit_bits, int regions, int share, int same);
void gx_model_set_port(int node, int init_bits, int tgt_bits, int init_is_async, int tgt_is_async);
void gx_model_set_periods(int64_t mesh_ps, int node, int64_t init_ps, int64_t tgt_ps);
const char *gx_model_message(void);
int gx_model_errors(void);
int64_t gx_model_stat(int which);
int gx_model_hops(int source, int target);
int gx_model_apb_write(int addr, int data, int strb);
int gx_model_apb_read(int addr, int *data, int *mask);
int gx_model_irq(void);
int gx_model_decode(int64_t addr);
void gx_model_stray(int node, int write);

// Initiator ports
int gx_model_req(int node, int write, int id, int64_t addr, int len, int size, int burst, int lock, int cache,
                 int prot, int qos, int64_t time);
int gx_model_txn_done(int handle);
void gx_model_must_match(int read, int write);
int gx_model_wbeat(int node, const uint32_t *data, const uint32_t *strb, int last, int64_t time);
int gx_model_rbeat(int node, int id, const uint32_t *data, int resp, int last);
int gx_model_bresp(int node, int id, int resp);

// Target ports
int gx_model_tgt_req(int node, int write, int id, int64_t addr, int len, int size, int burst, int lock, int cache,
                     int prot, int qos, int64_t time);
int gx_model_tgt_wbeat(int handle, const uint32_t *data, const uint32_t *strb, int last);
int gx_model_tgt_commit(int handle, int resp);
int gx_model_tgt_bresp(int handle, int resp, int64_t time);
int gx_model_tgt_serve(int handle);
void gx_model_tgt_rdata(int handle, int beat, uint32_t *data);
int64_t gx_model_tgt_beat_addr(int handle, int beat);
int gx_model_tgt_rbeat(int handle, int beat, int resp, int last, int64_t time);

// Resets
void gx_model_tgt_reset(int node, int64_t time);
void gx_model_tgt_release(int node, int64_t time);
void gx_model_init_reset(int node, int64_t time);
void gx_model_mesh_reset(int asserted, int64_t time);

// Full tables
void gx_model_check_id_limit(int on);
int gx_model_presented(int handle);
int gx_model_tgt_wbeats_seen(int handle, int *total);
int gx_model_ids_out(int node, int write);
int gx_model_tgt_ids(int node, int write, int crit);

// Progress and the end of a test
int gx_model_outstanding(int node);
int gx_model_owed(int node);
int gx_model_final_check(void);
void gx_model_dump(int node, int limit);
void gx_model_collect(void);

#endif
