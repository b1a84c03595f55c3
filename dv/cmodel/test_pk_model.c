// =============================================================================
// test_pk_model.c : self-test of the reference model
// =============================================================================

#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "pk_model.h"

static int failures;

#define CHECK(cond, ...)                       \
  do {                                         \
    if (!(cond)) {                             \
      if (!failures) printf("FAIL cmodel seed=0: "); \
      else printf("  also: ");                 \
      printf(__VA_ARGS__);                     \
      printf("\n");                            \
      failures++;                              \
    }                                          \
  } while (0)

static void table_write(int dev, int table, int entry, uint32_t data) {
  pkm_apb_write(dev, 0x0300, ((uint32_t)table << 16) | (uint32_t)entry, 0xF);
  pkm_apb_write(dev, 0x0304, data, 0xF);
  pkm_apb_write(dev, 0x0308, 2, 0xF);
}

static uint64_t tuser_of(int dst_dev, int port, int tc, int mc, int group, int src_port) {
  return ((uint64_t)src_port << 28) | ((uint64_t)group << 16) | ((uint64_t)mc << 15) |
         ((uint64_t)tc << 12) | ((uint64_t)dst_dev << 5) | (uint64_t)port;
}

int main(void) {
  uint32_t v;
  pkm_replica_t r[64];
  int n;

  pkm_init(2, 0, 1);

  // Reset values
  CHECK(pkm_expect_read(0, 0x0000, &v) && v == 0x504B4643u, "ID %08x", v);
  CHECK(pkm_expect_read(0, 0x0004, &v) && v == 0x00100402u, "BUILD %08x", v);
  CHECK(pkm_expect_read(0, 0x0020, &v) && v == 0x0410, "LINK_CREDITS %08x", v);
  CHECK(pkm_expect_read(1, 0x0048, &v) && v == 0x22222222u, "ALPHA %08x", v);
  CHECK(pkm_expect_read(1, 0x01FC, &v) && v == 262144, "PAUSE_THRESHOLD31 %08x", v);
  CHECK(pkm_expect_read(0, 0x004C, &v) && v == 8192, "SETTLE_WAIT %08x", v);
  CHECK(pkm_expect_read(0, 0x0060, &v) && v == 0x002, "PAGE_FACTOR %08x", v);
  CHECK(pkm_addr_listed(0x10A8) && pkm_addr_listed(0x10AC) && pkm_addr_listed(0x10E4),
        "SCHED_CREDIT_SETTLED, SCHED_SETTLE_DROPPED and SCHED_SETTLED_BYTES are listed");
  CHECK(pkm_expect_read(0, 0x0064, &v) && v == 128, "PEER_LOSS_TICK %08x", v);
  CHECK(pkm_expect_read(0, 0x0068, &v) && v == 1, "DEV_SHARE %08x", v);
  CHECK(!pkm_addr_listed(0x006C) && !pkm_addr_listed(0x10E8), "0x006C and 0x10E8 are not listed");
  CHECK(!pkm_expect_read(0, 0x0410, &v), "FREE_PAGES must not be predicted");
  CHECK(!pkm_addr_listed(0x000C), "0x000C is not listed");
  CHECK(!pkm_addr_listed(0x0012), "unaligned address is not listed");
  CHECK(pkm_addr_listed(0x126C), "FRX_LOST_CELL11 is listed");
  CHECK(pkm_addr_listed(0x10C8) && pkm_addr_listed(0x10D8) && pkm_addr_listed(0x10E0),
        "CTL_NO_ROUTE, EGR_PKT_ABORTED and REO_DROP_RESET are listed");
  CHECK(pkm_addr_listed(0x10CC) && !pkm_expect_read(0, 0x10CC, &v), "CTL_PEER_LOST is listed and not predicted");
  CHECK(!pkm_addr_listed(0x10DC), "0x10DC is not listed");
  CHECK(!pkm_addr_listed(0x1270), "0x1270 is not listed");

  // Refused VOQ_MIN write
  pkm_apb_write(1, 0x0300, (3u << 16) | 5, 0xF);
  pkm_apb_write(1, 0x0304, 9, 0xF);
  pkm_apb_write(1, 0x0308, 2, 0xF);
  pkm_apb_write(1, 0x0304, 0x7FFF, 0xF);
  pkm_table_refused(1);
  CHECK(pkm_table(1, 3, 5) == 9 && pkm_expect_read(1, 0x030C, &v) && v == 9, "refused VOQ_MIN keeps 9, TBL_RDATA %08x", v);
  pkm_apb_write(1, 0x0214, 0xFFFFFFFFu, 0xF);
  CHECK(pkm_expect_read(1, 0x0214, &v) && v == 0x1F7F, "SETUP_PEER %08x", v);
  pkm_core_reset(1);

  // Masks and strobes
  pkm_apb_write(0, 0x0010, 0xFFFFFFFFu, 0xF);
  CHECK(pkm_expect_read(0, 0x0010, &v) && v == 0x7F, "DEV_ID mask %08x", v);
  pkm_apb_write(0, 0x0008, 0x11223344u, 0xF);
  pkm_apb_write(0, 0x0008, 0xAABBCCDDu, 0x5);
  CHECK(pkm_expect_read(0, 0x0008, &v) && v == 0x11BB33DDu, "SCRATCH strobes %08x", v);
  CHECK(pkm_expect_read(1, 0x0008, &v) && v == 0, "devices are separate %08x", v);

  // Unicast prediction
  pkm_apb_write(0, 0x0010, 1, 0xF);
  table_write(0, 1, (2 << 5) | 7, 0x8000 | 40);
  table_write(0, 2, 40, (9 << 8) | 2);
  CHECK(pkm_predict(0, tuser_of(2, 7, 5, 0, 0, 3), 64, r, 64, &n) == PKM_DELIVER && n == 1,
        "mapped unicast");
  CHECK(r[0].dst_dev == 2 && r[0].port == 9 && r[0].tc == 5 && r[0].src_sysport == ((1 << 5) | 3) &&
            r[0].voq == ((40 << 3) | 5),
        "unicast replica %d %d %d %x %x", r[0].dst_dev, r[0].port, r[0].tc, r[0].src_sysport, r[0].voq);
  CHECK(pkm_predict(0, tuser_of(2, 8, 5, 0, 0, 3), 64, r, 64, &n) == PKM_DROP_UNMAPPED, "unmapped");
  CHECK(pkm_predict(0, tuser_of(2, 7, 0, 0, 0, 0), 9216, r, 64, &n) == PKM_DELIVER, "9216 bytes");
  CHECK(pkm_predict(0, tuser_of(2, 7, 0, 0, 0, 0), 9217, r, 64, &n) == PKM_DROP_OVERSIZE, "9217 bytes");
  CHECK(pkm_predict(0, tuser_of(2, 8, 0, 0, 0, 0), 9217, r, 64, &n) == PKM_DROP_UNMAPPED,
        "unmapped wins over oversize");

  // Table read-back
  pkm_apb_write(0, 0x0300, (1 << 16) | ((2 << 5) | 7), 0xF);
  pkm_apb_write(0, 0x0308, 1, 0xF);
  CHECK(pkm_expect_read(0, 0x030C, &v) && v == (0x8000u | 40), "MAP read-back %08x", v);
  pkm_apb_write(0, 0x0300, (7 << 16) | 3, 0xF);
  pkm_apb_write(0, 0x0308, 1, 0xF);
  CHECK(!pkm_expect_read(0, 0x030C, &v), "VOQ_STATE read is not predicted");

  // Multicast
  table_write(0, 4, 17, (3u << 16) | 100);
  table_write(0, 5, 100, 40);
  table_write(0, 5, 101, 41);
  table_write(0, 5, 102, 40);
  table_write(0, 2, 41, (4 << 8) | 1);
  CHECK(pkm_predict(0, tuser_of(0, 0, 6, 1, 17, 2), 300, r, 64, &n) == PKM_DELIVER && n == 3, "mc count %d", n);
  CHECK(r[1].dst_dev == 1 && r[1].port == 4 && r[2].dst_dev == 2 && r[2].port == 9, "mc replicas");
  CHECK(pkm_predict(0, tuser_of(0, 0, 6, 1, 18, 2), 300, r, 64, &n) == PKM_DROP_MC_EMPTY, "mc empty");
  CHECK(pkm_predict_with(0, tuser_of(0, 0, 6, 1, 17, 2), 300, (2 << 16) | 101, r, 64, &n) == PKM_DELIVER && n == 2 &&
            r[0].dst_dev == 1 && r[0].port == 4 && r[1].voq == ((40 << 3) | 6),
        "mc with a given group entry, count %d", n);
  CHECK(pkm_predict_with(0, tuser_of(0, 0, 6, 1, 17, 2), 300, 0, r, 64, &n) == PKM_DROP_MC_EMPTY,
        "mc with an empty group entry");
  CHECK(pkm_predict_with(0, tuser_of(0, 0, 6, 1, 17, 2), 300, -1, r, 64, &n) == PKM_DELIVER && n == 3,
        "mc with the table's entry");

  // Core reset clears configuration and tables
  pkm_core_reset(0);
  CHECK(pkm_expect_read(0, 0x0010, &v) && v == 0, "DEV_ID after reset %08x", v);
  CHECK(pkm_predict(0, tuser_of(2, 7, 5, 0, 0, 3), 64, r, 64, &n) == PKM_DROP_UNMAPPED, "map cleared");

  // Three devices: each keeps its own configuration, and a core reset of
  // the third leaves the mapping of the other two and their predictions
  // toward it
  pkm_init(3, 0, 1);
  for (int d = 0; d < 3; d++) {
    pkm_apb_write(d, 0x0010, (uint32_t)(d + 1), 0xF);
    for (int e = 0; e < 3; e++) {
      table_write(d, 1, ((e + 1) << 5) | 4, 0x8000u | (uint32_t)(10 * d + e));
      table_write(d, 2, 10 * d + e, (4u << 8) | (uint32_t)(e + 1));
    }
  }
  CHECK(pkm_predict(2, tuser_of(1, 4, 3, 0, 0, 6), 500, r, 64, &n) == PKM_DELIVER && n == 1 && r[0].dst_dev == 1 &&
            r[0].src_sysport == ((3 << 5) | 6) && r[0].voq == ((20 << 3) | 3),
        "device 3 to device 1: dst %d src %x voq %x", r[0].dst_dev, r[0].src_sysport, r[0].voq);
  pkm_core_reset(2);
  CHECK(pkm_expect_read(2, 0x0010, &v) && v == 0, "third DEV_ID after its reset %08x", v);
  CHECK(pkm_predict(2, tuser_of(1, 4, 3, 0, 0, 6), 500, r, 64, &n) == PKM_DROP_UNMAPPED, "third map cleared");
  CHECK(pkm_expect_read(1, 0x0010, &v) && v == 2, "second DEV_ID after the third's reset %08x", v);
  CHECK(pkm_predict(0, tuser_of(3, 4, 1, 0, 0, 2), 64, r, 64, &n) == PKM_DELIVER && n == 1 && r[0].dst_dev == 3 &&
            r[0].voq == ((2 << 3) | 1),
        "device 1 to the reset device 3: dst %d voq %x", r[0].dst_dev, r[0].voq);
  CHECK(pkm_predict(1, tuser_of(1, 4, 7, 0, 0, 9), 64, r, 64, &n) == PKM_DELIVER && n == 1 && r[0].dst_dev == 1 &&
            r[0].src_sysport == ((2 << 5) | 9),
        "device 2 to device 1 after the third's reset: dst %d src %x", r[0].dst_dev, r[0].src_sysport);

  // Ideal shares: sixteen sources weighted 1:2:4:8 overloading one port
  {
    double weight[16];
    double demand[16];
    double share[16];
    for (int i = 0; i < 16; i++) {
      weight[i] = (double)(1 << (i / 4));
      demand[i] = 400.0;
    }
    pkm_maxmin(16, weight, demand, 400.0, share);
    CHECK(fabs(share[0] - 400.0 / 60.0) < 1e-9 && fabs(share[15] - 8.0 * 400.0 / 60.0) < 1e-9,
          "shares 1:2:4:8 %f %f", share[0], share[15]);

    // A source held by its demand leaves its rest to the others by weight
    demand[15] = 10.0;
    pkm_maxmin(16, weight, demand, 400.0, share);
    CHECK(fabs(share[15] - 10.0) < 1e-9 && fabs(share[0] - 390.0 / 52.0) < 1e-9 &&
              fabs(share[12] - 8.0 * 390.0 / 52.0) < 1e-9,
          "share held by demand %f %f %f", share[15], share[0], share[12]);

    // Demands below the capacity are all met
    for (int i = 0; i < 16; i++) demand[i] = 20.0;
    pkm_maxmin(16, weight, demand, 400.0, share);
    CHECK(fabs(share[3] - 20.0) < 1e-9 && fabs(share[14] - 20.0) < 1e-9, "underload %f %f", share[3], share[14]);
  }

  if (!failures) printf("PASS cmodel seed=0\n");
  return failures ? 1 : 0;
}
