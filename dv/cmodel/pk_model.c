// =============================================================================
// pk_model.c : Pukaki-FIC transaction-level reference model
// =============================================================================

#include "pk_model.h"

#include <stdlib.h>
#include <string.h>

// -----------------------------------------------------------------------------
// Register map
// -----------------------------------------------------------------------------

enum access { ACC_RW, ACC_RO, ACC_WO, ACC_W1C, ACC_RO_KNOWN, ACC_RO_STATUS };

typedef struct {
  int offset;
  int count;   // registers in the array, stride 4
  int access;
  uint32_t mask;
  uint32_t reset;
} reg_desc_t;

#define REG_ID_VALUE 0x504B4643u

#define REG_ID          0x0000
#define REG_BUILD       0x0004
#define REG_DEV_ID      0x0010
#define REG_TBL_ADDR    0x0300
#define REG_TBL_WDATA   0x0304
#define REG_TBL_CMD     0x0308
#define REG_TBL_RDATA   0x030C
#define REG_IRQ_STATUS  0x0400
#define REG_FREE_PAGES  0x0410

#define TBL_CMD_READ  1
#define TBL_CMD_WRITE 2

// Configuration and command registers. Status and counters are listed with
// ACC_RO_STATUS: their values come from the traffic, not from the model.
static const reg_desc_t reg_map[] = {
  {0x0000, 1,  ACC_RO_KNOWN,  0xFFFFFFFFu, REG_ID_VALUE},  // ID
  {0x0004, 1,  ACC_RO_KNOWN,  0xFFFFFFFFu, 0},             // BUILD, set by pkm_init
  {0x0008, 1,  ACC_RW,        0xFFFFFFFFu, 0},             // SCRATCH
  {0x0010, 1,  ACC_RW,        0x0000007Fu, 0},             // DEV_ID
  {0x0014, 1,  ACC_RW,        0x000000FFu, 20},            // PKT_OVERHEAD
  {0x0018, 1,  ACC_RW,        0x0000FFFFu, 64},            // STATUS_INTERVAL
  {0x001C, 1,  ACC_RW,        0x0000FFFFu, 256},           // KEEPALIVE
  {0x0020, 1,  ACC_RW,        0x0000FFFFu, 0x0410},        // LINK_CREDITS
  {0x0024, 1,  ACC_RW,        0x000000FFu, 32},            // SPRAY_THRESHOLD
  {0x0028, 1,  ACC_RW,        0x0000FFFFu, 4096},          // REACH_AGE
  {0x002C, 1,  ACC_RW,        0x0000FFFFu, 1200},          // LOSS_TIMEOUT
  {0x0030, 1,  ACC_RW,        0x0000FFFFu, 200},           // LOSS_TICK
  {0x0034, 1,  ACC_RW,        0x0000FFFFu, 8192},          // SYNC_GUARD
  {0x0038, 1,  ACC_RW,        0x0000FFFFu, 16384},         // SETUP_TIMEOUT
  {0x003C, 1,  ACC_RW,        0x0000FFFFu, 0},             // RTT_INTERVAL
  {0x0040, 1,  ACC_RW,        0x0000FFFFu, 2048},          // REO_QUOTA
  {0x0044, 1,  ACC_RW,        0x007F7F7Fu, 0},             // MESH_PEER
  {0x0048, 1,  ACC_RW,        0xFFFFFFFFu, 0x22222222u},   // ALPHA
  {0x004C, 1,  ACC_RW,        0x0000FFFFu, 8192},          // SETTLE_WAIT
  {0x0050, 4,  ACC_RW,        0xFFFFFFFFu, 0},             // PEER_ENABLE0..3
  {0x0060, 1,  ACC_RW,        0x000001FFu, 0x002},         // PAGE_FACTOR
  {0x0064, 1,  ACC_RW,        0x0000FFFFu, 128},           // PEER_LOSS_TICK
  {0x0068, 1,  ACC_RW,        0x00000001u, 1},             // DEV_SHARE
  {0x0080, 8,  ACC_RW,        0x00007FFFu, 0},             // MC_PAGE_LIMIT0..7
  {0x00A0, 8,  ACC_RW,        0x00007FFFu, 0},             // MC_DESC_LIMIT0..7
  {0x00C0, 8,  ACC_RW,        0x0000FFFFu, 2048},          // QUANTUM0..7
  {0x0100, 32, ACC_RW,        0x0000FFFFu, 0x5355},        // PORT_RATE0..31
  {0x0180, 32, ACC_RW,        0x001FFFFFu, 262144},        // PAUSE_THRESHOLD0..31
  {0x0200, 1,  ACC_WO,        0x00001FFFu, 0},             // FLUSH
  {0x0210, 1,  ACC_RW,        0x00001FFFu, 0},             // SETUP_VOQ
  {0x0214, 1,  ACC_RW,        0x00001F7Fu, 0},             // SETUP_PEER
  {0x0218, 1,  ACC_RW,        0x0000FFFFu, 0},             // SETUP_RATE
  {0x021C, 1,  ACC_RW,        0x00007FFFu, 0},             // SETUP_MIN
  {0x0220, 1,  ACC_WO,        0x000001FFu, 0},             // SETUP_CMD
  {0x0224, 1,  ACC_RO_STATUS, 0xFFFFFFFFu, 0},             // SETUP_STATUS
  {0x0300, 1,  ACC_RW,        0x000FFFFFu, 0},             // TBL_ADDR
  {0x0304, 1,  ACC_RW,        0xFFFFFFFFu, 0},             // TBL_WDATA
  {0x0308, 1,  ACC_WO,        0x00000003u, 0},             // TBL_CMD
  {0x030C, 1,  ACC_RO_KNOWN,  0xFFFFFFFFu, 0},             // TBL_RDATA
  {0x0400, 1,  ACC_W1C,       0x000000FFu, 0},             // IRQ_STATUS
  {0x0404, 1,  ACC_RW,        0x000000FFu, 0},             // IRQ_ENABLE
  {0x0410, 1,  ACC_RO_STATUS, 0x00007FFFu, 0},             // FREE_PAGES
  {0x0414, 1,  ACC_RO_STATUS, 0x00007FFFu, 0},             // FREE_DESCS
  {0x0418, 1,  ACC_RO_STATUS, 0x00000FFFu, 0},             // REO_FREE_SLOTS
  {0x041C, 1,  ACC_RO_STATUS, 0x00000FFFu, 0},             // LINK_UP
  {0x0420, 4,  ACC_RO_STATUS, 0xFFFFFFFFu, 0},             // PEER_SYNCED0..3
  {0x1000, 6,  ACC_RO_STATUS, 0xFFFFFFFFu, 0},             // ING_*
  {0x1020, 2,  ACC_RO_STATUS, 0xFFFFFFFFu, 0},             // BUF_*
  {0x1030, 4,  ACC_RO_STATUS, 0xFFFFFFFFu, 0},             // VOQ_*
  {0x1040, 2,  ACC_RO_STATUS, 0xFFFFFFFFu, 0},             // SCHED_BURST, SCHED_PARKED
  {0x1050, 2,  ACC_RO_STATUS, 0xFFFFFFFFu, 0},             // SEG_CELL_SENT, SEG_PKT_DISCARDED
  {0x1060, 1,  ACC_RO_STATUS, 0xFFFFFFFFu, 0},             // FTX_NO_ROUTE
  {0x1070, 4,  ACC_RO_STATUS, 0xFFFFFFFFu, 0},             // REO_DROP_*, REO_PKT_RELEASED
  {0x1080, 8,  ACC_RO_STATUS, 0xFFFFFFFFu, 0},             // REO_LOSS_DROP0..7
  {0x10A0, 4,  ACC_RO_STATUS, 0xFFFFFFFFu, 0},             // SCHED_CREDIT_*, SCHED_SETTLE_DROPPED
  {0x10B0, 8,  ACC_RO_STATUS, 0xFFFFFFFFu, 0},             // CTL_*
  {0x10D0, 3,  ACC_RO_STATUS, 0xFFFFFFFFu, 0},             // EGR_*
  {0x10E0, 2,  ACC_RO_STATUS, 0xFFFFFFFFu, 0},             // REO_DROP_RESET, SCHED_SETTLED_BYTES
  {0x1100, 12, ACC_RO_STATUS, 0xFFFFFFFFu, 0},             // FTX_CELL_SENT0..11
  {0x1140, 12, ACC_RO_STATUS, 0xFFFFFFFFu, 0},             // FTX_LINK_DOWN0..11
  {0x1180, 12, ACC_RO_STATUS, 0xFFFFFFFFu, 0},             // FRX_CELL_RECEIVED0..11
  {0x11C0, 12, ACC_RO_STATUS, 0xFFFFFFFFu, 0},             // FRX_CRC_ERROR0..11
  {0x1200, 12, ACC_RO_STATUS, 0xFFFFFFFFu, 0},             // FRX_MALFORMED0..11
  {0x1240, 12, ACC_RO_STATUS, 0xFFFFFFFFu, 0},             // FRX_LOST_CELL0..11
};

