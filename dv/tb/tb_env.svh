// =============================================================================
// tb_env.svh : two-device environment, configuration and end checks
// =============================================================================

// -----------------------------------------------------------------------------
// Register offsets
// -----------------------------------------------------------------------------

localparam int R_ID                  = 'h0000;
localparam int R_BUILD               = 'h0004;
localparam int R_SCRATCH             = 'h0008;
localparam int R_DEV_ID              = 'h0010;
localparam int R_PKT_OVERHEAD        = 'h0014;
localparam int R_KEEPALIVE           = 'h001C;
localparam int R_SYNC_GUARD          = 'h0034;
localparam int R_LINK_CREDITS        = 'h0020;
localparam int R_MESH_PEER           = 'h0044;
localparam int R_PEER_ENABLE         = 'h0050;
localparam int R_PEER_LOSS_TICK      = 'h0064;
localparam int R_PAUSE_THRESHOLD     = 'h0180;
localparam int R_FLUSH               = 'h0200;
localparam int R_SETUP_VOQ           = 'h0210;
localparam int R_SETUP_PEER          = 'h0214;
localparam int R_SETUP_RATE          = 'h0218;
localparam int R_SETUP_MIN           = 'h021C;
localparam int R_SETUP_CMD           = 'h0220;
localparam int R_SETUP_STATUS        = 'h0224;
localparam int R_PORT_RATE           = 'h0100;
localparam int R_TBL_ADDR            = 'h0300;
localparam int R_TBL_WDATA           = 'h0304;
localparam int R_TBL_CMD             = 'h0308;
localparam int R_TBL_RDATA           = 'h030C;
localparam int R_IRQ_STATUS          = 'h0400;
localparam int R_IRQ_ENABLE          = 'h0404;
localparam int R_FREE_PAGES          = 'h0410;
localparam int R_FREE_DESCS          = 'h0414;
localparam int R_REO_FREE_SLOTS      = 'h0418;
localparam int R_LINK_UP             = 'h041C;
localparam int R_PEER_SYNCED         = 'h0420;

localparam int C_ING_PKT_ACCEPTED    = 'h1000;
localparam int C_ING_DROP_UNMAPPED   = 'h1004;
localparam int C_ING_DROP_ADMISSION  = 'h1008;
localparam int C_ING_DROP_NO_DESC    = 'h100C;
localparam int C_ING_DROP_OVERSIZE   = 'h1010;
localparam int C_ING_DROP_MC_EMPTY   = 'h1014;
localparam int C_BUF_PKT_DEQUEUED    = 'h1020;
localparam int C_BUF_PKT_FLUSHED     = 'h1024;
localparam int C_VOQ_CREDIT_IN       = 'h1030;
localparam int C_VOQ_CREDIT_RETURNED = 'h1034;
localparam int C_VOQ_STATUS_ON       = 'h1038;
localparam int C_VOQ_STATUS_OFF      = 'h103C;
localparam int C_SCHED_BURST         = 'h1040;
localparam int C_SCHED_PARKED        = 'h1044;
localparam int C_SEG_CELL_SENT       = 'h1050;
localparam int C_SEG_PKT_DISCARDED   = 'h1054;
localparam int C_FTX_NO_ROUTE        = 'h1060;
localparam int C_REO_DROP_WINDOW     = 'h1070;
localparam int C_REO_DROP_EPOCH      = 'h1074;
localparam int C_REO_DROP_UNSYNCED   = 'h1078;
localparam int C_REO_PKT_RELEASED    = 'h107C;
localparam int C_REO_LOSS_DROP       = 'h1080;
localparam int C_SCHED_CREDIT_ISSUED = 'h10A0;
localparam int C_SCHED_CREDIT_RET    = 'h10A4;
localparam int C_SCHED_CREDIT_SETTLED = 'h10A8;
localparam int C_SCHED_SETTLE_DROPPED = 'h10AC;
localparam int C_CTL_CELL_SENT       = 'h10B0;
localparam int C_CTL_CELL_RECEIVED   = 'h10B4;
localparam int C_CTL_SETUP_REFUSED   = 'h10B8;
localparam int C_CTL_SETUP_TIMEOUT   = 'h10BC;
localparam int C_CTL_SYNC_DONE       = 'h10C0;
localparam int C_CTL_NO_ROUTE        = 'h10C8;
localparam int C_CTL_PEER_LOST       = 'h10CC;
localparam int C_EGR_PKT_SENT        = 'h10D0;
localparam int C_EGR_DROP_OVERFLOW   = 'h10D4;
localparam int C_SCHED_SETTLED_BYTES = 'h10E4;
localparam int C_FTX_CELL_SENT       = 'h1100;
localparam int C_FTX_LINK_DOWN       = 'h1140;
localparam int C_FRX_CELL_RECEIVED   = 'h1180;
localparam int C_FRX_CRC_ERROR       = 'h11C0;
localparam int C_FRX_MALFORMED       = 'h1200;
localparam int C_FRX_LOST_CELL       = 'h1240;

localparam int TBL_MAP       = 1;
localparam int TBL_VOQ_ATTR  = 2;
localparam int TBL_VOQ_MIN   = 3;
localparam int TBL_MC_GROUP  = 4;
localparam int TBL_MC_MEMBER = 5;
localparam int TBL_VOQ_STATE = 7;

// VOQ_STATE words
localparam int VS_BALANCE  = 2;
localparam int VS_CREDITED = 3;
localparam int VS_CONSUMED = 4;
localparam int VS_RETURNED = 5;

localparam int IRQ_LINK_DOWN = 2;
localparam int IRQ_CRC       = 3;
localparam int IRQ_LOSS      = 4;
localparam int IRQ_OVERFLOW  = 5;

// -----------------------------------------------------------------------------
// Environment
// -----------------------------------------------------------------------------

