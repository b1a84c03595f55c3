// =============================================================================
// tb_pk_regs.sv : pk_regs unit testbench with both reset domains
// =============================================================================

`timescale 1ps / 1ps

module tb_pk_regs;
  import pk_pkg::*;

  parameter int PROFILE = 1;

  localparam build_t BUILD       = make_build(TOPO_FABRIC, profile_e'(PROFILE));
  localparam int     LINKS       = BUILD.links;
  localparam int     DEVICES     = BUILD.devices;
  localparam int     VOQS        = BUILD.voqs;
  localparam int     CORE_HALF   = 833;
  localparam int     CORE_PERIOD = 2 * CORE_HALF;

  // Figures of the register documents
  localparam int          TBL_TIMEOUT  = (PROFILE == 1) ? 2048 : 32768;
  localparam logic [31:0] ID_VALUE     = 32'h504B_4643;
  localparam int          SEEN_CYCLES  = 3;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------

  int   seed;
  int   apb_period;
  int   apb_phase;
  logic clk;
  logic pclk;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("apb_period=%d", apb_period)) begin
      apb_period = 10000;
    end
    void'($urandom(seed));
    apb_phase = $urandom_range(apb_period - 1, 0);
    clk       = 1'b0;
    pclk      = 1'b0;
    fork
      forever #(CORE_HALF) clk = !clk;
      begin
        #(apb_phase);
        forever #(apb_period / 2) pclk = !pclk;
      end
    join_none
  end

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                  rst_n;
  logic                  presetn;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [31:0]           pwdata;
  logic [3:0]            pstrb;
  logic [2:0]            pprot;
  logic [31:0]           prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;
  regs_cfg_t             cfg;
  regs_cmd_t             cmd;
  logic                  tbl_valid;
  tbl_req_t              tbl_req;
  tbl_rsp_t              tbl_rsp;
  logic [LINKS-1:0]      link_up;
  logic [PAGE_W:0]       free_pages;
  logic [DESC_W:0]       free_descs;
  logic [SLOT_W:0]       reo_free_slots;
  logic [DEVICES-1:0]    peer_synced;
  logic                  setup_rsp_valid;
  rsv_rsp_t              setup_rsp;
  ing_rx_stats_t         ing_rx_stats;
  buf_stats_t            buf_stats;
  voq_stats_t            voq_stats;
  ing_sched_stats_t      ing_sched_stats;
  seg_stats_t            seg_stats;
  ftx_stats_t            ftx_stats;
  frx_stats_t            frx_stats;
  reo_stats_t            reo_stats;
  egr_sched_stats_t      egr_sched_stats;
  ctl_stats_t            ctl_stats;
  egr_tx_stats_t         egr_tx_stats;

  pk_regs #(
    .BUILD (BUILD)
  ) dut (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_pclk            (pclk),
    .i_presetn         (presetn),
    .i_psel            (psel),
    .i_penable         (penable),
    .i_pwrite          (pwrite),
    .i_paddr           (paddr),
    .i_pwdata          (pwdata),
    .i_pstrb           (pstrb),
    .i_pprot           (pprot),
    .o_prdata          (prdata),
    .o_pready          (pready),
    .o_pslverr         (pslverr),
    .o_irq             (irq),
    .o_cfg             (cfg),
    .o_cmd             (cmd),
    .o_tbl_valid       (tbl_valid),
    .o_tbl_req         (tbl_req),
    .i_tbl_rsp         (tbl_rsp),
    .i_link_up         (link_up),
    .i_free_pages      (free_pages),
    .i_free_descs      (free_descs),
    .i_reo_free_slots  (reo_free_slots),
    .i_peer_synced     (peer_synced),
    .i_setup_rsp_valid (setup_rsp_valid),
    .i_setup_rsp       (setup_rsp),
    .i_ing_rx_stats    (ing_rx_stats),
    .i_buf_stats       (buf_stats),
    .i_voq_stats       (voq_stats),
    .i_ing_sched_stats (ing_sched_stats),
    .i_seg_stats       (seg_stats),
    .i_ftx_stats       (ftx_stats),
    .i_frx_stats       (frx_stats),
    .i_reo_stats       (reo_stats),
    .i_egr_sched_stats (egr_sched_stats),
    .i_ctl_stats       (ctl_stats),
    .i_egr_tx_stats    (egr_tx_stats)
  );

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  string test_name;
  bit    verbose;
  int    errors;
  string first_error;

  function automatic void fail(string msg);
    if (errors == 0) begin
      first_error = msg;
    end
    errors++;
    if (errors <= 20) begin
      $display("  error at %0t ps: %s", $time, msg);
    end
  endfunction

  function automatic void check_eq(string what, longint got, longint expected);
    if (got != expected) begin
      fail($sformatf("%s is %0h, expected %0h", what, got, expected));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Register map model, from the register document
  // ---------------------------------------------------------------------------

  typedef enum int {
    ACC_RW,
    ACC_RO,
    ACC_WO,
    ACC_W1C,
    ACC_CNT
  } access_e;

  access_e     reg_access[int];
  logic [31:0] reg_mask  [int];
  logic [31:0] reg_reset [int];
  logic [31:0] model     [int];
  int          rw_list   [$];
  int          cnt_list  [$];

  function automatic void add_reg(int addr, access_e access, logic [31:0] mask, logic [31:0] reset);
    reg_access[addr] = access;
    reg_mask[addr]   = mask;
    reg_reset[addr]  = reset;
    if (access == ACC_RW) begin
      rw_list.push_back(addr);
    end
    if (access == ACC_CNT) begin
      cnt_list.push_back(addr);
    end
  endfunction

  function automatic logic [31:0] build_value();
    return {8'd0, 8'(DEVICES), 4'd0, 4'(LINKS), 6'd0, (PROFILE == 1) ? 1'b1 : 1'b0, 1'b0};
  endfunction

  function automatic void build_map();
    add_reg('h0000, ACC_RO, 32'hFFFF_FFFF, ID_VALUE);
    add_reg('h0004, ACC_RO, 32'hFFFF_FFFF, build_value());
    add_reg('h0008, ACC_RW, 32'hFFFF_FFFF, 0);
    add_reg('h0010, ACC_RW, 32'h0000_007F, 0);
    add_reg('h0014, ACC_RW, 32'h0000_00FF, 20);
    add_reg('h0018, ACC_RW, 32'h0000_FFFF, 64);
    add_reg('h001C, ACC_RW, 32'h0000_FFFF, 256);
    add_reg('h0020, ACC_RW, 32'h0000_FFFF, 'h0410);
    add_reg('h0024, ACC_RW, 32'h0000_00FF, 32);
    add_reg('h0028, ACC_RW, 32'h0000_FFFF, 4096);
    add_reg('h002C, ACC_RW, 32'h0000_FFFF, 1200);
    add_reg('h0030, ACC_RW, 32'h0000_FFFF, 200);
    add_reg('h0034, ACC_RW, 32'h0000_FFFF, 8192);
    add_reg('h0038, ACC_RW, 32'h0000_FFFF, 16384);
    add_reg('h003C, ACC_RW, 32'h0000_FFFF, 0);
    add_reg('h0040, ACC_RW, 32'h0000_FFFF, 2048);
    add_reg('h0044, ACC_RW, 32'h007F_7F7F, 0);
    add_reg('h0048, ACC_RW, 32'hFFFF_FFFF, 32'h2222_2222);
    add_reg('h004C, ACC_RW, 32'h0000_FFFF, 8192);
    add_reg('h0060, ACC_RW, 32'h0000_01FF, 'h002);
    add_reg('h0064, ACC_RW, 32'h0000_FFFF, 128);
    add_reg('h0068, ACC_RW, 32'h0000_0001, 1);
    for (int w = 0; w < 4; w++) begin
      add_reg('h0050 + 4 * w, ACC_RW, 32'hFFFF_FFFF, 0);
    end
    for (int c = 0; c < 8; c++) begin
      add_reg('h0080 + 4 * c, ACC_RW, 32'h0000_7FFF, 0);
      add_reg('h00A0 + 4 * c, ACC_RW, 32'h0000_7FFF, 0);
      add_reg('h00C0 + 4 * c, ACC_RW, 32'h0000_FFFF, 2048);
    end
    for (int p = 0; p < 32; p++) begin
      add_reg('h0100 + 4 * p, ACC_RW, 32'h0000_FFFF, 'h5355);
      add_reg('h0180 + 4 * p, ACC_RW, 32'h001F_FFFF, 262144);
    end
    add_reg('h0200, ACC_WO, 32'h0000_1FFF, 0);
    add_reg('h0210, ACC_RW, 32'h0000_1FFF, 0);
    add_reg('h0214, ACC_RW, 32'h0000_1F7F, 0);
    add_reg('h0218, ACC_RW, 32'h0000_FFFF, 0);
    add_reg('h021C, ACC_RW, 32'h0000_7FFF, 0);
    add_reg('h0220, ACC_WO, 32'h0000_013F, 0);
    add_reg('h0224, ACC_RO, 32'h8000_013F, 0);
    add_reg('h0300, ACC_RW, 32'h000F_FFFF, 0);
    add_reg('h0304, ACC_RW, 32'hFFFF_FFFF, 0);
    add_reg('h0308, ACC_WO, 32'h0000_0003, 0);
    add_reg('h030C, ACC_RO, 32'hFFFF_FFFF, 0);
    add_reg('h0400, ACC_W1C, 32'h0000_003F, 0);
    add_reg('h0404, ACC_RW, 32'h0000_00FF, 0);
    add_reg('h0410, ACC_RO, 32'h0000_7FFF, 0);
    add_reg('h0414, ACC_RO, 32'h0000_7FFF, 0);
    add_reg('h0418, ACC_RO, 32'h0000_0FFF, 0);
    add_reg('h041C, ACC_RO, 32'h0000_0FFF, 0);
    for (int w = 0; w < 4; w++) begin
      add_reg('h0420 + 4 * w, ACC_RO, 32'hFFFF_FFFF, 0);
    end
    for (int a = 'h1000; a <= 'h1014; a += 4) add_reg(a, ACC_CNT, '1, 0);
    add_reg('h1020, ACC_CNT, '1, 0);
    add_reg('h1024, ACC_CNT, '1, 0);
    for (int a = 'h1030; a <= 'h1044; a += 4) add_reg(a, ACC_CNT, '1, 0);
    add_reg('h1050, ACC_CNT, '1, 0);
    add_reg('h1060, ACC_CNT, '1, 0);
    for (int a = 'h1070; a <= 'h109C; a += 4) add_reg(a, ACC_CNT, '1, 0);
    add_reg('h10A0, ACC_CNT, '1, 0);
    add_reg('h10A4, ACC_CNT, '1, 0);
    add_reg('h10A8, ACC_CNT, '1, 0);
    add_reg('h10AC, ACC_CNT, '1, 0);
    for (int a = 'h10B0; a <= 'h10CC; a += 4) add_reg(a, ACC_CNT, '1, 0);
    for (int a = 'h10D0; a <= 'h10D8; a += 4) add_reg(a, ACC_CNT, '1, 0);
    add_reg('h10E0, ACC_CNT, '1, 0);
    add_reg('h10E4, ACC_CNT, '1, 0);
    for (int a = 'h1100; a < 'h1270; a += 4) begin
      if ((a & 'h3F) < 4 * MAX_LINKS) add_reg(a, ACC_CNT, '1, 0);
    end
  endfunction

  function automatic void model_reset();
    foreach (rw_list[i]) begin
      model[rw_list[i]] = reg_reset[rw_list[i]];
    end
  endfunction

  // Configuration fields as the register document places them
  function automatic regs_cfg_t expected_cfg();
    regs_cfg_t e;
    e                   = '0;
    e.dev_id            = model['h0010][6:0];
    e.pkt_overhead      = model['h0014][7:0];
    e.status_interval   = model['h0018][15:0];
    e.keepalive         = model['h001C][15:0];
    e.link_data_credits = model['h0020][7:0];
    e.link_ctrl_credits = model['h0020][15:8];
    e.spray_threshold   = model['h0024][7:0];
    e.reach_age         = model['h0028][15:0];
    e.loss_timeout      = model['h002C][15:0];
    e.loss_tick         = model['h0030][15:0];
    e.sync_guard        = model['h0034][15:0];
    e.setup_timeout     = model['h0038][15:0];
    e.rtt_interval      = model['h003C][15:0];
    e.reo_quota         = model['h0040][15:0];
    e.settle_wait       = model['h004C][15:0];
    e.page_factor       = model['h0060][8:0];
    e.peer_loss_tick    = model['h0064][15:0];
    e.dev_share         = model['h0068][0];
    e.mesh_peer[0]      = model['h0044][6:0];
    e.mesh_peer[1]      = model['h0044][14:8];
    e.mesh_peer[2]      = model['h0044][22:16];
    for (int c = 0; c < 8; c++) begin
      e.alpha[c]         = model['h0048][4*c+:4];
      e.mc_page_limit[c] = model['h0080+4*c][14:0];
      e.mc_desc_limit[c] = model['h00A0+4*c][14:0];
      e.quantum[c]       = model['h00C0+4*c][15:0];
    end
    for (int d = 0; d < 128; d++) begin
      e.peer_enable[d] = model['h0050+4*(d/32)][d%32];
    end
    for (int p = 0; p < 32; p++) begin
      e.port_rate[p]       = model['h0100+4*p][15:0];
      e.pause_threshold[p] = model['h0180+4*p][20:0];
    end
    return e;
  endfunction

  function automatic void check_cfg(string where);
    regs_cfg_t e;
    e = expected_cfg();
    if (cfg !== e) begin
      fail($sformatf("%s: o_cfg differs from the register model", where));
    end
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic [31:0] strobed(logic [31:0] data, logic [3:0] strb);
    return merge('0, data, strb);
  endfunction

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------

  int     apb_timeout;
  longint accesses;

  // One process drives the bus, so the access code exists once
  bit          bus_pending;
  bit          bus_write;
  int          bus_addr;
  logic [31:0] bus_wdata;
  logic [3:0]  bus_strb;
  logic [31:0] bus_rdata;
  bit          bus_err;
  bit          bus_done;

  // Starts in the current cycle, so it is called just after a falling pclk
  // edge. done is low when an APB reset cut the access short.
  task automatic apb_access(input bit write, input int addr, input logic [31:0] wdata, input logic [3:0] strb,
                            output logic [31:0] rdata, output bit err, output bit done);
    bus_write   = write;
    bus_addr    = addr;
    bus_wdata   = wdata;
    bus_strb    = strb;
    bus_pending = 1'b1;
    wait (!bus_pending);
    rdata = bus_rdata;
    err   = bus_err;
    done  = bus_done;
  endtask

  initial begin
    int waited;
    bus_pending = 1'b0;
    forever begin
      wait (bus_pending);
      bus_rdata = '0;
      bus_err   = 1'b0;
      bus_done  = 1'b0;
      psel      = 1'b1;
      penable   = 1'b0;
      pwrite    = bus_write;
      paddr     = 16'(bus_addr);
      pwdata    = bus_write ? bus_wdata : $urandom;
      pstrb     = bus_write ? bus_strb : 4'b0000;
      pprot     = 3'($urandom_range(7, 0));
      @(posedge pclk);
      if (presetn) begin
        @(negedge pclk);
        penable = 1'b1;
        waited  = 0;
        forever begin
          @(posedge pclk);
          if (!presetn || pready) begin
            break;
          end
          waited++;
          if (waited > apb_timeout) begin
            fail($sformatf("APB access to %04h never completed", bus_addr));
            break;
          end
        end
        if (presetn && pready) begin
          bus_rdata = prdata;
          bus_err   = pslverr;
          bus_done  = 1'b1;
          accesses++;
        end
      end
      @(negedge pclk);
      psel        = 1'b0;
      penable     = 1'b0;
      bus_pending = 1'b0;
    end
  end

  // Checks at the end of an access
  function automatic void write_ended(int addr, logic [31:0] data, logic [3:0] strb, bit expect_err, bit err,
                                      bit done);
    if (done && (err != expect_err)) begin
      fail($sformatf("write %04h: PSLVERR %0d, expected %0d", addr, err, expect_err));
    end
    if (done && !err && reg_access.exists(addr) && (reg_access[addr] == ACC_RW)) begin
      model[addr] = merge(model[addr], data, strb) & reg_mask[addr];
    end
  endfunction

  function automatic void read_ended(int addr, logic [31:0] data, bit expect_err, bit err, bit done);
    if (done && (err != expect_err)) begin
      fail($sformatf("read %04h: PSLVERR %0d, expected %0d", addr, err, expect_err));
    end
    if (done && err && (data != '0)) begin
      fail($sformatf("read %04h: error with non-zero data", addr));
    end
  endfunction

  task automatic reg_write(int addr, logic [31:0] data, logic [3:0] strb = 4'hF, bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit          err;
    bit          done;
    @(negedge pclk);
    apb_access(1'b1, addr, data, strb, rdata, err, done);
    write_ended(addr, data, strb, expect_err, err, done);
  endtask

  task automatic reg_read(int addr, output logic [31:0] data, input bit expect_err = 1'b0);
    bit err;
    bit done;
    @(negedge pclk);
    apb_access(1'b0, addr, '0, '0, data, err, done);
    read_ended(addr, data, expect_err, err, done);
  endtask

  task automatic check_read(int addr, logic [31:0] expected, string what);
    logic [31:0] data;
    reg_read(addr, data);
    check_eq($sformatf("%s (%04h)", what, addr), data, expected);
  endtask

  // ---------------------------------------------------------------------------
  // Core clock helpers
  // ---------------------------------------------------------------------------

  longint cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic core_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic apb_cycles(int n);
    repeat (n) @(negedge pclk);
  endtask

  // ---------------------------------------------------------------------------
  // Statistics driver and counter model
  // ---------------------------------------------------------------------------

  int          stats_density;  // per 256, per field and cycle
  frx_stats_t    frx_force;
  reo_stats_t    reo_force;
  ctl_stats_t    ctl_force;
  egr_tx_stats_t egr_force;
  logic [31:0] count_model[int];
  logic [31:0] count_pend [int];

  function automatic logic [MAX_LINKS-1:0] link_bit(logic [MAX_LINKS-1:0] bits, int l);
    return (l < LINKS) ? bits[l] : 1'b0;
  endfunction

  function automatic logic event_of(int addr);
    int l;
    l = (addr & 'h3F) / 4;
    case (addr)
      'h1000: return ing_rx_stats.pkt_accepted;
      'h1004: return ing_rx_stats.drop_unmapped;
      'h1008: return ing_rx_stats.drop_admission;
      'h100C: return ing_rx_stats.drop_no_desc;
      'h1010: return ing_rx_stats.drop_oversize;
      'h1014: return ing_rx_stats.drop_mc_empty;
      'h1020: return buf_stats.pkt_dequeued;
      'h1024: return buf_stats.pkt_flushed;
      'h1030: return voq_stats.credit_in;
      'h1034: return voq_stats.credit_returned;
      'h1038: return voq_stats.status_on_sent;
      'h103C: return voq_stats.status_off_sent;
      'h1040: return ing_sched_stats.burst_started;
      'h1044: return ing_sched_stats.dest_parked;
      'h1050: return seg_stats.cell_sent;
      'h1060: return ftx_stats.no_route_discard;
      'h1070: return reo_stats.drop_window;
      'h1074: return reo_stats.drop_epoch;
      'h1078: return reo_stats.drop_unsynced;
      'h107C: return reo_stats.pkt_released;
      'h10A0: return egr_sched_stats.credit_issued;
      'h10A4: return egr_sched_stats.credit_returned;
      'h10A8: return egr_sched_stats.credit_settled;
      'h10AC: return egr_sched_stats.settle_dropped;
      'h10B0: return ctl_stats.ctrl_cell_sent;
      'h10B4: return ctl_stats.ctrl_cell_received;
      'h10B8: return ctl_stats.setup_refused;
      'h10BC: return ctl_stats.setup_timeout;
      'h10C0: return ctl_stats.sync_done;
      'h10C4: return ctl_stats.protocol_error;
      'h10C8: return ctl_stats.no_route_drop;
      'h10CC: return ctl_stats.peer_lost;
      'h10D0: return egr_tx_stats.pkt_sent;
      'h10D4: return egr_tx_stats.drop_overflow;
      'h10D8: return egr_tx_stats.pkt_aborted;
      'h10E0: return reo_stats.reset_drop;
      default: begin
      end
    endcase
    if ((addr >= 'h1080) && (addr < 'h10A0)) return reo_stats.loss_drop[(addr-'h1080)/4];
    if ((addr >= 'h1100) && (addr < 'h1140)) return link_bit(ftx_stats.cell_sent, l);
    if ((addr >= 'h1140) && (addr < 'h1180)) return link_bit(ftx_stats.link_down_discard, l);
    if ((addr >= 'h1180) && (addr < 'h11C0)) return link_bit(frx_stats.cell_received, l);
    if ((addr >= 'h11C0) && (addr < 'h1200)) return link_bit(frx_stats.crc_error, l);
    if ((addr >= 'h1200) && (addr < 'h1240)) return link_bit(frx_stats.malformed, l);
    if ((addr >= 'h1240) && (addr < 'h1280)) return link_bit(frx_stats.lost_cell, l);
    return 1'b0;
  endfunction

  // What a counter adds in one cycle: one per event, or the settled bytes
  function automatic logic [31:0] amount_of(int addr);
    if (addr == 'h10E4) return 32'(egr_sched_stats.settled_bytes);
    return 32'(event_of(addr));
  endfunction

  function automatic logic [63:0] rand_bits(int width, int density);
    logic [63:0] bits;
    bits = '0;
    for (int b = 0; b < width; b++) begin
      bits[b] = ($urandom_range(255, 0) < density);
    end
    return bits;
  endfunction

  // Every field, links beyond the build included, is driven at the falling
  // edge and counted by the model at the rising edge, two edges behind the
  // input like the counters
  always @(negedge clk) begin
    ing_rx_stats    <= ing_rx_stats_t'(($bits(ing_rx_stats_t))'(rand_bits($bits(ing_rx_stats_t), stats_density)));
    buf_stats       <= buf_stats_t'(($bits(buf_stats_t))'(rand_bits($bits(buf_stats_t), stats_density)));
    voq_stats       <= voq_stats_t'(($bits(voq_stats_t))'(rand_bits($bits(voq_stats_t), stats_density)));
    ing_sched_stats <= ing_sched_stats_t'(($bits(ing_sched_stats_t))'(rand_bits($bits(ing_sched_stats_t),
                                                                                   stats_density)));
    seg_stats       <= seg_stats_t'(($bits(seg_stats_t))'(rand_bits($bits(seg_stats_t), stats_density)));
    ftx_stats       <= ftx_stats_t'(($bits(ftx_stats_t))'(rand_bits($bits(ftx_stats_t), stats_density)));
    frx_stats       <= frx_stats_t'(($bits(frx_stats_t))'(rand_bits($bits(frx_stats_t), stats_density))) | frx_force;
    reo_stats       <= reo_stats_t'(($bits(reo_stats_t))'(rand_bits($bits(reo_stats_t), stats_density))) | reo_force;
    egr_sched_stats <= egr_sched_stats_t'(($bits(egr_sched_stats_t))'(rand_bits($bits(egr_sched_stats_t),
                                                                                   stats_density)));
    ctl_stats       <= ctl_stats_t'(($bits(ctl_stats_t))'(rand_bits($bits(ctl_stats_t), stats_density))) | ctl_force;
    egr_tx_stats    <= egr_tx_stats_t'(($bits(egr_tx_stats_t))'(rand_bits($bits(egr_tx_stats_t), stats_density)))
                       | egr_force;
  end

  always @(posedge clk) begin
    foreach (cnt_list[i]) begin
      if (!rst_n) begin
        count_model[cnt_list[i]] = '0;
        count_pend[cnt_list[i]]  = '0;
      end else begin
        count_model[cnt_list[i]] = count_model[cnt_list[i]] + count_pend[cnt_list[i]];
        count_pend[cnt_list[i]]  = amount_of(cnt_list[i]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table owner model
  // ---------------------------------------------------------------------------

  logic [31:0] table_mem[int];
  bit          table_silent[16];
  bit          table_refuse[16];
  bit          table_error;
  int          table_delay_min;
  int          table_delay_max;
  bit          table_pending;
  longint      table_due;
  logic [31:0] table_answer;
  tbl_req_t    table_log[$];
  longint      table_time[$];

  function automatic logic [31:0] table_default(int key);
    return 32'(key) * 32'h9E37_79B9;
  endfunction

  always @(posedge clk) begin
    int          key;
    logic [31:0] old;
    tbl_rsp <= '0;
    if (!rst_n) begin
      table_pending = 1'b0;
    end else begin
      if (table_pending && (cycle >= table_due)) begin
        tbl_rsp       <= '{valid: 1'b1, error: table_error, rdata: table_answer};
        table_pending = 1'b0;
      end
      if (tbl_valid) begin
        table_log.push_back(tbl_req);
        table_time.push_back($time);
        if (table_pending) begin
          fail("table request while one is outstanding");
        end
        key = (int'(tbl_req.table_id) << 16) | int'(tbl_req.addr);
        old = table_mem.exists(key) ? table_mem[key] : table_default(key);
        table_error = tbl_req.write && table_refuse[tbl_req.table_id];
        if (tbl_req.write && !table_error) begin
          table_mem[key] = tbl_req.wdata;
        end
        if (!table_silent[tbl_req.table_id]) begin
          table_pending = 1'b1;
          table_answer  = old;
          table_due     = cycle + longint'($urandom_range(table_delay_max, table_delay_min));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Command and configuration monitors
  // ---------------------------------------------------------------------------

  regs_cmd_t   flush_log[$];
  longint      flush_time[$];
  regs_cmd_t   setup_log[$];
  longint      setup_time[$];
  logic [15:0] keepalive_seen;
  // The core reset was low at the previous clock edge
  bit          rst_edge_seen;
  logic [15:0] keepalive_log[$];
  longint      keepalive_time[$];

  always @(posedge clk) begin
    if (cmd.flush_valid) begin
      flush_log.push_back(cmd);
      flush_time.push_back($time);
    end
    if (cmd.setup_valid) begin
      setup_log.push_back(cmd);
      setup_time.push_back($time);
    end
    if (cfg.keepalive !== keepalive_seen) begin
      if (verbose) begin
        $display("  %0t ps: KEEPALIVE %0h", $time, cfg.keepalive);
      end
      keepalive_seen = cfg.keepalive;
      keepalive_log.push_back(cfg.keepalive);
      keepalive_time.push_back($time);
    end
    if (rst_edge_seen && (cmd.flush_valid || cmd.setup_valid || tbl_valid || irq)) begin
      fail("command, table request or interrupt after the first edge of core reset");
    end
    rst_edge_seen = !rst_n;
  end

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------

  // Rising pclk edge at which the last APB reset took effect, and the states
  // of both sides that each reset met
  longint apb_reset_edge;
  int     apb_phase_hits[4];
  int     core_phase_hits[5];

  task automatic core_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    core_cycles(cycles);
    rst_n = 1'b1;
    model_reset();
  endtask

  task automatic apb_reset(int cycles);
    @(negedge pclk);
    presetn = 1'b0;
    @(posedge pclk);
    apb_reset_edge = $time;
    apb_phase_hits[int'(dut.u_apb.state_r)]++;
    fork
      begin
        // State in which the core first sees the reset
        do @(posedge clk); while (dut.apb_up_sync);
        core_phase_hits[int'(dut.state_r)]++;
      end
    join_none
    @(negedge pclk);
    apb_cycles(cycles - 1);
    presetn = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Test: registers, strobes and reset values
  // ---------------------------------------------------------------------------

  task automatic test_regs();
    logic [31:0] data;
    int          addr;
    logic [3:0]  strb;

    // Reset values, then the fields they drive
    foreach (reg_access[a]) begin
      if (reg_access[a] != ACC_WO) begin
        check_read(a, reg_reset[a], "reset value");
      end
    end
    check_cfg("after reset");

    // Write-only registers read zero
    check_read('h0200, '0, "FLUSH read");
    check_read('h0220, '0, "SETUP_CMD read");
    check_read('h0308, '0, "TBL_CMD read");

    // Random writes with random strobes
    for (int i = 0; i < 300; i++) begin
      addr = rw_list[$urandom_range(rw_list.size() - 1, 0)];
      strb = 4'($urandom_range(15, 0));
      reg_write(addr, $urandom, strb);
      if ($urandom_range(3, 0) == 0) begin
        check_read(addr, model[addr], "read back");
      end
      check_cfg($sformatf("after write %04h", addr));
    end
    foreach (rw_list[i]) begin
      check_read(rw_list[i], model[rw_list[i]], "read back");
    end

    // Read-only registers ignore writes
    reg_write('h0000, 32'h1234_5678);
    reg_write('h0004, 32'h1234_5678);
    check_read('h0000, ID_VALUE, "ID after write");
    check_read('h0004, build_value(), "BUILD after write");
    check_cfg("end");

    // A core reset restores every reset value
    core_reset(20);
    apb_cycles(4);
    foreach (rw_list[i]) begin
      check_read(rw_list[i], reg_reset[rw_list[i]], "reset value after core reset");
    end
    check_cfg("after core reset");
  endtask

  // ---------------------------------------------------------------------------
  // Test: unmapped and misaligned offsets
  // ---------------------------------------------------------------------------

  task automatic test_unmapped();
    logic [31:0] data;
    int          addr;
    int          flushes;
    int          tables;

    foreach (rw_list[i]) begin
      reg_write(rw_list[i], $urandom);
    end
    flushes = flush_log.size() + setup_log.size();
    tables  = table_log.size();

    for (int i = 0; i < 300; i++) begin
      do begin
        case ($urandom_range(3, 0))
          0: addr = $urandom_range('hFFFF, 0);
          1: addr = $urandom_range('h04FF, 0);
          2: addr = $urandom_range('h13FF, 'h1000);
          default: addr = rw_list[$urandom_range(rw_list.size() - 1, 0)] + $urandom_range(3, 1);
        endcase
      end while (reg_access.exists(addr));
      if ($urandom_range(1, 0) == 0) begin
        reg_write(addr, $urandom, 4'($urandom_range(15, 0)), 1'b1);
      end else begin
        reg_read(addr, data, 1'b1);
      end
    end

    // Offsets that a word hit would alias
    reg_write('h0200 + 2, 32'h0000_0005, 4'hF, 1'b1);
    reg_write('h0308 + 1, 32'h0000_0002, 4'hF, 1'b1);
    reg_write('h0400 + 3, 32'hFFFF_FFFF, 4'hF, 1'b1);

    core_cycles(10);
    check_eq("commands from unmapped writes", flush_log.size() + setup_log.size(), flushes);
    check_eq("table requests from unmapped writes", table_log.size(), tables);
    foreach (rw_list[i]) begin
      check_read(rw_list[i], model[rw_list[i]], "unchanged by unmapped writes");
    end
    check_cfg("after unmapped writes");
  endtask

  // ---------------------------------------------------------------------------
  // Test: table window and commands
  // ---------------------------------------------------------------------------

  task automatic table_access(bit write, int table_id, int entry, logic [31:0] wdata, bit expect_err);
    logic [31:0] expected;
    int          key;
    int          prior;
    logic [31:0] data;

    key      = (table_id << 16) | entry;
    expected = table_mem.exists(key) ? table_mem[key] : table_default(key);
    prior   = table_log.size();
    reg_write('h0300, (table_id << 16) | entry);
    if (write) begin
      reg_write('h0304, wdata);
    end
    reg_write('h0308, write ? 2 : 1, 4'hF, expect_err);
    if (!expect_err) begin
      check_eq("table requests per access", table_log.size(), prior + 1);
      if (table_log.size() == prior + 1) begin
        check_eq("table request write", table_log[prior].write, write);
        check_eq("table request id", table_log[prior].table_id, table_id);
        check_eq("table request entry", table_log[prior].addr, entry);
        if (write) begin
          check_eq("table request data", table_log[prior].wdata, wdata);
        end
      end
      check_read('h030C, expected, "TBL_RDATA");
    end
  endtask

  task automatic test_table();
    int          id;
    int          prior;
    longint      started;
    logic [31:0] data;
    logic [31:0] last_rdata;
    logic [3:0]  strb;
    int          voq;
    regs_cmd_t   seen;

    table_delay_min = 1;
    table_delay_max = 16;
    for (int i = 0; i < 120; i++) begin
      id = $urandom_range(7, 1);
      table_access($urandom_range(1, 0), id, $urandom_range('hFFFF, 0), $urandom, 1'b0);
    end

    // Bad commands and tables with no owner are refused without a request
    prior = table_log.size();
    reg_write('h0300, (2 << 16) | 5);
    reg_write('h0308, 0, 4'hF, 1'b1);
    reg_write('h0308, 3, 4'hF, 1'b1);
    reg_write('h0308, 2, 4'hE, 1'b1);
    for (int t = 0; t < 16; t++) begin
      if (t == 0 || t > 7) begin
        reg_write('h0300, (t << 16) | 9);
        reg_write('h0308, $urandom_range(2, 1), 4'hF, 1'b1);
      end
    end
    core_cycles(20);
    check_eq("table requests from refused commands", table_log.size(), prior);

    // A table that never answers times out
    reg_read('h030C, last_rdata);
    table_silent[TBL_VOQ_STATE] = 1'b1;
    reg_write('h0300, (TBL_VOQ_STATE << 16) | 3);
    started = $time;
    reg_write('h0308, 1, 4'hF, 1'b1);
    if ((($time - started) < longint'(TBL_TIMEOUT) * CORE_PERIOD)
        || (($time - started) > longint'(TBL_TIMEOUT + 100) * CORE_PERIOD + 20 * apb_period)) begin
      fail($sformatf("table timeout after %0t ps, expected %0d core cycles", $time - started, TBL_TIMEOUT));
    end
    check_read('h030C, last_rdata, "TBL_RDATA after a timeout");
    table_silent[TBL_VOQ_STATE] = 1'b0;
    table_access(1'b0, TBL_VOQ_STATE, 3, '0, 1'b0);

    // A refused write answers with PSLVERR and the entry in force
    table_refuse[TBL_VOQ_MIN] = 1'b1;
    for (int i = 0; i < 8; i++) begin
      voq   = $urandom_range(VOQS - 1, 0);
      data  = table_mem.exists((TBL_VOQ_MIN << 16) | voq) ? table_mem[(TBL_VOQ_MIN << 16) | voq]
                                                         : table_default((TBL_VOQ_MIN << 16) | voq);
      prior = table_log.size();
      reg_write('h0300, (TBL_VOQ_MIN << 16) | voq);
      reg_write('h0304, $urandom);
      reg_write('h0308, 2, 4'hF, 1'b1);
      check_eq("table requests per refused write", table_log.size(), prior + 1);
      check_read('h030C, data, "TBL_RDATA after a refused write");
    end
    table_refuse[TBL_VOQ_MIN] = 1'b0;
    table_access(1'b0, TBL_VOQ_MIN, voq, '0, 1'b0);
    table_access(1'b1, TBL_VOQ_MIN, voq, $urandom, 1'b0);

    // Flush commands
    // Flush commands, and flushes of a VOQ beyond the build refused
    for (int i = 0; i < 40; i++) begin
      data  = $urandom;
      strb  = 4'($urandom_range(15, 0));
      voq   = int'(strobed(data, strb) & 32'h1FFF);
      prior = flush_log.size();
      reg_write('h0200, data, strb, (voq >= VOQS));
      core_cycles(4);
      check_eq("flush pulses per write", flush_log.size(), prior + ((voq < VOQS) ? 1 : 0));
      if ((voq < VOQS) && (flush_log.size() == prior + 1)) begin
        check_eq("flush VOQ", flush_log[prior].flush_voq, voq);
      end
    end

    // Setup commands take the setup registers
    for (int i = 0; i < 20; i++) begin
      reg_write('h0210, $urandom);
      reg_write('h0214, $urandom);
      reg_write('h0218, $urandom);
      reg_write('h021C, $urandom);
      data   = $urandom;
      prior = setup_log.size();
      reg_write('h0220, data);
      core_cycles(4);
      check_eq("setup pulses per write", setup_log.size(), prior + 1);
      if (setup_log.size() == prior + 1) begin
        seen = setup_log[prior];
        check_eq("setup flow", seen.setup.flow, data[5:0]);
        check_eq("setup release", seen.setup.release_flow, data[8]);
        check_eq("setup VOQ", seen.setup.voq, model['h0210]);
        check_eq("setup peer", seen.setup.peer, model['h0214] & 'h7F);
        check_eq("setup egress port", seen.setup_port, (model['h0214] >> 8) & 'h1F);
        check_eq("setup rate", seen.setup.rate, model['h0218]);
        check_eq("setup minimum", seen.setup.min_pages, model['h021C]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test: counters and status
  // ---------------------------------------------------------------------------

  task automatic read_all_counters(string what);
    logic [31:0] data;
    foreach (cnt_list[i]) begin
      reg_read(cnt_list[i], data);
      check_eq($sformatf("%s %04h", what, cnt_list[i]), data, count_model[cnt_list[i]]);
    end
  endtask

  task automatic test_counters();
    logic [31:0] data;
    logic [31:0] low;
    int          addr;

    // Busy traffic with reads in flight
    stats_density = 96;
    for (int i = 0; i < 200; i++) begin
      addr = cnt_list[$urandom_range(cnt_list.size() - 1, 0)];
      @(negedge pclk);
      low = count_model[addr];
      reg_read(addr, data);
      // Distances from the low end, because an amount counter can wrap
      // while the read is in flight
      if ((data - low) > (count_model[addr] - low)) begin
        fail($sformatf("counter %04h read %0d outside %0d..%0d", addr, data, low, count_model[addr]));
      end
    end

    // Every field every cycle
    stats_density = 256;
    core_cycles(500);
    stats_density = 0;
    core_cycles(5);
    read_all_counters("counter after full load");

    stats_density = 128;
    core_cycles(3000);
    stats_density = 0;
    core_cycles(5);
    read_all_counters("counter");

    // Status inputs
    for (int i = 0; i < 10; i++) begin
      @(negedge clk);
      free_pages     = ($bits(free_pages))'($urandom);
      free_descs     = ($bits(free_descs))'($urandom);
      reo_free_slots = ($bits(reo_free_slots))'($urandom);
      link_up        = ($bits(link_up))'($urandom);
      for (int d = 0; d < DEVICES; d++) begin
        peer_synced[d] = $urandom_range(1, 0);
      end
      core_cycles(4);
      check_read('h0410, 32'(free_pages), "FREE_PAGES");
      check_read('h0414, 32'(free_descs), "FREE_DESCS");
      check_read('h0418, 32'(reo_free_slots), "REO_FREE_SLOTS");
      check_read('h041C, 32'(link_up), "LINK_UP");
      for (int w = 0; w < 4; w++) begin
        // The own device's bit reads zero
        check_read('h0420 + 4 * w,
                   32'((128'(peer_synced) & ~(128'(1) << model['h0010][6:0])) >> (32 * w)),
                   "PEER_SYNCED");
      end
    end

    // A core reset clears every counter
    core_reset(10);
    stats_density = 0;
    apb_cycles(4);
    read_all_counters("counter after core reset");
  endtask

  // ---------------------------------------------------------------------------
  // Test: interrupts
  // ---------------------------------------------------------------------------

  // Drives the event of one cause for one cycle
  task automatic pulse_cause(int cause);
    @(posedge clk);
    case (cause)
      0: begin
        setup_rsp_valid = 1'b1;
        setup_rsp       = '{flow: 6'($urandom), granted: 1'($urandom)};
      end
      1: begin
        if ($urandom_range(1, 0) == 0) ctl_force.setup_refused = 1'b1;
        else ctl_force.setup_timeout = 1'b1;
      end
      2: begin
        link_up = '1;
        repeat (2) @(posedge clk);
        link_up[$urandom_range(LINKS - 1, 0)] = 1'b0;
      end
      3: frx_force.crc_error[$urandom_range(LINKS - 1, 0)] = 1'b1;
      4: reo_force.loss_drop[$urandom_range(7, 0)] = 1'b1;
      default: egr_force.drop_overflow = 1'b1;
    endcase
    @(posedge clk);
    setup_rsp_valid = 1'b0;
    ctl_force       = '0;
    frx_force       = '0;
    reo_force       = '0;
    egr_force       = '0;
    core_cycles(4);
  endtask

  task automatic check_irq(logic [7:0] status, logic [7:0] enable, string what);
    check_read('h0400, 32'(status), {what, " IRQ_STATUS"});
    core_cycles(4);
    check_eq({what, " o_irq"}, irq, |(status & enable));
  endtask

  task automatic test_irq();
    logic [7:0]  status;
    logic [7:0]  enable;
    logic [7:0]  clear;
    logic [3:0]  strb;
    int          cause;

    stats_density = 0;
    link_up       = '1;
    core_cycles(4);
    status = '0;
    enable = '0;
    check_irq(status, enable, "idle");

    for (int i = 0; i < 60; i++) begin
      if ($urandom_range(1, 0) == 0) begin
        cause = $urandom_range(5, 0);
        pulse_cause(cause);
        status = status | (8'd1 << cause);
      end else if ($urandom_range(1, 0) == 0) begin
        clear = 8'($urandom);
        strb  = 4'($urandom_range(15, 0));
        reg_write('h0400, {24'($urandom), clear}, strb);
        if (strb[0]) begin
          status = status & ~clear;
        end
      end else begin
        enable = 8'($urandom);
        reg_write('h0404, {24'($urandom), enable});
      end
      check_irq(status, enable, $sformatf("step %0d", i));
    end

    // A link that comes up raises nothing
    link_up = '0;
    core_cycles(4);
    reg_write('h0400, '1);
    status = '0;
    link_up = '1;
    core_cycles(4);
    check_irq(status, enable, "link up");

    // SETUP_STATUS holds the last answer until a SETUP_CMD write
    @(negedge clk);
    setup_rsp_valid = 1'b1;
    setup_rsp       = '{flow: 6'd37, granted: 1'b1};
    @(negedge clk);
    setup_rsp_valid = 1'b0;
    check_read('h0224, 32'h8000_0125, "SETUP_STATUS");
    reg_write('h0220, 32'h0000_0005);
    check_read('h0224, 32'h0000_0125, "SETUP_STATUS after SETUP_CMD");

    // A cause and its clear in one cycle, and an answer with the SETUP_CMD
    // write that clears the valid bit: both are kept
    reg_write('h0400, '1);
    fork
      reg_write('h0400, 32'h0000_0001);
      coincide_setup_answer(2);
    join
    check_read('h0400, 32'h0000_0001, "IRQ_STATUS with a set in the clear cycle");
    fork
      reg_write('h0220, 32'h0000_0007);
      coincide_setup_answer(1);
    join
    check_read('h0224, 32'h8000_002A, "SETUP_STATUS with an answer in the write cycle");
  endtask

  // Lands an answer on the execute edge of the next access: the cause bit
  // is set two edges after the input, SETUP_STATUS one edge after
  task automatic coincide_setup_answer(int edges);
    do @(negedge clk); while (!(dut.core_req_valid && (int'(dut.state_r) == 0) && dut.apb_up_sync));
    if (edges == 1) begin
      @(negedge clk);
    end
    setup_rsp_valid = 1'b1;
    setup_rsp       = '{flow: 6'd42, granted: 1'b0};
    @(negedge clk);
    setup_rsp_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Reset tests: accesses and their effects
  // ---------------------------------------------------------------------------

  typedef enum int {
    KIND_CFG,
    KIND_FLUSH,
    KIND_TABLE,
    KIND_READ
  } kind_e;

  // An access of the given kind carrying the value v
  task automatic kind_access(kind_e kind, logic [31:0] v, output logic [31:0] rdata, output bit err,
                             output bit done);
    @(negedge pclk);
    case (kind)
      KIND_CFG:   apb_access(1'b1, 'h001C, v, 4'hF, rdata, err, done);
      KIND_FLUSH: apb_access(1'b1, 'h0200, v, 4'hF, rdata, err, done);
      KIND_TABLE: apb_access(1'b1, 'h0308, 32'd2, 4'hF, rdata, err, done);
      default:    apb_access(1'b0, 'h0008, '0, 4'h0, rdata, err, done);
    endcase
  endtask

  task automatic setup_for(kind_e kind, logic [31:0] v);
    if (kind == KIND_TABLE) begin
      reg_write('h0300, (TBL_MAP << 16) | 1);
      reg_write('h0304, v);
    end
    if (kind == KIND_READ) begin
      reg_write('h0008, v);
    end
  endtask

  // How often the access with value v was performed, and when last
  function automatic int performed(kind_e kind, logic [31:0] v, output longint last);
    int n;
    n    = 0;
    last = 0;
    case (kind)
      KIND_CFG: begin
        foreach (keepalive_log[i]) begin
          if (keepalive_log[i] == v[15:0]) begin
            n++;
            last = keepalive_time[i];
          end
        end
      end
      KIND_FLUSH: begin
        foreach (flush_log[i]) begin
          if (flush_log[i].flush_voq == v[12:0]) begin
            n++;
            last = flush_time[i];
          end
        end
      end
      KIND_TABLE: begin
        foreach (table_log[i]) begin
          if (table_log[i].write && (table_log[i].wdata == v)) begin
            n++;
            last = table_time[i];
          end
        end
      end
      default: begin
      end
    endcase
    return n;
  endfunction

  // Duration of one access of each kind with no reset
  // Duration of one access of each kind with no reset, and the window in
  // which the core works on it, both from the start of the access
  longint duration[4];
  longint busy_from[4];
  longint busy_to[4];

  task automatic measure();
    logic [31:0] rdata;
    bit          err;
    bit          done;
    longint      started;
    for (int k = 0; k < 4; k++) begin
      setup_for(kind_e'(k), 32'h0000_0100);
      @(negedge pclk);
      started = $time;
      fork
        kind_access(kind_e'(k), 32'h0000_0100, rdata, err, done);
        begin
          do @(posedge clk); while (int'(dut.state_r) == 0);
          busy_from[k] = $time - started;
          do @(posedge clk); while (int'(dut.state_r) != 0);
          busy_to[k] = $time - started;
        end
      join
      duration[k] = $time - started;
      if (!done || err) begin
        fail($sformatf("access of kind %0d without reset failed", k));
      end
    end
    model['h001C] = 32'h0000_0100;
  endtask

  // Half of the resets fall anywhere in the access, the other half while the
  // core works on it. A reset takes effect up to one and a half APB cycles
  // after the delay.
  function automatic longint reset_delay(kind_e kind, int i);
    longint from;
    if (i % 8 < 4) begin
      return longint'($urandom_range(32'(duration[kind] + 2 * apb_period), 0));
    end
    from = (busy_from[kind] > 3 * apb_period / 2) ? busy_from[kind] - 3 * apb_period / 2 : 0;
    return from + longint'($urandom_range(32'(busy_to[kind] - from), 0));
  endfunction

  // Values of one test never repeat, none equals the measuring value, and
  // every one is a VOQ of the reduced build
  function automatic logic [31:0] unique_value(int i);
    return 32'h0000_0101 + 32'(i);
  endfunction

  // ---------------------------------------------------------------------------
  // Test: APB reset in every phase of an access
  // ---------------------------------------------------------------------------

  task automatic test_apb_reset();
    longint      delay;
    longint      last;
    kind_e       kind;
    logic [31:0] v;
    logic [31:0] rdata;
    bit          err;
    bit          done;
    bit          done_after;
    bit          err_after;
    int          n;
    int          total;
    int          interrupted;

    table_delay_min = 1;
    table_delay_max = 16;
    measure();
    reg_write('h0010, 32'h0000_0055);
    total       = 0;
    interrupted = 0;

    for (int i = 0; i < 600; i++) begin
      kind = kind_e'(i % 4);
      v    = unique_value(i);
      setup_for(kind, v);
      delay = reset_delay(kind, i);

      fork
        kind_access(kind, v, rdata, err, done);
        begin
          #(delay);
          if (verbose) begin
            $display("  %0t ps: APB reset, kind %0d value %0h, APB state %0d, core state %0d", $time, kind, v,
                     dut.u_apb.state_r, dut.state_r);
          end
          apb_reset($urandom_range(8, 1));
        end
      join

      // The first access after the reset starts in its first cycle
      apb_access(1'b0, 'h0010, '0, '0, rdata, err_after, done_after);
      if (!done_after || err_after) begin
        fail($sformatf("first access after the APB reset: done %0d error %0d", done_after, err_after));
      end else begin
        check_eq("first read after the APB reset", rdata, model['h0010]);
      end
      core_cycles(40);

      // At most once, never after the core has seen the reset, and exactly
      // once when the access completed before it
      n = performed(kind, v, last);
      if (verbose) begin
        $display("  %0t ps: access %0h done %0d error %0d performed %0d", $time, v, done, err, n);
      end
      if (n > 1) begin
        fail($sformatf("access of kind %0d performed %0d times", kind, n));
      end
      if (done && err) begin
        fail($sformatf("access of kind %0d ended with PSLVERR and no core reset", kind));
      end
      if (done && !err && (kind != KIND_READ) && (n != 1)) begin
        fail($sformatf("completed access of kind %0d performed %0d times", kind, n));
      end
      if (!done && (n == 1) && (last > apb_reset_edge + SEEN_CYCLES * CORE_PERIOD)) begin
        fail($sformatf("access of kind %0d performed %0t ps after the APB reset", kind, last - apb_reset_edge));
      end
      if ((kind == KIND_CFG) && (n == 1)) begin
        model['h001C] = v;
      end
      total       += n;
      interrupted += done ? 0 : 1;
      check_read('h001C, model['h001C], "KEEPALIVE after an APB reset");
    end

    check_cfg("after APB resets");
    for (int s = 0; s < 4; s++) begin
      if (apb_phase_hits[s] == 0) begin
        fail($sformatf("APB reset never met APB state %0d", s));
      end
    end
    // With a slow APB clock a request reaches the core, and usually its
    // answer leaves, less than one APB cycle after the request left the APB
    // side. Only a fast APB clock can then put an APB reset between the take
    // and the answer, so the execute, result and answer states are required
    // only there.
    for (int s = 0; s < 5; s++) begin
      if ((core_phase_hits[s] == 0) && ((s == 0) || (s == 3) || (apb_period <= 2 * CORE_PERIOD))) begin
        fail($sformatf("APB reset never met core state %0d", s));
      end
    end
    $display("  %0d accesses cut by an APB reset, %0d performed; APB states %p, core states %p", interrupted, total,
             apb_phase_hits, core_phase_hits);
  endtask

  // ---------------------------------------------------------------------------
  // Test: core reset in every phase of an access
  // ---------------------------------------------------------------------------

  task automatic test_core_reset();
    longint      delay;
    longint      reset_time;  // falling clk edge, so the monitors sample CORE_HALF later
    longint      last;
    kind_e       kind;
    logic [31:0] v;
    logic [31:0] rdata;
    bit          err;
    bit          done;
    bit          err_after;
    bit          done_after;
    int          n;
    int          errored;
    int          flushes;
    int          min_cycles;

    // Resets in the middle of an access last from one core cycle. Those
    // before a first access last at least four APB cycles, which is what
    // lets that access complete normally.
    min_cycles      = (4 * apb_period + CORE_PERIOD - 1) / CORE_PERIOD;
    table_delay_min = 12;
    table_delay_max = 16;
    measure();
    errored = 0;

    for (int i = 0; i < 400; i++) begin
      kind = kind_e'(i % 4);
      v    = unique_value(i);
      setup_for(kind, v);
      delay = reset_delay(kind, i);

      fork
        kind_access(kind, v, rdata, err, done);
        begin
          #(delay);
          @(negedge clk);
          core_phase_hits[int'(dut.state_r)]++;
          apb_phase_hits[int'(dut.u_apb.state_r)]++;
          if (verbose) begin
            $display("  %0t ps: core reset, kind %0d value %0h, APB state %0d, core state %0d", $time, kind, v,
                     dut.u_apb.state_r, dut.state_r);
          end
          rst_n      = 1'b0;
          reset_time = $time;
          model_reset();
          core_cycles($urandom_range(min_cycles + 40, 1));
          rst_n = 1'b1;
        end
      join
      core_cycles(40);

      // An access that completed normally was performed once, before the
      // reset or after it. One that ended with PSLVERR has no effect.
      n = performed(kind, v, last);
      if (verbose) begin
        $display("  %0t ps: access %0h done %0d error %0d performed %0d last %0t reset %0t", $time, v, done, err, n,
                 last, reset_time);
      end
      if (!done) begin
        fail("access under a core reset never completed");
      end
      if (n > 1) begin
        fail($sformatf("access of kind %0d performed %0d times", kind, n));
      end
      if (err && (n == 1) && (last > reset_time + CORE_HALF)) begin
        fail($sformatf("access of kind %0d ended with PSLVERR and was performed after the reset", kind));
      end
      if (!err && (kind != KIND_READ) && (n == 0)) begin
        fail($sformatf("access of kind %0d completed normally and was not performed", kind));
      end
      if (!err && (kind == KIND_READ) && (rdata != v) && (rdata != '0)) begin
        fail($sformatf("read under a core reset gave %0h", rdata));
      end
      if ((kind == KIND_CFG) && (n == 1) && (last > reset_time + CORE_HALF)) begin
        model['h001C] = v;
      end
      errored += err ? 1 : 0;
      check_read('h001C, model['h001C], "KEEPALIVE after a core reset");
      check_cfg("after a core reset");
    end

    // An access in the first APB cycle after each reset ends
    for (int i = 0; i < 40; i++) begin
      @(negedge clk);
      rst_n = 1'b0;
      model_reset();
      core_cycles($urandom_range(min_cycles + 200, min_cycles));
      rst_n = 1'b1;
      @(negedge pclk);
      if (i % 2 == 0) begin
        apb_access(1'b0, 'h001C, '0, '0, rdata, err_after, done_after);
        if (!done_after || err_after || (rdata != reg_reset['h001C])) begin
          fail($sformatf("first read after a core reset: done %0d error %0d data %0h", done_after, err_after,
                         rdata));
        end
      end else begin
        apb_access(1'b1, 'h001C, 32'h0000_0ABC, 4'hF, rdata, err_after, done_after);
        if (!done_after || err_after) begin
          fail($sformatf("first write after a core reset: done %0d error %0d", done_after, err_after));
        end
        model['h001C] = 32'h0000_0ABC;
        check_read('h001C, 32'h0000_0ABC, "KEEPALIVE written first after a core reset");
      end
    end

    // Accesses while the core is held in reset
    @(negedge clk);
    rst_n   = 1'b0;
    flushes = flush_log.size();
    model_reset();
    for (int i = 0; i < 8; i++) begin
      reg_write('h001C, 32'h0000_7777, 4'hF, 1'b1);
      reg_write('h0200, 32'h0000_0777, 4'hF, 1'b1);
      reg_read('h0000, rdata, 1'b1);
    end
    rst_n = 1'b1;
    @(negedge pclk);
    apb_access(1'b0, 'h0000, '0, '0, rdata, err_after, done_after);
    if (!done_after || err_after || (rdata != ID_VALUE)) begin
      fail("first access after a long core reset");
    end
    core_cycles(10);
    check_eq("flushes from writes during reset", flush_log.size(), flushes);
    check_cfg("after writes during reset");

    if (errored == 0) begin
      fail("no access ended with PSLVERR under a core reset");
    end
    for (int s = 0; s < 4; s++) begin
      if (apb_phase_hits[s] == 0) begin
        fail($sformatf("core reset never met APB state %0d", s));
      end
    end
    for (int s = 0; s < 5; s++) begin
      if (core_phase_hits[s] == 0) begin
        fail($sformatf("core reset never met core state %0d", s));
      end
    end
    $display("  %0d of 400 accesses ended with PSLVERR under a core reset; core states %p, APB states %p", errored,
             core_phase_hits, apb_phase_hits);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "regs";
    end
    verbose = $test$plusargs("verbose");
    errors          = 0;
    accesses        = 0;
    cycle           = 0;
    stats_density   = 0;
    table_delay_min = 1;
    table_delay_max = 16;
    table_pending   = 1'b0;
    keepalive_seen  = '0;
    apb_reset_edge  = 0;
    frx_force        = '0;
    reo_force        = '0;
    ctl_force        = '0;
    egr_force        = '0;
    foreach (table_silent[t]) table_silent[t] = 1'b0;
    foreach (apb_phase_hits[s]) apb_phase_hits[s] = 0;
    foreach (core_phase_hits[s]) core_phase_hits[s] = 0;
    build_map();
    model_reset();

    rst_n           = 1'b0;
    presetn         = 1'b0;
    psel            = 1'b0;
    penable         = 1'b0;
    pwrite          = 1'b0;
    paddr           = '0;
    pwdata          = '0;
    pstrb           = '0;
    pprot           = '0;
    link_up         = '0;
    free_pages      = '0;
    free_descs      = '0;
    reo_free_slots  = '0;
    peer_synced     = '0;
    setup_rsp_valid = 1'b0;
    setup_rsp       = '0;

    // The longest access is a table timeout
    apb_timeout = (TBL_TIMEOUT + 200) * CORE_PERIOD / apb_period + 200;

    #(20 * apb_period);
    presetn = 1'b1;
    #(3 * apb_period);
    rst_n = 1'b1;
    apb_cycles(4);
    keepalive_log.delete();
    keepalive_time.delete();

    fork
      begin
        case (test_name)
          "regs":       test_regs();
          "unmapped":   test_unmapped();
          "table":      test_table();
          "counters":   test_counters();
          "irq":        test_irq();
          "apb_reset":  test_apb_reset();
          "core_reset": test_core_reset();
          default:      fail($sformatf("unknown test %s", test_name));
        endcase
      end
      begin
        // Watchdog on simulated time
        #(64'd4_000_000_000);
        fail("watchdog: test made no progress");
      end
    join_any

    if (errors == 0) begin
      $display("PASS %s (%0d accesses)", test_name, accesses);
    end else begin
      $display("FAIL %s: %s (%0d errors)", test_name, first_error, errors);
    end
    $finish;
  end

endmodule