#define REG_MAP_SIZE ((int)(sizeof(reg_map) / sizeof(reg_map[0])))

static const reg_desc_t *find_reg(int addr) {
  if (addr & 3) return NULL;
  for (int i = 0; i < REG_MAP_SIZE; i++) {
    int end = reg_map[i].offset + 4 * reg_map[i].count;
    if (addr >= reg_map[i].offset && addr < end) return &reg_map[i];
  }
  return NULL;
}

int pkm_addr_listed(int addr) { return find_reg(addr & 0xFFFF) != NULL; }

// -----------------------------------------------------------------------------
// Tables
// -----------------------------------------------------------------------------

enum { TBL_MAP = 1, TBL_VOQ_ATTR, TBL_VOQ_MIN, TBL_MC_GROUP, TBL_MC_MEMBER, TBL_REACH, TBL_VOQ_STATE, TBL_IDS };

#define TBL_ENTRIES 65536

// Entry bits kept by each table, from the register document
static const uint32_t table_mask[TBL_IDS] = {
  0,            // none
  0x000083FFu,  // MAP: [15] valid, [9:0] VOQ port
  0x00001F7Fu,  // VOQ_ATTR: [12:8] port, [6:0] device
  0x00007FFFu,  // VOQ_MIN: [14:0] pages
  0x07FF3FFFu,  // MC_GROUP: [26:16] count, [13:0] base
  0x000003FFu,  // MC_MEMBER: [9:0] VOQ port
  0,            // REACH: format in the pk_ftx document
  0             // VOQ_STATE: read only
};