class tb_env;
  virtual tb_ctl_if #(.DEVS(TB_DEVS)) ctl;
  apb_master    apb[TB_DEVS];
  scoreboard    sb;
  host_driver   ing[TB_DEVS];
  host_monitor  egr[TB_DEVS];
  fabric_model  fe;
  tb_rng        rng;
  longint       cycle;
  int           dev_id[TB_DEVS];

  // Sampled at the clock edge
  bit                       obs_rst_n[TB_DEVS];
  bit                       obs_ing_tready[TB_DEVS];
  bit                       obs_egr_tvalid[TB_DEVS];
  bit [1023:0]              obs_egr_tdata[TB_DEVS];
  bit [127:0]               obs_egr_tkeep[TB_DEVS];
  bit                       obs_egr_tlast[TB_DEVS];
  bit [19:0]                obs_egr_tuser[TB_DEVS];
  bit [TB_LINKS-1:0]        obs_tx_valid[TB_DEVS];
  bit [TB_LINKS-1:0][127:0] obs_tx_data[TB_DEVS];
  bit                       obs_irq[TB_DEVS];
  bit                       rst_prev[TB_DEVS];

  // Progress and limits
  longint       last_progress;
  bit           watchdog_armed;
  int           watchdog = 20000;
  longint       max_cycles = 3000000;

  // Guard time set before the peers are enabled. The hold-off after reset
  // is twice this, so it sets how long bring-up takes.
  int           sync_guard = 4096;

  // Mapping in use
  int           ports[$];
  int           voq_port_of[TB_DEVS][int];

  // Figures read after reset
  int           reset_free_pages[TB_DEVS];
  int           reset_free_descs[TB_DEVS];
  int           reset_free_slots[TB_DEVS];

  // What the test did, for the end checks
  bit           faults;             // cells lost or links failed on purpose
  bit           link_bounced[TB_DEVS][TB_LINKS];
  bit           expect_no_overflow;
  bit           flushes;            // VOQs flushed by register
  bit           stale_cells;        // a peer sends in a session the other ended
  int           counters[TB_DEVS][int];

  // Progress of one device's enqueues and own-port deliveries, in windows
  int           watch_dev = -1;
  int           watch_step;
  longint       watch_window_end;
  longint       watch_window_bytes;
  longint       watch_stall;
  longint       watch_longest;
  int           watch_windows;
  int           watch_empty;
  longint       watch_first_empty;    // end of the first window without own-port traffic

  function new(virtual tb_ctl_if #(.DEVS(TB_DEVS)) ctl_if, virtual tb_apb_if apb0, virtual tb_apb_if apb1);
    ctl = ctl_if;
    apb[0] = new(apb0, 0);
    apb[1] = new(apb1, 1);
`ifdef TB_THREE
    apb[2] = null;
`endif
    sb = new();
`ifdef TB_MESH
    begin
      mesh_model mesh;
      mesh = new(sb);
      fe = mesh;
    end
`else
    fe = new(sb);
`endif
    rng = new(RS_TEST);
    cycle = 0;
    last_progress = 0;
    watchdog_armed = 0;
    faults = 0;
    expect_no_overflow = 1;
    flushes = 0;
    stale_cells = 0;
    for (int d = 0; d < TB_DEVS; d++) begin
      dev_id[d] = d + 1;
      sb.dev_id[d] = dev_id[d];
      ing[d] = new(d, sb);
      egr[d] = new(d, sb);
      rst_prev[d] = 0;
      for (int l = 0; l < TB_LINKS; l++) link_bounced[d][l] = 0;
    end
  endfunction

`ifdef TB_THREE
  // The third device's APB port, given once the environment exists
  function void attach_apb(int d, virtual tb_apb_if apb_if);
    apb[d] = new(apb_if, d);
    apb[d].rng = new(RS_APB_EXTRA + d);
  endfunction

`endif
  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------

  function void tick(bit [TB_DEVS-1:0] rst_n, bit [TB_DEVS-1:0] ing_tready, bit [TB_DEVS-1:0] egr_tvalid,
                     bit [TB_DEVS-1:0][1023:0] egr_tdata, bit [TB_DEVS-1:0][127:0] egr_tkeep,
                     bit [TB_DEVS-1:0] egr_tlast, bit [TB_DEVS-1:0][19:0] egr_tuser,
                     bit [TB_DEVS-1:0][TB_LINKS-1:0] tx_valid, bit [TB_DEVS-1:0][TB_LINKS-1:0][127:0] tx_data,
                     bit [TB_DEVS-1:0] irq);
    int falling;
    for (int d = 0; d < TB_DEVS; d++) begin
      obs_rst_n[d]      = rst_n[d];
      obs_ing_tready[d] = ing_tready[d];
      obs_egr_tvalid[d] = egr_tvalid[d];
      obs_egr_tdata[d]  = egr_tdata[d];
      obs_egr_tkeep[d]  = egr_tkeep[d];
      obs_egr_tlast[d]  = egr_tlast[d];
      obs_egr_tuser[d]  = egr_tuser[d];
      obs_tx_valid[d]   = tx_valid[d];
      obs_tx_data[d]    = tx_data[d];
      obs_irq[d]        = irq[d];
    end
    cycle++;
    tb_log::cycle = cycle;
    if (watch_dev >= 0) watch_cycle(ing[watch_dev].tvalid && !obs_ing_tready[watch_dev]);

    falling = 0;
    for (int d = 0; d < TB_DEVS; d++) if (rst_prev[d] && !obs_rst_n[d]) falling++;
    if (falling == TB_DEVS) begin
      sb.reset_all();
      fe.clear_stats();
    end
    for (int d = 0; d < TB_DEVS; d++) begin
      if (rst_prev[d] && !obs_rst_n[d]) core_reset_seen(d, falling != TB_DEVS);
      rst_prev[d] = obs_rst_n[d];
    end

    for (int d = 0; d < TB_DEVS; d++) begin
      ing[d].tick(cycle, obs_ing_tready[d]);
      egr[d].tick(cycle, obs_rst_n[d], obs_egr_tvalid[d], obs_egr_tdata[d], obs_egr_tkeep[d], obs_egr_tlast[d],
                  obs_egr_tuser[d]);
      fe.keepalive[d] = pkm_dpi_reg(d, R_KEEPALIVE) & 'hFFFF;
      fe.in_rst_n[d] = obs_rst_n[d];
      fe.in_tx_valid[d] = obs_tx_valid[d];
      fe.in_tx_data[d] = obs_tx_data[d];
    end
    fe.tick(cycle);

    for (int d = 0; d < TB_DEVS; d++)
      if (ing[d].last_move == cycle || egr[d].last_move == cycle) last_progress = cycle;
    if (fe.last_cell_move == cycle) last_progress = cycle;
    if (watchdog_armed && cycle - last_progress > longint'(watchdog))
      tb_log::error($sformatf("watchdog: nothing moved for %0d cycles with %0d packets outstanding", watchdog,
                              sb.outstanding()));
    if (cycle > max_cycles) tb_log::error($sformatf("test ran past %0d cycles", max_cycles));
  endfunction

  // Watches device d from now on: the longest run of cycles in which its
  // ingress offers a beat that is not taken, and the windows of step cycles
  // in which nothing from d reaches d's own ports
  function void watch_start(int d, int step);
    watch_dev = d;
    watch_step = step;
    watch_window_end = cycle + longint'(step);
    watch_window_bytes = sb.own_bytes[d];
    watch_stall = 0;
    watch_longest = 0;
    watch_windows = 0;
    watch_empty = 0;
    watch_first_empty = -1;
  endfunction

  function void watch_cycle(bit refused);
    watch_stall = refused ? watch_stall + 1 : 0;
    if (watch_stall > watch_longest) watch_longest = watch_stall;
    if (cycle >= watch_window_end) begin
      watch_windows++;
      if (sb.own_bytes[watch_dev] == watch_window_bytes) begin
        if (watch_empty == 0) watch_first_empty = cycle;
        watch_empty++;
      end
      watch_window_bytes = sb.own_bytes[watch_dev];
      watch_window_end = cycle + longint'(watch_step);
    end
  endfunction

  // A core reset clears the device, so the model and the books follow it
  function void core_reset_seen(int d, bit alone);
    tb_log::note($sformatf("device %0d core reset", d));
    pkm_dpi_core_reset(d);
    ing[d].abort();
    egr[d].abort();
    fe.device_reset(d);
    fe.set_depths(d, 16, 4);
    if (alone) sb.core_reset(d);
    for (int l = 0; l < TB_LINKS; l++) link_bounced[d][l] = 0;
`ifdef TB_MESH
    // The peer's end of every link drops with the reset device's end
    for (int l = 0; l < TB_LINKS; l++) link_bounced[TB_DEVS-1-d][l] = alone;
`endif
  endfunction

  task wait_cycles(int n);
    repeat (n) @(posedge ctl.clk);
  endtask

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------

  task reg_write(int d, int addr, int data, int strb = 'hF, bit expect_error = 0);
    int rdata;
    bit err;
    bit completed;
    apb[d].access(1, addr, data, strb, rdata, err, completed);
    if (!completed) return;
    if (err != expect_error)
      tb_log::error($sformatf("device %0d: APB write %04h=%08h completed with pslverr=%0d", d, addr, data, err));
    if (!err) begin
      pkm_dpi_apb_write(d, addr, data, strb);
      if (addr == R_LINK_CREDITS) fe.set_depths(d, pkm_dpi_reg(d, R_LINK_CREDITS) & 'hFF,
                                                (pkm_dpi_reg(d, R_LINK_CREDITS) >> 8) & 'hFF);
    end
  endtask

  // Reads are checked against the model wherever it knows the value
  task reg_read(int d, int addr, output int data, input bit expect_error = 0);
    int expected;
    bit err;
    bit completed;
    apb[d].access(0, addr, 0, 0, data, err, completed);
    if (!completed) return;
    if (err != expect_error)
      tb_log::error($sformatf("device %0d: APB read %04h completed with pslverr=%0d", d, addr, err));
    if (!err && pkm_dpi_expect_read(d, addr, expected) && data != expected) begin
      if (addr == R_TBL_RDATA)
        tb_log::error($sformatf("device %0d: table %0d entry %0d reads %08h, expected %08h", d,
                                (pkm_dpi_reg(d, R_TBL_ADDR) >> 16) & 'hF, pkm_dpi_reg(d, R_TBL_ADDR) & 'hFFFF, data,
                                expected));
      else tb_log::error($sformatf("device %0d: register %04h reads %08h, expected %08h", d, addr, data, expected));
    end
  endtask

  task tbl_write(int d, int table_id, int entry, int data);
    reg_write(d, R_TBL_ADDR, (table_id << 16) | entry);
    reg_write(d, R_TBL_WDATA, data);
    reg_write(d, R_TBL_CMD, 2);
  endtask

  // The owner may refuse a larger minimum, never a smaller one. A refusal
  // completes with pslverr, keeps the entry and leaves the minimum in force in
  // TBL_RDATA.
  task voq_min_write(int d, int entry, int pages, bit must_refuse = 0, bit must_grant = 0);
    int rdata;
    int in_force;
    bit err;
    bit completed;
    reg_write(d, R_TBL_ADDR, (TBL_VOQ_MIN << 16) | entry);
    reg_write(d, R_TBL_WDATA, pages);
    in_force = pkm_dpi_table(d, TBL_VOQ_MIN, entry);
    apb[d].access(1, R_TBL_CMD, 2, 'hF, rdata, err, completed);
    if (!completed) return;
    if (err && pages <= in_force)
      tb_log::error($sformatf("device %0d: VOQ_MIN %0d of %0d pages refused with %0d in force", d, entry, pages, in_force));
    if (!err && must_refuse)
      tb_log::error($sformatf("device %0d: VOQ_MIN %0d of %0d pages kept where it must be refused", d, entry, pages));
    if (err && must_grant)
      tb_log::error($sformatf("device %0d: VOQ_MIN %0d of %0d pages refused with a slot free and the buffer empty", d,
                              entry, pages));
    if (err) begin
      pkm_dpi_table_refused(d);
      reg_read(d, R_TBL_RDATA, rdata);
    end else begin
      pkm_dpi_apb_write(d, R_TBL_CMD, 2, 'hF);
    end
  endtask

  task tbl_read(int d, int table_id, int entry, output int data);
    reg_write(d, R_TBL_ADDR, (table_id << 16) | entry);
    reg_write(d, R_TBL_CMD, 1);
    reg_read(d, R_TBL_RDATA, data);
  endtask

  // ---------------------------------------------------------------------------
  // Bring-up
  // ---------------------------------------------------------------------------

  // Both resets from time zero. The APB reset ends first, so its first access
  // meets a core still in reset and must fail. The first access after the core
  // reset ends must then complete normally.
  task power_up();
    int data;
    for (int d = 0; d < TB_DEVS; d++) begin
      ctl.rst_n[d] = 0;
      apb[d].vif.presetn = 0;
    end
    wait_cycles(rng.range(10, 30));
    fork
      begin
        apb_reset_release_and_access(0, 1);
      end
      begin
        apb_reset_release_and_access(1, 1);
      end
`ifdef TB_THREE
      begin
        apb_reset_release_and_access(2, 1);
      end
`endif
    join
    for (int d = 0; d < TB_DEVS; d++) reg_write(d, R_DEV_ID, 5, 'hF, 1);
    @(negedge ctl.clk);
    for (int d = 0; d < TB_DEVS; d++) ctl.rst_n[d] = 1;
    fork
      begin
        first_access_after_core_reset(0);
      end
      begin
        first_access_after_core_reset(1);
      end
`ifdef TB_THREE
      begin
        first_access_after_core_reset(2);
      end
`endif
    join
    for (int d = 0; d < TB_DEVS; d++) begin
      reg_read(d, R_DEV_ID, data);
      read_reset_figures(d);
    end
  endtask

  // Ends the APB reset with an access in the first cycle after it
  task apb_reset_release_and_access(int d, bit core_in_reset);
    int data;
    bit err;
    bit completed;
    @(negedge apb[d].vif.pclk);
    apb[d].vif.presetn = 1;
    apb[d].access_now(0, R_ID, 0, 0, data, err, completed);
    if (!completed) tb_log::error($sformatf("device %0d: first APB access after the APB reset never completed", d));
    else if (err != core_in_reset)
      tb_log::error($sformatf("device %0d: first APB access after the APB reset has pslverr=%0d with the core %s", d,
                              err, core_in_reset ? "in reset" : "running"));
    else if (!err && data != 'h504B4643)
      tb_log::error($sformatf("device %0d: first APB access after the APB reset read ID %08h", d, data));
  endtask

  task first_access_after_core_reset(int d);
    int data;
    bit err;
    bit completed;
    @(posedge ctl.clk);
    @(negedge apb[d].vif.pclk);
    apb[d].access_now(0, R_ID, 0, 0, data, err, completed);
    if (!completed || err || data != 'h504B4643)
      tb_log::error($sformatf("device %0d: first APB access after the core reset: completed=%0d pslverr=%0d ID=%08h",
                              d, completed, err, data));
  endtask

  task read_reset_figures(int d);
    reg_read(d, R_FREE_PAGES, reset_free_pages[d]);
    reg_read(d, R_FREE_DESCS, reset_free_descs[d]);
    reg_read(d, R_REO_FREE_SLOTS, reset_free_slots[d]);
    if (reset_free_pages[d] != int'(TB_BUILD.buf_pages) || reset_free_descs[d] != int'(TB_BUILD.descriptors) ||
        reset_free_slots[d] != int'(TB_BUILD.reo_slots))
      tb_log::error($sformatf("device %0d after reset: FREE_PAGES %0d FREE_DESCS %0d REO_FREE_SLOTS %0d, expected %0d %0d %0d",
                              d, reset_free_pages[d], reset_free_descs[d], reset_free_slots[d], TB_BUILD.buf_pages,
                              TB_BUILD.descriptors, TB_BUILD.reo_slots));
  endtask

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  // Picks the egress ports in use and a VOQ port for every system port each
  // source device can send to
  function void plan_mapping(int nports);
    int all[$];
    ports.delete();
    for (int p = 0; p < TB_PORTS; p++) all.push_back(p);
    all.shuffle();
    for (int i = 0; i < nports; i++) ports.push_back(all[i]);
    ports.sort();
    for (int s = 0; s < TB_DEVS; s++) begin
      int voq_ports[$];
      int k;
      for (int v = 0; v < int'(TB_BUILD.voq_ports); v++) voq_ports.push_back(v);
      for (int i = voq_ports.size() - 1; i > 0; i--) begin
        int j;
        int t;
        j = rng.range(0, i);
        t = voq_ports[i];
        voq_ports[i] = voq_ports[j];
        voq_ports[j] = t;
      end
      k = 0;
      voq_port_of[s].delete();
      for (int e = 0; e < TB_DEVS; e++)
        foreach (ports[i]) begin
          voq_port_of[s][sysport(e, ports[i])] = voq_ports[k];
          k++;
        end
    end
  endfunction

  function int sysport(int d, int port);
    return (dev_id[d] << 5) | port;
  endfunction

  function int unused_port();
    for (int p = TB_PORTS - 1; p >= 0; p--) begin
      bit used;
      used = 0;
      foreach (ports[i]) if (ports[i] == p) used = 1;
      if (!used) return p;
    end
    return 0;
  endfunction

  task configure_device(int d);
    int words[4];
    int data;
    reg_write(d, R_DEV_ID, dev_id[d]);
`ifdef TB_MESH
    reg_write(d, R_MESH_PEER, dev_id[TB_DEVS-1-d]);
`endif
    if (sync_guard != 0) reg_write(d, R_SYNC_GUARD, sync_guard);
    for (int w = 0; w < 4; w++) words[w] = 0;
    for (int e = 0; e < TB_DEVS; e++) if (e != d) words[dev_id[e] / 32] |= 1 << (dev_id[e] % 32);
    for (int w = 0; w < 4; w++) if (words[w] != 0) reg_write(d, R_PEER_ENABLE + 4 * w, words[w]);
    foreach (voq_port_of[d][sp]) begin
      int e;
      e = sb.index_of(sp >> 5);
      tbl_write(d, TBL_MAP, sp, 'h8000 | voq_port_of[d][sp]);
      tbl_write(d, TBL_VOQ_ATTR, voq_port_of[d][sp], ((sp & 'h1F) << 8) | dev_id[e]);
    end
    reg_write(d, R_IRQ_ENABLE, (1 << IRQ_LINK_DOWN) | (1 << IRQ_CRC) | (1 << IRQ_LOSS) | (1 << IRQ_OVERFLOW));
    begin
      int keys[$];
      foreach (voq_port_of[d][sp]) keys.push_back(sp);
      if (keys.size() != 0) tbl_read(d, TBL_MAP, keys[rng.range(0, keys.size() - 1)], data);
    end
  endtask

  task configure_all();
    fork
      begin
        configure_device(0);
      end
      begin
        configure_device(1);
      end
`ifdef TB_THREE
      begin
        configure_device(2);
      end
`endif
    join
  endtask

  // Every device must report every other one synchronized
  task wait_synced(int limit = 60000);
    longint deadline;
    deadline = cycle + longint'(limit);
    for (int d = 0; d < TB_DEVS; d++) begin
      forever begin
        bit all;
        all = 1;
        for (int e = 0; e < TB_DEVS; e++) begin
          int data;
          if (e == d) continue;
          reg_read(d, R_PEER_SYNCED + 4 * (dev_id[e] / 32), data);
          if (((data >> (dev_id[e] % 32)) & 1) == 0) all = 0;
        end
        if (all) break;
        if (cycle > deadline) begin
          tb_log::error($sformatf("device %0d did not report its peers synchronized within %0d cycles", dev_id[d],
                                  limit));
          return;
        end
        wait_cycles(256);
      end
    end
    tb_log::note("peers synchronized");
  endtask

  task bring_up(int nports, int max_skew);
    fe.set_skew(max_skew);
    plan_mapping(nports);
    power_up();
    configure_all();
    wait_synced();
  endtask

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------

  function void traffic(int d, int packets, bit to_self, bit to_others);
    traffic_cfg cfg;
    cfg = ing[d].cfg;
    cfg.dests.delete();
    cfg.unmapped.delete();
    for (int e = 0; e < TB_DEVS; e++) begin
      if ((e == d && !to_self) || (e != d && !to_others)) continue;
      foreach (ports[i]) cfg.dests.push_back(sysport(e, ports[i]));
      cfg.unmapped.push_back(sysport(e, unused_port()));
    end
    cfg.remaining = packets;
    cfg.enabled = 1;
  endfunction

  function void backpressure(int ready_permille, int stall_permille, int xoff_permille);
    for (int d = 0; d < TB_DEVS; d++) begin
      egr[d].cfg.ready_permille = ready_permille;
      egr[d].cfg.stall_permille = stall_permille;
      egr[d].cfg.stall_max = 64;
      egr[d].cfg.xoff_permille = xoff_permille;
    end
  endfunction

  function bit drivers_idle();
    for (int d = 0; d < TB_DEVS; d++) if (!ing[d].idle()) return 0;
    return 1;
  endfunction

  // The watchdog counts from the moment it is armed, because configuration
  // and handshakes can run longer than its limit with no packet moving
  task arm_watchdog();
    if (!watchdog_armed) last_progress = cycle;
    watchdog_armed = 1;
  endtask

  task wait_drivers_idle();
    arm_watchdog();
    while (!drivers_idle()) wait_cycles(32);
  endtask

  // Lifts backpressure and waits until nothing has moved for a while, long
  // enough for a loss timeout to fire and for credit frames to settle
  task drain(int quiet = 4000);
    arm_watchdog();
    for (int d = 0; d < TB_DEVS; d++) begin
      egr[d].cfg.ready_permille = 1000;
      egr[d].cfg.stall_permille = 0;
      egr[d].cfg.xoff_permille = 0;
      egr[d].release_xoff();
    end
    wait_drivers_idle();
    forever begin
      wait_cycles(100);
      if (cycle - last_progress >= longint'(quiet)) break;
      if (sb.outstanding() == 0 && cycle - last_progress >= 1500) break;
    end
    watchdog_armed = 0;

    // Credit frames and control messages settle after the last data cell
    wait_cycles(1000);
  endtask

  // One packet on every context in use, so a loss at the tail of a context
  // shows as a gap that the receiver must count
  task sweep();
    for (int s = 0; s < TB_DEVS; s++)
      for (int e = 0; e < TB_DEVS; e++)
        for (int tc = 0; tc < 8; tc++) ing[s].push(sysport(e, ports[0]), tc, 0, 64);
    wait_drivers_idle();
  endtask

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------

  task read_counters(int d);
    int addrs[$];
    int data;
    for (int a = C_ING_PKT_ACCEPTED; a <= C_ING_DROP_MC_EMPTY; a += 4) addrs.push_back(a);
    addrs.push_back(C_BUF_PKT_DEQUEUED);
    addrs.push_back(C_BUF_PKT_FLUSHED);
    for (int a = C_VOQ_CREDIT_IN; a <= C_VOQ_STATUS_OFF; a += 4) addrs.push_back(a);
    addrs.push_back(C_SCHED_BURST);
    addrs.push_back(C_SCHED_PARKED);
    addrs.push_back(C_SEG_CELL_SENT);
    addrs.push_back(C_SEG_PKT_DISCARDED);
    addrs.push_back(C_FTX_NO_ROUTE);
    for (int a = C_REO_DROP_WINDOW; a <= C_REO_PKT_RELEASED; a += 4) addrs.push_back(a);
    for (int c = 0; c < 8; c++) addrs.push_back(C_REO_LOSS_DROP + 4 * c);
    addrs.push_back(C_SCHED_CREDIT_ISSUED);
    addrs.push_back(C_SCHED_CREDIT_RET);
    addrs.push_back(C_SCHED_CREDIT_SETTLED);
    addrs.push_back(C_SCHED_SETTLE_DROPPED);
    addrs.push_back(C_SCHED_SETTLED_BYTES);
    for (int a = C_CTL_CELL_SENT; a <= C_CTL_SYNC_DONE; a += 4) addrs.push_back(a);
    addrs.push_back(C_CTL_NO_ROUTE);
    addrs.push_back(C_CTL_PEER_LOST);
    for (int w = 0; w < 4; w++) addrs.push_back(R_PEER_SYNCED + 4 * w);
    addrs.push_back(C_EGR_PKT_SENT);
    addrs.push_back(C_EGR_DROP_OVERFLOW);
    for (int l = 0; l < TB_LINKS; l++) begin
      addrs.push_back(C_FTX_CELL_SENT + 4 * l);
      addrs.push_back(C_FTX_LINK_DOWN + 4 * l);
      addrs.push_back(C_FRX_CELL_RECEIVED + 4 * l);
      addrs.push_back(C_FRX_CRC_ERROR + 4 * l);
      addrs.push_back(C_FRX_MALFORMED + 4 * l);
      addrs.push_back(C_FRX_LOST_CELL + 4 * l);
    end
    addrs.push_back(R_FREE_PAGES);
    addrs.push_back(R_FREE_DESCS);
    addrs.push_back(R_REO_FREE_SLOTS);
    addrs.push_back(R_LINK_UP);
    addrs.push_back(R_IRQ_STATUS);
    addrs.push_back(R_IRQ_ENABLE);
    counters[d].delete();
    foreach (addrs[i]) begin
      reg_read(d, addrs[i], data);
      counters[d][addrs[i]] = data;
    end
  endtask

  function longint cnt(int d, int addr);
    if (!counters[d].exists(addr)) return 0;
    return longint'(unsigned'(counters[d][addr]));
  endfunction

  function longint loss_drops(int d);
    longint n;
    n = 0;
    for (int c = 0; c < 8; c++) n += cnt(d, C_REO_LOSS_DROP + 4 * c);
    return n;
  endfunction

  function void check_eq(string what, longint got, longint expected);
    if (got != expected) tb_log::error($sformatf("%s is %0d, expected %0d", what, got, expected));
  endfunction

  function void check_ge(string what, longint got, longint floor);
    if (got < floor) tb_log::error($sformatf("%s is %0d, expected at least %0d", what, got, floor));
  endfunction

  task end_of_test();
    // A charge left by a lost cell or control message is retired within two
    // settle waits, one holder-queue pass and two control-cell delays
    if (fe.ctrl_dropped + fe.late_for_down + fe.discarded_down + fe.links_lost + fe.cells_corrupted +
        fe.cut_dropped != 0)
      wait_cycles(TB_SETTLE_BOUND);
    fork
      begin
        read_counters(0);
      end
      begin
        read_counters(1);
      end
`ifdef TB_THREE
      begin
        read_counters(2);
      end
`endif
    join
    if (tb_log::errors >= tb_log::max_errors) return;
    report();
    fe.final_check();
    check_delivery();
    check_seg_discards();
    check_devices();
    check_links();
`ifdef TB_DUT
    // The behavioural device of the self-test has no end-to-end credits
    if ($test$plusargs("no_credit_check")) return;
`endif
    check_credits();
  endtask

  // Every accepted packet delivered or counted by exactly one cause
  function void check_delivery();
    longint admitted;
    longint accounted;
    longint undelivered;
    longint counted;
    longint diff;
    longint passed;
    longint extra_lo;
    longint extra_hi;
    longint admitted_more;
    admitted_more = 0;
    passed = 0;
    for (int d = 0; d < TB_DEVS; d++) passed += sb.passed_over[d];
    undelivered = passed + sb.close_books();
    admitted = 0;
    accounted = 0;
    counted = 0;
    for (int d = 0; d < TB_DEVS; d++) begin
      string dev;
      longint taken;
      dev = $sformatf("device %0d", dev_id[d]);
      taken = cnt(d, C_ING_PKT_ACCEPTED) + cnt(d, C_ING_DROP_UNMAPPED) + cnt(d, C_ING_DROP_ADMISSION) +
              cnt(d, C_ING_DROP_NO_DESC) + cnt(d, C_ING_DROP_OVERSIZE) + cnt(d, C_ING_DROP_MC_EMPTY);
      check_eq({dev, " ING_PKT_ACCEPTED plus ingress drops"}, taken, sb.sent[d]);
      check_eq({dev, " ING_DROP_UNMAPPED"}, cnt(d, C_ING_DROP_UNMAPPED), sb.pred_unmapped[d]);
      check_eq({dev, " ING_DROP_MC_EMPTY"}, cnt(d, C_ING_DROP_MC_EMPTY), sb.pred_mc_empty[d]);
      if (cnt(d, C_ING_DROP_OVERSIZE) > sb.pred_oversize[d])
        tb_log::error($sformatf("%s ING_DROP_OVERSIZE is %0d with %0d oversize packets sent", dev,
                                cnt(d, C_ING_DROP_OVERSIZE), sb.pred_oversize[d]));
      check_eq({dev, " EGR_PKT_SENT"}, cnt(d, C_EGR_PKT_SENT), sb.delivered[d]);
      check_eq({dev, " REO_PKT_RELEASED"}, cnt(d, C_REO_PKT_RELEASED), sb.delivered[d] + cnt(d, C_EGR_DROP_OVERFLOW));
      // A multicast packet is one accepted packet and one descriptor per
      // replica. Which packets admission refused is not known, so the
      // replicas lie between those of packets known to be admitted and
      // those of every multicast packet.
      sb.mc_extra(d, extra_lo, extra_hi);
      if (cnt(d, C_ING_DROP_ADMISSION) + cnt(d, C_ING_DROP_NO_DESC) == 0) extra_lo = extra_hi;
      if (extra_hi == 0) begin
        check_eq({dev, " BUF_PKT_DEQUEUED"}, cnt(d, C_BUF_PKT_DEQUEUED),
                 cnt(d, C_ING_PKT_ACCEPTED) - cnt(d, C_BUF_PKT_FLUSHED));
      end else begin
        longint replicas;
        replicas = cnt(d, C_BUF_PKT_DEQUEUED) + cnt(d, C_BUF_PKT_FLUSHED) - cnt(d, C_ING_PKT_ACCEPTED);
        if (replicas < extra_lo || replicas > extra_hi)
          tb_log::error($sformatf("%s BUF_PKT_DEQUEUED %0d plus BUF_PKT_FLUSHED %0d exceed ING_PKT_ACCEPTED %0d by %0d, the multicast replicas give %0d to %0d",
                                  dev, cnt(d, C_BUF_PKT_DEQUEUED), cnt(d, C_BUF_PKT_FLUSHED), cnt(d, C_ING_PKT_ACCEPTED),
                                  replicas, extra_lo, extra_hi));
      end
      admitted += cnt(d, C_ING_PKT_ACCEPTED) - cnt(d, C_BUF_PKT_FLUSHED) + extra_lo;
      admitted_more += extra_hi - extra_lo;
      // Packets discarded at segmentation were dequeued toward a peer that
      // reset before they left, so they count where they were admitted
      accounted += longint'(sb.delivered[d]) + loss_drops(d) + cnt(d, C_EGR_DROP_OVERFLOW) +
                   cnt(d, C_SEG_PKT_DISCARDED);
      counted += cnt(d, C_ING_DROP_ADMISSION) + cnt(d, C_ING_DROP_NO_DESC) + cnt(d, C_ING_DROP_OVERSIZE) +
                 cnt(d, C_BUF_PKT_FLUSHED) + loss_drops(d) + cnt(d, C_EGR_DROP_OVERFLOW) +
                 cnt(d, C_SEG_PKT_DISCARDED);
    end
    accounted -= sb.exposed_delivered;
    diff = admitted - accounted;
    if (diff + admitted_more < -sb.slack_lo || diff > sb.slack_hi)
      tb_log::error($sformatf("%0d admitted packets are neither delivered nor counted (%0d undelivered, %0d counted drops, reset allowance %0d to %0d)",
                              diff, undelivered, counted, -sb.slack_lo, sb.slack_hi));
    tb_log::info($sformatf("delivery: %0d delivered, %0d undelivered, %0d counted drops, %0d seen on the fabric",
                           total_delivered(), undelivered, counted, sb.wire_matched));
  endfunction

  // Packets discarded at segmentation. Each peer reset at a device beyond
  // the first Sync with each peer can discard at most the packets popped
  // toward that peer and not yet wholly packed: 16 in the buffer's packet
  // queue, the one being read, 8 beats read ahead, the segmenter's skid,
  // input and packing stages, and 27 that end in its open cell. Before the
  // first Sync with a peer no burst toward it has balance. A peer had its
  // first Sync if it is synchronized at the end or was declared lost. Every
  // discarded packet is one that never crossed the fabric whole.
  localparam int SEG_DISCARD_PER_RESET = 16 + 1 + 8 + 3 + 27;

  function int first_syncs(int d);
    int n;
    n = 0;
    for (int e = 0; e < TB_DEVS; e++) begin
      longint words;
      if (e == d) continue;
      words = cnt(d, R_PEER_SYNCED + 4 * (dev_id[e] / 32));
      if (((words >> (dev_id[e] % 32)) & 1) != 0 || fe.declared[d][e] != 0) n++;
    end
    return n;
  endfunction

  function void check_seg_discards();
    for (int d = 0; d < TB_DEVS; d++) begin
      string  dev;
      longint resets;
      longint bound;
      longint off_wire;
      dev = $sformatf("device %0d", dev_id[d]);
      resets = cnt(d, C_CTL_SYNC_DONE) - first_syncs(d);
      if (resets < 0) resets = 0;
      resets += cnt(d, C_CTL_PEER_LOST);
      bound = SEG_DISCARD_PER_RESET * resets;
      off_wire = 0;
      foreach (sb.missed_off_wire[d][v]) off_wire += sb.missed_off_wire[d][v];
      if (off_wire < bound) bound = off_wire;
      if (cnt(d, C_SEG_PKT_DISCARDED) != 0)
        tb_log::info($sformatf("%s: SEG_PKT_DISCARDED %0d after %0d peer resets, %0d packets never whole on the fabric",
                               dev, cnt(d, C_SEG_PKT_DISCARDED), resets, off_wire));
      if (cnt(d, C_SEG_PKT_DISCARDED) > bound)
        tb_log::error($sformatf("%s SEG_PKT_DISCARDED is %0d, expected at most %0d (%0d peer resets beyond the first Syncs, %0d packets never whole on the fabric)",
                                dev, cnt(d, C_SEG_PKT_DISCARDED), bound, resets, off_wire));
    end
  endfunction

  function longint total_delivered();
    longint n;
    n = 0;
    for (int d = 0; d < TB_DEVS; d++) n += sb.delivered[d];
    return n;
  endfunction

  // Buffers back to their reset figures, and no drop of a cause the test did
  // not provoke
  function void check_devices();
    for (int d = 0; d < TB_DEVS; d++) begin
      string dev;
      dev = $sformatf("device %0d", dev_id[d]);
      check_eq({dev, " FREE_PAGES once quiet"}, cnt(d, R_FREE_PAGES), reset_free_pages[d]);
      check_eq({dev, " FREE_DESCS once quiet"}, cnt(d, R_FREE_DESCS), reset_free_descs[d]);
      check_eq({dev, " REO_FREE_SLOTS once quiet"}, cnt(d, R_REO_FREE_SLOTS), reset_free_slots[d]);
      // A peer reset flushes VOQs and drops cells of the old session, and so
      // does a peer-loss declaration, whose flushes are packets toward the
      // declared peer that never crossed the fabric
      if (!sb.device_reset_seen && !flushes) begin
        longint flush_max;
        flush_max = 0;
        for (int e = 0; e < TB_DEVS; e++)
          if (e != d && fe.declared[d][e] != 0) flush_max += sb.off_wire_missing[d][e];
        if (cnt(d, C_BUF_PKT_FLUSHED) > flush_max)
          tb_log::error($sformatf("%s BUF_PKT_FLUSHED is %0d, expected at most %0d (packets toward a declared peer that never crossed the fabric)",
                                  dev, cnt(d, C_BUF_PKT_FLUSHED), flush_max));
      end
      if (!sb.device_reset_seen && !stale_cells) begin
        check_eq({dev, " REO_DROP_EPOCH"}, cnt(d, C_REO_DROP_EPOCH), 0);
        check_eq({dev, " REO_DROP_UNSYNCED"}, cnt(d, C_REO_DROP_UNSYNCED), 0);
      end
      if (expect_no_overflow) check_eq({dev, " EGR_DROP_OVERFLOW"}, cnt(d, C_EGR_DROP_OVERFLOW), 0);
      if (!faults && !sb.device_reset_seen) begin
        check_eq({dev, " REO_DROP_WINDOW"}, cnt(d, C_REO_DROP_WINDOW), 0);
        check_eq({dev, " REO_LOSS_DROP total"}, loss_drops(d), 0);
        check_eq({dev, " FTX_NO_ROUTE"}, cnt(d, C_FTX_NO_ROUTE), 0);
      end
      check_eq({dev, " IRQ_STATUS crc error"}, (cnt(d, R_IRQ_STATUS) >> IRQ_CRC) & 1, crc_errors(d) != 0);
      check_eq({dev, " IRQ_STATUS loss drop"}, (cnt(d, R_IRQ_STATUS) >> IRQ_LOSS) & 1, loss_drops(d) != 0);
      check_eq({dev, " IRQ_STATUS egress overflow"}, (cnt(d, R_IRQ_STATUS) >> IRQ_OVERFLOW) & 1,
               cnt(d, C_EGR_DROP_OVERFLOW) != 0);
      for (int l = 0; l < TB_LINKS; l++)
        if (link_bounced[d][l])
          check_eq({dev, " IRQ_STATUS link down"}, (cnt(d, R_IRQ_STATUS) >> IRQ_LINK_DOWN) & 1, 1);
    end
  endfunction

  function longint crc_errors(int d);
    longint n;
    n = 0;
    for (int l = 0; l < TB_LINKS; l++) n += cnt(d, C_FRX_CRC_ERROR + 4 * l);
    return n;
  endfunction

  // Per-link counters against what the fabric saw
  function void check_links();
`ifdef TB_MESH
    check_mesh_links();
  endfunction

  // Per-link counters against the words on the mesh wires. A link that went
  // down lost words in flight, so only its error counters are compared.
  function void check_mesh_links();
    mesh_model mesh;
    void'($cast(mesh, fe));
    for (int d = 0; d < TB_DEVS; d++) begin
      int up_mask;
      up_mask = 0;
      for (int l = 0; l < TB_LINKS; l++) begin
        string where;
        where = $sformatf("device %0d link %0d", dev_id[d], l);
        if (fe.up[d][l]) up_mask |= 1 << l;
        check_eq({where, " FRX_CRC_ERROR"}, cnt(d, C_FRX_CRC_ERROR + 4 * l), 0);
        if (link_bounced[d][l]) continue;
        check_eq({where, " FRX_LOST_CELL"}, cnt(d, C_FRX_LOST_CELL + 4 * l), 0);
        check_eq({where, " FRX_MALFORMED"}, cnt(d, C_FRX_MALFORMED + 4 * l), 0);
        check_eq({where, " FTX_CELL_SENT (data and control)"}, cnt(d, C_FTX_CELL_SENT + 4 * l), mesh.cells_out[d][l]);
        check_eq({where, " FRX_CELL_RECEIVED (data and control)"}, cnt(d, C_FRX_CELL_RECEIVED + 4 * l),
                 mesh.cells_in[d][l]);
        check_eq({where, " FTX_LINK_DOWN"}, cnt(d, C_FTX_LINK_DOWN + 4 * l), 0);
      end
      check_eq($sformatf("device %0d LINK_UP", dev_id[d]), cnt(d, R_LINK_UP), up_mask);
      if (((cnt(d, R_IRQ_STATUS) & cnt(d, R_IRQ_ENABLE)) != 0) != obs_irq[d])
        tb_log::error($sformatf("device %0d o_irq is %0d with IRQ_STATUS %02h and IRQ_ENABLE %02h", dev_id[d],
                                obs_irq[d], cnt(d, R_IRQ_STATUS), cnt(d, R_IRQ_ENABLE)));
    end
  endfunction

  function void check_fabric_links();
`endif
    for (int d = 0; d < TB_DEVS; d++) begin
      int up_mask;
      up_mask = 0;
      for (int l = 0; l < TB_LINKS; l++) begin
        string where;
        link_endpoint e;
        e = fe.ep[d][l];
        where = $sformatf("device %0d link %0d", dev_id[d], l);
        if (fe.up[d][l]) up_mask |= 1 << l;
        check_eq({where, " FRX_CRC_ERROR"}, cnt(d, C_FRX_CRC_ERROR + 4 * l), e.st_tx_corrupt_frames);
        check_eq({where, " FRX_LOST_CELL"}, cnt(d, C_FRX_LOST_CELL + 4 * l), e.st_tx_corrupt_cells);
        check_eq({where, " FRX_MALFORMED"}, cnt(d, C_FRX_MALFORMED + 4 * l), e.st_tx_junk);
        if (link_bounced[d][l]) continue;
        check_eq({where, " FTX_CELL_SENT (data and control)"}, cnt(d, C_FTX_CELL_SENT + 4 * l),
                 e.st_rx_cells[FT_DATA] + e.st_rx_cells[FT_CTRL]);
        check_eq({where, " FRX_CELL_RECEIVED (data and control)"}, cnt(d, C_FRX_CELL_RECEIVED + 4 * l),
                 e.st_tx_cells[FT_DATA] + e.st_tx_cells[FT_CTRL] - e.st_tx_corrupt_cells);
        check_eq({where, " FTX_LINK_DOWN"}, cnt(d, C_FTX_LINK_DOWN + 4 * l), 0);
      end
      check_eq($sformatf("device %0d LINK_UP", dev_id[d]), cnt(d, R_LINK_UP), up_mask);
      if (((cnt(d, R_IRQ_STATUS) & cnt(d, R_IRQ_ENABLE)) != 0) != obs_irq[d])
        tb_log::error($sformatf("device %0d o_irq is %0d with IRQ_STATUS %02h and IRQ_ENABLE %02h", dev_id[d],
                                obs_irq[d], cnt(d, R_IRQ_STATUS), cnt(d, R_IRQ_ENABLE)));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Credit invariant
  // ---------------------------------------------------------------------------

  // One word of a VOQ's state through the VOQ_STATE table
  task voq_state(int d, int voq, int word, output longint value);
    int data;
    tbl_read(d, TBL_VOQ_STATE, (word << 13) | voq, data);
    value = longint'(unsigned'(data));
  endtask

  // The balance word is a signed byte count. A 24-bit field read without
  // sign extension is taken as negative from bit 23, because no balance
  // can come near 2^23 bytes.
  function longint signed_balance(longint raw);
    if (raw >= 64'h8000_0000) return raw - 64'h1_0000_0000;
    if (raw >= 64'h80_0000) return raw - 64'h100_0000;
    return raw;
  endfunction

  // Credits issued equal credits consumed plus returned plus outstanding,
  // for every pair of devices at the end of every test.
  // Toward the other device, issued and returned are the credit and credit
  // return messages seen on the fabric in the pair's current session (from
  // the last Sync ack with new epochs), less credits the fabric lost, and
  // outstanding is the balance of every VOQ of the pair read through
  // VOQ_STATE. What remains is consumed, which must lie between the cost of
  // the packets delivered or lost that crossed the fabric in this session
  // (and so were dequeued in it), and that cost plus every packet of the
  // pair that never crossed it. Packets
  // lost to the loss timeout were seen on the fabric, so they count as
  // consumed. The bounds meet when no packet of the pair went missing.
  // Through the loopback no message is visible: the credits issued are
  // SCHED_CREDIT_ISSUED less those seen on the fabric, and the VOQ totals
  // give credited and consumed, modulo 2^24.
  task check_credits();
    longint bal_sum[TB_DEVS][TB_DEVS];
    longint credited_sum[TB_DEVS];
    longint consumed_sum[TB_DEVS];
    longint returned_sum[TB_DEVS];
    fork
      begin
        read_balances(0, bal_sum[0], credited_sum[0], consumed_sum[0], returned_sum[0]);
      end
      begin
        read_balances(1, bal_sum[1], credited_sum[1], consumed_sum[1], returned_sum[1]);
      end
`ifdef TB_THREE
      begin
        read_balances(2, bal_sum[2], credited_sum[2], consumed_sum[2], returned_sum[2]);
      end
`endif
    join

    for (int s = 0; s < TB_DEVS; s++) begin
      for (int d = 0; d < TB_DEVS; d++) begin
        longint issued;
        longint returned;
        longint consumed;
        longint low;
        longint high;
        longint settled;
        low = sb.cost_delivered[s][d] + sb.cost_missing_wire(s, d, 0);
        high = sb.cost_delivered[s][d] + sb.cost_missing[s][d];
        if (s != d) begin
          longint start;
          longint delivered;
          start = fe.session_start[s][d];
          delivered = sb.cost_delivered_since(s, d, start);
          low = delivered + sb.cost_missing_wire(s, d, start);
          high = delivered + sb.cost_missing_wire(s, d, start) + sb.off_wire_cost[s][d];
          issued = fe.taken_units[d][s] * TB_CREDIT;
          returned = fe.msg_arg[s][d][MSG_CREDIT_RET];
          consumed = issued - returned - bal_sum[s][d];
          // A credit that reaches the source for a pair that no VOQ port
          // names adds nothing there (interface specification, section
          // 6.3), and the destination settles it. The count rule above takes
          // it, so up to the settled bytes may be counted as consumed here.
          settled = cnt(d, C_SCHED_SETTLED_BYTES);
          tb_log::info($sformatf("credits %0d->%0d (session %0d): %0d bytes issued, %0d returned, %0d held, %0d consumed, %0d settled at the destination, %0d to %0d by the packets",
                                 dev_id[d], dev_id[s], fe.sessions[s][d], issued, returned, bal_sum[s][d], consumed,
                                 settled, low, high));
          if (consumed < low || consumed - settled > high)
            tb_log::error($sformatf("credit invariant %0d->%0d: %0d bytes issued less %0d returned less %0d held leaves %0d consumed, %0d settled at the destination, the packets account for %0d to %0d",
                                    dev_id[d], dev_id[s], issued, returned, bal_sum[s][d], consumed, settled, low,
                                    high));
        end else begin
          longint credited;
          longint lost_inside;
          longint surplus;
          issued = (cnt(d, C_SCHED_CREDIT_ISSUED) - fe.credit_units_out[d]) * TB_CREDIT;
          credited = credited_sum[d];
          // Within 2^23 either side of the lower bound
          consumed = (consumed_sum[d] - low) & 64'hFF_FFFF;
          if (consumed >= 64'h80_0000) consumed -= 64'h100_0000;
          consumed += low;
          tb_log::info($sformatf("credits %0d loopback: %0d bytes issued, %0d credited (mod 2^24), %0d held, %0d consumed, %0d to %0d by the packets",
                                 dev_id[d], issued, credited, bal_sum[d][d], consumed, low, high));
          // Credits for the other device in control cells that the device
          // itself discarded (no route, link down) are counted as issued but
          // never reach the fabric, and so appear here as surplus
          lost_inside = cnt(d, C_CTL_NO_ROUTE);
          for (int l = 0; l < TB_LINKS; l++) lost_inside += cnt(d, C_FTX_LINK_DOWN + 4 * l);
          surplus = (issued - credited) & 64'hFF_FFFF;
          if (surplus >= 64'h80_0000) surplus -= 64'h100_0000;
          if (surplus < 0 || (surplus > 0 && lost_inside == 0))
            tb_log::error($sformatf("credit invariant %0d loopback: %0d bytes issued and %0d credited to the VOQs (mod 2^24), %0d cells discarded by the device",
                                    dev_id[d], issued, credited, lost_inside));
          if (consumed < low || consumed > high)
            tb_log::error($sformatf("credit invariant %0d loopback: the VOQs consumed %0d bytes (mod 2^24), the packets account for %0d to %0d",
                                    dev_id[d], consumed, low, high));
        end
      end
    end

    // Counters against the messages on the fabric, while both devices count
    // from the same start. Loopback traffic adds messages the fabric never
    // sees.
    if (sb.device_reset_seen) return;
    for (int d = 0; d < TB_DEVS; d++) check_settled(d, bal_sum, returned_sum[d]);
    for (int d = 0; d < TB_DEVS; d++) begin
      longint units_out;
      longint credits_in;
      longint returns_out;
      longint returns_in;
      longint ctrl_out;
      longint ctrl_in;
      bit exact;
      string dev;
      dev = $sformatf("device %0d", dev_id[d]);
      units_out = 0;
      credits_in = 0;
      returns_out = 0;
      returns_in = 0;
      ctrl_out = 0;
      ctrl_in = 0;
      for (int e = 0; e < TB_DEVS; e++) begin
        units_out += fe.all_arg[d][e][MSG_CREDIT];
        credits_in += fe.all_count[e][d][MSG_CREDIT] - fe.all_lost[e][d][MSG_CREDIT];
        returns_out += fe.all_count[d][e][MSG_CREDIT_RET];
        returns_in += fe.all_count[e][d][MSG_CREDIT_RET] - fe.all_lost[e][d][MSG_CREDIT_RET];
      end
      for (int l = 0; l < TB_LINKS; l++) begin
        ctrl_out += fe.ep[d][l].st_rx_cells[FT_CTRL];
        ctrl_in += fe.ep[d][l].st_tx_cells[FT_CTRL];
      end
      exact = sb.pair_packets[d][d] == 0;
      if (exact) begin
        check_eq({dev, " SCHED_CREDIT_ISSUED"}, cnt(d, C_SCHED_CREDIT_ISSUED), units_out);
        check_eq({dev, " VOQ_CREDIT_IN"}, cnt(d, C_VOQ_CREDIT_IN), credits_in);
        check_eq({dev, " VOQ_CREDIT_RETURNED"}, cnt(d, C_VOQ_CREDIT_RETURNED), returns_out);
        check_eq({dev, " SCHED_CREDIT_RETURNED"}, cnt(d, C_SCHED_CREDIT_RET), returns_in);
      end else begin
        check_ge({dev, " SCHED_CREDIT_ISSUED"}, cnt(d, C_SCHED_CREDIT_ISSUED), units_out);
        check_ge({dev, " VOQ_CREDIT_IN"}, cnt(d, C_VOQ_CREDIT_IN), credits_in);
        check_ge({dev, " VOQ_CREDIT_RETURNED"}, cnt(d, C_VOQ_CREDIT_RETURNED), returns_out);
        check_ge({dev, " SCHED_CREDIT_RETURNED"}, cnt(d, C_SCHED_CREDIT_RET), returns_in);
      end
      check_ge({dev, " CTL_CELL_SENT"}, cnt(d, C_CTL_CELL_SENT), ctrl_out);
      check_ge({dev, " CTL_CELL_RECEIVED"}, cnt(d, C_CTL_CELL_RECEIVED), ctrl_in);
    end
  endtask

  // The destination's identity: issued = consumed + settled + returned +
  // written off + outstanding. Consumed is the cost of the packets
  // delivered here, and outstanding is what the sources hold plus credits
  // sent that no source took. Returns arrive over the fabric or, from the
  // own VOQs, through the loopback (modulo 2^24). Packets lost on the way
  // and lost returns leave charges that only settles retire, and a VOQ whose
  // outstanding credit is not above zero is not probed until its next
  // credit. Nothing is written off unless a device resets or a peer is
  // declared lost. A declaration writes off at most the credit of the ended
  // session that was not returned, and it cancels the negative balances of
  // the sources, each above minus the cost of the last packet of its VOQ.
  // What remains unaccounted must therefore lie between minus those debts
  // and the cost of the losses plus that credit. Credits that the device
  // discarded itself never show on the fabric, so with such discards the
  // upper bound is dropped.
  task check_settled(int d, longint bal_sum[TB_DEVS][TB_DEVS], longint loop_returned);
    longint issued;
    longint consumed;
    longint settled;
    longint returned;
    longint held;
    longint gap;
    longint lost;
    longint lost_inside;
    longint written_off;
    longint overdraft;
    issued = cnt(d, C_SCHED_CREDIT_ISSUED) * TB_CREDIT;
    lost = 0;
    written_off = 0;
    overdraft = 0;
    settled = cnt(d, C_SCHED_SETTLED_BYTES);
    consumed = 0;
    returned = 0;
    held = 0;
    for (int s = 0; s < TB_DEVS; s++) begin
      consumed += sb.cost_delivered[s][d];
      held += bal_sum[s][d];
      if (s != d) begin
        lost += sb.cost_missing[s][d] + fe.all_lost_arg[s][d][MSG_CREDIT_RET];
        returned += fe.all_arg[s][d][MSG_CREDIT_RET] - fe.all_lost_arg[s][d][MSG_CREDIT_RET];
        held += (fe.msg_arg[d][s][MSG_CREDIT] - fe.taken_units[d][s]) * TB_CREDIT;
        if (fe.declared[d][s] != 0) written_off += fe.write_off_bound[d][s];
        // Debt that each declaration cancelled with the sources' balances
        foreach (fe.ended_by_loss[d][s][i])
          overdraft += sb.overdraft_at(s, d, fe.ended_by_loss[d][s][i], loss_end_cycle(d, s, fe.ended_by_loss[d][s][i]));
      end
    end
    gap = issued - consumed - settled - returned - held;
    gap = ((gap - loop_returned) & 64'hFF_FFFF);
    if (gap >= 64'h80_0000) gap -= 64'h100_0000;
    lost_inside = cnt(d, C_CTL_NO_ROUTE);
    for (int l = 0; l < TB_LINKS; l++) lost_inside += cnt(d, C_FTX_LINK_DOWN + 4 * l);
    tb_log::info($sformatf("credits at device %0d: %0d bytes issued, %0d consumed, %0d settled by %0d settles (%0d dropped), %0d returned over the fabric and %0d through the loopback (mod 2^24), %0d outstanding, %0d unaccounted, %0d to %0d written off at peer-loss declarations",
                           dev_id[d], issued, consumed, settled, cnt(d, C_SCHED_CREDIT_SETTLED),
                           cnt(d, C_SCHED_SETTLE_DROPPED), returned, loop_returned, held, gap, -overdraft, written_off));
    if (gap < -overdraft || (gap > lost + written_off && lost_inside == 0))
      tb_log::error($sformatf("credit identity at device %0d: %0d bytes issued are not consumed, settled, returned or held, against %0d bytes of packets and returns lost on the way and %0d to %0d that peer-loss declarations may have written off",
                              dev_id[d], gap, lost, -overdraft, written_off));
  endtask

  // End of the session of a pair that started at a cycle: the start of the
  // next one
  function longint loss_end_cycle(int d, int s, longint start);
    foreach (fe.starts[d][s][i]) if (fe.starts[d][s][i] > start) return fe.starts[d][s][i];
    return 64'h7FFF_FFFF_FFFF_FFFF;
  endfunction

  // Balances of every VOQ of the mapped VOQ ports, summed per destination.
  // Every VOQ is empty by now, so each holds at most one credit and owes at
  // most the cost of one packet.
  task read_balances(int s, output longint bal[TB_DEVS], output longint credited, output longint consumed,
                     output longint returned);
    int seen[int];
    for (int e = 0; e < TB_DEVS; e++) bal[e] = 0;
    credited = 0;
    consumed = 0;
    returned = 0;
    foreach (voq_port_of[s][sp]) begin
      int e;
      int vp;
      vp = voq_port_of[s][sp];
      e = sb.index_of(sp >> 5);
      if (e < 0 || seen.exists(vp)) continue;
      seen[vp] = 1;
      for (int tc = 0; tc < 8; tc++) begin
        longint raw;
        longint b;
        int voq;
        voq = (vp << 3) | tc;
        voq_state(s, voq, VS_BALANCE, raw);
        b = signed_balance(raw);
        bal[e] += b;
        if (b > TB_CREDIT || b < -longint'(TB_MAX_PKT + 255))
          tb_log::error($sformatf("device %0d VOQ %0d (to device %0d) holds a balance of %0d bytes once empty", dev_id[s],
                                  voq, dev_id[e], b));
        if (e == s) begin
          voq_state(s, voq, VS_CREDITED, raw);
          credited += raw;
          voq_state(s, voq, VS_CONSUMED, raw);
          consumed += raw;
          voq_state(s, voq, VS_RETURNED, raw);
          returned += raw;
        end
      end
    end
  endtask

  function void report();
    for (int d = 0; d < TB_DEVS; d++) begin
      tb_log::info($sformatf("device %0d: sent %0d accepted %0d unmapped %0d admission %0d nodesc %0d oversize %0d delivered %0d loss %0d",
                             dev_id[d], sb.sent[d], cnt(d, C_ING_PKT_ACCEPTED), cnt(d, C_ING_DROP_UNMAPPED),
                             cnt(d, C_ING_DROP_ADMISSION), cnt(d, C_ING_DROP_NO_DESC), cnt(d, C_ING_DROP_OVERSIZE),
                             sb.delivered[d], loss_drops(d)));
      for (int l = 0; l < TB_LINKS; l++)
        tb_log::info($sformatf("device %0d link %0d: %0d data and %0d control cells out, %0d and %0d in, longest wait %0d, %0d strobes without credit",
                               dev_id[d], l, fe.ep[d][l].st_rx_cells[FT_DATA], fe.ep[d][l].st_rx_cells[FT_CTRL],
                               fe.ep[d][l].st_tx_cells[FT_DATA], fe.ep[d][l].st_tx_cells[FT_CTRL], fe.ep[d][l].st_max_wait,
                               fe.ep[d][l].st_credit_blocked));
    end
  endfunction
endclass
