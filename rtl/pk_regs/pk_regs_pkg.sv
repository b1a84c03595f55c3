// =============================================================================
// pk_regs_pkg.sv : register map and clock crossing words
// =============================================================================

package pk_regs_pkg;

  import pk_pkg::*;

  typedef logic [APB_ADDR_W-1:0] reg_addr_t;

  // ---------------------------------------------------------------------------
  // Crossing words
  // ---------------------------------------------------------------------------

  // APB access handed to the core clock domain
  typedef struct packed {
    logic                  write;
    reg_addr_t             addr;
    logic [31:0]           wdata;
    logic [3:0]            strb;
  } regs_req_t;

  // Answer handed back to the APB clock domain
  typedef struct packed {
    logic                  error;
    logic [31:0]           rdata;
  } regs_rsp_t;

  // ---------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------

  localparam reg_addr_t REG_ID              = 16'h0000;
  localparam reg_addr_t REG_BUILD           = 16'h0004;
  localparam reg_addr_t REG_SCRATCH         = 16'h0008;
  localparam reg_addr_t REG_DEV_ID          = 16'h0010;
  localparam reg_addr_t REG_PKT_OVERHEAD    = 16'h0014;
  localparam reg_addr_t REG_STATUS_INTERVAL = 16'h0018;
  localparam reg_addr_t REG_KEEPALIVE       = 16'h001C;
  localparam reg_addr_t REG_LINK_CREDITS    = 16'h0020;
  localparam reg_addr_t REG_SPRAY_THRESHOLD = 16'h0024;
  localparam reg_addr_t REG_REACH_AGE       = 16'h0028;
  localparam reg_addr_t REG_LOSS_TIMEOUT    = 16'h002C;
  localparam reg_addr_t REG_LOSS_TICK       = 16'h0030;
  localparam reg_addr_t REG_SYNC_GUARD      = 16'h0034;
  localparam reg_addr_t REG_SETUP_TIMEOUT   = 16'h0038;
  localparam reg_addr_t REG_RTT_INTERVAL    = 16'h003C;
  localparam reg_addr_t REG_REO_QUOTA       = 16'h0040;
  localparam reg_addr_t REG_MESH_PEER       = 16'h0044;
  localparam reg_addr_t REG_ALPHA           = 16'h0048;
  localparam reg_addr_t REG_SETTLE_WAIT     = 16'h004C;
  localparam reg_addr_t REG_PAGE_FACTOR     = 16'h0060;
  localparam reg_addr_t REG_PEER_LOSS_TICK  = 16'h0064;
  localparam reg_addr_t REG_DEV_SHARE       = 16'h0068;
  localparam reg_addr_t REG_PEER_ENABLE     = 16'h0050;
  localparam reg_addr_t REG_MC_PAGE_LIMIT   = 16'h0080;
  localparam reg_addr_t REG_MC_DESC_LIMIT   = 16'h00A0;
  localparam reg_addr_t REG_QUANTUM         = 16'h00C0;
  localparam reg_addr_t REG_PORT_RATE       = 16'h0100;
  localparam reg_addr_t REG_PAUSE_THRESHOLD = 16'h0180;

  // Byte stride of the register arrays
  localparam int unsigned REG_STRIDE        = 4;
  localparam int unsigned REG_SHIFT         = 2;
  localparam int unsigned REG_WORD_W        = APB_ADDR_W - REG_SHIFT;
  localparam int unsigned PEER_WORDS        = MAX_DEVICES / 32;
  localparam int unsigned MESH_PEER_STRIDE  = 8;
  localparam int unsigned ALPHA_W           = 4;

  localparam logic [31:0] ID_VALUE          = 32'h504B_4643;

  // The configuration region is the first 512 bytes
  localparam int unsigned CFG_INDEX_W       = 7;
  localparam int unsigned CFG_WORDS         = 1 << CFG_INDEX_W;

  // ---------------------------------------------------------------------------
  // Commands, tables, interrupts and status
  // ---------------------------------------------------------------------------

  localparam reg_addr_t REG_FLUSH           = 16'h0200;
  localparam reg_addr_t REG_SETUP_VOQ       = 16'h0210;
  localparam reg_addr_t REG_SETUP_PEER      = 16'h0214;
  localparam reg_addr_t REG_SETUP_RATE      = 16'h0218;
  localparam reg_addr_t REG_SETUP_MIN       = 16'h021C;
  localparam reg_addr_t REG_SETUP_CMD       = 16'h0220;
  localparam reg_addr_t REG_SETUP_STATUS    = 16'h0224;
  localparam reg_addr_t REG_TBL_ADDR        = 16'h0300;
  localparam reg_addr_t REG_TBL_WDATA       = 16'h0304;
  localparam reg_addr_t REG_TBL_CMD         = 16'h0308;
  localparam reg_addr_t REG_TBL_RDATA       = 16'h030C;
  localparam reg_addr_t REG_IRQ_STATUS      = 16'h0400;
  localparam reg_addr_t REG_IRQ_ENABLE      = 16'h0404;
  localparam reg_addr_t REG_FREE_PAGES      = 16'h0410;
  localparam reg_addr_t REG_FREE_DESCS      = 16'h0414;
  localparam reg_addr_t REG_REO_FREE_SLOTS  = 16'h0418;
  localparam reg_addr_t REG_LINK_UP         = 16'h041C;
  localparam reg_addr_t REG_PEER_SYNCED     = 16'h0420;

  // SETUP_PEER, SETUP_CMD and SETUP_STATUS fields
  localparam int unsigned SETUP_PORT_LSB    = 8;
  localparam int unsigned SETUP_RELEASE_BIT = 8;
  localparam int unsigned SETUP_GRANTED_BIT = 8;
  localparam int unsigned SETUP_VALID_BIT   = 31;

  // TBL_ADDR fields and TBL_CMD values
  localparam int unsigned TBL_ENTRY_W       = 16;
  localparam int unsigned TBL_ID_W          = 4;
  localparam int unsigned TBL_ADDR_W        = TBL_ID_W + TBL_ENTRY_W;
  localparam int unsigned TBL_CMD_W         = 2;
  localparam logic [1:0]  TBL_CMD_READ      = 2'd1;
  localparam logic [1:0]  TBL_CMD_WRITE     = 2'd2;

  // Interrupt causes, bit positions in IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned IRQ_W             = 8;
  localparam int unsigned IRQ_SETUP_DONE    = 0;
  localparam int unsigned IRQ_SETUP_FAIL    = 1;
  localparam int unsigned IRQ_LINK_DOWN     = 2;
  localparam int unsigned IRQ_CRC_ERROR     = 3;
  localparam int unsigned IRQ_LOSS_DROP     = 4;
  localparam int unsigned IRQ_EGR_OVERFLOW  = 5;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  localparam reg_addr_t CNT_BASE                  = 16'h1000;
  localparam reg_addr_t CNT_ING_PKT_ACCEPTED      = 16'h1000;
  localparam reg_addr_t CNT_ING_DROP_UNMAPPED     = 16'h1004;
  localparam reg_addr_t CNT_ING_DROP_ADMISSION    = 16'h1008;
  localparam reg_addr_t CNT_ING_DROP_NO_DESC      = 16'h100C;
  localparam reg_addr_t CNT_ING_DROP_OVERSIZE     = 16'h1010;
  localparam reg_addr_t CNT_ING_DROP_MC_EMPTY     = 16'h1014;
  localparam reg_addr_t CNT_BUF_PKT_DEQUEUED      = 16'h1020;
  localparam reg_addr_t CNT_BUF_PKT_FLUSHED       = 16'h1024;
  localparam reg_addr_t CNT_VOQ_CREDIT_IN         = 16'h1030;
  localparam reg_addr_t CNT_VOQ_CREDIT_RETURNED   = 16'h1034;
  localparam reg_addr_t CNT_VOQ_STATUS_ON         = 16'h1038;
  localparam reg_addr_t CNT_VOQ_STATUS_OFF        = 16'h103C;
  localparam reg_addr_t CNT_SCHED_BURST           = 16'h1040;
  localparam reg_addr_t CNT_SCHED_PARKED          = 16'h1044;
  localparam reg_addr_t CNT_SEG_CELL_SENT         = 16'h1050;
  localparam reg_addr_t CNT_SEG_PKT_DISCARDED     = 16'h1054;
  localparam reg_addr_t CNT_FTX_NO_ROUTE          = 16'h1060;
  localparam reg_addr_t CNT_REO_DROP_WINDOW       = 16'h1070;
  localparam reg_addr_t CNT_REO_DROP_EPOCH        = 16'h1074;
  localparam reg_addr_t CNT_REO_DROP_UNSYNCED     = 16'h1078;
  localparam reg_addr_t CNT_REO_PKT_RELEASED      = 16'h107C;
  localparam reg_addr_t CNT_REO_LOSS_DROP         = 16'h1080;
  localparam reg_addr_t CNT_SCHED_CREDIT_ISSUED   = 16'h10A0;
  localparam reg_addr_t CNT_SCHED_CREDIT_RETURNED = 16'h10A4;
  localparam reg_addr_t CNT_SCHED_CREDIT_SETTLED  = 16'h10A8;
  localparam reg_addr_t CNT_SCHED_SETTLE_DROPPED  = 16'h10AC;
  localparam reg_addr_t CNT_CTL_CELL_SENT         = 16'h10B0;
  localparam reg_addr_t CNT_CTL_CELL_RECEIVED     = 16'h10B4;
  localparam reg_addr_t CNT_CTL_SETUP_REFUSED     = 16'h10B8;
  localparam reg_addr_t CNT_CTL_SETUP_TIMEOUT     = 16'h10BC;
  localparam reg_addr_t CNT_CTL_SYNC_DONE         = 16'h10C0;
  localparam reg_addr_t CNT_CTL_PROTOCOL_ERROR    = 16'h10C4;
  localparam reg_addr_t CNT_CTL_NO_ROUTE          = 16'h10C8;
  localparam reg_addr_t CNT_CTL_PEER_LOST         = 16'h10CC;
  localparam reg_addr_t CNT_EGR_PKT_SENT          = 16'h10D0;
  localparam reg_addr_t CNT_EGR_DROP_OVERFLOW     = 16'h10D4;
  localparam reg_addr_t CNT_EGR_PKT_ABORTED       = 16'h10D8;
  localparam reg_addr_t CNT_REO_DROP_RESET        = 16'h10E0;
  localparam reg_addr_t CNT_SCHED_SETTLED_BYTES   = 16'h10E4;
  localparam reg_addr_t CNT_FTX_CELL_SENT         = 16'h1100;
  localparam reg_addr_t CNT_FTX_LINK_DOWN         = 16'h1140;
  localparam reg_addr_t CNT_FRX_CELL_RECEIVED     = 16'h1180;
  localparam reg_addr_t CNT_FRX_CRC_ERROR         = 16'h11C0;
  localparam reg_addr_t CNT_FRX_MALFORMED         = 16'h1200;
  localparam reg_addr_t CNT_FRX_LOST_CELL         = 16'h1240;

  // The counter region is 1 KiB from CNT_BASE, and the map uses its first
  // 160 words
  localparam int unsigned CNT_INDEX_W       = 8;
  localparam int unsigned CNT_WORDS         = 160;

  // Word index of a register inside its region
  function automatic int unsigned cfg_word(reg_addr_t addr);
    return 32'(addr) >> REG_SHIFT;
  endfunction

  function automatic int unsigned cnt_word(reg_addr_t addr);
    return (32'(addr) - 32'(CNT_BASE)) >> REG_SHIFT;
  endfunction

endpackage