typedef struct {
  uint32_t regs[0x2000 / 4];
  uint32_t *tables[TBL_IDS];
  int table_read_known;
} dev_state_t;

static dev_state_t *devs[PKM_MAX_DEVS];
static int n_devs;
static uint32_t build_value;

// -----------------------------------------------------------------------------
// Configuration mirror
// -----------------------------------------------------------------------------

void pkm_init(int count, int mesh, int reduced) {
  int links = reduced ? 4 : 12;
  int devices = reduced ? 16 : 128;
  build_value = (uint32_t)(mesh & 1) | ((uint32_t)(reduced & 1) << 1) | ((uint32_t)links << 8) |
                ((uint32_t)(devices & 0xFF) << 16);
  for (int d = 0; d < PKM_MAX_DEVS; d++) {
    if (devs[d]) {
      for (int t = 0; t < TBL_IDS; t++) free(devs[d]->tables[t]);
      free(devs[d]);
      devs[d] = NULL;
    }
  }
  n_devs = count > PKM_MAX_DEVS ? PKM_MAX_DEVS : count;
  for (int d = 0; d < n_devs; d++) {
    devs[d] = (dev_state_t *)calloc(1, sizeof(dev_state_t));
    for (int t = 1; t < TBL_IDS; t++) devs[d]->tables[t] = (uint32_t *)calloc(TBL_ENTRIES, sizeof(uint32_t));
    pkm_core_reset(d);
  }
}

