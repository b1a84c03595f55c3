// =============================================================================
// pk_model.h : Pukaki-FIC transaction-level reference model
// =============================================================================

#ifndef PK_MODEL_H
#define PK_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Limits
// -----------------------------------------------------------------------------

#define PKM_MAX_DEVS      16
#define PKM_MAX_REPLICAS  2048
#define PKM_MAX_PKT_BYTES 9216

// -----------------------------------------------------------------------------
// Prediction outcome of one ingress packet
// -----------------------------------------------------------------------------

enum pkm_outcome {
  PKM_DELIVER      = 0,  // delivered unless admission or descriptors refuse it
  PKM_DROP_UNMAPPED = 1,
  PKM_DROP_MC_EMPTY = 2,
  PKM_DROP_OVERSIZE = 3
};

typedef struct {
  int dst_dev;      // device id
  int port;         // egress port at that device
  int tc;           // traffic class
  int src_sysport;  // {source device, source port}
  int voq;          // {VOQ port, class} at the source
} pkm_replica_t;

// -----------------------------------------------------------------------------
// Configuration mirror
// -----------------------------------------------------------------------------

// profile: 1 reduced, 0 full; mesh: 1 mesh build
void pkm_init(int devs, int mesh, int reduced);
void pkm_core_reset(int dev);
void pkm_apb_write(int dev, int addr, uint32_t data, int strb);

// The last TBL_CMD write was refused by the table owner
void pkm_table_refused(int dev);

// Returns 1 and the value when the model knows what a read must return
int pkm_expect_read(int dev, int addr, uint32_t *value);

// Returns 1 when the address is listed in the register map
int pkm_addr_listed(int addr);

uint32_t pkm_reg(int dev, int addr);
uint32_t pkm_table(int dev, int table, int entry);

// -----------------------------------------------------------------------------
// Prediction
// -----------------------------------------------------------------------------

// tuser is the 33-bit ingress sideband. Returns the outcome and fills up to
// max replicas (one for unicast).
int pkm_predict(int dev, uint64_t tuser, int len, pkm_replica_t *out, int max, int *count);

// As pkm_predict, with group_entry in place of the packet's MC_GROUP entry
// when it is not negative. A group rewritten under traffic sends each packet
// to the old list or to the new one, and this predicts either.
int pkm_predict_with(int dev, uint64_t tuser, int len, int64_t group_entry, pkm_replica_t *out, int max,
                     int *count);

// -----------------------------------------------------------------------------
// Ideal shares
// -----------------------------------------------------------------------------

#define PKM_MAX_SOURCES 2048

// Weighted max-min shares of one capacity among n sources, each limited to
// its demand. Rates are in any one unit.
void pkm_maxmin(int n, const double *weight, const double *demand, double capacity, double *share);

#ifdef __cplusplus
}
#endif

#endif
