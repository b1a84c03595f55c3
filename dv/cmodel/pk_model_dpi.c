// =============================================================================
// pk_model_dpi.c : DPI entry points of the reference model
// =============================================================================

#include <stdint.h>

#include "pk_model.h"

// Verilator compiles these as C++
#ifdef __cplusplus
extern "C" {
#endif

static pkm_replica_t replicas[PKM_MAX_REPLICAS];
static int replica_count;

void pkm_dpi_init(int devs, int mesh, int reduced) { pkm_init(devs, mesh, reduced); }

void pkm_dpi_core_reset(int dev) { pkm_core_reset(dev); }

void pkm_dpi_apb_write(int dev, int addr, int data, int strb) {
  pkm_apb_write(dev, addr, (uint32_t)data, strb);
}

void pkm_dpi_table_refused(int dev) { pkm_table_refused(dev); }

int pkm_dpi_expect_read(int dev, int addr, int *value) {
  uint32_t v = 0;
  int known = pkm_expect_read(dev, addr, &v);
  *value = (int)v;
  return known;
}

int pkm_dpi_addr_listed(int addr) { return pkm_addr_listed(addr); }

int pkm_dpi_reg(int dev, int addr) { return (int)pkm_reg(dev, addr); }

int pkm_dpi_table(int dev, int table, int entry) { return (int)pkm_table(dev, table, entry); }

int pkm_dpi_predict(int dev, long long tuser, int len, int *count) {
  int outcome = pkm_predict(dev, (uint64_t)tuser, len, replicas, PKM_MAX_REPLICAS, &replica_count);
  *count = replica_count;
  return outcome;
}

int pkm_dpi_predict_with(int dev, long long tuser, int len, int group_entry, int *count) {
  int outcome = pkm_predict_with(dev, (uint64_t)tuser, len, (int64_t)group_entry, replicas, PKM_MAX_REPLICAS,
                                 &replica_count);
  *count = replica_count;
  return outcome;
}

void pkm_dpi_replica(int index, int *dst_dev, int *port, int *tc, int *src_sysport, int *voq) {
  if (index < 0 || index >= replica_count) index = 0;
  *dst_dev = replicas[index].dst_dev;
  *port = replicas[index].port;
  *tc = replicas[index].tc;
  *src_sysport = replicas[index].src_sysport;
  *voq = replicas[index].voq;
}

// Sources of one share computation, added one at a time
static double share_weight[PKM_MAX_SOURCES];
static double share_demand[PKM_MAX_SOURCES];
static double share_result[PKM_MAX_SOURCES];
static int share_sources;

void pkm_dpi_share_clear(void) { share_sources = 0; }

int pkm_dpi_share_add(double weight, double demand) {
  if (share_sources >= PKM_MAX_SOURCES) return -1;
  share_weight[share_sources] = weight;
  share_demand[share_sources] = demand;
  return share_sources++;
}

void pkm_dpi_share_solve(double capacity) {
  pkm_maxmin(share_sources, share_weight, share_demand, capacity, share_result);
}

double pkm_dpi_share(int index) {
  if (index < 0 || index >= share_sources) return 0.0;
  return share_result[index];
}

#ifdef __cplusplus
}
#endif