static dev_state_t *dev_of(int dev) {
  if (dev < 0 || dev >= n_devs) return NULL;
  return devs[dev];
}

void pkm_core_reset(int dev) {
  dev_state_t *s = dev_of(dev);
  if (!s) return;
  memset(s->regs, 0, sizeof(s->regs));
  for (int i = 0; i < REG_MAP_SIZE; i++) {
    for (int k = 0; k < reg_map[i].count; k++) s->regs[reg_map[i].offset / 4 + k] = reg_map[i].reset;
  }
  s->regs[REG_BUILD / 4] = build_value;
  for (int t = 1; t < TBL_IDS; t++) memset(s->tables[t], 0, TBL_ENTRIES * sizeof(uint32_t));
  s->table_read_known = 1;
}

static uint32_t merge_strobes(uint32_t old, uint32_t data, int strb) {
  uint32_t keep = 0;
  for (int b = 0; b < 4; b++) {
    if (strb & (1 << b)) keep |= 0xFFu << (8 * b);
  }
  return (old & ~keep) | (data & keep);
}

static void table_access(dev_state_t *s, uint32_t cmd) {
  uint32_t addr = s->regs[REG_TBL_ADDR / 4];
  int table = (int)((addr >> 16) & 0xF);
  int entry = (int)(addr & 0xFFFF);
  if (table <= 0 || table >= TBL_IDS) {
    s->table_read_known = 0;
    return;
  }
  if (cmd == TBL_CMD_WRITE) {
    if (table_mask[table] != 0) s->tables[table][entry] = s->regs[REG_TBL_WDATA / 4] & table_mask[table];
  } else if (cmd == TBL_CMD_READ) {
    s->table_read_known = table_mask[table] != 0;
    s->regs[REG_TBL_RDATA / 4] = s->table_read_known ? s->tables[table][entry] : 0;
  }
}

// A table write that completed with an error leaves the entry as it was, and
// TBL_RDATA takes the owner's answer, which for VOQ_MIN is the minimum in force
void pkm_table_refused(int dev) {
  dev_state_t *s = dev_of(dev);
  if (!s) return;
  uint32_t addr = s->regs[REG_TBL_ADDR / 4];
  int table = (int)((addr >> 16) & 0xF);
  s->table_read_known = table == TBL_VOQ_MIN;
  if (s->table_read_known) s->regs[REG_TBL_RDATA / 4] = s->tables[table][addr & 0xFFFF];
}

void pkm_apb_write(int dev, int addr, uint32_t data, int strb) {
  dev_state_t *s = dev_of(dev);
  const reg_desc_t *r = find_reg(addr & 0xFFFF);
  if (!s || !r) return;
  int index = (addr & 0xFFFF) / 4;
  switch (r->access) {
    case ACC_RW:
      s->regs[index] = merge_strobes(s->regs[index], data, strb) & r->mask;
      break;
    case ACC_WO:
      if ((addr & 0xFFFF) == REG_TBL_CMD) table_access(s, merge_strobes(0, data, strb) & r->mask);
      break;
    default:
      break;
  }
}

int pkm_expect_read(int dev, int addr, uint32_t *value) {
  dev_state_t *s = dev_of(dev);
  const reg_desc_t *r = find_reg(addr & 0xFFFF);
  if (!s || !r) return 0;
  int index = (addr & 0xFFFF) / 4;
  switch (r->access) {
    case ACC_RW:
      *value = s->regs[index];
      return 1;
    case ACC_RO_KNOWN:
      if ((addr & 0xFFFF) == REG_TBL_RDATA && !s->table_read_known) return 0;
      *value = s->regs[index];
      return 1;
    default:
      return 0;
  }
}

uint32_t pkm_reg(int dev, int addr) {
  dev_state_t *s = dev_of(dev);
  return s ? s->regs[(addr & 0x1FFF) / 4] : 0;
}

uint32_t pkm_table(int dev, int table, int entry) {
  dev_state_t *s = dev_of(dev);
  if (!s || table <= 0 || table >= TBL_IDS) return 0;
  return s->tables[table][entry & 0xFFFF];
}

// -----------------------------------------------------------------------------
// Prediction
// -----------------------------------------------------------------------------

static void destination_of(dev_state_t *s, int voq_port, int tc, int src_sysport, pkm_replica_t *r) {
  uint32_t attr = s->tables[TBL_VOQ_ATTR][voq_port & 0x3FF];
  r->dst_dev = (int)(attr & 0x7F);
  r->port = (int)((attr >> 8) & 0x1F);
  r->tc = tc;
  r->src_sysport = src_sysport;
  r->voq = ((voq_port & 0x3FF) << 3) | tc;
}

int pkm_predict(int dev, uint64_t tuser, int len, pkm_replica_t *out, int max, int *count) {
  return pkm_predict_with(dev, tuser, len, -1, out, max, count);
}

// group_entry, when not negative, stands for the packet's MC_GROUP entry
int pkm_predict_with(int dev, uint64_t tuser, int len, int64_t group_entry, pkm_replica_t *out, int max,
                     int *count) {
  dev_state_t *s = dev_of(dev);
  int dst_sysport = (int)(tuser & 0xFFF);
  int tc = (int)((tuser >> 12) & 0x7);
  int mc = (int)((tuser >> 15) & 0x1);
  int group = (int)((tuser >> 16) & 0xFFF);
  int src_port = (int)((tuser >> 28) & 0x1F);
  *count = 0;
  if (!s) return PKM_DROP_UNMAPPED;
  int src_sysport = (int)((s->regs[REG_DEV_ID / 4] & 0x7F) << 5) | src_port;

  // The destination is looked up at the first beat, before the length is known
  if (mc) {
    uint32_t entry = group_entry >= 0 ? (uint32_t)group_entry & table_mask[TBL_MC_GROUP] : s->tables[TBL_MC_GROUP][group];
    int base = (int)(entry & 0x3FFF);
    int members = (int)((entry >> 16) & 0x7FF);
    if (members == 0) return PKM_DROP_MC_EMPTY;
    if (len > PKM_MAX_PKT_BYTES) return PKM_DROP_OVERSIZE;
    for (int i = 0; i < members && *count < max; i++) {
      int voq_port = (int)(s->tables[TBL_MC_MEMBER][(base + i) & 0xFFFF] & 0x3FF);
      destination_of(s, voq_port, tc, src_sysport, &out[*count]);
      (*count)++;
    }
    return PKM_DELIVER;
  }

  uint32_t map = s->tables[TBL_MAP][dst_sysport];
  if (!(map & 0x8000u)) return PKM_DROP_UNMAPPED;
  if (len > PKM_MAX_PKT_BYTES) return PKM_DROP_OVERSIZE;
  if (max < 1) return PKM_DELIVER;
  destination_of(s, (int)(map & 0x3FF), tc, src_sysport, &out[0]);
  *count = 1;
  return PKM_DELIVER;
}

// -----------------------------------------------------------------------------
// Ideal shares
// -----------------------------------------------------------------------------

// Water filling: the level rises until every source is held either by its
// demand or by its weight times the level, and the capacity is used up
void pkm_maxmin(int n, const double *weight, const double *demand, double capacity, double *share) {
  int held[PKM_MAX_SOURCES] = {0};
  double left = capacity;
  if (n > PKM_MAX_SOURCES) n = PKM_MAX_SOURCES;
  for (int i = 0; i < n; i++) share[i] = 0.0;
  for (;;) {
    double weights = 0.0;
    for (int i = 0; i < n; i++)
      if (!held[i]) weights += weight[i];
    if (weights <= 0.0 || left <= 0.0) return;
    double level = left / weights;
    int capped = 0;
    for (int i = 0; i < n; i++) {
      if (held[i] || demand[i] > weight[i] * level) continue;
      share[i] = demand[i];
      left -= demand[i];
      held[i] = 1;
      capped = 1;
    }
    if (capped) continue;
    for (int i = 0; i < n; i++)
      if (!held[i]) share[i] = weight[i] * level;
    return;
  }
}
